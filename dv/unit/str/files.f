+incdir+dv/unit/str
dv/unit/str/tb_str_model.sv
dv/unit/str/tb_str.sv
