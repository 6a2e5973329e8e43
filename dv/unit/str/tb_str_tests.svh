// ============================================================================
// tb_str_tests.svh : Directed and random tests of the stream engine
// ============================================================================

// ==========================================================================
// Shared steps
// ==========================================================================

// Run addresses
function automatic void run_addrs(int run, int n, ref line_addr_t q[$]);
  q.delete();
  for (int i = 0; i < n; i++)
  q.push_back(line_addr_t'(40'h20_0000_0000 + 40'(run) * 40'h10_0000 + 40'(i) * 40'h40));
endfunction

// Free flow, then drain
task automatic release_and_drain(int cycles);
  cand_ready_pct = 100;
  auto_events    = 1;
  tick(cycles);
  wait_quiet();
endtask

// Trigger through lookup
task automatic trigger_stream(int c, idx_entry_t e, output int stream);
  int prior;
  prior           = alloc_log.size();
  idx_map[e.addr] = e;
  do_lookup(c, e.addr);
  tick(5);
  stream = -1;
  if (alloc_log.size() != prior + 1) begin
    err($sformatf("trigger on core %0d did not start one stream", c));
  end else begin
    stream = alloc_log[alloc_log.size()-1].stream;
  end
endtask

task automatic start_stream(int c, idx_entry_t e, output int stream);
  int prior;
  prior = alloc_log.size();
  do_start(c, e);
  tick(2);
  stream = -1;
  if (alloc_log.size() != prior + 1) begin
    err($sformatf("start on core %0d did not allocate", c));
  end else begin
    stream = alloc_log[alloc_log.size()-1].stream;
  end
endtask

// Record run into ring
task automatic record_run(int ring, seq_t seq, line_addr_t q[$], int p, output idx_entry_t e);
  hist_write(ring, seq, 0, q);
  e = make_entry(q[p], ring, seq + seq_t'(p / SlotsPerLine), p % SlotsPerLine, q[p+1], q[p+2]);
endtask

task automatic expect_list(string what, line_addr_t got[$], line_addr_t want[$]);
  if (got.size() != want.size()) begin
    err($sformatf("%s: %0d addresses, expected %0d", what, got.size(), want.size()));
  end
  for (int i = 0; i < got.size() && i < want.size(); i++) begin
    if (got[i] != want[i]) begin
      err($sformatf("%s: address %0d is %h, expected %h", what, i, got[i], want[i]));
      break;
    end
  end
endtask

// Lines issued and not yet ended, detached ones included
function automatic int issued_of(int s);
  return int'(dut.held[s]);
endfunction

// ==========================================================================
// Trigger decision
// ==========================================================================

task automatic test_trigger();
  line_addr_t q    [$];
  idx_entry_t e;
  int         s;
  int         skip;
  longint     t;

  // Miss, hit, pending
  do_lookup(0, la_of(1));
  tick();
  check(trig[0].valid && trig[0].addr == la_of(1), "miss did not trigger");
  do_lookup(0, la_of(2), 1'b1, 1'b0);
  tick();
  check(!trig[0].valid, "buffer hit triggered");
  do_lookup(0, la_of(3), 1'b0, 1'b1);
  tick();
  check(!trig[0].valid, "pending line triggered");
  pf_active[1] = 1'b0;
  do_lookup(1, la_of(4));
  tick();
  check(!trig[1].valid, "trigger while prefetching is off");
  pf_active[1] = 1'b1;
  tick(3);

  // Stream with a full queue
  cand_ready_pct = 0;
  run_addrs(1, 24, q);
  hist_write(2, 50, 0, q);
  e = make_entry(q[0], 2, 50, 0, q[1], q[2]);
  start_stream(2, e, s);
  tick(30);

  // The first successor is chosen, so it has left the queue and is kept
  check(int'(dut.qcount[s]) == 22, $sformatf("queue holds %0d, expected 22", dut.qcount[s]));

  // Second queued: late, then the skip distance passes over the next ones. Two
  // hits three cycles apart set the core's lookup gap.
  for (int i = 0; i < 2; i++) begin
    do_lookup(2, la_of(5), 1'b1, 1'b0);
    tick(3);
  end
  do_lookup(2, q[3]);
  tick();
  check(!trig[2].valid, "queued address triggered");
  check(cnt[2].late, "late advance not counted");
  skip = skip_dist(2);
  tick(skip + 1);
  check(int'(dut.qcount[s]) == 20 - skip, $sformatf(
        "late advance left %0d queued, expected %0d", dut.qcount[s], 20 - skip));
  check(dut.front[s][0] == q[4+skip], "late advance front");

  // Beyond first four: trigger
  do_lookup(2, q[12]);
  tick();
  check(trig[2].valid, "address beyond the first four did not trigger");

  // Front hit
  do_lookup(2, q[4+skip], 1'b1, 1'b0);
  tick(2);
  check(int'(dut.qcount[s]) == 20 - skip, "buffer hit moved the queue");

  // Front pending: late advance
  do_lookup(2, q[4+skip], 1'b0, 1'b1);
  tick();
  check(!trig[2].valid, "pending queued line triggered");
  tick(skip_dist(2) + 1);
  check(int'(dut.qcount[s]) == 19 - skip - skip_dist(2), "pending match did not advance");
  t = cyc;
  release_and_drain(100);
endtask

// ==========================================================================
// Allocation order
// ==========================================================================

task automatic test_alloc();
  line_addr_t q   [$];
  line_addr_t walk[8];
  idx_entry_t e   [8];
  int         s   [8];
  int         seen[int];
  trig_rsp_t  r;

  cand_ready_pct = 0;
  for (int i = 0; i < 8; i++) begin
    run_addrs(10 + i, 30, q);
    record_run(0, 100 + 10 * i, q, 0, e[i]);
    walk[i] = q[3];
  end

  // Free contexts first. Each stream gets its first line before the next
  // trigger, and the walk then reaches its first recorded address.
  for (int i = 0; i < 4; i++) begin
    trigger_stream(1, e[i], s[i]);
    check(s[i] >= 4 && s[i] < 8, $sformatf("core 1 took stream %0d", s[i]));
    check(!seen.exists(s[i]), "context allocated twice");
    seen[s[i]] = 1;
    tick(20);
    do_lookup(1, walk[i]);
    tick(2);
    check(dut.active[s[i]] && !dut.catching[s[i]], "stream still catching up");
  end

  // Second stream made oldest
  send_event(1, 0, EvUsed, s[0], dut.gen[s[0]]);
  tick();
  send_event(1, 0, EvUsed, s[3], dut.gen[s[3]]);
  tick();
  send_event(1, 0, EvUsed, s[2], dut.gen[s[2]]);
  tick(3);
  trigger_stream(1, e[4], s[4]);
  check(s[4] == s[1], $sformatf("replacement took %0d, oldest credit is %0d", s[4], s[1]));
  tick(20);
  do_lookup(1, walk[4]);
  tick(2);

  // First stream next
  trigger_stream(1, e[5], s[5]);
  check(s[5] == s[0], $sformatf("replacement took %0d, expected %0d", s[5], s[0]));

  // Two index hits and a start of one core in one cycle: the first lane
  // allocates and the others are refused
  r       = '0;
  r.valid = 1'b1;
  r.hit   = 1'b1;
  r.core  = 4'd3;
  r.entry = e[6];
  idx_due[cyc].push_back(r);
  r.entry = e[7];
  idx_due[cyc].push_back(r);
  begin
    int prior;
    int refused;
    prior   = alloc_log.size();
    refused = model.d_cnt_refused[3];
    do_start(3, e[0]);
    tick(3);
    check(alloc_log.size() == prior + 1, $sformatf(
          "%0d allocations, expected 1", alloc_log.size() - prior));
    if (alloc_log.size() == prior + 1) check(alloc_log[prior].lane == 0, "lane 0 did not allocate");
    check(model.d_cnt_refused[3] == refused + 2, $sformatf(
          "%0d refusals, expected 2", model.d_cnt_refused[3] - refused));
  end
  release_and_drain(200);
endtask

// ==========================================================================
// Head candidate
// ==========================================================================

task automatic test_head();
  line_addr_t q     [$];
  idx_entry_t e;
  int         s;
  int         prior;

  auto_events = 1;
  run_addrs(20, 30, q);
  record_run(1, 400, q, 2, e);

  // Hit issues succ0
  prior = head_count;
  trigger_stream(0, e, s);
  check(head_count == prior + 1, "hit did not issue the head");
  check(issued_log[issued_log.size()-1].addr == q[3], "head is not the first successor");

  // Miss returns the reservation
  prior = head_count;
  do_lookup(0, la_of(77));
  tick(5);
  check(head_count == prior, "index miss issued a head");

  // Matching ASID flush blocks
  e.addr            = q[5];
  idx_map[e.addr]   = e;
  mt.flush          = 1'b1;
  mt.flush_use_asid = 1'b1;
  mt.flush_asid     = e.asid;
  prior             = alloc_log.size();
  do_lookup(1, e.addr);
  tick(5);
  check(alloc_log.size() == prior, "stream allocated under a matching flush");

  // Other ASID flush
  mt.flush_asid = e.asid + 1'b1;
  prior         = head_count;
  do_lookup(1, e.addr);
  tick(5);
  check(head_count == prior + 1, "non-matching flush blocked the head");
  mt    = '0;

  // Prefetching turned off
  prior = alloc_log.size();
  do_lookup(2, e.addr);
  tick(2);
  pf_active[2] = 1'b0;
  tick(3);
  check(alloc_log.size() == prior, "stream allocated while prefetching is off");
  pf_active[2] = 1'b1;

  // No successor
  e.succ_count = 2'd0;
  e.addr       = q[7];
  prior        = head_count;
  trigger_stream(3, e, s);
  check(head_count == prior, "head issued without a successor");

  // One successor
  e.succ_count = 2'd1;
  e.addr       = q[8];
  prior        = head_count;
  trigger_stream(3, e, s);
  check(head_count == prior + 1, "one successor did not issue");
  tick(200);
  wait_quiet();
endtask

// ==========================================================================
// Queue fill across lines
// ==========================================================================

task automatic test_fill(int p);
  line_addr_t q   [$];
  line_addr_t want[$];
  idx_entry_t e;
  int         s;

  auto_events = 1;
  events_used = 1;
  ev_lat_min  = 20;
  ev_lat_max  = 60;
  run_addrs(30 + p, 36, q);
  record_run(3, 200, q, p, e);
  hist_open_empty(3, 203);
  trigger_stream(0, e, s);
  check(issued_log[issued_log.size()-1].addr == q[p+1], "head is not the first successor");
  tick(1200);

  // Wait on empty open line
  for (int i = p + 2; i < 36; i++) want.push_back(q[i]);
  expect_list("ordinary candidates", cand_log[s], want);
  check(dut.active[s], "stream ended on an open line");
  wait_quiet();
endtask

// ==========================================================================
// Partial open line
// ==========================================================================

task automatic test_partial();
  line_addr_t q     [$];
  line_addr_t want  [$];
  line_addr_t part  [$];
  idx_entry_t e;
  int         s;
  int         reads;
  longint     k;

  lookahead[0] = 5'd16;
  // Taken candidates are requested, so their kept places free up
  auto_requests = 1;
  run_addrs(40, 24, q);
  for (int i = 0; i < 5; i++) part.push_back(q[i]);
  hist_write(0, 300, 0, part, 1'b1);
  e = make_entry(q[0], 0, 300, 0, q[1], q[2]);
  trigger_stream(0, e, s);
  tick(40);

  // Open and unwritten lines
  reads = hist_req_count;
  check(reads == 3, $sformatf("%0d history reads, expected 3", reads));
  want = '{q[2]};
  expect_list("second successor only", cand_log[s], want);
  check(dut.active[s], "stream killed by a line not yet written");

  // No read before confirmation
  k = hkey(0, 300);
  for (int i = 5; i < 8; i++) hmem[k].slot[i] = q[i];
  hmem[k].filled = 8;
  tick(60);
  check(hist_req_count == reads, "partial line read again without a confirmation");

  // Late line confirms
  send_event(0, 0, EvLate, s, dut.gen[s]);
  tick(30);
  check(hist_req_count > reads, "no read after a late line");
  reads = hist_req_count;
  want  = '{q[2], q[3], q[4]};
  expect_list("after a late line", cand_log[s], want);
  tick(60);
  check(hist_req_count == reads, "read again without a second confirmation");

  // A credit confirms it again
  send_event(0, 0, EvUsed, s, dut.gen[s]);
  tick(40);
  check(hist_req_count > reads, "no read after the credit");
  want = '{q[2], q[3], q[4], q[5], q[6]};
  expect_list("after the first credit", cand_log[s], want);

  // Line completes
  for (int i = 8; i < 12; i++) hmem[k].slot[i] = q[i];
  hmem[k].filled = 12;
  part           = '{q[12], q[13]};
  hist_write(0, 301, 0, part, 1'b1);
  send_event(0, 0, EvUsed, s, dut.gen[s]);
  tick(60);
  for (int i = 7; i < 9; i++) want.push_back(q[i]);
  expect_list("after the line completed", cand_log[s], want);
  for (int i = 0; i < 3; i++) begin
    send_event(0, 0, EvUsed, s, dut.gen[s]);
    tick(20);
  end
  tick(40);
  for (int i = 9; i < 14; i++) want.push_back(q[i]);
  expect_list("after three more hits", cand_log[s], want);
  check(dut.active[s], "stream died on a partial line");
  auto_events = 1;
  for (int i = issued_of(s); i > 0; i--) send_event(0, 2, EvEvicted, s, dut.gen[s]);
  wait_quiet();
  check(issued_of(s) == 0, $sformatf("issued count %0d after releases", issued_of(s)));
endtask

// ==========================================================================
// Lookahead limit
// ==========================================================================

task automatic test_lookahead();
  line_addr_t q [$];
  idx_entry_t e;
  int         s;
  int         n;

  // Both successors, then wait
  lookahead[0] = 5'd3;
  run_addrs(50, 48, q);
  record_run(0, 500, q, 0, e);
  trigger_stream(0, e, s);
  tick(50);
  check(cand_log[s].size() == 1, $sformatf(
        "%0d candidates before a confirmation, expected 1", cand_log[s].size()));
  check(issued_of(s) == 2, "issued count before a confirmation");
  check(int'(dut.depth[s]) == 2, $sformatf("depth %0d at allocation, expected 2", dut.depth[s]));

  // Hit deepens to lookahead
  send_event(0, 0, EvUsed, s, dut.gen[s]);
  tick(10);
  check(cand_log[s].size() == 3, $sformatf(
        "%0d candidates after one hit, expected 3", cand_log[s].size()));
  check(issued_of(s) == 3, "issued count at lookahead 3");

  // Evictions and snoops
  send_event(0, 2, EvEvicted, s, dut.gen[s]);
  send_event(0, 1, EvSnooped, s, dut.gen[s]);
  tick(10);
  check(cand_log[s].size() == 3, "unused lines let the stream run further ahead");
  check(issued_of(s) == 1, "two releases not counted");

  // A dropped line is refunded
  send_event(0, LaneCandDrop, EvDropped, s, dut.gen[s]);
  tick(10);
  check(cand_log[s].size() == 4, "dropped line not refunded");
  lookahead[0] = 5'd16;
  tick(20);
  check(cand_log[s].size() == 4, "a higher lookahead alone let the stream run ahead");

  // From here taken lines are requested, so that their kept places free up
  auto_requests = 1;

  // Late advance restarts count
  n = cand_log[s].size();
  do_lookup(0, dut.front[s][0]);
  tick(20);
  check(cand_log[s].size() == n + 4, $sformatf(
        "%0d candidates after a late advance, expected %0d", cand_log[s].size(), n + 4));
  check(int'(dut.depth[s]) == 4, $sformatf(
        "depth %0d after a late advance, expected 4", dut.depth[s]));

  // Deepen to 16
  for (int i = 0; i < 12; i++) begin
    send_event(0, 0, EvUsed, s, dut.gen[s]);
    tick(6);
  end
  tick(40);
  check(int'(dut.depth[s]) == 16, $sformatf("depth %0d after twelve hits, expected 16", dut.depth[s]
        ));
  // Sixteen since the late advance, and the one line it detached
  check(issued_of(s) == 17, $sformatf("%0d lines held at lookahead 16, expected 17", issued_of(s)));

  // Lowered limit
  lookahead[0] = 5'd2;
  n            = cand_log[s].size();
  for (int i = 0; i < 14; i++) begin
    send_event(0, 0, EvUsed, s, dut.gen[s]);
    tick();
  end
  tick(10);
  check(cand_log[s].size() == n, "issued while above a lowered lookahead");
  send_event(0, 0, EvUsed, s, dut.gen[s]);
  tick(10);
  check(cand_log[s].size() == n + 1, "no issue once below the lowered lookahead");
  auto_events  = 1;
  lookahead[0] = 5'd8;
  for (int i = 0; i < issued_of(s); i++) send_event(0, 2, EvEvicted, s, dut.gen[s]);
  tick(400);
  wait_quiet();
endtask

// At lookahead 1 the second stored successor goes before any event of the
// first, then the stream waits until both are resolved and confirmed.
task automatic test_lookahead_one();
  line_addr_t q [$];
  idx_entry_t e;
  int         s;
  int         t;

  // Index hit start
  lookahead[0] = 5'd1;
  lookahead[1] = 5'd1;
  run_addrs(60, 48, q);
  record_run(0, 600, q, 0, e);
  trigger_stream(0, e, s);
  tick(30);
  check(cand_log[s].size() == 1, $sformatf(
        "%0d candidates before any event, expected 1", cand_log[s].size()));
  if (cand_log[s].size() > 0)
    check(cand_log[s][0] == q[2], "second stored successor not offered first");
  check(issued_of(s) == 2, $sformatf("issued %0d before any event, expected 2", issued_of(s)));

  send_event(0, 0, EvUsed, s, dut.gen[s]);
  tick(20);
  check(cand_log[s].size() == 1, "third address offered with one line unresolved at lookahead 1");
  send_event(0, 0, EvUsed, s, dut.gen[s]);
  tick(20);
  check(cand_log[s].size() == 2, $sformatf(
        "%0d candidates after two hits, expected 2", cand_log[s].size()));
  if (cand_log[s].size() > 1) check(cand_log[s][1] == q[3], "third address out of order");

  // Bucket start
  run_addrs(61, 48, q);
  record_run(1, 610, q, 0, e);
  start_stream(1, e, t);
  tick(30);
  check(cand_log[t].size() == 2, $sformatf(
        "%0d candidates of a started stream before any event, expected 2", cand_log[t].size()));
  if (cand_log[t].size() > 1)
    check(cand_log[t][0] == q[1] && cand_log[t][1] == q[2],
          "started stream offered its successors out of order");

  auto_events  = 1;
  lookahead[0] = 5'd8;
  lookahead[1] = 5'd8;
  for (int i = 0; i < issued_of(s); i++) send_event(0, 2, EvEvicted, s, dut.gen[s]);
  for (int i = 0; i < issued_of(t); i++) send_event(1, 2, EvEvicted, t, dut.gen[t]);
  tick(400);
  wait_quiet();
endtask

// ==========================================================================
// Releases zero the counts
// ==========================================================================

task automatic test_release();
  line_addr_t q [$];
  idx_entry_t e;
  int         s;

  auto_events    = 1;
  cand_ready_pct = 70;
  for (int i = 0; i < 12; i++) begin
    run_addrs(60 + i, 40, q);
    record_run(i % 4, 600 + 10 * i, q, i % 12, e);
    trigger_stream(i % 4, e, s);
  end
  tick(1500);
  wait_quiet();
  for (int i = 0; i < NumStreams; i++) begin
    check(issued_of(i) == 0, $sformatf("stream %0d issued count %0d at the end", i, issued_of(i)));
  end
endtask

// ==========================================================================
// Mismatch kill
// ==========================================================================

task automatic test_mismatch();
  line_addr_t q [$];
  idx_entry_t e;
  int         s;
  int         t;

  cfg.kill_threshold = 4'd3;
  cand_ready_pct     = 0;
  run_addrs(70, 40, q);
  record_run(0, 700, q, 0, e);
  trigger_stream(1, e, s);
  tick(20);

  // A catching-up stream is charged nothing, so the walk first reaches a
  // recorded address
  do_lookup(1, q[3]);
  tick(2);
  check(!dut.catching[s], "late match on a recorded address left the stream catching up");

  do_lookup(1, la_of(1000));
  tick(2);
  do_lookup(1, la_of(1001));
  tick(2);
  check(dut.active[s], "killed prior the threshold");

  // A credit clears the count
  send_event(1, 0, EvUsed, s, dut.gen[s]);
  tick(2);
  do_lookup(1, la_of(1002));
  tick(2);
  do_lookup(1, la_of(1003));
  tick(2);
  check(dut.active[s], "credit did not clear the mismatch count");

  // Hits and pending lines
  do_lookup(1, la_of(1004), 1'b1, 1'b0);
  tick(2);
  do_lookup(1, la_of(1005), 1'b0, 1'b1);
  tick(2);
  check(dut.active[s], "hit or pending counted as mismatch");
  do_lookup(1, la_of(1006));
  tick(2);
  check(!dut.active[s], "not killed at the threshold");

  // Threshold zero never kills
  cfg.kill_threshold = 4'd0;
  e.addr             = q[20];
  trigger_stream(1, e, t);
  tick(20);
  do_lookup(1, q[4]);
  tick(2);
  check(!dut.catching[t], "second stream still catching up");
  for (int i = 0; i < 20; i++) begin
    do_lookup(1, la_of(2000 + i));
    tick(2);
  end
  check(dut.active[t], "killed with threshold zero");

  // Other core's misses
  cfg.kill_threshold = 4'd2;
  for (int i = 0; i < 4; i++) begin
    do_lookup(2, la_of(3000 + i));
    tick(2);
  end
  check(dut.active[t], "another core's misses killed the stream");
  release_and_drain(300);
endtask

// ==========================================================================
// History kills
// ==========================================================================

task automatic test_hist_kill(int kind);
  line_addr_t q [$];
  idx_entry_t e;
  int         s;
  longint     k;

  auto_events = 1;
  events_used = 1;
  run_addrs(80 + kind, 36, q);
  record_run(2, 800, q, 0, e);
  k = hkey(2, 801);
  case (kind)
    0:       hmem.delete(k);
    1:       hmem[k].tag = hmem[k].tag ^ 32'h100;
    default: hmem[k].status = HistError;
  endcase
  trigger_stream(3, e, s);
  tick(600);
  check(!dut.active[s], "stream survived a bad history line");
  check(cand_log[s].size() >= 1 && cand_log[s].size() <= 10, $sformatf(
        "%0d candidates prior the bad line", cand_log[s].size()));
  for (int i = 0; i < cand_log[s].size() && i < 10; i++) begin
    check(cand_log[s][i] == q[i+2], "candidate order prior the bad line");
  end

  // Open-line tag not checked
  if (kind == 1) begin
    int t;
    hmem[k].from_mem = 0;
    e                = make_entry(q[0], 2, 800, 0, q[1], q[2]);
    e.addr           = q[0] + 1'b1;
    trigger_stream(3, e, t);
    tick(900);
    check(cand_log[t].size() > 20, "open-line answer checked against the tag");
  end
  wait_quiet();
endtask

// ==========================================================================
// Empty slot
// ==========================================================================

task automatic test_empty_slot();
  line_addr_t q     [$];
  idx_entry_t e;
  int         s;
  int         reads;
  longint     k;

  auto_events = 1;
  events_used = 1;
  ev_lat_min  = 30;
  ev_lat_max  = 80;
  run_addrs(90, 19, q);
  hist_write(1, 900, 0, q);
  k              = hkey(1, 901);
  hmem[k].filled = 12;
  reads          = hist_req_count;
  e              = make_entry(q[0], 1, 900, 0, q[1], q[2]);
  trigger_stream(0, e, s);
  tick(900);
  check(cand_log[s].size() == 17, $sformatf("%0d candidates, expected 17", cand_log[s].size()));
  check(!dut.active[s], "stream not killed at the empty slot");

  // Reads at allocation
  check(hist_req_count == reads + 3, $sformatf(
        "%0d history reads, expected 3", hist_req_count - reads));
  wait_quiet();
endtask

// ==========================================================================
// Region-end marks
// ==========================================================================

// Mark in slot 4 of the second line, with the next region recorded after it
task automatic test_mark_mid();
  line_addr_t q     [$];
  line_addr_t rec   [$];
  line_addr_t want  [$];
  idx_entry_t e;
  int         s;
  int         killed;

  auto_events = 1;
  events_used = 1;
  ev_lat_min  = 30;
  ev_lat_max  = 80;
  run_addrs(91, 40, q);
  for (int i = 0; i < 16; i++) rec.push_back(q[i]);
  rec.push_back(MarkSlot);
  for (int i = 16; i < 40; i++) rec.push_back(q[i]);
  hist_write(1, 910, 0, rec);
  killed = model.d_cnt_killed[0];
  e      = make_entry(q[0], 1, 910, 0, q[1], q[2]);
  trigger_stream(0, e, s);
  tick(900);

  for (int i = 2; i < 16; i++) want.push_back(q[i]);
  expect_list("candidates up to the mark", cand_log[s], want);
  check(!dut.active[s], "stream did not end at the mark");
  check(model.d_cnt_killed[0] == killed, "end at a mark counted as a kill");
  wait_quiet();
endtask

// Mark at the slot after a single stored successor
task automatic test_mark_start();
  line_addr_t q     [$];
  line_addr_t rec   [$];
  idx_entry_t e;
  int         s;
  int         killed;
  int         heads;

  auto_events = 1;
  events_used = 1;
  ev_lat_min  = 30;
  ev_lat_max  = 80;
  run_addrs(92, 30, q);
  for (int i = 0; i < 7; i++) rec.push_back(q[i]);
  rec.push_back(MarkSlot);
  for (int i = 7; i < 30; i++) rec.push_back(q[i]);
  hist_write(2, 920, 0, rec);
  killed = model.d_cnt_killed[0];
  heads  = head_count;
  e      = make_entry(q[5], 2, 920, 5, q[6], '0, 1);
  trigger_stream(0, e, s);
  tick(600);

  check(head_count == heads + 1, $sformatf("%0d heads, expected 1", head_count - heads));
  check(cand_log[s].size() == 0, $sformatf("%0d candidates after the head, expected 0", cand_log[s].size()));
  check(!dut.active[s], "stream did not end at the mark in its start slot");
  check(model.d_cnt_killed[0] == killed, "end at a mark counted as a kill");
  wait_quiet();
endtask

// Mark in slot 11, with later lines of the next region written
task automatic test_mark_last();
  line_addr_t q     [$];
  line_addr_t rec   [$];
  line_addr_t want  [$];
  idx_entry_t e;
  int         s;
  int         killed;
  int         reads;

  auto_events = 1;
  events_used = 1;
  ev_lat_min  = 30;
  ev_lat_max  = 80;
  run_addrs(93, 60, q);
  for (int i = 0; i < 11; i++) rec.push_back(q[i]);
  rec.push_back(MarkSlot);
  for (int i = 11; i < 60; i++) rec.push_back(q[i]);
  hist_write(3, 930, 0, rec);
  killed = model.d_cnt_killed[0];
  reads  = hist_req_count;
  e      = make_entry(q[0], 3, 930, 0, q[1], q[2]);
  trigger_stream(0, e, s);
  tick(900);

  // Lines 931 and 932 are asked for at allocation and dropped
  for (int i = 2; i < 11; i++) want.push_back(q[i]);
  expect_list("candidates up to the mark", cand_log[s], want);
  check(hist_req_count == reads + 3, $sformatf(
        "%0d history reads, expected 3", hist_req_count - reads));
  check(!dut.active[s], "stream did not end at the mark");
  check(model.d_cnt_killed[0] == killed, "end at a mark counted as a kill");
  wait_quiet();
endtask

// ==========================================================================
// Generation filter
// ==========================================================================

task automatic test_gen();
  line_addr_t q       [$];
  idx_entry_t e       [6];
  int         s       [6];
  gen_t       old_gen;
  int         prior;
  line_addr_t walk    [6];

  cand_ready_pct = 0;
  for (int i = 0; i < 6; i++) begin
    run_addrs(100 + i, 40, q);
    record_run(0, 1000 + 10 * i, q, 0, e[i]);
    walk[i] = q[3];
  end

  // Each stream gets its first line and leaves catching up before the next
  for (int i = 0; i < 4; i++) begin
    trigger_stream(2, e[i], s[i]);
    tick(20);
    do_lookup(2, walk[i]);
    tick(2);
  end
  tick(20);

  // Held candidate, context replaced
  old_gen = dut.gen[s[0]];
  check(cand[2].valid, "no candidate held");
  trigger_stream(2, e[4], s[4]);
  check(s[4] == s[0], "replacement did not take the oldest context");
  check(dut.gen[s[0]] == old_gen + 1'b1, "generation did not advance");
  tick(20);
  do_lookup(2, walk[4]);
  tick(2);

  // Old events ignored
  prior = issued_of(s[0]);
  send_event(2, 0, EvUsed, s[0], old_gen);
  send_event(2, 2, EvEvicted, s[0], old_gen);
  send_event(2, LaneCandDrop, EvDropped, s[0], old_gen);
  tick(4);
  check(issued_of(s[0]) == prior, "old generation event changed the count");

  // Old held candidate ignored
  cand_ready_pct = 100;
  tick(4);
  auto_events = 1;

  // Old credits ignored
  for (int i = 1; i < 4; i++) send_event(2, 0, EvUsed, s[i], dut.gen[s[i]]);
  tick(3);
  send_event(2, 0, EvUsed, s[0], old_gen);
  tick(3);
  trigger_stream(2, e[5], s[5]);
  check(s[5] == s[0], "old-generation credit refreshed the age");
  tick(300);
  wait_quiet();
endtask

// ==========================================================================
// Maintenance kills
// ==========================================================================

task automatic test_maint();
  line_addr_t q [$];
  idx_entry_t e;
  int         s [8];

  auto_events    = 1;
  cand_ready_pct = 0;
  for (int i = 0; i < 8; i++) begin
    run_addrs(110 + i, 40, q);
    record_run(i % 4, 1100 + 10 * i, q, 0, e);
    e.asid          = asid_t'(16'h100 + i % 2);
    idx_map[e.addr] = e;
    trigger_stream(i / 2, e, s[i]);
    // A core has one stream waiting for its first line, so the walk reaches
    // a recorded address before the next trigger of the core. The address
    // is still queued, because a requested one would be pending.
    tick(20);
    do_lookup(i / 2, q[3]);
    tick(2);
  end
  cand_ready_pct = 50;
  tick(10);

  // ASID flush kills matches
  mt.flush_use_asid = 1'b1;
  mt.flush_asid     = 16'h101;
  mt.flush          = 1'b1;
  flush_start_req   = 1;
  tick(2);
  for (int i = 0; i < 8; i++) begin
    check(dut.active[s[i]] == (i % 2 == 0), $sformatf(
          "flush left stream %0d active %0b", s[i], dut.active[s[i]]));
  end
  mt          = '0;

  // Drain of core 2
  mt.drain[2] = 1'b1;
  tick(2);
  for (int i = 0; i < 8; i += 2) begin
    bit dead;
    dead = (i / 2 == 2) || (i % 4 == 2);
    check(dut.active[s[i]] == !dead, $sformatf(
          "drain left stream %0d active %0b", s[i], dut.active[s[i]]));
  end

  // New streams while draining
  run_addrs(130, 40, q);
  record_run(0, 1300, q, 0, e);
  trigger_stream(2, e, s[0]);
  tick(2);
  check(dut.active[s[0]], "stream refused during a drain level");
  mt.drain[2]  = 1'b0;

  // Prefetch disable kills
  pf_active[2] = 1'b0;
  tick(2);
  check(!dut.active[s[0]], "prefetch disable left a stream");
  pf_active[2] = 1'b1;

  // Invalidate-all kills everything
  run_addrs(131, 40, q);
  record_run(1, 1310, q, 0, e);
  trigger_stream(1, e, s[1]);
  inv_all_req = 1;
  tick(2);
  for (int i = 0; i < NumStreams; i++) check(!dut.active[i], "invalidate-all left a stream");
  tick(300);
  wait_quiet();
endtask

// ==========================================================================
// Dependent 40-leaf chain
// ==========================================================================

task automatic test_r6_chain(int la = 8, int hit_wait = 12, int late_wait = 20);
  line_addr_t q        [$];
  line_addr_t open     [$];
  idx_entry_t e;
  int         s;
  int         trig0;
  int         started0;
  int         killed0;

  coherent_pbuf = 1;
  llc_latency   = 60;
  lookahead[1]  = 5'(la);
  run_addrs(140, 63, q);
  hist_write(0, 1400, 0, q[0:59]);
  open = '{q[60], q[61], q[62]};
  hist_write(0, 1405, 0, open, 1'b1);
  e               = make_entry(q[0], 0, 1400, 0, q[1], q[2]);
  idx_map[e.addr] = e;
  trig0           = model.m_cnt_trig[1];
  started0        = model.m_cnt_started[1];
  killed0         = model.m_cnt_killed[1];

  // Core walks the chain
  for (int i = 0; i < 40; i++) begin
    int wait_cycles;
    do_lookup(1, q[i]);
    tick();
    if (lookup[1].hit) wait_cycles = hit_wait;
    else if (lookup[1].pending) begin
      wait_cycles = late_wait;
    end else begin
      wait_cycles = llc_latency;
    end
    tick(wait_cycles);
  end
  tick(100);
  s = (alloc_log.size() != 0) ? alloc_log[0].stream : 0;
  check(alloc_log.size() == 1, $sformatf("%0d streams started, expected 1", alloc_log.size()));
  check(dut.active[s], "chain stream was killed");
  check(model.m_cnt_trig[1] - trig0 == 1, $sformatf(
        "%0d triggers, expected 1", model.m_cnt_trig[1] - trig0));
  check(model.m_cnt_killed[1] == killed0, "a stream was killed");
  check(model.m_cnt_started[1] - started0 == 1, "duplicate stream started");

  // Evict until idle
  for (int round = 0; round < 100 && (dut.qcount[s] != 0 || issued_of(s) != 0); round++) begin
    pbuf_flush_all();
    tick(30);
  end
  coherent_pbuf = 0;
  check(issued_of(s) == 0, $sformatf("issued count %0d at the end, expected 0", issued_of(s)));
  begin
    int lines;
    lines = 0;
    foreach (issued_log[i]) if (issued_log[i].stream == s) lines++;
    check(lines == ev_delivered[s], $sformatf(
          "%0d lines issued, %0d ending events", lines, ev_delivered[s]));
  end
  check(dut.active[s], "chain stream was killed at the end");
  $display("chain: %0d heads, %0d candidates, %0d queue-late lookups", head_count,
           cand_log[s].size(), model.m_cnt_late[1]);
endtask

// ==========================================================================
// Detached lines
// ==========================================================================

// Held lines of stream
function automatic int held_lines(int c, int s);
  int n;
  n = 0;
  foreach (pbuf_model[c][a]) if (pbuf_model[c][a].stream == s && !pbuf_model[c][a].drop) n++;
  return n;
endfunction

// Lookahead 2. The core holds both stored successors in its L1 and never
// looks them up, so they stay valid in the buffer. Its next miss advances the
// stream late, which detaches them, and the walk goes on hitting.
task automatic test_p1_l1_lines();
  line_addr_t q    [$];
  idx_entry_t e;
  int         s;
  int         hits;
  int         late;

  coherent_pbuf = 1;
  llc_latency   = 20;
  lookahead[0]  = 5'd2;
  run_addrs(150, 40, q);
  record_run(0, 1500, q, 0, e);
  trigger_stream(0, e, s);
  tick(60);
  check(cand_log[s].size() == 1 && head_count == 1, $sformatf(
        "%0d heads and %0d candidates before the walk, expected 1 and 1",
        head_count,
        cand_log[s].size()
        ));
  check(held_lines(0, s) == 2, $sformatf(
        "%0d stored successors held in the buffer, expected 2", held_lines(0, s)));

  // First miss late, then hits
  hits = 0;
  late = 0;
  for (int i = 3; i < 30; i++) begin
    do_lookup(0, q[i]);
    tick();
    if (lookup[0].hit) hits++;
    else if (lookup[0].pending) late++;
    tick(40);
  end
  // Candidates never wait in the arbiter here, so the advance skips nothing
  check(model.m_cnt_late[0] == 1, $sformatf(
        "%0d late advances in the walk, expected 1", model.m_cnt_late[0]));
  check(hits == 26 && late == 0, $sformatf(
        "%0d hits and %0d pending lines in the walk of 26 lines after the advance", hits, late));
  check(dut.active[s], "walked stream was killed");

  // Late detached evictions
  pbuf_flush_all();
  tick(30);
  check(dut.active[s], "stream killed by the evictions");
  check(issued_of(s) == held_lines(0, s), $sformatf(
        "%0d lines held after the evictions, %0d in the buffer", issued_of(s), held_lines(0, s)));
  for (int round = 0; round < 100 && (dut.qcount[s] != 0 || held_lines(0, s) != 0); round++) begin
    pbuf_flush_all();
    tick(30);
  end
  coherent_pbuf = 0;
  wait_quiet();
endtask

// A stream that deepened on the demand's path, is advanced late and then left
// issues exactly its depth in further lines and stops, even after its
// detached lines are evicted. With find_detached set the demand hits one
// detached line after leaving, which lets the stream issue two more.
task automatic test_p1_off_path(bit find_detached = 0);
  line_addr_t q        [$];
  idx_entry_t e;
  int         s;
  int         depth;
  int         lines;
  int         hits;
  int         extra;
  longint     advanced;

  coherent_pbuf      = 1;
  llc_latency        = 20;
  lookahead[0]       = 5'd16;
  cfg.kill_threshold = 4'd0;
  run_addrs(160, 60, q);
  record_run(0, 1600, q, 0, e);
  trigger_stream(0, e, s);

  // Depth rises to 8
  hits = 0;
  for (int i = 1; i <= 6; i++) begin
    tick(40);
    do_lookup(0, q[i]);
    tick();
    if (lookup[0].hit) hits++;
  end
  check(hits == 6, $sformatf("%0d hits on the path, expected 6", hits));
  tick(40);
  check(held_lines(0, s) == 8, $sformatf(
        "%0d unconfirmed lines at depth 8, expected 8", held_lines(0, s)));

  // Skip, then leave path
  depth = 2 + hits + 1;
  extra = 0;
  do_lookup(0, dut.front[s][1]);
  tick();
  advanced = cyc;
  check(lookup[0].valid && !lookup[0].hit && !lookup[0].pending, "skip lookup not a plain miss");
  for (int i = 0; i < 40; i++) begin
    tick(9);
    if (find_detached && i == 20) begin
      do_lookup(0, q[7]);
      tick();
      check(lookup[0].hit, "detached line not hit");
      depth++;
      extra = 1;
    end else begin
      do_lookup(0, la_of(5000 + i));
    end
  end
  tick(200);
  lines = 0;
  foreach (issued_log[i]) if (issued_log[i].stream == s && issued_log[i].cycle >= advanced) lines++;
  check(int'(dut.depth[s]) == depth, $sformatf("depth %0d, expected %0d", dut.depth[s], depth));
  check(lines == depth + extra, $sformatf(
        "%0d lines issued after the stream left the path, expected %0d", lines, depth + extra));

  // Evictions confirm nothing
  pbuf_flush_all();
  tick(200);
  lines = 0;
  foreach (issued_log[i]) if (issued_log[i].stream == s && issued_log[i].cycle >= advanced) lines++;
  check(lines == depth + extra, $sformatf(
        "%0d lines after the evictions, expected %0d", lines, depth + extra));
  check(dut.active[s] && dut.qcount[s] != 0, "stream has nothing left to hold back");
  coherent_pbuf = 0;
  wait_quiet();
endtask

// ==========================================================================
// Mismatch count on a late walk
// ==========================================================================

// Kill threshold 4, lookahead 8, LLC latency 60. The core walks the stream's
// path with misses 10 cycles apart and misses one unrelated line between
// each two, so the first path lines are found pending, and the stream must
// outlive the unrelated misses. The same holds when the core skips ahead on
// the path, which advances the stream late. Once the demand has stopped, four
// unrelated misses in a row must still kill it.
task automatic test_late_clears_mismatch();
  line_addr_t q         [$];
  idx_entry_t e;
  int         s;
  int         hits;
  int         pending;
  int         late0;
  int         late1;
  int         kills0;
  int         unrelated;
  int         lost;

  coherent_pbuf = 1;
  llc_latency   = 60;
  lost          = 0;
  run_addrs(170, 120, q);
  record_run(0, 1700, q, 0, e);
  trigger_stream(0, e, s);
  late0     = model.m_cnt_late[0];

  // Walk with unrelated misses
  hits      = 0;
  pending   = 0;
  unrelated = 0;
  for (int i = 1; i <= 12; i++) begin
    int late_before;
    bit found;
    late_before = model.m_cnt_late[0];
    do_lookup(0, q[i]);
    tick();
    found = lookup[0].hit || lookup[0].pending;
    if (lookup[0].hit) hits++;
    else if (lookup[0].pending) pending++;
    tick(2);
    if (!found && model.m_cnt_late[0] == late_before) lost++;
    tick(2);
    do_lookup(0, la_of(6000 + i));
    tick();
    unrelated++;
    if (unrelated == 4) begin
      check(hits == 0, $sformatf("%0d path hits before the fourth unrelated miss", hits));
      // A path miss on a kept or queued address is late even when it also
      // finds its line pending, so none of the four is a mismatch. The
      // addresses skipped after the late match of the second successor stay
      // kept through the burst that follows.
      check(lost == 0, $sformatf(
            "%0d of 4 path misses neither pending nor late before the fourth unrelated miss", lost
            ));
      check(dut.active[s], "stream killed at the fourth unrelated miss of a late walk");
    end
    tick(4);
  end
  late1 = model.m_cnt_late[0];
  do_lookup(0, q[13]);
  tick();
  check(lookup[0].hit || lookup[0].pending || model.m_cnt_late[0] != late1,
        "last path miss of the walk confirmed nothing");
  check(dut.active[s], "stream killed by unrelated misses of a late walk");

  // Skips ahead on path
  tick(100);
  late1 = model.m_cnt_late[0];
  for (int i = 0; i < 4; i++) begin
    check(dut.qcount[s] != 0, "no queued address to skip to");
    do_lookup(0, dut.front[s][0]);
    tick(10);
    do_lookup(0, la_of(6050 + i));
    tick(10);
  end
  check(model.m_cnt_late[0] - late1 == 4, $sformatf(
        "%0d late advances of 4 skips", model.m_cnt_late[0] - late1));
  do_lookup(0, dut.front[s][0]);
  tick();
  check(dut.active[s], "stream killed by unrelated misses between late advances");
  check(model.n_kills_mismatch == 0, "a stream was killed on its mismatch count");

  // Unrelated misses only
  tick(100);
  kills0 = model.n_kills_mismatch;
  for (int i = 0; i < 3; i++) begin
    do_lookup(0, la_of(6100 + i));
    tick(3);
  end
  check(dut.active[s], "stream killed before the kill threshold");
  do_lookup(0, la_of(6103));
  tick(3);
  check(!dut.active[s], "stream not killed at the kill threshold");
  check(model.n_kills_mismatch == kills0 + 1, $sformatf(
        "%0d mismatch kills, expected 1", model.n_kills_mismatch - kills0));
  $display("late walk: %0d path hits, %0d pending, %0d late advances", hits, pending,
           model.m_cnt_late[0] - late0);

  for (int round = 0; round < 100 && held_lines(0, s) != 0; round++) begin
    pbuf_flush_all();
    tick(30);
  end
  coherent_pbuf = 0;
  wait_quiet();
endtask

// ==========================================================================
// Random traffic
// ==========================================================================

// Lookup address
function automatic line_addr_t random_addr(int c, ref line_addr_t pool[$]);
  int pick;
  int s;
  pick = urange(0, 9);
  if (pick == 0) return la_of(urange(0, 5000));
  if (pick < 5) begin
    s = c * Spc + urange(0, Spc - 1);
    if (dut.active[s] && dut.qcount[s] != 0) begin
      return dut.front[s][urange(0, (dut.qcount[s]>4)?3 : int'(dut.qcount[s])-1)];
    end
  end
  return pool[urange(0, pool.size()-1)];
endfunction

task automatic test_random();
  line_addr_t pool   [$];
  int         runs;
  int         cycles;

  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
  auto_events        = 1;
  cand_ready_pct     = 60;
  hist_ready_pct     = 70;
  hist_lat_min       = 1;
  hist_lat_max       = 30;
  ev_lat_min         = 1;
  ev_lat_max         = 80;
  cfg.kill_threshold = 4'(urange(0, 6));

  // Recorded runs, every ring
  runs               = 24;
  for (int r = 0; r < runs; r++) begin
    line_addr_t q    [$];
    idx_entry_t e;
    int         len;
    int         ring;
    len  = urange(6, 50);
    ring = r % NumCores;
    run_addrs(200 + r, len, q);
    hist_write(ring, 2000 + 10 * r, 0, q, urange(0, 3) == 0);
    if (urange(0, 3) == 0) hist_close(ring, 2000 + 10 * r + (len - 1) / SlotsPerLine);
    for (int p = 0; p + 2 < len; p += urange(1, 6)) begin
      e = make_entry(
          q[p],
          ring,
          2000 + 10 * r + p / SlotsPerLine,
          p % SlotsPerLine,
          q[p+1],
          q[p+2],
          urange(
              0, 9
          ) == 0 ? urange(
              0, 1
          ) : 2,
          asid_t'(urange(
              0, 3
          )),
          vmid_t'(urange(
              0, 1))
      );
      idx_map[e.addr] = e;
    end
    foreach (q[i]) pool.push_back(q[i]);

    // Stale, wrong tag, error
    if (urange(0, 5) == 0) begin
      longint k;
      k = hkey(ring, 2000 + 10 * r + urange(0, (len - 1) / SlotsPerLine));
      case (urange(
          0, 2
      ))
        0:       hmem[k].status = HistStale;
        1:       hmem[k].tag = hmem[k].tag + 1'b1;
        default: hmem[k].status = HistError;
      endcase
    end
  end

  for (int t = 0; t < cycles; t++) begin
    for (int c = 0; c < NumCores; c++) begin
      if (urange(0, 99) < 30) begin
        int pick;
        bit hit;
        bit pend;
        pick = urange(0, 99);
        hit  = (pick < 15);
        pend = (pick >= 15 && pick < 25);
        do_lookup(c, random_addr(c, pool), hit, pend);
      end
    end
    if (urange(0, 999) == 0) begin
      idx_entry_t e;
      line_addr_t a;
      a = pool[urange(0, pool.size()-1)];
      if (idx_map.exists(a)) begin
        e = idx_map[a];
        do_start(urange(0, NumCores - 1), e);
      end
    end
    if (urange(0, 199) == 0) lookahead[urange(0, NumCores-1)] = 5'(urange(1, 16));
    if (urange(0, 2999) == 0) inv_all_req = 1;
    if (urange(0, 1999) == 0) begin
      mt.flush_use_asid = 1'b1;
      mt.flush_asid     = asid_t'(urange(0, 3));
      mt.flush          = 1'b1;
      flush_start_req   = 1;
    end
    if (mt.flush && urange(0, 49) == 0) mt.flush = 1'b0;
    if (urange(0, 2999) == 0) mt.drain[urange(0, NumCores-1)] = 1'b1;
    if (mt.drain != '0 && urange(0, 99) == 0) mt.drain = '0;
    if (urange(0, 1999) == 0) pf_active[urange(0, NumCores-1)] = 1'b0;
    if (pf_active != '1 && urange(0, 49) == 0) pf_active = '1;
    if (urange(0, 999) == 0) cfg.kill_threshold = 4'(urange(0, 6));
    tick();
  end
  mt        = '0;
  pf_active = '1;
  wait_quiet(20000);
  for (int i = 0; i < NumStreams; i++) begin
    check(issued_of(i) == 0, $sformatf("stream %0d issued count %0d at the end", i, issued_of(i)));
  end
endtask

// ==========================================================================
// Reads at and beyond the open line
// ==========================================================================

// One stream starts in the line before core 0's open line and one in core
// 1's open line, each with room to read ahead. The reads beyond the open
// lines are answered as not yet written, which kills neither. Once the lines
// close, the next confirmations let both streams read on.
task automatic test_v1_open_line();
  line_addr_t q          [$];
  line_addr_t r          [$];
  line_addr_t part       [$];
  line_addr_t want       [$];
  idx_entry_t e;
  int         s;
  int         t;
  int         unwritten0;
  longint     k;

  auto_events  = 1;
  events_used  = 1;
  ev_lat_min   = 150;
  ev_lat_max   = 250;
  lookahead[0] = 5'd16;
  lookahead[1] = 5'd16;
  unwritten0   = model.n_unwritten;
  run_addrs(180, 30, q);
  run_addrs(181, 30, r);
  hist_write(0, 700, 0, q[0:11]);
  part = q[12:15];
  hist_write(0, 701, 0, part, 1'b1);
  part = r[0:5];
  hist_write(1, 710, 0, part, 1'b1);
  e = make_entry(q[0], 0, 700, 0, q[1], q[2]);
  trigger_stream(0, e, s);
  e = make_entry(r[0], 1, 710, 0, r[1], r[2]);
  trigger_stream(1, e, t);
  tick(100);
  check(dut.active[s] && dut.active[t], "stream killed at an open line");
  check(model.n_kills_hist == 0, "history kill at an open line");
  check(model.n_unwritten > unwritten0, "no read answered as not yet written");

  // Close lines, open next
  k = hkey(0, 701);
  for (int i = 16; i < 24; i++) hmem[k].slot[i-12] = q[i];
  hmem[k].filled   = SlotsPerLine;
  hmem[k].from_mem = 1'b1;
  part             = q[24:26];
  hist_write(0, 702, 0, part, 1'b1);
  k = hkey(1, 710);
  for (int i = 6; i < 12; i++) hmem[k].slot[i] = r[i];
  hmem[k].filled   = SlotsPerLine;
  hmem[k].from_mem = 1'b1;
  part             = r[12:13];
  hist_write(1, 711, 0, part, 1'b1);
  for (int round = 0; round < 8; round++) tick(250);

  for (int i = 2; i < 27; i++) want.push_back(q[i]);
  expect_list("stream from the line before the open line", cand_log[s], want);
  want.delete();
  for (int i = 2; i < 14; i++) want.push_back(r[i]);
  expect_list("stream from the open line", cand_log[t], want);
  check(dut.active[s] && dut.active[t], "stream killed after its line closed");
  check(model.n_kills_hist == 0, "history kill after the lines closed");
  wait_quiet(4000);
endtask

// ==========================================================================
// Read tokens across a reallocation
// ==========================================================================

// The first line of a stream answers stale while its second read is held
// back. The stale answer kills the stream, its context is reallocated to a
// stream of another VMID and ring, and then the held answer returns OKAY. The
// new stream must ignore it and prefetch only its own history.
task automatic test_v2_token();
  line_addr_t q        [$];
  line_addr_t r        [$];
  line_addr_t want     [$];
  idx_entry_t e;
  int         s;
  int         t;
  int         held;
  int         ignored0;
  int         seen0;
  gen_t       old_gen;

  hist_lat_min = 20;
  hist_lat_max = 20;
  run_addrs(190, 36, q);
  record_run(2, 800, q, 0, e);
  hmem[hkey(2, 800)].status = HistStale;
  trigger_stream(3, e, s);
  old_gen = dut.gen[s];

  // Hold answer of 801
  tick(12);
  held = 0;
  foreach (hpend[i]) begin
    if (int'(hpend[i].req.stream) == s && hpend[i].req.seq == 801) begin
      hpend[i].due = cyc + 200;
      held++;
    end
  end
  check(held == 1, $sformatf("%0d reads of line 801 in flight, expected 1", held));
  tick(30);
  check(!dut.active[s], "stream survived a stale first line");

  // Other VMID and ring
  ignored0 = model.n_ignored;
  seen0    = cand_log[s].size();
  run_addrs(191, 36, r);
  record_run(1, 900, r, 0, e);
  e.vmid = 16'h33;
  trigger_stream(3, e, t);
  check(t == s, $sformatf("reallocation took stream %0d, expected %0d", t, s));
  check(dut.gen[t] != old_gen, "generation unchanged");
  auto_events = 1;
  events_used = 1;
  tick(300);
  check(model.n_ignored > ignored0, "held answer not seen");
  check(cand_log[t].size() > seen0 + 10, "new stream did not follow its own history");
  for (int i = seen0; i < cand_log[t].size(); i++) begin
    foreach (q[j]) check(cand_log[t][i] != q[j], "new stream prefetched the old stream's history");
  end
  auto_events = 1;

  // Lines taken before the events were automatic have none of their own
  wait_quiet();
  for (int i = issued_of(t); i > 0; i--) send_event(3, 2, EvEvicted, t, dut.gen[t]);
  wait_quiet();
endtask

// ==========================================================================
// Late advance over the whole front
// ==========================================================================

// The demand misses on the fourth queued address, which removes the whole
// front, and in the next cycle on the address after it. The second miss must
// match the refilled front: late, and no trigger.
task automatic test_v3_late_front();
  line_addr_t q     [$];
  idx_entry_t e;
  int         s;
  int         late0;
  int         trig0;

  cand_ready_pct = 0;
  run_addrs(195, 36, q);
  hist_write(2, 950, 0, q);
  e = make_entry(q[0], 2, 950, 0, q[1], q[2]);
  start_stream(2, e, s);
  tick(40);

  // The first successor is chosen and kept, so q[2] to q[5] are the front
  check(dut.front[s][3] == q[5], "front before the advance");
  late0 = model.m_cnt_late[2];
  trig0 = model.m_cnt_trig[2];
  do_lookup(2, q[5]);
  tick();
  do_lookup(2, q[6]);
  tick();
  tick(3);
  check(model.m_cnt_late[2] - late0 == 2, $sformatf(
        "%0d late advances, expected 2", model.m_cnt_late[2] - late0));
  check(model.m_cnt_trig[2] == trig0, "miss on the next address triggered");
  check(dut.front[s][0] == q[7+skip_dist(2)], "front after the two advances and the skip");
  release_and_drain(200);
endtask

// ==========================================================================
// First lines ahead of read-ahead
// ==========================================================================

// One trigger per core, two per cycle, while the combiner takes no request. Once
// it takes them, every first line must be requested before any read-ahead.
task automatic test_v4_first_line();
  line_addr_t q          [$];
  idx_entry_t e;
  int         prior;
  int         start;
  int         firsts;
  bit         ahead_seen;

  hist_ready_pct = 0;
  tick(2);
  prior = alloc_log.size();
  start = model.hreq_log.size();
  // A core has one stream waiting for its first line at a time, so one
  // trigger per core
  for (int i = 0; i < NumCores; i++) begin
    run_addrs(200 + i, 40, q);
    record_run(i % NumCores, 1200 + 10 * i, q, 0, e);
    idx_map[e.addr] = e;
    do_lookup(i % NumCores, e.addr);
    if (i % 2 == 1) tick();
  end
  tick(10);
  check(alloc_log.size() == prior + NumCores, $sformatf(
        "%0d streams started, expected %0d", alloc_log.size() - prior, NumCores));
  hist_ready_pct = 100;
  tick(80);
  firsts     = 0;
  ahead_seen = 0;
  for (int i = start; i < model.hreq_log.size(); i++) begin
    if (model.hreq_log[i].first) begin
      firsts++;
      check(!ahead_seen, $sformatf(
            "first line of stream %0d requested after a read-ahead", model.hreq_log[i].stream));
    end else begin
      ahead_seen = 1;
    end
  end
  check(firsts == NumCores, $sformatf("%0d first lines requested, expected %0d", firsts, NumCores));
  check(ahead_seen, "no read-ahead requested");
  auto_events = 1;
  tick(300);
  wait_quiet();
endtask

// ==========================================================================
// Lines held after late advances
// ==========================================================================

// Lookahead 4 and no event at all: each late advance detaches the lines
// issued so far and lets the stream issue again, but the lines it holds,
// detached ones included, stop at twice the lookahead. Evictions of held
// lines let it go on.
task automatic test_detach_bound();
  line_addr_t q     [$];
  idx_entry_t e;
  int         s;
  int         lines;

  lookahead[0] = 5'd4;
  run_addrs(220, 60, q);
  record_run(0, 1400, q, 0, e);
  trigger_stream(0, e, s);
  tick(20);
  for (int i = 0; i < 4; i++) begin
    check(dut.qcount[s] != 0, "no queued address to advance to");
    do_lookup(0, dut.front[s][0]);
    tick(20);
  end
  lines = 0;
  foreach (issued_log[i]) if (issued_log[i].stream == s) lines++;
  check(lines == 8, $sformatf("%0d lines held after four late advances, expected 8", lines));
  check(int'(dut.held[s]) == 8, $sformatf("held count %0d, expected 8", dut.held[s]));

  // Evictions free room
  for (int i = 0; i < 4; i++) send_event(0, 2, EvEvicted, s, dut.gen[s]);
  tick(20);
  lines = 0;
  foreach (issued_log[i]) if (issued_log[i].stream == s) lines++;
  check(lines == 12, $sformatf("%0d lines after four evictions, expected 12", lines));
  auto_events = 1;
  for (int i = 0; i < 8; i++) send_event(0, 2, EvEvicted, s, dut.gen[s]);
  tick(200);
  wait_quiet();
endtask

// ==========================================================================
// Allocation cycle rules
// ==========================================================================

// Late and triggers ahead
task automatic watch_lookup(int c, int n, output int late, output int trigs);
  late  = 0;
  trigs = 0;
  repeat (n) begin
    tick();
    late += int'(cnt[c].late);
    trigs += int'(trig[c].valid);
  end
endtask

// A miss that is queued in two streams of its core kills the younger one and
// advances the older, and adds one to the core's late count. The second start
// comes after the first stream's first line, because a core has one stream
// waiting for its first line at a time.
task automatic test_p18_late_once();
  line_addr_t qa     [$];
  line_addr_t qb     [$];
  idx_entry_t e;
  int         sa;
  int         sb;
  int         late;
  int         trigs;
  int         kills0;

  cand_ready_pct = 0;
  run_addrs(230, 36, qa);
  run_addrs(231, 36, qb);
  qb[3] = qa[3];
  record_run(0, 2300, qa, 0, e);
  start_stream(2, e, sa);
  tick(20);
  check(!dut.first_out[sa], "first line of the first stream not answered");
  record_run(1, 2310, qb, 0, e);
  start_stream(2, e, sb);
  tick(30);
  check(sa != sb && dut.active[sa] && dut.active[sb], "two streams not running on core 2");

  // The first stream's first successor is its chosen candidate and kept
  check(dut.front[sa][1] == qa[3] && dut.front[sb][2] == qa[3],
        "the shared address is not queued in both streams");
  kills0 = model.n_kills_dup;
  do_lookup(2, qa[3]);
  watch_lookup(2, 4, late, trigs);
  check(late == 1, $sformatf("one lookup added %0d to the late count", late));
  check(trigs == 0, "a queued address triggered");
  check(dut.active[sa] && !dut.active[sb], "the younger stream on the walk was not the one killed");
  check(model.n_kills_dup == kills0 + 1, "duplicate kill not seen by the model");
  check(dut.front[sa][0] == qa[4+skip_dist(2)], "older stream not advanced past the shared address");

  release_and_drain(300);
endtask

// A stream killed by a flush still matches a lookup seen in its kill cycle.
// From the next cycle on its addresses match nothing and are triggers.
task automatic test_p19_killed_no_match();
  line_addr_t q     [$];
  idx_entry_t e;
  int         s;
  int         late;
  int         trigs;

  cand_ready_pct = 0;
  run_addrs(240, 36, q);
  record_run(0, 2400, q, 0, e);
  e.asid = 16'h0240;
  start_stream(1, e, s);
  tick(30);
  check(cand[1].valid && cand[1].addr == q[1] && dut.front[s][0] == q[2],
        "first successor not chosen");

  mt.flush          = 1'b1;
  mt.flush_use_asid = 1'b1;
  mt.flush_asid     = 16'h0240;
  flush_start_req   = 1;
  do_lookup(1, q[2]);
  watch_lookup(1, 3, late, trigs);
  check(!dut.active[s], "flush left the stream active");
  check(dut.qcount[s] == '0, "killed stream kept queued addresses");
  check(late == 1 && trigs == 0, $sformatf(
        "lookup in the kill cycle: late %0d, triggers %0d, expected 1 and 0", late, trigs));

  for (int i = 3; i <= 5; i++) begin
    do_lookup(1, q[i]);
    watch_lookup(1, 3, late, trigs);
    check(late == 0 && trigs == 1, $sformatf(
          "queued address %0d of the killed stream: late %0d, triggers %0d, expected 0 and 1",
          i,
          late,
          trigs
          ));
  end
  mt = '0;
  release_and_drain(100);
endtask

// In the allocation cycle the new stream takes the allocation row alone.
// A lookup matches the old occupant's queue, and the old occupant's events
// and take are not counted for the new stream.
task automatic test_p8_alloc_cycle();
  line_addr_t q         [$];
  idx_entry_t e;
  int         s         [4];
  int         t;
  int         late;
  int         trigs;
  int         prior;
  gen_t       old_gen;
  line_addr_t old_front;

  // Head counted once
  cand_ready_pct = 0;
  run_addrs(250, 36, q);
  record_run(0, 2500, q, 0, e);
  trigger_stream(1, e, t);
  check(head_count == 1, "trigger did not issue the first successor");
  check(
      int'(dut.ahead[t]) == 1 && int'(dut.held[t]) == 1, $sformatf(
      "after a head, run-ahead %0d and unresolved %0d, expected 1 and 1", dut.ahead[t], dut.held[t]
      ));

  // Core 0 contexts busy
  cand_ready_pct = 100;
  for (int i = 0; i < 4; i++) begin
    run_addrs(251 + i, 36, q);
    record_run(1 + i % 3, 2510 + 10 * i, q, 0, e);
    start_stream(0, e, s[i]);
    // First line answered, so the next start takes a context of its own
    tick(20);
  end
  tick(40);
  cand_ready_pct = 0;
  tick(4);
  for (int i = 0; i < 4; i++) begin
    check(int'(dut.held[s[i]]) == 2, $sformatf(
          "stream %0d holds %0d lines before the reallocation, expected 2", s[i], dut.held[s[i]]));
  end

  // Start, lookup and hit
  old_gen   = dut.gen[s[0]];
  old_front = dut.front[s[0]][2];
  run_addrs(255, 36, q);
  record_run(0, 2550, q, 0, e);
  prior = alloc_log.size();
  do_start(0, e);
  do_lookup(0, old_front);
  send_event(0, 0, EvUsed, s[0], old_gen);
  tick();
  check(alloc_log.size() == prior + 1 && alloc_log[prior].stream == s[0],
        "start did not take the oldest context");
  check(int'(dut.ahead[s[0]]) == 0 && int'(dut.held[s[0]]) == 0 && int'(dut.depth[s[0]]) == 2,
        $sformatf(
        "new stream run-ahead %0d, unresolved %0d, depth %0d, expected 0, 0, 2",
        dut.ahead[s[0]],
        dut.held[s[0]],
        dut.depth[s[0]]
        ));
  check(int'(dut.qcount[s[0]]) == 2 && dut.front[s[0]][0] == q[1],
        "new stream queue is not its two stored successors");
  late  = int'(cnt[0].late);
  trigs = int'(trig[0].valid);
  check(late == 1 && trigs == 0, $sformatf(
        "lookup on the old queue in the allocation cycle: late %0d, trigger %0d, expected 1 and 0",
        late,
        trigs
        ));

  release_and_drain(300);
endtask

// Lines snooped ahead of the demand match nothing, so the later misses count as
// mismatches and kill the stream.
task automatic test_p10_snooped_ahead();
  line_addr_t q     [$];
  idx_entry_t e;
  int         s;
  int         late;
  int         trigs;

  cfg.kill_threshold = 4'd2;
  run_addrs(260, 36, q);
  record_run(0, 2600, q, 0, e);
  start_stream(3, e, s);
  tick(30);
  check(cand_log[s].size() == 2 && cand_log[s][0] == q[1] && cand_log[s][1] == q[2],
        "a new stream did not issue exactly its two stored successors");

  // Both successors hit, the walk reaches q[3], and the stream issues on
  // until q[5] and q[6] are no longer kept
  send_event(3, 0, EvUsed, s, dut.gen[s]);
  tick();
  send_event(3, 0, EvUsed, s, dut.gen[s]);
  tick(10);
  do_lookup(3, q[3]);

  // Lines taken from here are requested, so that later choices push them
  // out. A hit on the line of q[4] lets the stream run past q[9], because
  // the unrequested lines held it at four kept addresses before the advance.
  auto_requests = 1;
  tick(10);
  send_event(3, 0, EvUsed, s, dut.gen[s]);
  tick(30);
  check(!dut.catching[s] && cand_log[s].size() >= 10, $sformatf(
        "stream did not issue past q[9]: %0d lines taken, catching %0d", cand_log[s].size(),
        dut.catching[s]));
  send_event(3, 1, EvSnooped, s, dut.gen[s]);
  tick();
  send_event(3, 1, EvSnooped, s, dut.gen[s]);
  tick(4);

  do_lookup(3, q[5]);
  watch_lookup(3, 3, late, trigs);
  check(dut.active[s] && trigs == 1 && late == 0, "first snooped line's miss is no mismatch");
  do_lookup(3, q[6]);
  watch_lookup(3, 3, late, trigs);
  check(!dut.active[s] && trigs == 1 && late == 0,
        "second snooped line's miss did not kill the stream at threshold 2");

  auto_events = 1;
  tick(100);
  wait_quiet();
endtask

// A lookup seen in the cycle after the arbiter took its address, before its
// request can be valid, matches the kept address. It is a late advance and
// no trigger. The drop that follows returns the line as dropped.
task automatic test_p9_taken_lookup();
  line_addr_t q     [$];
  idx_entry_t e;
  int         s;
  int         late;
  int         trigs;
  int         mism;

  cand_ready_pct = 0;
  run_addrs(270, 36, q);
  record_run(0, 2700, q, 0, e);
  start_stream(1, e, s);
  tick(30);
  check(cand[1].valid && cand[1].addr == q[1] && int'(cand[1].stream) == s,
        "first stored successor not offered");

  cand_ready_pct = 100;
  tick();
  cand_ready_pct = 0;
  mism           = model.m_mism[s];
  do_lookup(1, q[1]);
  watch_lookup(1, 3, late, trigs);
  check(cand_log[s].size() == 1 && cand_log[s][0] == q[1], "address not taken by the arbiter");
  check(late == 1 && trigs == 0, $sformatf(
        "lookup of a taken address: late %0d, triggers %0d, expected 1 and 0", late, trigs));
  check(model.m_mism[s] == 0 && mism == 0, "lookup of a taken address raised the mismatch count");
  check(int'(dut.ahead[s]) == 0, "late advance left a run-ahead count");
  // The core's first lookup sets no skip, and q[2] was chosen before the match
  check(skip_dist(1) == 0, $sformatf("skip distance %0d at the core's first lookup", skip_dist(1)));
  check(dut.front[s][0] == q[3], $sformatf(
        "front %h after the late match of a taken address, expected q[3] %h", dut.front[s][0],
        q[3]));
  send_event(1, LaneCandDrop, EvDropped, s, dut.gen[s]);
  tick(3);
  check(int'(dut.ahead[s]) == 0 && int'(dut.held[s]) == 0, "drop did not end the taken line");

  release_and_drain(300);
endtask

// Lines taken before a late advance and dropped after it each lower the run-
// ahead count, so the stream issues one line beyond its depth for each.
function automatic int taken_since(int s, longint from);
  int n;
  n = 0;
  foreach (issued_log[i]) if (issued_log[i].stream == s && issued_log[i].cycle >= from) n++;
  return n;
endfunction

task automatic test_p16_drop_after_advance();
  line_addr_t q        [$];
  idx_entry_t e;
  int         s;
  int         lines;
  longint     advanced;

  lookahead[2]       = 5'd16;
  cfg.kill_threshold = 4'd0;
  run_addrs(280, 36, q);
  record_run(2, 2800, q, 0, e);
  start_stream(2, e, s);
  tick(30);
  check(cand_log[s].size() == 2, "new stream did not take its two stored successors");

  // Late advance, depth 3
  do_lookup(2, q[4]);
  tick();
  advanced = cyc;
  tick(30);
  lines = taken_since(s, advanced);
  check(int'(dut.depth[s]) == 3, $sformatf(
        "depth %0d after the late advance, expected 3", dut.depth[s]));
  check(lines == 3, $sformatf("%0d lines after the late advance, expected the depth 3", lines));

  // Successors dropped after advance
  send_event(2, LaneCandDrop, EvDropped, s, dut.gen[s]);
  tick();
  send_event(2, LaneCandDrop, EvDropped, s, dut.gen[s]);
  tick(2);

  // The three lines taken since are requested, so their kept places free up
  auto_requests = 1;
  tick(30);
  lines = taken_since(s, advanced);
  check(lines == 5, $sformatf(
        "%0d lines after the late advance and two drops, expected depth 3 plus 2", lines));

  auto_events = 1;
  for (int i = 0; i < 5; i++) send_event(2, 2, EvEvicted, s, dut.gen[s]);
  tick(300);
  wait_quiet();
endtask

// Largest held count while ticking
task automatic tick_held(int n, int s, ref int most);
  repeat (n) begin
    tick();
    if (int'(dut.held[s]) > most) most = int'(dut.held[s]);
  end
endtask

// Lookups out of program order at lookahead 4. A lookup ahead of the walk
// advances the stream late over addresses not yet looked up. The lookups it
// overtook then find their lines pending and let the stream run further, and
// a lookup of an address it removed matches nothing. Off the path the stream
// issues at most its depth plus two lines per detached line found, and it
// never holds eight lines or more.
task automatic test_p12_out_of_order();
  line_addr_t q        [$];
  idx_entry_t e;
  int         s;
  int         lines;
  int         late;
  int         trigs;
  int         depth;
  int         most;
  longint     advanced;

  lookahead[1]       = 5'd4;
  cfg.kill_threshold = 4'd0;
  // Taken candidates are requested, so their kept places free up
  auto_requests = 1;
  run_addrs(290, 36, q);
  record_run(3, 2900, q, 0, e);
  start_stream(1, e, s);
  tick(30);
  send_event(1, 0, EvUsed, s, dut.gen[s]);
  tick(30);
  check(cand_log[s].size() == 4, $sformatf(
        "%0d lines before the lookups, expected 4", cand_log[s].size()));

  // Sixth lookup first
  check(dut.front[s][1] == q[6], "sixth address not second in the queue");
  do_lookup(1, q[6]);
  tick();
  advanced = cyc;
  depth    = int'(dut.depth[s]);
  most     = 0;
  for (int i = 2; i <= 4; i++) begin
    tick_held(10, s, most);
    do_lookup(1, q[i], 1'b0, 1'b1);
    send_event(1, 0, EvLate, s, dut.gen[s]);
  end
  tick_held(10, s, most);
  do_lookup(1, q[5]);
  watch_lookup(1, 3, late, trigs);
  check(late == 0 && trigs == 1, $sformatf(
        "lookup of an address removed by the early lookup: late %0d, triggers %0d", late, trigs));
  tick_held(30, s, most);
  lines = taken_since(s, advanced);
  check(lines <= depth + 2 * 3, $sformatf(
        "%0d lines after the early lookup, bound %0d", lines, depth + 2 * 3));
  check(lines > depth, $sformatf(
        "%0d lines after the early lookup, at most the depth %0d", lines, depth));
  check(most < 8, $sformatf("stream held %0d lines at lookahead 4", most));

  auto_events = 1;
  for (int i = 0; i < int'(dut.held[s]); i++) send_event(1, 2, EvEvicted, s, dut.gen[s]);
  tick(300);
  wait_quiet();
endtask

// ==========================================================================
// Stream start behind a fast core
// ==========================================================================

// The core looks up the first successor four cycles after the trigger, while
// its prefetch is on the head path. The lookup is a late match of the new
// stream, not a trigger.
task automatic test_first_succ_cycle4();
  line_addr_t q     [$];
  idx_entry_t e;
  int         late;
  int         trigs;
  int         prior;
  int         s;
  longint     seen0;

  run_addrs(300, 36, q);
  record_run(1, 3000, q, 0, e);
  idx_map[e.addr] = e;
  prior           = alloc_log.size();
  do_lookup(1, q[0]);
  tick();
  seen0 = cyc;
  tick(3);
  do_lookup(1, q[1]);
  watch_lookup(1, 4, late, trigs);
  check(alloc_log.size() == prior + 1 && alloc_log[prior].cycle == seen0 + 2, $sformatf(
        "stream allocated in cycle %0d, trigger lookup seen in cycle %0d",
        alloc_log.size() > prior ? alloc_log[prior].cycle : -1,
        seen0
        ));
  s = (alloc_log.size() == prior + 1) ? alloc_log[prior].stream : 0;
  check(late == 1 && trigs == 0, $sformatf(
        "lookup of the first successor in cycle 4: late %0d, triggers %0d, expected 1 and 0",
        late,
        trigs
        ));
  check(dut.active[s] && dut.confirmed[s], "first successor lookup did not confirm the stream");
  release_and_drain(200);
endtask

// A core walks a recorded run at one lookup every four cycles while the
// arbiter takes one candidate of the core every NumCores/2 cycles. Once the
// stream has caught up, no lookup of the walk is a trigger, and no address is
// taken within the demand rule's window before its lookup (a lookup
// handshaked from the take cycle o to o+2 would drop it).
task automatic test_level_skip();
  line_addr_t q     [          $];
  idx_entry_t e;
  int         grant;
  int         s;
  int         trigs;
  int         takes;
  int         close;
  longint     seen  [line_addr_t];
  int         first;

  grant          = int'(NumCores) / int'(NumLlcPorts);
  coherent_pbuf  = 1;
  llc_latency    = 40;
  lookahead[1]   = 5'd16;
  cand_ready_pct = 0;
  run_addrs(310, 160, q);
  record_run(2, 3100, q, 0, e);
  trigger_stream(1, e, s);
  first = issued_log.size();
  trigs = 0;
  for (int i = 1; i < 140; i++) begin
    do_lookup(1, q[i]);
    for (int k = 0; k < 4; k++) begin
      cand_ready[1] = 1'b0;
      tick();
      if (lookup[1].valid) seen[lookup[1].addr] = cyc;
      if (i >= 20 && trig[1].valid) trigs++;
      // One take per grant period, from the cycle counter
      if ((cyc % longint'(grant)) == 0) cand_ready_pct = 100;
      else cand_ready_pct = 0;
    end
  end
  cand_ready_pct = 0;
  takes          = 0;
  close          = 0;
  for (int i = first; i < issued_log.size(); i++) begin
    if (issued_log[i].is_head || issued_log[i].stream != s) continue;
    takes++;
    if (seen.exists(
            issued_log[i].addr
        ) && seen[issued_log[i].addr] > issued_log[i].cycle &&
            seen[issued_log[i].addr] <= issued_log[i].cycle + 3)
      close++;
  end
  check(dut.active[s], "stream of the walk was killed");
  check(trigs == 0, $sformatf("%0d triggers from the walk after it was caught up", trigs));
  check(takes >= 130 / grant, $sformatf("%0d takes, expected at least %0d", takes, 130 / grant));
  check(close == 0, $sformatf("%0d addresses taken within the demand window of their lookup", close
        ));
  $display("level walk: %0d takes, grant every %0d cycles, skip distance %0d", takes, grant,
           skip_dist(1));
  release_and_drain(300);
  for (int round = 0; round < 100 && held_lines(1, s) != 0; round++) begin
    pbuf_flush_all();
    tick(30);
  end
  coherent_pbuf = 0;
  wait_quiet();
endtask

// A core walks a recorded run, first slowly so that its stream is confirmed
// and runs ahead, then at one lookup every gap cycles, while the arbiter
// gives the core one port turn every turn cycles. The stream falls level with
// the walk and skips ahead, and it must keep taking at least one address per
// take_period cycles. Where the skip distance meets the bound of the
// Operation section, every address it has taken must also be requested before
// the core's lookup of it is handshaked, because the demand rule drops a
// request that comes later.
task automatic test_level_turn(int gap, int turn, int take_period, bit in_time);
  line_addr_t q       [          $];
  idx_entry_t e;
  longint     seen    [line_addr_t];
  int         grant;
  int         s;
  int         first;
  int         takes;
  int         late;
  int         trigs;
  longint     settled;
  longint     finish;

  grant         = turn;
  coherent_pbuf = 1;
  llc_latency   = 40;
  lookahead[1]  = 5'd8;
  turn_period   = grant;
  turn_request.delete();
  run_addrs(350, 240, q);
  record_run(2, 3500, q, 0, e);
  trigger_stream(1, e, s);
  first   = issued_log.size();
  trigs   = 0;
  settled = 0;
  for (int i = 1; i < 230; i++) begin
    do_lookup(1, q[i]);
    for (int k = 0; k < ((i < 20) ? 40 : gap); k++) begin
      tick();
      if (lookup[1].valid) seen[lookup[1].addr] = cyc;
      if (settled != 0 && trig[1].valid) trigs++;
    end
    if (i == 50) settled = cyc;
  end
  finish = cyc;
  takes  = 0;
  late   = 0;
  for (int i = first; i < issued_log.size(); i++) begin
    issue_t t;
    t = issued_log[i];
    if (t.is_head || t.stream != s || t.cycle < settled || !seen.exists(t.addr)) continue;
    if (!turn_request.exists(t.addr)) begin
      err($sformatf("address %h taken in cycle %0d has no request", t.addr, t.cycle));
      continue;
    end
    takes++;
    // The lookup was handshaked two cycles before the stream saw its match
    if (seen[t.addr] - 2 < turn_request[t.addr]) begin
      late++;
      if (late <= 4)
        $display("address %h taken in cycle %0d, requested in cycle %0d, looked up in cycle %0d",
                 t.addr, t.cycle, turn_request[t.addr], seen[t.addr] - 2);
    end
  end
  $display("turns every %0d cycles, a lookup every %0d: %0d takes from cycle %0d to %0d, %0d requested after the lookup, skip distance %0d",
           grant, gap, takes, settled, finish, late, skip_dist(1));
  check(dut.active[s], "stream of the walk was killed");
  check(trigs == 0, $sformatf("%0d triggers from the walk after it settled", trigs));
  check(takes * take_period * 10 >= int'(finish - settled) * 9, $sformatf(
        "%0d takes in %0d cycles, expected one per %0d cycles", takes, finish - settled,
        take_period));
  if (in_time)
    check(late == 0, $sformatf("%0d of %0d taken addresses requested after their lookup", late,
                               takes));
  turn_period = 0;
  release_and_drain(300);
  for (int round = 0; round < 100 && held_lines(1, s) != 0; round++) begin
    pbuf_flush_all();
    tick(30);
  end
  coherent_pbuf = 0;
  wait_quiet();
endtask

// The history reads wait until the core has walked past the successors and
// into the second line. The first line that arrives is compared with the last
// eight lookups, the queue advances past the most recent one found, and the
// next lookups of the walk are late matches.
task automatic test_catch_two_lines();
  line_addr_t q     [$];
  idx_entry_t e;
  int         s;
  int         late;
  int         trigs;
  int         hits0;

  cand_ready_pct = 0;
  hist_ready_pct = 0;
  hist_lat_min   = 6;
  hist_lat_max   = 6;
  run_addrs(320, 60, q);
  record_run(0, 3200, q, 0, e);
  trigger_stream(0, e, s);
  for (int i = 1; i <= 16; i++) begin
    do_lookup(0, q[i]);
    tick(4);
  end
  check(dut.active[s] && dut.catching[s], "stream not catching up while its lines are held");
  hits0          = model.n_catch_hits;
  hist_ready_pct = 100;
  tick(40);
  $display("after catch-up: queue %0d front %h %h kept %h %0b", dut.qcount[s], dut.front[s][0],
           dut.front[s][1], dut.retained[s][0], dut.retained_valid[s]);
  check(model.n_catch_hits > hits0, "no catch-up match in the lines");
  check(dut.active[s] && !dut.catching[s], "stream still catching up after its lines");
  for (int i = 17; i <= 24; i++) begin
    do_lookup(0, q[i]);
    watch_lookup(0, 4, late, trigs);
    check(late == 1 && trigs == 0, $sformatf(
          "lookup %0d after the catch-up: late %0d, triggers %0d", i, late, trigs));
  end
  release_and_drain(200);
endtask

// A stream whose lines hold none of the core's lookups is killed once every
// line it asked for has been compared and its mismatch count has reached the
// threshold. A new trigger of the core then gets a context.
task automatic test_catch_no_match();
  line_addr_t q      [  $];
  line_addr_t r      [  $];
  idx_entry_t e      [Spc];
  idx_entry_t f;
  int         s      [Spc];
  int         t;
  int         kills0;

  cand_ready_pct     = 0;
  cfg.kill_threshold = 4'd4;
  kills0             = model.n_kills_catch;
  for (int i = 0; i < int'(Spc); i++) begin
    run_addrs(330 + i, 36, q);
    record_run(1, 3300 + 10 * i, q, 0, e[i]);
    trigger_stream(3, e[i], s[i]);
    // Both successors found, then the walk goes elsewhere
    do_lookup(3, q[1]);
    tick(4);
    do_lookup(3, q[2]);
    tick(20);
    check(dut.active[s[i]] && dut.confirmed[s[i]] && dut.catching[s[i]],
          "short walk's stream not confirmed and catching up");
  end
  run_addrs(340, 36, r);
  record_run(1, 3400, r, 0, f);
  idx_map[f.addr] = f;
  for (int i = 0; i < 6; i++) begin
    do_lookup(3, la_of(7000 + i));
    tick(4);
  end
  for (int i = 0; i < int'(Spc); i++) check(!dut.active[s[i]], "diverged stream not killed");
  check(model.n_kills_catch == kills0 + int'(Spc), $sformatf(
        "%0d catch-up kills, expected %0d", model.n_kills_catch - kills0, Spc));
  trigger_stream(3, f, t);
  check(t >= 0 && dut.active[t], "new trigger got no context");
  release_and_drain(200);
endtask

// A core has one stream waiting for its first line. A further index hit
// replaces it while it is not confirmed. Once it is confirmed, a miss of the
// core reads no index and allocates nothing, and it counts once in TRIGGERS
// and once in REFUSED.
task automatic test_one_first_line();
  line_addr_t q       [$];
  idx_entry_t e       [3];
  int         s       [3];
  int         refused;
  int         prior;
  int         heads;
  int         triggers;
  int         reads;

  hist_ready_pct = 0;
  cand_ready_pct = 0;
  for (int i = 0; i < 3; i++) begin
    run_addrs(350 + i, 36, q);
    record_run(0, 3500 + 10 * i, q, 0, e[i]);
  end
  trigger_stream(2, e[0], s[0]);
  check(dut.first_out[s[0]], "stream not waiting for its first line");
  refused = model.d_cnt_refused[2];
  trigger_stream(2, e[1], s[1]);
  check(s[1] == s[0], "unconfirmed waiting stream not replaced");
  check(model.d_cnt_refused[2] == refused, "replacement counted as a refusal");

  // The lookup of the new stream's first successor confirms it
  do_lookup(2, e[1].succ0);
  tick(3);
  check(dut.confirmed[s[1]], "first successor lookup did not confirm");
  // Its index hit would be refused, so the miss reads no index and counts
  // as one trigger refused at admission
  prior              = alloc_log.size();
  heads              = head_count;
  reads              = index_reads;
  triggers           = model.d_cnt_trig[2];
  refused            = model.d_cnt_refused[2];
  idx_map[e[2].addr] = e[2];
  do_lookup(2, e[2].addr);
  tick(6);
  check(index_reads == reads, "miss beside a confirmed waiting stream read the index");
  check(alloc_log.size() == prior, "index hit allocated beside a confirmed waiting stream");
  check(head_count == heads, "refused index hit issued its first successor");
  check(model.d_cnt_trig[2] == triggers + 1, $sformatf(
        "%0d triggers counted, expected one", model.d_cnt_trig[2] - triggers));
  check(model.d_cnt_refused[2] == refused + 1, $sformatf(
        "%0d refusals counted, expected one", model.d_cnt_refused[2] - refused));
  check(dut.active[s[1]], "confirmed waiting stream lost");
  hist_ready_pct = 100;
  release_and_drain(200);
endtask

// Four short walks, each a trigger and its two stored successors, go on
// elsewhere, then a long walk starts. The short walks' streams are confirmed
// and catching up, so they are protected, but once their lines have been
// compared without a match they are killed, and the long walk gets a stream
// within its next few lookups.
task automatic test_w3_diverging();
  line_addr_t q          [  $];
  line_addr_t l          [  $];
  idx_entry_t e;
  idx_entry_t f;
  int         s          [Spc];
  longint     quiet_at;
  longint     started_at;
  int         prior;

  cand_ready_pct     = 0;
  cfg.kill_threshold = 4'd4;
  for (int i = 0; i < int'(Spc); i++) begin
    run_addrs(360 + i, 36, q);
    record_run(2, 3600 + 10 * i, q, 0, e);
    trigger_stream(1, e, s[i]);
    do_lookup(1, q[1]);
    tick(4);
    do_lookup(1, q[2]);
    tick(14);
  end

  // The long walk: every address is an index hit until a stream holds it
  run_addrs(370, 80, l);
  for (int i = 0; i < 60; i++) begin
    record_run(3, 3700, l, i, f);
    idx_map[l[i]] = f;
  end
  prior      = alloc_log.size();
  quiet_at   = -1;
  started_at = -1;
  for (int i = 0; i < 60 && started_at < 0; i++) begin
    do_lookup(1, l[i]);
    repeat (4) begin
      tick();
      if (quiet_at < 0 && hpend.size() == 0 && !hist_req.valid) quiet_at = cyc;
      if (started_at < 0 && alloc_log.size() > prior) started_at = cyc;
    end
  end
  check(started_at >= 0, "the long walk got no stream");
  check(quiet_at >= 0 && started_at <= quiet_at + 4 * 4 + 8, $sformatf(
        "long walk started in cycle %0d, the short walks' lines were all back in cycle %0d",
        started_at,
        quiet_at
        ));
  release_and_drain(300);
endtask

// Starts on one core in consecutive cycles with the combiner taking history
// requests at random. A context reallocated in the cycle its staged read is
// taken must not start on that read's line slot.
task automatic test_start_slot_race();
  line_addr_t q [$];
  idx_entry_t e;

  hist_ready_pct = 50;
  cand_ready_pct = 50;
  auto_events    = 1;
  for (int i = 0; i < 400; i++) begin
    run_addrs(400 + i % 40, 36, q);
    record_run(1 + i % 3, 4000 + 10 * (i % 40), q, 0, e);
    do_start(0, e);
    tick(1 + (i % 3));
  end
  hist_ready_pct = 100;
  release_and_drain(300);
endtask

// A kept address ends in the cycle its LLC request is valid or its drop
// arrives. A lookup seen in that cycle still matches it, and a later one finds
// the line pending or, after a snoop, misses and matches nothing of the
// stream, so it is counted late at most once and can be a trigger.
task automatic test_x3_kept_until_request();
  line_addr_t q    [$];
  line_addr_t dropped;
  idx_entry_t e;
  int         s;
  int         late;
  int         trigs;

  cand_ready_pct = 0;
  auto_requests  = 1;
  run_addrs(320, 36, q);
  record_run(1, 3200, q, 0, e);
  trigger_stream(2, e, s);
  tick(30);
  check(s >= 0 && dut.active[s] && cand[2].valid && cand[2].addr == q[2],
        "second stored successor not offered");

  // First successor, requested in the cycle after the allocation and snooped
  send_event(2, 1, EvSnooped, s, dut.gen[s]);
  tick(2);
  do_lookup(2, q[1]);
  watch_lookup(2, 4, late, trigs);
  check(late == 0 && trigs == 1, $sformatf(
        "miss on a requested first successor: late %0d, triggers %0d, expected 0 and 1", late,
        trigs));

  // Second successor, requested three cycles after its take
  cand_ready_pct = 100;
  tick();
  cand_ready_pct = 0;
  tick(5);
  do_lookup(2, q[2], 1'b0, 1'b1);
  send_event(2, 0, EvLate, s, dut.gen[s]);
  watch_lookup(2, 4, late, trigs);
  check(late == 0 && trigs == 0, $sformatf(
        "lookup of a pending requested line: stream late %0d, triggers %0d, expected 0 and 0", late,
        trigs));

  // A lookup seen in the request cycle is still a late match
  check(cand[2].valid && cand[2].addr == q[3], "third address not offered");
  cand_ready_pct = 100;
  tick();
  cand_ready_pct = 0;
  tick(2);
  do_lookup(2, q[3]);
  watch_lookup(2, 4, late, trigs);
  check(late == 1 && trigs == 0, $sformatf(
        "lookup in the request cycle: late %0d, triggers %0d, expected 1 and 0", late, trigs));

  // A dropped candidate ends as well
  auto_requests = 0;
  tick(10);
  check(cand[2].valid, "no candidate offered after the late advance");
  dropped        = cand[2].addr;
  cand_ready_pct = 100;
  tick();
  cand_ready_pct = 0;
  tick(2);
  send_event(2, LaneCandDrop, EvDropped, s, dut.gen[s]);
  tick(2);
  do_lookup(2, dropped);
  watch_lookup(2, 4, late, trigs);
  check(late == 0 && trigs == 1, $sformatf(
        "miss on a dropped candidate: late %0d, triggers %0d, expected 0 and 1", late, trigs));

  release_and_drain(300);
endtask

// ==========================================================================
// Read-ahead behind a flood of first lines
// ==========================================================================

// The other cores start two streams per cycle between them, in turn, so a
// first line is always waiting, and the history port takes a request every
// other cycle.
// Core 0's stream has its first line taken and then wants its second line.
// That read-ahead must be taken within its wait of HistAheadWait cycles plus a
// round over the cores, whatever the first lines do.
task automatic test_read_ahead_wait();
  line_addr_t q         [$];
  line_addr_t head      [$];
  idx_entry_t e;
  int         s;
  int         log_start;
  longint     first_at;
  longint     ahead_at;
  int         flood;
  int         bound;

  auto_events    = 1;
  hist_ready_pct = 50;
  run_addrs(700, 60, q);
  record_run(0, 7000, q, 0, e);
  idx_map[e.addr] = e;
  log_start       = model.hreq_log.size();
  first_at        = -1;
  ahead_at        = -1;
  s               = -1;
  flood           = 0;

  for (int t = 0; t < 500; t++) begin
    for (int k = 0; k < 2; k++) begin
      idx_entry_t f;
      int         c;
      c = 1 + (2 * t + k) % (int'(NumCores) - 1);
      run_addrs(1000 + 500 * c + t, 3, head);
      f              = make_entry(head[0], c, 9000 + t, 0, head[1], head[2]);
      idx_map[f.addr] = f;
      do_lookup(c, f.addr);
    end
    if (t == 40) do_lookup(0, e.addr);
    tick();
    if (t >= 40 && s < 0) begin
      foreach (alloc_log[i]) if (alloc_log[i].stream < Spc) s = alloc_log[i].stream;
    end
    for (int i = log_start; i < model.hreq_log.size(); i++) begin
      if (model.hreq_log[i].stream == s && model.hreq_log[i].first && first_at < 0)
        first_at = model.hreq_log[i].cycle;
      if (model.hreq_log[i].stream == s && !model.hreq_log[i].first && ahead_at < 0)
        ahead_at = model.hreq_log[i].cycle;
      if (model.hreq_log[i].first && model.hreq_log[i].stream >= Spc) flood++;
    end
    log_start = model.hreq_log.size();
  end

  // A request of every core can come first in the round, each at the port's
  // rate of one per two cycles
  bound = int'(HistAheadWait) + 4 * int'(NumCores) + 20;
  check(s >= 0, "core 0 started no stream");
  check(first_at >= 0, "core 0's first line was never requested");
  check(flood > 100, $sformatf("only %0d first lines of the other cores requested", flood));
  check(ahead_at >= 0, "core 0's read-ahead was never requested during the flood");
  if (first_at >= 0 && ahead_at >= 0)
    check(ahead_at - first_at <= longint'(bound), $sformatf(
          "core 0's read-ahead waited %0d cycles after its first line, bound %0d",
          ahead_at - first_at, bound));
  $display("read-ahead wait: first line at %0d, read-ahead at %0d, %0d first lines of other cores",
           first_at, ahead_at, flood);
  hist_ready_pct = 100;
  wait_quiet();
endtask

// ==========================================================================
// Registered choice and take
// ==========================================================================

// Takes of a stream in the cycle after its previous take
function automatic int back_to_back(int s, longint from);
  longint last;
  int     n;
  last = -2;
  n    = 0;
  foreach (issued_log[i]) begin
    if (issued_log[i].is_head || issued_log[i].stream != s || issued_log[i].cycle < from) continue;
    if (issued_log[i].cycle == last + 1) n++;
    last = issued_log[i].cycle;
  end
  return n;
endfunction

// Events come back within two cycles, so the depth grows and only the ports
// limit the takes
task automatic fast_credits();
  auto_events  = 1;
  events_used  = 1;
  ev_lat_min   = 1;
  ev_lat_max   = 2;
  hist_lat_max = 4;
endtask

// A stream taken in every cycle, or in short bursts after waits, offers
// each address of its walk once and in order. The first take after a wait is
// made in turn mode, so no take follows it in the next cycle, and a burst of
// four ready cycles holds a take in the cycle after a take.
task automatic test_offer_takes(bit waits);
  line_addr_t q    [$];
  line_addr_t want [$];
  idx_entry_t e;
  int         s;
  int         pairs;
  longint     from;

  watch_offers   = 1;
  lookahead[0]   = 5'd16;
  cand_ready_pct = waits ? 0 : 100;
  fast_credits();
  run_addrs(500, 36, q);
  record_run(0, 5000, q, 0, e);
  from = cyc;
  start_stream(0, e, s);
  if (waits) begin
    for (int i = 0; i < 24; i++) begin
      tick(3 + i % 4);
      cand_ready_pct = 100;
      tick(2 + i % 3);
      cand_ready_pct = 0;
    end
  end
  cand_ready_pct = 100;
  tick(60);

  for (int i = 1; i < q.size(); i++) want.push_back(q[i]);
  expect_list("taken addresses", cand_log[s], want);
  pairs = back_to_back(s, from);
  check(pairs >= (waits ? 1 : 16), $sformatf("%0d takes in the cycle after a take, expected at least %0d",
                                              pairs, waits ? 1 : 16));
  begin
    longint last;
    int     after_turn;
    last       = -2;
    after_turn = 0;
    foreach (issued_log[i]) begin
      if (issued_log[i].is_head || issued_log[i].stream != s || issued_log[i].cycle < from) continue;
      if (issued_log[i].cycle == last + 1 && turn_take[0].exists(last)) after_turn++;
      last = issued_log[i].cycle;
    end
    check(after_turn == 0, $sformatf("%0d takes in the cycle after a take in turn mode", after_turn));
  end
  release_and_drain(300);
endtask

// The arbiter takes the candidate of a stream in the cycle its context is
// given to a new stream, whose successors are then taken in every cycle
task automatic test_offer_take_realloc();
  line_addr_t q    [$];
  line_addr_t r    [$];
  line_addr_t want [$];
  idx_entry_t e;
  int         s;
  int         s_new;
  longint     at;

  watch_offers   = 1;
  cand_ready_pct = 0;
  hist_lat_min   = 200;
  hist_lat_max   = 200;
  run_addrs(510, 36, q);
  record_run(0, 5100, q, 0, e);
  start_stream(0, e, s);
  tick(10);
  check(cand[0].valid && cand[0].addr == q[1] && int'(cand[0].stream) == s,
        "first successor not offered");

  // The stream still waits for its first line, so a new start replaces it
  run_addrs(511, 36, r);
  record_run(1, 5110, r, 0, e);
  do_start(0, e);
  cand_ready_pct = 100;
  tick();
  at = cyc - 1;
  check(alloc_log.size() != 0 && alloc_log[alloc_log.size()-1].cycle == at, "start not allocated");
  s_new = alloc_log[alloc_log.size()-1].stream;
  check(s_new == s, "start took another context than the waiting stream's");
  check(issued_log.size() != 0 && issued_log[issued_log.size()-1].cycle == at &&
        issued_log[issued_log.size()-1].addr == q[1], "candidate not taken in the allocation cycle");
  tick(20);

  want = '{q[1], r[1], r[2]};
  expect_list("taken addresses", cand_log[s], want);
  check(back_to_back(s, at) >= 1, "successors of the new stream not taken in consecutive cycles");
  hist_lat_min = 3;
  hist_lat_max = 12;
  release_and_drain(300);
endtask

// The arbiter takes the candidate of a stream in the cycle a flush kills it,
// and the core's other stream is then taken in every cycle
task automatic test_offer_take_kill();
  line_addr_t q     [$];
  line_addr_t r     [$];
  line_addr_t want  [$];
  idx_entry_t e;
  int         s_kill;
  int         s_keep;
  int         taken;
  longint     at;

  watch_offers   = 1;
  lookahead[0]   = 5'd16;
  cand_ready_pct = 0;
  fast_credits();
  run_addrs(520, 36, q);
  record_run(0, 5200, q, 0, e);
  e.asid = 16'h101;
  start_stream(0, e, s_kill);
  tick(20);
  run_addrs(521, 36, r);
  record_run(1, 5210, r, 0, e);
  e.asid = 16'h100;
  start_stream(0, e, s_keep);
  tick(20);

  // Both streams take turns until the flushed one is on offer
  cand_ready_pct = 100;
  tick(6);
  cand_ready_pct = 0;
  tick();
  while (!(cand[0].valid && int'(cand[0].stream) == s_kill)) begin
    cand_ready_pct = 100;
    tick();
    cand_ready_pct = 0;
    tick();
  end
  taken             = cand_log[s_kill].size();
  mt.flush_use_asid = 1'b1;
  mt.flush_asid     = 16'h101;
  mt.flush          = 1'b1;
  flush_start_req   = 1;
  cand_ready_pct    = 100;
  tick();
  at = cyc - 1;
  mt = '0;
  check(!dut.active[s_kill], "flush left the stream active");
  check(cand_log[s_kill].size() == taken + 1, "candidate not taken in the kill cycle");
  tick(60);

  check(cand_log[s_kill].size() == taken + 1, "killed stream offered again");
  for (int i = 1; i < r.size(); i++) want.push_back(r[i]);
  expect_list("taken addresses of the other stream", cand_log[s_keep], want);
  check(back_to_back(s_keep, at) >= 16, "other stream not taken in consecutive cycles");
  release_and_drain(300);
endtask

// A stream ends at a mark with its last candidate still on offer. An
// invalidate-all, and a flush of its ASID, withdraw that candidate in the
// pulse cycle as for a live stream, and it is never taken afterwards.
task automatic test_mark_end_kill();
  for (int kind = 0; kind < 2; kind++) begin
    line_addr_t q     [$];
    line_addr_t rec   [$];
    idx_entry_t e;
    int         s;
    int         killed;
    int         taken;
    int         n;

    auto_events    = 1;
    events_used    = 1;
    ev_lat_min     = 30;
    ev_lat_max     = 80;
    cand_ready_pct = 0;
    run_addrs(94 + kind, 40, q);
    for (int i = 0; i < 6; i++) rec.push_back(q[i]);
    rec.push_back(MarkSlot);
    for (int i = 6; i < 40; i++) rec.push_back(q[i]);
    hist_write(4 + kind, 940 + 10 * kind, 0, rec);
    e      = make_entry(q[0], 4 + kind, 940 + 10 * kind, 0, q[1], q[2]);
    e.asid = 16'h102;
    trigger_stream(0, e, s);
    tick(20);

    // Candidates q[2] to q[5] come before the mark. All but q[5] are taken.
    n = 0;
    while (!(cand[0].valid && int'(cand[0].stream) == s && cand[0].addr == q[5]) && n < 200) begin
      cand_ready_pct = 100;
      tick();
      cand_ready_pct = 0;
      tick();
      n++;
    end
    tick(4);
    check(!dut.active[s], "stream did not end at the mark");
    check(cand[0].valid && int'(cand[0].stream) == s && cand[0].addr == q[5],
          "last candidate before the mark not on offer");
    taken  = cand_log[s].size();
    killed = model.d_cnt_killed[0];

    // Pulse cycle
    if (kind == 0) begin
      inv_all_req = 1;
    end else begin
      mt.flush_use_asid = 1'b1;
      mt.flush_asid     = 16'h102;
      mt.flush          = 1'b1;
      flush_start_req   = 1;
    end
    #7;
    check(maint.inv_all || maint.flush_start, "no maintenance pulse");
    check(stream_kill[s], "candidate of the ended stream not withdrawn in the pulse cycle");
    @(posedge clk);
    #1;
    mt = '0;
    check(!(cand[0].valid && int'(cand[0].stream) == s), "ended stream still offered");
    cand_ready_pct = 100;
    tick(60);
    check(cand_log[s].size() == taken, "withdrawn candidate taken");
    check(model.d_cnt_killed[0] == killed + 1, "withdrawal not counted once in KILLED");
    release_and_drain(300);
  end
endtask

// ==========================================================================
// Index hits meeting maintenance
// ==========================================================================

typedef enum int {
  BlockDrainCore,
  BlockDrainRing,
  BlockInvAll,
  BlockFlush,
  BlockPfOff,
  BlockDrainTwo
} block_e;

// Blocker placed for one cycle of the window around the hit. A drain rises
// and stays, so it starts in cycle first, as the invalidate-all pulse does.
// A flush and prefetching off are levels from cycle first on.
task automatic block_apply(block_e kind, int c, int ring, idx_entry_t e, int at, int first);
  unique case (kind)
    BlockDrainCore, BlockDrainTwo: mt.drain[c] = (at >= first);
    BlockDrainRing:                mt.drain[ring] = (at >= first);
    BlockInvAll:                   inv_all_req = (at == first);
    BlockFlush: begin
      mt.flush_use_asid = 1'b1;
      mt.flush_asid     = e.asid;
      mt.flush          = (at >= first);
      flush_start_req   = (at == first);
    end
    BlockPfOff:                    pf_active[c] = (at < first);
    default:                       err("unknown blocker");
  endcase
endtask

task automatic block_hit(block_e kind, int first, int run);
  line_addr_t chain         [2] [$];
  idx_entry_t e             [2];
  trig_rsp_t  r;
  int         c;
  int         ring;
  int         hits;
  bit         blocked;
  int         started;
  int         refused;
  int         heads;
  int         allocs;
  int         logged;
  int         started_delta;
  int         refused_delta;
  longint     hit_cycle;
  string      what;

  c    = run % NumCores;
  ring = (c + 1) % NumCores;
  hits = (kind == BlockDrainTwo) ? 2 : 1;
  what = $sformatf("%s at %0d on core %0d", kind.name(), first, c);
  for (int h = 0; h < hits; h++) begin
    run_addrs(500 + 2 * run + h, 36, chain[h]);
    record_run(ring, seq_t'(5000 + 20 * run + 10 * h), chain[h], 0, e[h]);
  end

  started   = model.d_cnt_started[c];
  refused   = model.d_cnt_refused[c];
  heads     = head_count;
  allocs    = alloc_log.size();
  logged    = issued_log.size();
  hit_cycle = cyc + 3;
  r         = '0;
  r.valid   = 1'b1;
  r.hit     = 1'b1;
  r.core    = core_id_t'(c);
  for (int h = 0; h < hits; h++) begin
    r.entry = e[h];
    idx_due[hit_cycle].push_back(r);
  end

  // Window from three cycles before the hit to three after it
  repeat (7) begin
    block_apply(kind, c, ring, e[0], int'(cyc - hit_cycle), first);
    tick();
  end
  mt        = '0;
  pf_active = '1;
  tick(40);

  // A blocked hit is refused. An open one is started, and a second hit of
  // the core in its cycle is refused by the one-allocation rule.
  blocked       = (kind == BlockFlush || kind == BlockPfOff) ? (first <= 0) : (first == 0);
  started_delta = model.d_cnt_started[c] - started;
  refused_delta = model.d_cnt_refused[c] - refused;
  check(started_delta + refused_delta == hits, $sformatf(
        "%s: STARTED +%0d and REFUSED +%0d for %0d index hits",
        what,
        started_delta,
        refused_delta,
        hits
        ));
  check(started_delta == (blocked ? 0 : 1), $sformatf(
        "%s: STARTED +%0d, expected %0d", what, started_delta, blocked ? 0 : 1));
  check(alloc_log.size() - allocs == started_delta, $sformatf(
        "%s: %0d allocations for STARTED +%0d", what, alloc_log.size() - allocs, started_delta));
  check(head_count - heads == started_delta, $sformatf(
        "%s: %0d first successors for STARTED +%0d", what, head_count - heads, started_delta));

  // Nothing of a refused hit's chain reaches the LLC path
  for (int h = 0; h < hits; h++) begin
    bit open;
    bit head_seen;
    open      = !blocked && (h == 0);
    head_seen = 0;
    for (int i = logged; i < issued_log.size(); i++) begin
      foreach (chain[h][j]) begin
        if (issued_log[i].addr == chain[h][j]) begin
          if (!open) err($sformatf("%s: refused hit %0d issued %h", what, h, chain[h][j]));
          if (issued_log[i].is_head && chain[h][j] == e[h].succ0) head_seen = 1;
        end
      end
    end
    if (open) check(head_seen, $sformatf("%s: started hit issued no first successor", what));
  end
endtask

// Every index hit ends started or refused, whatever blocker meets it
task automatic test_hit_blocked();
  int run;

  auto_events    = 1;
  cand_ready_pct = 100;
  run            = 0;
  for (int kind = int'(BlockDrainCore); kind <= int'(BlockDrainTwo); kind++) begin
    for (int first = -3; first <= 3; first++) begin
      block_hit(block_e'(kind), first, run);
      run++;
    end
  end
  release_and_drain(300);
endtask

// ==========================================================================
// Kept addresses still to be requested
// ==========================================================================

// Candidates taken by the arbiter wait there without a request, and a late
// advance lets the stream choose a burst. The oldest waiting address must stay
// kept, so the core's miss on it is late and no trigger.
task automatic test_kept_waiting();
  line_addr_t q[$];
  idx_entry_t e;
  int         s;
  int         late;
  int         trigs;

  auto_requests  = 0;
  cand_ready_pct = 100;
  run_addrs(360, 36, q);
  record_run(0, 3600, q, 0, e);
  trigger_stream(0, e, s);
  tick(10);
  do_lookup(0, q[2]);
  watch_lookup(0, 20, late, trigs);
  check(late == 1 && trigs == 0, $sformatf("first late advance: late %0d, triggers %0d", late, trigs));
  do_lookup(0, q[3]);
  watch_lookup(0, 30, late, trigs);
  check(late == 1 && trigs == 0, $sformatf("second late advance: late %0d, triggers %0d", late,
                                          trigs));
  do_lookup(0, q[4]);
  watch_lookup(0, 4, late, trigs);
  check(s >= 0 && dut.active[s], "stream of the walk was killed");
  check(late == 1 && trigs == 0, $sformatf(
        "miss on the oldest waiting address: late %0d, triggers %0d, expected 1 and 0", late,
        trigs));
  auto_requests = 1;
  release_and_drain(300);
endtask

// A late advance in turn mode skips addresses, and the core then leaves turn
// mode, so the stream chooses a burst. The skipped addresses must stay kept.
task automatic test_kept_skipped();
  line_addr_t q    [$];
  idx_entry_t e;
  int         s;
  int         skip;
  int         late;
  int         trigs;

  auto_requests  = 1;
  cand_ready_pct = 0;
  run_addrs(370, 36, q);
  record_run(1, 3700, q, 0, e);
  trigger_stream(1, e, s);
  tick(6);
  for (int i = 0; i < 2; i++) begin
    do_lookup(1, la_of(6), 1'b1, 1'b0);
    tick(2);
  end
  do_lookup(1, q[2]);
  skip = skip_dist(1);
  check(skip == 3, $sformatf("skip distance %0d after a lookup gap of two cycles", skip));
  watch_lookup(1, 20, late, trigs);
  check(late == 1 && trigs == 0, $sformatf("late advance: late %0d, triggers %0d", late, trigs));
  cand_ready_pct = 100;
  tick(30);
  for (int i = 3; i < 3 + skip; i++) begin
    do_lookup(1, q[i]);
    watch_lookup(1, 4, late, trigs);
    check(trigs == 0, $sformatf("miss on skipped address q[%0d] is a trigger", i));
  end
  check(s >= 0 && dut.active[s], "stream of the walk was killed");
  release_and_drain(300);
endtask
