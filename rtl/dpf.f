rtl/dpf_pkg.sv
rtl/dpf_ram_pkg.sv
rtl/dpf_sync_reset.sv
rtl/dpf_ram_1rw.sv
rtl/dpf_ram_1r1w.sv
rtl/dpf_fifo.sv
rtl/dpf_rr_arb.sv
rtl/dpf_first_set.sv
rtl/dpf_rec.sv
rtl/dpf_hwc_wstream.sv
rtl/dpf_hwc_wq.sv
rtl/dpf_hwc_rd.sv
rtl/dpf_hwc.sv
rtl/dpf_mif_rd.sv
rtl/dpf_mif_wr.sv
rtl/dpf_mif.sv
rtl/dpf_idx_admit.sv
rtl/dpf_idx_updq_store.sv
rtl/dpf_idx_updq.sv
rtl/dpf_idx_place_row.sv
rtl/dpf_idx_place.sv
rtl/dpf_idx_array_ages.sv
rtl/dpf_idx_array_way.sv
rtl/dpf_idx_array_data.sv
rtl/dpf_idx_array.sv
rtl/dpf_idx.sv
rtl/dpf_ifl_walk.sv
rtl/dpf_ifl_wb.sv
rtl/dpf_ifl.sv
rtl/dpf_str_ctx.sv
rtl/dpf_str_core.sv
rtl/dpf_str_hist.sv
rtl/dpf_str.sv
rtl/dpf_pfq_filter_bank.sv
rtl/dpf_pfq_filter.sv
rtl/dpf_pfq_inflight.sv
rtl/dpf_pfq_rsv.sv
rtl/dpf_pfq_sel.sv
rtl/dpf_pfq_issue.sv
rtl/dpf_pfq.sv
rtl/dpf_pbuf_age.sv
rtl/dpf_pbuf.sv
rtl/dpf_thr.sv
rtl/dpf_csr_cnt.sv
rtl/dpf_csr_maint.sv
rtl/dpf_csr.sv
rtl/dpf_top.sv
