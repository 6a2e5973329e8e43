// ============================================================================
// tb_top_sat.svh : Saturation and history-supply tests
// ============================================================================

// ==========================================================================
// Port monitors
// ==========================================================================

// Issues, lookups and retires over the measured window
bit              sat_measure;
longint unsigned sat_cycles;
longint unsigned sat_issues;
longint unsigned sat_two_issues;
longint unsigned sat_retires;
longint unsigned sat_lookups;

// Prefetches a core must not request from hist_forbid_from on
bit              hist_forbid                [   key_t];
longint unsigned hist_forbid_from = NotDone;
longint unsigned hist_forbid_seen;

// Reads of one metadata region: outstanding, completed and failed
phys_addr_t      region_lo;
phys_addr_t      region_hi;
bit              region_read                [axi_id_t];
int unsigned     region_outstanding;
longint unsigned region_reads;
longint unsigned region_errors;
longint unsigned region_last_done;
bit              region_burst_error         [axi_id_t];
longint unsigned region_ar_at               [axi_id_t];
longint unsigned region_latency_max;

// History lines written per core, counted on OKAY write responses
bit              hist_count_on;
longint unsigned hist_lines_written         [MaxCores];
axi_addr_t       write_addr                 [axi_id_t];
int unsigned     write_beats                [axi_id_t];

function automatic int ring_owner(phys_addr_t addr);
  for (int c = 0; c < NumCores; c++) begin
    phys_addr_t size = phys_addr_t'(1) << (sh_ring_log2[c] + 6);
    if (addr >= sh_ring_base[c] && addr < sh_ring_base[c] + size) return c;
  end
  return -1;
endfunction

always @(posedge clk) begin
  if (rst_ni) begin
    int unsigned issues;
    key_t        key;
    bit          in_region;
    int          owner;
    issues = 0;
    for (int p = 0; p < NumLlcPorts; p++) begin
      if (llc_req[p].valid === 1'b1) begin
        key = make_key(int'(llc_req[p].core), llc_req[p].addr);
        issues++;
        if (hist_forbid.exists(key) && cycle >= hist_forbid_from) begin
          hist_forbid_seen++;
          tb_error($sformatf(
                   "core %0d prefetch of %h, a line of the old stream's ring",
                   llc_req[p].core,
                   llc_req[p].addr
                   ));
        end
      end
    end
    if (sat_measure) begin
      sat_cycles++;
      sat_issues += issues;
      if (issues == NumLlcPorts) sat_two_issues++;
      for (int c = 0; c < NumCores; c++) begin
        if (retire_req[c].valid && retire_ready[c]) sat_retires++;
        if (lookup_req[c].valid && lookup_ready[c]) sat_lookups++;
      end
    end

    // Region reads
    if (axi_req.ar_valid === 1'b1 && axi_rsp.ar_ready === 1'b1) begin
      in_region = axi_req.ar.addr >= region_lo && axi_req.ar.addr <= region_hi;
      region_read[axi_req.ar.id] = in_region;
      region_burst_error[axi_req.ar.id] = 1'b0;
      region_ar_at[axi_req.ar.id] = cycle;
      if (in_region) begin
        region_outstanding++;
        region_reads++;
      end
    end
    if (axi_rsp.r_valid === 1'b1 && axi_req.r_ready === 1'b1 && region_read.exists(
            axi_rsp.r.id
        ) && region_read[axi_rsp.r.id]) begin
      if (axi_rsp.r.resp != AxiRespOkay) region_burst_error[axi_rsp.r.id] = 1'b1;
      if (axi_rsp.r.last) begin
        if (region_burst_error[axi_rsp.r.id]) region_errors++;
        region_read[axi_rsp.r.id] = 1'b0;
        region_outstanding--;
        region_last_done = cycle;
        if (cycle - region_ar_at[axi_rsp.r.id] > region_latency_max)
          region_latency_max = cycle - region_ar_at[axi_rsp.r.id];
      end
    end

    // History writes
    if (axi_req.aw_valid === 1'b1 && axi_rsp.aw_ready === 1'b1) begin
      write_addr[axi_req.aw.id]  = axi_req.aw.addr;
      write_beats[axi_req.aw.id] = int'(axi_req.aw.len) + 1;
    end
    if (hist_count_on && axi_rsp.b_valid === 1'b1 && axi_req.b_ready === 1'b1 &&
        axi_rsp.b.resp == AxiRespOkay && write_addr.exists(
            axi_rsp.b.id
        )) begin
      owner = ring_owner(write_addr[axi_rsp.b.id]);
      if (owner >= 0) hist_lines_written[owner] += write_beats[axi_rsp.b.id] / 2;
    end
  end
end

// An AR of the region presented and not yet accepted
function automatic bit region_ar_waiting();
  return axi_req.ar_valid === 1'b1 && axi_req.ar.addr >= region_lo && axi_req.ar.addr <= region_hi;
endfunction

task automatic region_watch(input phys_addr_t lo, input phys_addr_t hi);
  region_lo          = lo;
  region_hi          = hi;
  region_outstanding = 0;
  region_reads       = 0;
  region_errors      = 0;
  region_latency_max = 0;
  region_read.delete();
endtask

function automatic phys_addr_t ring_end(int core);
  return sh_ring_base[core] + (phys_addr_t'(1) << (sh_ring_log2[core] + 6)) - 1;
endfunction

// ==========================================================================
// Counter snapshots at the window ends
// ==========================================================================

typedef enum int {
  SatDrop,
  SatFilter,
  SatStarved,
  SatRecords,
  SatOther
} sat_kind_e;

typedef struct {
  logic [15:0]     addr;
  string           name;
  int              core;
  sat_kind_e       kind;
  logic [31:0]     first;
  logic [31:0]     last;
  longint unsigned first_at;
  longint unsigned last_at;
} sat_reg_t;

sat_reg_t sat_regs[$];

// Per-core offsets of the counters that later revisions added, probed before they are read
localparam logic [15:0] SatOffInflight = 16'h7C;
localparam logic [15:0] SatOffHeld = 16'h80;
localparam logic [15:0] SatOffRecent = 16'h84;
localparam logic [15:0] SatOffDemand = 16'h88;
localparam logic [15:0] SatOffStarved = 16'h8C;

function automatic void sat_add(logic [15:0] addr, string name, int core, sat_kind_e kind);
  sat_reg_t entry;
  entry.addr = addr;
  entry.name = name;
  entry.core = core;
  entry.kind = kind;
  sat_regs.push_back(entry);
endfunction

// An unmapped offset answers PSLVERR, so a counter that the build lacks is found by one read
task automatic sat_probe(input logic [15:0] offset, output bit present);
  logic [31:0] data;
  bit          slverr;
  apb_access(core_reg(0, offset), 1'b0, '0, data, slverr);
  present = !slverr;
endtask

// Every drop counter of the specification, and the filter, refusal and starvation counts
task automatic sat_list();
  bit present[5];
  logic [15:0] extra_offset[5] = '{
      SatOffInflight,
      SatOffHeld,
      SatOffRecent,
      SatOffDemand,
      SatOffStarved
  };
  string extra_name[5] = '{
      "FILT_INFLIGHT",
      "FILT_HELD",
      "FILT_RECENT",
      "FILT_DEMAND",
      "HIST_STARVED"
  };
  sat_regs.delete();
  sat_add(RegUpdDropped, "UPD_DROPPED", -1, SatDrop);
  sat_add(RegFillsDropped, "FILLS_DROPPED", -1, SatDrop);
  sat_add(RegVictimsDrop, "VICTIMS_DROPPED", -1, SatDrop);
  sat_add(RegStrayOrError, "STRAY_OR_ERROR", -1, SatDrop);
  sat_add(RegMarksDropped, "MARKS_DROPPED", -1, SatDrop);
  sat_add(RegUpdSampled, "UPD_SAMPLED", -1, SatOther);
  for (int c = 0; c < NumCores; c++) begin
    sat_add(core_reg(c, CntRecDropped), "REC_DROPPED", c, SatDrop);
    sat_add(core_reg(c, CntDuplicates), "DUPLICATES", c, SatDrop);
    sat_add(core_reg(c, CntRecords), "RECORDS", c, SatRecords);
    sat_add(core_reg(c, CntRefused), "REFUSED", c, SatOther);
    sat_add(core_reg(c, CntPoisoned), "POISONED", c, SatOther);
    sat_add(core_reg(c, CntTriggers), "TRIGGERS", c, SatOther);
    sat_add(core_reg(c, CntIndexHits), "INDEX_HITS", c, SatOther);
    sat_add(core_reg(c, CntLate), "LATE", c, SatOther);
    sat_add(core_reg(c, CntStarted), "STARTED", c, SatOther);
    sat_add(core_reg(c, CntKilled), "KILLED", c, SatOther);
  end
  for (int i = 0; i < 5; i++) begin
    sat_probe(extra_offset[i], present[i]);
    if (!present[i]) begin
      tb_error($sformatf(
               "%s (per-core offset +0x%h) is not mapped in this build and cannot be read",
               extra_name[i],
               extra_offset[i]
               ));
      continue;
    end
    for (int c = 0; c < NumCores; c++)
    sat_add(core_reg(c, extra_offset[i]), extra_name[i], c, (i == 4) ? SatStarved : SatFilter);
  end
endtask

task automatic sat_read(input bit at_end);
  foreach (sat_regs[i]) begin
    logic [31:0] value;
    reg_read(sat_regs[i].addr, value);
    if (at_end) begin
      sat_regs[i].last    = value;
      sat_regs[i].last_at = cycle;
    end else begin
      sat_regs[i].first    = value;
      sat_regs[i].first_at = cycle;
    end
  end
endtask

// Totals over the cores of one counter at both ends, and its change
function automatic longint unsigned sat_delta(string name);
  longint unsigned total = 0;
  foreach (sat_regs[i]) if (sat_regs[i].name == name) total += sat_regs[i].last - sat_regs[i].first;
  return total;
endfunction

function automatic longint unsigned sat_total(string name, bit at_end);
  longint unsigned total = 0;
  foreach (sat_regs[i])
  if (sat_regs[i].name == name) total += at_end ? sat_regs[i].last : sat_regs[i].first;
  return total;
endfunction

function automatic bit sat_has(string name);
  foreach (sat_regs[i]) if (sat_regs[i].name == name) return 1'b1;
  return 1'b0;
endfunction

// Drop counters at both ends, then the other counts beside them
task automatic sat_report(input string name, input bit drops_fixed);
  string names[$] = '{
      "REC_DROPPED",
      "DUPLICATES",
      "UPD_DROPPED",
      "FILLS_DROPPED",
      "VICTIMS_DROPPED",
      "MARKS_DROPPED",
      "STRAY_OR_ERROR",
      "UPD_SAMPLED",
      "TRIGGERS",
      "REFUSED",
      "INDEX_HITS",
      "LATE",
      "STARTED",
      "KILLED",
      "POISONED",
      "FILT_INFLIGHT",
      "FILT_HELD",
      "FILT_RECENT",
      "FILT_DEMAND",
      "HIST_STARVED"
  };
  foreach (names[n]) begin
    if (!sat_has(names[n])) continue;
    tb_info($sformatf(
            "%s: %-15s %8d at the start, %8d at the end, change %0d",
            name,
            names[n],
            sat_total(
                names[n], 1'b0
            ),
            sat_total(
                names[n], 1'b1
            ),
            sat_delta(
                names[n]
            )
            ));
  end
  if (!drops_fixed) return;
  foreach (sat_regs[i]) begin
    if (sat_regs[i].kind == SatDrop && sat_regs[i].last != sat_regs[i].first)
      tb_error($sformatf(
               "%s%s changed from %0d to %0d in the window",
               sat_regs[i].name,
               sat_regs[i].core >= 0 ? $sformatf(
                   "[%0d]", sat_regs[i].core
               ) : "",
               sat_regs[i].first,
               sat_regs[i].last
               ));
    if (sat_regs[i].kind == SatStarved && sat_regs[i].last != sat_regs[i].first)
      tb_error($sformatf(
               "HIST_STARVED[%0d] rose by %0d in the window",
               sat_regs[i].core,
               sat_regs[i].last - sat_regs[i].first
               ));
  end
endtask

// Records per cycle from the RECORDS counters, each over its own read interval
function automatic real sat_record_rate();
  real rate = 0.0;
  foreach (sat_regs[i]) begin
    if (sat_regs[i].kind == SatRecords && sat_regs[i].last_at > sat_regs[i].first_at)
      rate += real'(sat_regs[i].last - sat_regs[i].first) /
          real'(sat_regs[i].last_at - sat_regs[i].first_at);
  end
  return rate;
endfunction

task automatic sat_window(input longint unsigned window);
  sat_cycles     = 0;
  sat_issues     = 0;
  sat_two_issues = 0;
  sat_retires    = 0;
  sat_lookups    = 0;
  @(posedge clk);
  sat_measure = 1'b1;
  wait_cycles(window);
  sat_measure = 1'b0;

  // Every rate check compares against sat_cycles, so a short count would pass them all
  if (sat_cycles != window)
    tb_error($sformatf("the measured window counted %0d of its %0d cycles", sat_cycles, window));
endtask

task automatic sat_figures(input string name, input longint unsigned window,
                           input longint unsigned start);
  tb_info($sformatf(
          "%s: window of %0d cycles from cycle %0d, counters read from cycle %0d to %0d",
          name,
          sat_cycles,
          start,
          sat_regs[0].first_at,
          sat_regs[sat_regs.size()-1].last_at
          ));
  tb_info($sformatf(
          "%s: %0d issues, %0.3f per cycle, %0d cycles with two issues (fraction %0.3f)",
          name,
          sat_issues,
          real'(sat_issues) / real'(sat_cycles),
          sat_two_issues,
          real'(sat_two_issues) / real'(sat_cycles)
          ));
  tb_info($sformatf(
          "%s: %0d retires presented, %0.3f per cycle, %0d lookups, %0.3f per cycle",
          name,
          sat_retires,
          real'(sat_retires) / real'(sat_cycles),
          sat_lookups,
          real'(sat_lookups) / real'(sat_cycles)
          ));
  tb_info($sformatf(
          "%s: RECORDS counters rose by %0.3f per cycle over their read intervals",
          name,
          sat_record_rate()
          ));
endtask

// Port slots filled, with the stream starts, kills and refusals of the window beside them
task automatic sat_slots(input string name);
  tb_info($sformatf(
          "%s: %0d of %0d port slots carry an LLC request (%0.2f%%, target 99%%), REFUSED +%0d, STARTED +%0d, KILLED +%0d, HIST_STARVED +%0d",
          name,
          sat_issues,
          sat_cycles * NumLlcPorts,
          100.0 * real'(sat_issues) / real'(sat_cycles * NumLlcPorts),
          sat_delta(
              "REFUSED"
          ),
          sat_delta(
              "STARTED"
          ),
          sat_delta(
              "KILLED"
          ),
          sat_delta(
              "HIST_STARVED"
          )
          ));
endtask

// ==========================================================================
// Recurring saturation trace
// ==========================================================================

// Chain lines are consecutive line addresses in a shuffled order, so that every index set holds
// the same number of them and the whole trace fits on chip with no eviction.
localparam line_addr_t SatRegion = DataRegion + (line_addr_t'(14) << 28);
localparam int unsigned SatGap = 4;

task automatic test_sat_recurring(input longint unsigned window, input int unsigned length,
                                  input longint unsigned warm);
  line_addr_t             chains [MaxCores] [$];
  int unsigned            order  [       $];
  longint unsigned        start;
  longint unsigned        needed;
  int unsigned            rounds;
  logic            [31:0] value;
  counters_t              snap;
  if ($value$plusargs("window=%d", window));
  if ($value$plusargs("warm=%d", warm));
  if ($value$plusargs("chain=%d", length));
  u_score.expect_samples = 1'b1;

  // Full sampling while the chains are trained, lookahead 16, kill after 4 mismatches
  init_block(2'd1, 12, 0, 16, 4);
  for (int i = 0; i < NumCores * length; i++) order.push_back(i);
  order.shuffle();
  for (int c = 0; c < NumCores; c++) begin
    for (int i = 0; i < length; i++)
    chains[c].push_back(SatRegion + line_addr_t'(order[c*length+i]));
  end
  tb_info($sformatf(
          "saturation: %0d chains of %0d lines, %0d index entries per set",
          NumCores,
          length,
          NumCores * length / (Cfg.IndexEntries / IndexWays)
          ));

  // Training at one record per cycle over the block. Each chain is followed by the head of the
  // next one, so that its last lines have successors too.
  for (int c = 0; c < NumCores; c++) begin
    if (c != 0) push_op(c, OpIdle, '0, 16'h1, 16'h1, 1'b0, c);
    foreach (chains[c][i]) push_op(c, OpRetire, chains[c][i], 16'h1, 16'h1, 1'b0, NumCores);
    for (int i = 0; i < 2; i++)
    push_op(c, OpRetire, chains[(c+1)%NumCores][i], 16'h1, 16'h1, 1'b0, NumCores);
  end
  wait_idle(100_000);
  wait_cycles(300);

  // Throttle pinned for the replay
  reg_write(RegThrottle, 32'h1 | (32'd16 << 4) | (32'h1 << 12) | (32'd2 << 16) | (32'd4 << 24));
  wait_cycles(4);
  for (int c = 0; c < NumCores; c++) begin
    reg_read(core_reg(c, CoreStatus), value);
    if (value[8:4] != 5'd16 || value[14:12] != 3'd2)
      tb_error($sformatf(
               "core %0d runs at lookahead %0d and sampling exponent %0d with the throttle pinned",
               c,
               value[8:4],
               value[14:12]
               ));
  end
  reg_read(RegThrottle, value);
  tb_info($sformatf(
          "saturation: throttle pinned (THROTTLE %h), lookahead 16 and sampling 1/4 read back from every CORE_STATUS",
          value
          ));

  // Metadata traffic under backpressure, within the read latency bound
  axi_aw_ready_pct = 80;
  axi_w_ready_pct  = 90;
  axi_b_lat_min    = 60;
  axi_b_lat_max    = 120;
  axi_ar_ready_pct = 80;
  axi_r_lat_min    = 4;
  axi_r_lat_max    = 40;
  axi_r_gap_pct    = 10;

  // Replay: core c walks the chains of cores c+2, c+3 and on, one lookup and retire every four
  // cycles, a quarter of the cores starting in each cycle. No two cores walk one chain at once,
  // and no replayed line is among the last four that its core recorded in training.
  sat_list();
  needed = warm + window + 2 * 8 * sat_regs.size() + 2000;
  rounds = int'((needed / SatGap + length - 1) / length);
  for (int c = 0; c < NumCores; c++) begin
    if (c % SatGap != 0) push_op(c, OpIdle, '0, 16'h1, 16'h1, 1'b0, c % SatGap);
    for (int k = 2; k < rounds + 2; k++) begin
      foreach (chains[(c+k)%NumCores][i])
      push_op(c, OpAccessFast, chains[(c+k)%NumCores][i], 16'h1, 16'h1, 1'b0, SatGap);
    end
  end
  wait_cycles(warm);

  sat_read(1'b0);
  start = cycle + 1;
  sat_window(window);
  sat_read(1'b1);
  for (int c = 0; c < NumCores; c++) begin
    if (core_q[c].size() == 0) tb_error($sformatf("core %0d ran out of trace before the end", c));
  end

  sat_figures("saturation", window, start);
  sat_report("saturation", 1'b1);
  sat_slots("saturation");
`ifndef DPF_GATE_LEVEL
  supply_report("saturation");
`endif
  if (sat_retires * SatGap * 100 < sat_cycles * NumCores * 99)
    tb_error("the trace did not present a retire every four cycles on every core");
  if (sat_record_rate() * real'(SatGap) < real'(NumCores) * 0.99)
    tb_error($sformatf(
             "%0.3f records per cycle, target %0d", sat_record_rate(), NumCores / SatGap));
  if (sat_issues * 100 < sat_cycles * NumLlcPorts * 99)
    tb_error($sformatf(
             "%0d LLC requests in %0d port slots, %0.3f issues per cycle, target two on at least 99%% of the slots",
             sat_issues,
             sat_cycles * NumLlcPorts,
             real'(sat_issues) / real'(sat_cycles)
             ));

  clear_cores();
  wait_idle(100_000);
  wait_cycles(400);
  read_counters_settled(snap);
  check_counters(snap, 1'b1);
  check_history_rings();
  u_score.check_table(NumCores);
endtask

// ==========================================================================
// Recurring trace on chains of new lines
// ==========================================================================

localparam int unsigned ChainsFamily = 26;
localparam int unsigned ChainsLength = 128;
localparam longint unsigned ChainsWarm = 1000;
localparam longint unsigned ChainsWindow = 1000;

// LLC at 40 to 60 cycles with credits back 1 to 3 cycles after each request, and an AXI
// subordinate that is ready in every cycle, with B 2 to 12 and R 4 to 30 cycles
task automatic fast_peers();
  llc_lat_min        = 40;
  llc_lat_max        = 60;
  llc_credit_pct     = 100;
  llc_credit_lag_min = 1;
  llc_credit_lag_max = 3;
  llc_poison_pct     = 0;
  axi_aw_ready_pct   = 100;
  axi_w_ready_pct    = 100;
  axi_ar_ready_pct   = 100;
  axi_b_lat_min      = 2;
  axi_b_lat_max      = 12;
  axi_r_lat_min      = 4;
  axi_r_lat_max      = 30;
  axi_r_gap_pct      = 0;
endtask

// Every core trains its own chain of new lines and then replays the chains of the cores two and
// more places on, a lookup and a retire in one cycle every four cycles. Unlike the recurring
// trace above, the lines are scattered and the metadata port is never held back.
task automatic test_sat_chains();
  string                  name = "saturation_chains";
  line_addr_t             chains     [MaxCores] [$];
  bit                     used       [line_addr_t];
  line_addr_t             line;
  longint unsigned        replay_at = 0;
  longint unsigned        start;
  longint unsigned        needed;
  longint unsigned        read_cycles;
  int unsigned            rounds;
  int unsigned            waited = 0;
  logic            [31:0] value;
  counters_t              snap;
  u_score.expect_samples = 1'b1;

  // Peers
  fast_peers();

  // Full sampling while the chains are trained, lookahead 16, kill after 4 mismatches
  init_block(2'd1, 12, 0, 16, 4);
  for (int c = 0; c < NumCores; c++) begin
    for (int i = 0; i < ChainsLength; i++) begin
      do line = mix_line(ChainsFamily, $urandom, i); while (used.exists(line));
      used[line] = 1'b1;
      chains[c].push_back(line);
    end
  end

  // Training at one record per cycle over the block, each chain followed by the next one's head
  for (int c = 0; c < NumCores; c++) begin
    if (c != 0) push_op(c, OpIdle, '0, 16'h1, 16'h1, 1'b0, c);
    foreach (chains[c][i]) push_op(c, OpRetire, chains[c][i], 16'h1, 16'h1, 1'b0, NumCores);
    for (int i = 0; i < 2; i++)
    push_op(c, OpRetire, chains[(c+1)%NumCores][i], 16'h1, 16'h1, 1'b0, NumCores);
  end
  wait_idle(100_000);
  wait_cycles(300);
  read_counters_settled(snap);
  for (int c = 0; c < NumCores; c++) begin
    if (snap[c][cnt_index(CntRecords)] != ChainsLength + 2)
      tb_error($sformatf(
               "%s: core %0d recorded %0d of its %0d training retires (REC_DROPPED %0d, DUPLICATES %0d)",
               name,
               c,
               snap[c][cnt_index(CntRecords)],
               ChainsLength + 2,
               snap[c][cnt_index(CntRecDropped)],
               snap[c][cnt_index(CntDuplicates)]
               ));
  end

  // Throttle pinned for the replay
  reg_write(RegThrottle, 32'h1 | (32'd16 << 4) | (32'h1 << 12) | (32'd2 << 16) | (32'd4 << 24));
  wait_cycles(4);
  for (int c = 0; c < NumCores; c++) begin
    reg_read(core_reg(c, CoreStatus), value);
    if (value[8:4] != 5'd16 || value[14:12] != 3'd2)
      tb_error($sformatf(
               "%s: core %0d runs at lookahead %0d and sampling exponent %0d with the throttle pinned",
               name,
               c,
               value[8:4],
               value[14:12]
               ));
  end

  // Replay, core c offset by c mod 4 cycles
  sat_list();
  needed = ChainsWarm + ChainsWindow + 2 * 8 * sat_regs.size() + 2000;
  rounds = int'((needed / SatGap + ChainsLength - 1) / ChainsLength);
  for (int c = 0; c < NumCores; c++) begin
    if (c % SatGap != 0) push_op(c, OpIdle, '0, 16'h1, 16'h1, 1'b0, c % SatGap);
    for (int k = 2; k < rounds + 2; k++) begin
      foreach (chains[(c+k)%NumCores][i])
      push_op(c, OpAccessFast, chains[(c+k)%NumCores][i], 16'h1, 16'h1, 1'b0, SatGap);
    end
  end

  // The replay starts with core 0's first lookup
  while (replay_at == 0 && waited < 1000) begin
    @(posedge clk);
    waited++;
    if (lookup_req[0].valid === 1'b1 && lookup_ready[0] === 1'b1 &&
        lookup_req[0].addr == chains[2%NumCores][0])
      replay_at = cycle;
  end
  if (replay_at == 0) begin
    tb_error($sformatf("%s: core 0 never started its replay", name));
    return;
  end

  // Counters read just before and just after the window
  read_cycles = 4 * sat_regs.size() + 8;
  if (cycle + read_cycles >= replay_at + ChainsWarm)
    tb_error($sformatf(
             "%s: %0d counters cannot be read before the window at cycle %0d",
             name,
             sat_regs.size(),
             replay_at + ChainsWarm
             ));
  while (cycle + read_cycles < replay_at + ChainsWarm) @(posedge clk);
  sat_read(1'b0);
  if (cycle >= replay_at + ChainsWarm)
    tb_error($sformatf("%s: counters read until cycle %0d, after the window's start", name, cycle));
  while (cycle + 1 < replay_at + ChainsWarm) @(posedge clk);
  start = cycle + 1;
  sat_window(ChainsWindow);
  sat_read(1'b1);
  for (int c = 0; c < NumCores; c++) begin
    if (core_q[c].size() == 0)
      tb_error($sformatf("%s: core %0d ran out of trace before the end", name, c));
  end

  // Figures and checks of the window
  tb_info($sformatf("%s: replay from cycle %0d, window from cycle %0d", name, replay_at, start));
  sat_figures(name, ChainsWindow, start);
  sat_report(name, 1'b1);
  sat_slots(name);
`ifndef DPF_GATE_LEVEL
  supply_report(name);
`endif
  if (sat_retires * SatGap * 100 < sat_cycles * NumCores * 99)
    tb_error($sformatf("%s: the trace did not present a retire every four cycles on every core",
                       name));
  if (sat_record_rate() * real'(SatGap) < real'(NumCores) * 0.99)
    tb_error($sformatf(
             "%s: %0.3f records per cycle, target %0d", name, sat_record_rate(), NumCores / SatGap));
  if (sat_issues * 100 < sat_cycles * NumLlcPorts * 99)
    tb_error($sformatf(
             "%s: %0d LLC requests in %0d port slots, %0.3f issues per cycle, target two on at least 99%% of the slots",
             name,
             sat_issues,
             sat_cycles * NumLlcPorts,
             real'(sat_issues) / real'(sat_cycles)
             ));

  // Stream counters at rest, core 0 and the range over the cores
  clear_cores();
  wait_idle(100_000);
  wait_cycles(400);
  read_counters_settled(snap);
  tb_info($sformatf(
          "%s: core 0 at the end: TRIGGERS %0d INDEX_HITS %0d REFUSED %0d STARTED %0d KILLED %0d ISSUED %0d HIST_STARVED %0d",
          name,
          snap[0][cnt_index(CntTriggers)],
          snap[0][cnt_index(CntIndexHits)],
          snap[0][cnt_index(CntRefused)],
          snap[0][cnt_index(CntStarted)],
          snap[0][cnt_index(CntKilled)],
          snap[0][cnt_index(CntIssued)],
          snap[0][cnt_index(CntHistStarved)]
          ));
  begin
    logic [15:0] offsets[7] = '{
        CntTriggers,
        CntIndexHits,
        CntRefused,
        CntStarted,
        CntKilled,
        CntIssued,
        CntHistStarved
    };
    string labels[7] = '{
        "TRIGGERS",
        "INDEX_HITS",
        "REFUSED",
        "STARTED",
        "KILLED",
        "ISSUED",
        "HIST_STARVED"
    };
    foreach (offsets[n]) begin
      logic [31:0] low;
      logic [31:0] high;
      low  = '1;
      high = '0;
      for (int c = 0; c < NumCores; c++) begin
        value = snap[c][cnt_index(offsets[n])];
        if (value < low) low = value;
        if (value > high) high = value;
      end
      tb_info($sformatf("%s: %-12s %0d to %0d over the cores", name, labels[n], low, high));
    end
  end
  tb_info($sformatf("%s: rate %0.3f per cycle", name, real'(sat_issues) / real'(sat_cycles)));
  check_counters(snap, 1'b1);
  check_history_rings();
  u_score.check_table(NumCores);
endtask

// ==========================================================================
// One fast core beside the saturation trace
// ==========================================================================

localparam int unsigned FastSlowCores = 12;
localparam int unsigned FastLength = 1024;

function automatic longint unsigned sat_core_delta(string name, int core);
  foreach (sat_regs[i])
  if (sat_regs[i].name == name && sat_regs[i].core == core)
    return longint'(sat_regs[i].last) - longint'(sat_regs[i].first);
  return 0;
endfunction

// Twelve cores replay recorded chains at a lookup and a retire every four cycles, as the
// saturation trace does, while one more core looks up a chain recorded by another core at one
// lookup per cycle, pass after pass. The fast core's index hits may start streams only as far
// as one stream per core waits for its first history line, so the history reads of the slow
// cores must not starve, and the fast core's refused index hits are counted.
task automatic test_w2_fast_core(input longint unsigned window, input longint unsigned warm);
  localparam int Fast = FastSlowCores;
  localparam int Recorder = FastSlowCores + 1;
  line_addr_t             chains                   [FastSlowCores] [$];
  line_addr_t             fast_chain               [              $];
  int unsigned            order                    [              $];
  int unsigned            length = 128;
  int unsigned            rounds;
  int unsigned            passes;
  longint unsigned        needed;
  longint unsigned        start;
  longint unsigned        misses_before;
  longint unsigned        misses_after;
  longint unsigned        lookups_before;
  longint unsigned        fast_lookups;
  longint unsigned        refused;
  logic            [31:0] value;
  counters_t              snap;
  bit                     fast_idle;
  if ($value$plusargs("window=%d", window));
  if ($value$plusargs("warm=%d", warm));

  // With +fast_idle the fast core presents nothing, to show what the slow cores do alone. The
  // test then fails on the fast core's checks.
  fast_idle = $test$plusargs("fast_idle");
  if (NumCores < FastSlowCores + 2) begin
    tb_error($sformatf("w2: needs %0d cores, the build has %0d", FastSlowCores + 2, NumCores));
    return;
  end
  u_score.expect_samples = 1'b1;

  // Consecutive lines in shuffled order, so that no index set holds more than three
  init_block(2'd1, 12, 0, 16, 4);
  for (int i = 0; i < FastSlowCores * length + FastLength; i++) order.push_back(i);
  order.shuffle();
  for (int c = 0; c < FastSlowCores; c++) begin
    for (int i = 0; i < length; i++)
    chains[c].push_back(SatRegion + line_addr_t'(order[c*length+i]));
  end
  for (int i = 0; i < FastLength; i++)
    fast_chain.push_back(SatRegion + line_addr_t'(order[FastSlowCores*length+i]));

  // Training at full sampling. The slow chains go at one record per cycle over their cores, the
  // fast chain at one record every two cycles on the recorder.
  for (int c = 0; c < FastSlowCores; c++) begin
    if (c != 0) push_op(c, OpIdle, '0, 16'h1, 16'h1, 1'b0, c);
    foreach (chains[c][i]) push_op(c, OpRetire, chains[c][i], 16'h1, 16'h1, 1'b0, FastSlowCores);
    for (int i = 0; i < 2; i++)
    push_op(c, OpRetire, chains[(c+1)%FastSlowCores][i], 16'h1, 16'h1, 1'b0, FastSlowCores);
  end
  foreach (fast_chain[i]) push_op(Recorder, OpRetire, fast_chain[i], 16'h1, 16'h1, 1'b0, 2);
  wait_idle(100_000);
  wait_cycles(300);

  // Throttle pinned as in the saturation trace
  reg_write(RegThrottle, 32'h1 | (32'd16 << 4) | (32'h1 << 12) | (32'd2 << 16) | (32'd4 << 24));
  wait_cycles(4);
  reg_read(core_reg(Fast, CoreStatus), value);
  if (value[8:4] != 5'd16 || value[14:12] != 3'd2)
    tb_error($sformatf(
             "w2: fast core runs at lookahead %0d and sampling exponent %0d with the throttle pinned",
             value[8:4],
             value[14:12]
             ));
  axi_aw_ready_pct = 80;
  axi_w_ready_pct  = 90;
  axi_b_lat_min    = 60;
  axi_b_lat_max    = 120;
  axi_ar_ready_pct = 80;
  axi_r_lat_min    = 4;
  axi_r_lat_max    = 40;
  axi_r_gap_pct    = 10;

  // Counters of the window
  sat_regs.delete();
  for (int c = 0; c < NumCores; c++) begin
    if (c != Fast) sat_add(core_reg(c, SatOffStarved), "HIST_STARVED", c, SatStarved);
  end
  for (int c = 0; c < FastSlowCores; c++) sat_add(core_reg(c, CntRecords), "RECORDS", c, SatRecords);
  sat_add(core_reg(Fast, CntTriggers), "TRIGGERS", Fast, SatOther);
  sat_add(core_reg(Fast, CntRefused), "REFUSED", Fast, SatOther);
  sat_add(core_reg(Fast, CntIndexHits), "INDEX_HITS", Fast, SatOther);
  sat_add(core_reg(Fast, CntStarted), "STARTED", Fast, SatOther);
  sat_add(core_reg(Fast, CntKilled), "KILLED", Fast, SatOther);
  sat_add(core_reg(Fast, CntLate), "LATE", Fast, SatOther);
  sat_add(core_reg(Fast, SatOffStarved), "FAST_HIST_STARVED", Fast, SatOther);

  // Replay: the slow cores as in the saturation trace, the fast core from the first cycle on
  needed = warm + window + 2 * 8 * sat_regs.size() + 2000;
  rounds = int'((needed / SatGap + length - 1) / length);
  passes = int'((needed + FastLength - 1) / FastLength);
  for (int c = 0; c < FastSlowCores; c++) begin
    if (c % SatGap != 0) push_op(c, OpIdle, '0, 16'h1, 16'h1, 1'b0, c % SatGap);
    for (int k = 2; k < rounds + 2; k++) begin
      foreach (chains[(c+k)%FastSlowCores][i])
      push_op(c, OpAccessFast, chains[(c+k)%FastSlowCores][i], 16'h1, 16'h1, 1'b0, SatGap);
    end
  end
  for (int k = 0; k < passes && !fast_idle; k++) begin
    foreach (fast_chain[i]) push_op(Fast, OpLookup, fast_chain[i], 16'h1, 16'h1, 1'b0, 1);
  end

  // Lookups of the fast core that missed without a pending line bound its index-hit triggers.
  // They are sampled outside the counter reads, with room for the counters' delay.
  wait_cycles(warm - 20);
  misses_before = u_score.trigger_misses[Fast];
  wait_cycles(20);
  sat_read(1'b0);
  start          = cycle + 1;
  lookups_before = u_score.lookups_per_core[Fast];
  sat_window(window);
  fast_lookups = u_score.lookups_per_core[Fast] - lookups_before;
  sat_read(1'b1);
  wait_cycles(20);
  misses_after = u_score.trigger_misses[Fast];
  for (int c = 0; c < FastSlowCores; c++) begin
    if (core_q[c].size() == 0) tb_error($sformatf("w2: core %0d ran out of trace before the end", c));
  end
  if (core_q[Fast].size() == 0) tb_error("w2: the fast core ran out of trace before the end");

  // Figures
  sat_figures("w2", window, start);
  sat_report("w2", 1'b1);
  refused = sat_core_delta("REFUSED", Fast);
  tb_info($sformatf(
          "w2: fast core %0d lookups in the window (%0.3f per cycle), %0d missed without a pending line from cycle %0d on",
          fast_lookups,
          real'(fast_lookups) / real'(sat_cycles),
          misses_after - misses_before,
          sat_regs[0].first_at - 20
          ));
  tb_info($sformatf(
          "w2: fast core TRIGGERS +%0d, INDEX_HITS +%0d, REFUSED +%0d, STARTED +%0d, KILLED +%0d, LATE +%0d, HIST_STARVED +%0d",
          sat_core_delta(
              "TRIGGERS", Fast
          ),
          sat_core_delta(
              "INDEX_HITS", Fast
          ),
          refused,
          sat_core_delta(
              "STARTED", Fast
          ),
          sat_core_delta(
              "KILLED", Fast
          ),
          sat_core_delta(
              "LATE", Fast
          ),
          sat_core_delta(
              "FAST_HIST_STARVED", Fast
          )
          ));

  // The case is reached only with both rates presented
  if (sat_retires * SatGap * 100 < sat_cycles * FastSlowCores * 99)
    tb_error("w2: the slow cores did not present a retire every four cycles");
  if (fast_lookups * 100 < sat_cycles * 99)
    tb_error("w2: the fast core did not present a lookup every cycle");

  // Refusals counted, and only of index hits
  if (refused == 0) tb_error("w2: REFUSED of the fast core did not rise in the window");
  if (refused > misses_after - misses_before)
    tb_error($sformatf(
             "w2: REFUSED of the fast core rose by %0d, more than its %0d lookups that could hit the index",
             refused,
             misses_after - misses_before
             ));

  clear_cores();
  wait_idle(100_000);
  wait_cycles(400);
  read_counters_settled(snap);
  check_counters(snap, 1'b1);
  check_history_rings();
  u_score.check_table(NumCores);
endtask

// ==========================================================================
// First successor looked up behind its trigger
// ==========================================================================

// The follower looks up the head of a recorded chain, an index hit, and then its first successor
// gap cycles later, before the first prefetch can be valid. From the fourth cycle on the lookup
// is matched against the new stream, so it is a late match and no trigger. Before that it is a
// trigger of its own.
task automatic w1_case(input int follower, input int unsigned gap);
  localparam int Recorder = 0;
  line_addr_t             chain         [$];
  logic            [31:0] first_count   [4];
  logic            [31:0] last_count    [4];
  logic            [15:0] offsets       [4] = '{CntTriggers, CntIndexHits, CntStarted, CntKilled};
  longint unsigned        head_at = 0;
  longint unsigned        next_at = 0;
  int unsigned            waited = 0;
  int unsigned            expected;
  logic            [31:0] late_before;
  logic            [31:0] late_after;
  asid_t                  asid = 16'h61;
  vmid_t                  vmid = 16'h61;

  new_chain(chain, 40);
  record_chain(Recorder, chain, asid, vmid);
  wait_cycles(300);
  foreach (offsets[i]) reg_read(core_reg(follower, offsets[i]), first_count[i]);
  reg_read(core_reg(follower, CntLate), late_before);

  push_op(follower, OpLookup, chain[0], asid, vmid, 1'b0, gap);
  push_op(follower, OpLookup, chain[1], asid, vmid, 1'b0, 0);
  while (next_at == 0 && waited < 200) begin
    @(posedge clk);
    waited++;
    if (lookup_req[follower].valid === 1'b1 && lookup_ready[follower] === 1'b1) begin
      if (lookup_req[follower].addr == chain[0]) head_at = cycle;
      if (lookup_req[follower].addr == chain[1]) next_at = cycle;
    end
  end
  wait_core_idle(follower, 2000);
  wait_cycles(300);
  foreach (offsets[i]) reg_read(core_reg(follower, offsets[i]), last_count[i]);
  reg_read(core_reg(follower, CntLate), late_after);

  tb_info($sformatf(
          "w1 gap %0d: lookups handshaked in cycles %0d and %0d, TRIGGERS +%0d, INDEX_HITS +%0d, STARTED +%0d, KILLED +%0d, LATE +%0d",
          gap,
          head_at,
          next_at,
          last_count[0] - first_count[0],
          last_count[1] - first_count[1],
          last_count[2] - first_count[2],
          last_count[3] - first_count[3],
          late_after - late_before
          ));
  if (head_at == 0 || next_at != head_at + gap) begin
    tb_error($sformatf(
             "w1 gap %0d: case not reached, lookups handshaked in cycles %0d and %0d",
             gap,
             head_at,
             next_at
             ));
    return;
  end
  if (last_count[1] == first_count[1])
    tb_error($sformatf("w1 gap %0d: case not reached, the head did not hit the index", gap));
  expected = (gap >= 4) ? 1 : 2;
  if (last_count[0] - first_count[0] != expected)
    tb_error($sformatf(
             "w1 gap %0d: TRIGGERS[%0d] rose by %0d, expected %0d",
             gap,
             follower,
             last_count[0] - first_count[0],
             expected
             ));
  if (gap >= 4 && last_count[2] - first_count[2] != 1)
    tb_error($sformatf(
             "w1 gap %0d: STARTED[%0d] rose by %0d for one index hit",
             gap,
             follower,
             last_count[2] - first_count[2]
             ));
endtask

task automatic test_w1_first_successor();
  init_block(2'd1, 10, 0, 8, 4);
  w1_case(1, 4);
  w1_case(2, 3);
endtask

// ==========================================================================
// Overload by new addresses
// ==========================================================================

// Half the cores replay chains at one line per 4 cycles each and record them again, and the
// other half retire new addresses at the same pace, so four records per cycle. Drops are
// allowed. Every drop must be counted where the testbench can see or bound it.
task automatic test_sat_overload(input longint unsigned window);
  line_addr_t             chains                   [MaxCores] [$];
  counters_t              cnt_end;
  logic            [31:0] totals                   [       8];
  longint unsigned        start;
  int unsigned            length;
  int unsigned            rounds;
  int unsigned            replayers = NumCores / 2;
  longint                 misses = 0;
  longint                 misses_lo = 0;
  longint                 misses_hi = 0;
  longint unsigned        installs;
  if ($value$plusargs("window=%d", window));
  u_score.expect_samples = 1'b1;
  init_block(2'd1, 12, 0, 16, 0);
  for (int c = 0; c < MaxCores; c++) hist_lines_written[c] = 0;
  hist_count_on = 1'b1;
  length        = int'((500 + window) / SatGap) + 50;
  if ($value$plusargs("chain=%d", length));
  for (int c = 0; c < replayers; c++) new_chain(chains[c], length);

  // Training at one record per cycle and full sampling, no lookups
  for (int c = 0; c < replayers; c++) begin
    if (c != 0) push_op(c, OpIdle, '0, 16'h1, 16'h1, 1'b0, c);
    foreach (chains[c][i]) push_op(c, OpRetire, chains[c][i], 16'h1, 16'h1, 1'b0, replayers);
  end
  wait_idle(40_000);
  wait_cycles(200);

  // Replay at 1/4 sampling under metadata write backpressure. Replaying core c walks the chains
  // of cores c+1, c+2 and on, so that the trace outlasts the window and the counter reads.
  reg_write(RegThrottle, 32'h1 | (32'd16 << 4) | (32'h1 << 12) | (32'd2 << 16));
  axi_aw_ready_pct = 80;
  axi_w_ready_pct  = 90;
  axi_b_lat_min    = 60;
  axi_b_lat_max    = 120;
  sat_list();
  rounds = int'(((500 + window + 2 * 8 * sat_regs.size() + 1000) / SatGap + length - 1) / length);
  for (int c = 0; c < NumCores; c++) begin
    int unsigned offset = (c % replayers) / 2;
    if (offset != 0) push_op(c, OpIdle, '0, 16'h1, 16'h1, 1'b0, offset);
    for (int k = 1; k <= rounds; k++) begin
      for (int i = 0; i < length; i++) begin
        if (c < replayers)
          push_op(c, OpAccessFast, chains[(c+k)%replayers][i], 16'h1, 16'h1, 1'b0, SatGap);
        else push_op(c, OpRetire, mix_line(11, $urandom, i), 16'h1, 16'h1, 1'b0, SatGap);
      end
    end
  end
  wait_cycles(500);
  sat_read(1'b0);
  start = cycle + 1;
  sat_window(window);
  sat_read(1'b1);
  sat_figures("overload", window, start);
  sat_report("overload", 1'b0);
  if (sat_retires * SatGap * 100 < sat_cycles * NumCores * 99)
    tb_error("the trace did not present a retire every four cycles on every core");
  for (int c = 0; c < NumCores; c++) begin
    if (core_q[c].size() == 0) tb_error($sformatf("core %0d ran out of trace before the end", c));
  end

  // Accounting at rest, once every queued line has been written
  wait_idle(100_000);
  wait_cycles(400);
  read_counters_settled(cnt_end);
  print_counters(cnt_end);
  check_counters(cnt_end, 1'b1);
  for (int i = 0; i < 8; i++) reg_read(RegUpdSampled + 16'(4 * i), totals[i]);

  // Records: every recorded retire is in a written history line
  for (int c = 0; c < NumCores; c++) begin
    longint unsigned records = cnt_end[c][cnt_index(CntRecords)];
    if (hist_lines_written[c] != records / SlotsPerLine)
      tb_error($sformatf(
               "core %0d: %0d history lines written for %0d records, expected %0d",
               c,
               hist_lines_written[c],
               records,
               records / SlotsPerLine
               ));
  end

  // Fills: every on-chip miss of a recording core ends as a completed or a dropped fill. REFUSED
  // also holds the index hits and bucket-fill starts that the stream engine refuses, which the
  // ports cannot separate from refused triggers. Every index hit is started or refused, and a
  // fill start needs a completed fill, so the engine's refusals of core c lie between
  // INDEX_HITS - STARTED and the smaller of REFUSED and INDEX_HITS + FILLS - STARTED.
  for (int c = 0; c < NumCores; c++) begin
    longint triggers = longint'(cnt_end[c][cnt_index(CntTriggers)]);
    longint refused = longint'(cnt_end[c][cnt_index(CntRefused)]);
    longint ihits = longint'(cnt_end[c][cnt_index(CntIndexHits)]);
    longint started = longint'(cnt_end[c][cnt_index(CntStarted)]);
    longint engine_lo = ihits - started;
    longint engine_hi = ihits + longint'(totals[3]) - started;
    if (engine_lo < 0) engine_lo = 0;
    if (engine_hi > refused) engine_hi = refused;
    misses += triggers - refused - ihits;
    misses_lo += triggers - refused - ihits + engine_lo;
    misses_hi += triggers - refused - ihits + engine_hi;
  end
  tb_info($sformatf(
          "overload: %0d to %0d admitted triggers missed on chip (%0d without the stream engine's refusals), FILLS %0d, FILLS_DROPPED %0d",
          misses_lo,
          misses_hi,
          misses,
          totals[3],
          totals[4]
          ));
  if (misses_lo > longint'(totals[3]) + longint'(totals[4]) ||
      misses_hi < longint'(totals[3]) + longint'(totals[4]))
    tb_error($sformatf(
             "%0d to %0d on-chip misses, but FILLS %0d plus FILLS_DROPPED %0d is %0d",
             misses_lo,
             misses_hi,
             totals[3],
             totals[4],
             totals[3] + totals[4]
             ));

  // Bucket traffic: each fill and each victim write-back reads its bucket once
  tb_info($sformatf(
          "overload: %0d bucket reads and %0d bucket writes seen, VICTIMS_WRITTEN %0d, VICTIMS_DROPPED %0d",
          table_reads,
          table_writes_ok,
          totals[5],
          totals[6]
          ));
  if (table_reads != longint'(totals[3]) + longint'(totals[5]))
    tb_error($sformatf(
             "%0d bucket reads seen, FILLS %0d plus VICTIMS_WRITTEN %0d is %0d",
             table_reads,
             totals[3],
             totals[5],
             totals[3] + totals[5]
             ));

  // Victims: every eviction comes from an update or a fill install
  installs = longint'(totals[0]) - longint'(totals[1]) + longint'(totals[3]);
  if (longint'(totals[5]) + longint'(totals[6]) > installs)
    tb_error($sformatf(
             "VICTIMS_WRITTEN %0d plus VICTIMS_DROPPED %0d exceed the %0d installs that can evict",
             totals[5],
             totals[6],
             installs
             ));
  hist_count_on = 1'b0;
  check_history_rings();
  u_score.check_table(NumCores);
endtask

// ==========================================================================
// History supply at the open line
// ==========================================================================

// Records fill the recorder's open line up to slot 0, so that the chain's line positions are known
task automatic pad_open_line(input int core, input asid_t asid, input vmid_t vmid);
  int unsigned pad = (SlotsPerLine - cur_slot[core]) % SlotsPerLine;
  for (int i = 0; i < pad; i++) push_op(core, OpAccessFast, fresh_line(), asid, vmid, 1'b0, 2);
  wait_core_idle(core, 5000);
  wait_cycles(50);
endtask

function automatic int unsigned requested_lines(int core, line_addr_t lines[$], int unsigned first,
                                                longint unsigned since);
  int unsigned count = 0;
  for (int i = first; i < lines.size(); i++) if (requested_since(core, lines[i], since)) count++;
  return count;
endfunction

// A stream starts from a record of the recorder's open line, or of the line before it, while
// the line after the open one is not yet written. The recorder then closes the line and goes on,
// and the follower walks the whole chain.
task automatic v1_case(input int recorder, input int follower, input bit in_open_line);
  localparam int unsigned Before = 2 * SlotsPerLine + 6;
  localparam int unsigned After = 3 * SlotsPerLine;
  line_addr_t             chain                                                            [$];
  int unsigned            head;
  logic            [31:0] first_count                                                      [3];
  logic            [31:0] last_count                                                       [3];
  longint unsigned        hits_before = u_score.hits_per_core[follower];
  longint unsigned        triggered;
  int unsigned            later;
  asid_t                  asid = 16'h31;
  vmid_t                  vmid = 16'h31;
  string                  where = in_open_line ? "open line" : "line before the open line";

  pad_open_line(recorder, asid, vmid);
  new_chain(chain, Before + After);
  for (int i = 0; i < Before; i++) push_op(recorder, OpAccessFast, chain[i], asid, vmid, 1'b0, 2);
  wait_core_idle(recorder, 5000);
  wait_cycles(300);
  if (cur_slot[recorder] != 6)
    tb_error($sformatf("recorder's open line holds %0d records, expected 6", cur_slot[recorder]));

  // Slot 0 of the open line, or slot 8 of the line before it
  head = in_open_line ? Before - 6 : Before - 6 - SlotsPerLine + 8;
  reg_read(core_reg(follower, CntStarted), first_count[0]);
  reg_read(core_reg(follower, CntKilled), first_count[1]);
  reg_read(core_reg(follower, CntIndexHits), first_count[2]);
  triggered = cycle;
  push_op(follower, OpLookup, chain[head], asid, vmid, 1'b0, 120);

  // The rest of the chain is recorded while the stream holds the partial line
  push_op(recorder, OpIdle, '0, asid, vmid, 1'b0, 60);
  for (int i = Before; i < Before + After; i++)
    push_op(recorder, OpAccessFast, chain[i], asid, vmid, 1'b0, 4);
  for (int i = head + 1; i < Before + After - 4; i++)
    push_op(follower, OpLookup, chain[i], asid, vmid, 1'b1, 60);
  wait_core_idle(follower, 60_000);
  wait_core_idle(recorder, 5000);
  wait_cycles(300);

  reg_read(core_reg(follower, CntStarted), last_count[0]);
  reg_read(core_reg(follower, CntKilled), last_count[1]);
  reg_read(core_reg(follower, CntIndexHits), last_count[2]);
  later = requested_lines(follower, chain, Before, triggered);
  tb_info($sformatf(
          "v1 %s: streams started %0d, killed %0d, index hits %0d, %0d of %0d walked lines hit, %0d lines recorded after the trigger prefetched",
          where,
          last_count[0] - first_count[0],
          last_count[1] - first_count[1],
          last_count[2] - first_count[2],
          u_score.hits_per_core[follower] - hits_before,
          Before + After - 5 - head,
          later
          ));
  if (last_count[1] != first_count[1])
    tb_error($sformatf(
             "v1 %s: KILLED[%0d] rose by %0d", where, follower, last_count[1] - first_count[1]));
  if (last_count[0] - first_count[0] != 1)
    tb_error($sformatf(
             "v1 %s: %0d streams started for one walk of the chain",
             where,
             last_count[0] - first_count[0]
             ));
  if (later == 0)
    tb_error($sformatf("v1 %s: no line recorded after the trigger was prefetched", where));
endtask

task automatic test_v1_open_line();
  u_score.expect_samples = 1'b1;
  init_block(2'd1, 10, 0, 8, 4);
  v1_case(0, 1, 1'b1);
  v1_case(2, 3, 1'b0);
endtask

// ==========================================================================
// History reads across a kill and a reallocation
// ==========================================================================

// Three filler streams of the follower leave one context free, so that the next stream takes the
// context of the last one killed. Kill by mismatch is off. The fillers are never confirmed and
// stay catching up, so each is killed once the follower has looked up more than 38 lines since
// its allocation. Padding after each filler chain keeps the other heads out of the lines a
// filler reads (at most 38 records past its head), so no catch-up compare can match.
localparam int unsigned FillerStreams = 3;
localparam int unsigned FillerPad = 3 * SlotsPerLine + 3;
localparam int unsigned CatchUpLookups = 38;

task automatic occupy_contexts(input int follower, input int recorder, input asid_t asid,
                               input vmid_t vmid, output line_addr_t fillers[3][$]);
  logic [31:0] first_count;
  logic [31:0] last_count;
  for (int k = 0; k < FillerStreams; k++) begin
    new_chain(fillers[k], 16);
    foreach (fillers[k][i]) push_op(recorder, OpAccessFast, fillers[k][i], asid, vmid, 1'b0, 2);
    for (int i = 0; i < FillerPad; i++)
      push_op(recorder, OpAccessFast, fresh_line(), asid, vmid, 1'b0, 2);
  end
  wait_core_idle(recorder, 5000);
  wait_cycles(300);
  reg_read(core_reg(follower, CntStarted), first_count);
  for (int k = 0; k < 3; k++) push_op(follower, OpLookup, fillers[k][0], asid, vmid, 1'b0, 60);
  wait_core_idle(follower, 5000);
  wait_cycles(300);
  reg_read(core_reg(follower, CntStarted), last_count);
  if (last_count - first_count != 3)
    tb_error(
        $sformatf(
        "%0d filler streams started on core %0d, expected 3", last_count - first_count, follower));
endtask

// Counters of the follower read around each step of the reallocation tests
typedef enum int {
  StepStarted,
  StepKilled,
  StepTriggers,
  StepRefused,
  StepFiltInflight,
  StepFiltHeld,
  StepFiltRecent,
  StepFiltDemand,
  StepCounters
} step_count_e;

localparam logic [15:0] StepOffsets[StepCounters] = '{
    CntStarted,
    CntKilled,
    CntTriggers,
    CntRefused,
    CntFiltInflight,
    CntFiltHeld,
    CntFiltRecent,
    CntFiltDemand
};

typedef logic [31:0] step_counts_t[StepCounters];

task automatic read_step_counts(input int core, output step_counts_t counts);
  for (int i = 0; i < StepCounters; i++) reg_read(core_reg(core, StepOffsets[i]), counts[i]);
endtask

// Read latency bound L of the history supply, from the AR handshake to the last R beat, and the
// cycles after a stream's allocation by which its first line is answered or the stream killed
localparam int unsigned ReadLatencyBound = 80;
localparam int unsigned FirstLineBound = ReadLatencyBound + 16;

// The old stream's first read answers after FirstReadLatency cycles, failed or stale, and its
// second read of the ring after SecondReadLatency, so that the second answer arrives after the
// context has gone to a stream of another VMID. With no R gaps both end within the bound.
localparam int unsigned FirstReadLatency = 20;
localparam int unsigned SecondReadLatency = 70;
localparam int unsigned NewChainLength = 40;

// The first history read of a stream fails (or is stale), while its second read of the same
// ring is in flight, or waits at AR when hold_ar is set. The stream is killed, its context goes
// to a stream of another VMID, and the second read then returns OKAY with the old ring's lines.
task automatic test_v2_realloc(input bit stale, input bit hold_ar);
  localparam int unsigned Follower = 3;
  line_addr_t             old_chain                                                    [$];
  line_addr_t             new_chain_lines                                              [$];
  line_addr_t             fillers                                                      [3] [$];
  step_counts_t           before_old;
  step_counts_t           before_new;
  step_counts_t           after_new;
  logic            [31:0] value;
  logic            [31:0] stray_before;
  logic            [31:0] killed;
  seq_t                   head_seq;
  phys_addr_t             head_line;
  int unsigned            waited = 0;
  int unsigned            saved                                                        [2];
  longint unsigned        first_ar_at;
  longint unsigned        trigger_at;
  longint unsigned        alloc_at;
  longint unsigned        started;
  longint unsigned        killed_new;
  longint unsigned        triggers;
  longint unsigned        refused;
  longint unsigned        dropped;
  asid_t                  asid = 16'h41;
  vmid_t                  old_vmid = 16'h41;
  vmid_t                  new_vmid = 16'h42;
  string                  name = stale ? "v2 stale" : hold_ar ? "v2 held" : "v2 error";
  u_score.expect_samples = 1'b1;
  init_block(2'd1, 10, 0, 8, 0);
  reg_write(RegIrqEnable, 32'h1);

  // Old chain on core 0's ring, new chain of another VMID on core 1's
  pad_open_line(0, asid, old_vmid);
  new_chain(old_chain, 5 * SlotsPerLine);
  new_chain(new_chain_lines, NewChainLength);
  foreach (old_chain[i]) push_op(0, OpAccessFast, old_chain[i], asid, old_vmid, 1'b0, 2);
  foreach (new_chain_lines[i])
    push_op(1, OpAccessFast, new_chain_lines[i], asid, new_vmid, 1'b0, 2);
  wait_core_idle(0, 5000);
  wait_core_idle(1, 5000);
  wait_cycles(400);
  occupy_contexts(Follower, 2, asid, old_vmid, fillers);
  reg_read(RegStrayOrError, stray_before);
  reg_read(RegErrStatus, value);
  if (value[0]) tb_error($sformatf("%s: ERR_STATUS %h before the case", name, value));

  // Scripted answers of the old ring, AR always ready and R without gaps
  head_seq  = last_rec[old_chain[3]].seq;
  head_line = ring_addr(0, head_seq);
  if (stale) begin
    axi_data_t beat;
    beat                                    = axi_read_beat(beat_addr_t'((head_line >> 5) + 1));
    beat[255:224]                           = ~beat[255:224];
    axi_mem[beat_addr_t'((head_line>>5)+1)] = beat;
    ring_check_off[0]                       = 1'b1;
  end
  saved            = '{axi_ar_ready_pct, axi_r_gap_pct};
  axi_ar_ready_pct = 100;
  axi_r_gap_pct    = 0;
  region_watch(sh_ring_base[0], ring_end(0));
  u_axi_mem.read_script.delete();
  u_axi_mem.script_lo = sh_ring_base[0];
  u_axi_mem.script_hi = ring_end(0);
  u_axi_mem.read_script.push_back('{latency: FirstReadLatency,
                                  resp: stale ? AxiRespOkay : AxiRespSlvErr});
  u_axi_mem.read_script.push_back('{latency: SecondReadLatency, resp: AxiRespOkay});

  // Only the two stored successors of the old head may issue from now on
  hist_forbid.delete();
  foreach (old_chain[i]) if (i != 4 && i != 5) hist_forbid[make_key(Follower, old_chain[i])] = 1'b1;
  hist_forbid_from = cycle;
  read_step_counts(Follower, before_old);
  push_op(Follower, OpLookup, old_chain[3], asid, old_vmid, 1'b0, 0);

  // AR is held from the first read's handshake on, so that the second read waits at AR
  while (region_reads == 0 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  first_ar_at = cycle;
  if (hold_ar) axi_ar_ready_pct = 0;
  if (region_reads == 0) tb_error($sformatf("%s: the old stream read no history line", name));

  // Up to the reallocation only the old stream starts and ends. Its counters are read while
  // its first read is out, so that the new head follows the kill at once.
  before_new = before_old;
  reg_read(core_reg(Follower, CntStarted), before_new[StepStarted]);
  reg_read(core_reg(Follower, CntTriggers), before_new[StepTriggers]);
  reg_read(core_reg(Follower, CntRefused), before_new[StepRefused]);
  if (before_new[StepStarted] - before_old[StepStarted] != 1 ||
      before_new[StepTriggers] - before_old[StepTriggers] != 1 ||
      before_new[StepRefused] != before_old[StepRefused])
    tb_error($sformatf(
             "%s: STARTED, TRIGGERS and REFUSED of core %0d rose by %0d, %0d and %0d for the old head, expected 1, 1 and 0",
             name,
             Follower,
             before_new[StepStarted] - before_old[StepStarted],
             before_new[StepTriggers] - before_old[StepTriggers],
             before_new[StepRefused] - before_old[StepRefused]
             ));

  // The old stream is killed by its first answer, or by the first-line bound at the latest
  while (region_reads - region_outstanding == 0 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  reg_read(core_reg(Follower, CntKilled), killed);
  while (killed == before_old[StepKilled] && cycle < first_ar_at + FirstLineBound + 2) begin
    reg_read(core_reg(Follower, CntKilled), killed);
  end
  before_new[StepKilled] = killed;
  tb_info($sformatf(
          "%s: first history read done at cycle %0d, old stream killed by cycle %0d, %0d of %0d reads of the old ring in flight, %0d waiting at AR",
          name,
          region_last_done,
          cycle,
          region_outstanding,
          region_reads,
          region_ar_waiting()
          ));
  if (region_reads - region_outstanding == 0)
    tb_error($sformatf("%s: first history read never returned", name));
  if (hold_ar && !region_ar_waiting())
    tb_error($sformatf(
             "%s: case not reached, no later read of the old ring waited at AR when the old stream was killed",
             name
             ));
  if (!hold_ar && region_outstanding == 0)
    tb_error($sformatf(
             "%s: case not reached, no later read of the old ring was in flight when the old stream was killed",
             name
             ));
  if (killed - before_old[StepKilled] != 1)
    tb_error($sformatf(
             "%s: KILLED[%0d] rose by %0d within %0d cycles of the first history read, expected 1 (the old stream)",
             name,
             Follower,
             killed - before_old[StepKilled],
             FirstLineBound
             ));

  // The new chain's head takes the freed context, the only free one beside the fillers. The
  // head goes at once, and each later lookup waits for the data before it.
  foreach (new_chain_lines[i])
    push_op(Follower, OpLookup, new_chain_lines[i], asid, new_vmid, i != 0, i == 0 ? 0 : 40);
  waited = 0;
  while (!(lookup_req[Follower].valid === 1'b1 && lookup_ready[Follower] === 1'b1 &&
           lookup_req[Follower].addr == new_chain_lines[0]) && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  trigger_at = cycle;
  waited     = 0;
  while (!requested_since(
      Follower, new_chain_lines[1], trigger_at
  ) && waited < 7) begin
    @(posedge clk);
    waited++;
  end
  alloc_at = cycle - 1;
  if (!requested_since(Follower, new_chain_lines[1], trigger_at))
    tb_error($sformatf(
             "%s: case not reached, the new stream's first successor was not requested within 6 cycles of its trigger",
             name
             ));

  // The held read goes out once the new stream holds the context
  if (hold_ar) begin
    if (!region_ar_waiting())
      tb_error(
          $sformatf(
          "%s: case not reached, no read of the old ring waits at AR after the reallocation", name
          ));
    axi_ar_ready_pct = 100;
  end
  wait_core_idle(Follower, 40_000);
  waited = 0;
  while (region_outstanding != 0 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(300);
  hist_forbid_from = NotDone;
  read_step_counts(Follower, after_new);
  started    = after_new[StepStarted] - before_new[StepStarted];
  killed_new = after_new[StepKilled] - before_new[StepKilled];
  triggers   = after_new[StepTriggers] - before_new[StepTriggers];
  refused    = after_new[StepRefused] - before_new[StepRefused];
  dropped    = 0;
  for (int i = StepFiltInflight; i <= StepFiltDemand; i++) dropped += after_new[i] - before_old[i];
  tb_info($sformatf(
          "%s: after the reallocation at cycle %0d, started %0d, killed %0d, triggers %0d, refused %0d, dropped %0d, old-ring prefetches %0d, last old-ring answer at cycle %0d, longest old-ring read %0d cycles",
          name,
          alloc_at,
          started,
          killed_new,
          triggers,
          refused,
          dropped,
          hist_forbid_seen,
          region_last_done,
          region_latency_max
          ));

  // The stimulus stays within the read latency bound, and an old answer follows the reallocation
  if (region_latency_max > ReadLatencyBound)
    tb_error($sformatf(
             "%s: a read of the old ring took %0d cycles from AR to its last beat, beyond %0d",
             name,
             region_latency_max,
             ReadLatencyBound
             ));
  if (region_last_done <= alloc_at)
    tb_error($sformatf(
             "%s: case not reached, every read of the old ring ended by the reallocation in cycle %0d",
             name,
             alloc_at
             ));

  // The new stream follows its own ring past its first line
  if (requested_lines(Follower, new_chain_lines, SlotsPerLine, trigger_at) == 0)
    tb_error($sformatf("%s: the new stream issued nothing from its second history line on", name));

  // With no candidate dropped, every later lookup of the walk matches the new stream, so its
  // head is the only trigger and start, and the fillers die by the lookup limit of a
  // catching-up stream (1 + 40 lookups follow every filler's allocation). A dropped candidate
  // leaves its address unmatched and lets the walk start further streams, and then only bounds
  // hold: the new stream is never killed, and every start needs a trigger of the walk.
  if (dropped == 0) begin
    if (started != 1 || triggers != 1 || refused != 0 || killed_new != FillerStreams)
      tb_error($sformatf(
               "%s: STARTED, TRIGGERS, REFUSED and KILLED of core %0d rose by %0d, %0d, %0d and %0d over the walk, expected 1, 1, 0 and %0d",
               name,
               Follower,
               started,
               triggers,
               refused,
               killed_new,
               FillerStreams
               ));
  end else begin
    tb_info($sformatf(
            "%s: %0d candidates dropped since the old head, counts checked as bounds", name, dropped
            ));
    if (started < 1 || started > triggers || triggers > NewChainLength ||
        killed_new > FillerStreams + started - 1)
      tb_error($sformatf(
               "%s: STARTED %0d, TRIGGERS %0d and KILLED %0d of core %0d over the walk break the bounds",
               name,
               started,
               triggers,
               killed_new,
               Follower
               ));
  end

  // Errors: a stale answer is none, a failed read is logged once against the ring's core
  reg_read(RegStrayOrError, value);
  if (value - stray_before != (stale ? 0 : 1))
    tb_error(
        $sformatf(
        "%s: STRAY_OR_ERROR rose by %0d, expected %0d", name, value - stray_before, stale ? 0 : 1));
  if (stale) begin
    reg_read(RegErrStatus, value);
    if (value[0]) tb_error($sformatf("%s: ERR_STATUS %h after a stale answer", name, value));
    reg_read(RegIrqStatus, value);
    if (value[0]) tb_error($sformatf("%s: IRQ_STATUS %h after a stale answer", name, value));
  end else begin
    spec_err_expect(name, 0, 0, 0, 1'b0);
    reg_read(RegErrAddrLo, value);
    if (value[31:6] != head_line[31:6])
      tb_error($sformatf(
               "%s: ERR_ADDR_LO %h, expected an address in line %h", name, value, head_line));
    reg_expect(RegErrAddrHi, 32'(head_line[45:32]), "ERR_ADDR_HI");
    if (irq !== 1'b1) tb_error($sformatf("%s: irq_o low after the read error", name));
  end
  axi_ar_ready_pct = saved[0];
  axi_r_gap_pct    = saved[1];
  u_axi_mem.read_script.delete();
endtask

// ==========================================================================
// Drain with a history read queued, then a ring move
// ==========================================================================

// The follower's stream on core 0's ring asks for a line while AR is held. Core 0 is drained,
// AR is released only after 600 cycles or at done, and the ring moves. A stream on another ring
// then takes the freed context before the held read can return.
task automatic test_v2_drain_move();
  localparam int unsigned Follower = 1;
  line_addr_t             old_chain                               [$];
  line_addr_t             other_chain                             [$];
  line_addr_t             moved_chain                             [$];
  line_addr_t             fillers                                 [3] [$];
  logic            [31:0] value;
  logic            [31:0] stray_before;
  logic            [31:0] first_count                             [2];
  logic            [31:0] last_count                              [2];
  int unsigned            polls = 0;
  bit                     done = 1'b0;
  bit                     early = 1'b0;
  phys_addr_t             old_base;
  phys_addr_t             old_end;
  phys_addr_t             moved_base = RingRegion + 46'h0020_0000;
  longint unsigned        moved_at;
  asid_t                  asid = 16'h51;
  vmid_t                  vmid = 16'h51;
  u_score.expect_samples = 1'b1;
  init_block(2'd1, 10, 0, 8, 0);
  reg_write(RegIrqEnable, 32'h1);
  reg_read(RegStrayOrError, stray_before);

  // Old chain on core 0's ring, the other chain and the fillers on core 2's
  new_chain(old_chain, 4 * SlotsPerLine);
  new_chain(other_chain, 40);
  foreach (old_chain[i]) push_op(0, OpAccessFast, old_chain[i], asid, vmid, 1'b0, 2);
  wait_core_idle(0, 5000);
  occupy_contexts(Follower, 2, asid, vmid, fillers);
  foreach (other_chain[i]) push_op(2, OpAccessFast, other_chain[i], asid, vmid, 1'b0, 2);
  wait_core_idle(2, 5000);
  wait_cycles(400);
  old_base = sh_ring_base[0];
  old_end  = ring_end(0);
  region_watch(old_base, old_end);
  u_axi_mem.read_script.delete();
  u_axi_mem.script_lo = old_base;
  u_axi_mem.script_hi = old_end;
  u_axi_mem.read_script.push_back('{latency: 150, resp: AxiRespOkay});

  // The old chain's stream asks for its first line while AR is held
  axi_ar_ready_pct = 0;
  push_op(Follower, OpLookup, old_chain[2], asid, vmid, 1'b0, 0);
  wait_cycles(40);
  if (!region_ar_waiting())
    tb_error("v2 drain: case not reached, no history read of core 0's ring waits at AR");

  // Drain while the read waits
  reg_write(RegMaintCmd, 32'(OpDrain) | (32'd0 << 8));
  while (!done && polls < 400) begin
    wait_cycles(8);
    reg_read(RegMaintStatus, value);
    polls++;
    if (polls == 50) axi_ar_ready_pct = 100;
    if (value[StDone] && !value[StBusy]) begin
      done = 1'b1;
      if (region_ar_waiting() || region_outstanding != 0) early = 1'b1;
    end
  end
  if (!done) tb_error("v2 drain: drain of core 0 not done");
  if (early)
    tb_error($sformatf(
             "v2 drain: drain reported done by cycle %0d with a history read of the ring %s",
             cycle,
             region_ar_waiting() ? "waiting at AR" : "outstanding"
             ));
  reg_write(RegMaintStatus, 32'h1 << StDone);
  sh_maint_busy = 1'b0;

  // Ring move, after which the old ring's memory answers DECERR
  reg_write(core_reg(0, CoreRingBaseLo), moved_base[31:0]);
  reg_write(core_reg(0, CoreRingBaseHi), 32'(moved_base[45:32]));
  moved_at = cycle;
  begin
    err_range_t range;
    range.lo       = old_base;
    range.hi       = old_end;
    range.resp     = AxiRespDecErr;
    range.on_read  = 1'b1;
    range.on_write = 1'b1;
    err_ranges.push_back(range);
  end

  // A stream on core 2's ring takes the freed context, then AR is released
  reg_read(core_reg(Follower, CntStarted), first_count[0]);
  reg_read(core_reg(Follower, CntKilled), first_count[1]);
  foreach (other_chain[i]) push_op(Follower, OpLookup, other_chain[i], asid, vmid, 1'b1, 40);
  wait_cycles(30);
  axi_ar_ready_pct = 100;
  wait_core_idle(Follower, 40_000);
  wait_cycles(300);
  reg_read(core_reg(Follower, CntStarted), last_count[0]);
  reg_read(core_reg(Follower, CntKilled), last_count[1]);
  tb_info($sformatf(
          "v2 drain: %0d reads of the old ring, last done at cycle %0d, ring moved at cycle %0d, %0d failed",
          region_reads,
          region_last_done,
          moved_at,
          region_errors
          ));
  tb_info($sformatf(
          "v2 drain: stream after the move, started %0d, killed %0d, %0d of %0d lines requested",
          last_count[0] - first_count[0],
          last_count[1] - first_count[1],
          requested_lines(
              Follower, other_chain, 3, moved_at
          ),
          other_chain.size() - 3
          ));
  // The old chain's stream ended before the move, and only the fillers die after it, each by
  // the lookup limit of a catching-up stream
  if (last_count[1] - first_count[1] != FillerStreams)
    tb_error($sformatf(
             "v2 drain: KILLED[%0d] rose by %0d after the move, expected %0d (the fillers)",
             Follower,
             last_count[1] - first_count[1],
             FillerStreams
             ));
  if (requested_lines(Follower, other_chain, 3, moved_at) == 0)
    tb_error("v2 drain: the stream after the move issued nothing past its stored successors");

  // Recording resumes on the moved ring, and a stream follows it
  reg_write(core_reg(0, CoreCtrl), 32'h1 | (32'h1 << 4) | (32'h1 << 8));
  new_chain(moved_chain, 40);
  foreach (moved_chain[i]) push_op(0, OpAccessFast, moved_chain[i], asid, vmid, 1'b0, 2);
  wait_core_idle(0, 5000);
  wait_cycles(400);
  moved_at = cycle;
  foreach (moved_chain[i]) push_op(3, OpLookup, moved_chain[i], asid, vmid, 1'b1, 40);
  wait_core_idle(3, 40_000);
  wait_cycles(300);
  tb_info($sformatf(
          "v2 drain: chain on the moved ring, %0d of %0d lines requested",
          requested_lines(
              3, moved_chain, 3, moved_at
          ),
          moved_chain.size() - 3
          ));
  if (requested_lines(3, moved_chain, 3, moved_at) == 0)
    tb_error("v2 drain: no stream followed the chain recorded on the moved ring");

  // No metadata error anywhere
  if (region_errors != 0)
    tb_error($sformatf("v2 drain: %0d reads of the old ring failed after the move", region_errors));
  reg_read(RegErrStatus, value);
  if (value[0]) tb_error($sformatf("v2 drain: ERR_STATUS %h, expected no error", value));
  reg_read(RegStrayOrError, value);
  if (value != stray_before)
    tb_error($sformatf("v2 drain: STRAY_OR_ERROR rose from %0d to %0d", stray_before, value));
  err_ranges.delete();
  u_axi_mem.read_script.delete();
endtask
