+define+DPF_ASAP7_RAM
dv/unit/ram/dpf_ram_model_pkg.sv
dv/unit/ram/tb_regfile_model.sv
dv/unit/ram/fakeregfile_32x46.sv
dv/unit/ram/fakeregfile_64x64.sv
dv/unit/ram/fakeregfile_128x64.sv
dv/unit/ram/tb_ram.sv
