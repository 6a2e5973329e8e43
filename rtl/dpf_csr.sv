// ============================================================================
// dpf_csr.sv : APB4 registers, maintenance and counters
// ============================================================================

module dpf_csr
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg       = DefaultCfg,
  parameter type      apb_req_t = dpf_pkg::apb_req_t,
  parameter type      apb_rsp_t = dpf_pkg::apb_rsp_t
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  apb_req_t                          apb_req_i,
  output apb_rsp_t                          apb_rsp_o,
  output logic                              irq_o,
  output csr_cfg_t                          cfg_o,
  output maint_t                            maint_o,
  output logic          [Cfg.NumCores-1:0]  rec_active_o,
  output logic          [Cfg.NumCores-1:0]  pf_active_o,
  output logic                              port_ready_o,
  input  logic                              idx_walk_done_i,
  input  logic                              ifl_walk_done_i,
  input  logic          [Cfg.NumCores-1:0]  drain_done_i,
  input  mif_err_t                          err_i,
  input  lookahead_t    [Cfg.NumCores-1:0]  lookahead_i,
  input  sample_exp_t   [Cfg.NumCores-1:0]  sample_exp_i,
  input  rec_cnt_t      [Cfg.NumCores-1:0]  rec_cnt_i,
  input  str_cnt_t      [Cfg.NumCores-1:0]  str_cnt_i,
  input  idx_core_cnt_t [Cfg.NumCores-1:0]  idx_core_cnt_i,
  input  idx_cnt_t                          idx_cnt_i,
  input  pfq_core_cnt_t [Cfg.NumCores-1:0]  pfq_core_cnt_i,
  input  pbuf_cnt_t     [Cfg.NumCores-1:0]  pbuf_cnt_i,
  input  ifl_cnt_t                          ifl_cnt_i,
  input  err_cnt_t                          pfq_err_cnt_i,
  input  err_cnt_t                          mif_err_cnt_i
);
endmodule
