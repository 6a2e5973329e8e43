// ============================================================================
// dpf_top.sv : Gate-level stand-in for the top level
// ============================================================================

// The top-level testbench instantiates dpf_top. In the gate-level build this
// module takes the place of the RTL and holds the synthesized netlist of
// dpf_build, whose ports are the same bits without the struct types.
module dpf_top
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg = SmallCfg
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  lookup_req_t [Cfg.NumCores-1:0] lookup_req_i,
  output logic        [Cfg.NumCores-1:0] lookup_ready_o,
  output lookup_rsp_t [Cfg.NumCores-1:0] lookup_rsp_o,
  input  retire_req_t [Cfg.NumCores-1:0] retire_req_i,
  output logic        [Cfg.NumCores-1:0] retire_ready_o,
  input  hint_req_t   [Cfg.NumCores-1:0] hint_req_i,
  output logic        [Cfg.NumCores-1:0] hint_ready_o,
  input  snoop_req_t                     snoop_req_i,
  output logic                           snoop_ready_o,
  output logic                           snoop_ack_o,
  output llc_req_t    [ NumLlcPorts-1:0] llc_req_o,
  input  llc_rsp_t    [ NumLlcPorts-1:0] llc_rsp_i,
  output axi_req_t                       axi_req_o,
  input  axi_rsp_t                       axi_rsp_i,
  input  apb_req_t                       apb_req_i,
  output apb_rsp_t                       apb_rsp_o,
  output logic                           irq_o
);

  // Only build 1 is synthesized for gate-level simulation
  if (Cfg != SmallCfg) begin : g_wrong_build
    $fatal(1, "dpf_top: the gate-level netlist holds build 1 only");
  end

  dpf_build u_build (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lookup_req_i  (lookup_req_i),
    .lookup_ready_o(lookup_ready_o),
    .lookup_rsp_o  (lookup_rsp_o),
    .retire_req_i  (retire_req_i),
    .retire_ready_o(retire_ready_o),
    .hint_req_i    (hint_req_i),
    .hint_ready_o  (hint_ready_o),
    .snoop_req_i   (snoop_req_i),
    .snoop_ready_o (snoop_ready_o),
    .snoop_ack_o   (snoop_ack_o),
    .llc_req_o     (llc_req_o),
    .llc_rsp_i     (llc_rsp_i),
    .axi_req_o     (axi_req_o),
    .axi_rsp_i     (axi_rsp_i),
    .apb_req_i     (apb_req_i),
    .apb_rsp_o     (apb_rsp_o),
    .irq_o         (irq_o)
  );

endmodule
