dv/unit/hwc/tb_hwc_env.sv
dv/unit/hwc/tb_hwc.sv
