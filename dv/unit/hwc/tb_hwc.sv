// ============================================================================
// tb_hwc.sv : Unit testbench top of the write combiner
// ============================================================================

module tb_hwc;
  import dpf_pkg::*;

  localparam int unsigned Watchdog = 400000;

  int unsigned cores;
  logic        enable_small;
  logic        enable_wide;
  logic        done_small;
  logic        done_wide;
  logic        clk;

  // ==========================================================================
  // Environments, one per build
  // ==========================================================================

  tb_hwc_env #(
    .Cfg    (SmallCfg),
    .EnvName("cores4")
  ) u_small (
    .enable_i(enable_small),
    .done_o  (done_small)
  );

  tb_hwc_env #(
    .Cfg    (DefaultCfg),
    .EnvName("cores16")
  ) u_wide (
    .enable_i(enable_wide),
    .done_o  (done_wide)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  bit passed;

  initial begin
    if (!$value$plusargs("cores=%d", cores)) cores = 4;
    enable_small = (cores == 4);
    enable_wide  = (cores == 16);
    if (!enable_small && !enable_wide) $fatal(1, "cores must be 4 or 16");
    wait (done_small === 1'b1 || done_wide === 1'b1);
    passed = 1'b1;
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", Watchdog);
  end

  // Printed after the simulator's own finish line, so it is the last line
  final begin
    if (passed) $display("TEST PASSED");
  end

endmodule
