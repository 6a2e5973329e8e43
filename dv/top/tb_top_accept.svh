// ============================================================================
// tb_top_accept.svh : Range-scan acceptance runs and lookahead curve
// ============================================================================

// ==========================================================================
// End of trace
// ==========================================================================

// Cycles without an LLC request, AXI transfer or queued snoop that end a drain
localparam int unsigned DrainQuiet = 500;

// The generators have stopped lookups and retires. Wait until nothing is in flight and the
// block has been quiet for DrainQuiet cycles.
task automatic drain_trace(input int unsigned limit);
  int unsigned waited = 0;
  int unsigned quiet = 0;
  wait_idle(limit);
  while (quiet < DrainQuiet) begin
    @(posedge clk);
    waited++;
    if (llc_req[0].valid || llc_req[1].valid || axi_req.ar_valid || axi_req.aw_valid ||
        axi_req.w_valid || flights.size() != 0 || u_axi_check.reads_outstanding() != 0 ||
        u_axi_check.writes_outstanding() != 0 || snoop_q.size() != 0 || !cores_idle(NumCores))
      quiet = 0;
    else quiet++;
    if (waited > limit) begin
      tb_error($sformatf("trace not drained within %0d cycles (flights %0d)", limit, flights.size()));
      return;
    end
  end
  tb_info($sformatf("trace drained, %0d cycles after the generators went idle", waited));
endtask

// Each line the model still holds is looked up once by its core, with prefetching off so that
// a miss starts nothing. The scoreboard books a hit as held at the end and a miss as evicted.
task automatic probe_held_lines(input string name);
  key_t        keys[$];
  foreach (held[key]) keys.push_back(key);
  for (int c = 0; c < NumCores; c++) begin
    reg_write(core_reg(c, CoreCtrl), 32'(sh_mode[c]) | (32'(sh_rec_enable[c]) << 8));
  end
  wait_cycles(50);
  if (flights.size() != 0) tb_error($sformatf("%s: prefetch issued during the drain", name));
  u_score.end_probe = 1'b1;
  foreach (keys[i]) begin
    push_op(key_core(keys[i]), OpLookup, keys[i][LineAddrWidth-1:0], '0, '0, 1'b0, 0);
  end
  wait_idle(20_000);
  wait_cycles(10);
  u_score.end_probe = 1'b0;
  tb_info($sformatf(
          "%s: %0d lines held by the model probed, %0d still in the buffers",
          name,
          keys.size(),
          u_score.end_total(EndHeld)
          ));
endtask

// ==========================================================================
// Figures
// ==========================================================================

// Coverage counts demand lookups whose line the oracle finds recorded in some core's ring
// window at the lookup handshake, and the buffer hits among them. Accuracy counts buffer hits
// over prefetch requests seen on the LLC ports, and the same from the USED and ISSUED counters.
task automatic report_acceptance(input string name, input counters_t snap, input bit enforce);
  real                    coverage;
  real                    accuracy_tb;
  real                    accuracy_cnt;
  longint unsigned        loads = 0;
  longint unsigned        l1_hits = 0;
  logic            [31:0] evicted;
  longint unsigned        snoop_unsure = 0;
  logic            [31:0] filt_inflight;
  logic            [31:0] filt_held;
  logic            [31:0] filt_recent;
  logic            [31:0] filt_demand;
  probe_held_lines(name);
  coverage = stat_recurring == 0 ? 0.0 : real'(stat_recurring_hits) / real'(stat_recurring);
  accuracy_tb = stat_issued == 0 ? 0.0 : real'(stat_hits) / real'(stat_issued);
  accuracy_cnt = sum_counter(snap, CntIssued) == 0 ? 0.0 :
      real'(sum_counter(snap, CntUsed)) / real'(sum_counter(snap, CntIssued));
  for (int c = 0; c < NumCores; c++) begin
    if (l1_cache[c] != null) begin
      loads += l1_cache[c].accesses;
      l1_hits += l1_cache[c].hits;
    end
  end
  if (l1_filter)
    tb_info($sformatf(
            "%s: trace of L1 misses, %0d of %0d generated loads hit the L1 (%0d KB, %0d ways)",
            name,
            l1_hits,
            loads,
            L1Sets * L1Ways * 64 / 1024,
            L1Ways
            ));
  else tb_info($sformatf("%s: trace of every load, no L1", name));
  tb_info($sformatf(
          "%s: %0d demand lookups, %0d recurring within the ring windows, %0d of them hit, coverage %0.3f (target 0.70)",
          name,
          stat_lookups,
          stat_recurring,
          stat_recurring_hits,
          coverage
          ));
  tb_info($sformatf(
          "%s: issued %0d, used %0d, accuracy %0.3f testbench, %0.3f counters (target 0.75)",
          name,
          stat_issued,
          stat_hits,
          accuracy_tb,
          accuracy_cnt
          ));
  u_score.report_unused(name);
  u_score.report_shared(name);
  for (int c = 0; c < NumCores; c++) begin
    filt_inflight = snap[c][cnt_index(CntFiltInflight)];
    filt_held     = snap[c][cnt_index(CntFiltHeld)];
    filt_recent   = snap[c][cnt_index(CntFiltRecent)];
    filt_demand   = snap[c][cnt_index(CntFiltDemand)];
    tb_info($sformatf(
            "%s: core %0d filtered, in flight %0d, held %0d, recent %0d, demand %0d",
            name,
            c,
            filt_inflight,
            filt_held,
            filt_recent,
            filt_demand
            ));
  end
  // A line the model saw snooped may have been evicted first, so EVICTED can exceed the
  // testbench count by at most those snoops
  evicted = sum_counter(snap, CntEvicted);
  for (int c = 0; c < NumCores; c++) snoop_unsure += u_score.snoop_unsure[c];
  tb_info($sformatf(
          "%s: EVICTED counters %0d, testbench %0d evicted unused, %0d snoops of possibly evicted lines",
          name,
          evicted,
          u_score.end_total(EndEvicted),
          snoop_unsure
          ));
  if (u_score.end_total(EndEvicted) > longint'(evicted) ||
      u_score.end_total(EndEvicted) + snoop_unsure < longint'(evicted))
    tb_error($sformatf("%s: EVICTED counters disagree with the lines found evicted", name));
  u_score.report_origins(name);
  if (stat_recurring == 0 || stat_issued == 0) tb_error($sformatf("%s: nothing to measure", name));
  if (!enforce) tb_info($sformatf("%s: a measurement, the targets are not applied", name));
  if (enforce && coverage < 0.70) tb_error("coverage of recurring misses below 70%");
  if (enforce && (accuracy_tb < 0.75 || accuracy_cnt < 0.75)) tb_error("accuracy below 75%");
endtask

// Lookahead of every core, sampled from CORE_STATUS while a trace runs
longint unsigned lookahead_seen[17];

task automatic sample_lookahead(ref bit stop);
  logic [31:0] status;
  foreach (lookahead_seen[i]) lookahead_seen[i] = 0;
  while (!stop) begin
    for (int c = 0; c < NumCores && !stop; c++) begin
      reg_read(core_reg(c, CoreStatus), status);
      if (status[8:4] == 0 || status[8:4] > 16)
        tb_error($sformatf("core %0d lookahead %0d outside 1 to 16", c, status[8:4]));
      else lookahead_seen[status[8:4]]++;
    end
    wait_cycles(500);
  end
endtask

function automatic void report_lookahead(string name);
  longint unsigned samples = 0;
  real             mean = 0.0;
  string           line = "";
  foreach (lookahead_seen[i]) begin
    samples += lookahead_seen[i];
    mean += real'(i) * real'(lookahead_seen[i]);
    if (lookahead_seen[i] != 0) line = {line, $sformatf(" %0d:%0d", i, lookahead_seen[i])};
  end
  if (samples == 0) begin
    tb_error($sformatf("%s: no lookahead sample taken", name));
    return;
  end
  tb_info($sformatf(
          "%s: lookahead over %0d samples, mean %0.2f, by value%s",
          name,
          samples,
          mean / real'(samples),
          line
          ));
endfunction

// ==========================================================================
// Range scans
// ==========================================================================

// Lookahead pinned by a curve test or by +pin_lookahead, 0 leaves it to the throttle
int unsigned scan_lookahead = 0;

// 16-core range scans, hinted, 1/4 sampling
task automatic test_accept_scan();
  counters_t          snap;
  int unsigned        scans = 12;
  int unsigned        leaves = 1024;
  logic        [31:0] throttle;
  bit                 sampled = 1'b0;
  if ($value$plusargs("scans=%d", scans));
  if ($value$plusargs("pin_lookahead=%d", scan_lookahead));
  if (scan_lookahead > 16) tb_error($sformatf("pinned lookahead %0d above 16", scan_lookahead));
  u_score.expect_samples = 1'b1;
  init_block(2'd2, 10, 2, 8, 4);

  // Sampling stays pinned at 1/4, and the lookahead is the throttle's unless pinned
  throttle = (32'h1 << 12) | (32'd2 << 16) | (32'd4 << 24);
  if (scan_lookahead != 0) throttle |= 32'h1 | (32'(scan_lookahead) << 4);
  else throttle |= 32'd8 << 4;
  reg_write(RegThrottle, throttle);
  if (scan_lookahead != 0) tb_info($sformatf("lookahead pinned at %0d", scan_lookahead));
  else tb_info("lookahead left to the throttle");

  for (int s = 0; s < scans; s++) begin
    for (int c = 0; c < NumCores; c++) begin
      int unsigned length = rand_range(10, 100);
      gen_scan(c, $urandom % (leaves - length), length, 8, 1'b1);
    end
  end
  fork
    sample_lookahead(sampled);
    begin
      drain_trace(2_000_000);
      sampled = 1'b1;
    end
  join
  read_counters_settled(snap);
  print_counters(snap);
  check_counters(snap, 1'b1);
  report_lookahead(test_name);
  report_acceptance(test_name, snap, scan_lookahead == 0);
  check_history_rings();
  u_score.check_table(NumCores);
endtask
