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
  logic        mark_direct;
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
    .mark_o      (mark_direct),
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
  // against the FIFO as it stands in that cycle. An end hint that returns the
  // depth to zero in hinted mode ends a region, decided with the record of
  // its own cycle. It marks the last recorded record, or goes to the
  // combiner directly when no record is left in the FIFO, provided a record
  // was recorded in hinted mode since the last return to zero.
  int unsigned model_depth;
  bit          region_end;
  bit          region_mark_ok;
  bit          region_recorded;
  int unsigned total_marks;
  int unsigned seen_marks;
  line_addr_t  mark_log         [$];

  // Stands in the mark log for a mark sent without a record
  localparam line_addr_t DirectMark = '0;
  rec_entry_t  model_fifo       [$];
  line_addr_t  model_recent     [$];
  logic        stage_valid;
  logic        stage_gated;
  logic        stage_hinted;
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
    logic        popped;
    logic        pushed;
    logic        mark_fire;
    logic        expect_direct;
    rec_cnt_t    next_cnt;
    cycle++;
    if (!rst_n) begin
      model_depth = 0;
      model_fifo.delete();
      model_recent.delete();
      stage_valid     = 1'b0;
      expect_cnt      = '0;
      region_end      = 1'b0;
      region_mark_ok  = 1'b0;
      region_recorded = 1'b0;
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
      popped       = 1'b0;
      if (rec_valid && (model_fifo.size() != 0)) begin
        if (rec !== model_fifo[0]) begin
          fail($sformatf(
               "record %h/%h/%h mark %b, expected %h/%h/%h mark %b",
               rec.addr,
               rec.asid,
               rec.vmid,
               rec.mark,
               model_fifo[0].addr,
               model_fifo[0].asid,
               model_fifo[0].vmid,
               model_fifo[0].mark
               ));
        end
        if (rec_ready) begin
          void'(model_fifo.pop_front());
          total_popped++;
          popped = 1'b1;
          if (rec.mark) begin
            seen_marks++;
            mark_log.push_back(rec.addr);
          end
        end
      end

      // Last cycle's record decided
      next_cnt = '0;
      pushed   = 1'b0;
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
            pushed = 1'b1;
            model_fifo.push_back(stage_entry);
            model_recent.push_back(stage_entry.addr);
            if (model_recent.size() > 4) begin
              void'(model_recent.pop_front());
            end
          end
        end
      end
      expect_cnt = next_cnt;

      // Region end
      mark_fire = region_end && region_mark_ok && (region_recorded || (pushed && stage_hinted));
      expect_direct = mark_fire && !pushed
                   && ((count_before == 0) || ((count_before == 1) && popped));
      if (mark_direct !== expect_direct) begin
        fail($sformatf("mark_o %b, expected %b", mark_direct, expect_direct));
      end
      if (mark_direct) begin
        seen_marks++;
        mark_log.push_back(DirectMark);
      end
      if (mark_fire) begin
        total_marks++;
        if (!expect_direct) model_fifo[$].mark = 1'b1;
      end
      if (region_end) region_recorded = 1'b0;
      else if (pushed && stage_hinted) region_recorded = 1'b1;

      // Capture of this cycle's retire, reserved lines never
      stage_valid = retire.valid && port_ready && rec_active
                 && ((mode == RecAlways) || (mode == RecHinted))
                 && (retire.addr != EmptySlot) && (retire.addr != MarkSlot);
      stage_gated = !((mode == RecAlways) || (model_depth != 0));
      stage_hinted = (mode == RecHinted);
      stage_entry = '{mark: 1'b0, addr: retire.addr, asid: retire.asid, vmid: retire.vmid};

      // Hint depth, every mode
      region_end     = hint.valid && port_ready && hint.is_end && (model_depth == 1);
      region_mark_ok = (mode == RecHinted) && rec_active;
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

  // Marks seen since the log was cleared, each the address of the record that
  // carried it or DirectMark
  task automatic expect_marks(input string what, input line_addr_t expected[$]);
    drain_fifo();
    if (mark_log != expected) begin
      fail($sformatf("%s: marks %p, expected %p", what, mark_log, expected));
    end
    mark_log.delete();
  endtask

  task automatic begin_hint();
    drive(1'b0, '0, 1'b1, 1'b0);
  endtask

  task automatic end_hint();
    drive(1'b0, '0, 1'b1, 1'b1);
  endtask

  task automatic retire_line(input int unsigned addr);
    drive(1'b1, line_addr_t'(addr), 1'b0, 1'b0);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // The region's records wait in the FIFO, so the last one carries the mark
  task automatic test_mark_tail();
    mode      <= RecHinted;
    rec_ready <= 1'b0;
    mark_log.delete();
    begin_hint();
    retire_line(100);
    retire_line(101);
    retire_line(102);
    idle_cycles(2);
    end_hint();
    idle_cycles(2);
    expect_marks("end after the records, FIFO held", '{line_addr_t'(102)});

    // Tail marked while the FIFO pops every cycle
    rec_ready <= 1'b0;
    begin_hint();
    retire_line(110);
    retire_line(111);
    retire_line(112);
    rec_ready <= 1'b1;
    end_hint();
    expect_marks("end while the FIFO empties", '{line_addr_t'(112)});
  endtask

  // The region's records have left, so the mark goes to the combiner alone
  task automatic test_mark_direct();
    mode      <= RecHinted;
    rec_ready <= 1'b1;
    mark_log.delete();
    begin_hint();
    retire_line(200);
    retire_line(201);
    idle_cycles(4);
    end_hint();
    expect_marks("end with the FIFO empty", '{DirectMark});

    // Last record leaves in the cycle the end is decided
    rec_ready <= 1'b0;
    begin_hint();
    retire_line(210);
    rec_ready <= 1'b1;
    end_hint();
    expect_marks("end as the last record leaves", '{DirectMark});
  endtask

  // A retire in the end hint's cycle belongs to the region and carries the mark
  task automatic test_mark_same_cycle();
    mode      <= RecHinted;
    rec_ready <= 1'b0;
    mark_log.delete();
    begin_hint();
    retire_line(300);
    drive(1'b1, line_addr_t'(301), 1'b1, 1'b1);
    retire_line(302);
    expect_marks("retire with the end, FIFO held", '{line_addr_t'(301)});
    expect_delta("retire after the end is gated", 2, 1, 0, 0);

    rec_ready <= 1'b1;
    begin_hint();
    drive(1'b1, line_addr_t'(310), 1'b1, 1'b1);
    expect_marks("only retire with the end, FIFO popping", '{line_addr_t'(310)});

    // A begin and a retire in one cycle: the retire is gated, no mark
    drive(1'b1, line_addr_t'(320), 1'b1, 1'b0);
    end_hint();
    expect_marks("retire gated by the begin's cycle", '{});
  endtask

  // Only the outermost end marks
  task automatic test_mark_nested();
    mode      <= RecHinted;
    rec_ready <= 1'b0;
    mark_log.delete();
    begin_hint();
    retire_line(400);
    begin_hint();
    retire_line(401);
    end_hint();
    retire_line(402);
    idle_cycles(2);
    expect_marks("inner end", '{});
    rec_ready <= 1'b0;
    retire_line(403);
    end_hint();
    idle_cycles(2);
    expect_marks("outer end", '{line_addr_t'(403)});

    // Ends below zero mark nothing
    end_hint();
    end_hint();
    expect_marks("ends at depth zero", '{});
  endtask

  // No record recorded since the depth left zero, no mark
  task automatic test_mark_empty_region();
    mode      <= RecHinted;
    rec_ready <= 1'b1;
    mark_log.delete();
    retire_line(500);
    begin_hint();
    end_hint();
    expect_marks("begin and end only", '{});

    // Duplicates only
    begin_hint();
    retire_line(501);
    end_hint();
    begin_hint();
    retire_line(501);
    end_hint();
    expect_marks("second region of a duplicate", '{DirectMark});

    // Every retire dropped at a full FIFO, so the earlier region keeps the
    // only mark
    rec_ready <= 1'b0;
    mode      <= RecAlways;
    mark();
    for (int i = 0; i < FifoDepth; i++) drive(1'b1, line_addr_t'(510 + i), 1'b0, 1'b0);
    mode <= RecHinted;
    begin_hint();
    retire_line(530);
    retire_line(531);
    end_hint();
    expect_marks("region dropped at a full FIFO", '{});
    expect_delta("full FIFO", FifoDepth, 0, 0, 2);

    // Recording disabled through the region
    rec_active <= 1'b0;
    begin_hint();
    retire_line(540);
    end_hint();
    rec_active <= 1'b1;
    expect_marks("inactive region", '{});
  endtask

  // Always mode writes no mark, and a mark already requested survives a change
  task automatic test_mark_mode_change();
    rec_ready <= 1'b0;
    mark_log.delete();
    mode <= RecAlways;
    begin_hint();
    retire_line(600);
    end_hint();
    expect_marks("always mode", '{});

    // Hinted region finished in always mode
    mode      <= RecHinted;
    rec_ready <= 1'b0;
    begin_hint();
    retire_line(610);
    mode <= RecAlways;
    retire_line(611);
    end_hint();
    expect_marks("end in always mode", '{});

    // Region recorded in always mode and ended in hinted mode: only records
    // of hinted mode count
    rec_ready <= 1'b0;
    begin_hint();
    retire_line(620);
    mode <= RecHinted;
    idle_cycles(1);
    end_hint();
    expect_marks("always records, hinted end", '{});
    rec_ready <= 1'b0;
    mode      <= RecAlways;
    begin_hint();
    retire_line(630);
    mode <= RecHinted;
    retire_line(631);
    end_hint();
    expect_marks("hinted record after the change", '{line_addr_t'(631)});

    // A mark on a record in the FIFO stays through a change to always
    rec_ready <= 1'b0;
    begin_hint();
    retire_line(640);
    end_hint();
    mode <= RecAlways;
    retire_line(641);
    expect_marks("mark kept across the change", '{line_addr_t'(640)});
  endtask

  // The two reserved line addresses are never recorded or counted
  task automatic test_reserved_lines();
    rec_ready <= 1'b1;
    mode      <= RecAlways;
    mark();
    drive(1'b1, EmptySlot, 1'b0, 1'b0);
    drive(1'b1, MarkSlot, 1'b0, 1'b0);
    drive(1'b1, EmptySlot - 2, 1'b0, 1'b0);
    expect_delta("reserved lines", 1, 0, 0, 0);
    mode <= RecHinted;
    drive(1'b1, EmptySlot, 1'b0, 1'b0);
    expect_delta("reserved line at depth zero", 0, 0, 0, 0);
    mark_log.delete();
    begin_hint();
    drive(1'b1, MarkSlot, 1'b0, 1'b0);
    end_hint();
    expect_marks("region of a reserved line", '{});
  endtask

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
      "mark_tail":       test_mark_tail();
      "mark_direct":     test_mark_direct();
      "mark_same_cycle": test_mark_same_cycle();
      "mark_nested":     test_mark_nested();
      "mark_empty_region": test_mark_empty_region();
      "mark_mode_change": test_mark_mode_change();
      "reserved_lines":  test_reserved_lines();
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
    if (total_marks != seen_marks) begin
      fail($sformatf("%0d marks seen, %0d expected by the model", seen_marks, total_marks));
    end
    $display("records %0d dropped %0d duplicates %0d gated %0d popped %0d marks %0d",
             total_records, total_dropped, total_duplicates, total_gated, total_popped, total_marks);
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
