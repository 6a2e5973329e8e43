// ============================================================================
// tb_top_maint.svh : Maintenance tests of the top-level testbench
// ============================================================================

// ==========================================================================
// Request and reset monitors
// ==========================================================================

// Last LLC request cycle of every {core, line}, and AR handshakes by address
longint unsigned maint_requested                       [      key_t];
longint unsigned maint_ar_seen                         [phys_addr_t];

// Lines no prefetch may request from forbid_from on
bit              forbid_line                           [line_addr_t];
longint unsigned forbid_from = 64'hFFFF_FFFF_FFFF_FFFF;
longint unsigned forbid_seen;

// Port activity in the first accepting cycle after a reset
bit              first_armed;
bit              first_seen;
bit              first_pready_early;
bit              first_lookup                          [   MaxCores];
bit              first_retire                          [   MaxCores];
bit              first_hint                            [   MaxCores];
bit              first_ready_low;
bit              first_snoop;
bit              first_apb;
bit              first_axi_ready;
bit              first_llc_valid;

// APB transfer around the first accepting cycle, by cycle number after the release
int              first_apb_setup;
int              first_apb_done;

// Nothing is accepted before the first accepting cycle
function automatic void first_check_early(int unsigned number);
  for (int c = 0; c < NumCores; c++) begin
    if (lookup_ready[c] !== 1'b0 || retire_ready[c] !== 1'b0 || hint_ready[c] !== 1'b0)
      tb_error($sformatf(
               "core %0d ready in cycle %0d after reset release (lookup %b retire %b hint %b)",
               c,
               number,
               lookup_ready[c],
               retire_ready[c],
               hint_ready[c]
               ));
  end
  if (snoop_ready !== 1'b0)
    tb_error($sformatf("snoop ready in cycle %0d after reset release", number));
  if (axi_req.b_ready !== 1'b0 || axi_req.r_ready !== 1'b0)
    tb_error($sformatf("AXI b_ready or r_ready in cycle %0d after reset release", number));
endfunction

always @(posedge clk) begin
  if (rst_ni) begin
    for (int p = 0; p < NumLlcPorts; p++) begin
      if (llc_req[p].valid === 1'b1) begin
        maint_requested[make_key(int'(llc_req[p].core), llc_req[p].addr)] = cycle;
        if (forbid_line.exists(llc_req[p].addr) && cycle >= forbid_from) begin
          forbid_seen++;
          tb_error($sformatf(
                   "core %0d prefetch of %h, a line of a flushed stream",
                   llc_req[p].core,
                   llc_req[p].addr
                   ));
        end
      end
    end
    if (axi_req.ar_valid === 1'b1 && axi_rsp.ar_ready === 1'b1)
      maint_ar_seen[axi_req.ar.addr] = cycle;

    // This edge ends cycle release_cycle after the release
    if (first_armed || first_apb_done < 0) begin
      if (apb_rsp.pready === 1'b1 && release_cycle < FirstApbCycle) first_pready_early = 1'b1;
      if (apb_req.psel === 1'b1 && apb_req.penable !== 1'b1 && first_apb_setup < 0)
        first_apb_setup = int'(release_cycle);
      if (apb_req.psel === 1'b1 && apb_req.penable === 1'b1 && apb_rsp.pready === 1'b1 &&
          first_apb_done < 0)
        first_apb_done = int'(release_cycle);
    end
    if (first_armed && release_cycle < FirstAcceptCycle) first_check_early(release_cycle);
    if (first_armed && release_cycle == FirstAcceptCycle) begin
      first_armed     = 1'b0;
      first_seen      = 1'b1;
      first_ready_low = 1'b0;
      for (int c = 0; c < NumCores; c++) begin
        first_lookup[c] = lookup_req[c].valid && lookup_ready[c];
        first_retire[c] = retire_req[c].valid && retire_ready[c];
        first_hint[c]   = hint_req[c].valid && hint_ready[c];
        if (lookup_ready[c] !== 1'b1 || retire_ready[c] !== 1'b1 || hint_ready[c] !== 1'b1)
          first_ready_low = 1'b1;
      end
      if (snoop_ready !== 1'b1) first_ready_low = 1'b1;
      first_snoop     = snoop_req.valid && snoop_ready;
      first_apb       = apb_req.psel;
      first_axi_ready = axi_req.b_ready === 1'b1 && axi_req.r_ready === 1'b1;
      first_llc_valid = 1'b1;
      for (int p = 0; p < NumLlcPorts; p++) begin
        if (llc_rsp[p].valid !== 1'b1) first_llc_valid = 1'b0;
      end
      if (stray_at_first_ready) begin
        llc_strays += NumLlcPorts;
        stray_at_first_ready <= 1'b0;
      end
    end
  end
end

// ==========================================================================
// Helpers
// ==========================================================================

// Traffic on the cores marked in traffic_core until traffic_on clears
bit traffic_on;
bit traffic_core        [MaxCores];
bit traffic_lookup_only;

task automatic maint_traffic(input int unsigned leaves, input int unsigned snoop_pct);
  while (traffic_on) begin
    for (int c = 0; c < NumCores; c++) begin
      if (traffic_core[c] && core_q[c].size() < 8) begin
        int unsigned first = core_q[c].size();
        gen_mixed(c, leaves, 1'b0);
        if (traffic_lookup_only) begin
          for (int i = first; i < core_q[c].size(); i++) begin
            if (core_q[c][i].kind == OpAccess || core_q[c][i].kind == OpAccessFast)
              core_q[c][i].kind = OpLookup;
          end
        end
      end
    end
    if (chance(snoop_pct)) random_coherence(leaves);
    @(posedge clk);
  end
endtask

task automatic traffic_stop();
  traffic_on = 1'b0;
  @(posedge clk);
  for (int c = 0; c < NumCores; c++) core_q[c].delete();
endtask

task automatic wait_core_idle(input int core, input int unsigned limit);
  int unsigned waited = 0;
  while (core_q[core].size() != 0 || core_busy[core] != 0) begin
    @(posedge clk);
    waited++;
    if (waited > limit) begin
      tb_error($sformatf("core %0d not idle after %0d cycles", core, limit));
      break;
    end
  end
endtask

// No retire left in any core's commit queue
task automatic wait_retires_done(input int unsigned limit);
  int unsigned waited = 0;
  bit          pending;
  do begin
    pending = 1'b0;
    for (int c = 0; c < NumCores; c++) begin
      if (retire_req[c].valid) pending = 1'b1;
      foreach (commits[c][i]) if (commits[c][i].retire) pending = 1'b1;
    end
    if (pending) @(posedge clk);
    waited++;
  end while (pending && waited < limit);
  if (pending) tb_error($sformatf("retires still pending after %0d cycles", limit));
endtask

function automatic line_addr_t line_in_set(int unsigned family, int unsigned set,
                                           int unsigned minor);
  int unsigned sets = Cfg.IndexEntries / IndexWays;
  line_addr_t  line = mix_line(family, $urandom, minor);
  hash_t       hash = line_hash(line);
  line = line ^ line_addr_t'((int'(hash) ^ set) & (sets - 1));
  if ((int'(line_hash(line)) & (sets - 1)) != set)
    tb_error($sformatf("line %h does not fall in set %0d", line, set));
  return line;
endfunction

function automatic phys_addr_t bucket_addr(line_addr_t line);
  int unsigned buckets = 1 << sh_table_log2;
  return sh_table_base + phys_addr_t'((int'(line_hash(line)) & (buckets - 1)) * 256);
endfunction

function automatic bit flush_matches(int unsigned op, asid_t arg_asid, vmid_t arg_vmid, asid_t asid,
                                     vmid_t vmid);
  case (op)
    OpFlushAsid: return asid == arg_asid;
    OpFlushVmid: return vmid == arg_vmid;
    OpFlushBoth: return asid == arg_asid && vmid == arg_vmid;
    default:     return 1'b0;
  endcase
endfunction

function automatic bit table_holds(line_addr_t line);
  beat_addr_t first = beat_addr_t'(bucket_addr(line) >> 5);
  for (int w = 0; w < IndexWays; w++) begin
    idx_mem_entry_t entry;
    entry = idx_mem_entry_t'(axi_read_beat(first + beat_addr_t'(w)));
    if (entry.valid && entry.addr == line) return 1'b1;
  end
  return 1'b0;
endfunction

// Valid in-memory entries that a flush should have removed
function automatic int unsigned table_matching(int unsigned op, asid_t arg_asid, vmid_t arg_vmid);
  int unsigned beats = (1 << sh_table_log2) * IndexWays;
  int unsigned found = 0;
  for (int unsigned i = 0; i < beats; i++) begin
    idx_mem_entry_t entry;
    entry = idx_mem_entry_t'(axi_read_beat(beat_addr_t'((sh_table_base >> 5) + i)));
    if (entry.valid && flush_matches(op, arg_asid, arg_vmid, entry.asid, entry.vmid)) found++;
  end
  return found;
endfunction

function automatic bit requested_since(int core, line_addr_t line, longint unsigned since);
  key_t key = make_key(core, line);
  return maint_requested.exists(key) && maint_requested[key] >= since;
endfunction

task automatic flush_command(input int unsigned op, input asid_t asid, input vmid_t vmid);
  reg_write(RegMaintArg, {vmid, asid});
  reg_write(RegMaintCmd, 32'(op));
  // A request already selected when the command is taken may still leave in the next two cycles
  forbid_from = cycle + 2;
  tb_info($sformatf("flush op %0d asid %h vmid %h started", op, asid, vmid));
endtask

// ==========================================================================
// Flush stimulus
// ==========================================================================

// Four classes of ASID and VMID, each recorded by its own core:
//   table chain  head evicted to the in-memory table by same-set fillers
//   chip chain   head held on chip
localparam int unsigned FlushClasses = 4;
localparam int unsigned TableChain = 12;
localparam int unsigned Fillers = 10;
localparam int unsigned ChipChain = 60;

asid_t      class_asid  [FlushClasses];
vmid_t      class_vmid  [FlushClasses];
bit         class_match [FlushClasses];
line_addr_t table_chain [FlushClasses] [$];
line_addr_t filler_lines[FlushClasses] [$];
line_addr_t chip_chain  [FlushClasses] [$];

function automatic int recorder_of(int k);
  return k;
endfunction

function automatic int walker_of(int k);
  return (k + 2) % FlushClasses;
endfunction

function automatic int prober_of(int k);
  return (k + 3) % FlushClasses;
endfunction

task automatic flush_setup(input int unsigned op, input asid_t arg_asid, input vmid_t arg_vmid);
  int unsigned sets = Cfg.IndexEntries / IndexWays;
  int unsigned chosen                              [FlushClasses];
  if (NumCores < FlushClasses) tb_error("flush tests need four cores");
  init_block(2'd1, 10, 0, 8, 0);
  forbid_line.delete();
  forbid_from = 64'hFFFF_FFFF_FFFF_FFFF;
  forbid_seen = 0;
  maint_requested.delete();

  // Class lines, table heads in distinct sets
  for (int k = 0; k < FlushClasses; k++) begin
    bit taken;
    class_asid[k]  = (k % 2 == 0) ? 16'h0007 : 16'h0008;
    class_vmid[k]  = (k < 2) ? 16'h0004 : 16'h0005;
    class_match[k] = flush_matches(op, arg_asid, arg_vmid, class_asid[k], class_vmid[k]);
    do begin
      chosen[k] = $urandom % sets;
      taken     = 1'b0;
      for (int j = 0; j < k; j++) if (chosen[j] == chosen[k]) taken = 1'b1;
    end while (taken);
    table_chain[k].delete();
    filler_lines[k].delete();
    chip_chain[k].delete();
    table_chain[k].push_back(line_in_set(12, chosen[k], 0));
    for (int i = 1; i < TableChain; i++) table_chain[k].push_back(mix_line(12, $urandom, i));
    for (int i = 0; i < Fillers; i++) filler_lines[k].push_back(line_in_set(13, chosen[k], i));
    for (int i = 0; i < ChipChain; i++) chip_chain[k].push_back(mix_line(14, $urandom, i));
  end

  // Recording, fillers paced so every victim write-back finds a miss entry
  for (int k = 0; k < FlushClasses; k++) begin
    int core = recorder_of(k);
    foreach (table_chain[k][i])
    push_op(core, OpAccessFast, table_chain[k][i], class_asid[k], class_vmid[k], 1'b0, 2);
    foreach (filler_lines[k][i])
    push_op(core, OpAccessFast, filler_lines[k][i], class_asid[k], class_vmid[k], 1'b0, 60);
    foreach (chip_chain[k][i])
    push_op(core, OpAccessFast, chip_chain[k][i], class_asid[k], class_vmid[k], 1'b0, 2);
  end
  wait_idle(40_000);
  wait_cycles(300);

  // Every table head must sit in its in-memory bucket before the flush
  for (int k = 0; k < FlushClasses; k++) begin
    if (!table_holds(table_chain[k][0]))
      tb_error($sformatf(
               "class %0d head %h not in the in-memory table before the flush", k, table_chain[k][0]
               ));
    if (class_match[k]) begin
      foreach (table_chain[k][i]) forbid_line[table_chain[k][i]] = 1'b1;
      foreach (filler_lines[k][i]) forbid_line[filler_lines[k][i]] = 1'b1;
      foreach (chip_chain[k][i]) forbid_line[chip_chain[k][i]] = 1'b1;
    end
  end
endtask

// After the flush: matching heads start nothing, the others start from chip and table
task automatic flush_probe(input int unsigned op, input asid_t arg_asid, input vmid_t arg_vmid);
  int unsigned left;
  left = table_matching(op, arg_asid, arg_vmid);
  if (left != 0) tb_error($sformatf("%0d matching entries left in the in-memory table", left));
  else tb_info("no matching entry left in the in-memory table");

  for (int k = 0; k < FlushClasses; k++) begin
    int                     core = prober_of(k);
    logic            [31:0] started_before;
    logic            [31:0] started_after;
    longint unsigned        probe_cycle;
    core_counter(core, CntStarted, started_before);
    probe_cycle = cycle;
    push_op(core, OpLookup, table_chain[k][0], class_asid[k], class_vmid[k], 1'b0, 0);
    wait_cycles(600);
    push_op(core, OpLookup, chip_chain[k][0], class_asid[k], class_vmid[k], 1'b0, 0);
    wait_cycles(400);
    wait_idle(20_000);
    core_counter(core, CntStarted, started_after);
    if (class_match[k]) begin
      if (started_after != started_before)
        tb_error(
            $sformatf(
            "class %0d: %0d streams started on flushed heads", k, started_after - started_before));
    end else begin
      if (!requested_since(core, table_chain[k][1], probe_cycle))
        tb_error(
            $sformatf(
            "class %0d: head %h from the in-memory table started no stream", k, table_chain[k][0]));
      if (!requested_since(core, chip_chain[k][1], probe_cycle))
        tb_error($sformatf("class %0d: on-chip head %h started no stream", k, chip_chain[k][0]));
    end
  end
endtask

// ==========================================================================
// Flush tests
// ==========================================================================

// Flush while every class has a stream running, then probe every class
task automatic test_flush_active(input int unsigned op, input asid_t arg_asid,
                                 input vmid_t arg_vmid);
  longint unsigned hits_start   [FlushClasses];
  longint unsigned lookups_start[FlushClasses];
  longint unsigned lookups_base;
  int unsigned     waited = 0;
  flush_setup(op, arg_asid, arg_vmid);

  // Slow dependent walks of the chip chains
  lookups_base = u_score.lookups_per_core[walker_of(0)];
  for (int k = 0; k < FlushClasses; k++) begin
    foreach (chip_chain[k][i])
    push_op(walker_of(k), OpLookup, chip_chain[k][i], class_asid[k], class_vmid[k], 1'b1, 20);
  end
  while (u_score.lookups_per_core[walker_of(
      0
  )] < lookups_base + 15 && waited < 20_000) begin
    @(posedge clk);
    waited++;
  end
  for (int k = 0; k < FlushClasses; k++) begin
    hits_start[k]    = u_score.hits_per_core[walker_of(k)];
    lookups_start[k] = u_score.lookups_per_core[walker_of(k)];
  end

  // Flush, and bucket fills of matching heads requested while it runs
  flush_command(op, arg_asid, arg_vmid);
  for (int k = 0; k < FlushClasses; k++) begin
    if (class_match[k])
      push_op(prober_of(k), OpLookup, table_chain[k][0], class_asid[k], class_vmid[k], 1'b0, 0);
  end
  wait_maint_done(200_000);
  wait_idle(60_000);
  wait_cycles(200);

  // Streams of other classes kept prefetching through the flush
  for (int k = 0; k < FlushClasses; k++) begin
    longint unsigned hits = u_score.hits_per_core[walker_of(k)] - hits_start[k];
    longint unsigned lookups = u_score.lookups_per_core[walker_of(k)] - lookups_start[k];
    tb_info($sformatf(
            "class %0d (asid %h vmid %h, %s): %0d of %0d lookups after the flush hit",
            k,
            class_asid[k],
            class_vmid[k],
            class_match[k] ? "flushed" : "kept",
            hits,
            lookups
            ));
    if (lookups < 20) tb_error($sformatf("class %0d walk ended before the flush", k));
    if (!class_match[k] && hits * 2 < lookups)
      tb_error($sformatf("class %0d stream stopped prefetching during the flush", k));
  end
  flush_probe(op, arg_asid, arg_vmid);
  check_history_rings();
endtask

// Flush that meets a bucket fill of a matching head in flight
task automatic test_flush_fill();
  int unsigned            waited = 0;
  phys_addr_t             bucket;
  longint unsigned        ar_cycle;
  logic            [31:0] started_before[FlushClasses];
  logic            [31:0] started_after;
  flush_setup(OpFlushAsid, 16'h0007, 16'h0000);
  for (int k = 0; k < FlushClasses; k++) core_counter(prober_of(k), CntStarted, started_before[k]);

  // Fill of class 0 in flight for 200 cycles
  axi_r_lat_min = 200;
  axi_r_lat_max = 200;
  bucket        = bucket_addr(table_chain[0][0]);
  maint_ar_seen.delete();
  push_op(prober_of(0), OpLookup, table_chain[0][0], class_asid[0], class_vmid[0], 1'b0, 0);
  while (!maint_ar_seen.exists(
      bucket
  ) && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  axi_r_lat_min = 4;
  axi_r_lat_max = 40;
  if (!maint_ar_seen.exists(bucket)) begin
    tb_error($sformatf("no bucket fill of %h requested for the class 0 head", bucket));
    return;
  end
  ar_cycle = maint_ar_seen[bucket];
  flush_command(OpFlushAsid, 16'h0007, 16'h0000);
  if (cycle > ar_cycle + 150) tb_error("the bucket fill landed before the flush started");
  else tb_info($sformatf("flush started %0d cycles after the fill request", cycle - ar_cycle));

  // Fills requested while the flush runs, of a matching and of a kept head
  // The kept head goes through the prober of class 3, so class 1's own probe later finds its
  // successors neither held nor filtered
  push_op(prober_of(2), OpLookup, table_chain[2][0], class_asid[2], class_vmid[2], 1'b0, 0);
  push_op(prober_of(3), OpLookup, table_chain[1][0], class_asid[1], class_vmid[1], 1'b0, 0);
  wait_maint_done(200_000);
  wait_cycles(400);
  wait_idle(20_000);
  for (int k = 0; k < FlushClasses; k += 2) begin
    core_counter(prober_of(k), CntStarted, started_after);
    if (started_after != started_before[k])
      tb_error($sformatf("class %0d: a stream started from a fill that met the flush", k));
  end

  // The filled head must not have been installed on chip either
  push_op(prober_of(1), OpLookup, table_chain[0][0], class_asid[0], class_vmid[0], 1'b0, 0);
  wait_cycles(600);
  flush_probe(OpFlushAsid, 16'h0007, 16'h0000);
  check_history_rings();
endtask

// ==========================================================================
// Drain, ring resize and re-enable under traffic
// ==========================================================================

// Stored successors may issue from a pre-resize pointer, nothing after them
task automatic stale_probe(input int core, input line_addr_t chain[$], input asid_t asid,
                           input vmid_t vmid);
  logic            [31:0] killed_before;
  logic            [31:0] killed_after;
  longint unsigned        probe_cycle;
  core_counter(core, CntKilled, killed_before);
  u_score.watch_core = core;
  u_score.watch_allowed.delete();
  u_score.watch_allowed[chain[1]] = 1'b1;
  u_score.watch_allowed[chain[2]] = 1'b1;
  probe_cycle                     = cycle;
  push_op(core, OpLookup, chain[0], asid, vmid, 1'b0, 0);
  wait_cycles(500);
  u_score.watch_core = -1;
  core_counter(core, CntKilled, killed_after);
  if (!requested_since(core, chain[1], probe_cycle))
    tb_error($sformatf("core %0d trigger on %h did not hit the index", core, chain[0]));
  if (killed_after == killed_before)
    tb_error($sformatf("core %0d stream on a pre-resize pointer was not killed", core));
endtask

task automatic replay_check(input int core, input line_addr_t chain[$], input asid_t asid,
                            input vmid_t vmid);
  longint unsigned hits_before = u_score.hits_per_core[core];
  longint unsigned hits;
  foreach (chain[i]) push_op(core, OpLookup, chain[i], asid, vmid, 1'b1, 20);
  wait_core_idle(core, 40_000);
  hits = u_score.hits_per_core[core] - hits_before;
  tb_info($sformatf("core %0d replay after re-enable: %0d of %0d hits", core, hits, chain.size()));
  if (hits * 2 < chain.size())
    tb_error($sformatf(
             "core %0d replay of a chain recorded after re-enable hit %0d of %0d",
             core,
             hits,
             chain.size()
             ));
endtask

task automatic test_drain_resize();
  line_addr_t        old_chain                                            [2][$];
  line_addr_t        new_chain_lines                                      [2][$];
  logic       [31:0] value;
  counters_t         snap;
  phys_addr_t        moved_base = RingRegion + RingStride + 46'h0010_0000;
  set_backpressure();
  llc_credit_pct = 60;
  init_block(2'd1, 6, 0, 8, 0);

  // Background traffic on every core but 0 and 1
  for (int c = 0; c < MaxCores; c++) traffic_core[c] = (c >= 2 && c < NumCores);
  traffic_lookup_only = 1'b0;
  traffic_on          = 1'b1;
  fork
    maint_traffic(256, 5);
  join_none

  // Chains recorded under the old rings
  for (int c = 0; c < 2; c++) begin
    new_chain(old_chain[c], 30);
    foreach (old_chain[c][i]) push_op(c, OpAccessFast, old_chain[c][i], 16'hA, 16'hA, 1'b0, 2);
  end
  for (int c = 0; c < 2; c++) wait_core_idle(c, 20_000);
  wait_cycles(50);

  // Drain both cores, one command each
  for (int c = 0; c < 2; c++) begin
    reg_write(RegMaintCmd, 32'(OpDrain) | (32'(c) << 8));
    wait_maint_done(40_000);
    reg_read(core_reg(c, CoreStatus), value);
    if (!value[16]) tb_error($sformatf("CORE_STATUS.drained of core %0d clear after its drain", c));
  end
  reg_read(RegMaintStatus, value);
  if (value[17:16] != 2'b11) tb_error($sformatf("MAINT_STATUS.drained %h after two drains", value));

  // Retires of a drained core are not recorded
  for (int i = 0; i < 10; i++) push_op(0, OpAccessFast, fresh_line(), 16'hA, 16'hA, 1'b0, 3);
  wait_core_idle(0, 5000);
  wait_cycles(50);

  // Core 0 keeps its base with a larger ring, core 1 moves
  reg_write(core_reg(0, CoreRingSize), 32'd10);
  reg_write(core_reg(1, CoreRingBaseLo), moved_base[31:0]);
  reg_write(core_reg(1, CoreRingBaseHi), 32'(moved_base[45:32]));
  reg_write(core_reg(1, CoreRingSize), 32'd8);
  for (int c = 0; c < 2; c++) begin
    reg_read(core_reg(c, CoreStatus), value);
    if (!value[16]) tb_error($sformatf("core %0d left drained state on a ring register write", c));
  end
  for (int c = 0; c < 2; c++) begin
    reg_write(core_reg(c, CoreCtrl), 32'h1 | (32'h1 << 4) | (32'h1 << 8));
    reg_read(core_reg(c, CoreStatus), value);
    if (value[16]) tb_error($sformatf("core %0d still drained after re-enable", c));
  end

  // Pointers from before the resize are stale
  stale_probe(1, old_chain[0], 16'hA, 16'hA);
  stale_probe(0, old_chain[1], 16'hA, 16'hA);

  // New recording on the new rings streams again
  for (int c = 0; c < 2; c++) begin
    new_chain(new_chain_lines[c], 30);
    foreach (new_chain_lines[c][i])
    push_op(c, OpAccessFast, new_chain_lines[c][i], 16'hB, 16'hB, 1'b0, 2);
  end
  for (int c = 0; c < 2; c++) wait_core_idle(c, 20_000);
  wait_cycles(100);
  replay_check(1, new_chain_lines[0], 16'hB, 16'hB);
  replay_check(0, new_chain_lines[1], 16'hB, 16'hB);

  traffic_stop();
  wait_idle(40_000);
  wait_cycles(500);
  read_counters(snap);
  print_counters(snap);
  check_counters(snap, 1'b1);
  for (int c = 2; c < NumCores; c++) begin
    if (snap[c][cnt_index(CntRecords)] == 0) tb_error($sformatf("core %0d recorded nothing", c));
  end
  check_history_rings();
  u_score.check_table(NumCores);
endtask

// ==========================================================================
// Invalidate-all under traffic
// ==========================================================================

// Section 8 of the interface specification lets an LLC request be valid in cycle w+1, where w is
// the cycle the MAINT_CMD write completes, and none from w+2 until the command completes. Every
// lookup handshaked from w+1 on misses. Nothing is recorded before the check ends.
longint unsigned inv_quiet_from = 64'hFFFF_FFFF_FFFF_FFFF;
longint unsigned inv_quiet_until = 64'hFFFF_FFFF_FFFF_FFFF;
longint unsigned inv_hits_from = 64'hFFFF_FFFF_FFFF_FFFF;

always @(posedge clk) begin
  if (rst_ni && cycle >= inv_quiet_from && cycle < inv_quiet_until) begin
    for (int p = 0; p < NumLlcPorts; p++) begin
      if (llc_req[p].valid === 1'b1)
        tb_error($sformatf(
                 "core %0d prefetch of %h in cycle %0d, %0d cycles after the invalidate-all write",
                 llc_req[p].core,
                 llc_req[p].addr,
                 cycle,
                 cycle - inv_write_cycle
                 ));
    end
  end

  // Answers come two cycles after the lookup handshake
  if (rst_ni && cycle + 2 >= inv_hits_from && cycle < inv_quiet_until + 2) begin
    for (int c = 0; c < NumCores; c++) begin
      if (lookup_rsp[c].valid === 1'b1 && lookup_rsp[c].hit === 1'b1) begin
        if (cycle >= inv_hits_from + 2) begin
          tb_error($sformatf(
                   "core %0d lookup at cycle %0d hit a line from before the invalidate-all of cycle %0d",
                   c,
                   cycle - 2,
                   inv_write_cycle
                   ));
        end else begin
          tb_info($sformatf(
                  "core %0d lookup at cycle %0d, %0d cycles after the command, hit",
                  c,
                  cycle - 2,
                  cycle - 2 - inv_write_cycle
                  ));
        end
      end
    end
  end
end

// Ownership requests and snoops on chain lines while the replays run
bit inv_snoops_on;

task automatic inv_snoops(input line_addr_t lines[$], input int unsigned percent);
  while (inv_snoops_on) begin
    if (chance(percent)) begin
      line_addr_t line = lines[$urandom%lines.size()];
      if (chance(50)) home_write(line, data_random(), '0);
      else home_snoop(line, core_mask_t'($urandom));
    end
    @(posedge clk);
  end
endtask

// Dependent lookups of another core's chain, with retired misses of fresh lines between them
task automatic inv_replay(input int core, input line_addr_t chain[$], input asid_t asid,
                          input vmid_t vmid, input bit with_retires);
  foreach (chain[i]) begin
    push_op(core, OpLookup, chain[i], asid, vmid, 1'b1, 8);
    if (with_retires) push_op(core, OpRetire, mix_line(16, $urandom, i), asid, vmid, 1'b0, 0);
  end
endtask

localparam int unsigned InvChainLength = 60;

task automatic test_invall_traffic();
  line_addr_t             chains             [   MaxCores] [$];
  line_addr_t             all_lines          [          $];
  line_addr_t             after              [   MaxCores] [$];
  key_t                   stale_keys         [          $];
  longint unsigned        lookups_start      [   MaxCores];
  longint unsigned        hits_start;
  longint unsigned        replay_lookups;
  longint unsigned        stale_hits;
  int unsigned            writes_at_command;
  int unsigned            flights_at_command;
  int unsigned            waited = 0;
  bit                     running;
  counters_t              snap;
  logic            [31:0] status;
  set_backpressure();
  llc_poison_pct = 0;
  axi_b_lat_min  = 150;
  axi_b_lat_max  = 300;
  init_block(2'd1, 8, 0, 8, 0);

  // One chain recorded on every core
  for (int c = 0; c < NumCores; c++) begin
    new_chain(chains[c], InvChainLength);
    foreach (chains[c][i]) begin
      all_lines.push_back(chains[c][i]);
      push_op(c, OpAccessFast, chains[c][i], asid_t'(16'h20 + c), 16'h3, 1'b0, 2);
    end
  end
  wait_idle(40_000);
  wait_cycles(100);

  // Replays of each chain on the next core, recording fresh lines meanwhile
  for (int c = 0; c < NumCores; c++) begin
    int source = (c + NumCores - 1) % NumCores;
    lookups_start[c] = u_score.lookups_per_core[c];
    inv_replay(c, chains[source], asid_t'(16'h20 + source), 16'h3, 1'b1);
  end
  hits_start    = stat_hits;
  inv_snoops_on = 1'b1;
  fork
    inv_snoops(all_lines, 3);
  join_none

  // Command once every replay is a third through and streams have lines in flight
  do begin
    @(posedge clk);
    waited++;
    running = flights.size() != 0 && u_axi_check.writes_outstanding() != 0;
    for (int c = 0; c < NumCores; c++) begin
      if (u_score.lookups_per_core[c] < lookups_start[c] + InvChainLength / 3) running = 1'b0;
    end
  end while (!running && waited < 20_000);
  if (!running) tb_error("replays never reached the command point with fills and writes pending");

  // Snoops and retires stop, lookups go on through the command
  // The buffer's lines are freed at some point during the command, which the reference model
  // cannot place, so no snoop is sent between the command and its completion.
  inv_snoops_on = 1'b0;
  waited        = 0;
  while (snoop_q.size() != 0 && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  for (int c = 0; c < NumCores; c++) begin
    for (int i = core_q[c].size() - 1; i >= 0; i--) begin
      if (core_q[c][i].kind == OpRetire) core_q[c].delete(i);
    end
  end
  wait_retires_done(5000);
  foreach (held[key]) stale_keys.push_back(key);
  foreach (flights[id]) begin
    if (flights[id].alive) stale_keys.push_back(make_key(flights[id].core, flights[id].addr));
  end
  replay_lookups = 0;
  for (int c = 0; c < NumCores; c++)
    replay_lookups += u_score.lookups_per_core[c] - lookups_start[c];
  tb_info($sformatf(
          "%0d of %0d replay lookups hit before the command", stat_hits - hits_start, replay_lookups
          ));
  if (stat_hits == hits_start) tb_error("no replay lookup hit before the command");

  // The reference model ends buffer lines and fills after cycles w and w+1, before the write
  // returns
  writes_at_command  = u_axi_check.writes_outstanding();
  flights_at_command = flights.size();
  reg_write(RegMaintCmd, 32'(OpInvAll));
  inv_quiet_from = inv_write_cycle + 2;
  inv_hits_from  = inv_write_cycle + 1;
  tb_info($sformatf(
          "invalidate-all at cycle %0d with %0d fills in flight, %0d metadata writes outstanding and %0d lines held or pending",
          inv_write_cycle,
          flights_at_command,
          writes_at_command,
          stale_keys.size()
          ));
  if (flights_at_command == 0) tb_error("no fill in flight at the invalidate-all");
  if (writes_at_command == 0) tb_error("no metadata write outstanding at the invalidate-all");
  axi_b_lat_min = 2;
  axi_b_lat_max = 120;
  wait_maint_done(200_000);
  model_inv_all_done();
  reg_read(RegMaintStatus, status);
  if (!status[StInitDone]) tb_error("MAINT_STATUS.init_done clear after invalidate-all");
  tb_info($sformatf("invalidate-all done at cycle %0d", cycle));
  inv_snoops_on = 1'b1;
  fork
    inv_snoops(all_lines, 3);
  join_none

  // Nothing was recorded since, so the whole table must read zero
  check_table_zero();

  // Replays run out without streams, then every line held or pending at the command misses
  wait_idle(60_000);
  inv_snoops_on = 1'b0;
  wait_cycles(2);
  wait_idle(5000);
  hits_start = stat_hits;
  foreach (stale_keys[i])
    push_op(key_core(stale_keys[i]), OpLookup, stale_keys[i][LineAddrWidth-1:0], 16'h20, 16'h3,
            1'b0, 2);
  wait_idle(20_000);
  wait_cycles(20);
  stale_hits = stat_hits - hits_start;
  tb_info($sformatf(
          "%0d lines held or pending at the command looked up again, %0d hits",
          stale_keys.size(),
          stale_hits
          ));
  if (stale_hits != 0)
    tb_error($sformatf("%0d lookups hit lines from before the invalidate-all", stale_hits));
  inv_quiet_until = cycle;

  // Recording and streams again
  for (int c = 0; c < NumCores; c++) begin
    new_chain(after[c], 30);
    foreach (after[c][i]) push_op(c, OpAccessFast, after[c][i], 16'h30, 16'h3, 1'b0, 2);
  end
  wait_idle(40_000);
  wait_cycles(100);
  for (int c = 0; c < NumCores; c++) replay_check(c, after[(c+NumCores-1)%NumCores], 16'h30, 16'h3);

  wait_idle(40_000);
  wait_cycles(500);
  read_counters(snap);
  print_counters(snap);
  check_counters(snap, 1'b1);
  check_history_rings();
  u_score.check_table(NumCores);
endtask

// ==========================================================================
// Reset with an access on every input port in the first ready cycle
// ==========================================================================

// Even cores present a lookup and a retire, odd cores a hint and a lookup, or the reverse
task automatic reset_all_ports(input bit swap);
  logic [31:0] id_value;
  logic [31:0] strays;
  bit          slverr;
  bit          apb_done = 1'b0;
  traffic_stop();
  rst_ni <= 1'b0;
  snoop_q.delete();
  wait_cycles(3);
  stray_rsp.id         = 7'h2A;
  stray_rsp.data       = data_random();
  stray_at_first_ready = 1'b1;
  for (int c = 0; c < NumCores; c++) begin
    if ((c % 2 == 0) != swap) begin
      push_op(c, OpAccessFast, mix_line(15, $urandom, c), 16'h10, 16'h2, 1'b0, 0);
    end else begin
      push_op(c, OpHintBegin, '0, 16'h10, 16'h2, 1'b0, 0);
      push_op(c, OpLookup, mix_line(15, $urandom, c), 16'h10, 16'h2, 1'b0, 0);
    end
  end
  home_snoop(mix_line(15, $urandom, 99), '1);
  first_armed        = 1'b1;
  first_seen         = 1'b0;
  first_pready_early = 1'b0;
  first_apb_setup    = -1;
  first_apb_done     = -1;
  rst_ni <= 1'b1;

  // An APB read with its setup phase in the first cycle that allows one completes in the
  // first cycle that pready may be high, and no earlier
  fork
    begin
      wait (release_cycle == FirstApbSetupCycle - 1);
      apb_access(RegId, 1'b0, '0, id_value, slverr);
      apb_done = 1'b1;
    end
  join_none
  wait_cycles(20);
  if (!apb_done) tb_error("APB read after reset release never completed");
  else if (slverr || id_value != IdValue)
    tb_error($sformatf("APB read after reset release: pslverr %0d data %h", slverr, id_value));
  if (first_apb_setup != int'(FirstApbSetupCycle))
    tb_error($sformatf(
             "case not reached: APB setup phase in cycle %0d after release, expected %0d",
             first_apb_setup,
             FirstApbSetupCycle
             ));
  else if (first_apb_done != int'(FirstApbCycle))
    tb_error($sformatf(
             "APB read with its setup in cycle %0d completed in cycle %0d, expected %0d",
             first_apb_setup,
             first_apb_done,
             FirstApbCycle
             ));

  if (!first_seen) begin
    tb_error("no ready cycle after reset release");
    return;
  end
  if (first_pready_early) tb_error("APB pready high before the first accepting cycle");
  if (first_ready_low) tb_error("a core or snoop ready low in the first accepting cycle");
  if (!first_snoop) tb_error("snoop not accepted in the first ready cycle");
  if (!first_apb) tb_error("APB access not active in the first ready cycle");
  if (!first_axi_ready) tb_error("AXI b_ready or r_ready low in the first ready cycle");
  if (!first_llc_valid) tb_error("no stray LLC response presented in the first ready cycle");

  // The stray responses of the first ready cycle are taken and counted
  reg_read(RegStrayOrError, strays);
  if (strays != NumLlcPorts)
    tb_error($sformatf("STRAY_OR_ERROR %0d after a stray response on each LLC port in the first ready cycle",
                       strays));
  for (int c = 0; c < NumCores; c++) begin
    bit hinted = (c % 2 == 0) == swap;
    if (!first_lookup[c])
      tb_error($sformatf("core %0d lookup not accepted in the first ready cycle", c));
    if (!hinted && !first_retire[c])
      tb_error($sformatf("core %0d retire not accepted in the first ready cycle", c));
    if (hinted && !first_hint[c])
      tb_error($sformatf("core %0d hint not accepted in the first ready cycle", c));
  end
  wait_idle(2000);
endtask

// The hint taken in the first cycle decides which retires are recorded
task automatic hint_check(input bit swap);
  counters_t snap;
  init_block(2'd2, 8, 1, 8, 4);
  for (int c = 0; c < NumCores; c++) push_op(c, OpRetire, fresh_line(), 16'h10, 16'h2, 1'b0, 0);
  wait_idle(4000);
  wait_cycles(50);
  read_counters(snap);
  check_counters(snap, 1'b1);
  for (int c = 0; c < NumCores; c++) begin
    bit hinted = (c % 2 == 0) == swap;
    if (snap[c][cnt_index(
            CntRecords
        )] != (hinted ? 1 : 0) || snap[c][cnt_index(
            CntGated
        )] != (hinted ? 0 : 1))
      tb_error($sformatf(
               "core %0d: %0d records and %0d gated after a %s in the first cycle",
               c,
               snap[c][cnt_index(
                   CntRecords
               )],
               snap[c][cnt_index(
                   CntGated
               )],
               hinted ? "begin hint" : "retire"
               ));
  end
endtask

task automatic test_reset_ports();
  set_backpressure();
  llc_credit_pct = 60;
  for (int c = 0; c < MaxCores; c++) traffic_core[c] = (c < NumCores);
  traffic_lookup_only = 1'b0;
  for (int round = 0; round < 2; round++) begin
    init_block(2'd1, 8, 1, 8, 4);
    traffic_on = 1'b1;
    fork
      maint_traffic(256, 20);
    join_none
    wait_cycles(1000 + $urandom % 500);
    tb_info($sformatf(
            "reset with %0d fills in flight, %0d AXI writes and %0d reads outstanding",
            flights.size(),
            u_axi_check.writes_outstanding(),
            u_axi_check.reads_outstanding()
            ));
    reset_all_ports(round == 1);
    hint_check(round == 1);
  end
  check_history_rings();
endtask
