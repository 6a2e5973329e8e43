dv/unit/idx/tb_idx_model_pkg.sv
dv/unit/idx/tb_idx.sv
