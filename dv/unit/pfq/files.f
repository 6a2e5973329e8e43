dv/unit/pfq/tb_pfq_env.sv
dv/unit/pfq/tb_pfq.sv
