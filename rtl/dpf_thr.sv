// ============================================================================
// dpf_thr.sv : Accuracy and timeliness throttle
// ============================================================================

module dpf_thr
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg = DefaultCfg
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  csr_cfg_t                          cfg_i,
  input  pfq_core_cnt_t [Cfg.NumCores-1:0]  issued_i,
  input  pbuf_cnt_t     [Cfg.NumCores-1:0]  pbuf_cnt_i,
  input  str_cnt_t      [Cfg.NumCores-1:0]  str_cnt_i,
  output lookahead_t    [Cfg.NumCores-1:0]  lookahead_o,
  output sample_exp_t   [Cfg.NumCores-1:0]  sample_exp_o
);
endmodule
