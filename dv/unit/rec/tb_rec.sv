// ============================================================================
// tb_rec.sv : Unit testbench of the per-core retire recorder
// ============================================================================

module tb_rec;
  import dpf_pkg::*;

  // ==========================================================================
  // Parameters and signals
  // ==========================================================================

  localparam dpf_cfg_t Cfg = DefaultCfg;
  localparam int unsigned FifoDepth = Cfg.RecFifoDepth;
  localparam int unsigned Watchdog = 200000;

  logic        clk;
  logic        rst_n;
  retire_req_t retire;
  hint_req_t   hint;
  logic        port_ready;
  rec_mode_e   mode;
  logic        rec_active;
  logic        rec_valid;
  rec_entry_t  rec;
  logic        rec_ready;
  logic        idle;
  rec_cnt_t    cnt;

  string       test_name;
  bit          passed;
  int unsigned seed;
  int unsigned errors;
  int unsigned cycle;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  dpf_rec #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_n),
    .retire_i    (retire),
    .hint_i      (hint),
    .port_ready_i(port_ready),
    .mode_i      (mode),
    .rec_active_i(rec_active),
    .rec_valid_o (rec_valid),
    .rec_o       (rec),
    .rec_ready_i (rec_ready),
    .idle_o      (idle),
    .cnt_o       (cnt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // A hint of cycle t counts for retires of t+1 on. Duplicates are checked
  // against the last four recorded lines before the FIFO-full check, and a full
  // FIFO drops and counts. The record is decided one cycle after its handshake,
  // against the FIFO as it stands in that cycle.
  int unsigned model_depth;
  rec_entry_t  model_fifo       [$];
  line_addr_t  model_recent     [$];
  logic        stage_valid;
  logic        stage_gated;
  rec_entry_t  stage_entry;
  rec_cnt_t    expect_cnt;
  int unsigned total_records;
  int unsigned total_dropped;
  int unsigned total_duplicates;
  int unsigned total_gated;
  int unsigned total_popped;
  int unsigned seen_records;
  int unsigned seen_dropped;
  int unsigned seen_duplicates;
  int unsigned seen_gated;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  always @(posedge clk) begin
    int unsigned count_before;
    logic        duplicate;
    rec_cnt_t    next_cnt;
    cycle++;
    if (!rst_n) begin
      model_depth = 0;
      model_fifo.delete();
      model_recent.delete();
      stage_valid = 1'b0;
      expect_cnt  = '0;
    end else begin
      // Outputs of this cycle
      if (cnt !== expect_cnt) begin
        fail($sformatf("counter pulses %b, expected %b", cnt, expect_cnt));
      end
      seen_records += cnt.records;
      seen_dropped += cnt.dropped;
      seen_duplicates += cnt.duplicates;
      seen_gated += cnt.gated;
      if (rec_valid !== (model_fifo.size() != 0)) begin
        fail($sformatf("rec_valid %b with %0d records in the model", rec_valid, model_fifo.size()));
      end
      if (idle !== ((model_fifo.size() == 0) && !stage_valid)) begin
        fail($sformatf("idle %b, model FIFO %0d stage %b", idle, model_fifo.size(), stage_valid));
      end
      count_before = model_fifo.size();
      if (rec_valid && (model_fifo.size() != 0)) begin
        if (rec !== model_fifo[0]) begin
          fail($sformatf(
               "record %h/%h/%h, expected %h/%h/%h",
               rec.addr,
               rec.asid,
               rec.vmid,
               model_fifo[0].addr,
               model_fifo[0].asid,
               model_fifo[0].vmid
               ));
        end
        if (rec_ready) begin
          void'(model_fifo.pop_front());
          total_popped++;
        end
      end

      // Last cycle's record decided
      next_cnt = '0;
      if (stage_valid) begin
        if (stage_gated) begin
          next_cnt.gated = 1'b1;
          total_gated++;
        end else begin
          duplicate = 1'b0;
          foreach (model_recent[i]) begin
            if (model_recent[i] == stage_entry.addr) begin
              duplicate = 1'b1;
            end
          end
          if (duplicate) begin
            next_cnt.duplicates = 1'b1;
            total_duplicates++;
          end else if (count_before == FifoDepth) begin
            next_cnt.dropped = 1'b1;
            total_dropped++;
          end else begin
            next_cnt.records = 1'b1;
            total_records++;
            model_fifo.push_back(stage_entry);
            model_recent.push_back(stage_entry.addr);
            if (model_recent.size() > 4) begin
              void'(model_recent.pop_front());
            end
          end
        end
      end
      expect_cnt = next_cnt;

      // Capture of this cycle's retire
      stage_valid = retire.valid && port_ready && rec_active
                 && ((mode == RecAlways) || (mode == RecHinted));
      stage_gated = !((mode == RecAlways) || (model_depth != 0));
      stage_entry = '{addr: retire.addr, asid: retire.asid, vmid: retire.vmid};

      // Hint depth, every mode
      if (hint.valid && port_ready) begin
        if (hint.is_end) begin
          if (model_depth != 0) model_depth--;
        end else if (model_depth != 255) begin
          model_depth++;
        end
      end
    end
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  // Inputs after the edge
  task automatic drive(input logic rvalid, input line_addr_t addr, input logic hvalid,
                       input logic hend);
    retire.valid <= rvalid;
    retire.addr  <= addr;
    retire.asid  <= asid_t'(addr[15:0] ^ 16'h1234);
    retire.vmid  <= vmid_t'(addr[23:8]);
    hint.valid   <= hvalid;
    hint.is_end  <= hend;
    @(posedge clk);
    #1;
  endtask

  task automatic idle_cycles(input int unsigned n);
    repeat (n) drive(1'b0, '0, 1'b0, 1'b0);
  endtask

  task automatic drain_fifo();
    rec_ready <= 1'b1;
    idle_cycles(FifoDepth + 4);
  endtask

  // Counts since last call
  int unsigned mark_records;
  int unsigned mark_gated;
  int unsigned mark_duplicates;
  int unsigned mark_dropped;

  task automatic mark();
    mark_records    = seen_records;
    mark_gated      = seen_gated;
    mark_duplicates = seen_duplicates;
    mark_dropped    = seen_dropped;
  endtask

  task automatic expect_delta(input string what, input int unsigned records,
                              input int unsigned gated, input int unsigned duplicates,
                              input int unsigned dropped);
    idle_cycles(3);
    if ((seen_records - mark_records != records) || (seen_gated - mark_gated != gated)
        || (seen_duplicates - mark_duplicates != duplicates)
        || (seen_dropped - mark_dropped != dropped)) begin
      fail($sformatf(
           "%s: records %0d gated %0d duplicates %0d dropped %0d, expected %0d %0d %0d %0d",
           what,
           seen_records - mark_records,
           seen_gated - mark_gated,
           seen_duplicates - mark_duplicates,
           seen_dropped - mark_dropped,
           records,
           gated,
           duplicates,
           dropped
           ));
    end
    mark();
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_mode_gating();
    rec_ready <= 1'b1;
    mark();

    // Off and always
    mode <= RecOff;
    for (int i = 0; i < 4; i++) drive(1'b1, line_addr_t'(100 + i), 1'b0, 1'b0);
    expect_delta("mode off", 0, 0, 0, 0);
    mode <= RecAlways;
    for (int i = 0; i < 4; i++) drive(1'b1, line_addr_t'(200 + i), 1'b0, 1'b0);
    expect_delta("mode always", 4, 0, 0, 0);

    // Zero depth, same-cycle hint
    mode <= RecHinted;
    drive(1'b1, line_addr_t'(300), 1'b0, 1'b0);
    expect_delta("hinted depth 0", 0, 1, 0, 0);
    drive(1'b1, line_addr_t'(301), 1'b1, 1'b0);
    drive(1'b1, line_addr_t'(302), 1'b0, 1'b0);
    expect_delta("hint in the retire cycle", 1, 1, 0, 0);

    // Nested hints
    drive(1'b0, '0, 1'b1, 1'b0);
    drive(1'b1, line_addr_t'(303), 1'b1, 1'b1);
    drive(1'b1, line_addr_t'(304), 1'b0, 1'b0);
    expect_delta("nested hints", 2, 0, 0, 0);

    // Last end still passes
    drive(1'b1, line_addr_t'(305), 1'b1, 1'b1);
    drive(1'b1, line_addr_t'(306), 1'b1, 1'b1);
    drive(1'b1, line_addr_t'(307), 1'b0, 1'b0);
    expect_delta("hint ends", 1, 2, 0, 0);

    // Extra ends, mode off
    drive(1'b0, '0, 1'b1, 1'b1);
    drive(1'b0, '0, 1'b1, 1'b1);
    mode <= RecOff;
    drive(1'b0, '0, 1'b1, 1'b0);
    mode <= RecHinted;
    drive(1'b1, line_addr_t'(308), 1'b0, 1'b0);
    expect_delta("depth floor and counting while off", 1, 0, 0, 0);

    // Saturation at 255
    for (int i = 0; i < 300; i++) drive(1'b0, '0, 1'b1, 1'b0);
    for (int i = 0; i < 255; i++) drive(1'b0, '0, 1'b1, 1'b1);
    drive(1'b1, line_addr_t'(309), 1'b0, 1'b0);
    expect_delta("depth saturates at 255", 0, 1, 0, 0);
  endtask

  task automatic test_duplicates();
    rec_ready <= 1'b1;
    mode      <= RecAlways;
    mark();
    drive(1'b1, line_addr_t'(1), 1'b0, 1'b0);
    drive(1'b1, line_addr_t'(2), 1'b0, 1'b0);
    drive(1'b1, line_addr_t'(1), 1'b0, 1'b0);
    drive(1'b1, line_addr_t'(3), 1'b0, 1'b0);
    drive(1'b1, line_addr_t'(4), 1'b0, 1'b0);
    drive(1'b1, line_addr_t'(1), 1'b0, 1'b0);
    expect_delta("repeats within four", 4, 0, 2, 0);
    drive(1'b1, line_addr_t'(5), 1'b0, 1'b0);
    drive(1'b1, line_addr_t'(1), 1'b0, 1'b0);
    drive(1'b1, line_addr_t'(2), 1'b0, 1'b0);
    drive(1'b1, line_addr_t'(5), 1'b0, 1'b0);
    expect_delta("repeat five back", 3, 0, 1, 0);

    // A dropped record is not recorded, so it is no duplicate afterwards.
    rec_ready <= 1'b0;
    for (int i = 0; i < FifoDepth + 1; i++) drive(1'b1, line_addr_t'(1000 + i), 1'b0, 1'b0);
    expect_delta("fill to drop", FifoDepth, 0, 0, 1);
    drain_fifo();
    drive(1'b1, line_addr_t'(1000 + FifoDepth), 1'b0, 1'b0);
    expect_delta("dropped line recorded later", 1, 0, 0, 0);

    // Duplicate is checked before full
    rec_ready <= 1'b0;
    for (int i = 0; i < FifoDepth; i++) drive(1'b1, line_addr_t'(2000 + i), 1'b0, 1'b0);
    drive(1'b1, line_addr_t'(2000 + FifoDepth - 1), 1'b0, 1'b0);
    drive(1'b1, line_addr_t'(3000), 1'b0, 1'b0);
    expect_delta("duplicate before full", FifoDepth, 0, 1, 1);
    drain_fifo();
  endtask

  task automatic test_fifo_full();
    rec_ready <= 1'b0;
    mode      <= RecAlways;
    mark();
    for (int i = 0; i < 20; i++) drive(1'b1, line_addr_t'(5000 + i), 1'b0, 1'b0);
    expect_delta("full FIFO drops", FifoDepth, 0, 0, 20 - FifoDepth);

    // Pop every second cycle
    for (int i = 0; i < 40; i++) begin
      rec_ready <= i[0];
      drive(1'b1, line_addr_t'(6000 + i), 1'b0, 1'b0);
    end
    drain_fifo();
    mark();
  endtask

  task automatic test_inactive();
    rec_ready <= 1'b1;
    mode      <= RecAlways;
    mark();
    rec_active <= 1'b0;
    for (int i = 0; i < 5; i++) drive(1'b1, line_addr_t'(7000 + i), 1'b0, 1'b0);
    expect_delta("rec_active low", 0, 0, 0, 0);
    rec_active <= 1'b1;
    port_ready <= 1'b0;
    for (int i = 0; i < 5; i++) drive(1'b1, line_addr_t'(7100 + i), 1'b0, 1'b0);

    // Stalled hint is no transfer
    mode <= RecHinted;
    drive(1'b0, '0, 1'b1, 1'b0);
    port_ready <= 1'b1;
    drive(1'b1, line_addr_t'(7200), 1'b0, 1'b0);
    expect_delta("port_ready low", 0, 1, 0, 0);

    // Inactive hinted mode counts nothing
    rec_active <= 1'b0;
    drive(1'b1, line_addr_t'(7201), 1'b0, 1'b0);
    expect_delta("inactive hinted", 0, 0, 0, 0);
    rec_active <= 1'b1;
  endtask

  task automatic test_random();
    for (int i = 0; i < 20000; i++) begin
      if ($urandom_range(0, 99) < 2) begin
        mode <= rec_mode_e'($urandom_range(0, 3));
      end
      rec_active <= ($urandom_range(0, 99) < 90);
      port_ready <= ($urandom_range(0, 99) < 95);
      rec_ready  <= ($urandom_range(0, 99) < 60);
      drive($urandom_range(0, 99) < 80, line_addr_t'($urandom_range(0, 12)), $urandom_range(0, 99
            ) < 10, $urandom_range(0, 1) == 1);
    end
    drain_fifo();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors     = 0;
    rst_n      = 1'b0;
    retire     = '0;
    hint       = '0;
    port_ready = 1'b0;
    mode       = RecAlways;
    rec_active = 1'b1;
    rec_ready  = 1'b1;
    repeat (3) @(posedge clk);
    #1;
    rst_n <= 1'b1;
    @(posedge clk);
    #1;
    port_ready <= 1'b1;
    idle_cycles(2);
    case (test_name)
      "mode_gating":     test_mode_gating();
      "duplicates":      test_duplicates();
      "fifo_full":       test_fifo_full();
      "inactive":        test_inactive();
      "random":          test_random();
      "random_seed_two": test_random();
      default:           $fatal(1, "unknown test %s", test_name);
    endcase
    idle_cycles(4);
    if (total_records != seen_records || total_dropped != seen_dropped
        || total_duplicates != seen_duplicates || total_gated != seen_gated) begin
      fail("counter totals differ from the model");
    end
    if (model_fifo.size() != 0) fail("records left in the FIFO");
    $display("records %0d dropped %0d duplicates %0d gated %0d popped %0d", total_records,
             total_dropped, total_duplicates, total_gated, total_popped);
    if (total_records == 0 && test_name != "inactive") fail("no record was recorded");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    passed = 1'b1;
    $finish;
  end

  // Printed after the simulator's own finish line, so that it is the last line.
  final begin
    if (passed) $display("TEST PASSED");
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", Watchdog);
  end

endmodule
