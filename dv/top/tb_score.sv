// ============================================================================
// tb_score.sv : Scoreboard, lookup checker and latency checker
// ============================================================================

module tb_score
  import dpf_pkg::*;
  import tb_pkg::*;
  import tb_ref_pkg::*;
#(
  parameter int unsigned NumCores   = 16,
  parameter int unsigned PbufLines  = 32,
  parameter int unsigned LlcCredits = 64
) (
  input logic                          clk_i,
  input logic                          rst_ni,
  input lookup_req_t [   NumCores-1:0] lookup_req_i,
  input logic        [   NumCores-1:0] lookup_ready_i,
  input lookup_rsp_t [   NumCores-1:0] lookup_rsp_i,
  input retire_req_t [   NumCores-1:0] retire_req_i,
  input logic        [   NumCores-1:0] retire_ready_i,
  input hint_req_t   [   NumCores-1:0] hint_req_i,
  input logic        [   NumCores-1:0] hint_ready_i,
  input snoop_req_t                    snoop_req_i,
  input logic                          snoop_ready_i,
  input logic                          snoop_ack_i,
  input llc_req_t    [NumLlcPorts-1:0] llc_req_i,
  input llc_rsp_t    [NumLlcPorts-1:0] llc_rsp_i,
  input axi_req_t                      axi_req_i,
  input apb_rsp_t                      apb_rsp_i,
  input logic                          irq_i
);

  localparam int unsigned BankLines = PbufLines / 2;
  localparam int unsigned BoundCycles = 6;
  localparam int unsigned MatchWindow = 12;
  // Cycles after the release in which every output is still at its reset value
  localparam int unsigned QuietCycles = FirstAcceptCycle;
  localparam int unsigned InflightMax = MaxInflight;

  typedef struct {
    longint unsigned cycle;
    line_addr_t      addr;
    bit              may_hit;
    line_data_t      data;
    bit              recurring;
    bit              not_pending;
    issue_note_e     note;
    int unsigned     src;
    bit              probe;
    bit              sure;
  } lookup_t;

  // Lookups handshaked in this range must hit wherever the model holds their line valid and no
  // allocation can have evicted it
  longint unsigned sure_from = 64'hFFFF_FFFF_FFFF_FFFF;
  longint unsigned sure_until = 0;

  // Demand misses that may have started or moved a stream, newest last
  typedef struct {
    line_addr_t addr;
    trig_kind_e kind;
  } miss_origin_t;

  localparam int unsigned OriginsKept = 16;

  // A lookup that may be a trigger, judged when its match window closes
  typedef struct {
    longint unsigned cycle;
    line_addr_t      addr;
    idx_state_e      state;
    line_addr_t      succ;
    bit              answered;
    bit              hit;
    bit              matched;
    int unsigned     lat;
    line_addr_t      got;
    int unsigned     got_port;
    bit              filtered;
    bit              recent;
    bit              contended;
    bit              watched;
    bit              quiet;
    bit              held_maybe;
  } trigger_t;

  lookup_t         pending           [   NumCores] [$];
  // Poisoned fills of this cycle, which a lookup in the same cycle still finds pending
  flight_t         poisoned_now      [      key_t];
  miss_origin_t    recent_misses     [   NumCores] [$];
  trigger_t        triggers          [   NumCores] [$];
  longint unsigned since_reset;
  longint unsigned pf_off_since      [   NumCores];
  bit              pf_off            [   NumCores];
  // Lookups per cycle that could be triggers, by cycle modulo 16
  int unsigned     cand_count        [         16];
  bit              cand_resource     [         16];

  // Directed tests read these
  longint unsigned lat_samples;
  longint unsigned lat_over;
  longint unsigned lat_unexplained;
  int unsigned     lat_max_checked;
  longint unsigned over_filtered;
  longint unsigned over_recent;
  longint unsigned over_contended;
  longint unsigned over_offchip;
  longint unsigned over_held;
  longint unsigned resident_triggers;
  longint unsigned resident_served;
  longint unsigned resident_filtered;
  longint unsigned resident_unserved;
  // Per core: samples within the bound, triggers whose expected successor may have been filtered,
  // and samples over the bound whose index state is unknown
  longint unsigned quick_samples     [   NumCores];
  longint unsigned quiet_triggers    [   NumCores];
  longint unsigned maybe_late        [   NumCores];
  string           maybe_late_note   [   NumCores];
  longint unsigned trigger_candidates[   NumCores];
  longint unsigned trigger_misses    [   NumCores];
  longint unsigned snoop_unsure      [   NumCores];
  longint unsigned hits_per_core     [   NumCores];
  longint unsigned issued_per_core   [   NumCores];
  longint unsigned lookups_per_core  [   NumCores];
  bit              expect_samples;
  bit              dedup_strict;
  // Stale-pointer tests: the only lines one core may prefetch
  int              watch_core;
  bit              watch_allowed     [line_addr_t];
  // Latency tests: expected first successor of a trigger, by core and line, and outcomes
  line_addr_t      lat_watch         [      key_t];
  longint unsigned watch_triggers;
  longint unsigned watch_matched;
  longint unsigned watch_filtered;
  longint unsigned watch_unsure;
  longint unsigned watch_over;

  // Filter history: last cycle a line was in flight for any core, or held by a core. The
  // in-flight table matches a 16-bit XOR fold of the line, so a line whose fold equals that of
  // a line in flight is dropped as in flight too.
  localparam int unsigned MatchFoldWidth = 16;
  typedef logic [MatchFoldWidth-1:0] match_fold_t;
  longint unsigned line_busy_until[ line_addr_t];
  longint unsigned fold_busy_until[match_fold_t];
  longint unsigned held_until     [       key_t];
  longint unsigned key_issued     [       key_t];

  bit              trace_llc;
  bit              trace_lat;
  bit              trace_ports;

  // Candidates dropped as in flight for another core, judged at the core's lookup by what a
  // second install of that core's fill would have given
  typedef struct {
    longint unsigned drop_cycle;
    longint unsigned fill_cycle;
    bit              filled;
    bit              dead;
  } shared_drop_t;

  shared_drop_t    shared_drop          [key_t];
  longint unsigned shared_drops;
  longint unsigned shared_hit;
  longint unsigned shared_hit_recurring;
  longint unsigned shared_late;
  longint unsigned shared_dead;
  longint unsigned shared_own;

  // Prefetches issued while another core had the line in flight or held, and their hits
  bit              elsewhere_key        [key_t];
  longint unsigned elsewhere_issued;
  longint unsigned elsewhere_used;

  initial begin
    trace_llc      = $test$plusargs("trace_llc");
    trace_lat      = $test$plusargs("trace_lat");
    trace_ports    = $test$plusargs("trace_ports");
    end_probe      = 1'b0;
    dedup_strict   = 1'b0;
    expect_samples = 1'b0;
    watch_core     = -1;
  end

  function automatic match_fold_t match_fold(line_addr_t addr);
    match_fold_t fold = '0;
    for (int i = 0; i < $bits(line_addr_t); i++) fold[i%MatchFoldWidth] ^= addr[i];
    return fold;
  endfunction

  // The specification's filter rules for line succ of core c, at any cycle from trig_cycle on
  function automatic bit succ_filtered(int core, line_addr_t succ, longint unsigned trig_cycle);
    key_t        key;
    match_fold_t fold;
    key  = make_key(core, succ);
    fold = match_fold(succ);
    if (held.exists(key)) return 1'b1;
    if (held_until.exists(key) && held_until[key] >= trig_cycle) return 1'b1;
    if (last_lookup.exists(key) && last_lookup[key] + 2 >= trig_cycle) return 1'b1;
    if (line_flights.exists(succ)) return 1'b1;
    if (line_busy_until.exists(succ) && line_busy_until[succ] >= trig_cycle) return 1'b1;

    // Another line in flight with the same fold
    foreach (line_flights[addr]) if (match_fold(addr) == fold) return 1'b1;
    if (fold_busy_until.exists(fold) && fold_busy_until[fold] >= trig_cycle) return 1'b1;
    return 1'b0;
  endfunction

  // Recent-prefetch filter: its retention is not specified, so any earlier issue may hit it
  function automatic bit succ_recent(int core, line_addr_t succ, longint unsigned trig_cycle);
    key_t key;
    key = make_key(core, succ);
    return key_issued.exists(key) && key_issued[key] < trig_cycle;
  endfunction

  // A trigger may be refused when another trigger meets it in its cycle or the retry cycle,
  // after triggers in eight straight cycles (an array then serves a waiting access), or when
  // issue resources run short
  function automatic bit trig_contended(longint unsigned trig_cycle);
    int unsigned now = int'(trig_cycle % 16);
    int unsigned prev = int'((trig_cycle + 15) % 16);
    int unsigned next = int'((trig_cycle + 1) % 16);
    bit          streak = 1'b1;
    for (int k = 1; k <= 8; k++) if (cand_count[int'((trig_cycle+16-k)%16)] == 0) streak = 1'b0;
    return cand_count[now] > 1 || cand_count[prev] > 1 || cand_count[next] > 1 || streak ||
           cand_resource[now];
  endfunction

  // Breakdown note of a new prefetch of line addr for core c, from the trace records
  function automatic issue_note_e issue_note(int core, line_addr_t addr);
    if (demanded_soon(core, addr)) return NoteDemanded;
    if (overrun_of(core_piece[core], addr) || overrun_of(core_prev_piece[core], addr))
      return NoteOverrun;
    if (line_flights.exists(addr) || line_held.exists(addr)) return NoteDuplicate;
    if (last_lookup.exists(make_key(core, addr))) return NoteBehind;
    return NoteOffPath;
  endfunction

  // Kind of a demand miss within the walk the core is on: its first line, a later line, or a
  // line outside the walk (tree levels above the leaves, strides, noise)
  function automatic trig_kind_e miss_kind(int core, line_addr_t addr);
    piece_t piece;
    if (!pieces.exists(core_piece[core]) || !origin.exists(addr)) return TrigOther;
    piece = pieces[core_piece[core]];
    if (origin[addr].family != piece.family || origin[addr].major != piece.major ||
        origin[addr].minor < piece.first || origin[addr].minor > piece.last)
      return TrigOther;
    return (origin[addr].minor == piece.first) ? TrigFirst : TrigLater;
  endfunction

  // Streams are not visible at the ports, so a prefetch is credited to the newest earlier demand
  // miss of its core that a recorded history places before it
  function automatic int unsigned prefetch_origin(int core, line_addr_t addr);
    for (int i = recent_misses[core].size() - 1; i >= 0; i--) begin
      int unsigned distance = history_distance(recent_misses[core][i].addr, addr);
      if (distance != 0) return origin_code(recent_misses[core][i].kind, distance);
    end
    return origin_code(TrigNone, 0);
  endfunction

  // Judge one trigger when its window closes
  function automatic void close_trigger(int core, trigger_t tr);
    if (!tr.answered || tr.hit) return;
    if (tr.watched && tr.filtered && !tr.matched) watch_filtered++;
    else if (tr.watched && !tr.matched && tr.state == IdxMaybe) watch_unsure++;
    if (tr.matched && tr.lat <= BoundCycles) quick_samples[core]++;
    else if (tr.quiet || tr.filtered || tr.recent) quiet_triggers[core]++;
    if (tr.state == IdxResident) begin
      resident_triggers++;
      if (tr.matched && tr.lat <= BoundCycles) resident_served++;
      else if (tr.filtered || tr.recent) resident_filtered++;
      else begin
        resident_unserved++;
        if (trace_lat)
          tb_info($sformatf(
                  "core %0d trigger %h at %0d: index-resident, first successor %h not requested within %0d cycles%s",
                  core,
                  tr.addr,
                  tr.cycle,
                  tr.succ,
                  BoundCycles,
                  tr.contended ? " (possibly refused)" : ""
                  ));
      end
    end
    if (!tr.matched) return;
    lat_samples++;
    if (tr.lat > lat_max) lat_max = tr.lat;
    if (tr.lat < 32) lat_hist[tr.lat]++;
    if (tr.watched) watch_matched++;
    if (tr.lat <= BoundCycles) begin
      if (tr.lat > lat_max_checked) lat_max_checked = tr.lat;
      return;
    end
    lat_over++;
    if (tr.filtered) over_filtered++;
    else if (tr.recent) over_recent++;
    else if (tr.contended) over_contended++;
    else if (tr.state == IdxMaybe && idx_set_fill[int'(line_hash(tr.addr))%idx_sets] > IndexWays)
      over_offchip++;
    else if (!tr.watched && (tr.state == IdxMaybe || tr.held_maybe)) begin
      // The index may not hold the trigger, or a stream may have held its line so that the lookup
      // was a late match, so the request may be a stream's ordinary issue. The per-core
      // INDEX_HITS count decides at the end of the test.
      if (tr.held_maybe) over_held++;
      maybe_late[core]++;
      if (maybe_late_note[core] == "")
        maybe_late_note[core] = $sformatf(
            "trigger %h at %0d, successor %h after %0d cycles", tr.addr, tr.cycle, tr.got, tr.lat
        );
    end else begin
      lat_unexplained++;
      if (tr.watched) watch_over++;
      tb_error($sformatf(
               "core %0d trigger %h at %0d (index %s): first successor %h requested on port %0d after %0d cycles",
               core,
               tr.addr,
               tr.cycle,
               tr.state.name(),
               tr.got,
               tr.got_port,
               tr.lat
               ));
    end
    if (trace_lat)
      tb_info($sformatf(
              "core %0d trigger %h at %0d (index %s): successor %h after %0d cycles, filtered %0d recent %0d contended %0d",
              core,
              tr.addr,
              tr.cycle,
              tr.state.name(),
              tr.got,
              tr.lat,
              tr.filtered,
              tr.recent,
              tr.contended
              ));
  endfunction

  // ==========================================================================
  // Per-cycle model
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset = 0;
      for (int c = 0; c < NumCores; c++) begin
        pending[c].delete();
        triggers[c].delete();
        recent_misses[c].delete();
        pf_off_since[c]       = 0;
        pf_off[c]             = 1'b1;
        // Counters restart at reset, so the testbench counts do too
        hits_per_core[c]      = 0;
        issued_per_core[c]    = 0;
        lookups_per_core[c]   = 0;
        trigger_candidates[c] = 0;
        trigger_misses[c]     = 0;
        snoop_unsure[c]       = 0;
        quick_samples[c]      = 0;
        quiet_triggers[c]     = 0;
        maybe_late[c]         = 0;
        maybe_late_note[c]    = "";
      end
      llc_strays = 0;
      shared_drop.delete();
      shared_drops         = 0;
      shared_hit           = 0;
      shared_hit_recurring = 0;
      shared_late          = 0;
      shared_dead          = 0;
      shared_own           = 0;
      elsewhere_key.delete();
      elsewhere_issued = 0;
      elsewhere_used   = 0;
      for (int i = 0; i < 16; i++) begin
        cand_count[i]    = 0;
        cand_resource[i] = 1'b0;
      end
      line_busy_until.delete();
      held_until.delete();
      key_issued.delete();
      marks_dropped = -1;
      model_reset();
    end else begin
      since_reset++;

      // ----------------------------------------------------------------------
      // Candidates dropped because another core has their line in flight
      // ----------------------------------------------------------------------
      // The ports do not show dropped candidates, so this reads the arbiter's
      // drop checks. It only counts, for the acceptance report, and is left
      // out of the gate-level build, whose netlist has no such signals.
`ifndef DPF_GATE_LEVEL
      for (int k = 0; k < TrigLanes + NumLlcPorts; k++) begin
        if (tb_top.u_dut.u_pfq.u_issue.check_drop[k] === 1'b1 &&
            tb_top.u_dut.u_pfq.u_issue.check_reason[k] == 0) begin
          int         c;
          line_addr_t addr;
          key_t       key;
          bit         elsewhere;
          c = int'(tb_top.u_dut.u_pfq.u_issue.check_core[k]);
          addr = k < TrigLanes ? tb_top.u_dut.u_pfq.u_issue.head_i[k].addr :
              tb_top.u_dut.u_pfq.u_issue.slot_i[k-TrigLanes].addr;
          key = make_key(c, addr);
          elsewhere = line_flights.exists(addr) && !key_flights.exists(key);
          if (c < NumCores && elsewhere && !shared_drop.exists(key)) begin
            shared_drop_t sd;
            sd.drop_cycle    = cycle;
            sd.fill_cycle    = 0;
            sd.filled        = 1'b0;
            sd.dead          = 1'b0;
            shared_drop[key] = sd;
            shared_drops++;
          end
        end
      end
`endif

      // ----------------------------------------------------------------------
      // Never-stall ports after the reset window
      // ----------------------------------------------------------------------
      // since_reset is n + 1 at the edge that ends cycle n after the release
      if (since_reset > FirstAcceptCycle) begin
        if (lookup_ready_i !== '1 || retire_ready_i !== '1 || hint_ready_i !== '1 ||
            snoop_ready_i !== 1'b1)
          tb_error($sformatf(
                   "a never-stall port is not ready (lookup %b retire %b hint %b snoop %b)",
                   lookup_ready_i,
                   retire_ready_i,
                   hint_ready_i,
                   snoop_ready_i
                   ));
        if (axi_req_i.b_ready !== 1'b1 || axi_req_i.r_ready !== 1'b1)
          tb_error("AXI b_ready or r_ready low outside reset");
      end

      // ----------------------------------------------------------------------
      // Lookup answers, exactly two cycles after the handshake
      // ----------------------------------------------------------------------
      for (int c = 0; c < NumCores; c++) begin
        bit due;
        due = pending[c].size() != 0 && pending[c][0].cycle + 2 == cycle;
        if ($isunknown(lookup_rsp_i[c].valid))
          tb_error($sformatf("core %0d response valid unknown", c));
        if (lookup_rsp_i[c].valid === 1'b1 && !due)
          tb_error($sformatf("core %0d lookup response with no lookup two cycles earlier", c));
        if (due) begin
          lookup_t lk;
          lk = pending[c].pop_front();
          foreach (triggers[c][i]) begin
            if (triggers[c][i].cycle == lk.cycle) begin
              triggers[c][i].answered = lookup_rsp_i[c].valid === 1'b1;
              triggers[c][i].hit      = lookup_rsp_i[c].hit === 1'b1;
            end
          end
          if (lookup_rsp_i[c].valid !== 1'b1) begin
            tb_error($sformatf(
                     "core %0d lookup of %h at %0d not answered in cycle t+2", c, lk.addr, lk.cycle
                     ));
          end else if ($isunknown(lookup_rsp_i[c].hit)) begin
            tb_error($sformatf("core %0d lookup of %h answer unknown", c, lk.addr));
          end else if (lookup_rsp_i[c].hit) begin
            hits_per_core[c]++;
            if (!lk.probe) stat_hits++;
            if (lk.recurring && !lk.probe) stat_recurring_hits++;
            if (!lk.may_hit)
              tb_error($sformatf(
                       "core %0d hit on %h at %0d, which no installed prefetch allows",
                       c,
                       lk.addr,
                       lk.cycle
                       ));
            else if (lookup_rsp_i[c].data !== lk.data)
              tb_error($sformatf(
                       "core %0d hit on %h returned stale or wrong data: %h..%h, expected %h..%h (word 0 names line %h)",
                       c,
                       lk.addr,
                       lookup_rsp_i[c].data[511:448],
                       lookup_rsp_i[c].data[63:0],
                       lk.data[511:448],
                       lk.data[63:0],
                       lookup_rsp_i[c].data[31:0] ^ 32'h9E37_79B9
                       ));
          end else if (lk.not_pending) begin
            trigger_misses[c]++;
          end
          if (trace_ports)
            tb_info($sformatf(
                    "lookup core %0d line %h at %0d: %s",
                    c,
                    lk.addr,
                    lk.cycle,
                    lookup_rsp_i[c].hit === 1'b1 ? "hit" : lk.not_pending ? "miss" : "miss, pending"
                    ));
          if (lookup_rsp_i[c].valid === 1'b1 && lookup_rsp_i[c].hit === 1'b0 && lk.sure &&
              lk.cycle >= sure_from && lk.cycle <= sure_until)
            tb_error($sformatf(
                     "core %0d lookup of %h at %0d missed a line the model holds valid and unevicted",
                     c,
                     lk.addr,
                     lk.cycle
                     ));
          if (lookup_rsp_i[c].valid === 1'b1 && lookup_rsp_i[c].hit === 1'b0 && lk.may_hit) begin
            // The line was evicted before the lookup
            pf_end[lk.probe ? EndHeld : EndUsed][lk.note]--;
            pf_end[EndEvicted][lk.note]++;
            pf_src[lk.probe ? EndHeld : EndUsed][lk.src]--;
            pf_src[EndEvicted][lk.src]++;
          end
        end
      end

      // ----------------------------------------------------------------------
      // LLC requests, a line is pending from its request cycle
      // ----------------------------------------------------------------------
      for (int p = 0; p < NumLlcPorts; p++) begin
        if (llc_req_i[p].valid === 1'b1) begin
          int unsigned c;
          key_t        key;
          flight_t     fl;
          int unsigned upper;
          line_addr_t  addr;
          bit          elsewhere;
          c    = int'(llc_req_i[p].core);
          addr = llc_req_i[p].addr;
          key  = make_key(c, addr);
          stat_issued++;
          if (trace_ports)
            tb_info($sformatf(
                    "request port %0d core %0d line %h id %0d", p, c, addr, llc_req_i[p].id));
          if (c < NumCores) issued_per_core[c]++;
          if (c >= NumCores) continue;

          // Latency of index-hit triggers, before this request changes the filter history
          foreach (triggers[c][i]) begin
            if (!triggers[c][i].matched && triggers[c][i].cycle < cycle &&
                (triggers[c][i].watched || triggers[c][i].state != IdxAbsent) &&
                (triggers[c][i].watched || triggers[c][i].state == IdxResident ?
                 triggers[c][i].succ == addr : succ_pair.exists(
                    {triggers[c][i].addr, addr}
                ))) begin
              triggers[c][i].matched  = 1'b1;
              triggers[c][i].lat      = int'(cycle - triggers[c][i].cycle);
              triggers[c][i].got      = addr;
              triggers[c][i].got_port = p;
              if (triggers[c][i].lat > BoundCycles) begin
                triggers[c][i].filtered = triggers[c][i].filtered ||
                    succ_filtered(c, addr, triggers[c][i].cycle);
                triggers[c][i].recent = triggers[c][i].recent ||
                    succ_recent(c, addr, triggers[c][i].cycle);
              end
            end
          end

          // Invariant: one prefetch in flight per line and core, one copy per buffer
          if (key_flights.exists(key))
            tb_error($sformatf("two prefetches in flight for core %0d line %h", c, addr));
          if (held.exists(key)) begin
            if (!held[key].maybe_evicted && bank_full_at[c][held[key].port] <= held[key].fill_cycle)
              tb_error($sformatf("core %0d line %h prefetched while held in its buffer", c, addr));
            free_held(key, EndEvicted);
          end

          // A pending line is never evicted, so a bank holds at most BankLines fills in flight
          if (bank_flights[c][p] + 1 > BankLines)
            tb_error($sformatf(
                     "core %0d bank %0d has %0d prefetches in flight", c, p, bank_flights[c][p] + 1
                     ));

          // Lines that could be evicted by this allocation
          while (bank_frees[c][p].size() != 0 && bank_frees[c][p][0] + 2 < cycle)
          void'(bank_frees[c][p].pop_front());
          upper = bank_flights[c][p] + bank_frees[c][p].size() + bank_held[c][p];
          if (upper >= BankLines) bank_full_at[c][p] = cycle;

          // Demand miss in the previous cycle
          if (last_lookup.exists(key) && last_lookup[key] + 1 == cycle && last_lookup_miss[key])
            tb_error($sformatf(
                     "core %0d line %h prefetched the cycle after its demand miss", c, addr));

          // Invariant: only lines the recorded history vouches for
          if (!vouched.exists(addr))
            tb_error($sformatf(
                     "core %0d prefetch of %h, never recorded since invalidate-all", c, addr));

          // Only the stored successors may follow a stale pointer
          if (watch_core == int'(c) && !watch_allowed.exists(addr))
            tb_error(
                $sformatf(
                "core %0d prefetch of %h beyond the stored successors of a stale pointer", c, addr
                ));

          // Prefetching must be on
          if (pf_off[c] && cycle > pf_off_since[c] + 40)
            tb_error($sformatf("core %0d prefetch of %h while its prefetching is off", c, addr));

          elsewhere = line_flights.exists(addr) || line_held.exists(addr);
          if (elsewhere) begin
            elsewhere_key[key] = 1'b1;
            elsewhere_issued++;
          end else if (elsewhere_key.exists(key)) begin
            elsewhere_key.delete(key);
          end
          fl.core                  = c;
          fl.addr                  = addr;
          fl.port                  = p;
          fl.req_cycle             = cycle;
          fl.alive                 = 1'b1;
          fl.note                  = issue_note(c, addr);
          fl.src                   = prefetch_origin(c, addr);
          flights[llc_req_i[p].id] = fl;
          if (!key_flights.exists(key)) key_flights[key] = 0;
          key_flights[key]++;
          if (!line_flights.exists(addr)) line_flights[addr] = 0;
          line_flights[addr]++;
          bank_flights[c][p]++;
          key_issued[key] = cycle;
        end
      end

      // ----------------------------------------------------------------------
      // Snoops, ordered before lookups of this cycle
      // ----------------------------------------------------------------------
      if (snoop_req_i.valid && snoop_ready_i) begin
        for (int c = 0; c < NumCores; c++) begin
          if (snoop_req_i.core_mask[c]) begin
            key_t key;
            key = make_key(c, snoop_req_i.addr);
            if (held.exists(key)) begin
              held_until[key] = cycle;
              if (held[key].maybe_evicted || bank_full_at[c][held[key].port] > held[key].fill_cycle)
                snoop_unsure[c]++;
            end
            free_held(key, EndSnooped);
            kill_flights(key, EndSnooped);
            if (shared_drop.exists(key)) shared_drop[key].dead = 1'b1;
          end
        end
      end

      // ----------------------------------------------------------------------
      // Fills
      // ----------------------------------------------------------------------
      // An id is outstanding from the cycle after its request, so a response carrying the id
      // of a request of this cycle is stray and ends nothing
      poisoned_now.delete();
      for (int p = 0; p < NumLlcPorts; p++) begin
        if (llc_rsp_i[p].valid && flights.exists(llc_rsp_i[p].id) &&
            flights[llc_rsp_i[p].id].req_cycle != cycle) begin
          flight_t fl;
          key_t    key;
          fl = flights[llc_rsp_i[p].id];
          if (trace_llc)
            tb_info($sformatf(
                    "fill core %0d line %h id %0d poison %0d alive %0d data %h..%h",
                    fl.core,
                    fl.addr,
                    llc_rsp_i[p].id,
                    llc_rsp_i[p].poison,
                    fl.alive,
                    llc_rsp_i[p].data[511:448],
                    llc_rsp_i[p].data[63:0]
                    ));
          key = make_key(fl.core, fl.addr);
          flights.delete(llc_rsp_i[p].id);
          key_flights[key]--;
          if (key_flights[key] == 0) key_flights.delete(key);
          line_flights[fl.addr]--;
          if (line_flights[fl.addr] == 0) line_flights.delete(fl.addr);
          line_busy_until[fl.addr]             = cycle;
          fold_busy_until[match_fold(fl.addr)] = cycle;
          for (int o = 0; o < NumCores; o++) begin
            key_t other;
            other = make_key(o, fl.addr);
            if (o != int'(fl.core) && shared_drop.exists(other) && !shared_drop[other].filled) begin
              shared_drop[other].filled     = 1'b1;
              shared_drop[other].fill_cycle = cycle;
              if (llc_rsp_i[p].poison) shared_drop[other].dead = 1'b1;
            end
          end
          bank_flights[fl.core][fl.port]--;
          if (fl.port != p) tb_error("LLC response on the wrong port");
          if (fl.alive && !llc_rsp_i[p].poison) begin
            held_t h;
            h.fill_cycle    = cycle;
            h.port          = fl.port;
            h.maybe_evicted = 1'b0;
            h.note          = fl.note;
            h.src           = fl.src;
            held[key]       = h;
            bank_held[fl.core][fl.port]++;
            if (!line_held.exists(fl.addr)) line_held[fl.addr] = 0;
            line_held[fl.addr]++;
          end else begin
            if (llc_rsp_i[p].poison) begin
              if (fl.alive) begin
                count_end(fl.core, EndPoisoned, fl.note, fl.src);
                poisoned_now[key] = fl;
              end else tb_poison_dead[fl.core]++;
            end
            bank_frees[fl.core][fl.port].push_back(cycle);
          end
        end
      end

      // ----------------------------------------------------------------------
      // Lookup handshakes
      // ----------------------------------------------------------------------
      cand_count[cycle%16] = 0;
      cand_resource[cycle % 16] = flights.size() + 4 + NumLlcPorts >= InflightMax ||
                                  llc_spent[0] + 2 >= LlcCredits || llc_spent[1] + 2 >= LlcCredits;
      for (int c = 0; c < NumCores; c++) begin
        while (triggers[c].size() != 0 && triggers[c][0].cycle + MatchWindow < cycle) begin
          trigger_t tr;
          tr           = triggers[c].pop_front();
          tr.contended = tr.contended || trig_contended(tr.cycle);
          close_trigger(c, tr);
        end

        // Successors filtered at any time up to the bound
        foreach (triggers[c][i]) begin
          if (!triggers[c][i].matched && !triggers[c][i].quiet &&
              triggers[c][i].cycle + BoundCycles >= cycle && triggers[c][i].state == IdxMaybe)
            triggers[c][i].quiet = succ_filtered(
              c, triggers[c][i].succ, triggers[c][i].cycle
            ) || succ_recent(
              c, triggers[c][i].succ, triggers[c][i].cycle
            );
          if (!triggers[c][i].matched && triggers[c][i].cycle + BoundCycles >= cycle &&
              (triggers[c][i].watched || triggers[c][i].state == IdxResident)) begin
            if (!triggers[c][i].filtered)
              triggers[c][i].filtered = succ_filtered(c, triggers[c][i].succ, triggers[c][i].cycle);
            if (!triggers[c][i].recent)
              triggers[c][i].recent = succ_recent(c, triggers[c][i].succ, triggers[c][i].cycle);
          end
        end
        if (lookup_req_i[c].valid && lookup_ready_i[c]) begin
          lookup_t lk;
          key_t    key;
          bit      pending_line;
          bit      start;
          key = make_key(c, lookup_req_i[c].addr);
          pending_line = key_flights.exists(key) ||
              (held.exists(key) && held[key].fill_cycle == cycle) || poisoned_now.exists(key);

          // The lookup makes the line pending-drop before its poisoned fill lands, so it is late
          if (poisoned_now.exists(key)) begin
            pf_end[EndPoisoned][poisoned_now[key].note]--;
            pf_src[EndPoisoned][poisoned_now[key].src]--;
            tb_poisoned[c]--;
            count_end(c, EndLate, poisoned_now[key].note, poisoned_now[key].src);
            poisoned_now.delete(key);
          end
          lk.cycle       = cycle;
          lk.addr        = lookup_req_i[c].addr;
          lk.may_hit     = held.exists(key) && held[key].fill_cycle < cycle;
          lk.not_pending = !pending_line;
          lk.note        = held.exists(key) ? held[key].note : NoteDemanded;
          lk.src         = held.exists(key) ? held[key].src : 0;
          lk.data        = data_read(lookup_req_i[c].addr);
          lk.recurring   = recurring(lookup_req_i[c].addr);
          lk.probe       = end_probe;
          lk.sure        = lk.may_hit && !held[key].maybe_evicted &&
              bank_full_at[c][held[key].port] <= held[key].fill_cycle;
          pending[c].push_back(lk);
          lookups_per_core[c]++;
          if (!end_probe) stat_lookups++;
          if (lk.recurring && !end_probe) stat_recurring++;

          if (elsewhere_key.exists(key) && !end_probe) begin
            if (lk.may_hit) elsewhere_used++;
            elsewhere_key.delete(key);
          end
          if (shared_drop.exists(key) && !end_probe) begin
            if (lk.may_hit) shared_own++;
            else if (shared_drop[key].dead) shared_dead++;
            else if (shared_drop[key].filled && shared_drop[key].fill_cycle < cycle) begin
              shared_hit++;
              if (lk.recurring) shared_hit_recurring++;
            end else shared_late++;
            shared_drop.delete(key);
          end

          // A hit consumes the line, a pending line turns pending-drop
          if (held.exists(key)) held_until[key] = cycle;
          free_held(key, !lk.may_hit ? EndLate : end_probe ? EndHeld : EndUsed);
          kill_flights(key, EndLate);
          last_lookup[key]      = cycle;
          last_lookup_miss[key] = !lk.may_hit;

          if (!pending_line && !lk.may_hit) begin
            miss_origin_t miss;
            miss.addr = lk.addr;
            miss.kind = miss_kind(c, lk.addr);
            recent_misses[c].push_back(miss);
            if (recent_misses[c].size() > OriginsKept) void'(recent_misses[c].pop_front());
          end

          // A lookup that does not find its line pending may be a trigger
          start = 1'b0;
          if (!pending_line && !pf_off[c]) begin
            trigger_t tr;
            tr.cycle    = cycle;
            tr.addr     = lookup_req_i[c].addr;
            tr.state    = idx_lookup(tr.addr, lookup_req_i[c].vmid, tr.succ);
            tr.answered = 1'b0;
            tr.hit      = 1'b0;
            tr.matched  = 1'b0;
            tr.lat      = 0;
            tr.got      = '0;
            tr.got_port = 0;
            tr.watched  = lat_watch.exists(key);
            if (tr.watched) tr.succ = lat_watch[key];
            tr.filtered = (tr.watched || tr.state == IdxResident) &&
                succ_filtered(c, tr.succ, cycle);
            tr.recent = (tr.watched || tr.state == IdxResident) && succ_recent(c, tr.succ, cycle);
            tr.quiet = tr.state == IdxMaybe &&
                (succ_filtered(c, tr.succ, cycle) || succ_recent(c, tr.succ, cycle));
            tr.contended = bank_flights[c][0] + 1 >= BankLines || bank_flights[c][1] + 1 >= BankLines;

            // Late match of a stream, or an index hit refused beside a confirmed new stream
            tr.held_maybe = stream_may_hold(c, tr.addr, cycle);
            if (stream_start_blocked(c, cycle)) tr.contended = 1'b1;
            start = (tr.watched || tr.state != IdxAbsent) && !tr.held_maybe;
            if (tr.watched) watch_triggers++;
            triggers[c].push_back(tr);
            trigger_candidates[c]++;
            cand_count[cycle%16]++;
          end
          stream_note_lookup(c, lookup_req_i[c].addr, cycle, start);
          if (dedup_strict && !lk.may_hit) begin
            for (int p = 0; p < NumLlcPorts; p++) begin
              if (llc_req_i[p].valid && int'(llc_req_i[p].core) == c &&
                  llc_req_i[p].addr == lookup_req_i[c].addr)
                tb_error($sformatf(
                         "core %0d line %h prefetched in the cycle of its demand miss",
                         c,
                         lookup_req_i[c].addr
                         ));
            end
          end
        end
      end

      // ----------------------------------------------------------------------
      // Retires, then hints: a hint affects retires from the next cycle
      // ----------------------------------------------------------------------
      fifo_drain(NumCores);
      for (int c = 0; c < NumCores; c++) begin
        if (retire_req_i[c].valid && retire_ready_i[c])
          model_retire(c, retire_req_i[c].addr, retire_req_i[c].asid, retire_req_i[c].vmid);
      end
      for (int c = 0; c < NumCores; c++) begin
        if (hint_req_i[c].valid && hint_ready_i[c]) model_hint(c, hint_req_i[c].is_end);
        if (!(sh_init_done && sh_enable && sh_pf_enable[c])) begin
          if (!pf_off[c]) pf_off_since[c] = cycle;
          pf_off[c] = 1'b1;
        end else begin
          pf_off[c] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Accounting of issued lines
  // ==========================================================================

  localparam string EndLabels[EndKinds] = '{
      "used",
      "late",
      "evicted unused",
      "snooped",
      "poisoned",
      "dropped after issue",
      "held at end"
  };
  localparam string NoteLabels[NoteKinds] = '{
      "demanded next",
      "overrun",
      "duplicate",
      "behind core",
      "off path"
  };

  // Lines the model has not yet given an end: fills in flight and lines it holds
  function automatic longint unsigned lines_open();
    longint unsigned open = held.size();
    foreach (flights[id]) if (flights[id].alive) open++;
    return open;
  endfunction

  function automatic longint unsigned end_total(end_kind_e kind);
    longint unsigned total = 0;
    for (int n = 0; n < NoteKinds; n++) total += pf_end[kind][n];
    return total;
  endfunction

  // Outcome by note at issue, for every test. Lines without an end are listed apart.
  function automatic void report_breakdown();
    string           line;
    longint unsigned total = 0;
    longint unsigned unused = 0;
    for (int k = 0; k < EndKinds; k++) begin
      total += end_total(end_kind_e'(k));
      if (k != EndUsed && k != EndHeld) unused += end_total(end_kind_e'(k));
    end
    tb_info($sformatf(
            "breakdown: %0d prefetches ended, %0d not used, %0d without an end (in flight or held)",
            total,
            unused,
            lines_open()
            ));
    line = "breakdown:                     ";
    for (int n = 0; n < NoteKinds; n++) line = {line, $sformatf(" %14s", NoteLabels[n])};
    tb_info(line);
    for (int k = 0; k < EndKinds; k++) begin
      line = $sformatf("breakdown: %-20s", EndLabels[k]);
      for (int n = 0; n < NoteKinds; n++) line = {line, $sformatf(" %14d", pf_end[k][n])};
      tb_info(line);
    end
  endfunction

  // End of trace: the lines the model still holds are looked up once each, with prefetching
  // off. A hit shows the line held at the end, and a miss shows that it was evicted unused,
  // because the ports never name the victim of a full bank.
  bit end_probe;

  function automatic void report_shared(string name);
    tb_info(
        $sformatf(
        "%s: %0d candidates dropped while another core had their line in flight", name, shared_drops
        ));
    tb_info($sformatf(
            "%s: at the next lookup a second install would have hit %0d (%0d recurring), been late %0d, been snooped or poisoned %0d",
            name,
            shared_hit,
            shared_hit_recurring,
            shared_late,
            shared_dead
            ));
    tb_info($sformatf(
            "%s: %0d were hit in a copy the core prefetched itself, %0d were never looked up",
            name,
            shared_own,
            shared_drop.size()
            ));
    tb_info($sformatf(
            "%s: %0d prefetches issued while another core had the line in flight or held, %0d of them hit",
            name,
            elsewhere_issued,
            elsewhere_used
            ));
  endfunction

  // Every issued line in exactly one class, after the trace has drained and the held lines
  // have been probed. Late lines count as unused, lines held at the end are apart.
  function automatic void report_unused(string name);
    longint unsigned total = 0;
    longint unsigned open;
    longint unsigned ended;
    string           line;
    open = lines_open();
    for (int k = 0; k < EndKinds; k++) total += end_total(end_kind_e'(k));
    ended = total - end_total(EndHeld);
    tb_info($sformatf("%s: %0d issued lines by end", name, stat_issued));
    for (int k = 0; k < EndKinds; k++) begin
      tb_info($sformatf(
              "%s:   %-20s %8d  %0.3f",
              name,
              EndLabels[k],
              end_total(end_kind_e'(k)),
              stat_issued == 0 ? 0.0 : real'(end_total(end_kind_e'(k))) / real'(stat_issued)
              ));
    end
    tb_info($sformatf(
            "%s: %0d classified, %0d without an end, accuracy %0.3f of issued, %0.3f of lines that ended",
            name,
            total,
            open,
            stat_issued == 0 ? 0.0 : real'(end_total(EndUsed)) / real'(stat_issued),
            ended == 0 ? 0.0 : real'(end_total(EndUsed)) / real'(ended)
            ));
    if (open != 0)
      tb_error($sformatf("%s: %0d issued lines still in flight or unprobed at the count", name, open));
    if (total + open != stat_issued)
      tb_error($sformatf(
               "%s: classes add up to %0d, but %0d lines were issued", name, total + open, stat_issued
               ));

    // Lines evicted unused, by what the trace held for them at issue
    line = $sformatf("%s: evicted unused by note at issue:", name);
    for (int n = 0; n < NoteKinds; n++) begin
      line = {
        line,
        $sformatf(
            " %s %0d (%0.3f),",
            NoteLabels[n],
            pf_end[EndEvicted][n],
            stat_issued == 0 ? 0.0 : real'(pf_end[EndEvicted][n]) / real'(stat_issued)
        )
      };
    end
    tb_info(line);
  endfunction

  // Used and unused prefetches by the kind of demand miss they are credited to and by their
  // position after it
  function automatic void report_origins(string name);
    string           kinds [ TrigKinds] = '{"first line", "later line", "other miss", "no origin"};
    string           places[PosBuckets] = '{"1st", "2nd", "3rd-4th", "5th-8th", "later"};
    longint unsigned used  [  SrcKinds];
    longint unsigned unused[  SrcKinds];
    string           line;
    foreach (used[i]) begin
      used[i]   = pf_src[EndUsed][i];
      unused[i] = 0;
      for (int k = 0; k < EndKinds; k++) begin
        if (k != EndUsed && k != EndHeld) unused[i] += pf_src[k][i];
      end
    end
    line = $sformatf("%s origins: %-10s", name, "unused");
    foreach (places[b]) line = {line, $sformatf(" %8s", places[b])};
    tb_info({line, "    total     used"});
    for (int t = 0; t < TrigKinds; t++) begin
      longint unsigned row_unused = 0;
      longint unsigned row_used = 0;
      line = $sformatf("%s origins: %-10s", name, kinds[t]);
      for (int b = 0; b < PosBuckets; b++) begin
        line = {line, $sformatf(" %8d", unused[t*PosBuckets+b])};
        row_unused += unused[t*PosBuckets+b];
        row_used += used[t*PosBuckets+b];
      end
      tb_info({line, $sformatf(" %8d %8d", row_unused, row_used)});
    end
    line = $sformatf("%s origins: %-10s", name, "used");
    for (int b = 0; b < PosBuckets; b++) begin
      longint unsigned column = 0;
      for (int t = 0; t < TrigKinds; t++) column += used[t*PosBuckets+b];
      line = {line, $sformatf(" %8d", column)};
    end
    tb_info(line);
  endfunction

  // ==========================================================================
  // End-of-test checks
  // ==========================================================================

  // MARKS_DROPPED as a test read it just before the ring check, or -1 when not read, and
  // whether the last ring check could compare the marks found plus that count with the ends
  longint marks_dropped;
  bit     marks_totalled;

  function automatic int ring_owner(phys_addr_t addr, int num_cores);
    for (int c = 0; c < num_cores; c++) begin
      if (addr >= sh_ring_base[c] && addr < sh_ring_base[c] + phys_addr_t'(ring_lines(c) * 64))
        return c;
    end
    return -1;
  endfunction

  // Lines of one core in the AXI image against one prediction, and the mismatches found
  function automatic int unsigned compare_ring(int core, int num_cores, bit marked, bit report,
                                               inout int unsigned lines_checked);
    int unsigned mismatches = 0;
    ring_line_t  image      [phys_addr_t];
    if (marked) image = ring_expect_marked;
    else image = ring_expect;
    foreach (image[addr]) begin
      logic       [511:0] got;
      ring_line_t         exp;
      if (ring_owner(addr, num_cores) != core) continue;
      got = axi_read_line(addr);
      exp = image[addr];
      lines_checked++;
      if (got[511:480] !== exp.tag) begin
        mismatches++;
        if (report)
          tb_error($sformatf(
                   "ring line %h of core %0d has tag %h, expected %h", addr, core, got[511:480], exp.tag
                   ));
        continue;
      end
      for (int k = 0; k < SlotsPerLine; k++) begin
        if (got[40*k+:40] !== exp.slot[k]) begin
          mismatches++;
          if (report)
            tb_error($sformatf(
                     "ring line %h of core %0d slot %0d holds %h, expected %h",
                     addr,
                     core,
                     k,
                     got[40*k+:40],
                     exp.slot[k]
                     ));
          break;
        end
      end
    end
    return mismatches;
  endfunction

  // Some marks of the core may be dropped. The written lines are walked in sequence order
  // against the marked prediction, in which a mark may be missing but never moved, added or
  // placed after a later record. Returns the marks found, or -1 when the walk cannot be made.
  // A region whose records are all missing from the ring requested no mark, and such regions
  // are counted in unrequested.
  function automatic int check_ring_sequence(int core, output int unsigned unrequested);
    line_addr_t  expected  [$];
    int unsigned next = 0;
    int unsigned records = 0;
    int unsigned missing = 0;
    int unsigned lost = 0;
    int          marks_seen = 0;
    bit          region_seen = 1'b0;
    unrequested = 0;
    if (first_valid_seq[core] != 0 || marked_seq[core] >= ring_lines(core)) begin
      tb_info($sformatf(
              "ring check: core %0d not walked, its ring moved or may have wrapped", core));
      return -1;
    end

    // Marked prediction in order, closed lines then the open line
    for (seq_t s = 0; s < marked_seq[core]; s++) begin
      ring_line_t line;
      if (!ring_expect_marked.exists(ring_addr(core, s))) continue;
      line = ring_expect_marked[ring_addr(core, s)];
      for (int k = 0; k < SlotsPerLine; k++)
      if (line.slot[k] != EmptySlot) expected.push_back(line.slot[k]);
    end
    for (int k = 0; k < int'(marked_slot[core]); k++) expected.push_back(marked_line[core][k]);

    // Written lines, up to the first line whose tag is not its sequence number
    for (seq_t s = 0; s < ring_lines(core); s++) begin
      logic [511:0] got;
      if (!axi_mem.exists(beat_addr_t'(ring_addr(core, s) >> 5) + 1)) break;
      got = axi_read_line(ring_addr(core, s));
      if (got[511:480] !== s[31:0]) break;
      for (int k = 0; k < SlotsPerLine; k++) begin
        line_addr_t slot = got[40*k+:40];
        if (slot == EmptySlot) continue;
        if (slot == MarkSlot) begin
          if (next >= expected.size() || expected[next] != MarkSlot) begin
            int unsigned found_at = next;
            while (found_at < expected.size() && expected[found_at] != MarkSlot) found_at++;
            if (found_at >= expected.size()) begin
              tb_error($sformatf(
                       "ring of core %0d: a mark after record %0d, where no region ends", core, records
                       ));
              return -1;
            end
            if (lost == 0)
              tb_error($sformatf(
                       "ring of core %0d: %0d records missing before the mark after record %0d",
                       core,
                       found_at - next,
                       records
                       ));
            lost += found_at - next;
            next = found_at;
          end
          marks_seen++;
          region_seen = 1'b0;
          next++;
          continue;
        end
        while (next < expected.size() && expected[next] == MarkSlot) begin
          if (region_seen) missing++;
          else unrequested++;
          region_seen = 1'b0;
          next++;
        end
        // Records missing from the ring are reported once, and the walk goes on from the
        // record found so that the marks can still be added up
        if (next >= expected.size() || slot !== expected[next]) begin
          int unsigned found_at = next;
          int unsigned skipped = 0;
          while (found_at < expected.size() && expected[found_at] !== slot) begin
            if (expected[found_at] != MarkSlot) skipped++;
            found_at++;
          end
          if (found_at >= expected.size()) begin
            tb_error($sformatf(
                     "ring of core %0d: record %0d is %h, expected %h",
                     core,
                     records,
                     slot,
                     next < expected.size() ? expected[next] : EmptySlot
                     ));
            return -1;
          end
          if (lost == 0)
            tb_error($sformatf(
                     "ring of core %0d: %0d records missing before record %0d (%h)",
                     core,
                     skipped,
                     records,
                     slot
                     ));
          lost += skipped;
          for (int unsigned i = next; i < found_at; i++) begin
            if (expected[i] != MarkSlot) continue;
            if (region_seen) missing++;
            else unrequested++;
            region_seen = 1'b0;
          end
          next = found_at;
        end
        records++;
        region_seen = 1'b1;
        next++;
      end
    end

    // A drained core has written every record, others may hold part of a line open
    begin
      int unsigned left = 0;
      for (int unsigned i = next; i < expected.size(); i++) begin
        if (expected[i] != MarkSlot) left++;
        else if (!region_seen) unrequested++;
        if (expected[i] == MarkSlot) region_seen = 1'b0;
      end
      if (sh_drained[core] && left != 0)
        tb_error($sformatf(
                 "ring of core %0d: %0d records after record %0d not written by the drain",
                 core,
                 left,
                 records
                 ));
      else if (left >= SlotsPerLine)
        tb_error($sformatf(
                 "ring of core %0d: %0d records after record %0d not written", core, left, records));
    end
    tb_info($sformatf(
            "ring check: core %0d, %0d records in order, %0d missing, %0d marks written, %0d skipped, %0d not due",
            core,
            records,
            lost,
            marks_seen,
            missing,
            unrequested
            ));
    return marks_seen;
  endfunction

  // Ring contents in the AXI image against the recorded history. MARKS_DROPPED is global, so
  // with none dropped every core needs its marked prediction and with all dropped its plain
  // one. Otherwise each core with region ends is walked in order, a core found with every or
  // no mark must then match that prediction exactly, and the marks found plus MARKS_DROPPED
  // must equal the region ends once every core with region ends is drained.
  function automatic void check_rings(int num_cores);
    int unsigned     lines_checked = 0;
    longint unsigned ends = 0;
    longint unsigned found = 0;
    longint unsigned not_due = 0;
    bit              counted = 1'b1;
    marks_totalled = 1'b0;
    for (int c = 0; c < num_cores; c++) begin
      ends += model_marks[c];
      if (ring_check_off[c] && model_marks[c] != 0) counted = 1'b0;
    end
    if (ends != 0 && marks_dropped < 0) begin
      tb_error($sformatf(
               "ring check: %0d region ends recorded, but MARKS_DROPPED was not read first", ends));
      return;
    end
    if (marks_dropped > longint'(ends))
      tb_error($sformatf("MARKS_DROPPED is %0d, more than the %0d region ends", marks_dropped, ends));
    for (int c = 0; c < num_cores; c++) begin
      int          walked;
      int unsigned unrequested;
      if (ring_check_off[c]) continue;
      if (model_marks[c] == 0) begin
        void'(compare_ring(c, num_cores, 1'b0, 1'b1, lines_checked));
        continue;
      end
      if (!sh_drained[c]) counted = 1'b0;
      if (marks_dropped == 0) begin
        void'(compare_ring(c, num_cores, 1'b1, 1'b1, lines_checked));
        found += model_marks[c];
        continue;
      end
      if (marks_dropped == longint'(ends)) begin
        void'(compare_ring(c, num_cores, 1'b0, 1'b1, lines_checked));
        continue;
      end
      walked = check_ring_sequence(c, unrequested);
      if (walked < 0) counted = 1'b0;
      else found += longint'(walked);
      not_due += unrequested;
      if (walked == int'(model_marks[c])) void'(compare_ring(c, num_cores, 1'b1, 1'b1, lines_checked));
      else if (walked == 0) void'(compare_ring(c, num_cores, 1'b0, 1'b1, lines_checked));
    end
    marks_totalled = counted;
    if (ends != 0 && marks_dropped > 0 && marks_dropped < longint'(ends)) begin
      if (counted && found + longint'(marks_dropped) + not_due != ends)
        tb_error($sformatf(
                 "%0d marks in the rings and MARKS_DROPPED %0d, but %0d region ends, %0d of them with every record missing",
                 found,
                 marks_dropped,
                 ends,
                 not_due
                 ));
      else if (!counted && found + longint'(marks_dropped) > ends)
        tb_error($sformatf(
                 "%0d marks in the rings and MARKS_DROPPED %0d, more than %0d region ends",
                 found,
                 marks_dropped,
                 ends
                 ));
      else if (!counted)
        tb_info($sformatf(
                "ring check: mark total not compared, a core with region ends is not drained or walked"));
    end
    tb_info($sformatf(
            "ring check: %0d history lines compared, %0d region ends, MARKS_DROPPED %0d",
            lines_checked,
            ends,
            marks_dropped
            ));
  endfunction

  // Written in-memory index entries: bucket, successors and format
  function automatic void check_table(int num_cores);
    int unsigned entries = 0;
    int unsigned buckets = 1 << sh_table_log2;
    for (int unsigned b = 0; b < buckets; b++) begin
      for (int unsigned w = 0; w < IndexWays; w++) begin
        beat_addr_t     beat;
        idx_mem_entry_t entry;
        beat = beat_addr_t'((sh_table_base >> 5) + b * 8 + w);
        if (!axi_mem.exists(beat)) continue;
        entry = idx_mem_entry_t'(axi_mem[beat]);
        if (!entry.valid) begin
          if (axi_mem[beat] != '0)
            tb_error($sformatf("bucket %0d way %0d invalid but not zero", b, w));
          continue;
        end
        entries++;
        if ((int'(line_hash(entry.addr)) & (buckets - 1)) != b)
          tb_error($sformatf(
                   "entry %h in bucket %0d, hash says %0d",
                   entry.addr,
                   b,
                   int'(line_hash(
                       entry.addr
                   )) & (buckets - 1)
                   ));
        if (entry.pad != '0) tb_error($sformatf("entry %h has nonzero bits [255:214]", entry.addr));
        if (int'(entry.ptr.core) >= num_cores || entry.ptr.slot >= SlotsPerLine || entry.succ_count > 2)
          tb_error($sformatf("entry %h has a malformed pointer or count", entry.addr));
        if (!vouched.exists(entry.addr))
          tb_error($sformatf("entry %h for a line not recorded since invalidate-all", entry.addr));
        if (entry.succ_count >= 1 && !succ_pair.exists({entry.addr, entry.succ0}))
          tb_error($sformatf("entry %h successor 0 %h never followed it", entry.addr, entry.succ0));
        if (entry.succ_count == 2 && !succ_pair.exists({entry.succ0, entry.succ1}))
          tb_error($sformatf(
                   "entry %h successor 1 %h never followed successor 0", entry.addr, entry.succ1));

        // Successors stop at a written mark, and the fields past the count are zero
        if (entry.succ_count == 0 && (entry.succ0 != '0 || entry.succ1 != '0))
          tb_error($sformatf("entry %h has no successor but nonzero successor fields", entry.addr));
        if (entry.succ_count == 1 && entry.succ1 != '0)
          tb_error($sformatf("entry %h has one successor but a nonzero successor 1", entry.addr));
        if (entry.succ_count == 0 && !mark_follows.exists(entry.addr))
          tb_error($sformatf("entry %h has no successor, but no region ended after it", entry.addr));
        if (entry.succ_count == 1 && !mark_follows.exists(entry.succ0))
          tb_error($sformatf(
                   "entry %h has one successor %h, but no region ended after it", entry.addr, entry.succ0));
        if (entry.succ_count == 2 && marks_dropped == 0 &&
            (!plain_pair.exists({entry.addr, entry.succ0}) ||
             !plain_pair.exists({entry.succ0, entry.succ1})))
          tb_error($sformatf(
                   "entry %h carries successors %h and %h across a region end, with no mark dropped",
                   entry.addr,
                   entry.succ0,
                   entry.succ1
                   ));
      end
    end
    tb_info($sformatf("table check: %0d valid in-memory entries compared", entries));
  endfunction

  // Triggers still open are judged first, so the figures cover the whole test
  function automatic void report_latency(input logic [31:0] refused[MaxCores],
                                         input logic [31:0] index_hits[MaxCores]);
    longint unsigned refused_all = 0;
    for (int c = 0; c < NumCores; c++) refused_all += refused[c];
    for (int c = 0; c < NumCores; c++) begin
      while (triggers[c].size() != 0) begin
        trigger_t tr;
        tr           = triggers[c].pop_front();
        tr.contended = tr.contended || trig_contended(tr.cycle);
        if (tr.cycle + MatchWindow < cycle) close_trigger(c, tr);
      end
    end
    tb_info($sformatf(
            "latency: %0d index-hit trigger samples, maximum %0d cycles, %0d over %0d",
            lat_samples,
            lat_max,
            lat_over,
            BoundCycles
            ));
    tb_info($sformatf(
            "latency: over %0d, %0d successors filtered, %0d possibly in the recent-prefetch filter, %0d triggers possibly refused, %0d possibly bucket fills, %0d possible late matches, %0d unexplained",
            BoundCycles,
            over_filtered,
            over_recent,
            over_contended,
            over_offchip,
            over_held,
            lat_unexplained
            ));
    tb_info($sformatf(
            "latency: %0d index-resident triggers, %0d served within %0d cycles, %0d filtered, %0d not served (refused, queue match or lost); REFUSED counters %0d",
            resident_triggers,
            resident_served,
            BoundCycles,
            resident_filtered,
            resident_unserved,
            refused_all
            ));
    if (expect_samples && lat_samples == 0)
      tb_error("no index-hit trigger sample in a test that expects them");

    // Samples over the bound with unknown index state or a possible late match: an index hit of
    // the core was served late only if INDEX_HITS exceeds the triggers served within the bound,
    // possibly filtered, or refused. An index hit that the stream engine refuses issues no first
    // successor and is counted in REFUSED, so REFUSED bounds the unserved index hits.
    for (int c = 0; c < NumCores; c++) begin
      if (maybe_late[c] == 0) continue;
      if (longint'(index_hits[c]) > quick_samples[c] + quiet_triggers[c] + longint'(refused[c]))
        tb_error($sformatf(
                 "core %0d: INDEX_HITS %0d, but %0d triggers had a first successor within %0d cycles, %0d a possibly filtered one and REFUSED is %0d, so some of %0d later samples with unknown index state or a possible late match are index hits served late (first: %s)",
                 c,
                 index_hits[c],
                 quick_samples[c],
                 BoundCycles,
                 quiet_triggers[c],
                 refused[c],
                 maybe_late[c],
                 maybe_late_note[c]
                 ));
      else
        tb_info($sformatf(
                "latency: core %0d, %0d samples over %0d cycles with unknown index state or a possible late match are not index hits by count (INDEX_HITS %0d, %0d served within the bound, %0d possibly filtered, REFUSED %0d; first: %s)",
                c,
                maybe_late[c],
                BoundCycles,
                index_hits[c],
                quick_samples[c],
                quiet_triggers[c],
                refused[c],
                maybe_late_note[c]
                ));
    end
  endfunction

  // ==========================================================================
  // Ports in reset
  // ==========================================================================

  // Rising clock edges since rst_ni rose, zero while it is low
  int unsigned release_edges;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) release_edges <= 0;
    else if (release_edges < FirstApbCycle) release_edges <= release_edges + 1;
  end

  // High while rst_ni is low and in cycles 0 to 2 after the release, and for pready also in
  // cycle 3
  logic quiet;
  logic apb_quiet;
  assign quiet     = !rst_ni || release_edges < QuietCycles;
  assign apb_quiet = !rst_ni || release_edges < FirstApbCycle;

  function automatic bit any_lookup_answer(lookup_rsp_t [NumCores-1:0] rsp);
    for (int c = 0; c < NumCores; c++) if (rsp[c].valid) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit any_llc_request(llc_req_t [NumLlcPorts-1:0] req);
    for (int p = 0; p < NumLlcPorts; p++) if (req[p].valid) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit any_llc_response(llc_rsp_t [NumLlcPorts-1:0] rsp);
    for (int p = 0; p < NumLlcPorts; p++) if (rsp[p].valid || rsp[p].credit) return 1'b1;
    return 1'b0;
  endfunction

  // These run in every test. tb_top enables assertions only once the first clock edge has
  // passed, because flops behind a synchronizer that starts low are reset only at that edge.
  a_core_ready_quiet :
  assert property (@(posedge clk_i)
    quiet |-> lookup_ready_i == '0 && retire_ready_i == '0 && hint_ready_i == '0)
  else tb_error($sformatf("core port ready in reset or %0d cycles after its release",
                          release_edges));

  a_lookup_answer_quiet :
  assert property (@(posedge clk_i) quiet |-> !any_lookup_answer(lookup_rsp_i))
  else tb_error("lookup answer in reset or the cycles after its release");

  a_snoop_quiet :
  assert property (@(posedge clk_i) quiet |-> !snoop_ready_i && !snoop_ack_i)
  else tb_error("snoop ready or acknowledge in reset or the cycles after its release");

  a_llc_request_quiet :
  assert property (@(posedge clk_i) quiet |-> !any_llc_request(llc_req_i))
  else tb_error("LLC request in reset or the cycles after its release");

  // The LLC response port has no ready, so the reset contract is checked on the peer
  a_llc_response_quiet :
  assert property (@(posedge clk_i) quiet |-> !any_llc_response(llc_rsp_i))
  else tb_error("LLC response or credit in reset or the cycles after its release");

  a_axi_quiet :
  assert property (@(posedge clk_i)
    quiet |-> !axi_req_i.aw_valid && !axi_req_i.w_valid && !axi_req_i.ar_valid &&
              !axi_req_i.b_ready && !axi_req_i.r_ready)
  else tb_error("AXI valid or ready in reset or the cycles after its release");

  a_apb_quiet :
  assert property (@(posedge clk_i) apb_quiet |-> !apb_rsp_i.pready)
  else tb_error("APB pready in reset or the cycles after its release");

  a_irq_quiet :
  assert property (@(posedge clk_i) quiet |-> !irq_i)
  else tb_error("irq_o high in reset or the cycles after its release");


endmodule
