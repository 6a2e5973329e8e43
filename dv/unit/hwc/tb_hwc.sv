// ============================================================================
// tb_hwc.sv : Unit testbench top of the write combiner
// ============================================================================

module tb_hwc
  import dpf_pkg::*;
#(
  parameter int unsigned DeepQueueLines = 112
);

  localparam int unsigned Watchdog = 400000;

  // Deep write queue build
  function automatic dpf_cfg_t with_queue(dpf_cfg_t base, int unsigned lines);
    dpf_cfg_t cfg;
    cfg                 = base;
    cfg.WriteQueueLines = lines;
    return cfg;
  endfunction

  localparam dpf_cfg_t SmallDeepCfg = with_queue(SmallCfg, DeepQueueLines);
  localparam dpf_cfg_t WideDeepCfg = with_queue(DefaultCfg, DeepQueueLines);

  int unsigned cores;
  int unsigned queue_lines;
  logic        enable_small;
  logic        enable_wide;
  logic        enable_small_deep;
  logic        enable_wide_deep;
  logic        done_small;
  logic        done_wide;
  logic        done_small_deep;
  logic        done_wide_deep;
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

  tb_hwc_env #(
    .Cfg    (SmallDeepCfg),
    .EnvName("cores4_deep")
  ) u_small_deep (
    .enable_i(enable_small_deep),
    .done_o  (done_small_deep)
  );

  tb_hwc_env #(
    .Cfg    (WideDeepCfg),
    .EnvName("cores16_deep")
  ) u_wide_deep (
    .enable_i(enable_wide_deep),
    .done_o  (done_wide_deep)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  bit passed;

  // Depth chosen by plusarg
  initial begin
    if (!$value$plusargs("cores=%d", cores)) cores = 4;
    if (!$value$plusargs("queue_lines=%d", queue_lines)) queue_lines = SmallCfg.WriteQueueLines;
    if ((cores != 4) && (cores != 16)) $fatal(1, "cores must be 4 or 16");
    if ((queue_lines != SmallCfg.WriteQueueLines) && (queue_lines != DeepQueueLines)) begin
      $fatal(1, "queue_lines must be %0d or %0d", SmallCfg.WriteQueueLines, DeepQueueLines);
    end
    enable_small      = (cores == 4) && (queue_lines == SmallCfg.WriteQueueLines);
    enable_wide       = (cores == 16) && (queue_lines == DefaultCfg.WriteQueueLines);
    enable_small_deep = (cores == 4) && !enable_small;
    enable_wide_deep  = (cores == 16) && !enable_wide;
    $display("tb_hwc: write queue of %0d lines", queue_lines);

    // The done flags start random in simulation, so they are cleared at time
    // zero.
    @(posedge clk);
    wait (done_small === 1'b1 || done_wide === 1'b1 || done_small_deep === 1'b1
          || done_wide_deep === 1'b1);
    passed = 1'b1;
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", Watchdog);
  end

  // Printed after the simulator's own finish line, so that it is the last line.
  final begin
    if (passed) $display("TEST PASSED");
  end

endmodule
