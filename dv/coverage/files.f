dv/coverage/tb_cover.sv
