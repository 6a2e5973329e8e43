// ============================================================================
// dpf_hwc.sv : History write combiner and ring manager
// ============================================================================

module dpf_hwc
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg = DefaultCfg
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  csr_cfg_t                       cfg_i,
  input  maint_t                         maint_i,
  input  logic       [Cfg.NumCores-1:0]  rec_valid_i,
  input  rec_entry_t [Cfg.NumCores-1:0]  rec_i,
  output logic       [Cfg.NumCores-1:0]  rec_ready_o,
  input  logic       [Cfg.NumCores-1:0]  rec_idle_i,
  output upd_cand_t  [UpdLanes-1:0]      upd_o,
  input  hist_req_t                      hist_req_i,
  output logic                           hist_req_ready_o,
  output hist_rsp_t                      hist_rsp_o,
  output logic                           wr_req_valid_o,
  output mif_req_t                       wr_req_o,
  input  logic                           wr_req_ready_i,
  output logic                           wdata_valid_o,
  output mif_wdata_t                     wdata_o,
  input  logic                           wdata_ready_i,
  input  logic                           wrsp_valid_i,
  input  mif_wrsp_t                      wrsp_i,
  output logic                           rd_req_valid_o,
  output mif_req_t                       rd_req_o,
  input  logic                           rd_req_ready_i,
  input  logic                           rdata_valid_i,
  input  mif_rdata_t                     rdata_i,
  output logic       [Cfg.NumCores-1:0]  drain_done_o
);
endmodule
