// ============================================================================
// dpf_pbuf.sv : Per-core prefetch buffer
// ============================================================================

module dpf_pbuf
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t    Cfg          = DefaultCfg,
  parameter int unsigned CoreId       = 0,
  parameter type         lookup_req_t = dpf_pkg::lookup_req_t,
  parameter type         lookup_rsp_t = dpf_pkg::lookup_rsp_t,
  parameter type         snoop_req_t  = dpf_pkg::snoop_req_t
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  logic                                port_ready_i,
  input  lookup_req_t                         lookup_i,
  output lookup_rsp_t                         lookup_rsp_o,
  output pbuf_lookup_t                        lookup_o,
  input  snoop_req_t                          snoop_i,
  output logic                                snoop_ack_o,
  input  pbuf_alloc_t     [NumLlcPorts-1:0]   alloc_i,
  output pbuf_idx_t       [NumLlcPorts-1:0]   alloc_line_o,
  input  pbuf_fill_t      [NumLlcPorts-1:0]   fill_i,
  input  line_addr_t      [PbufProbes-1:0]    probe_addr_i,
  output logic            [PbufProbes-1:0]    probe_hit_o,
  output pbuf_idx_t       [NumLlcPorts-1:0]   free_o,
  output pf_event_t       [PbufEventLanes-1:0] event_o,
  input  stream_realloc_t [StreamAllocLanes-1:0] realloc_i,
  input  maint_t                              maint_i,
  output pbuf_cnt_t                           cnt_o
);
endmodule
