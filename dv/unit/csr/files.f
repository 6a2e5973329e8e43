dv/unit/csr/tb_csr_pkg.sv
dv/unit/csr/tb_csr_env.sv
dv/unit/csr/tb_csr.sv
