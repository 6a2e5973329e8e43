// ============================================================================
// dpf_str.sv : Stream engine
// ============================================================================

module dpf_str
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg = DefaultCfg
) (
  input  logic                                                clk_i,
  input  logic                                                rst_ni,
  input  csr_cfg_t                                            cfg_i,
  input  maint_t                                              maint_i,
  input  logic            [Cfg.NumCores-1:0]                  pf_active_i,
  input  lookahead_t      [Cfg.NumCores-1:0]                  lookahead_i,
  input  pbuf_lookup_t    [Cfg.NumCores-1:0]                  lookup_i,
  output trig_req_t       [Cfg.NumCores-1:0]                  trig_o,
  input  trig_rsp_t       [TrigLanes-1:0]                     trig_rsp_i,
  input  stream_start_t                                       start_i,
  output head_cand_t      [TrigLanes-1:0]                     head_o,
  output pf_cand_t        [Cfg.NumCores-1:0]                  cand_o,
  input  logic            [Cfg.NumCores-1:0]                  cand_ready_i,
  input  pf_event_t       [Cfg.NumCores-1:0]                  cand_drop_i,
  input  pf_event_t       [TrigLanes-1:0]                     head_drop_i,
  input  pf_event_t       [Cfg.NumCores-1:0][PbufEventLanes-1:0] pbuf_event_i,
  output stream_realloc_t [StreamAllocLanes-1:0]              realloc_o,
  output hist_req_t                                           hist_req_o,
  input  logic                                                hist_req_ready_i,
  input  hist_rsp_t                                           hist_rsp_i,
  output str_cnt_t        [Cfg.NumCores-1:0]                  cnt_o
);
endmodule
