// ============================================================================
// tb_idx_tests.svh : Directed and random tests of the index cache
// ============================================================================

// ============================================================================
// Helpers shared by the tests
// ============================================================================

task automatic expect_hit(int core, line_addr_t addr, vmid_t vmid, string label);
  longint t;
  int     idx;
  t = cyc;
  present_trig(core, addr, 16'h0, vmid);
  tick(5);
  idx = trig_index(core, addr, t);
  if (idx < 0 || !trig_log[idx].done || !trig_log[idx].hit) begin
    fail($sformatf("%s: trigger on %h did not hit", label, addr));
  end
endtask

task automatic expect_miss(int core, line_addr_t addr, vmid_t vmid, string label);
  longint t;
  int     idx;
  t = cyc;
  present_trig(core, addr, 16'h0, vmid);
  tick(5);
  idx = trig_index(core, addr, t);
  if (idx < 0 || !trig_log[idx].done || trig_log[idx].hit) begin
    fail($sformatf("%s: trigger on %h did not miss", label, addr));
  end
endtask

function automatic int count_victims(line_addr_t addr);
  int n;
  n = 0;
  foreach (seen_victims[k]) if (seen_victims[k].addr == addr) n++;
  return n;
endfunction

function automatic longint sum_refused();
  longint n;
  n = 0;
  for (int c = 0; c < NumCores; c++) n += refused_cnt[c];
  return n;
endfunction

function automatic longint sum_hits();
  longint n;
  n = 0;
  for (int c = 0; c < NumCores; c++) n += resp_hits[c];
  return n;
endfunction

function automatic longint sum_responded();
  longint n;
  n = 0;
  for (int c = 0; c < NumCores; c++) n += responded[c];
  return n;
endfunction

// ============================================================================
// Hit and miss
// ============================================================================

task automatic test_hit_miss();
  line_addr_t addrs[$];
  vmid_t      vmids[$];
  inv_all();
  rec_active[3] = 1'b0;
  rec_active[7] = 1'b0;

  for (int i = 0; i < 40; i++) begin
    upd_cand_t cands[$];
    for (int k = 0; k < UpdLanes; k++) begin
      line_addr_t addr;
      vmid_t      vmid;
      addr = make_addr($urandom % Sets);
      vmid = vmid_t'($urandom % 4);
      cands.push_back(make_cand((i * UpdLanes + k) % NumCores, addr, asid_t'($urandom % 4), vmid));
      addrs.push_back(addr);
      vmids.push_back(vmid);
    end
    present_updates(cands);
    tick(2);
  end
  tick(30);

  foreach (addrs[i]) begin
    present_trig(i % NumCores, addrs[i], 16'h0, vmids[i]);
    tick();
    present_trig((i + 1) % NumCores, addrs[i], 16'h0, vmids[i] ^ 16'h0100);
    tick();
    present_trig((i + 2) % NumCores, make_addr($urandom % Sets), 16'h0, vmids[i]);
    tick();
  end
  drain_and_check("hit_miss");

  if (sum_hits() != addrs.size())
    fail($sformatf("hits %0d, expected %0d", sum_hits(), addrs.size()));
  if (sum_responded() != 3 * addrs.size()) fail("not every trigger was admitted");
  if (sum_refused() != 0) fail("refusals without a reason");
endtask

// ============================================================================
// Refresh of a present address
// ============================================================================

task automatic test_refresh();
  int unsigned set;
  line_addr_t  addr;
  upd_cand_t   first;
  upd_cand_t   second;
  int          idx;
  longint      t;
  inv_all();
  set   = $urandom % Sets;
  addr  = make_addr(set);

  first = make_cand(1, addr, 16'd5, 16'd9);
  present_update(first);
  tick(10);
  second = make_cand(2, addr, 16'd6, 16'd9);
  present_update(second);
  tick(10);
  for (int i = 0; i < IndexWays - 1; i++) begin
    present_update(make_cand(3, make_addr(set), 16'd1, 16'd9));
    tick();
  end
  tick(10);

  t = cyc;
  present_trig(0, addr, 16'h0, 16'd9);
  tick(5);
  idx = trig_index(0, addr, t);
  if (idx < 0 || !trig_log[idx].hit) begin
    fail("refreshed address does not hit");
  end else begin
    if (trig_log[idx].entry.ptr != second.ptr || trig_log[idx].entry.asid != 16'd6 ||
        trig_log[idx].entry.succ0 != second.succ0 || trig_log[idx].entry.succ1 != second.succ1 ||
        !trig_log[idx].entry.dirty || trig_log[idx].entry.succ_count != second.succ_count) begin
      fail("refresh did not replace pointer, successors and ASID");
    end
  end
  drain_and_check("refresh");
  if (victim_count != 0) fail("refresh of a full set evicted an entry");
endtask

// ============================================================================
// LRU replacement
// ============================================================================

task automatic test_lru();
  int unsigned set;
  line_addr_t  addr[IndexWays + 2];
  inv_all();
  set = $urandom % Sets;
  foreach (addr[i]) addr[i] = make_addr(set);

  for (int i = 0; i < IndexWays; i++) begin
    present_update(make_cand(i, addr[i], 16'd1, 16'd2));
    tick();
  end
  tick(10);

  // Touch the two oldest, so the third becomes least recent
  expect_hit(0, addr[0], 16'd2, "lru");
  expect_hit(1, addr[1], 16'd2, "lru");
  present_update(make_cand(9, addr[IndexWays], 16'd1, 16'd2));
  tick(20);
  if (count_victims(addr[2]) != 1 || victim_count != 1) fail("LRU entry was not the victim");
  expect_miss(2, addr[2], 16'd2, "lru");
  expect_hit(3, addr[0], 16'd2, "lru");
  expect_hit(4, addr[IndexWays], 16'd2, "lru");

  present_update(make_cand(10, addr[IndexWays+1], 16'd1, 16'd2));
  tick(20);
  if (count_victims(addr[3]) != 1 || victim_count != 2) fail("second LRU victim is wrong");

  // A hit that was refused by its reservation changes no age
  core_block[5] = 1'b1;
  present_trig(5, addr[4], 16'h0, 16'd2);
  tick(3);
  core_block[5] = 1'b0;
  present_update(make_cand(11, make_addr(set), 16'd1, 16'd2));
  tick(20);
  if (count_victims(addr[4]) != 1) fail("a refused trigger changed the LRU order");
  drain_and_check("lru");
endtask

// ============================================================================
// Same-set merges
// ============================================================================

task automatic test_merge();
  longint      merges_start;
  line_addr_t  x;
  line_addr_t  y;
  line_addr_t  z;
  line_addr_t  quad         [4];
  upd_cand_t   hi_core;
  upd_cand_t   lo_core;
  upd_cand_t   cands        [$];
  int unsigned set;
  int          idx;
  longint      t;
  inv_all();
  merges_start = merges_total;

  // One address from cores 5 and 2 in one cycle, core 5 on lane 0
  x            = make_addr($urandom % Sets);
  hi_core      = make_cand(5, x, 16'd1, 16'd3);
  lo_core      = make_cand(2, x, 16'd2, 16'd3);
  cands        = '{hi_core, lo_core};
  present_updates(cands);
  tick(20);
  if (merges_total - merges_start != 1) fail("same-address pair was not merged");
  t = cyc;
  present_trig(0, x, 16'h0, 16'd3);
  tick(5);
  idx = trig_index(0, x, t);
  if (idx < 0 || !trig_log[idx].hit || trig_log[idx].entry.ptr != hi_core.ptr) begin
    fail("higher core was not applied last");
  end

  // The reverse lane order gives the same winner
  lo_core = make_cand(1, x, 16'd2, 16'd3);
  hi_core = make_cand(9, x, 16'd1, 16'd3);
  cands   = '{lo_core, hi_core};
  present_updates(cands);
  tick(20);
  t = cyc;
  present_trig(0, x, 16'h0, 16'd3);
  tick(5);
  idx = trig_index(0, x, t);
  if (idx < 0 || !trig_log[idx].hit || trig_log[idx].entry.ptr != hi_core.ptr) begin
    fail("higher core on lane 1 was not applied last");
  end

  // Two addresses of one set
  set   = $urandom % Sets;
  y     = make_addr(set);
  z     = make_addr(set);
  cands = '{make_cand(3, y, 16'd1, 16'd3), make_cand(1, z, 16'd1, 16'd3)};
  present_updates(cands);
  tick(20);
  expect_hit(2, y, 16'd3, "merge");
  expect_hit(4, z, 16'd3, "merge");

  // Four candidates of one set form two pairs
  set = $urandom % Sets;
  foreach (quad[i]) quad[i] = make_addr(set);
  cands = '{
      make_cand(7, quad[0], 16'd1, 16'd3),
      make_cand(4, quad[1], 16'd1, 16'd3),
      make_cand(6, quad[2], 16'd1, 16'd3),
      make_cand(0, quad[3], 16'd1, 16'd3)
  };
  present_updates(cands);
  tick(20);
  foreach (quad[i]) expect_hit(i, quad[i], 16'd3, "merge");

  if (merges_total - merges_start != 5) begin
    fail($sformatf("merge counter %0d, expected 5", merges_total - merges_start));
  end
  drain_and_check("merge");
endtask

// ============================================================================
// Array conflicts and retries
// ============================================================================

task automatic test_conflict();
  line_addr_t a;
  line_addr_t b;
  line_addr_t c;
  line_addr_t d;
  longint     t;
  longint     refused_start;
  int         ia;
  int         ib;
  int         ic;
  int         id;
  inv_all();
  a = addr_on_array(3);
  b = addr_on_array(3);
  c = addr_on_array(3);
  d = addr_on_array(5);
  present_update(make_cand(0, a, 16'd0, 16'd1));
  tick();
  present_update(make_cand(1, b, 16'd0, 16'd1));
  tick();
  present_update(make_cand(2, c, 16'd0, 16'd1));
  tick();
  present_update(make_cand(3, d, 16'd0, 16'd1));
  tick(20);

  // Two triggers on one array: one is delayed exactly one cycle
  t = cyc;
  present_trig(4, a, 16'h0, 16'd1);
  present_trig(5, b, 16'h0, 16'd1);
  tick(8);
  ia = trig_index(4, a, t);
  ib = trig_index(5, b, t);
  if (!trig_log[ia].done || !trig_log[ib].done) begin
    fail("conflicting triggers were not both admitted");
  end else if (!((trig_log[ia].t_rsp == t + 3 && trig_log[ib].t_rsp == t + 4) ||
                 (trig_log[ia].t_rsp == t + 4 && trig_log[ib].t_rsp == t + 3))) begin
    fail($sformatf(
         "conflict responses at +%0d and +%0d", trig_log[ia].t_rsp - t, trig_log[ib].t_rsp - t));
  end

  // A new trigger on the retried array loses to the retry and is delayed once
  t = cyc;
  present_trig(4, a, 16'h0, 16'd1);
  present_trig(5, b, 16'h0, 16'd1);
  tick();
  present_trig(6, c, 16'h0, 16'd1);
  tick(8);
  ic = trig_index(6, c, t + 1);
  if (ic < 0 || !trig_log[ic].done || trig_log[ic].t_rsp != t + 5) begin
    fail("trigger behind a retry was not delayed exactly one cycle");
  end

  // A retry and a new trigger on another array share the retry cycle
  t = cyc;
  present_trig(4, a, 16'h0, 16'd1);
  present_trig(5, b, 16'h0, 16'd1);
  tick();
  present_trig(6, d, 16'h0, 16'd1);
  tick(8);
  id = trig_index(6, d, t + 1);
  if (id < 0 || !trig_log[id].done || trig_log[id].t_rsp != t + 4) begin
    fail("trigger beside a retry was not admitted at once");
  end

  // A retry that gets no reservation is refused
  refused_start = sum_refused();
  t             = cyc;
  present_trig(4, a, 16'h0, 16'd1);
  present_trig(5, b, 16'h0, 16'd1);
  tick(2);
  core_block[4] = 1'b1;
  core_block[5] = 1'b1;
  tick();
  core_block = '0;
  tick(8);
  ia = trig_index(4, a, t);
  ib = trig_index(5, b, t);
  if (int'(trig_log[ia].done) + int'(trig_log[ib].done) != 1 || sum_refused() - refused_start != 1) begin
    fail("retry without a grant was not refused");
  end

  // A retry whose core stopped prefetching is refused
  refused_start = sum_refused();
  t             = cyc;
  present_trig(4, a, 16'h0, 16'd1);
  present_trig(5, b, 16'h0, 16'd1);
  tick(2);
  pf_active[4] = 1'b0;
  pf_active[5] = 1'b0;
  tick();
  pf_active = '1;
  tick(8);
  ia = trig_index(4, a, t);
  ib = trig_index(5, b, t);
  if (int'(trig_log[ia].done) + int'(trig_log[ib].done) != 1 || sum_refused() - refused_start != 1) begin
    fail("retry of an inactive core was not refused");
  end
  drain_and_check("conflict");
endtask

// ============================================================================
// Admission: round robin, oversubscription, grants and inactive cores
// ============================================================================

task automatic test_admission();
  line_addr_t addr           [NumCores];
  longint     refused_start;
  longint     responded_start[NumCores];
  inv_all();
  for (int c = 0; c < NumCores; c++) addr[c] = addr_on_array(c % 8);

  // Four cores on four arrays every cycle: two admitted a cycle, fairly
  for (int c = 0; c < NumCores; c++) responded_start[c] = responded[c];
  for (int i = 0; i < 8; i++) begin
    for (int c = 0; c < 4; c++) present_trig(c, addr[c], 16'h0, 16'd0);
    tick();
  end
  tick(8);
  for (int c = 0; c < 4; c++) begin
    if (responded[c] - responded_start[c] != 4) begin
      fail($sformatf(
           "core %0d admitted %0d of 8 under round robin", c, responded[c] - responded_start[c]));
    end
  end

  // Every core at once: two admitted, the rest refused
  refused_start = sum_refused();
  for (int c = 0; c < NumCores; c++) present_trig(c, addr[c], 16'h0, 16'd0);
  tick(8);
  if (sum_refused() - refused_start != NumCores - 2) fail("oversubscribed cycle refused wrongly");

  // Prefetching off: refused, no reservation asked
  refused_start = sum_refused();
  pf_active[2]  = 1'b0;
  for (int i = 0; i < 5; i++) begin
    present_trig(2, addr[2], 16'h0, 16'd0);
    tick();
  end
  tick();
  pf_active = '1;
  tick(8);
  if (sum_refused() - refused_start != 5) fail("inactive core triggers were not refused");

  // No grant on either lane
  refused_start = sum_refused();
  gnt_block     = '1;
  present_trig(0, addr[0], 16'h0, 16'd0);
  present_trig(1, addr[1], 16'h0, 16'd0);
  tick(2);
  gnt_block = '0;
  tick(8);
  if (sum_refused() - refused_start != 2) fail("ungranted triggers were not refused");
  drain_and_check("admission");
endtask

// ============================================================================
// Forwarding of pending writes
// ============================================================================

task automatic test_forward();
  line_addr_t  x;
  line_addr_t  y;
  line_addr_t  other [8];
  upd_cand_t   cand;
  int unsigned set;
  int          idx;
  longint      t;
  int unsigned array;
  inv_all();

  // Update then lookup of the same row at growing distance
  check_lookups = 0;
  for (int d = 0; d <= 6; d++) begin
    x    = make_addr($urandom % Sets);
    cand = make_cand(0, x, 16'd1, 16'd1);
    // The trigger reaches the index a cycle after its lookup
    if (d == 0) begin
      t = cyc;
      present_trig(1, x, 16'h0, 16'd1);
      tick();
      present_update(cand, 0);
    end else begin
      present_update(cand, 0);
      if (d > 1) tick(d - 1);
      t = cyc;
      present_trig(1, x, 16'h0, 16'd1);
    end
    tick(10);
    model.update(cand);
    idx = trig_index(1, x, t);
    if (idx < 0 || !trig_log[idx].done) begin
      fail($sformatf("lookup %0d cycles after the update was not answered", d));
    end else begin
      $display("update to lookup distance %0d: hit %0d", d, trig_log[idx].hit);
      if (d >= 2 && !trig_log[idx].hit)
        fail($sformatf("lookup %0d cycles after its update missed", d));
      if (trig_log[idx].hit && trig_log[idx].entry.ptr != cand.ptr)
        fail("forwarded entry is wrong");
    end
  end
  check_lookups = 1;

  // Back-to-back updates of one row keep both entries
  for (int gap = 1; gap <= 3; gap++) begin
    set = $urandom % Sets;
    x   = make_addr(set);
    y   = make_addr(set);
    present_update(make_cand(0, x, 16'd1, 16'd1));
    tick(gap);
    present_update(make_cand(1, y, 16'd1, 16'd1));
    tick(20);
    expect_hit(2, x, 16'd1, "forward");
    expect_hit(3, y, 16'd1, "forward");
  end

  // Two pending writes held back by triggers, then read through the buffer
  array = $urandom % 8;
  set   = ($urandom % Rows) * 8 + array;
  x     = make_addr(set);
  y     = make_addr(set);
  foreach (other[i]) other[i] = addr_on_array(array);
  present_update(make_cand(0, x, 16'd1, 16'd1));
  tick();
  present_update(make_cand(1, y, 16'd1, 16'd1));
  tick();
  for (int i = 0; i < 3; i++) begin
    present_trig(4 + i, other[i], 16'h0, 16'd1);
    tick();
  end
  present_trig(8, x, 16'h0, 16'd1);
  tick();
  present_trig(9, y, 16'h0, 16'd1);
  tick();
  present_trig(10, other[3], 16'h0, 16'd1);
  tick(10);
  expect_hit(11, x, 16'd1, "forward");
  expect_hit(12, y, 16'd1, "forward");
  drain_and_check("forward");
endtask

// ============================================================================
// Dirty victims
// ============================================================================

task automatic test_victims();
  int unsigned set;
  int unsigned sets          [8];
  longint      victims_start;
  inv_all();

  // One set: eight dirty evictions
  set = $urandom % Sets;
  for (int i = 0; i < 16; i++) begin
    present_update(make_cand(i % NumCores, make_addr(set), 16'd1, 16'd1));
    tick();
  end
  tick(30);
  if (victim_count != 8) fail($sformatf("victims %0d, expected 8", victim_count));

  // Full sets on every array, then four evictions a cycle
  foreach (sets[a]) begin
    sets[a] = ($urandom % Rows) * 8 + a;
    for (int i = 0; i < IndexWays; i++) begin
      present_update(make_cand(i, make_addr(sets[a]), 16'd1, 16'd1));
      tick();
    end
  end
  tick(30);
  victims_start = victim_count;
  for (int i = 0; i < 16; i++) begin
    upd_cand_t cands[$];
    for (int k = 0; k < UpdLanes; k++) begin
      cands.push_back(make_cand(k, make_addr(sets[(i*UpdLanes+k)%8]), 16'd1, 16'd1));
    end
    present_updates(cands);
    tick(2);
  end
  tick(60);
  if (victim_count - victims_start != 64) begin
    fail($sformatf("burst victims %0d, expected 64", victim_count - victims_start));
  end

  // A merged pair that evicts two dirty entries
  victims_start = victim_count;
  begin
    upd_cand_t cands[$];
    cands = '{
        make_cand(0, make_addr(sets[2]), 16'd1, 16'd1),
        make_cand(1, make_addr(sets[2]), 16'd1, 16'd1)
    };
    present_updates(cands);
  end
  tick(20);
  if (victim_count - victims_start != 2) fail("merged pair did not evict two entries");
  drain_and_check("victims");
endtask

// ============================================================================
// Victim room for a placement in the compute stage
// ============================================================================

// The victim requests of every array are held, as the victim arbiter does
// while it serves other arrays, so the buffer of one array keeps zero to two
// victims. Four candidates of one full dirty set then arrive in one cycle as
// two pairs, each evicting two dirty entries, and an install into another
// full dirty set follows soon after or late. A second placement may enter
// while the first is in the compute stage only if the buffer has room for the
// victims of both. Every victim must come out once the requests are released.
task automatic test_victim_room();
  localparam int unsigned Array = 5;
  localparam int unsigned Rounds = 6;
  int unsigned row;
  int unsigned set;
  int unsigned install_sets   [Rounds];
  int unsigned held;
  longint      victims_before;
  inv_all();

  // Full dirty sets on one array
  row = $urandom % Rows;
  set = row * 8 + Array;
  foreach (install_sets[r]) install_sets[r] = ((row + 1 + r) % Rows) * 8 + Array;
  for (int i = 0; i < IndexWays; i++) begin
    present_update(make_cand(i % NumCores, make_addr(set), 16'd1, 16'd1));
    tick();
    foreach (install_sets[r]) begin
      present_update(make_cand(i % NumCores, make_addr(install_sets[r]), 16'd1, 16'd1));
      tick();
    end
  end
  tick(30);
  if (victim_count != 0) fail("victims before any set was full");

  for (int unsigned round = 0; round < Rounds; round++) begin
    held           = round % 3;
    victims_before = victim_count;
    force dut.arr_victim_valid = '0;

    // Victims held in the buffer
    for (int unsigned i = 0; i < held; i++) begin
      present_update(make_cand(4, make_addr(set), 16'd1, 16'd1));
      tick(4);
    end
    tick(6);
    if (victim_count != victims_before) fail("victim_room: a victim left while held");

    // Two pairs in one cycle, then the install
    begin
      upd_cand_t cands[$];
      for (int k = 0; k < UpdLanes; k++) begin
        cands.push_back(make_cand(k, make_addr(set), 16'd1, 16'd1));
      end
      present_updates(cands);
    end
    tick((round < 3) ? 1 : 12);
    do_install(5, make_entry(make_addr(install_sets[round]), 16'd1, 16'd1));
    tick(20);

    release dut.arr_victim_valid;
    tick(30);
    if (model.victims.size() != 0) begin
      fail($sformatf("victim_room: round %0d lost %0d victims", round, model.victims.size()));
    end
    if (victim_count - victims_before != held + 5) begin
      fail($sformatf(
           "victim_room: round %0d gave %0d victims, expected %0d",
           round,
           victim_count - victims_before,
           held + 5
           ));
    end
  end
  drain_and_check("victim_room");
endtask

// ============================================================================
// Fill installs
// ============================================================================

task automatic test_install();
  line_addr_t  a;
  line_addr_t  b;
  idx_entry_t  entry;
  int unsigned set;
  int          idx;
  longint      t;
  longint      starts_before;
  longint      victims_before;
  inv_all();

  // Absent address: written clean, stream started
  a             = make_addr($urandom % Sets);
  entry         = make_entry(a, 16'd1, 16'd2);
  entry.dirty   = 1'b1;
  starts_before = start_count;
  do_install(3, entry);
  tick();
  if (install_ready) fail("install_ready high while an install is held");
  tick(10);
  if (start_count - starts_before != 1) fail("install of an absent address did not start");
  t = cyc;
  present_trig(0, a, 16'h0, 16'd2);
  tick(5);
  idx = trig_index(0, a, t);
  if (idx < 0 || !trig_log[idx].hit || trig_log[idx].entry.dirty) fail("installed entry not clean");

  // Present address: nothing written, no start
  b = make_addr($urandom % Sets);
  present_update(make_cand(1, b, 16'd1, 16'd2));
  tick(10);
  starts_before = start_count;
  do_install(4, make_entry(b, 16'd1, 16'd2));
  tick(10);
  if (start_count != starts_before) fail("install of a present address started a stream");
  expect_hit(5, b, 16'd2, "install");

  // Same address in another VMID is absent
  starts_before = start_count;
  do_install(4, make_entry(b, 16'd1, 16'd7));
  tick(10);
  if (start_count - starts_before != 1) fail("install in another VMID did not start");

  // Full set of dirty entries gives a victim
  set = $urandom % Sets;
  for (int i = 0; i < IndexWays; i++) begin
    present_update(make_cand(i, make_addr(set), 16'd1, 16'd2));
    tick();
  end
  tick(10);
  victims_before = victim_count;
  do_install(6, make_entry(make_addr(set), 16'd1, 16'd2));
  tick(10);
  if (victim_count - victims_before != 1) fail("install into a dirty set gave no victim");

  // Full set of clean entries gives none
  set = $urandom % Sets;
  for (int i = 0; i < IndexWays + 1; i++) do_install(i, make_entry(make_addr(set), 16'd1, 16'd2));
  tick(20);
  if (victim_count - victims_before != 1) fail("clean replacement gave a victim");

  // Back-to-back installs
  for (int i = 0; i < 6; i++) do_install(i, make_entry(make_addr($urandom % Sets), 16'd1, 16'd2));
  tick(20);

  // Flush-matching install is skipped
  start_flush(1'b1, 1'b0, 16'd7, 16'd0);
  tick();
  starts_before = start_count;
  do_install(1, make_entry(make_addr($urandom % Sets), 16'd7, 16'd2));
  tick(10);
  if (start_count != starts_before) fail("flush-matching install started a stream");
  do_install(1, make_entry(make_addr($urandom % Sets), 16'd8, 16'd2));
  wait_walk(4 * Rows + 64);
  end_flush();
  tick(10);
  if (start_count - starts_before != 1) fail("install beside a flush did not start");
  drain_and_check("install");
endtask

// ============================================================================
// Invalidate-all walk
// ============================================================================

task automatic test_walk_inv();
  line_addr_t addrs       [$];
  longint     t;
  longint     done_before;
  inv_all();
  for (int i = 0; i < 75; i++) begin
    upd_cand_t cands[$];
    for (int k = 0; k < UpdLanes; k++) begin
      line_addr_t addr;
      addr = make_addr($urandom % Sets);
      cands.push_back(make_cand(k, addr, 16'd1, 16'd1));
      addrs.push_back(addr);
    end
    present_updates(cands);
    tick(2);
  end
  tick(30);

  done_before = walk_done_count;
  t           = cyc;
  inv_all();
  $display("invalidate-all walk took %0d cycles", cyc - t);
  if (walk_done_count - done_before != 1) fail("walk_done did not pulse exactly once");
  tick(5);
  if (walk_done_count - done_before != 1) fail("walk_done pulsed again");
  foreach (addrs[i]) begin
    present_trig(i % NumCores, addrs[i], 16'h0, 16'd1);
    tick();
  end
  tick(10);
  if (sum_hits() != 0) fail("entries survived the invalidate-all walk");

  // Walk under update and trigger traffic still finishes
  check_lookups = 0;
  track_victims = 0;
  // Walker and updates take turns, so a saturated array walks at about a
  // quarter of a row a cycle
  maint.inv_all = 1'b1;
  for (int i = 0; i < 16 * Rows; i++) begin
    upd_cand_t cands[$];
    for (int k = 0; k < UpdLanes; k++) begin
      cands.push_back(make_cand(k, make_addr($urandom % Sets), 16'd1, 16'd1));
    end
    present_updates(cands, 0);
    present_trig(4 + (i % 4), make_addr($urandom % Sets), 16'h0, 16'd1);
    present_trig(8 + (i % 4), make_addr($urandom % Sets), 16'h0, 16'd1);
    tick();
    if (walk_done_count - done_before == 2) break;
  end
  if (walk_done_count - done_before != 2) fail("walk under traffic did not finish");
  $display("invalidate-all walk under traffic finished by cycle %0d", cyc);
  tick(40);
  model.victims.delete();
  inv_all();
  dropped_base  = dropped_total;
  check_lookups = 1;
  track_victims = 1;
  foreach (addrs[i]) begin
    if (i >= 40) break;
    expect_miss(i % NumCores, addrs[i], 16'd1, "walk_inv");
  end
  drain_and_check("walk_inv");
endtask

// ============================================================================
// Updates meeting an invalidate-all
// ============================================================================

// Updates queued when the pulse arrives, arriving with it or arriving while
// the walk runs are discarded, so none of them hits once the walk is done.
// Most of them fall on row 0, which the walk clears first.
task automatic test_inv_update_race();
  line_addr_t addrs       [$];
  longint     done_before;
  int         n;
  inv_all();

  for (int round = 0; round < 4; round++) begin
    // In the cycle before the pulse, then with it
    for (int phase = 0; phase < 2; phase++) begin
      upd_cand_t cands[$];
      for (int k = 0; k < UpdLanes; k++) begin
        line_addr_t addr;
        addr = make_addr((round + k * 2 + phase) % 8);
        cands.push_back(make_cand(k, addr, 16'd1, 16'd2));
        addrs.push_back(addr);
      end
      if (phase == 1) maint.inv_all = 1'b1;
      present_updates(cands, 0);
      tick();
    end
    model.clear_all();

    // While the walk runs. In the cycle of walk_done the clear has finished,
    // and an update then is written as usual.
    done_before = walk_done_count;
    n           = 0;
    while (walk_done_count == done_before) begin
      if (n % 2 == 0 && !walk_done) begin
        line_addr_t addr;
        addr = make_addr((n % 4 == 0) ? $urandom % 8 : $urandom % Sets);
        present_update(make_cand(n % NumCores, addr, 16'd1, 16'd2), 0);
        addrs.push_back(addr);
      end
      tick();
      n++;
      if (n > 4 * Rows + 64) $fatal(1, "walk_done not seen within %0d cycles", n);
    end
    tick(5);
  end

  foreach (addrs[i]) expect_miss(i % NumCores, addrs[i], 16'd2, "inv_update_race");
  drain_and_check("inv_update_race");
endtask

// ============================================================================
// Flush by ASID, VMID and both
// ============================================================================

task automatic flush_round(bit use_asid, bit use_vmid);
  line_addr_t addrs[$];
  asid_t      asids[$];
  vmid_t      vmids[$];
  longint     t;
  for (int i = 0; i < 30; i++) begin
    upd_cand_t cands[$];
    for (int k = 0; k < UpdLanes; k++) begin
      line_addr_t addr;
      asid_t      asid;
      vmid_t      vmid;
      addr = make_addr($urandom % Sets);
      asid = asid_t'(1 + $urandom % 2);
      vmid = vmid_t'(10 + $urandom % 2);
      cands.push_back(make_cand(k, addr, asid, vmid));
      addrs.push_back(addr);
      asids.push_back(asid);
      vmids.push_back(vmid);
    end
    present_updates(cands);
    tick(2);
  end
  tick(30);

  start_flush(use_asid, use_vmid, 16'd1, 16'd10);
  t = cyc;
  tick();

  // During the walk: hits on matching entries are misses, matching updates drop
  for (int i = 0; i < 20; i++) begin
    present_trig(i % NumCores, addrs[i], 16'h0, vmids[i]);
    present_update(
        make_cand(
        i % NumCores, make_addr($urandom % Sets), asid_t'(1 + i % 2), vmid_t'(10 + (i / 2) % 2)));
    tick();
  end
  wait_walk(4 * Rows + 64);
  $display("flush walk took %0d cycles", cyc - t);
  end_flush();
  tick(5);
  foreach (addrs[i]) begin
    present_trig(i % NumCores, addrs[i], 16'h0, vmids[i]);
    tick();
  end
  tick(10);
endtask

task automatic test_flush();
  longint misses_before;
  inv_all();
  flush_round(1'b1, 1'b0);
  flush_round(1'b0, 1'b1);
  flush_round(1'b1, 1'b1);
  drain_and_check("flush");
  if (sum_hits() == 0 || sum_hits() == sum_responded())
    fail("flush test saw no mix of hits and misses");
endtask

// ============================================================================
// Sampling rates
// ============================================================================

task automatic test_sampling();
  longint sampled_start;
  longint offered;
  real    expected;
  real    bound;
  inv_all();
  track_victims   = 0;
  expect_no_drops = 0;
  for (int s = 0; s <= 7; s++) begin
    for (int c = 0; c < NumCores; c++) sample_exp[c] = sample_exp_t'(s);
    tick(2);
    sampled_start = sampled_total;
    offered       = 0;
    for (int i = 0; i < 4000; i++) begin
      upd_cand_t cands[$];
      for (int k = 0; k < UpdLanes; k++) begin
        cands.push_back(make_cand((i + k * 4) % NumCores, make_addr($urandom % Sets), 16'd1, 16'd1
                        ));
        offered++;
      end
      present_updates(cands, 0);
      tick();
    end
    tick(2);
    expected = real'(offered) / real'(1 << s);
    bound    = 5.0 * $sqrt(expected) + 2.0;
    $display("sample_exp %0d: sampled %0d of %0d, expected %0.1f", s,
             sampled_total - sampled_start, offered, expected);
    if (real'(sampled_total - sampled_start) - expected > bound ||
        expected - real'(sampled_total - sampled_start) > bound) begin
      fail($sformatf("sample_exp %0d: rate off", s));
    end
  end
  sample_exp = '0;
  drain_and_check("sampling");
endtask

// ============================================================================
// Operation before the first walk
// ============================================================================

task automatic test_uninit();
  line_addr_t addrs[$];
  for (int i = 0; i < 2 * Sets; i++) begin
    present_trig(i % NumCores, make_addr(i % Sets), 16'h0, 16'd0);
    tick();
  end
  tick(5);
  if (sum_hits() != 0) fail("hit on an array that was never written");
  for (int i = 0; i < 60; i++) begin
    upd_cand_t cands[$];
    for (int k = 0; k < UpdLanes; k++) begin
      line_addr_t addr;
      addr = make_addr($urandom % Sets);
      cands.push_back(make_cand(k, addr, 16'd1, 16'd0));
      addrs.push_back(addr);
    end
    present_updates(cands);
    tick(2);
  end
  tick(30);
  foreach (addrs[i]) begin
    present_trig(i % NumCores, addrs[i], 16'h0, 16'd0);
    tick();
  end
  drain_and_check("uninit");
  if (victim_count != 0) fail("victims from rows that were never written");
endtask

// ============================================================================
// Reset in mid-traffic
// ============================================================================

task automatic test_reset_mid();
  line_addr_t addr;
  longint     victims_before;
  longint     starts_before;
  inv_all();
  check_lookups = 0;
  track_victims = 0;
  track_starts  = 0;
  for (int i = 0; i < 200; i++) begin
    upd_cand_t cands[$];
    for (int k = 0; k < UpdLanes; k++)
    cands.push_back(make_cand(k, make_addr($urandom % Sets), 16'd1, 16'd0));
    present_updates(cands, 0);
    present_trig(4 + i % 4, make_addr($urandom % Sets), 16'h0, 16'd0);
    present_trig(8 + i % 4, make_addr($urandom % Sets), 16'h0, 16'd0);
    if (i % 7 == 0 && !install.valid) begin
      install.valid = 1'b1;
      install.core  = 4'd1;
      install.entry = make_entry(make_addr($urandom % Sets), 16'd1, 16'd0);
    end
    tick();
  end

  // Reset with triggers, updates and an install in flight
  present_trig(4, make_addr($urandom % Sets), 16'h0, 16'd0);
  do_reset();
  victims_before = victim_count;
  starts_before  = start_count;
  check_lookups  = 1;
  track_victims  = 1;
  track_starts   = 1;

  // First cycle after reset: a trigger and an update
  addr           = make_addr($urandom % Sets);
  present_trig(0, make_addr($urandom % Sets), 16'h0, 16'd0);
  present_update(make_cand(1, addr, 16'd1, 16'd0));
  tick(20);
  expect_hit(2, addr, 16'd0, "reset_mid");
  for (int i = 0; i < 20; i++)
    expect_miss(i % NumCores, make_addr($urandom % Sets), 16'd0, "reset_mid");
  drain_and_check("reset_mid");
  if (victim_count != victims_before || start_count != starts_before) begin
    fail("output after reset from traffic before it");
  end
endtask

// ============================================================================
// Random traffic against the model
// ============================================================================

task automatic test_random();
  localparam int HotSets = 24;
  localparam int PoolSize = 12;
  localparam int Quiet = 32;
  int unsigned hot         [    HotSets];
  line_addr_t  pool        [    HotSets] [PoolSize];
  longint      last_upd    [    HotSets];
  longint      last_trig   [    HotSets];
  longint      last_inst   [    HotSets];
  longint      addr_time   [line_addr_t];
  int          addr_core   [line_addr_t];
  int          cycles;
  int          upd_pct;
  int          trig_pct;
  int          maint_on;
  int          maint_phase;
  int          maint_quiet;
  bit          maint_inv;
  longint      maint_done;
  int          flushes;
  int          invalidates;
  if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
  if (!$value$plusargs("MAINT=%d", maint_on)) maint_on = 0;
  maint_phase = 0;
  maint_quiet = 0;
  maint_inv   = 0;
  maint_done  = 0;
  flushes     = 0;
  invalidates = 0;
  upd_pct     = 30;
  trig_pct    = 4;
  inv_all();

  // Distinct sets, except that sets 0 and 1 are one set and set 3 shares the
  // array of set 2 on the next row
  hot[0] = $urandom % Sets;
  hot[1] = hot[0];
  do begin
    hot[2] = $urandom % Sets;
    hot[3] = (hot[2] + 8) % Sets;
  end while (hot[2] == hot[0] || hot[3] == hot[0]);
  for (int s = 4; s < HotSets; s++) begin
    bit taken;
    do begin
      hot[s] = $urandom % Sets;
      taken  = 0;
      for (int o = 0; o < s; o++) if (hot[o] == hot[s]) taken = 1;
    end while (taken);
  end
  foreach (hot[s]) begin
    last_upd[s]  = -1000;
    last_trig[s] = -1000;
    last_inst[s] = -1000;
    foreach (pool[s][i]) pool[s][i] = make_addr(hot[s]);
  end

  for (int n = 0; n < cycles; n++) begin
    upd_cand_t cands      [       $];
    int        used_core  [NumCores];
    bit        allow_upd;
    bit        allow_trig;
    foreach (used_core[c]) used_core[c] = 0;

    // Maintenance: a quiet spell, then a flush or an invalidate-all walk
    if (maint_on != 0 && maint_phase == 0 && $urandom % 1500 == 0) begin
      maint_phase = 1;
      maint_quiet = 16;
      maint_inv   = ($urandom % 4 == 0);
    end
    if (maint_phase == 1 && maint_quiet == 0 && !install.valid) begin
      maint_done = walk_done_count;
      if (maint_inv) begin
        maint.inv_all = 1'b1;
        model.clear_all();
        if (trace_set >= 0) $display("trace @%0d invalidate-all", cyc);
        invalidates++;
        maint_phase = 3;
      end else begin
        start_flush($urandom % 2 == 0, $urandom % 2 == 0, asid_t'($urandom % 3),
                    vmid_t'($urandom % 2));
        if (!maint.flush_use_asid && !maint.flush_use_vmid) begin
          maint.flush_use_asid = 1'b1;
          model.flush.use_asid = 1;
          model.flush_walk();
        end
        if (trace_set >= 0)
          $display(
              "trace @%0d flush asid %0d/%0d vmid %0d/%0d",
              cyc,
              maint.flush_use_asid,
              maint.flush_asid,
              maint.flush_use_vmid,
              maint.flush_vmid
          );
        flushes++;
        maint_phase = 2;
      end
    end else if (maint_phase == 1) begin
      maint_quiet--;
    end else if (maint_phase >= 2 && walk_done_count != maint_done) begin
      if (maint_phase == 2) end_flush();
      maint_phase = 0;
    end
    // Queued updates must reach the arrays before the walk starts, because the
    // design drops a matching update when it computes, after the model applied it
    allow_upd  = (maint_phase == 0 || maint_phase == 2);
    allow_trig = (maint_phase == 0 || maint_phase == 2);

    // Updates, at most one per core
    for (int k = 0; k < UpdLanes; k++) begin
      int         s;
      int         core;
      line_addr_t addr;
      if (!allow_upd || $urandom % 100 >= upd_pct) continue;
      s    = $urandom % HotSets;
      core = $urandom % NumCores;
      addr = pool[s][$urandom%PoolSize];
      if (used_core[core]) continue;
      if (last_trig[s] > cyc - Quiet || last_inst[s] > cyc - Quiet) continue;
      if (hot[s] == hot[s^1] && (last_trig[s^1] > cyc - Quiet || last_inst[s^1] > cyc - Quiet))
        continue;
      if (addr_time.exists(
              addr
          ) && addr_core[addr] != core && addr_time[addr] != cyc && addr_time[addr] > cyc - Quiet)
        continue;
      used_core[core] = 1;
      addr_time[addr] = cyc;
      addr_core[addr] = core;
      last_upd[s]     = cyc;
      if (hot[s] == hot[s^1]) last_upd[s^1] = cyc;
      cands.push_back(make_cand(core, addr, asid_t'($urandom % 3), vmid_t'(addr[0])));
    end
    present_updates(cands);

    // Triggers
    for (int c = 0; c < NumCores; c++) begin
      int s;
      if (!allow_trig || $urandom % 100 >= trig_pct) continue;
      s = $urandom % HotSets;
      if (last_upd[s] > cyc - Quiet || last_inst[s] > cyc - Quiet) continue;
      last_trig[s] = cyc;
      if (hot[s] == hot[s^1]) last_trig[s^1] = cyc;
      if ($urandom % 8 == 0) present_trig(c, make_addr(hot[s]), 16'h0, 16'h0);
      else begin
        line_addr_t addr;
        addr = pool[s][$urandom%PoolSize];
        present_trig(c, addr, 16'h0, ($urandom % 16 == 0) ? vmid_t'(!addr[0]) : vmid_t'(addr[0]));
      end
    end

    // Installs
    if (allow_trig && !install.valid && $urandom % 100 < 3) begin
      int s;
      s = $urandom % HotSets;
      if (last_upd[s] <= cyc - Quiet && last_trig[s] <= cyc - Quiet && last_inst[s] <= cyc - Quiet &&
          !(hot[s] == hot[s ^ 1] && (last_upd[s ^ 1] > cyc - Quiet || last_trig[s ^ 1] > cyc - Quiet))) begin
        line_addr_t addr;
        addr         = pool[s][$urandom%PoolSize];
        last_inst[s] = cyc;
        if (hot[s] == hot[s^1]) last_inst[s^1] = cyc;
        do_install($urandom % NumCores, make_entry(addr, asid_t'($urandom % 3), vmid_t'(addr[0])));
      end
    end

    // Reservation, prefetch and recording enables
    gnt_block = ($urandom % 100 < 5) ? TrigLanes'($urandom) : '0;
    if ($urandom % 200 == 0) pf_active[$urandom%NumCores] = 1'b0;
    if ($urandom % 50 == 0) pf_active = '1;
    if ($urandom % 100 == 0) rec_active[$urandom%NumCores] ^= 1'b1;
    tick();
  end
  gnt_block = '0;
  pf_active = '1;
  if (maint_phase >= 2) begin
    wait_walk(4 * Rows + 64);
    if (maint_phase == 2) end_flush();
  end
  drain_and_check("random");
  if (maint_on != 0) begin
    $display("random: %0d flushes, %0d invalidate-all walks", flushes, invalidates);
    if (flushes == 0 || invalidates == 0) fail("random maintenance did not run");
  end
  $display("random: %0d admitted, %0d hits, %0d refused, %0d victims, %0d starts, %0d merges",
           sum_responded(), sum_hits(), sum_refused(), victim_count, start_count, merges_total);
  if (dropped_total != 0) fail("update drops in random traffic, the model cannot follow them");
  if (sum_hits() < 100 || victim_count < 20 || start_count < 20 || merges_total < 5) begin
    fail("random traffic did not reach hits, victims, starts and merges");
  end
endtask

// ============================================================================
// Saturation at 1/4 and 1/2 sampling
// ============================================================================

// Four recording cores (0 to 3) each replay a recurring chain of 1,024 line
// addresses drawn at random, so sets spread over banks and arrays as the line
// hash of real addresses does. Every cycle each recording core offers the
// candidate of its next record, four a cycle, so 1/4 sampling gives one update
// a cycle and 1/2 gives two. Every cycle two of cores 4 to 15 trigger on chain
// addresses already offered, which hit once sampled. Each phase runs 100,000
// cycles and the update-drop counter must stay at zero. Phase 0 samples at
// 1/4, phase 1 at 1/2.
task automatic test_saturation(int first_phase, int last_phase);
  localparam int ChainLen = 1024;
  line_addr_t chain           [4][ChainLen];
  int         pos;
  int         phase_cycles;
  longint     dropped_start;
  longint     sampled_start;
  longint     hits_start;
  longint     responded_start;
  longint     refused_start;
  if (!$value$plusargs("CYCLES=%d", phase_cycles)) phase_cycles = 100000;
  inv_all();
  check_lookups = 0;
  track_victims = 0;
  foreach (chain[c, i]) chain[c][i] = make_addr($urandom % Sets);
  pos = 0;

  for (int phase = first_phase; phase <= last_phase; phase++) begin
    int s;
    s = (phase == 0) ? 2 : 1;
    for (int c = 0; c < NumCores; c++) sample_exp[c] = sample_exp_t'(s);
    tick(2);
    dropped_start   = dropped_total;
    sampled_start   = sampled_total;
    hits_start      = sum_hits();
    responded_start = sum_responded();
    refused_start   = sum_refused();
    for (int n = 0; n < phase_cycles; n++) begin
      upd_cand_t cands  [$];
      int        first;
      int        second;
      for (int c = 0; c < 4; c++) begin
        upd_cand_t cand;
        cand       = make_cand(c, chain[c][pos%ChainLen], 16'd1, 16'd1);
        cand.succ0 = chain[c][(pos+1)%ChainLen];
        cand.succ1 = chain[c][(pos+2)%ChainLen];
        cands.push_back(cand);
      end
      present_updates(cands, 0);
      first  = 4 + $urandom % 12;
      second = 4 + (first - 4 + 1 + $urandom % 11) % 12;
      present_trig(first, chain[$urandom%4][$urandom%(pos<ChainLen?pos+1 : ChainLen)], 16'h0,
                   16'd1);
      present_trig(second, chain[$urandom%4][$urandom%(pos<ChainLen?pos+1 : ChainLen)], 16'h0,
                   16'd1);
      pos++;
      tick();
    end
    tick(20);
    $display(
        "sampling 1/%0d: %0d cycles, %0d sampled, %0d dropped, %0d admitted, %0d hits, %0d refused",
        1 << s, phase_cycles, sampled_total - sampled_start, dropped_total - dropped_start,
        sum_responded() - responded_start, sum_hits() - hits_start, sum_refused() - refused_start);
    if (dropped_total != dropped_start)
      fail($sformatf("updates dropped at 1/%0d sampling", 1 << s));
    if ((sum_hits() - hits_start) * 2 < (sum_responded() - responded_start)) begin
      fail("saturation triggers mostly missed");
    end
  end
  sample_exp = '0;
  drain_and_check("saturation");
endtask

// ============================================================================
// Trigger storm on one array: bounded wait of the other accesses
// ============================================================================

// Every cycle one trigger reads the same array, so only the hold rule gives
// the queued updates, an install and the walker their slots. Each access
// needs at most two slots (read and write), and the rule grants a waiting
// access a slot within HoldCycles + 1 cycles, so the k-th access to finish
// does so within 2 * (k + 1) * (HoldCycles + 1) cycles plus the pipeline.
task automatic storm_tick(int unsigned array, line_addr_t probe, bit use_probe,
                          ref line_addr_t pool[$]);
  int core;
  core = 4 + int'(cyc % 8);
  present_trig(core, use_probe ? probe : pool[$urandom%pool.size()], 16'h0, 16'd1);
  tick();
endtask

task automatic test_hold();
  localparam int NumUpd = 6;
  localparam int Slot = IndexHoldCycles + 1;
  localparam int Pipeline = 8;
  int unsigned array;
  line_addr_t  pool          [     $];
  line_addr_t  upd_addr      [NumUpd];
  longint      upd_seen      [NumUpd];
  longint      done_sorted   [     $];
  longint      t0;
  longint      storm_start;
  longint      refused_start;
  longint      starts_before;
  longint      done_before;
  int          log_start;
  int          probe;
  int          seen;
  idx_entry_t  entry;
  inv_all();
  array = $urandom % 8;
  for (int i = 0; i < 16; i++) begin
    pool.push_back(addr_on_array(array));
    present_update(make_cand(i % NumCores, pool[i], 16'd1, 16'd1));
    tick();
  end
  tick(30);
  check_lookups = 0;
  track_victims = 0;
  track_starts  = 0;
  storm_start   = cyc;
  refused_start = sum_refused();

  // Warm-up: the array is held by triggers alone, nothing waits, no refusal
  for (int i = 0; i < 40; i++) storm_tick(array, '0, 0, pool);
  if (sum_refused() != refused_start) fail("trigger refused while no other access waited");

  // Updates on six rows of the array, probed by the storm itself
  for (int k = 0; k < NumUpd; k++) begin
    int unsigned set;
    set         = ((k * 19 + $urandom % 16) % Rows) * 8 + array;
    upd_addr[k] = make_addr(set);
    upd_seen[k] = -1;
  end
  log_start = trig_log.size();
  for (int k = 0; k < NumUpd; k += 2) begin
    upd_cand_t cands[$];
    cands = '{
        make_cand(k, upd_addr[k], 16'd1, 16'd1),
        make_cand(k + 1, upd_addr[k+1], 16'd1, 16'd1)
    };
    present_updates(cands);
    if (k == 0) t0 = cyc;
    storm_tick(array, '0, 0, pool);
  end
  probe = 0;
  seen  = 0;
  while (seen < NumUpd && cyc < t0 + 2 * (NumUpd + 2) * Slot + 4 * Pipeline) begin
    while (upd_seen[probe] >= 0) probe = (probe + 1) % NumUpd;
    storm_tick(array, upd_addr[probe], 1, pool);
    probe = (probe + 1) % NumUpd;
    for (int n = log_start; n < trig_log.size(); n++) begin
      if (!trig_log[n].done || !trig_log[n].hit) continue;
      for (int k = 0; k < NumUpd; k++) begin
        if (upd_seen[k] < 0 && trig_log[n].addr == upd_addr[k]) begin
          upd_seen[k] = trig_log[n].t;
          seen++;
        end
      end
    end
  end
  for (int k = 0; k < NumUpd; k++) begin
    if (upd_seen[k] < 0) fail($sformatf("update %0d never seen under the storm", k));
    else done_sorted.push_back(upd_seen[k] - t0);
  end
  done_sorted.sort();
  foreach (done_sorted[k]) begin
    $display("hold: update %0d seen %0d cycles after it was presented, bound %0d", k,
             done_sorted[k], 2 * (k + 1) * Slot + Pipeline);
    if (done_sorted[k] > 2 * (k + 1) * Slot + Pipeline) fail("update waited past its bound");
  end

  // Install of an absent address on the array
  entry         = make_entry(addr_on_array(array), 16'd1, 16'd1);
  starts_before = start_count;
  install.valid = 1'b1;
  install.core  = 4'd2;
  install.entry = entry;
  t0            = cyc;
  while (start_count == starts_before && cyc < t0 + 8 * Slot) storm_tick(array, '0, 0, pool);
  $display("hold: install started %0d cycles after it was presented, bound %0d", cyc - t0,
           2 * Slot + Pipeline);
  if (start_count == starts_before || cyc - t0 > 2 * Slot + Pipeline)
    fail("install waited past its bound");
  while (install.valid && cyc < t0 + 16 * Slot) storm_tick(array, '0, 0, pool);
  if (install.valid) begin
    fail("install never taken under the storm");
    install = '0;
  end

  // Invalidate-all walk: two slots per row on the stormed array
  done_before   = walk_done_count;
  maint.inv_all = 1'b1;
  model.clear_all();
  t0 = cyc;
  storm_tick(array, '0, 0, pool);
  while (walk_done_count == done_before && cyc < t0 + 4 * Rows * Slot)
    storm_tick(array, '0, 0, pool);
  $display("hold: walk finished in %0d cycles, bound %0d", cyc - t0, 2 * Rows * Slot + Pipeline);
  if (walk_done_count == done_before || cyc - t0 > 2 * Rows * Slot + Pipeline) begin
    fail("walker waited past its bound");
  end

  // Refusals only where the rule allows them
  tick(10);
  $display("hold: %0d storm cycles, %0d refused, at most %0d allowed", cyc - storm_start,
           sum_refused() - refused_start, (cyc - storm_start) / Slot + 1);
  if (sum_refused() - refused_start > (cyc - storm_start) / Slot + 1) fail("too many refusals");
  if (sum_refused() == refused_start) fail("the storm never met the hold rule");

  // Back to normal operation against a fresh model
  model.victims.delete();
  check_lookups = 1;
  track_victims = 1;
  track_starts  = 1;
  for (int i = 0; i < 8; i++) begin
    line_addr_t addr;
    addr = addr_on_array(array);
    present_update(make_cand(i, addr, 16'd1, 16'd1));
    tick(10);
    expect_hit(i, addr, 16'd1, "hold");
  end
  drain_and_check("hold");
endtask

// ============================================================================
// Retry on a held array
// ============================================================================

// Two triggers on one array every cycle leave a retry pending in every cycle,
// so the hold cycle meets a retry. The retry is refused and counted like a new
// trigger (interface section 5.1), and nothing is lost.
task automatic test_hold_retry();
  localparam int NumUpd = 6;
  localparam int StormCycles = 200;
  int unsigned array;
  line_addr_t  pool          [$];
  longint      refused_start;
  int          held_retries;
  inv_all();
  array = $urandom % 8;
  for (int i = 0; i < 16; i++) begin
    pool.push_back(addr_on_array(array));
    present_update(make_cand(i % NumCores, pool[i], 16'd1, 16'd1));
    tick();
  end
  tick(30);
  check_lookups = 0;
  track_victims = 0;
  track_starts  = 0;
  refused_start = sum_refused();
  held_retries  = 0;
  for (int k = 0; k < NumUpd; k++) begin
    present_update(make_cand(k, addr_on_array(array), 16'd1, 16'd1));
    present_trig(4 + 2 * (k % 4), pool[$urandom%pool.size()], 16'h0, 16'd1);
    present_trig(5 + 2 * (k % 4), pool[$urandom%pool.size()], 16'h0, 16'd1);
    tick();
  end
  for (int i = 0; i < StormCycles; i++) begin
    present_trig(4 + 2 * (i % 4), pool[$urandom%pool.size()], 16'h0, 16'd1);
    present_trig(5 + 2 * (i % 4), pool[$urandom%pool.size()], 16'h0, 16'd1);
    if (dut.u_admit.retry_ok && dut.u_admit.lane_hold[0]) held_retries++;
    tick();
  end
  tick(10);
  $display("hold_retry: %0d retries met a held array, %0d refused", held_retries,
           sum_refused() - refused_start);
  if (held_retries == 0) fail("no retry met a held array");
  model.victims.delete();
  check_lookups = 1;
  track_victims = 1;
  track_starts  = 1;
  drain_and_check("hold_retry");
endtask

// ============================================================================
// Bucket-fill start beside an index hit, one context per core
// ============================================================================

// The trigger is moved from ahead of the install to behind it, so that one
// offset puts the hit response in the start's cycle and its neighbours one
// cycle to either side.
task automatic test_start_hit();
  localparam int Lead = 8;
  localparam int Lag = 12;
  line_addr_t hit_addr;
  int         dropped;
  int         near;
  if (Spc >= 2) $fatal(1, "start_hit needs one stream context per core");
  inv_all();

  // Entry that every trigger hits
  hit_addr = make_addr($urandom % Sets);
  do_install(0, make_entry(hit_addr, 16'd1, 16'd2));
  tick(20);
  dropped = 0;
  near    = 0;

  for (int d = -Lead; d <= Lag; d++) begin
    line_addr_t addr;
    longint     refused_before;
    longint     starts_before;
    longint     t_trig;
    int         idx;
    refused_before = refused_cnt[0];
    starts_before  = start_count;
    do addr = make_addr($urandom % Sets); while (model.set_of(addr) == model.set_of(hit_addr));

    // Trigger and install of core 0, d cycles apart
    if (d < 0) begin
      t_trig = cyc;
      present_trig(0, hit_addr, 16'h0, 16'd2);
      tick(-d);
      do_install(0, make_entry(addr, 16'd1, 16'd2));
    end else begin
      do_install(0, make_entry(addr, 16'd1, 16'd2));
      tick(d);
      t_trig = cyc;
      present_trig(0, hit_addr, 16'h0, 16'd2);
    end
    tick(30);

    idx = trig_index(0, hit_addr, t_trig);
    if (idx < 0 || !trig_log[idx].done || !trig_log[idx].hit) begin
      fail($sformatf("offset %0d: trigger on %h did not hit", d, hit_addr));
    end
    if (start_count == starts_before) begin
      dropped++;
      if (refused_cnt[0] - refused_before != 1) begin
        fail($sformatf(
             "offset %0d: start lost, REFUSED rose by %0d", d, refused_cnt[0] - refused_before));
      end
    end else begin
      if (refused_cnt[0] != refused_before) begin
        fail($sformatf("offset %0d: start sent and REFUSED rose", d));
      end
      if (last_start_t[0] - last_hit_t[0] == 1 || last_hit_t[0] - last_start_t[0] == 1) near++;
    end
  end

  if (dropped != 1) fail($sformatf("%0d starts dropped over the offsets, one expected", dropped));
  if (near != 2) fail($sformatf("%0d starts one cycle from a hit, two expected", near));
  drain_and_check("start_hit");
endtask
