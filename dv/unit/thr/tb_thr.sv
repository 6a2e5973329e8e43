// ============================================================================
// tb_thr.sv : Unit testbench of the throttle
// ============================================================================

module tb_thr;
  import dpf_pkg::*;

  localparam dpf_cfg_t Cfg = DefaultCfg;
  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned WindowIssues = 64;
  localparam int unsigned CountMax = 127;
  localparam int unsigned CycleLimit = 200000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  csr_cfg_t                     cfg;
  pfq_core_cnt_t [NumCores-1:0] issued;
  pbuf_cnt_t     [NumCores-1:0] pbuf_cnt;
  str_cnt_t      [NumCores-1:0] str_cnt;
  lookahead_t    [NumCores-1:0] lookahead;
  sample_exp_t   [NumCores-1:0] sample_exp;

  dpf_thr #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .cfg_i       (cfg),
    .issued_i    (issued),
    .pbuf_cnt_i  (pbuf_cnt),
    .str_cnt_i   (str_cnt),
    .lookahead_o (lookahead),
    .sample_exp_o(sample_exp)
  );

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  int cycle;

  always @(posedge clk) begin
    cycle++;
    if (cycle > CycleLimit) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // ==========================================================================
  // Window rule model
  // ==========================================================================

  typedef struct {
    int used;
    int late_pbuf;
    int late_str;
    int evicted;
  } window_t;

  int m_lookahead [NumCores];
  int m_sample_exp[NumCores];
  int errors;
  bit passed;

  function automatic int fraction(int shift);
    return (shift > 6) ? 0 : (WindowIssues >> shift);
  endfunction

  function automatic int saturate(int count);
    return (count > CountMax) ? CountMax : count;
  endfunction

  function automatic void model_window(int c, window_t w);
    int used;
    int late;
    int evicted;
    int used_hi;
    int used_lo;
    int late_hi;
    used    = saturate(w.used);
    late    = saturate(w.late_pbuf + w.late_str);
    evicted = saturate(w.evicted);
    used_hi = WindowIssues - fraction(int'(cfg.used_hi_shift));
    used_lo = fraction(int'(cfg.used_lo_shift));
    late_hi = (fraction(int'(cfg.late_hi_shift)) < 1) ? 1 : fraction(int'(cfg.late_hi_shift));

    if (used + late < used_lo) begin
      if (m_lookahead[c] > 1) m_lookahead[c]--;
      if (m_sample_exp[c] < 7) m_sample_exp[c]++;
    end else if (evicted >= late_hi) begin
      if (m_lookahead[c] > 1) m_lookahead[c]--;
    end else if (used + late >= used_hi && late >= late_hi) begin
      if (m_lookahead[c] < 16) m_lookahead[c]++;
      if (m_sample_exp[c] > 0) m_sample_exp[c]--;
    end else begin
      if (m_sample_exp[c] > 0) m_sample_exp[c]--;
    end
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic int take(ref int left, input int most);
    int n;
    n = (left < most) ? left : most;
    left -= n;
    return n;
  endfunction

  // Outputs against model after settling
  task automatic check_model(string what);
    repeat (8) @(posedge clk);
    #1;
    for (int c = 0; c < NumCores; c++) begin
      if (int'(lookahead[c]) != m_lookahead[c] || int'(sample_exp[c]) != m_sample_exp[c]) begin
        $display("ERROR %s: core %0d lookahead %0d sample_exp %0d, model %0d %0d", what, c,
                 lookahead[c], sample_exp[c], m_lookahead[c], m_sample_exp[c]);
        errors++;
      end
    end
  endtask

  // Events, 64 issues, check
  task automatic run_window(window_t w[NumCores], string what);
    window_t left   [NumCores];
    bit      busy;
    int      issues;
    left = w;
    busy = 1;
    while (busy) begin
      busy = 0;
      for (int c = 0; c < NumCores; c++) begin
        pbuf_cnt[c].used    = 2'(take(left[c].used, 2));
        pbuf_cnt[c].late    = 2'(take(left[c].late_pbuf, 2));
        str_cnt[c].late     = 1'(take(left[c].late_str, 1));
        pbuf_cnt[c].evicted = 2'(take(left[c].evicted, 2));
        busy |= (pbuf_cnt[c].used != 0) || (pbuf_cnt[c].late != 0) || (str_cnt[c].late != 0) ||
                (pbuf_cnt[c].evicted != 0);
      end
      @(posedge clk);
      #1;
    end
    pbuf_cnt = '0;
    str_cnt  = '0;

    issues   = 0;
    while (issues < WindowIssues) begin
      for (int c = 0; c < NumCores; c++) issued[c].issued = 2'd2;
      issues += 2;
      @(posedge clk);
      #1;
    end
    issued = '0;

    for (int c = 0; c < NumCores; c++) model_window(c, w[c]);
    check_model(what);
  endtask

  function automatic window_t make_window(int used, int late_pbuf, int late_str, int evicted);
    window_t w;
    w.used      = used;
    w.late_pbuf = late_pbuf;
    w.late_str  = late_str;
    w.evicted   = evicted;
    return w;
  endfunction

  // One window on every core
  task automatic run_even_window(int used, int late_pbuf, int late_str, int evicted, string what);
    window_t w[NumCores];
    for (int c = 0; c < NumCores; c++) w[c] = make_window(used, late_pbuf, late_str, evicted);
    run_window(w, what);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Late windows raise
  task automatic test_late_raise();
    for (int i = 0; i < 4; i++) run_even_window(0, 48, 16, 0, $sformatf("all-late window %0d", i));
    if (m_lookahead[0] != 12) begin
      $display("ERROR late_raise: model lookahead %0d after four late windows, expected 12",
               m_lookahead[0]);
      errors++;
    end
  endtask

  // Unused windows lower
  task automatic test_unused_lower();
    for (int i = 0; i < 4; i++) run_even_window(10, 4, 1, 0, $sformatf("unused window %0d", i));
    if (m_lookahead[0] != 4 || m_sample_exp[0] != 6) begin
      $display("ERROR unused_lower: model %0d %0d after four unused windows, expected 4 6",
               m_lookahead[0], m_sample_exp[0]);
      errors++;
    end

    // Used plus late at used_lo
    run_even_window(20, 10, 2, 0, "used and late at used_lo");
    if (m_lookahead[0] != 4) begin
      $display("ERROR unused_lower: lookahead fell with used plus late at used_lo");
      errors++;
    end
  endtask

  // Shifts of 7 and more keep late_hi at one, so a window without evicted lines
  // can raise the lookahead and a single evicted line lowers it.
  task automatic test_late_hi_clamp();
    string at;
    for (int shift = 6; shift <= 15; shift += 3) begin
      cfg.late_hi_shift = 4'(shift);
      at                = $sformatf(" at late_hi_shift %0d", shift);
      run_even_window(50, 2, 0, 0, {"late window", at});
      run_even_window(50, 0, 0, 0, {"window without late lines", at});
      run_even_window(50, 8, 0, 1, {"window with one evicted line", at});
    end
    if (m_lookahead[0] != 8 || int'(lookahead[0]) != 8) begin
      $display("ERROR late_hi_clamp: lookahead %0d, model %0d, expected 8", lookahead[0],
               m_lookahead[0]);
      errors++;
    end
  endtask

  // Random windows and thresholds
  task automatic test_random();
    window_t w[NumCores];
    for (int i = 0; i < 200; i++) begin
      if (i % 20 == 0) begin
        cfg.used_hi_shift = 4'($urandom_range(0, 8));
        cfg.used_lo_shift = 4'($urandom_range(0, 8));
        cfg.late_hi_shift = 4'($urandom_range(0, 8));
      end
      for (int c = 0; c < NumCores; c++) begin
        w[c] = make_window(
            $urandom_range(
                0, 80
            ),
            $urandom_range(
                0, 64
            ),
            $urandom_range(
                0, 30
            ),
            ($urandom_range(
                0, 3
            ) == 0) ? $urandom_range(
                0, 40) : 0
        );
      end
      run_window(w, $sformatf("random window %0d", i));
    end
  endtask

  // Same step on every core
  task automatic drive_cycle(int issues, int used);
    for (int c = 0; c < NumCores; c++) begin
      issued[c].issued = 2'(issues);
      pbuf_cnt[c].used = 2'(used);
    end
    @(posedge clk);
    #1;
    issued   = '0;
    pbuf_cnt = '0;
  endtask

  // Events of the cycle in which the 64th issue is counted belong to the
  // closing window, and those of the next cycle to the next window. With
  // used_lo at 32, either mistake moves the lookahead.
  task automatic test_p20_closing_cycle();
    for (int i = 0; i < 31; i++) drive_cycle(2, (i < 15) ? 2 : 0);
    drive_cycle(2, 2);
    for (int c = 0; c < NumCores; c++) model_window(c, make_window(32, 0, 0, 0));
    check_model("window closed with two hits in its closing cycle");

    drive_cycle(0, 2);
    for (int i = 0; i < 15; i++) drive_cycle(2, 2);
    for (int i = 0; i < 17; i++) drive_cycle(2, 0);
    for (int c = 0; c < NumCores; c++) model_window(c, make_window(32, 0, 0, 0));
    check_model("window with two hits in the cycle after the previous one closed");

    // A closing step of two from 63 carries one issue into the next window.
    drive_cycle(1, 0);
    for (int i = 0; i < 31; i++) drive_cycle(2, 0);
    drive_cycle(2, 2);
    for (int c = 0; c < NumCores; c++) model_window(c, make_window(2, 0, 0, 0));
    check_model("window closed by a step from 63");
    for (int i = 0; i < 31; i++) drive_cycle(2, (i < 15) ? 2 : 0);
    drive_cycle(1, 2);
    for (int c = 0; c < NumCores; c++) model_window(c, make_window(32, 0, 0, 0));
    check_model("window after a carried issue");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string       test;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", test)) test = "late_raise";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    cfg               = '0;
    cfg.used_hi_shift = 4'd2;
    cfg.used_lo_shift = 4'd1;
    cfg.late_hi_shift = 4'd2;
    cfg.sample_exp    = 3'd2;
    cfg.lookahead     = 5'd8;
    issued            = '0;
    pbuf_cnt          = '0;
    str_cnt           = '0;
    errors            = 0;
    cycle             = 0;
    for (int c = 0; c < NumCores; c++) begin
      m_lookahead[c]  = 8;
      m_sample_exp[c] = 2;
    end

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    #1;
    for (int c = 0; c < NumCores; c++) begin
      if (int'(lookahead[c]) != 8 || int'(sample_exp[c]) != 2) begin
        $display("ERROR core %0d reset values %0d %0d, expected 8 2", c, lookahead[c],
                 sample_exp[c]);
        errors++;
      end
    end

    case (test)
      "late_raise":        test_late_raise();
      "unused_lower":      test_unused_lower();
      "random":            test_random();
      "late_hi_clamp":     test_late_hi_clamp();
      "p20_closing_cycle": test_p20_closing_cycle();
      default: begin
        $display("ERROR unknown test %s", test);
        errors++;
      end
    endcase

    if (errors != 0) begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "%0d errors", errors);
    end
    passed = 1'b1;
    $finish;
  end

  final begin
    if (passed) $display("TEST PASSED");
  end

endmodule
