// ============================================================================
// tb_top_pfrate.svh : Prefetch issue rate on each core's own chain
// ============================================================================

// ==========================================================================
// Stimulus constants
// ==========================================================================

// Chain lines are consecutive line addresses in a shuffled order, so that every index set holds
// six or seven of them and every sampled entry stays on chip.
localparam line_addr_t ChainRegion = DataRegion + (line_addr_t'(13) << 28);
localparam int unsigned RateChain = 420;
localparam int unsigned RateWalk = 400;
localparam int unsigned RateRecorders = 4;
localparam int unsigned RateSlowLookups = 30;
localparam int unsigned RateSlowGap = 40;
localparam int unsigned RateLookahead = 8;
localparam int unsigned RateKill = 4;
localparam longint unsigned RateSettle = 300;
localparam longint unsigned RateWindow = 1000;

// ==========================================================================
// Counters that must not move in the window
// ==========================================================================

task automatic rate_list();
  sat_regs.delete();
  for (int c = 0; c < NumCores; c++)
    sat_add(core_reg(c, CntHistStarved), "HIST_STARVED", c, SatStarved);
  sat_add(RegUpdDropped, "UPD_DROPPED", -1, SatDrop);
  sat_add(RegFillsDropped, "FILLS_DROPPED", -1, SatDrop);
  sat_add(RegVictimsDrop, "VICTIMS_DROPPED", -1, SatDrop);
  sat_add(RegStrayOrError, "STRAY_OR_ERROR", -1, SatDrop);
  sat_add(RegMarksDropped, "MARKS_DROPPED", -1, SatDrop);
  for (int c = 0; c < NumCores; c++) begin
    sat_add(core_reg(c, CntRecDropped), "REC_DROPPED", c, SatDrop);
    sat_add(core_reg(c, CntDuplicates), "DUPLICATES", c, SatDrop);
  end
endtask

// One error per counter name, naming every core whose counter moved
task automatic rate_check_fixed(input string name);
  string names[$] = '{
      "HIST_STARVED",
      "UPD_DROPPED",
      "FILLS_DROPPED",
      "VICTIMS_DROPPED",
      "STRAY_OR_ERROR",
      "MARKS_DROPPED",
      "REC_DROPPED",
      "DUPLICATES"
  };
  foreach (names[n]) begin
    string moved = "";
    foreach (sat_regs[i]) begin
      if (sat_regs[i].name == names[n] && sat_regs[i].last != sat_regs[i].first)
        moved = {
          moved,
          $sformatf(
              " %s+%0d",
              sat_regs[i].core >= 0 ? $sformatf("core %0d ", sat_regs[i].core) : "",
              sat_regs[i].last - sat_regs[i].first
          )
        };
    end
    if (moved != "") tb_error($sformatf("%s: %s moved in the window:%s", name, names[n], moved));
  end
endtask

// Start reads in reverse order, so that HIST_STARVED is read last before the window
task automatic rate_read_start();
  for (int i = sat_regs.size() - 1; i >= 0; i--) begin
    logic [31:0] value;
    reg_read(sat_regs[i].addr, value);
    sat_regs[i].first    = value;
    sat_regs[i].first_at = cycle;
  end
endtask

// End reads, HIST_STARVED first, so that they finish while every core still walks
task automatic rate_read_end(input string name);
  foreach (sat_regs[i]) begin
    logic [31:0] value;
    reg_read(sat_regs[i].addr, value);
    sat_regs[i].last    = value;
    sat_regs[i].last_at = cycle;
    if (i == NumCores - 1) begin
      for (int c = 0; c < NumCores; c++) begin
        if (core_q[c].size() == 0)
          tb_error($sformatf(
                   "%s: core %0d ended its walk before HIST_STARVED was read at cycle %0d",
                   name,
                   c,
                   cycle
                   ));
      end
    end
  end
endtask

task automatic rate_core_report(input string name, input counters_t snap, input int core);
  tb_info($sformatf(
          "%s: core %0d after %0d lookups: LATE %0d FILT_DEMAND %0d ISSUED %0d USED %0d STARTED %0d KILLED %0d REFUSED %0d",
          name,
          core,
          u_score.lookups_per_core[core],
          snap[core][cnt_index(CntLate)],
          snap[core][cnt_index(CntFiltDemand)],
          snap[core][cnt_index(CntIssued)],
          snap[core][cnt_index(CntUsed)],
          snap[core][cnt_index(CntStarted)],
          snap[core][cnt_index(CntKilled)],
          snap[core][cnt_index(CntRefused)]
          ));
endtask

// ==========================================================================
// Issue rate behind cores that walk their own chains
// ==========================================================================

// Every core records a chain of new lines, four cores at a time at one retire per cycle, and then
// looks up its own chain. The first lookups are slow, so that each stream starts, is confirmed
// and runs ahead, and the rest come one every gap cycles, a quarter of the cores in each cycle.
// At a gap of 8 or less the cores ask for at least two lines per cycle, so both LLC ports must
// carry a prefetch in nearly every cycle of the window.
task automatic test_pf_rate_chain(input int unsigned default_gap);
  string                  name = "pf_rate";
  line_addr_t             chains   [MaxCores] [$];
  int unsigned            order    [       $];
  int unsigned            gap = default_gap;
  int unsigned            chain_lines = RateChain;
  int unsigned            walk_lines = RateWalk;
  bit                     spread = 1'b0;
  bit                     drawn    [line_addr_t];
  asid_t                  asid = 16'h71;
  vmid_t                  vmid = 16'h71;
  logic            [31:0] value;
  longint unsigned        fast_at = 0;
  longint unsigned        start;
  longint unsigned        read_cycles;
  int unsigned            waited = 0;
  counters_t              snap;
  if ($value$plusargs("gap=%d", gap));
  if ($value$plusargs("chain=%d", chain_lines));
  if ($value$plusargs("walk=%d", walk_lines));
  spread = $test$plusargs("spread");
  if (gap == 0) begin
    tb_error("pf_rate: a gap of 0 cycles is not a walk");
    return;
  end
  if (walk_lines <= RateSlowLookups || walk_lines > chain_lines) begin
    tb_error($sformatf("pf_rate: a walk of %0d lines on chains of %0d has no fast phase",
                       walk_lines, chain_lines));
    return;
  end

  // Each chain must fit its core's ring, 12 records a line at RING_SIZE 10
  if (chain_lines > 12 * (1 << 10)) begin
    tb_error($sformatf("pf_rate: a chain of %0d lines overruns the ring", chain_lines));
    return;
  end

  // Chains longer than the index holds push their oldest entries into the in-memory table,
  // which has as many buckets as the index has sets at this TABLE_SIZE.
  if (NumCores * chain_lines > Cfg.IndexEntries)
    tb_info($sformatf(
            "pf_rate: %0d chains of %0d lines exceed the %0d index entries, so the oldest leave the chip",
            NumCores,
            chain_lines,
            Cfg.IndexEntries
            ));
  u_score.expect_samples = 1'b1;

  // Peers
  fast_peers();

  // Always mode, sampling 1/1 and lookahead pinned, kill after four mismatches
  init_block(2'd1, 10, 0, RateLookahead, RateKill);
  wait_cycles(4);
  for (int c = 0; c < NumCores; c++) begin
    reg_read(core_reg(c, CoreStatus), value);
    if (value[8:4] != 5'(RateLookahead) || value[14:12] != 3'd0)
      tb_error($sformatf(
               "%s: core %0d runs at lookahead %0d and sampling exponent %0d with the throttle pinned",
               name,
               c,
               value[8:4],
               value[14:12]
               ));
  end

  // Chains
  // With +spread the lines are drawn at random from 2^24 lines, so index sets fill unevenly.
  for (int i = 0; i < NumCores * chain_lines; i++) order.push_back(i);
  order.shuffle();
  for (int c = 0; c < NumCores; c++) begin
    for (int i = 0; i < chain_lines; i++) begin
      line_addr_t line = ChainRegion + line_addr_t'(order[c*chain_lines+i]);
      if (spread) begin
        do begin
          line = ChainRegion + line_addr_t'($urandom_range(24'hFF_FFFF, 0));
        end while (drawn.exists(line));
        drawn[line] = 1'b1;
      end
      chains[c].push_back(line);
    end
  end

  // Recording, four cores at a time
  for (int first = 0; first < NumCores; first += RateRecorders) begin
    for (int c = first; c < first + RateRecorders && c < NumCores; c++) begin
      foreach (chains[c][i]) push_op(c, OpRetire, chains[c][i], asid, vmid, 1'b0, 1);
    end
    wait_idle(20_000);
  end
  wait_cycles(300);
  read_counters_settled(snap);
  for (int c = 0; c < NumCores; c++) begin
    if (snap[c][cnt_index(CntRecords)] != chain_lines)
      tb_error($sformatf(
               "%s: core %0d recorded %0d of its %0d retires (REC_DROPPED %0d, DUPLICATES %0d)",
               name,
               c,
               snap[c][cnt_index(CntRecords)],
               chain_lines,
               snap[c][cnt_index(CntRecDropped)],
               snap[c][cnt_index(CntDuplicates)]
               ));
  end
  reg_read(RegUpdDropped, value);
  tb_info($sformatf(
          "%s: %0d chains of %0d %s lines recorded, UPD_DROPPED %0d, walks of %0d lines, gap %0d cycles",
          name,
          NumCores,
          chain_lines,
          spread ? "scattered" : "consecutive",
          value,
          walk_lines,
          gap
          ));

  // Walks, core c offset by c mod 4 cycles
  for (int c = 0; c < NumCores; c++) begin
    if (c % 4 != 0) push_op(c, OpIdle, '0, asid, vmid, 1'b0, c % 4);
    for (int i = 0; i < walk_lines; i++)
    push_op(c, OpLookup, chains[c][i], asid, vmid, 1'b0, i < RateSlowLookups ? RateSlowGap : gap);
  end

  // The fast phase starts with core 0's first fast lookup
  while (fast_at == 0 && waited < RateSlowLookups * RateSlowGap + 1000) begin
    @(posedge clk);
    waited++;
    if (lookup_req[0].valid === 1'b1 && lookup_ready[0] === 1'b1 &&
        lookup_req[0].addr == chains[0][RateSlowLookups])
      fast_at = cycle;
  end
  if (fast_at == 0) begin
    tb_error($sformatf("%s: core 0 never reached its fast lookups", name));
    return;
  end

  // Counters read just before and just after the window
  rate_list();
  read_cycles = 4 * sat_regs.size() + 8;
  while (cycle + read_cycles < fast_at + RateSettle) @(posedge clk);
  rate_read_start();
  if (cycle >= fast_at + RateSettle)
    tb_error($sformatf("%s: counters read until cycle %0d, after the window's start", name, cycle));
  while (cycle + 1 < fast_at + RateSettle) @(posedge clk);
  start = cycle + 1;
  sat_window(RateWindow);
  rate_read_end(name);

  // Figures
  tb_info($sformatf(
          "%s: gap %0d, window of %0d cycles from cycle %0d (fast phase from cycle %0d), counters read from cycle %0d to %0d",
          name,
          gap,
          sat_cycles,
          start,
          fast_at,
          sat_regs[sat_regs.size()-1].first_at,
          sat_regs[sat_regs.size()-1].last_at
          ));
  tb_info($sformatf(
          "%s: %0d lookups, %0.3f per cycle, %0d LLC requests, %0.3f per cycle, %0d of %0d port slots (%0.2f%%, target 99%%), %0d cycles with two",
          name,
          sat_lookups,
          real'(sat_lookups) / real'(sat_cycles),
          sat_issues,
          real'(sat_issues) / real'(sat_cycles),
          sat_issues,
          sat_cycles * NumLlcPorts,
          100.0 * real'(sat_issues) / real'(sat_cycles * NumLlcPorts),
          sat_two_issues
          ));
  sat_report(name, 1'b0);

  // The cores must present their lookups at the walk's rate
  if (sat_lookups * gap * 100 < sat_cycles * NumCores * 99)
    tb_error($sformatf(
             "%s: %0d lookups in %0d cycles, the walk did not present one every %0d cycles on every core",
             name,
             sat_lookups,
             sat_cycles,
             gap
             ));
  if (gap * NumLlcPorts > NumCores)
    tb_info($sformatf(
            "%s: at a gap of %0d the cores ask for %0.2f lines per cycle, fewer than the ports carry",
            name,
            gap,
            real'(NumCores) / real'(gap)
            ));
  else if (sat_issues * 100 < sat_cycles * NumLlcPorts * 99)
    tb_error($sformatf(
             "%s: %0d LLC requests in %0d port slots, %0.3f per cycle, target two on at least 99%% of the slots",
             name,
             sat_issues,
             sat_cycles * NumLlcPorts,
             real'(sat_issues) / real'(sat_cycles)
             ));
  rate_check_fixed(name);

  // Counters at rest
  wait_idle(100_000);
  wait_cycles(400);
  read_counters_settled(snap);
  rate_core_report(name, snap, 0);
  rate_core_report(name, snap, NumCores - 1);
  tb_info($sformatf("%s: rate %0.3f per cycle at gap %0d", name,
                    real'(sat_issues) / real'(sat_cycles), gap));
  check_counters(snap, 1'b1);
  check_history_rings();
  u_score.check_table(NumCores);
endtask
