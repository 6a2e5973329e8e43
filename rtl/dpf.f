rtl/dpf_pkg.sv
rtl/dpf_sync_reset.sv
rtl/dpf_ram_1rw.sv
rtl/dpf_ram_1r1w.sv
rtl/dpf_fifo.sv
rtl/dpf_rr_arb.sv
rtl/dpf_rec.sv
rtl/dpf_hwc.sv
rtl/dpf_mif.sv
rtl/dpf_idx.sv
rtl/dpf_ifl.sv
rtl/dpf_str.sv
rtl/dpf_pfq.sv
rtl/dpf_pbuf.sv
rtl/dpf_thr.sv
rtl/dpf_csr.sv
rtl/dpf_top.sv
