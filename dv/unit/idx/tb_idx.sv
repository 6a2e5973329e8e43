// ============================================================================
// tb_idx.sv : Unit testbench of the index cache
// ============================================================================

module tb_idx #(
  parameter dpf_pkg::dpf_cfg_t Cfg = dpf_pkg::DefaultCfg
);
  import dpf_pkg::*;
  import tb_idx_model_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned Spc = streams_per_core(Cfg);
  localparam int unsigned Sets = index_sets(Cfg);
  localparam int unsigned Rows = index_rows(Cfg);
  localparam int unsigned SetWidth = index_set_width(Cfg);

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  logic   clk;
  logic   rst_n;
  longint cyc;
  longint max_cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > max_cycles) begin
      $fatal(1, "watchdog: test ran past %0d cycles", max_cycles);
    end
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  csr_cfg_t                      cfg;
  maint_t                        maint;
  logic          [ NumCores-1:0] rec_active;
  logic          [ NumCores-1:0] pf_active;
  sample_exp_t   [ NumCores-1:0] sample_exp;
  upd_cand_t     [ UpdLanes-1:0] upd;
  pbuf_lookup_t  [ NumCores-1:0] lookup;
  trig_req_t     [ NumCores-1:0] trig;
  rsv_req_t      [TrigLanes-1:0] rsv_req;
  logic          [TrigLanes-1:0] rsv_gnt;
  trig_rsp_t     [TrigLanes-1:0] trig_rsp;
  fill_req_t     [TrigLanes-1:0] fill_req;
  idx_install_t                  install;
  logic                          install_ready;
  stream_start_t                 start;
  idx_victim_t                   victim;
  logic                          walk_done;
  idx_core_cnt_t [ NumCores-1:0] core_cnt;
  idx_cnt_t                      cnt;

  dpf_idx #(
    .Cfg(Cfg)
  ) dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .cfg_i          (cfg),
    .maint_i        (maint),
    .rec_active_i   (rec_active),
    .pf_active_i    (pf_active),
    .sample_exp_i   (sample_exp),
    .upd_i          (upd),
    .lookup_i       (lookup),
    .trig_i         (trig),
    .rsv_req_o      (rsv_req),
    .rsv_gnt_i      (rsv_gnt),
    .trig_rsp_o     (trig_rsp),
    .fill_req_o     (fill_req),
    .install_i      (install),
    .install_ready_o(install_ready),
    .start_o        (start),
    .victim_o       (victim),
    .walk_done_o    (walk_done),
    .core_cnt_o     (core_cnt),
    .cnt_o          (cnt)
  );

  // ==========================================================================
  // Reservation model: grant unless the test withholds it
  // ==========================================================================

  logic [TrigLanes-1:0] gnt_block;
  logic [ NumCores-1:0] core_block;

  always_comb begin
    for (int l = 0; l < TrigLanes; l++) begin
      rsv_gnt[l] = rsv_req[l].valid && !gnt_block[l] && !core_block[rsv_req[l].core];
    end
  end

  // ==========================================================================
  // Scoreboard state
  // ==========================================================================

  typedef struct {
    int         core;
    line_addr_t addr;
    asid_t      asid;
    vmid_t      vmid;
    longint     t;
    bit         check;
    bit         exp_hit;
    idx_entry_t exp_entry;
    bit         done;
    bit         refused;
    bit         hit;
    idx_entry_t entry;
    longint     t_rsp;
    int         lane;
  } trig_rec_t;

  typedef struct {
    core_id_t   core;
    idx_entry_t entry;
  } start_rec_t;

  idx_model #(.Sets(Sets))                model;

  trig_rec_t                              trig_log        [       $];
  int                                     open_trig       [NumCores] [$];
  start_rec_t                             exp_starts      [       $];
  idx_entry_t                             seen_victims    [       $];

  int                                     errors;
  bit                                     passed;
  int                                     trace_set;
  bit                                     check_lookups;
  bit                                     track_victims;
  bit                                     track_starts;
  bit                                     expect_no_drops;
  longint                                 presented       [NumCores];
  longint                                 responded       [NumCores];
  longint                                 resp_hits       [NumCores];
  longint                                 timed_out       [NumCores];
  longint                                 refused_cnt     [NumCores];
  longint                                 hits_cnt        [NumCores];
  longint                                 sampled_total;
  longint                                 dropped_total;
  longint                                 dropped_base;
  longint                                 merges_total;
  longint                                 walk_done_count;
  longint                                 victim_count;
  longint                                 start_count;
  longint                                 last_hit_t      [NumCores];
  longint                                 last_start_t    [NumCores];
  logic                    [NumCores-1:0] rec_active_prev;
  bit                                     install_taken;

  task automatic fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cyc, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic void clear_scoreboard();
    trig_log.delete();
    for (int c = 0; c < NumCores; c++) begin
      open_trig[c].delete();
      presented[c]    = 0;
      responded[c]    = 0;
      resp_hits[c]    = 0;
      timed_out[c]    = 0;
      refused_cnt[c]  = 0;
      hits_cnt[c]     = 0;
      last_hit_t[c]   = -1000;
      last_start_t[c] = -1000;
    end
    exp_starts.delete();
    seen_victims.delete();
    dropped_base = dropped_total;
    model.victims.delete();
    model.clear_all();
  endfunction

  // ==========================================================================
  // Monitors, sampled at the falling edge
  // ==========================================================================

  always @(negedge clk) begin
    if (rst_n) begin
      monitor_cycle();
    end
    rec_active_prev <= rec_active;
  end

  task automatic monitor_cycle();
    // Handshakes on the input side
    install_taken = install.valid && install_ready;

    for (int l = 0; l < TrigLanes; l++) begin
      if (rsv_req[l].valid) begin
        if (rsv_req[l].port != 1'(l))
          fail($sformatf("rsv_req lane %0d carries port %0d", l, rsv_req[l].port));
        if (!pf_active[rsv_req[l].core]) fail("reservation for a core with prefetching off");
      end
    end

    // New triggers, timed from their lookup in the cycle before
    for (int c = 0; c < NumCores; c++) begin
      if (trig[c].valid) begin
        trig_rec_t rec;
        rec.core    = c;
        rec.addr    = trig[c].addr;
        rec.asid    = trig[c].asid;
        rec.vmid    = trig[c].vmid;
        rec.t       = cyc - 1;
        rec.check   = check_lookups;
        rec.exp_hit = model.lookup(rec.addr, rec.vmid, rec.exp_entry);
        rec.done    = 0;
        rec.refused = 0;
        rec.hit     = 0;
        rec.entry   = '0;
        rec.t_rsp   = -1;
        rec.lane    = -1;
        trig_log.push_back(rec);
        open_trig[c].push_back(trig_log.size() - 1);
        presented[c]++;
      end
    end

    // Responses, two or three cycles after the trigger
    for (int l = 0; l < TrigLanes; l++) begin
      if (fill_req[l].valid && !(trig_rsp[l].valid && !trig_rsp[l].hit &&
                                 fill_req[l].core == trig_rsp[l].core)) begin
        fail($sformatf("fill request on lane %0d without a matching miss", l));
      end
      if (trig_rsp[l].valid) begin
        int c;
        int pick;
        c    = trig_rsp[l].core;
        pick = -1;
        if (trig_rsp[l].port != 1'(l)) fail("trig_rsp port differs from its lane");
        if (c >= NumCores) begin
          fail("trig_rsp for an unknown core");
          continue;
        end
        if (trig_rsp[l].hit && !trig_rsp[l].entry.valid) fail("hit on an invalid entry");
        if (!trig_rsp[l].hit && rec_active_prev[c] != fill_req[l].valid) begin
          fail($sformatf(
               "miss of core %0d: fill request %0d, recording %0d",
               c,
               fill_req[l].valid,
               rec_active_prev[c]
               ));
        end
        foreach (open_trig[c][k]) begin
          trig_rec_t r;
          r = trig_log[open_trig[c][k]];
          if (r.t < cyc - 4 || r.t > cyc - 3 || pick >= 0) continue;
          if (trig_rsp[l].hit) begin
            if (r.addr == trig_rsp[l].entry.addr && r.vmid == trig_rsp[l].entry.vmid) pick = k;
          end else if (fill_req[l].valid) begin
            if (r.addr == fill_req[l].addr && r.vmid == fill_req[l].vmid &&
                r.asid == fill_req[l].asid)
              pick = k;
          end else if (!r.check || !r.exp_hit) begin
            pick = k;
          end
        end
        if (pick < 0) begin
          fail($sformatf(
               "response on lane %0d for core %0d matches no trigger (hit %0d)",
               l,
               c,
               trig_rsp[l].hit
               ));
        end else begin
          int idx;
          idx = open_trig[c][pick];
          open_trig[c].delete(pick);
          trig_log[idx].done  = 1;
          trig_log[idx].hit   = trig_rsp[l].hit;
          trig_log[idx].entry = trig_rsp[l].entry;
          trig_log[idx].t_rsp = cyc;
          trig_log[idx].lane  = l;
          responded[c]++;
          if (trig_rsp[l].hit) begin
            resp_hits[c]++;
            last_hit_t[c] = cyc;
          end
          if (trig_log[idx].check) begin
            if (trig_rsp[l].hit != trig_log[idx].exp_hit) begin
              fail($sformatf(
                   "trigger core %0d addr %h: hit %0d, model %0d",
                   c,
                   trig_log[idx].addr,
                   trig_rsp[l].hit,
                   trig_log[idx].exp_hit
                   ));
            end else if (trig_rsp[l].hit && trig_rsp[l].entry != trig_log[idx].exp_entry) begin
              fail($sformatf(
                   "trigger core %0d addr %h: entry %h, model %h",
                   c,
                   trig_log[idx].addr,
                   trig_rsp[l].entry,
                   trig_log[idx].exp_entry
                   ));
            end
          end
          if (model.set_of(trig_log[idx].addr) == trace_set) begin
            $display("trace @%0d trigger from @%0d core %0d addr %h hit %0d", cyc, trig_log[idx].t,
                     c, trig_log[idx].addr, trig_rsp[l].hit);
          end
          if (trig_rsp[l].hit) model.touch(trig_log[idx].addr, trig_log[idx].vmid);
        end
      end
    end

    // Triggers without a response are refused
    for (int c = 0; c < NumCores; c++) begin
      while (open_trig[c].size() > 0 && trig_log[open_trig[c][0]].t < cyc - 4) begin
        trig_log[open_trig[c][0]].refused = 1;
        timed_out[c]++;
        void'(open_trig[c].pop_front());
      end
      refused_cnt[c] += core_cnt[c].refused;
      hits_cnt[c] += core_cnt[c].hits;
    end

    // Victims and starts
    if (victim.valid) begin
      int found;
      victim_count++;
      seen_victims.push_back(victim.entry);
      if (model.set_of(victim.entry.addr) == trace_set) begin
        $display("trace @%0d victim addr %h", cyc, victim.entry.addr);
      end
      found = -1;
      foreach (model.victims[k]) begin
        if (found < 0 && model.victims[k] == victim.entry) found = k;
      end
      if (!victim.entry.valid || !victim.entry.dirty) fail("victim is not a valid dirty entry");
      if (track_victims) begin
        if (found < 0) fail($sformatf("unexpected victim addr %h", victim.entry.addr));
        else model.victims.delete(found);
      end
    end
    if (start.valid) begin
      int found;
      start_count++;
      if (start.core < NumCores) last_start_t[start.core] = cyc;

      // With one context per core a start never goes out beside a hit of its core
      for (int l = 0; l < TrigLanes; l++) begin
        if (Spc < 2 && trig_rsp[l].valid && trig_rsp[l].hit && trig_rsp[l].core == start.core)
          fail($sformatf("start of core %0d beside an index hit of the core", start.core));
      end
      found = -1;
      foreach (exp_starts[k]) begin
        if (found < 0 && exp_starts[k].core == start.core && exp_starts[k].entry == start.entry)
          found = k;
      end
      if (track_starts) begin
        if (found < 0)
          fail($sformatf("unexpected start core %0d addr %h", start.core, start.entry.addr));
        else exp_starts.delete(found);
      end
    end

    sampled_total += cnt.upd_sampled;
    dropped_total += cnt.upd_dropped;
    merges_total += cnt.merges;
    walk_done_count += walk_done;
  endtask

  // ==========================================================================
  // Drivers
  // ==========================================================================

  // Next cycle: one-shot inputs return to idle
  task automatic tick(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
      for (int c = 0; c < NumCores; c++) begin
        trig[c].valid = lookup[c].valid;
        trig[c].addr  = lookup[c].addr;
        trig[c].asid  = lookup[c].asid;
        trig[c].vmid  = lookup[c].vmid;
        lookup[c]     = '0;
      end
      for (int k = 0; k < UpdLanes; k++) upd[k] = '0;
      maint.inv_all     = 1'b0;
      maint.flush_start = 1'b0;
      if (install_taken) begin
        install       = '0;
        install_taken = 0;
      end
    end
  endtask

  function automatic line_addr_t make_addr(int unsigned set);
    logic       [15:0] hi;
    hash_t             h;
    logic       [23:0] low;
    line_addr_t        addr;
    hi              = 16'($urandom);
    h               = hash_t'($urandom);
    h[SetWidth-1:0] = SetWidth'(set);
    low             = h ^ {hi, hi[15:8]};
    addr            = {hi, low};
    if (model.set_of(addr) != set) $fatal(1, "make_addr: hash mismatch");
    return addr;
  endfunction

  // Address on a given array but another row
  function automatic line_addr_t addr_on_array(int unsigned array);
    int unsigned set;
    set = ($urandom % Rows) * 8 + array;
    return make_addr(set);
  endfunction

  function automatic upd_cand_t make_cand(int core, line_addr_t addr, asid_t asid, vmid_t vmid);
    upd_cand_t cand;
    cand.valid    = 1'b1;
    cand.core     = core_id_t'(core);
    cand.addr     = addr;
    cand.asid     = asid;
    cand.vmid     = vmid;
    cand.ptr.core = core_id_t'(core);
    cand.ptr.seq  = {16'($urandom), 32'($urandom)};
    cand.ptr.slot = slot_t'($urandom % SlotsPerLine);
    cand.succ_count = 2'($urandom % 3);
    cand.succ0      = (cand.succ_count > 0) ? {8'($urandom), 32'($urandom)} : '0;
    cand.succ1      = (cand.succ_count > 1) ? {8'($urandom), 32'($urandom)} : '0;
    return cand;
  endfunction

  // Present candidates in this cycle; the model applies them in core order
  task automatic present_updates(upd_cand_t cands[$], bit to_model = 1);
    int order[$];
    if (cands.size() > UpdLanes) $fatal(1, "present_updates: too many candidates");
    foreach (cands[k]) begin
      upd[k] = cands[k];
      order.push_back(k);
    end
    order.sort() with (cands[item].core);
    if (to_model) begin
      foreach (order[k]) begin
        if (model.set_of(cands[order[k]].addr) == trace_set) begin
          $display("trace @%0d update core %0d addr %h", cyc, cands[order[k]].core,
                   cands[order[k]].addr);
        end
        model.update(cands[order[k]]);
      end
    end
  endtask

  task automatic present_update(upd_cand_t cand, bit to_model = 1);
    upd_cand_t cands[$];
    cands.push_back(cand);
    present_updates(cands, to_model);
  endtask

  // The lookup is presented now and its trigger follows in the next cycle,
  // as the stream engine registers its window match
  task automatic present_trig(int core, line_addr_t addr, asid_t asid, vmid_t vmid);
    lookup[core].valid = 1'b1;
    lookup[core].addr  = addr;
    lookup[core].asid  = asid;
    lookup[core].vmid  = vmid;
  endtask

  // Install handshake; the model decides at presentation
  task automatic do_install(int core, idx_entry_t entry);
    start_rec_t rec;
    while (install.valid) tick();
    install.valid = 1'b1;
    install.core  = core_id_t'(core);
    install.entry = entry;
    entry.valid   = 1'b1;
    entry.dirty   = 1'b0;
    if (model.set_of(entry.addr) == trace_set) begin
      $display("trace @%0d install core %0d addr %h", cyc, core, entry.addr);
    end
    if (model.install(entry)) begin
      rec.core  = core_id_t'(core);
      rec.entry = entry;
      exp_starts.push_back(rec);
    end
  endtask

  function automatic idx_entry_t make_entry(line_addr_t addr, asid_t asid, vmid_t vmid);
    idx_entry_t entry;
    entry.valid      = 1'b1;
    entry.dirty      = 1'b0;
    entry.addr       = addr;
    entry.asid       = asid;
    entry.vmid       = vmid;
    entry.ptr        = {4'($urandom), 16'($urandom), 32'($urandom), 4'($urandom % 12)};
    entry.succ_count = 2'($urandom % 3);
    entry.succ0      = {8'($urandom), 32'($urandom)};
    entry.succ1      = {8'($urandom), 32'($urandom)};
    return entry;
  endfunction

  task automatic wait_walk(int limit);
    longint start_count_walk;
    int     waited;
    start_count_walk = walk_done_count;
    waited           = 0;
    while (walk_done_count == start_count_walk) begin
      tick();
      waited++;
      if (waited > limit) $fatal(1, "walk_done not seen within %0d cycles", limit);
    end
  endtask

  task automatic inv_all();
    maint.inv_all = 1'b1;
    tick();
    model.clear_all();
    wait_walk(4 * Rows + 64);
  endtask

  task automatic start_flush(bit use_asid, bit use_vmid, asid_t asid, vmid_t vmid);
    maint.flush          = 1'b1;
    maint.flush_start    = 1'b1;
    maint.flush_use_asid = use_asid;
    maint.flush_use_vmid = use_vmid;
    maint.flush_asid     = asid;
    maint.flush_vmid     = vmid;
    model.flush.active   = 1;
    model.flush.use_asid = use_asid;
    model.flush.use_vmid = use_vmid;
    model.flush.asid     = asid;
    model.flush.vmid     = vmid;
    model.flush_walk();
  endtask

  task automatic end_flush();
    maint.flush        = 1'b0;
    model.flush.active = 0;
  endtask

  task automatic do_reset();
    rst_n         = 1'b0;
    cfg           = '0;
    maint         = '0;
    rec_active    = '1;
    pf_active     = '1;
    sample_exp    = '0;
    upd           = '0;
    lookup        = '0;
    trig          = '0;
    install       = '0;
    gnt_block     = '0;
    core_block    = '0;
    install_taken = 0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    clear_scoreboard();
  endtask

  // Settle and check that every trigger ended counted once
  task automatic drain_and_check(string label);
    int lost_starts[NumCores];
    tick(40);

    // Starts never seen are refused ones, allowed only with one context per core
    foreach (lost_starts[c]) lost_starts[c] = 0;
    if (Spc < 2) begin
      foreach (exp_starts[k]) lost_starts[exp_starts[k].core]++;
      exp_starts.delete();
    end
    for (int c = 0; c < NumCores; c++) begin
      if (open_trig[c].size() != 0) fail($sformatf("%s: core %0d has open triggers", label, c));
      if (presented[c] != responded[c] + timed_out[c]) begin
        fail($sformatf(
             "%s: core %0d presented %0d, admitted %0d, unanswered %0d",
             label,
             c,
             presented[c],
             responded[c],
             timed_out[c]
             ));
      end
      if (timed_out[c] + lost_starts[c] != refused_cnt[c]) begin
        fail($sformatf(
             "%s: core %0d unanswered %0d, starts lost %0d, refused counter %0d",
             label,
             c,
             timed_out[c],
             lost_starts[c],
             refused_cnt[c]
             ));
      end
      if (hits_cnt[c] != resp_hits[c]) begin
        fail($sformatf(
             "%s: core %0d hit counter %0d, hits seen %0d", label, c, hits_cnt[c], resp_hits[c]));
      end
    end
    if (track_victims && model.victims.size() != 0) begin
      fail($sformatf(
           "%s: %0d expected victims never seen, first addr %h",
           label,
           model.victims.size(),
           model.victims[0].addr
           ));
    end
    if (expect_no_drops && dropped_total != dropped_base) begin
      fail($sformatf(
           "%s: %0d updates dropped, the model cannot follow them",
           label,
           dropped_total - dropped_base
           ));
    end
    if (exp_starts.size() != 0) begin
      fail($sformatf("%s: %0d expected starts never seen", label, exp_starts.size()));
    end
  endtask

  function automatic int trig_index(int core, line_addr_t addr, longint t);
    foreach (trig_log[k]) begin
      if (trig_log[k].core == core && trig_log[k].addr == addr && trig_log[k].t == t) return k;
    end
    return -1;
  endfunction

  `include "dv/unit/idx/tb_idx_tests.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================

  initial begin
    string name;
    int    seed;
    cyc             = 0;
    dropped_total   = 0;
    sampled_total   = 0;
    merges_total    = 0;
    walk_done_count = 0;
    victim_count    = 0;
    start_count     = 0;
    errors          = 0;
    passed          = 0;
    check_lookups   = 1;
    track_victims   = 1;
    track_starts    = 1;
    expect_no_drops = 1;
    model           = new();
    if (!$value$plusargs("TEST=%s", name)) name = "hit_miss";
    if (!$value$plusargs("TRACE_SET=%d", trace_set)) trace_set = -1;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 50000;
    void'($urandom(seed));
    $display("test %s seed %0d", name, seed);
    do_reset();

    case (name)
      "hit_miss":           test_hit_miss();
      "refresh":            test_refresh();
      "lru":                test_lru();
      "merge":              test_merge();
      "conflict":           test_conflict();
      "admission":          test_admission();
      "forward":            test_forward();
      "victims":            test_victims();
      "victim_room":        test_victim_room();
      "install":            test_install();
      "walk_inv":           test_walk_inv();
      "inv_update_race":    test_inv_update_race();
      "flush":              test_flush();
      "sampling":           test_sampling();
      "uninit":             test_uninit();
      "reset_mid":          test_reset_mid();
      "random":             test_random();
      "random_long":        test_random();
      "random_maint":       test_random();
      "saturation_quarter": test_saturation(0, 0);
      "saturation_half":    test_saturation(1, 1);
      "saturation":         test_saturation(0, 1);
      "hold":               test_hold();
      "hold_retry":         test_hold_retry();
      "start_hit":          test_start_hit();
      default:              $fatal(1, "unknown test %s", name);
    endcase

    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    passed = 1'b1;
    $finish;
  end

  // Printed after the simulator's own finish line, so it is the last line
  final begin
    if (passed) $display("TEST PASSED");
  end

endmodule
