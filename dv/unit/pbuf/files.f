dv/unit/pbuf/tb_pbuf.sv
