// ============================================================================
// dpf_idx.sv : Index cache
// ============================================================================

module dpf_idx
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg = DefaultCfg
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  csr_cfg_t                          cfg_i,
  input  maint_t                            maint_i,
  input  logic          [Cfg.NumCores-1:0]  rec_active_i,
  input  logic          [Cfg.NumCores-1:0]  pf_active_i,
  input  sample_exp_t   [Cfg.NumCores-1:0]  sample_exp_i,
  input  upd_cand_t     [UpdLanes-1:0]      upd_i,
  input  trig_req_t     [Cfg.NumCores-1:0]  trig_i,
  output rsv_req_t      [TrigLanes-1:0]     rsv_req_o,
  input  logic          [TrigLanes-1:0]     rsv_gnt_i,
  output trig_rsp_t     [TrigLanes-1:0]     trig_rsp_o,
  output fill_req_t     [TrigLanes-1:0]     fill_req_o,
  input  idx_install_t                      install_i,
  output logic                              install_ready_o,
  output stream_start_t                     start_o,
  output idx_victim_t                       victim_o,
  output logic                              walk_done_o,
  output idx_core_cnt_t [Cfg.NumCores-1:0]  core_cnt_o,
  output idx_cnt_t                          cnt_o
);
endmodule
