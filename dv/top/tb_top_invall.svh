// ============================================================================
// tb_top_invall.svh : Invalidate-all against lookups and records
// ============================================================================

// ==========================================================================
// Port monitor around the command
// ==========================================================================

typedef struct {
  longint unsigned cycle;
  line_addr_t      addr;
  bit              answered;
  bit              hit;
} invw_lookup_t;

typedef struct {
  longint unsigned cycle;
  int unsigned     core;
  line_addr_t      addr;
} invw_request_t;

typedef struct {
  phys_addr_t  addr;
  int unsigned beat;
} invw_burst_t;

typedef struct {
  longint unsigned cycle;
  phys_addr_t      addr;
} invw_read_t;

typedef struct {
  longint unsigned cycle;
  idx_mem_entry_t  entry;
} invw_table_write_t;

bit              invw_on;
longint unsigned invw_apb_cycle;
longint unsigned invw_irq_cycle;
invw_lookup_t    invw_lookups      [MaxCores]    [$];
longint unsigned invw_retires      [MaxCores]    [$];
invw_request_t   invw_requests     [         $];
invw_burst_t     invw_bursts       [         $];
int unsigned     invw_line_writes  [phys_addr_t];
axi_data_t       invw_line_low     [phys_addr_t];
logic [511:0]    invw_line_data    [phys_addr_t] [$];
invw_read_t      invw_ring_reads   [         $];
invw_table_write_t invw_table_writes [       $];

always @(posedge clk) begin
  if (rst_ni && invw_on) begin
    if (apb_req.psel && apb_req.penable && apb_req.pwrite && apb_rsp.pready === 1'b1)
      invw_apb_cycle = cycle;
    if (irq === 1'b1 && invw_irq_cycle == 0) invw_irq_cycle = cycle;

    // Lookups and their answers two cycles later
    for (int c = 0; c < NumCores; c++) begin
      if (lookup_rsp[c].valid === 1'b1) begin
        foreach (invw_lookups[c][i]) begin
          if (invw_lookups[c][i].cycle + 2 == cycle) begin
            invw_lookups[c][i].answered = 1'b1;
            invw_lookups[c][i].hit      = lookup_rsp[c].hit === 1'b1;
          end
        end
      end
      if (lookup_req[c].valid && lookup_ready[c]) begin
        invw_lookup_t entry;
        entry.cycle    = cycle;
        entry.addr     = lookup_req[c].addr;
        entry.answered = 1'b0;
        entry.hit      = 1'b0;
        invw_lookups[c].push_back(entry);
      end
      if (retire_req[c].valid && retire_ready[c]) invw_retires[c].push_back(cycle);
    end

    // LLC requests
    for (int p = 0; p < NumLlcPorts; p++) begin
      if (llc_req[p].valid === 1'b1) begin
        invw_request_t request;
        request.cycle = cycle;
        request.core  = int'(llc_req[p].core);
        request.addr  = llc_req[p].addr;
        invw_requests.push_back(request);
      end
    end

    // History reads
    if (axi_req.ar_valid && axi_rsp.ar_ready && phys_addr_t'(axi_req.ar.addr) >= RingRegion) begin
      invw_read_t read;
      read.cycle = cycle;
      read.addr  = phys_addr_t'(axi_req.ar.addr);
      invw_ring_reads.push_back(read);
    end

    // History line writes, counted on the first beat of each 64-byte line, and table writes
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      invw_burst_t burst;
      burst.addr = phys_addr_t'(axi_req.aw.addr);
      burst.beat = 0;
      invw_bursts.push_back(burst);
    end
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      if (invw_bursts.size() == 0) begin
        tb_error("W beat with no AW before it");
      end else begin
        phys_addr_t beat_addr;
        beat_addr = invw_bursts[0].addr + phys_addr_t'(invw_bursts[0].beat * 32);
        if (beat_addr >= RingRegion && beat_addr[5] == 1'b0) begin
          if (!invw_line_writes.exists(beat_addr)) invw_line_writes[beat_addr] = 0;
          invw_line_writes[beat_addr]++;
          invw_line_low[beat_addr] = axi_req.w.data;
        end
        if (beat_addr >= RingRegion && beat_addr[5] == 1'b1 &&
            invw_line_low.exists(beat_addr - 32))
          invw_line_data[beat_addr-32].push_back({axi_req.w.data, invw_line_low[beat_addr-32]});
        if (beat_addr >= sh_table_base &&
            beat_addr < sh_table_base + (phys_addr_t'(1) << (sh_table_log2 + 8))) begin
          invw_table_write_t write;
          write.cycle = cycle;
          write.entry = idx_mem_entry_t'(axi_req.w.data);
          invw_table_writes.push_back(write);
        end
        invw_bursts[0].beat++;
        if (axi_req.w.last) void'(invw_bursts.pop_front());
      end
    end
  end
end

task automatic invw_start();
  invw_irq_cycle = 0;
  invw_requests.delete();
  invw_line_writes.delete();
  invw_line_low.delete();
  invw_line_data.delete();
  invw_ring_reads.delete();
  invw_table_writes.delete();
  for (int c = 0; c < MaxCores; c++) begin
    invw_lookups[c].delete();
    invw_retires[c].delete();
  end
  // Bursts already open carry on, so the AW queue is kept only when nothing is outstanding
  if (u_axi_check.writes_outstanding() != 0) tb_error("monitor started with AXI writes open");
  invw_bursts.delete();
  invw_on = 1'b1;
endtask

// Cycles from a reg_write call to the completion of its write, and from a push_op call to the
// handshake of the operation, measured on core 0
task automatic invw_calibrate(input core_op_e kind, output int unsigned apb_delay,
                              output int unsigned push_delay);
  longint unsigned start;
  int unsigned     count_before;
  int unsigned     waited = 0;
  invw_start();
  @(posedge clk);
  start = cycle;
  reg_write(RegMaintArg, 32'h0);
  // The monitor takes the completion in the same time step, so it is read after the edge
  @(negedge clk);
  apb_delay = int'(invw_apb_cycle - start);
  wait_idle(2000);
  count_before = (kind == OpRetire) ? invw_retires[0].size() : invw_lookups[0].size();
  @(posedge clk);
  start = cycle;
  push_op(0, kind, fresh_line(), 16'h20, 16'h3, 1'b0, 0);
  while (((kind == OpRetire) ? invw_retires[0].size() : invw_lookups[0].size()) == count_before &&
         waited < 100) begin
    @(posedge clk);
    waited++;
  end
  if (kind == OpRetire) push_delay = int'(invw_retires[0][count_before] - start);
  else push_delay = int'(invw_lookups[0][count_before].cycle - start);
  wait_idle(2000);
  tb_info($sformatf("APB write completes %0d cycles after the call, a push is handshaked after %0d",
                    apb_delay, push_delay));
endtask

// A complete line of a partial group can wait 192 cycles in the write queue before its AW
task automatic invw_settle();
  wait_idle(5000);
  wait_cycles(250);
  wait_idle(5000);
endtask

// Starts the invalidate-all so that its write completes lead cycles after the first
// handshake of the operations pushed by push_burst
bit invw_push_now;

task automatic invw_command(input int unsigned apb_delay, input int unsigned push_delay,
                            input int unsigned lead);
  int offset = int'(apb_delay) - int'(lead) - int'(push_delay);
  invw_push_now = 1'b0;
  @(posedge clk);
  if (offset >= 0) begin
    fork
      begin
        repeat (offset) @(posedge clk);
        invw_push_now = 1'b1;
      end
    join_none
    reg_write(RegMaintCmd, 32'(OpInvAll));
  end else begin
    invw_push_now = 1'b1;
    repeat (-offset) @(posedge clk);
    reg_write(RegMaintCmd, 32'(OpInvAll));
  end
endtask

// Lookups of a core in the cycle range, and whether a cycle of it had none
function automatic int unsigned invw_lookups_in(int core, longint unsigned from,
                                                longint unsigned last, bit hits);
  int unsigned count = 0;
  foreach (invw_lookups[core][i]) begin
    if (invw_lookups[core][i].cycle >= from && invw_lookups[core][i].cycle <= last &&
        (!hits || invw_lookups[core][i].hit))
      count++;
  end
  return count;
endfunction

// ==========================================================================
// Lookups in the cycles around the command
// ==========================================================================

localparam int unsigned InvLookupChain = 40;
localparam int unsigned InvSlowFill    = 300;
localparam int unsigned InvHitRounds   = 4;
localparam int unsigned InvHitWait     = 40;
localparam int unsigned InvRecordGap   = NumCores / 4 + 1;

function automatic int unsigned invw_valid_lines(int core);
  int unsigned count = 0;
  foreach (held[key]) if (key_core(key) == core) count++;
  return count;
endfunction

function automatic int unsigned invw_pending_lines(int core);
  int unsigned count = 0;
  foreach (flights[id]) if (flights[id].alive && int'(flights[id].core) == core) count++;
  return count;
endfunction

function automatic bit invw_all_pending(int unsigned lines);
  for (int c = 0; c < NumCores; c++) if (invw_pending_lines(c) < lines) return 1'b0;
  return 1'b1;
endfunction

task automatic test_invall_lookups();
  line_addr_t      chains          [MaxCores]     [$];
  key_t            lines           [MaxCores]     [$];
  bit              line_held       [MaxCores]     [$];
  logic     [31:0] late_before     [MaxCores];
  logic     [31:0] late_after      [MaxCores];
  longint unsigned tb_late_before  [MaxCores];
  bit              stopped         [MaxCores];
  int unsigned     apb_delay;
  int unsigned     push_delay;
  int unsigned     waited = 0;
  int unsigned     stopped_count = 0;
  int unsigned     reached[4] = '{0, 0, 0, 0};
  int unsigned     core_reached[4];
  longint unsigned w;
  longint unsigned quiet_until;
  longint unsigned burst_start;
  longint unsigned hits_start;
  int unsigned     hit_rounds = 0;
  logic     [31:0] rec_dropped     [MaxCores];
  counters_t       snap;
  llc_poison_pct = 0;
  init_block(2'd1, 8, 0, 8, 0);
  invw_calibrate(OpLookup, apb_delay, push_delay);

  // One chain recorded on every core. The cores together retire fewer than four lines per
  // cycle, so that no record finds its FIFO full and every chain is whole in its ring.
  for (int c = 0; c < NumCores; c++) begin
    core_counter(c, CntRecDropped, rec_dropped[c]);
    new_chain(chains[c], InvLookupChain);
    foreach (chains[c][i])
      push_op(c, OpAccessFast, chains[c][i], asid_t'(16'h20 + c), 16'h3, 1'b0, InvRecordGap);
  end
  wait_idle(40_000);
  wait_cycles(100);
  for (int c = 0; c < NumCores; c++) begin
    logic [31:0] dropped;
    core_counter(c, CntRecDropped, dropped);
    if (dropped != rec_dropped[c])
      tb_error($sformatf("stimulus: core %0d dropped %0d records of its chain", c,
                         dropped - rec_dropped[c]));
  end

  // Replays of each chain on the next core, each stopped once its buffer holds valid lines.
  // The lookups are paced and do not wait for their data. A walk that waits only for hits
  // catches up with its stream, and its lookups then take every line the stream fetched.
  for (int c = 0; c < NumCores; c++) begin
    int source = (c + NumCores - 1) % NumCores;
    stopped[c] = 1'b0;
    foreach (chains[source][i])
      push_op(c, OpLookup, chains[source][i], asid_t'(16'h20 + source), 16'h3, 1'b0, 24);
  end
  while (stopped_count < NumCores && waited < 20_000) begin
    @(posedge clk);
    waited++;
    for (int c = 0; c < NumCores; c++) begin
      int unsigned valid_lines = 0;
      if (stopped[c]) continue;
      foreach (held[key]) if (key_core(key) == c) valid_lines++;
      if (valid_lines >= 5 || core_q[c].size() == 0) begin
        core_q[c].delete();
        stopped[c] = 1'b1;
        stopped_count++;
      end
    end
  end
  waited = 0;
  while (!(cores_idle(NumCores) && flights.size() == 0) && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  if (!cores_idle(NumCores)) tb_error("replay lookups still outstanding before the command");

  // Slow fills from here, and hits on each core's lines in the order of its walk, which move
  // its stream on so that the new prefetches stay pending through the command. A walk can start
  // a second stream behind addresses that the first one skipped in turn mode, and once the
  // first stream's match kills it a hit on one of its lines moves nothing. A core with fewer
  // than two pending lines therefore gets one more hit per round, while it keeps three valid.
  llc_lat_min = InvSlowFill;
  llc_lat_max = InvSlowFill + 100;
  hits_start  = cycle;
  for (int round = 0; round < InvHitRounds; round++) begin
    hit_rounds++;
    for (int c = 0; c < NumCores; c++) begin
      int          source = (c + NumCores - 1) % NumCores;
      int unsigned wanted = (round == 0) ? 2 : 1;
      int unsigned valid_lines = invw_valid_lines(c);
      if (round != 0 && invw_pending_lines(c) >= 2) continue;
      foreach (chains[source][i]) begin
        if (wanted == 0 || valid_lines <= 3) break;
        if (held.exists(make_key(c, chains[source][i]))) begin
          push_op(c, OpLookup, chains[source][i], 16'h20, 16'h3, 1'b0, 0);
          wanted--;
          valid_lines--;
        end
      end
    end
    waited = 0;
    while (!cores_idle(NumCores) && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    waited = 0;
    while (waited < InvHitWait && !invw_all_pending(2)) begin
      @(posedge clk);
      waited++;
    end
    if (invw_all_pending(2)) break;
  end
  tb_info($sformatf("hits in %0d rounds, lines chosen %0d cycles after the first hit",
                    hit_rounds, cycle - hits_start));

  // Lines held valid or pending now, looked up three times over. The first five lookups of
  // each core fall in cycles w-2 to w+2 and go valid, pending, any, valid, pending.
  for (int c = 0; c < NumCores; c++) begin
    key_t valid_keys[$];
    key_t pending_keys[$];
    key_t third[$];
    late_before[c]    = 0;
    tb_late_before[c] = tb_late[c];
    foreach (held[key]) if (key_core(key) == c) valid_keys.push_back(key);
    foreach (flights[id]) begin
      if (flights[id].alive && flights[id].core == c)
        pending_keys.push_back(make_key(c, flights[id].addr));
    end
    valid_keys.shuffle();
    pending_keys.shuffle();
    tb_info($sformatf("core %0d: %0d lines valid and %0d pending before the command", c,
                      valid_keys.size(), pending_keys.size()));
    if (valid_keys.size() < 2 || pending_keys.size() < 2 ||
        valid_keys.size() + pending_keys.size() < 5) begin
      tb_error($sformatf(
               "stimulus: core %0d needs two valid lines, two pending and five in all before the command",
               c));
      continue;
    end
    if (valid_keys.size() > 2) begin
      third.push_back(valid_keys[2]);
      valid_keys.delete(2);
    end else begin
      third.push_back(pending_keys[2]);
      pending_keys.delete(2);
    end
    lines[c] = '{valid_keys[0], pending_keys[0], third[0], valid_keys[1], pending_keys[1]};
    line_held[c] = '{1'b1, 1'b0, held.exists(third[0]), 1'b1, 1'b0};
    for (int i = 2; i < valid_keys.size() || i < pending_keys.size(); i++) begin
      if (i < valid_keys.size()) begin
        lines[c].push_back(valid_keys[i]);
        line_held[c].push_back(1'b1);
      end
      if (i < pending_keys.size()) begin
        lines[c].push_back(pending_keys[i]);
        line_held[c].push_back(1'b0);
      end
    end
  end
  for (int c = 0; c < NumCores; c++) core_counter(c, CntLate, late_before[c]);
  burst_start = cycle;
  reg_write(RegIrqStatus, 32'h3);
  reg_write(RegIrqEnable, 32'h2);
  u_score.sure_from  = 0;
  u_score.sure_until = 64'hFFFF_FFFF_FFFF_FFFF;

  // One lookup per cycle and core from cycle w-2 on
  fork
    invw_command(apb_delay, push_delay, 2);
    begin
      wait (invw_push_now);
      for (int c = 0; c < NumCores; c++) begin
        for (int round = 0; round < 3; round++) begin
          foreach (lines[c][i])
            push_op(c, OpLookup, lines[c][i][LineAddrWidth-1:0], asid_t'(16'h20), 16'h3, 1'b0, 0);
        end
      end
    end
  join
  w = inv_write_cycle;
  u_score.sure_until = w;
  // Every pending line was requested after hits_start, so none can have filled by cycle w+4
  if (w + 4 > hits_start + InvSlowFill)
    tb_error($sformatf("stimulus: cycle w+4 is %0d cycles after the first hit, fills take %0d",
                       w + 4 - hits_start, InvSlowFill));

  // Lookups go on every few cycles until the command completes
  waited = 0;
  while (invw_irq_cycle == 0 && waited < 220_000) begin
    for (int c = 0; c < NumCores; c++) begin
      if (core_q[c].size() < 2 && lines[c].size() != 0)
        push_op(c, OpLookup, lines[c][$urandom%lines[c].size()][LineAddrWidth-1:0], 16'h20,
                16'h3, 1'b0, 3);
    end
    @(posedge clk);
    waited++;
  end
  for (int c = 0; c < NumCores; c++) core_q[c].delete();
  wait_maint_done(200_000);
  model_inv_all_done();
  reg_write(RegIrqEnable, 32'h0);
  reg_write(RegIrqStatus, 32'h3);
  wait_idle(5000);
  wait_cycles(20);
  invw_on = 1'b0;

  // irq_o follows the status a cycle after the command completes, which bounds the windows
  if (invw_irq_cycle == 0) begin
    tb_error("maint_done interrupt never seen");
    return;
  end
  quiet_until = invw_irq_cycle - 2;
  tb_info($sformatf("invalidate-all write completed in cycle %0d, done seen in cycle %0d", w,
                    invw_irq_cycle));

  // LLC requests: one cycle after the write at most
  foreach (invw_requests[i]) begin
    if (invw_requests[i].cycle == w + 1)
      tb_info($sformatf("core %0d request of %h in cycle w+1", invw_requests[i].core,
                        invw_requests[i].addr));
    if (invw_requests[i].cycle >= w + 2 && invw_requests[i].cycle <= quiet_until)
      tb_error($sformatf(
               "core %0d request of %h in cycle w+%0d, before the invalidate-all completed",
               invw_requests[i].core,
               invw_requests[i].addr,
               invw_requests[i].cycle - w
               ));
  end

  for (int c = 0; c < NumCores; c++) begin
    int unsigned before_w = invw_lookups_in(c, burst_start, w, 1'b0);
    int unsigned hits_before_w = invw_lookups_in(c, burst_start, w, 1'b1);
    // A lookup in every cycle from w-2 to w+4
    for (longint unsigned t = w - 2; t <= w + 4; t++) begin
      if (invw_lookups_in(c, t, t, 1'b0) != 1)
        tb_error($sformatf("stimulus: core %0d has %0d lookups in cycle w%s%0d", c,
                           invw_lookups_in(c, t, t, 1'b0), t < w ? "-" : "+",
                           t < w ? w - t : t - w));
    end

    // From w+1 until completion every lookup misses
    foreach (invw_lookups[c][i]) begin
      invw_lookup_t entry;
      entry = invw_lookups[c][i];
      if (entry.cycle < w + 1 || entry.cycle > quiet_until) continue;
      if (!entry.answered)
        tb_error($sformatf("core %0d lookup of %h in cycle w+%0d not answered", c, entry.addr,
                           entry.cycle - w));
      else if (entry.hit)
        tb_error($sformatf(
                 "core %0d lookup of %h in cycle w+%0d hit, after the invalidate-all",
                 c,
                 entry.addr,
                 entry.cycle - w
                 ));
    end

    // Cases reached on every core: valid and pending lines met before and after the write
    core_reached = '{0, 0, 0, 0};
    foreach (invw_lookups[c][i]) begin
      invw_lookup_t entry;
      int           index[$];
      entry = invw_lookups[c][i];
      if (entry.cycle + 2 < w || entry.cycle > w + 4) continue;
      index = lines[c].find_first_index(k) with (k[LineAddrWidth-1:0] == entry.addr);
      if (index.size() == 0) continue;
      core_reached[(entry.cycle > w ? 2 : 0) + (line_held[c][index[0]] ? 0 : 1)]++;
    end
    foreach (core_reached[k]) begin
      reached[k] += core_reached[k];
      if (core_reached[k] == 0)
        tb_error($sformatf("case not reached: core %0d has no lookup of a %s line %s cycle w", c,
                           k % 2 == 0 ? "valid" : "pending", k < 2 ? "up to" : "after"));
    end

    // LATE counts only lookups handshaked up to w that did not hit, one for a late advance
    // and one more when the line was found pending
    core_counter(c, CntLate, late_after[c]);
    if (late_after[c] - late_before[c] >
        32'(before_w - hits_before_w) + 32'(tb_late[c] - tb_late_before[c]))
      tb_error($sformatf(
               "LATE[%0d] rose by %0d, but only %0d lookups up to cycle w missed and %0d found their line pending",
               c,
               late_after[c] - late_before[c],
               before_w - hits_before_w,
               tb_late[c] - tb_late_before[c]
               ));
    if (late_after[c] - late_before[c] < 32'(tb_late[c] - tb_late_before[c]))
      tb_error($sformatf(
               "LATE[%0d] rose by %0d, but %0d lookups up to cycle w found their line pending",
               c,
               late_after[c] - late_before[c],
               tb_late[c] - tb_late_before[c]
               ));
  end
  tb_info($sformatf(
          "lookups from w-2 to w+4: %0d and %0d on valid and pending lines up to w, %0d and %0d after",
          reached[0], reached[1], reached[2], reached[3]));

  u_score.sure_from  = 64'hFFFF_FFFF_FFFF_FFFF;
  u_score.sure_until = 0;
  check_table_zero();
  read_counters(snap);
  check_counters(snap, 1'b1);
  check_history_rings();
endtask

// ==========================================================================
// Records in the cycles around the command
// ==========================================================================

localparam int unsigned InvBurst = 14;
// Burst index whose retire is handshaked in cycle w-2
localparam int unsigned InvLastDiscard = 4;

task automatic test_invall_records();
  line_addr_t  burst   [MaxCores][InvBurst];
  seq_t        seq_at_w[MaxCores];
  int unsigned slot_before[MaxCores];
  int unsigned apb_delay;
  int unsigned push_delay;
  int unsigned complete_at_w = 0;
  int unsigned open_at_w = 0;
  longint unsigned w;
  counters_t   snap;
  // With more than four cores retiring, placement is not fixed at two cycles after the retire
  if (NumCores > 4) begin
    tb_error("invall_records needs a build of four cores or fewer");
    return;
  end
  axi_aw_ready_pct = 100;
  axi_w_ready_pct  = 100;
  init_block(2'd1, 8, 0, 8, 0);
  invw_calibrate(OpRetire, apb_delay, push_delay);

  // Each core fills its open line so that the retire of cycle w-2 takes a chosen slot: the
  // last (line complete at w), the one before it, a middle one, or the first after a line
  // completed by the retire of w-3
  for (int c = 0; c < NumCores; c++) begin
    int unsigned target;
    int unsigned fill;
    case (c % 4)
      0:       target = 11;
      1:       target = 10;
      2:       target = 3;
      default: target = 0;
    endcase
    fill = (target + 2 * SlotsPerLine - InvLastDiscard - cur_slot[c]) % SlotsPerLine + SlotsPerLine;
    repeat (fill) push_op(c, OpRetire, fresh_line(), 16'h20, 16'h3, 1'b0, 0);
  end
  wait_idle(5000);
  wait_cycles(20);
  invw_start();
  for (int c = 0; c < NumCores; c++) slot_before[c] = cur_slot[c];

  // Fresh lines, with repeats of records that the command discards or keeps
  for (int c = 0; c < NumCores; c++) begin
    for (int i = 0; i < InvBurst; i++) burst[c][i] = fresh_line();
    case (c % 4)
      0: burst[c][InvLastDiscard+2] = burst[c][InvLastDiscard-2];
      1, 2: begin
        burst[c][InvLastDiscard+1] = burst[c][InvLastDiscard];
        burst[c][InvLastDiscard+3] = burst[c][InvLastDiscard-1];
      end
      default: burst[c][InvLastDiscard+4] = burst[c][InvLastDiscard];
    endcase
  end
  fork
    invw_command(apb_delay, push_delay, InvLastDiscard + 2);
    begin
      wait (invw_push_now);
      for (int c = 0; c < NumCores; c++) begin
        for (int i = 0; i < InvBurst; i++) push_op(c, OpRetire, burst[c][i], 16'h20, 16'h3, 1'b0, 0);
      end
    end
  join
  w = inv_write_cycle;
  for (int c = 0; c < NumCores; c++) begin
    seq_at_w[c] = cur_seq[c];
    if (recent_placed[c].size() != 0) seq_at_w[c] = recent_placed[c][0].seq;
  end
  wait_maint_done(200_000);
  model_inv_all_done();

  // The burst must cover w-3 to w+3 in order on every core
  for (int c = 0; c < NumCores; c++) begin
    if (invw_retires[c].size() != InvBurst) begin
      tb_error($sformatf("stimulus: core %0d has %0d retires in the burst", c,
                         invw_retires[c].size()));
      continue;
    end
    for (int i = 0; i < InvBurst; i++) begin
      if (invw_retires[c][i] + InvLastDiscard + 2 != w + longint'(i))
        tb_error($sformatf("stimulus: core %0d retire %0d in cycle %0d, w is %0d", c, i,
                           invw_retires[c][i], w));
    end
  end

  // More records after the command, then every open line is closed and the ring read back
  for (int c = 0; c < NumCores; c++) begin
    repeat (5) push_op(c, OpRetire, fresh_line(), 16'h20, 16'h3, 1'b0, 0);
  end
  wait_idle(5000);
  wait_cycles(20);
  drain_cores();
  wait_idle(5000);
  wait_cycles(20);
  invw_on = 1'b0;

  // The first record placed after w+1 opens the line of the kept sequence number
  for (int c = 0; c < NumCores; c++) begin
    logic [511:0] line;
    line_addr_t   first = '0;
    bit           found = 1'b0;
    for (int i = InvLastDiscard + 1; i < InvBurst && !found; i++) begin
      bit repeat_of = 1'b0;
      for (int j = (i >= 4 ? i - 4 : 0); j < i; j++) if (burst[c][j] == burst[c][i]) repeat_of = 1'b1;
      if (!repeat_of) begin
        first = burst[c][i];
        found = 1'b1;
      end
    end
    line = axi_read_line(ring_addr(c, seq_at_w[c]));
    if (line[511:480] !== seq_at_w[c][31:0] || line[39:0] !== first)
      tb_error($sformatf(
               "core %0d line %0d has tag %h and slot 0 %h, expected the first kept record %h",
               c,
               seq_at_w[c],
               line[511:480],
               line[39:0],
               first
               ));
    if ((slot_before[c] + InvLastDiscard) % SlotsPerLine == SlotsPerLine - 1) complete_at_w++;
    else open_at_w++;
  end

  // Every history line is written once, and only where the model expects one
  foreach (invw_line_writes[addr]) begin
    if (invw_line_writes[addr] != 1)
      tb_error($sformatf("history line %h written %0d times", addr, invw_line_writes[addr]));
    if (!ring_expect.exists(addr))
      tb_error($sformatf("history line %h written, but holds no record the model keeps", addr));
  end
  tb_info($sformatf(
          "%0d history lines written from the burst on, %0d cores with a line complete at w, %0d with an open line",
          invw_line_writes.num(),
          complete_at_w,
          open_at_w
          ));
  if (complete_at_w == 0 || open_at_w == 0)
    tb_error("case not reached: no core with a line complete at w, or none with an open line");

  for (int c = 0; c < NumCores; c++) begin
    if (maybe_drops[c] != 0 || dup_unsure[c])
      tb_error($sformatf("case not reached: core %0d records not counted exactly by the model", c));
  end
  read_counters(snap);
  check_counters(snap, 1'b1);
  check_history_rings();
endtask

// ==========================================================================
// Line completed in the cycle of the command
// ==========================================================================

localparam int unsigned InvCompleteLead = 5;
localparam int unsigned InvCompleteCores = 4;

// Slot taken by the retire of cycle w-2 on each core, and the retires after it
function automatic int unsigned invw_complete_target(int core);
  case (core)
    0:       return 11;
    1:       return 0;
    2:       return 10;
    default: return 11;
  endcase
endfunction

function automatic int unsigned invw_complete_tail(int core);
  return (core >= 2) ? 3 : 0;
endfunction

task automatic test_invall_line_complete();
  line_addr_t  prefill   [InvCompleteCores] [$];
  line_addr_t  burst     [InvCompleteCores] [$];
  seq_t        open_seq  [InvCompleteCores];
  int unsigned start_slot[InvCompleteCores];
  int unsigned apb_delay;
  int unsigned push_delay;
  longint unsigned w;
  counters_t   snap;
  if (NumCores < InvCompleteCores) begin
    tb_error($sformatf("invall_line_complete needs %0d cores", InvCompleteCores));
    return;
  end
  axi_aw_ready_pct = 100;
  axi_w_ready_pct  = 100;
  init_block(2'd1, 8, 0, 8, 0);
  invw_calibrate(OpRetire, apb_delay, push_delay);

  // Whole lines, then the open line filled up to the burst's first slot
  for (int c = 0; c < InvCompleteCores; c++) begin
    int unsigned first = (invw_complete_target(c) + SlotsPerLine - 3) % SlotsPerLine;
    int unsigned fill = (first + SlotsPerLine - cur_slot[c]) % SlotsPerLine + SlotsPerLine;
    repeat (fill) begin
      line_addr_t line = fresh_line();
      prefill[c].push_back(line);
      push_op(c, OpRetire, line, 16'h20, 16'h3, 1'b0, 0);
    end
  end
  invw_settle();
  invw_start();
  for (int c = 0; c < InvCompleteCores; c++) begin
    open_seq[c]   = cur_seq[c];
    start_slot[c] = cur_slot[c];
    if (start_slot[c] != (invw_complete_target(c) + SlotsPerLine - 3) % SlotsPerLine)
      tb_error($sformatf("stimulus: core %0d open line at slot %0d before the burst", c,
                         start_slot[c]));
  end

  // Retires from cycle w-5, the fourth of them in cycle w-2
  for (int c = 0; c < InvCompleteCores; c++) begin
    repeat (InvCompleteLead - 1 + invw_complete_tail(c)) burst[c].push_back(fresh_line());
  end
  fork
    invw_command(apb_delay, push_delay, InvCompleteLead);
    begin
      wait (invw_push_now);
      for (int c = 0; c < InvCompleteCores; c++) begin
        foreach (burst[c][i]) push_op(c, OpRetire, burst[c][i], 16'h20, 16'h3, 1'b0, 0);
      end
    end
  join
  w = inv_write_cycle;
  wait_maint_done(200_000);
  model_inv_all_done();

  for (int c = 0; c < InvCompleteCores; c++) begin
    if (invw_retires[c].size() != burst[c].size()) begin
      tb_error($sformatf("stimulus: core %0d has %0d retires in the burst", c,
                         invw_retires[c].size()));
      continue;
    end
    foreach (invw_retires[c][i]) begin
      if (invw_retires[c][i] + InvCompleteLead != w + longint'(i))
        tb_error($sformatf("stimulus: core %0d retire %0d in cycle %0d, w is %0d", c, i,
                           invw_retires[c][i], w));
    end
  end

  wait_idle(5000);
  wait_cycles(20);
  drain_cores();
  wait_idle(5000);
  wait_cycles(20);
  invw_on = 1'b0;

  // Direct checks of the written lines
  for (int c = 0; c < InvCompleteCores; c++) begin
    phys_addr_t   addr = ring_addr(c, open_seq[c]);
    int unsigned  writes = invw_line_writes.exists(addr) ? invw_line_writes[addr] : 0;
    logic [511:0] line;
    if (invw_complete_target(c) == 11 || c == 1) begin
      // Slot 11 filled by cycle w: the line is written once, as it stood
      logic [511:0] expected;
      expected[511:480] = open_seq[c][31:0];
      expected[479:0]   = '0;
      for (int k = 0; k < SlotsPerLine; k++) begin
        line_addr_t value;
        if (k < int'(start_slot[c])) value = prefill[c][prefill[c].size()-start_slot[c]+k];
        else value = burst[c][k-start_slot[c]];
        expected[40*k+:40] = value;
      end
      if (writes != 1 || invw_line_data[addr].size() != 1)
        tb_error($sformatf("core %0d line %0d, completed by cycle w, written %0d times", c,
                           open_seq[c], writes));
      else if (invw_line_data[addr][0] !== expected)
        tb_error($sformatf("core %0d line %0d written as %h, expected %h", c, open_seq[c],
                           invw_line_data[addr][0], expected));
      if (c == 3) begin
        line = axi_read_line(ring_addr(c, open_seq[c] + 1));
        for (int k = 0; k < 3; k++) begin
          if (line[40*k+:40] !== burst[c][InvCompleteLead-1+k])
            tb_error($sformatf("core %0d line %0d slot %0d holds %h, expected the retire of w+%0d",
                               c, open_seq[c] + 1, k, line[40*k+:40], k - 1));
        end
      end
    end else begin
      // Open after cycle w: its records are gone, and the retire of w-1 takes slot 0
      foreach (invw_line_data[addr][i]) begin
        for (int k = 0; k < SlotsPerLine; k++) begin
          if (invw_line_data[addr][i][40*k+:40] === burst[c][InvCompleteLead-2])
            tb_error($sformatf("core %0d line %0d written with the discarded retire of w-2", c,
                               open_seq[c]));
        end
      end
      line = axi_read_line(addr);
      if (line[511:480] !== open_seq[c][31:0] || line[39:0] !== burst[c][InvCompleteLead-1])
        tb_error($sformatf(
                 "core %0d line %0d has tag %h and slot 0 %h, expected the retire of w-1 %h", c,
                 open_seq[c], line[511:480], line[39:0], burst[c][InvCompleteLead-1]));
    end
  end

  read_counters(snap);
  check_counters(snap, 1'b1);
  check_history_rings();
endtask

// ==========================================================================
// Index updates across the command
// ==========================================================================

localparam int unsigned InvUpdateCores = 4;
localparam int unsigned InvPairSlot = 4;
localparam int unsigned InvAfterRecords = 14;
localparam int unsigned InvSetMates = 9;
localparam int unsigned InvDuringDelay = 300;
localparam int unsigned InvProbeWait = 200;

// Core 0 retires R in cycle w, core 1 in w-1, core 2 while the command runs and core 3 after
// it completes. Each holds P and Q in slots 4 and 5 of its open line at the command.
task automatic test_invall_first_updates();
  line_addr_t      first     [InvUpdateCores];
  line_addr_t      second    [InvUpdateCores];
  line_addr_t      after     [InvUpdateCores] [$];
  seq_t            open_seq  [InvUpdateCores];
  logic     [31:0] hits_before   [InvUpdateCores];
  logic     [31:0] starts_before [InvUpdateCores];
  logic     [31:0] trigs_before  [InvUpdateCores];
  logic     [31:0] value;
  int unsigned     probes    [InvUpdateCores];
  int unsigned     apb_delay;
  int unsigned     push_delay;
  int unsigned     victims = 0;
  longint unsigned w;
  longint unsigned done;
  longint unsigned during_first = 0;
  longint unsigned probe_from;
  longint unsigned probe_until;
  longint unsigned control_cycle;
  bit              control_seen = 1'b0;
  counters_t       snap;
  if (NumCores < InvUpdateCores) begin
    tb_error($sformatf("invall_first_updates needs %0d cores", InvUpdateCores));
    return;
  end
  axi_aw_ready_pct = 100;
  axi_w_ready_pct  = 100;
  llc_poison_pct   = 0;
  init_block(2'd1, 8, 0, 8, 0);
  reg_write(RegIrqStatus, 32'h3);
  reg_write(RegIrqEnable, 32'h2);
  invw_calibrate(OpRetire, apb_delay, push_delay);

  // Open lines filled up to slot 4
  for (int c = 0; c < InvUpdateCores; c++) begin
    int unsigned fill = (InvPairSlot + SlotsPerLine - cur_slot[c]) % SlotsPerLine + SlotsPerLine;
    repeat (fill) push_op(c, OpRetire, fresh_line(), 16'h20, 16'h3, 1'b0, 0);
  end
  invw_settle();
  invw_start();
  for (int c = 0; c < InvUpdateCores; c++) begin
    open_seq[c] = cur_seq[c];
    if (cur_slot[c] != InvPairSlot)
      tb_error($sformatf("stimulus: core %0d open line at slot %0d before P", c, cur_slot[c]));
    first[c]  = fresh_line();
    second[c] = fresh_line();
    repeat (InvAfterRecords) after[c].push_back(fresh_line());
  end

  // P in cycle w-3 and Q in w-2 on every core, R in w on core 0 behind a repeat of Q, and R
  // in w-1 on core 1
  fork
    invw_command(apb_delay, push_delay, 3);
    begin
      wait (invw_push_now);
      for (int c = 0; c < InvUpdateCores; c++) begin
        push_op(c, OpRetire, first[c], 16'h20, 16'h3, 1'b0, 0);
        push_op(c, OpRetire, second[c], 16'h20, 16'h3, 1'b0, 0);
      end
      push_op(0, OpRetire, second[0], 16'h20, 16'h3, 1'b0, 0);
      for (int c = 0; c < 2; c++) begin
        foreach (after[c][i]) push_op(c, OpRetire, after[c][i], 16'h20, 16'h3, 1'b0, 0);
      end
    end
  join
  w = inv_write_cycle;

  // Core 2 records while the command runs
  wait_cycles(InvDuringDelay);
  foreach (after[2][i]) push_op(2, OpRetire, after[2][i], 16'h20, 16'h3, 1'b0, 0);
  wait_maint_done(200_000);
  model_inv_all_done();
  done = invw_irq_cycle;
  if (invw_retires[2].size() > 2) during_first = invw_retires[2][2];
  if (done == 0 || during_first == 0 || during_first >= done)
    tb_error($sformatf("stimulus: core 2 retired R in cycle %0d, the command completed in %0d",
                       during_first, done));
  reg_write(RegIrqEnable, 32'h0);
  reg_write(RegIrqStatus, 32'h3);

  // Core 3 records after the command, then lines of P's set and bucket on core 3
  foreach (after[3][i]) push_op(3, OpRetire, after[3][i], 16'h20, 16'h3, 1'b0, 4);
  for (int i = 1; i <= InvSetMates + 2; i++) begin
    line_addr_t mate = first[3];
    mate[23:0] = first[3][23:0] + 24'(i * 4096);
    push_op(3, OpRetire, mate, 16'h20, 16'h3, 1'b0, 4);
  end
  wait_idle(10_000);
  wait_cycles(400);

  // The burst around the command
  for (int c = 0; c < InvUpdateCores; c++) begin
    longint unsigned expected[$];
    expected = '{w - 3, w - 2};
    if (c == 0) expected.push_back(w - 1);
    if (c < 2) begin
      for (int i = 0; i < InvAfterRecords; i++) expected.push_back(w + longint'(i) - (c == 0 ? 0 : 1));
    end
    for (int i = 0; i < expected.size(); i++) begin
      if (i >= invw_retires[c].size() || invw_retires[c][i] != expected[i]) begin
        tb_error($sformatf("stimulus: core %0d retire %0d not handshaked in cycle %0d, w is %0d",
                           c, i, expected[i], w));
        break;
      end
    end
  end

  // P and Q of every core looked up as triggers on the next core
  for (int c = 0; c < InvUpdateCores; c++) begin
    core_counter(c, CntIndexHits, hits_before[c]);
    core_counter(c, CntStarted, starts_before[c]);
    core_counter(c, CntTriggers, trigs_before[c]);
    probes[c] = 0;
  end
  probe_from = cycle;
  for (int c = 0; c < InvUpdateCores; c++) begin
    int probe = (c + 1) % InvUpdateCores;
    push_op(probe, OpLookup, first[c], 16'h20, 16'h3, 1'b0, 0);
    push_op(probe, OpIdle, '0, 16'h20, 16'h3, 1'b0, InvProbeWait);
    push_op(probe, OpLookup, second[c], 16'h20, 16'h3, 1'b0, 0);
    probes[probe] += 2;
    wait_idle(5000);
    wait_cycles(InvProbeWait);
  end
  probe_until = cycle;

  // No entry for P or Q: no index hit, no start, no prefetch and no history read
  for (int c = 0; c < InvUpdateCores; c++) begin
    core_counter(c, CntIndexHits, value);
    if (value != hits_before[c])
      tb_error($sformatf("INDEX_HITS[%0d] rose by %0d on lookups of records from before the command",
                         c, value - hits_before[c]));
    core_counter(c, CntStarted, value);
    if (value != starts_before[c])
      tb_error($sformatf("STARTED[%0d] rose by %0d on lookups of records from before the command",
                         c, value - starts_before[c]));
    core_counter(c, CntTriggers, value);
    if (value - trigs_before[c] != probes[c])
      tb_error($sformatf("stimulus: TRIGGERS[%0d] rose by %0d for %0d lookups", c,
                         value - trigs_before[c], probes[c]));
  end
  foreach (invw_requests[i]) begin
    if (invw_requests[i].cycle >= probe_from && invw_requests[i].cycle <= probe_until)
      tb_error($sformatf("core %0d prefetch of %h after a lookup of P or Q", invw_requests[i].core,
                         invw_requests[i].addr));
  end
  foreach (invw_ring_reads[i]) begin
    if (invw_ring_reads[i].cycle >= probe_from && invw_ring_reads[i].cycle <= probe_until)
      tb_error($sformatf("history read of %h after a lookup of P or Q", invw_ring_reads[i].addr));
  end

  // R of core 3 has an entry with R2 as its first successor
  core_counter(0, CntIndexHits, hits_before[0]);
  control_cycle = cycle;
  push_op(0, OpLookup, after[3][0], 16'h20, 16'h3, 1'b0, 0);
  wait_idle(5000);
  wait_cycles(InvProbeWait);
  core_counter(0, CntIndexHits, value);
  if (value != hits_before[0] + 1)
    tb_error($sformatf("INDEX_HITS[0] rose by %0d on the lookup of core 3's first record after the command",
                       value - hits_before[0]));
  foreach (invw_requests[i]) begin
    if (invw_requests[i].cycle > control_cycle && invw_requests[i].core == 0 &&
        invw_requests[i].addr == after[3][1]) begin
      control_seen = 1'b1;
      if (invw_lookups[0].size() == 0 || invw_requests[i].cycle > invw_lookups[0][$].cycle + 6)
        tb_error($sformatf("core 0 first successor %h valid in cycle %0d, more than 6 after its lookup",
                           after[3][1], invw_requests[i].cycle));
    end
  end
  if (!control_seen)
    tb_error($sformatf("no prefetch of R2 %h after a lookup of R on core 0", after[3][1]));

  // Table writes after the command: victims of P's set, none for P or Q
  foreach (invw_table_writes[i]) begin
    idx_mem_entry_t entry = invw_table_writes[i].entry;
    if (invw_table_writes[i].cycle <= done || !entry.valid) continue;
    victims++;
    for (int c = 0; c < InvUpdateCores; c++) begin
      if (entry.addr == first[c] || entry.addr == second[c])
        tb_error($sformatf("table write of an entry for %h, pointer core %0d seq %0d slot %0d",
                           entry.addr, entry.ptr.core, entry.ptr.seq, entry.ptr.slot));
    end
  end
  tb_info($sformatf("invalidate-all write in cycle %0d, done in %0d, %0d valid entries written to the table after it",
                    w, done, victims));
  if (victims == 0) tb_error("case not reached: no victim written to the table after the command");

  wait_idle(5000);
  wait_cycles(20);
  invw_on = 1'b0;
  drain_cores();
  wait_idle(5000);
  wait_cycles(20);
  u_score.check_table(NumCores);
  read_counters(snap);
  check_counters(snap, 1'b1);
  check_history_rings();
endtask
