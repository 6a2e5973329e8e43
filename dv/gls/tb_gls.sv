// ============================================================================
// tb_gls.sv : Reset of the synthesized netlist from unknown state
// ============================================================================

// The cell models carry this time scale, and a module without one takes the
// time scale of the file read before it.
`timescale 1ns / 1ps

module tb_gls;

  // Port widths and control bit positions of the synthesized build
  `include "tb_gls_fields.svh"

  // Control outputs checked, the hit flag only where valid is not low
  localparam int MaxControls = 5 * NumCores + NumLlcPorts + 10;

  // ==========================================================================
  // Clock, run length and ports
  // ==========================================================================

  logic                                      clk = 1'b0;
  logic                                      rst_ni = 1'b0;
  int unsigned                               cycle = 0;
  int unsigned                               reset_cycles = 16;
  int unsigned                               check_cycles = 1000;
  int unsigned                               checked_cycles = 0;
  int unsigned                               errors = 0;
  int unsigned                               checks = 0;
  int unsigned                               unknown_outputs = 0;
  int unsigned                               slot = 0;
  bit                                        checking = 1'b0;
  bit                                        reported            [MaxControls];

  logic        [NumCores*LookupReqWidth-1:0] lookup_req = '0;
  logic        [               NumCores-1:0] lookup_ready;
  logic        [NumCores*LookupRspWidth-1:0] lookup_rsp;
  logic        [NumCores*RetireReqWidth-1:0] retire_req = '0;
  logic        [               NumCores-1:0] retire_ready;
  logic        [  NumCores*HintReqWidth-1:0] hint_req = '0;
  logic        [               NumCores-1:0] hint_ready;
  logic        [          SnoopReqWidth-1:0] snoop_req = '0;
  logic                                      snoop_ready;
  logic                                      snoop_ack;
  logic        [NumLlcPorts*LlcReqWidth-1:0] llc_req;
  logic        [NumLlcPorts*LlcRspWidth-1:0] llc_rsp = '0;
  logic        [            AxiReqWidth-1:0] axi_req;
  logic        [            AxiRspWidth-1:0] axi_rsp = '0;
  logic        [            ApbReqWidth-1:0] apb_req = '0;
  logic        [            ApbRspWidth-1:0] apb_rsp;
  logic                                      irq;

  always #1.25 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  dpf_build u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_ni),
    .lookup_req_i  (lookup_req),
    .lookup_ready_o(lookup_ready),
    .lookup_rsp_o  (lookup_rsp),
    .retire_req_i  (retire_req),
    .retire_ready_o(retire_ready),
    .hint_req_i    (hint_req),
    .hint_ready_o  (hint_ready),
    .snoop_req_i   (snoop_req),
    .snoop_ready_o (snoop_ready),
    .snoop_ack_o   (snoop_ack),
    .llc_req_o     (llc_req),
    .llc_rsp_i     (llc_rsp),
    .axi_req_o     (axi_req),
    .axi_rsp_i     (axi_rsp),
    .apb_req_i     (apb_req),
    .apb_rsp_o     (apb_rsp),
    .irq_o         (irq)
  );

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  // Each output takes one slot in the order of the checks below, and is
  // reported at its first unknown cycle only
  task automatic check_known(string name, logic value);
    checks++;
    if ($isunknown(value)) begin
      errors++;
      if (!reported[slot]) begin
        reported[slot] = 1'b1;
        unknown_outputs++;
        $display("[%0d] ERROR: %s is %b", cycle, name, value);
      end
    end
    slot++;
  endtask

  // Outputs settle after the rising edge, so they are sampled on the falling one
  always @(negedge clk) begin
    if (checking) begin
      slot = 0;
      for (int c = 0; c < NumCores; c++) begin
        check_known($sformatf("lookup_ready_o[%0d]", c), lookup_ready[c]);
        check_known($sformatf("lookup_rsp_o[%0d].valid", c),
                    lookup_rsp[c*LookupRspWidth+LookupRspValidBit]);
        check_known($sformatf("lookup_rsp_o[%0d].hit", c),
                    (lookup_rsp[c*LookupRspWidth+LookupRspValidBit] === 1'b0) ? 1'b0 :
                    lookup_rsp[c*LookupRspWidth+LookupRspHitBit]);
        check_known($sformatf("retire_ready_o[%0d]", c), retire_ready[c]);
        check_known($sformatf("hint_ready_o[%0d]", c), hint_ready[c]);
      end
      check_known("snoop_ready_o", snoop_ready);
      check_known("snoop_ack_o", snoop_ack);
      for (int p = 0; p < NumLlcPorts; p++) begin
        check_known($sformatf("llc_req_o[%0d].valid", p), llc_req[p*LlcReqWidth+LlcReqValidBit]);
      end
      check_known("axi_req_o.aw_valid", axi_req[AxiAwValidBit]);
      check_known("axi_req_o.w_valid", axi_req[AxiWValidBit]);
      check_known("axi_req_o.b_ready", axi_req[AxiBReadyBit]);
      check_known("axi_req_o.ar_valid", axi_req[AxiArValidBit]);
      check_known("axi_req_o.r_ready", axi_req[AxiRReadyBit]);
      check_known("apb_rsp_o.pready", apb_rsp[ApbPreadyBit]);
      check_known("apb_rsp_o.pslverr", apb_rsp[ApbPslverrBit]);
      check_known("irq_o", irq);
      if (slot != MaxControls) begin
        $fatal(1, "gls: %0d control outputs checked, %0d expected", slot, MaxControls);
      end
      checked_cycles++;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // Every input is idle and every flop starts unknown. Reset is asserted at
  // time 0 and released after the falling edge, away from the rising one.
  initial begin
    void'($value$plusargs("RESET_CYCLES=%d", reset_cycles));
    void'($value$plusargs("CHECK_CYCLES=%d", check_cycles));
    $display("gls: reset for %0d cycles, then %0d cycles checked", reset_cycles, check_cycles);

    repeat (reset_cycles) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b1;

    @(posedge clk);
    checking = 1'b1;
    wait (checked_cycles == check_cycles);
    checking = 1'b0;

    $display("gls: %0d cycles, %0d checks, %0d unknown, %0d outputs unknown at least once",
             checked_cycles, checks, errors, unknown_outputs);
    if (errors != 0 || checks == 0) begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish(0);
  end

endmodule
