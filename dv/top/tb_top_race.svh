// ============================================================================
// tb_top_race.svh : Fill race and in-flight table tests
// ============================================================================

// ==========================================================================
// Fill race helpers
// ==========================================================================

// Every LLC response lands RaceLatency cycles after its request and is served RaceServeLead
// cycles before it lands, so the fill cycle of a request is known when the request is seen.
localparam int unsigned RaceLatency = 50;
localparam int unsigned RaceServeLead = 8;
localparam int unsigned RaceChains = 8;
localparam int unsigned RaceChainLength = 8;
localparam int unsigned RaceSeparator = 8;
localparam asid_t RaceAsid = 16'h4;
localparam vmid_t RaceVmid = 16'h4;

typedef enum int {
  RaceLookup,
  RaceSnoop,
  RaceBoth
} race_kind_e;

typedef struct {
  bit              found;
  int unsigned     core;
  line_addr_t      line;
  inflight_idx_t   id;
  int unsigned     port;
  longint unsigned request;
  longint unsigned fill;
} race_target_t;

// One port operation presented so that its handshake falls in a given cycle
typedef struct {
  longint unsigned at;
  bit              is_snoop;
} race_event_t;

line_addr_t race_chains[RaceChains][$];
int unsigned race_next_chain;
int unsigned race_next_core;

// Conditions reached, counted from the handshakes seen at the ports
int unsigned race_lookup_in_fill;
int unsigned race_snoop_in_fill;
int unsigned race_lookup_with_snoop;
int unsigned race_scenarios;

// Chains recorded by the last core with full sampling, each followed by separator records so
// that no stream holds the next chain's head among its first four queued addresses
task automatic race_setup();
  int unsigned recorder = NumCores - 1;
  llc_lat_min            = RaceLatency;
  llc_lat_max            = RaceLatency;
  llc_serve_lead_min     = RaceServeLead;
  llc_serve_lead_max     = RaceServeLead;
  u_score.expect_samples = 1'b1;
  init_block(2'd1, 10, 0, 8, 0);
  for (int i = 0; i < RaceChains; i++) begin
    new_chain(race_chains[i], RaceChainLength);
    foreach (race_chains[i][k])
    push_op(recorder, OpRetire, race_chains[i][k], RaceAsid, RaceVmid, 1'b0, 1);
    for (int k = 0; k < RaceSeparator; k++)
    push_op(recorder, OpRetire, mix_line(12, $urandom, k), RaceAsid, RaceVmid, 1'b0, 1);
  end
  wait_idle(40_000);
  wait_cycles(300);
  race_next_chain = 0;
  race_next_core  = 0;
endtask

task automatic wait_snoops_done();
  int unsigned waited = 0;
  while (snoop_q.size() != 0 || snoop_req.valid || u_llc.ack_q.size() != 0) begin
    @(posedge clk);
    waited++;
    if (waited > 2000) begin
      tb_error("snoops not done after 2000 cycles");
      break;
    end
  end
endtask

// Nothing in flight and no line held, so no allocation of a scenario can evict a valid line
task automatic race_cleanup();
  for (int pass = 0; pass < 4 && held.size() != 0; pass++) begin
    foreach (held[key]) home_snoop(key[LineAddrWidth-1:0], core_mask_t'(1) << key_core(key));
    wait_idle(20_000);
    wait_snoops_done();
  end
  wait_idle(20_000);
  wait_snoops_done();
  if (held.size() != 0) tb_error($sformatf("%0d lines still held after the cleanup", held.size()));
  wait_cycles(10);
endtask

// USED, LATE and SNOOPED of one core, read while no port moves
task automatic race_counts(input int core, output logic [31:0] value[3]);
  longint unsigned activity;
  for (int attempt = 0; attempt < 8; attempt++) begin
    activity = stat_issued + stat_lookups + stat_snoops;
    reg_read(core_reg(core, CntUsed), value[0]);
    reg_read(core_reg(core, CntLate), value[1]);
    reg_read(core_reg(core, CntSnooped), value[2]);
    if (activity == stat_issued + stat_lookups + stat_snoops) return;
    wait_cycles(100);
  end
  tb_error("counters never read while the ports were quiet");
endtask

// The next chain's head is looked up on core, and its first successor's request is awaited
task automatic race_trigger(input int core, output race_target_t target);
  line_addr_t  chain      [$];
  int unsigned waited = 0;
  chain = race_chains[race_next_chain];
  race_next_chain++;
  target.found   = 1'b0;
  target.core    = core;
  target.line    = chain[1];
  target.id      = '0;
  target.port    = 0;
  target.request = 0;
  target.fill    = 0;

  // The line is written first, so a hit must return a value that differs from the initial one
  home_write(chain[1], data_random(), core_mask_t'((1 << NumCores) - 1));
  wait_snoops_done();

  push_op(core, OpLookup, chain[0], RaceAsid, RaceVmid, 1'b0, 0);
  while (!target.found && waited < 40) begin
    @(posedge clk);
    waited++;
    for (int p = 0; p < NumLlcPorts; p++) begin
      if (llc_req[p].valid === 1'b1 && int'(llc_req[p].core) == core &&
          llc_req[p].addr == chain[1]) begin
        target.found   = 1'b1;
        target.id      = llc_req[p].id;
        target.port    = p;
        target.request = cycle;
      end
    end
  end
  if (!target.found) begin
    tb_error($sformatf(
             "core %0d trigger %h: first successor %h never requested", core, chain[0], chain[1]));
    return;
  end
  target.fill = target.request + RaceLatency + 1;
endtask

// A lookup or snoop taken from its queue in cycle t is handshaked in cycle t+1, so it is queued
// on the falling edge before cycle at-1.
task automatic race_drive(input race_target_t target, input race_event_t events[$]);
  foreach (events[i]) begin
    if (i == 0 || events[i].at != events[i-1].at) begin
      do @(posedge clk); while (cycle < events[i].at - 2);
      if (cycle != events[i].at - 2)
        tb_error($sformatf("handshake for cycle %0d scheduled too late", events[i].at));
      @(negedge clk);
    end
    if (events[i].is_snoop) begin
      snoop_op_t op;
      if (snoop_q.size() != 0 || snoop_req.valid) tb_error("snoop port busy at a race snoop");
      op.addr     = target.line;
      op.mask     = core_mask_t'((1 << NumCores) - 1);
      op.is_write = 1'b1;
      op.value    = data_random();
      snoop_q.push_back(op);
    end else begin
      if (core_q[target.core].size() != 0 || lookup_req[target.core].valid)
        tb_error("core busy at a race lookup");
      push_op(target.core, OpLookup, target.line, RaceAsid, RaceVmid, 1'b0, 0);
    end
  end
endtask

// Handshakes and answers of the target line until the cycle last
task automatic race_watch(input race_target_t target, input longint unsigned last,
                          output longint unsigned fill_at, output longint unsigned snoop_at,
                          output longint unsigned looks[$], output bit hits[$]);
  int unsigned core = target.core;
  fill_at  = 0;
  snoop_at = 0;
  looks.delete();
  hits.delete();
  while (cycle < last) begin
    @(posedge clk);
    if (fill_at == 0 && llc_rsp[target.port].valid === 1'b1 && llc_rsp[target.port].id == target.id)
      fill_at = cycle;
    if (snoop_req.valid && snoop_ready && snoop_req.addr == target.line &&
        snoop_req.core_mask[core])
      snoop_at = cycle;
    if (lookup_rsp[core].valid === 1'b1 && looks.size() > hits.size() &&
        looks[hits.size()] + 2 == cycle)
      hits.push_back(lookup_rsp[core].hit === 1'b1);
    if (lookup_req[core].valid && lookup_ready[core] && lookup_req[core].addr == target.line)
      looks.push_back(cycle);
  end
endtask

// A stream's first successor, looked up or snooped at an offset from the cycle its fill lands
task automatic race_scenario(input race_kind_e kind, input int offset);
  race_target_t           target;
  race_event_t            events      [$];
  race_event_t            event_one;
  logic            [31:0] start_counts[3];
  logic            [31:0] end_counts  [3];
  logic            [31:0] expected    [3];
  longint unsigned        at;
  longint unsigned        check_at;
  longint unsigned        fill_at;
  longint unsigned        snoop_at;
  longint unsigned        looks       [$];
  bit                     hits        [$];
  int unsigned            lookups;
  int                     core;
  string                  name;
  string                  seen = "";
  core = int'(race_next_core);
  race_next_core = (race_next_core + 1) % (NumCores - 1);
  name = $sformatf("%s at fill %s%0d", kind.name(), offset < 0 ? "-" : "+",
                   offset < 0 ? -offset : offset);
  race_cleanup();
  race_counts(core, start_counts);
  race_trigger(core, target);
  if (!target.found) return;

  // Lookup, snoop or both at the offset, then a lookup after a snoop and its acknowledge
  at       = target.fill + longint'(offset);
  check_at = 0;
  if (kind != RaceSnoop) begin
    event_one = '{at: at, is_snoop: 1'b0};
    events.push_back(event_one);
  end
  if (kind != RaceLookup) begin
    event_one = '{at: at, is_snoop: 1'b1};
    events.push_back(event_one);
    check_at  = (at > target.fill ? at : target.fill) + 3;
    event_one = '{at: check_at, is_snoop: 1'b0};
    events.push_back(event_one);
  end
  lookups = (kind == RaceLookup) ? 1 : (kind == RaceSnoop) ? 1 : 2;
  fork
    race_drive(target, events);
    race_watch(target, (check_at > at ? check_at : at) + 3, fill_at, snoop_at, looks, hits);
  join
  race_scenarios++;

  // Each operation in its planned cycle
  if (fill_at != target.fill)
    tb_error(
        $sformatf(
        "%s: fill of %h landed in cycle %0d, planned %0d", name, target.line, fill_at, target.fill
        ));
  if (looks.size() != lookups || hits.size() != lookups) begin
    tb_error($sformatf(
             "%s: %0d lookups and %0d answers seen, %0d planned",
             name,
             looks.size(),
             hits.size(),
             lookups
             ));
    return;
  end
  if (kind != RaceSnoop && looks[0] != at)
    tb_error($sformatf("%s: lookup handshaked in cycle %0d, planned %0d", name, looks[0], at));
  if (kind != RaceLookup && snoop_at != at)
    tb_error($sformatf("%s: snoop handshaked in cycle %0d, planned %0d", name, snoop_at, at));
  if (kind != RaceSnoop && looks[0] == fill_at) race_lookup_in_fill++;
  if (kind != RaceLookup && snoop_at == fill_at) race_snoop_in_fill++;
  if (kind == RaceBoth && looks[0] == snoop_at) race_lookup_with_snoop++;

  // Answers: a lookup hits only a fill that landed in an earlier cycle with no snoop since
  if (kind == RaceLookup && hits[0] != (offset >= 1))
    tb_error($sformatf(
             "%s: lookup answered %s, expected %s",
             name,
             hits[0] ? "hit" : "miss",
             offset >= 1 ? "hit" : "miss"
             ));
  if (kind == RaceBoth && hits[0]) tb_error($sformatf("%s: lookup with the snoop hit", name));
  if (kind != RaceLookup && hits[lookups-1])
    tb_error($sformatf("%s: line hit after its snoop was acknowledged", name));

  // Exactly one event ends the prefetch
  wait_idle(20_000);
  wait_cycles(20);
  race_counts(core, end_counts);
  foreach (looks[i]) seen = {seen, $sformatf(" %0d %s", looks[i], hits[i] ? "hit" : "miss")};
  expected = '{0, 0, 0};
  if (kind == RaceLookup && offset >= 1) expected[0] = 1;
  else if (kind == RaceLookup) expected[1] = 1;
  else expected[2] = 1;
  tb_info($sformatf(
          "%s: core %0d line %h requested %0d, fill %0d, snoop %0d, lookups%s, USED +%0d LATE +%0d SNOOPED +%0d",
          name,
          core,
          target.line,
          target.request,
          fill_at,
          snoop_at,
          seen,
          end_counts[0] - start_counts[0],
          end_counts[1] - start_counts[1],
          end_counts[2] - start_counts[2]
          ));
  if (end_counts[0] - start_counts[0] != expected[0] || end_counts[1] - start_counts[1] != expected[1] ||
      end_counts[2] - start_counts[2] != expected[2])
    tb_error($sformatf(
             "%s: USED, LATE and SNOOPED of core %0d rose by %0d, %0d and %0d, expected %0d, %0d and %0d",
             name,
             core,
             end_counts[0] - start_counts[0],
             end_counts[1] - start_counts[1],
             end_counts[2] - start_counts[2],
             expected[0],
             expected[1],
             expected[2]
             ));
endtask

// ==========================================================================
// Fill race tests
// ==========================================================================

// Lookups of a line from two cycles before its fill to two cycles after
task automatic test_fill_lookup();
  race_setup();
  for (int offset = -2; offset <= 2; offset++) race_scenario(RaceLookup, offset);
  if (race_scenarios != 5 || race_lookup_in_fill == 0)
    tb_error(
        $sformatf(
        "%0d of 5 scenarios ran, %0d lookups in the fill cycle", race_scenarios, race_lookup_in_fill
        ));
endtask

// Snoops of a line from two cycles before its fill to two cycles after
task automatic test_fill_snoop();
  race_setup();
  for (int offset = -2; offset <= 2; offset++) race_scenario(RaceSnoop, offset);
  if (race_scenarios != 5 || race_snoop_in_fill == 0)
    tb_error(
        $sformatf(
        "%0d of 5 scenarios ran, %0d snoops in the fill cycle", race_scenarios, race_snoop_in_fill
        ));
endtask

// A lookup and a snoop of one line in one cycle: pending, in the fill cycle, the cycle after it,
// and valid
task automatic test_lookup_snoop();
  int offsets[4] = '{-2, 0, 1, 3};
  race_setup();
  foreach (offsets[i]) race_scenario(RaceBoth, offsets[i]);
  if (race_scenarios != 4 || race_lookup_with_snoop != 4 || race_lookup_in_fill == 0)
    tb_error($sformatf(
             "%0d of 4 scenarios ran, %0d lookups with a snoop, %0d of them in the fill cycle",
             race_scenarios,
             race_lookup_with_snoop,
             race_lookup_in_fill
             ));
endtask

// ==========================================================================
// In-flight table
// ==========================================================================

// Every core triggers fresh chains at a pace that asks for more than two issues per cycle. At an
// LLC latency of 60 cycles two issues per cycle keep at most 122 prefetches in flight, so the test
// list runs it with a slower LLC, and the in-flight table and the credits then limit the issue.
task automatic test_inflight_full();
  localparam int unsigned NearFull = 120;
  line_addr_t      heads           [MaxCores] [$];
  line_addr_t      chain           [       $];
  counters_t       snap;
  int unsigned     chains = 32;
  int unsigned     gap = 6;
  int unsigned     latency = 60;
  int unsigned     peak = 0;
  int unsigned     full_cycles = 0;
  int unsigned     waited = 0;
  longint unsigned issued_start;
  if ($value$plusargs("chains=%d", chains));
  if ($value$plusargs("trigger_gap=%d", gap));
  if ($value$plusargs("latency=%d", latency));
  llc_lat_min            = latency;
  llc_lat_max            = latency;
  u_score.expect_samples = 1'b1;
  init_block(2'd1, 10, 0, 16, 0);

  // Each core records head, two successors and four separators per chain, one record per cycle
  for (int c = 0; c < NumCores; c++) begin
    if (c != 0) push_op(c, OpIdle, '0, 16'h9, 16'h9, 1'b0, c);
    for (int i = 0; i < chains; i++) begin
      new_chain(chain, 7);
      heads[c].push_back(chain[0]);
      foreach (chain[k]) push_op(c, OpRetire, chain[k], 16'h9, 16'h9, 1'b0, NumCores);
    end
  end
  wait_idle(60_000);
  wait_cycles(300);

  // Lookups of the heads, staggered over the cores
  issued_start = stat_issued;
  for (int c = 0; c < NumCores; c++) begin
    if (c != 0) push_op(c, OpIdle, '0, 16'h9, 16'h9, 1'b0, c % gap);
    foreach (heads[c][i]) push_op(c, OpLookup, heads[c][i], 16'h9, 16'h9, 1'b0, gap);
  end
  while (!cores_idle(
      NumCores
  ) || flights.size() != 0) begin
    @(posedge clk);
    if (flights.size() > peak) peak = flights.size();
    if (flights.size() >= NearFull) full_cycles++;
    waited++;
    if (waited > 40_000) begin
      tb_error("trigger phase not done after 40000 cycles");
      break;
    end
  end
  tb_info($sformatf(
          "inflight: %0d prefetches issued for %0d triggers, peak %0d of %0d in flight, %0d cycles at %0d or more",
          stat_issued - issued_start,
          NumCores * chains,
          peak,
          Cfg.InflightMax,
          full_cycles,
          NearFull
          ));
  if (peak > Cfg.InflightMax)
    tb_error($sformatf("%0d prefetches in flight, InflightMax is %0d", peak, Cfg.InflightMax));
  if (full_cycles == 0)
    tb_error($sformatf("the in-flight table never held %0d prefetches", NearFull));

  wait_idle(40_000);
  wait_cycles(200);
  read_counters_settled(snap);
  check_counters(snap, 1'b1);
endtask
