dv/unit/mif/tb_axi_pkg.sv
dv/unit/mif/tb_axi_mem.sv
dv/unit/mif/tb_mif.sv
