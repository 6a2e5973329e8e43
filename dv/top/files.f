+incdir+dv/top
dv/top/tb_pkg.sv
dv/top/tb_l1.sv
dv/top/tb_ref_pkg.sv
dv/top/tb_axi_mem.sv
dv/top/tb_axi_check.sv
dv/top/tb_llc.sv
dv/top/tb_score.sv
dv/top/tb_top.sv
