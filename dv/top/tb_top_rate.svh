// ============================================================================
// tb_top_rate.svh : Record rate with new addresses and a full index
// ============================================================================

// ==========================================================================
// Metadata writes by kind
// ==========================================================================

// AW handshakes and W beats of history and index-table bursts, over the run and over the
// measured window of sat_window
bit              rate_count_on;
longint unsigned rate_hist_aws;
longint unsigned rate_hist_beats;
longint unsigned rate_table_aws;
longint unsigned rate_table_beats;
longint unsigned rate_other_aws;
longint unsigned rate_window_hist_aws;
longint unsigned rate_window_hist_beats;
longint unsigned rate_window_table_aws;
longint unsigned rate_window_table_beats;

localparam int unsigned RateHistWriteIds = Cfg.AxiWriteIds - Cfg.AxiIndexWriteIds;

always @(posedge clk) begin
  if (rst_ni && rate_count_on && axi_req.aw_valid === 1'b1 && axi_rsp.aw_ready === 1'b1) begin
    phys_addr_t  table_end;
    int unsigned beats;
    table_end = sh_table_base + (phys_addr_t'(1) << (sh_table_log2 + 8));
    beats     = int'(axi_req.aw.len) + 1;
    if (axi_req.aw.addr >= sh_table_base && axi_req.aw.addr < table_end) begin
      rate_table_aws++;
      rate_table_beats += beats;
      if (sat_measure) begin
        rate_window_table_aws++;
        rate_window_table_beats += beats;
      end
      if (int'(axi_req.aw.id) < RateHistWriteIds)
        tb_error($sformatf(
                 "index-table AW %h on write ID %0d, a history ID", axi_req.aw.addr, axi_req.aw.id
                 ));
    end else if (ring_owner(axi_req.aw.addr) >= 0) begin
      rate_hist_aws++;
      rate_hist_beats += beats;
      if (sat_measure) begin
        rate_window_hist_aws++;
        rate_window_hist_beats += beats;
      end
      if (int'(axi_req.aw.id) >= RateHistWriteIds)
        tb_error($sformatf(
                 "history AW %h on write ID %0d, an index-table ID", axi_req.aw.addr, axi_req.aw.id
                 ));
    end else begin
      rate_other_aws++;
    end
  end
end

task automatic rate_count_start();
  rate_hist_aws           = 0;
  rate_hist_beats         = 0;
  rate_table_aws          = 0;
  rate_table_beats        = 0;
  rate_other_aws          = 0;
  rate_window_hist_aws    = 0;
  rate_window_hist_beats  = 0;
  rate_window_table_aws   = 0;
  rate_window_table_beats = 0;
  rate_count_on           = 1'b1;
endtask

// ==========================================================================
// Four records per cycle of new addresses
// ==========================================================================

localparam int unsigned RateRecordsPerCycle = 4;
localparam line_addr_t RateRegion = DataRegion + (line_addr_t'(40) << 28);

// Record n of the trace. An odd multiplier permutes the 24 low bits, so no address repeats
// within 2^24 records and the records spread evenly over the index sets.
function automatic line_addr_t rate_line(int unsigned index);
  logic [31:0] scrambled = index * 32'h9E37_79B1;
  return RateRegion + line_addr_t'(scrambled[23:0]);
endfunction

// Every core records in always mode at a pinned sampling rate of 1/4, and the cores retire four
// new addresses per cycle between them, round robin, with no lookup. The sampled updates fill
// the index within about IndexEntries cycles, after which they evict entries, and the victims
// meet the history bursts at the AXI write channel. The subordinate takes AW, W and AR in every
// cycle. Victims and fills beyond the metadata bandwidth may be dropped and counted, records
// never.
task automatic test_record_rate_new(input longint unsigned window);
  int unsigned            gap;
  longint unsigned        warm;
  longint unsigned        length;
  longint unsigned        start;
  longint unsigned        dropped_start = 0;
  longint unsigned        dropped_end = 0;
  longint unsigned        window_dropped;
  longint unsigned        victims;
  string                  per_core = "";
  logic            [31:0] value;
  logic            [31:0] victims_written;
  logic            [31:0] victims_dropped;
  counters_t              snap;
  warm = Cfg.IndexEntries + 1000;
  if ($value$plusargs("window=%d", window));
  if ($value$plusargs("warm=%d", warm));
  if (NumCores % RateRecordsPerCycle != 0) begin
    tb_error(
        $sformatf(
        "rate: %0d cores cannot share %0d records per cycle evenly", NumCores, RateRecordsPerCycle
        ));
    return;
  end
  gap = NumCores / RateRecordsPerCycle;

  // Subordinate without backpressure
  axi_aw_ready_pct = 100;
  axi_w_ready_pct  = 100;
  axi_ar_ready_pct = 100;
  axi_b_lat_min    = 2;
  axi_b_lat_max    = 12;
  axi_r_lat_min    = 4;
  axi_r_lat_max    = 30;
  axi_r_gap_pct    = 0;

  // Always mode, sampling pinned at 1/4
  init_block(2'd1, 12, 2, 16, 0);
  wait_cycles(4);
  for (int c = 0; c < NumCores; c++) begin
    reg_read(core_reg(c, CoreStatus), value);
    if (value[14:12] != 3'd2)
      tb_error($sformatf("rate: core %0d samples at exponent %0d with 2 pinned", c, value[14:12]));
    reg_read(core_reg(c, CntRecDropped), value);
    dropped_start += value;
  end
  rate_count_start();

  // Counters of the window
  sat_regs.delete();
  sat_add(RegUpdSampled, "UPD_SAMPLED", -1, SatOther);
  sat_add(RegUpdDropped, "UPD_DROPPED", -1, SatDrop);
  sat_add(RegFills, "FILLS", -1, SatOther);
  sat_add(RegFillsDropped, "FILLS_DROPPED", -1, SatDrop);
  sat_add(RegVictimsWr, "VICTIMS_WRITTEN", -1, SatOther);
  sat_add(RegVictimsDrop, "VICTIMS_DROPPED", -1, SatDrop);
  sat_add(RegStrayOrError, "STRAY_OR_ERROR", -1, SatDrop);
  sat_add(RegMarksDropped, "MARKS_DROPPED", -1, SatDrop);
  for (int c = 0; c < NumCores; c++) begin
    sat_add(core_reg(c, CntRecords), "RECORDS", c, SatRecords);
    sat_add(core_reg(c, CntRecDropped), "REC_DROPPED", c, SatDrop);
    sat_add(core_reg(c, CntDuplicates), "DUPLICATES", c, SatDrop);
  end

  // Trace: record n goes to core n mod NumCores, and each core retires every gap cycles,
  // staggered so that four cores retire in every cycle. It outlasts the window and the reads.
  length = (warm + window + 2 * 8 * sat_regs.size() + 1000) / gap;
  for (int c = 0; c < NumCores; c++) begin
    if (c % gap != 0) push_op(c, OpIdle, '0, 16'h1, 16'h1, 1'b0, c % gap);
    for (longint unsigned j = 0; j < length; j++)
    push_op(c, OpRetire, rate_line(int'(j * NumCores + c)), 16'h1, 16'h1, 1'b0, gap);
  end
  wait_cycles(int'(warm));

  sat_read(1'b0);
  start = cycle + 1;
  sat_window(window);
  sat_read(1'b1);
  for (int c = 0; c < NumCores; c++) begin
    if (core_q[c].size() == 0) tb_error($sformatf("rate: core %0d ran out of trace", c));
  end
  clear_cores();

  // Window figures
  sat_figures("rate", window, start);
  sat_report("rate", 1'b0);
  window_dropped = sat_delta("REC_DROPPED");
  for (int c = 0; c < NumCores; c++)
    per_core = {per_core, $sformatf(" %0d", sat_core_delta("REC_DROPPED", c))};
  victims = sat_delta("VICTIMS_WRITTEN") + sat_delta("VICTIMS_DROPPED");
  tb_info($sformatf(
          "rate: %0d records presented in %0d cycles, RECORDS +%0d, REC_DROPPED +%0d (per core%s)",
          sat_retires,
          sat_cycles,
          sat_delta(
              "RECORDS"
          ),
          window_dropped,
          per_core
          ));
  tb_info($sformatf(
          "rate: UPD_SAMPLED %0d at the window's start for %0d index entries, VICTIMS_WRITTEN +%0d, VICTIMS_DROPPED +%0d, FILLS +%0d, FILLS_DROPPED +%0d, UPD_DROPPED +%0d",
          sat_total(
              "UPD_SAMPLED", 1'b0
          ),
          Cfg.IndexEntries,
          sat_delta(
              "VICTIMS_WRITTEN"
          ),
          sat_delta(
              "VICTIMS_DROPPED"
          ),
          sat_delta(
              "FILLS"
          ),
          sat_delta(
              "FILLS_DROPPED"
          ),
          sat_delta(
              "UPD_DROPPED"
          )
          ));
  tb_info($sformatf(
          "rate: window AWs %0d history (%0d W beats, %0.3f per cycle), %0d index-table (%0d W beats, %0.3f per cycle)",
          rate_window_hist_aws,
          rate_window_hist_beats,
          real'(rate_window_hist_beats) / real'(sat_cycles),
          rate_window_table_aws,
          rate_window_table_beats,
          real'(rate_window_table_beats) / real'(sat_cycles)
          ));

  // The case is reached only with four retires per cycle into a full index
  if (sat_retires * 100 < sat_cycles * RateRecordsPerCycle * 99)
    tb_error($sformatf(
             "rate: %0d retires in %0d cycles, the trace did not present %0d per cycle",
             sat_retires,
             sat_cycles,
             RateRecordsPerCycle
             ));
  if (sat_total("UPD_SAMPLED", 1'b0) < Cfg.IndexEntries)
    tb_error($sformatf(
             "rate: case not reached, %0d sampled updates before the window for %0d index entries",
             sat_total(
                 "UPD_SAMPLED", 1'b0
             ),
             Cfg.IndexEntries
             ));
  if (victims == 0) tb_error("rate: case not reached, no victim written or dropped in the window");

  // Records: none dropped, four per cycle
  if (window_dropped != 0)
    tb_error($sformatf(
             "rate: REC_DROPPED rose by %0d over the %0d-cycle window, no record may be dropped",
             window_dropped,
             sat_cycles
             ));
  if (sat_record_rate() * 100.0 < real'(RateRecordsPerCycle) * 99.0)
    tb_error($sformatf(
             "rate: %0.3f records per cycle, target %0d", sat_record_rate(), RateRecordsPerCycle));

  // Accounting at rest
  wait_idle(100_000);
  wait_cycles(400);
  read_counters_settled(snap);
  check_counters(snap, 1'b1);
  dropped_end = sum_counter(snap, CntRecDropped);
  reg_read(RegVictimsWr, victims_written);
  reg_read(RegVictimsDrop, victims_dropped);
  tb_info($sformatf(
          "rate: at the end VICTIMS_WRITTEN %0d, VICTIMS_DROPPED %0d, REC_DROPPED +%0d since the invalidate-all, AWs %0d history (%0d beats) and %0d index-table (%0d beats), %0d elsewhere",
          victims_written,
          victims_dropped,
          dropped_end - dropped_start,
          rate_hist_aws,
          rate_hist_beats,
          rate_table_aws,
          rate_table_beats,
          rate_other_aws
          ));
  rate_count_on = 1'b0;
  if (dropped_end != dropped_start)
    tb_error($sformatf(
             "rate: REC_DROPPED rose by %0d over the run after the invalidate-all",
             dropped_end - dropped_start
             ));
  if (rate_other_aws != 0)
    tb_error($sformatf("rate: %0d AWs outside the table and the rings", rate_other_aws));
  check_history_rings();
  u_score.check_table(NumCores);
endtask
