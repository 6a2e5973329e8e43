dv/unit/thr/tb_thr.sv
