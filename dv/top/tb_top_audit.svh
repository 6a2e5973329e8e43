// ============================================================================
// tb_top_audit.svh : Reset, throttle register, recording and collision tests
// ============================================================================

// ==========================================================================
// Port monitors
// ==========================================================================

// Outputs checked in every cycle in which rst_ni is low
bit              audit_reset_watch;
longint unsigned audit_reset_cycles;

// Requests for the watched lines, counted over every core
bit              audit_line_watch       [line_addr_t];
int unsigned     audit_line_requests    [line_addr_t];

// Retire handshakes of one core
int              audit_retire_core = -1;
longint unsigned audit_retire_at        [          $];

// Writes to one address range and their responses
phys_addr_t      audit_write_lo;
phys_addr_t      audit_write_hi;
axi_addr_t       audit_aw_addr          [   axi_id_t];
int unsigned     audit_writes_open;
longint unsigned audit_last_b;

function automatic bit audit_in_range(axi_addr_t addr);
  return addr >= audit_write_lo && addr <= audit_write_hi;
endfunction

always @(posedge clk) begin
  if (audit_reset_watch && rst_ni === 1'b0) begin
    audit_reset_cycles++;
    if (lookup_ready !== '0 || retire_ready !== '0 || hint_ready !== '0 || snoop_ready !== 1'b0)
      tb_error($sformatf(
               "ready high in reset (lookup %b retire %b hint %b snoop %b)",
               lookup_ready,
               retire_ready,
               hint_ready,
               snoop_ready
               ));
    if (apb_rsp.pready !== 1'b0) tb_error("APB pready high in reset");
    if (llc_req[0].valid !== 1'b0 || llc_req[1].valid !== 1'b0) tb_error("LLC request in reset");
    if (axi_req.aw_valid !== 1'b0 || axi_req.w_valid !== 1'b0 || axi_req.ar_valid !== 1'b0)
      tb_error("AXI valid in reset");
    if (snoop_ack !== 1'b0) tb_error("snoop acknowledge in reset");
    if (irq !== 1'b0) tb_error("irq_o high in reset");
    for (int c = 0; c < NumCores; c++) begin
      if (lookup_rsp[c].valid !== 1'b0) tb_error($sformatf("core %0d lookup response in reset", c));
    end
  end

  if (rst_ni === 1'b1) begin
    for (int p = 0; p < NumLlcPorts; p++) begin
      if (llc_req[p].valid === 1'b1 && audit_line_watch.exists(llc_req[p].addr)) begin
        if (!audit_line_requests.exists(llc_req[p].addr)) audit_line_requests[llc_req[p].addr] = 0;
        audit_line_requests[llc_req[p].addr]++;
      end
    end

    if (audit_retire_core >= 0 && retire_req[audit_retire_core].valid === 1'b1 &&
        retire_ready[audit_retire_core] === 1'b1)
      audit_retire_at.push_back(cycle);

    if (axi_req.aw_valid === 1'b1 && axi_rsp.aw_ready === 1'b1) begin
      audit_aw_addr[axi_req.aw.id] = axi_req.aw.addr;
      if (audit_in_range(axi_req.aw.addr)) audit_writes_open++;
    end
    if (axi_rsp.b_valid === 1'b1 && axi_req.b_ready === 1'b1 && audit_aw_addr.exists(
            axi_rsp.b.id
        )) begin
      if (audit_in_range(audit_aw_addr[axi_rsp.b.id])) begin
        audit_writes_open--;
        audit_last_b = cycle;
      end
      audit_aw_addr.delete(axi_rsp.b.id);
    end
  end
end

// ==========================================================================
// Helpers
// ==========================================================================

// THROTTLE with both values pinned
task automatic audit_throttle(input int unsigned lookahead, input int unsigned sample_exp,
                              input int unsigned kill_threshold);
  reg_write(RegThrottle,
            32'h1 | (32'(lookahead) << 4) | (32'h1 << 12) | (32'(sample_exp) << 16) |
                         (32'(kill_threshold) << 24));
  wait_cycles(4);
endtask

// Lookups of lines never recorded, each an unmatched demand miss of the core
task automatic audit_misses(input int core, input int unsigned count, input asid_t asid,
                            input vmid_t vmid);
  for (int i = 0; i < count; i++) push_op(core, OpLookup, fresh_line(), asid, vmid, 1'b0, 20);
  wait_core_idle(core, 5000);
  wait_cycles(20);
endtask

function automatic int unsigned audit_retires_in(longint unsigned first, longint unsigned last);
  int unsigned count = 0;
  foreach (audit_retire_at[i]) begin
    if (audit_retire_at[i] >= first && audit_retire_at[i] <= last) count++;
  end
  return count;
endfunction

// The write queue drains only once AW is accepted again, so the block is idle only when no
// write has been outstanding or started for quiet cycles
task automatic audit_writes_quiet(input int unsigned quiet, input int unsigned limit);
  longint unsigned seen = u_axi_check.writes_seen;
  int unsigned     still = 0;
  int unsigned     waited = 0;
  while (still < quiet && waited < limit) begin
    @(posedge clk);
    waited++;
    still++;
    if (u_axi_check.writes_seen != seen || u_axi_check.writes_outstanding() != 0) begin
      seen  = u_axi_check.writes_seen;
      still = 0;
    end
  end
  if (still < quiet) tb_error($sformatf("metadata writes still running after %0d cycles", limit));
  wait_idle(5000);
endtask

// Last request cycle of {core, line}, or zero
function automatic longint unsigned audit_request_at(int core, line_addr_t line);
  key_t key = make_key(core, line);
  return maint_requested.exists(key) ? maint_requested[key] : 0;
endfunction

// ==========================================================================
// Outputs while rst_ni is low
// ==========================================================================

lookup_req_t audit_force_lookup;
retire_req_t audit_force_retire;
hint_req_t   audit_force_hint;
snoop_req_t  audit_force_snoop;
apb_req_t    audit_force_apb;

// Reset in mid-traffic, with a request held valid on every input port while rst_ni is low.
// The block must accept none of them, drive no request, acknowledge or interrupt, and accept
// the accesses waiting at the first ready cycle.
task automatic audit_reset_round(input int unsigned hold);
  line_addr_t line = mix_line(24, $urandom, hold);
  traffic_stop();
  tb_info($sformatf(
          "reset held %0d cycles with %0d fills in flight, %0d AXI writes and %0d reads outstanding",
          hold,
          flights.size(),
          u_axi_check.writes_outstanding(),
          u_axi_check.reads_outstanding()
          ));
  if (irq !== 1'b1) tb_error("case not reached: irq_o low before the reset");
  rst_ni <= 1'b0;
  snoop_q.delete();
  @(negedge clk);
  audit_force_lookup          = '0;
  audit_force_lookup.valid    = 1'b1;
  audit_force_lookup.addr     = line;
  audit_force_lookup.asid     = 16'h10;
  audit_force_lookup.vmid     = 16'h2;
  audit_force_retire          = '0;
  audit_force_retire.valid    = 1'b1;
  audit_force_retire.addr     = line;
  audit_force_retire.asid     = 16'h10;
  audit_force_retire.vmid     = 16'h2;
  audit_force_hint            = '0;
  audit_force_hint.valid      = 1'b1;
  audit_force_snoop           = '0;
  audit_force_snoop.valid     = 1'b1;
  audit_force_snoop.addr      = line;
  audit_force_snoop.core_mask = '1;
  audit_force_apb             = '0;
  audit_force_apb.psel        = 1'b1;
  audit_force_apb.penable     = 1'b1;
  audit_force_apb.paddr       = RegId;
  audit_force_apb.pstrb       = 4'hF;
  force lookup_req[0] = audit_force_lookup;
  force retire_req[0] = audit_force_retire;
  force hint_req[0] = audit_force_hint;
  force snoop_req = audit_force_snoop;
  force apb_req = audit_force_apb;
  audit_reset_watch = 1'b1;
  repeat (hold) @(posedge clk);

  // Requests drop before the release, and the next accesses wait for the first ready cycle
  @(negedge clk);
  audit_force_lookup = '0;
  audit_force_retire = '0;
  audit_force_hint   = '0;
  audit_force_snoop  = '0;
  audit_force_apb    = '0;
  @(negedge clk);
  release lookup_req[0];
  release retire_req[0];
  release hint_req[0];
  release snoop_req;
  release apb_req;
  apb_req = '0;
  clear_cores();
  for (int c = 0; c < NumCores; c++) begin
    push_op(c, OpAccessFast, mix_line(24, $urandom, 100 + c), 16'h10, 16'h2, 1'b0, 0);
  end
  home_snoop(mix_line(24, $urandom, 200), '1);
  first_armed        = 1'b1;
  first_seen         = 1'b0;
  first_pready_early = 1'b0;
  rst_ni <= 1'b1;
  @(posedge clk);
  audit_reset_watch = 1'b0;
  wait_cycles(20);
  if (!first_seen) begin
    tb_error("no ready cycle after reset release");
    return;
  end
  if (first_pready_early) tb_error("APB pready high before the first accepting cycle");
  if (first_ready_low) tb_error("a core or snoop ready low in the first accepting cycle");
  if (!first_snoop) tb_error("snoop not accepted in the first ready cycle");
  for (int c = 0; c < NumCores; c++) begin
    if (!first_lookup[c] || !first_retire[c])
      tb_error($sformatf("core %0d lookup or retire not accepted in the first ready cycle", c));
  end
  wait_idle(5000);
endtask

task automatic test_reset_hold_outputs();
  int unsigned        holds [3] = '{2, 5, 12};
  counters_t          snap;
  logic        [31:0] value;
  set_backpressure();
  llc_credit_pct = 60;
  for (int c = 0; c < MaxCores; c++) traffic_core[c] = (c < NumCores);
  traffic_lookup_only = 1'b0;
  foreach (holds[i]) begin
    init_block(2'd1, 8, 1, 8, 4);
    reg_write(RegIrqEnable, 32'h2);
    traffic_on = 1'b1;
    fork
      maint_traffic(256, 20);
    join_none
    wait_cycles(800 + $urandom % 600);
    audit_reset_round(holds[i]);
    reg_read(core_reg(0, CntRecords), value);
    if (value != 0)
      tb_error($sformatf("RECORDS[0] %0d after reset, before any invalidate-all", value));
  end
  // Each round holds rst_ni low over its hold cycles and the cycle that clears the requests
  if (audit_reset_cycles != 22)
    tb_error($sformatf("outputs checked in %0d reset cycles, expected 22", audit_reset_cycles));
  tb_info($sformatf("reset: outputs checked in %0d cycles with rst_ni low", audit_reset_cycles));

  // Traffic after the last reset, every checker active
  init_block(2'd1, 8, 1, 8, 4);
  run_mixed(3000, 256, 1'b0, 5);
  wait_idle(40_000);
  wait_cycles(400);
  read_counters_settled(snap);
  check_counters(snap, 1'b0);
  check_history_rings();
endtask

// ==========================================================================
// Kill threshold through THROTTLE
// ==========================================================================

// Checks that a stream of core is alive or killed after its mismatches, and that a killed
// stream requests nothing more. The kill falls in the cycle after the last miss's handshake
// or the one after it, and no request of the stream is valid from the cycle after the kill.
// The check starts one cycle later than that.
task automatic audit_kill_expect(input string name, input int core,
                                 input logic [31:0] killed_before, input bit killed,
                                 input line_addr_t chain[$], input line_addr_t last_miss);
  logic            [31:0] value;
  longint unsigned        miss_at;
  reg_read(core_reg(core, CntKilled), value);
  tb_info($sformatf("%s: KILLED[%0d] rose by %0d", name, core, value - killed_before));
  if (value - killed_before != (killed ? 1 : 0))
    tb_error($sformatf(
             "%s: KILLED[%0d] rose by %0d, expected %0d",
             name,
             core,
             value - killed_before,
             killed ? 1 : 0
             ));
  if (!killed) return;
  miss_at = spec_lookup_at[make_key(core, last_miss)];
  foreach (chain[i]) begin
    if (requested_since(core, chain[i], miss_at + 4))
      tb_error($sformatf(
               "%s: core %0d requested %h %0d cycles after the killing miss",
               name,
               core,
               chain[i],
               audit_request_at(
                   core, chain[i]
               ) - miss_at
               ));
  end
endtask

// Starts a stream of core on chain and returns the KILLED count after the start
task automatic audit_start_stream(input int core, input line_addr_t chain[$], input asid_t asid,
                                  input vmid_t vmid, output logic [31:0] killed);
  longint unsigned start = cycle;
  push_op(core, OpLookup, chain[0], asid, vmid, 1'b0, 0);
  wait_core_idle(core, 2000);
  wait_cycles(300);
  if (!requested_since(core, chain[1], start) || !requested_since(core, chain[2], start))
    tb_error($sformatf("case not reached: core %0d trigger on %h started no stream", core, chain[0]
             ));
  reg_read(core_reg(core, CntKilled), killed);
endtask

task automatic test_kill_threshold();
  line_addr_t             chains        [3] [$];
  line_addr_t             misses        [$];
  logic            [31:0] killed;
  longint unsigned        hits_before;
  longint unsigned        since;
  asid_t                  asid = 16'h40;
  vmid_t                  vmid = 16'h40;
  spec_checks = 1'b1;
  init_block(2'd1, 10, 0, 8, 3);
  for (int k = 0; k < 3; k++) begin
    new_chain(chains[k], 30);
    record_chain(0, chains[k], asid, vmid);
  end

  // Threshold 3: two misses keep the stream, a hit clears the count, and three more kill it
  audit_start_stream(1, chains[0], asid, vmid, killed);
  audit_misses(1, 2, asid, vmid);
  audit_kill_expect("threshold 3, two misses", 1, killed, 1'b0, chains[0], '0);
  hits_before = u_score.hits_per_core[1];
  push_op(1, OpLookup, chains[0][1], asid, vmid, 1'b0, 0);
  wait_core_idle(1, 2000);
  wait_cycles(20);
  if (u_score.hits_per_core[1] != hits_before + 1)
    tb_error("case not reached: the first successor of core 1's stream did not hit");
  audit_misses(1, 2, asid, vmid);
  audit_kill_expect("threshold 3, two misses after a hit", 1, killed, 1'b0, chains[0], '0);
  misses.delete();
  misses.push_back(fresh_line());
  push_op(1, OpLookup, misses[0], asid, vmid, 1'b0, 0);
  wait_core_idle(1, 2000);
  wait_cycles(200);
  audit_kill_expect("threshold 3, third miss after a hit", 1, killed, 1'b1, chains[0], misses[0]);

  // Threshold 0 never kills, and the stream runs on when the demand confirms it
  audit_throttle(8, 0, 0);
  audit_start_stream(2, chains[1], asid, vmid, killed);
  audit_misses(2, 20, asid, vmid);
  audit_kill_expect("threshold 0, twenty misses", 2, killed, 1'b0, chains[1], '0);
  since = cycle;
  push_op(2, OpLookup, chains[1][1], asid, vmid, 1'b0, 0);
  push_op(2, OpLookup, chains[1][2], asid, vmid, 1'b1, 20);
  wait_core_idle(2, 2000);
  wait_cycles(100);
  if (!requested_since(2, chains[1][3], since))
    tb_error("threshold 0: the stream did not go on after twenty misses and two hits");

  // Threshold 6 from the register: five misses keep the stream, the sixth kills it
  audit_throttle(8, 0, 6);
  audit_start_stream(3, chains[2], asid, vmid, killed);
  audit_misses(3, 5, asid, vmid);
  audit_kill_expect("threshold 6, five misses", 3, killed, 1'b0, chains[2], '0);
  misses.delete();
  misses.push_back(fresh_line());
  push_op(3, OpLookup, misses[0], asid, vmid, 1'b0, 0);
  wait_core_idle(3, 2000);
  wait_cycles(200);
  audit_kill_expect("threshold 6, sixth miss", 3, killed, 1'b1, chains[2], misses[0]);
  check_history_rings();
endtask

// ==========================================================================
// Sampling range through THROTTLE
// ==========================================================================

// One core records new lines at each pinned sampling exponent. At exponent 0 every update is
// kept. At 3 and 7 the count must lie within five standard deviations of the binomial mean.
task automatic test_sample_range();
  int unsigned        exps   [3] = '{0, 3, 7};
  int unsigned        counts [3] = '{240, 1600, 6400};
  logic        [31:0] sampled[2];
  logic        [31:0] dropped[2];
  logic        [31:0] lost   [2];
  logic        [31:0] value;
  real                mean;
  real                bound;
  spec_checks = 1'b1;
  init_block(2'd1, 10, 0, 8, 4);
  foreach (exps[k]) begin
    audit_throttle(8, exps[k], 4);
    reg_read(core_reg(0, CoreStatus), value);
    if (value[14:12] != 3'(exps[k]))
      tb_error($sformatf("CORE_STATUS %h with sampling exponent %0d pinned", value, exps[k]));

    // Two records first, so that every measured record forms one update
    for (int i = 0; i < 2; i++) push_op(0, OpRetire, fresh_line(), 16'h41, 16'h41, 1'b0, 1);
    wait_core_idle(0, 2000);
    wait_cycles(100);
    reg_read(RegUpdSampled, sampled[0]);
    reg_read(RegUpdDropped, dropped[0]);
    reg_read(core_reg(0, CntRecDropped), lost[0]);
    for (int i = 0; i < counts[k]; i++) push_op(0, OpRetire, fresh_line(), 16'h41, 16'h41, 1'b0, 1);
    wait_core_idle(0, 4 * counts[k] + 2000);
    wait_cycles(200);
    reg_read(RegUpdSampled, sampled[1]);
    reg_read(RegUpdDropped, dropped[1]);
    reg_read(core_reg(0, CntRecDropped), lost[1]);
    if (lost[1] != lost[0])
      tb_error($sformatf(
               "exponent %0d: %0d records dropped at the record FIFO", exps[k], lost[1] - lost[0]));
    mean  = real'(counts[k]) / real'(1 << exps[k]);
    bound = 5.0 * $sqrt(mean * (1.0 - 1.0 / real'(1 << exps[k])));
    tb_info($sformatf(
            "sampling exponent %0d: %0d of %0d updates sampled, mean %0.1f, bound %0.1f, UPD_DROPPED +%0d",
            exps[k],
            sampled[1] - sampled[0],
            counts[k],
            mean,
            bound,
            dropped[1] - dropped[0]
            ));
    if (real'(sampled[1] - sampled[0]) > mean + bound ||
        real'(sampled[1] - sampled[0]) < mean - bound)
      tb_error($sformatf(
               "exponent %0d: %0d updates sampled of %0d, expected %0.1f within %0.1f",
               exps[k],
               sampled[1] - sampled[0],
               counts[k],
               mean,
               bound
               ));
  end
endtask

// ==========================================================================
// Stored successors while the history line is read
// ==========================================================================

// At lookahead 1 a new stream requests both stored successors before its first history read
// returns, and nothing more until the demand has confirmed both. The read latency stays within
// the bound that the block is sized for, because a catching-up stream whose first line comes
// later than that bound plus its request path is killed.
localparam int unsigned AuditReadLatency = 60;

task automatic test_successors_at_once();
  line_addr_t      chain         [$];
  phys_addr_t      line;
  longint unsigned start;
  longint unsigned trigger_at;
  longint unsigned answered_at;
  longint unsigned first_at;
  longint unsigned second_at;
  longint unsigned since;
  int unsigned     ahead = 0;
  int unsigned     waited = 0;
  asid_t           asid = 16'h42;
  vmid_t           vmid = 16'h42;
  spec_checks            = 1'b1;
  u_score.expect_samples = 1'b1;
  init_block(2'd1, 10, 0, 1, 0);
  pad_open_line(0, asid, vmid);
  new_chain(chain, 3 * SlotsPerLine);
  foreach (chain[i]) push_op(0, OpRetire, chain[i], asid, vmid, 1'b0, 1);
  for (int i = 0; i < SlotsPerLine; i++) push_op(0, OpRetire, fresh_line(), asid, vmid, 1'b0, 1);
  wait_idle(20_000);
  wait_cycles(300);
  line             = ring_addr(0, last_rec[chain[0]].seq);

  // Every history read takes AuditReadLatency cycles
  axi_ar_ready_pct = 100;
  axi_r_gap_pct    = 0;
  axi_r_lat_min    = AuditReadLatency;
  axi_r_lat_max    = AuditReadLatency;
  region_watch(line, line + 63);
  start = cycle;
  push_op(1, OpLookup, chain[0], asid, vmid, 1'b0, 0);
  while ((region_reads == 0 || region_outstanding != 0) && waited < 4 * AuditReadLatency) begin
    @(posedge clk);
    waited++;
  end
  answered_at = region_last_done;
  wait_cycles(100);
  trigger_at = spec_lookup_at[make_key(1, chain[0])];
  first_at   = audit_request_at(1, chain[1]);
  second_at  = audit_request_at(1, chain[2]);
  for (int i = 3; i < chain.size(); i++) if (requested_since(1, chain[i], start)) ahead++;
  tb_info($sformatf(
          "successors: trigger %0d, first successor %0d, second %0d, history line read %0d times, answered %0d",
          trigger_at,
          first_at,
          second_at,
          region_reads,
          answered_at
          ));
  if (region_reads == 0 || region_outstanding != 0) begin
    tb_error($sformatf("case not reached: history line %h not read from memory", line));
    return;
  end
  if (first_at < start || first_at > trigger_at + 6)
    tb_error($sformatf(
             "first successor requested in cycle %0d, trigger in %0d", first_at, trigger_at));
  if (second_at < start || second_at >= answered_at)
    tb_error($sformatf(
             "second successor requested in cycle %0d, after the history line was answered in %0d",
             second_at,
             answered_at
             ));
  if (ahead != 0)
    tb_error($sformatf(
             "%0d lines past the successors requested at lookahead 1 before any hit", ahead));
  axi_r_lat_min = 4;
  axi_r_lat_max = 40;

  // One hit leaves the run-ahead count at the lookahead, the second lets the stream issue
  since         = cycle;
  push_op(1, OpLookup, chain[1], asid, vmid, 1'b0, 0);
  wait_core_idle(1, 2000);
  wait_cycles(40);
  if (requested_since(1, chain[3], since))
    tb_error("third line requested at lookahead 1 after one of two successors was hit");
  push_op(1, OpLookup, chain[2], asid, vmid, 1'b0, 0);
  wait_core_idle(1, 2000);
  wait_cycles(40);
  if (!requested_since(1, chain[3], since))
    tb_error("third line not requested after both successors were hit");
  if (u_score.hits_per_core[1] != 2)
    tb_error($sformatf("core 1 hit %0d lines, expected its two successors", u_score.hits_per_core[1]
             ));
endtask

// ==========================================================================
// Record FIFO overflow
// ==========================================================================

// Write responses are held back until the write queue is full, while one core retires a new
// line in every cycle. The retire port never stalls, every retire is recorded, dropped or a
// duplicate, and every recorded retire reaches a written history line.
task automatic test_record_overflow();
  localparam int unsigned Retires = 2000;
  logic            [31:0] records;
  logic            [31:0] dropped;
  logic            [31:0] dups;
  longint unsigned        span;
  spec_checks = 1'b1;
  init_block(2'd1, 10, 2, 8, 4);
  for (int c = 0; c < MaxCores; c++) hist_lines_written[c] = 0;
  hist_count_on     = 1'b1;
  audit_retire_core = 0;
  audit_retire_at.delete();
  axi_aw_ready_pct = 0;
  for (int i = 0; i < Retires; i++) push_op(0, OpRetire, fresh_line(), 16'h43, 16'h43, 1'b0, 1);
  wait_core_idle(0, 4 * Retires);
  wait_cycles(100);
  axi_aw_ready_pct = 70;
  audit_writes_quiet(400, 40_000);
  audit_retire_core = -1;
  hist_count_on     = 1'b0;
  core_counter(0, CntRecords, records);
  core_counter(0, CntRecDropped, dropped);
  core_counter(0, CntDuplicates, dups);
  span = audit_retire_at[$] - audit_retire_at[0] + 1;
  tb_info($sformatf(
          "overflow: %0d retires in %0d cycles, RECORDS %0d, REC_DROPPED %0d, DUPLICATES %0d, %0d history lines written",
          audit_retire_at.size(),
          span,
          records,
          dropped,
          dups,
          hist_lines_written[0]
          ));
  if (audit_retire_at.size() != Retires || span != Retires)
    tb_error($sformatf(
             "%0d retires took %0d cycles, the retire port stalled", audit_retire_at.size(), span));
  if (dropped == 0) tb_error("case not reached: no record dropped at the record FIFO");
  if (records + dropped + dups != 32'(audit_retire_at.size()))
    tb_error($sformatf(
             "RECORDS %0d + REC_DROPPED %0d + DUPLICATES %0d, %0d retires handshaked",
             records,
             dropped,
             dups,
             audit_retire_at.size()
             ));
  if (hist_lines_written[0] != longint'(records / SlotsPerLine))
    tb_error($sformatf(
             "%0d history lines written for %0d records, expected %0d",
             hist_lines_written[0],
             records,
             records / SlotsPerLine
             ));
endtask

// ==========================================================================
// Drain against writes and records of the core
// ==========================================================================

// The drain of a core completes only after every write of its ring has its B response, its
// open line included. A retire handshaked after the command's write is not recorded.
localparam int unsigned AuditWriteLatency = 500;

task automatic test_drain_boundary();
  logic            [31:0] status;
  logic            [31:0] core_status;
  logic            [31:0] records_before;
  logic            [31:0] records_after;
  logic            [31:0] value;
  longint unsigned        command_at;
  longint unsigned        done_at = 0;
  int unsigned            waited = 0;
  int unsigned            prior;
  int unsigned            at;
  int unsigned            after;
  bit                     early = 1'b0;
  counters_t              snap;
  asid_t                  asid = 16'h44;
  vmid_t                  vmid = 16'h44;
  spec_checks = 1'b1;
  init_block(2'd1, 10, 0, 8, 0);
  audit_write_lo    = sh_ring_base[0];
  audit_write_hi    = ring_end(0);
  audit_writes_open = 0;
  audit_last_b      = 0;

  // One complete line whose write is outstanding, and five records in the open line
  axi_aw_ready_pct  = 100;
  axi_b_lat_min     = AuditWriteLatency;
  axi_b_lat_max     = AuditWriteLatency;
  for (int i = 0; i < SlotsPerLine + 5; i++)
    push_op(0, OpRetire, fresh_line(), asid, vmid, 1'b0, 1);
  wait_core_idle(0, 2000);
  while (audit_writes_open == 0 && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  if (audit_writes_open == 0) tb_error("case not reached: no history write of core 0 outstanding");
  reg_write(RegMaintCmd, 32'(OpDrain));
  command_at = cycle;
  while (done_at == 0 && cycle < command_at + 4000) begin
    reg_read(core_reg(0, CoreStatus), core_status);
    reg_read(RegMaintStatus, status);
    if ((core_status[16] || status[StDone]) && audit_writes_open != 0) early = 1'b1;
    if (status[StDone] && !status[StBusy]) done_at = cycle;
  end
  tb_info($sformatf(
          "drain: command at %0d, last ring write response at %0d, done seen at %0d",
          command_at,
          audit_last_b,
          done_at
          ));
  if (done_at == 0) tb_error("drain of core 0 not done");
  if (early)
    tb_error("drain reported drained or done with a history write of the ring outstanding");
  if (audit_last_b <= command_at + AuditWriteLatency / 2)
    tb_error("case not reached: the open line was not written after the drain command");
  if (done_at <= audit_last_b)
    tb_error($sformatf(
             "drain done by cycle %0d, before the ring's last write response in %0d",
             done_at,
             audit_last_b
             ));
  reg_write(RegMaintStatus, 32'h1 << StDone);
  sh_maint_busy = 1'b0;
  axi_b_lat_min = 4;
  axi_b_lat_max = 40;
  wait_idle(5000);
  check_history_rings();

  // Release, then a drain while the core retires a new line in every cycle
  reg_write(core_reg(0, CoreCtrl), 32'h1 | (32'h1 << 4));
  reg_write(core_reg(0, CoreCtrl), 32'h1 | (32'h1 << 4) | (32'h1 << 8));
  reg_read(core_reg(0, CoreStatus), value);
  if (value[16]) tb_error("core 0 still drained after a write of rec_enable");
  wait_cycles(20);
  core_counter(0, CntRecords, records_before);
  audit_retire_core = 0;
  audit_retire_at.delete();
  for (int i = 0; i < 400; i++) push_op(0, OpRetire, fresh_line(), asid, vmid, 1'b0, 1);
  waited = 0;
  while (audit_retire_at.size() < 100 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  reg_write(RegMaintCmd, 32'(OpDrain));
  command_at        = cycle;

  // The model may place the retire of the command's own cycle on either side
  ring_check_off[0] = 1'b1;
  wait_core_idle(0, 5000);
  wait_maint_done(40_000);
  wait_cycles(100);
  audit_retire_core = -1;
  core_counter(0, CntRecords, records_after);
  prior = audit_retires_in(0, command_at - 1);
  at    = audit_retires_in(command_at, command_at);
  after = audit_retires_in(command_at + 1, NotDone);
  tb_info($sformatf(
          "drain: %0d retires before the command's cycle %0d, %0d in it, %0d after, RECORDS +%0d",
          prior,
          command_at,
          at,
          after,
          records_after - records_before
          ));
  if (after == 0) tb_error("case not reached: no retire after the drain command");
  if (records_after - records_before < prior || records_after - records_before > prior + at)
    tb_error($sformatf(
             "RECORDS[0] rose by %0d, expected %0d retired before the command%s",
             records_after - records_before,
             prior,
             at != 0 ? " or one more in its cycle" : ""
             ));
  reg_read(core_reg(0, CntRecDropped), value);
  if (value != 0) tb_error($sformatf("REC_DROPPED[0] %0d", value));
  read_counters_settled(snap);
  check_counters(snap, 1'b0);
endtask

// ==========================================================================
// Two first successors for one line
// ==========================================================================

// Cores 2 and 3 trigger in one cycle on heads in different banks whose first successor is the
// same line. One request is sent for it, and the other is dropped and counted in FILT_INFLIGHT
// of its core.
task automatic test_first_successor_pair();
  localparam int unsigned Rounds = 3;
  int unsigned     sets = Cfg.IndexEntries / IndexWays;
  counters_t       first;
  counters_t       last;
  line_addr_t      heads                               [2];
  line_addr_t      seconds                             [2];
  line_addr_t      shared;
  longint unsigned start;
  longint unsigned handshake                           [2];
  int unsigned     requests;
  int unsigned     base_set;
  asid_t           asid = 16'h45;
  vmid_t           vmid = 16'h45;
  spec_checks            = 1'b1;
  u_score.expect_samples = 1'b1;
  init_block(2'd1, 10, 0, 8, 0);
  for (int r = 0; r < Rounds; r++) begin
    base_set   = ($urandom % sets) & ~32'h7;
    heads[0]   = line_in_set(20, base_set, r);
    heads[1]   = line_in_set(20, base_set + 1, 16 + r);
    shared     = mix_line(21, $urandom, r);
    seconds[0] = mix_line(22, $urandom, r);
    seconds[1] = mix_line(23, $urandom, r);
    for (int k = 0; k < 2; k++) begin
      push_op(k, OpRetire, heads[k], asid, vmid, 1'b0, 1);
      push_op(k, OpRetire, shared, asid, vmid, 1'b0, 1);
      push_op(k, OpRetire, seconds[k], asid, vmid, 1'b0, 1);
      for (int i = 0; i < 4; i++) push_op(k, OpRetire, fresh_line(), asid, vmid, 1'b0, 1);
    end
    wait_idle(5000);
    wait_cycles(200);
    read_counters_settled(first);
    audit_line_watch.delete();
    audit_line_requests.delete();
    audit_line_watch[shared] = 1'b1;

    // Both lookups handshake in the cycle after the drivers take them
    @(negedge clk);
    start = cycle;
    push_op(2, OpLookup, heads[0], asid, vmid, 1'b0, 0);
    push_op(3, OpLookup, heads[1], asid, vmid, 1'b0, 0);
    wait_idle(5000);
    wait_cycles(100);
    read_counters_settled(last);
    handshake[0] = spec_lookup_at[make_key(2, heads[0])];
    handshake[1] = spec_lookup_at[make_key(3, heads[1])];
    requests     = audit_line_requests.exists(shared) ? audit_line_requests[shared] : 0;
    tb_info($sformatf(
            "pair %0d: lookups in cycles %0d and %0d, %0d requests of %h, FILT_INFLIGHT +%0d and +%0d",
            r,
            handshake[0],
            handshake[1],
            requests,
            shared,
            last[2][cnt_index(
                CntFiltInflight
            )] - first[2][cnt_index(
                CntFiltInflight
            )],
            last[3][cnt_index(
                CntFiltInflight
            )] - first[3][cnt_index(
                CntFiltInflight
            )]
            ));
    if (handshake[0] != handshake[1] || handshake[0] <= start)
      tb_error(
          $sformatf(
          "case not reached: lookups handshaked in cycles %0d and %0d", handshake[0], handshake[1]
          ));
    for (int k = 0; k < 2; k++) begin
      int core = 2 + k;
      if (last[core][cnt_index(
              CntIndexHits
          )] != first[core][cnt_index(
              CntIndexHits
          )] + 1 || last[core][cnt_index(
              CntStarted
          )] != first[core][cnt_index(
              CntStarted
          )] + 1)
        tb_error($sformatf("case not reached: core %0d trigger did not hit and start a stream", core
                 ));
      if (!requested_since(core, seconds[k], start))
        tb_error($sformatf("core %0d second successor %h not requested", core, seconds[k]));
      if (last[core][cnt_index(
              CntFiltHeld
          )] != first[core][cnt_index(
              CntFiltHeld
          )] || last[core][cnt_index(
              CntFiltRecent
          )] != first[core][cnt_index(
              CntFiltRecent
          )] || last[core][cnt_index(
              CntFiltDemand
          )] != first[core][cnt_index(
              CntFiltDemand
          )])
        tb_error($sformatf("core %0d: FILT_HELD, FILT_RECENT or FILT_DEMAND rose", core));
    end
    if (requests != 1)
      tb_error($sformatf("shared first successor %h requested %0d times", shared, requests));
    if (last[2][cnt_index(
            CntFiltInflight
        )] + last[3][cnt_index(
            CntFiltInflight
        )] != first[2][cnt_index(
            CntFiltInflight
        )] + first[3][cnt_index(
            CntFiltInflight
        )] + 1)
      tb_error(
          "FILT_INFLIGHT of cores 2 and 3 did not rise by one for the dropped first successor");
  end
  audit_line_watch.delete();
endtask
