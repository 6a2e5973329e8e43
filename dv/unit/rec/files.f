dv/unit/rec/tb_rec.sv
