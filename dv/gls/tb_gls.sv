// ============================================================================
// tb_gls.sv : Output trace of one unit through reset
// ============================================================================

// The cell models carry this time scale, and a module without one takes the
// time scale of the file read before it.
`timescale 1ns / 1ps

module tb_gls;

  logic        clk = 1'b0;
  logic        rst_ni = 1'b1;
  int unsigned reset_cycles = 16;
  int unsigned check_cycles = 1000;

  // Unit ports, every input idle, and its instance
  `include "tb_gls_ports.svh"

  always #1.25 clk = ~clk;

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // Reset falls before the first rising edge and is released after a falling
  // edge, away from the rising one. Outputs settle after the rising edge, so
  // each cycle is traced on the falling one, the first while reset is still
  // asserted.
  //
  // A reset that starts low has no falling edge, so Verilator would reset the
  // flops only at the first clock edge and the assertions sampled there would
  // see the initial state. Silicon resets them on the level.
  initial begin
    void'($value$plusargs("RESET_CYCLES=%d", reset_cycles));
    void'($value$plusargs("CHECK_CYCLES=%d", check_cycles));

    #0.5;
    rst_ni = 1'b0;
    repeat (reset_cycles) @(posedge clk);
    @(negedge clk);
    $display("trace 0 %b", outputs);
    rst_ni = 1'b1;

    for (int unsigned cycle = 1; cycle <= check_cycles; cycle++) begin
      @(negedge clk);
      $display("trace %0d %b", cycle, outputs);
    end
    $display("trace end");
    $finish(0);
  end

endmodule
