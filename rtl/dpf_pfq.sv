// ============================================================================
// dpf_pfq.sv : Prefetch arbiter and in-flight table
// ============================================================================

module dpf_pfq
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg       = DefaultCfg,
  parameter type      llc_req_t = dpf_pkg::llc_req_t,
  parameter type      llc_rsp_t = dpf_pkg::llc_rsp_t
) (
  input  logic                                                   clk_i,
  input  logic                                                   rst_ni,
  input  maint_t                                                 maint_i,
  input  head_cand_t      [TrigLanes-1:0]                        head_i,
  input  pf_cand_t        [Cfg.NumCores-1:0]                     cand_i,
  output logic            [Cfg.NumCores-1:0]                     cand_ready_o,
  output pf_event_t       [Cfg.NumCores-1:0]                     cand_drop_o,
  output pf_event_t       [TrigLanes-1:0]                        head_drop_o,
  input  rsv_req_t        [TrigLanes-1:0]                        rsv_req_i,
  output logic            [TrigLanes-1:0]                        rsv_gnt_o,
  input  pbuf_lookup_t    [Cfg.NumCores-1:0]                     lookup_i,
  output line_addr_t      [Cfg.NumCores-1:0][PbufProbes-1:0]     probe_addr_o,
  input  logic            [Cfg.NumCores-1:0][PbufProbes-1:0]     probe_hit_i,
  input  pbuf_idx_t       [Cfg.NumCores-1:0][NumLlcPorts-1:0]    pbuf_free_i,
  output pbuf_alloc_t     [Cfg.NumCores-1:0][NumLlcPorts-1:0]    alloc_o,
  input  pbuf_idx_t       [Cfg.NumCores-1:0][NumLlcPorts-1:0]    alloc_line_i,
  output pbuf_fill_t      [Cfg.NumCores-1:0][NumLlcPorts-1:0]    fill_o,
  input  stream_realloc_t [StreamAllocLanes-1:0]                 realloc_i,
  output llc_req_t        [NumLlcPorts-1:0]                      llc_req_o,
  input  llc_rsp_t        [NumLlcPorts-1:0]                      llc_rsp_i,
  output pfq_core_cnt_t   [Cfg.NumCores-1:0]                     cnt_o,
  output err_cnt_t                                               err_cnt_o
);
endmodule
