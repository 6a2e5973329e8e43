+define+STR_TB_CFG=DefaultCfg
+incdir+dv/unit/str
dv/unit/str/tb_str_model.sv
dv/unit/str/tb_str.sv
dv/unit/str16/tb_str16.sv
