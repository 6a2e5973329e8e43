dv/unit/idx/tb_idx_model_pkg.sv
dv/unit/idx/tb_idx.sv
dv/unit/idx_one/tb_idx_one.sv
