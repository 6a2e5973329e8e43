// ============================================================================
// tb_ifl.sv : Unit testbench of index fill and victim write-back
// ============================================================================

module tb_ifl;
  import dpf_pkg::*;
  import tb_axi_pkg::*;

  localparam dpf_cfg_t Cfg = SmallCfg;
  localparam longint unsigned TableBase = 64'h0000_0ABC_D000;
  localparam int unsigned SrcFill = 1;
  localparam int unsigned SrcVictim = 2;
  localparam int unsigned SrcWalk = 3;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  csr_cfg_t                     cfg;
  maint_t                       maint_q;
  fill_req_t    [TrigLanes-1:0] fill_q;
  idx_victim_t                  victim_q;
  idx_install_t                 install;
  logic                         install_ready_q;
  logic                         rd_req_valid;
  mif_req_t                     rd_req;
  logic                         rd_req_ready;
  logic                         rdata_valid;
  mif_rdata_t                   rdata;
  logic                         wr_req_valid;
  mif_req_t                     wr_req;
  logic                         wr_req_ready;
  logic                         wdata_valid;
  mif_wdata_t                   wdata;
  logic                         wdata_ready;
  logic                         wrsp_valid;
  mif_wrsp_t                    wrsp;
  logic                         walk_done;
  logic                         walk_failed;
  ifl_cnt_t                     cnt;
  axi_req_t                     axi_req;
  axi_rsp_t                     axi_rsp;
  mif_err_t                     err;
  err_cnt_t                     err_cnt;
  logic                         hist_rd_ready_unused;
  logic                         hist_rdata_valid;
  mif_rdata_t                   hist_rdata_unused;
  logic                         hist_wr_ready_unused;
  logic                         hist_wdata_ready_unused;
  logic                         hist_wrsp_valid;
  mif_wrsp_t                    hist_wrsp_unused;

  dpf_ifl #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .cfg_i          (cfg),
    .maint_i        (maint_q),
    .fill_req_i     (fill_q),
    .victim_i       (victim_q),
    .install_o      (install),
    .install_ready_i(install_ready_q),
    .rd_req_valid_o (rd_req_valid),
    .rd_req_o       (rd_req),
    .rd_req_ready_i (rd_req_ready),
    .rdata_valid_i  (rdata_valid),
    .rdata_i        (rdata),
    .wr_req_valid_o (wr_req_valid),
    .wr_req_o       (wr_req),
    .wr_req_ready_i (wr_req_ready),
    .wdata_valid_o  (wdata_valid),
    .wdata_o        (wdata),
    .wdata_ready_i  (wdata_ready),
    .wrsp_valid_i   (wrsp_valid),
    .wrsp_i         (wrsp),
    .walk_done_o    (walk_done),
    .walk_failed_o  (walk_failed),
    .cnt_o          (cnt)
  );

  dpf_mif #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_mif (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .hist_rd_req_valid_i(1'b0),
    .hist_rd_req_i      ('0),
    .hist_rd_req_ready_o(hist_rd_ready_unused),
    .hist_rdata_valid_o (hist_rdata_valid),
    .hist_rdata_o       (hist_rdata_unused),
    .hist_wr_req_valid_i(1'b0),
    .hist_wr_req_i      ('0),
    .hist_wr_req_ready_o(hist_wr_ready_unused),
    .hist_wdata_valid_i (1'b0),
    .hist_wdata_i       ('0),
    .hist_wdata_ready_o (hist_wdata_ready_unused),
    .hist_wrsp_valid_o  (hist_wrsp_valid),
    .hist_wrsp_o        (hist_wrsp_unused),
    .idx_rd_req_valid_i (rd_req_valid),
    .idx_rd_req_i       (rd_req),
    .idx_rd_req_ready_o (rd_req_ready),
    .idx_rdata_valid_o  (rdata_valid),
    .idx_rdata_o        (rdata),
    .idx_wr_req_valid_i (wr_req_valid),
    .idx_wr_req_i       (wr_req),
    .idx_wr_req_ready_o (wr_req_ready),
    .idx_wdata_valid_i  (wdata_valid),
    .idx_wdata_i        (wdata),
    .idx_wdata_ready_o  (wdata_ready),
    .idx_wrsp_valid_o   (wrsp_valid),
    .idx_wrsp_o         (wrsp),
    .axi_req_o          (axi_req),
    .axi_rsp_i          (axi_rsp),
    .err_o              (err),
    .err_cnt_o          (err_cnt)
  );

  tb_axi_mem u_mem (
    .clk_i (clk),
    .rst_ni(rst_n),
    .req_i (axi_req),
    .rsp_o (axi_rsp)
  );

  // ==========================================================================
  // In-memory table model
  // ==========================================================================

  typedef struct {
    bit          is_victim;
    int unsigned core;
    idx_entry_t  entry;
    bit          killed;
    bit          read_err;
  } op_t;

  typedef struct {
    int unsigned core;
    idx_entry_t  entry;
    int unsigned bucket;
  } exp_install_t;

  typedef struct {
    int unsigned     core;
    longint unsigned addr;
    int unsigned     kind;
    int unsigned     src;
  } exp_err_t;

  idx_mem_entry_t tbl          [int unsigned];
  op_t            ops          [int unsigned] [$];
  exp_install_t   exp_install  [ $];
  exp_install_t   maybe_install[ $];
  exp_err_t       exp_err      [ $];
  int unsigned    install_hold [int unsigned];
  int unsigned    rd_out       [int unsigned];
  int unsigned    wr_out       [int unsigned];
  int unsigned    rd_tag_bucket[32];
  int unsigned    wr_tag_bucket[32];
  bit             rd_tag_err   [32];
  int unsigned    rd_tag_beats [32];

  // Counter totals, expected and seen
  int unsigned exp_fills, exp_fills_dropped, exp_victims_written, exp_victims_dropped;
  int unsigned fills_seen, fills_dropped_seen, victims_written_seen, victims_dropped_seen;
  int unsigned walk_done_seen;
  int unsigned walk_failed_seen;

  // Walk kind, 0 for none
  int unsigned walk_mode = 0;
  int unsigned walk_reads              [int unsigned];
  int unsigned walk_writes             [int unsigned];
  bit          walk_write_due          [int unsigned];
  bit          walk_clear              [int unsigned] [8];
  bit          victim_open             [int unsigned];
  int unsigned walk_errors;
  int unsigned installs_seen;
  int unsigned errors_seen;
  int unsigned idx_writes_out;
  int unsigned idx_writes_max;
  longint      cycle;
  longint      cycle_limit = 400000;
  bit          passed = 1'b0;
  bit          w_mid_burst = 1'b0;
  bit          err_en = 1'b0;
  int unsigned install_ready_pct = 100;

  function automatic int unsigned table_buckets();
    return 1 << cfg.table_log2;
  endfunction

  function automatic int unsigned bucket_of(line_addr_t addr);
    return int'(line_hash(addr)) & (table_buckets() - 1);
  endfunction

  function automatic longint unsigned bucket_addr(int unsigned bucket);
    return TableBase + 64'(bucket) * 256;
  endfunction

  function automatic int unsigned addr_bucket(longint unsigned addr);
    return int'((addr - TableBase) >> 8);
  endfunction

  function automatic idx_mem_entry_t mem_of(idx_entry_t entry, int unsigned age);
    idx_mem_entry_t mem;
    mem            = '0;
    mem.valid      = 1'b1;
    mem.addr       = entry.addr;
    mem.asid       = entry.asid;
    mem.vmid       = entry.vmid;
    mem.ptr        = entry.ptr;
    mem.succ_count = entry.succ_count;
    mem.succ0      = entry.succ0;
    mem.succ1      = entry.succ1;
    mem.age        = 3'(age);
    return mem;
  endfunction

  function automatic idx_entry_t chip_of(idx_mem_entry_t mem);
    idx_entry_t entry;
    entry            = '0;
    entry.valid      = 1'b1;
    entry.addr       = mem.addr;
    entry.asid       = mem.asid;
    entry.vmid       = mem.vmid;
    entry.ptr        = mem.ptr;
    entry.succ_count = mem.succ_count;
    entry.succ0      = mem.succ0;
    entry.succ1      = mem.succ1;
    return entry;
  endfunction

  function automatic line_addr_t addr_in_bucket(int unsigned bucket);
    line_addr_t addr;
    do begin
      addr = {$urandom, $urandom};
    end while (bucket_of(
        addr
    ) != bucket);
    return addr;
  endfunction

  function automatic idx_entry_t random_entry(line_addr_t addr, int unsigned vmid);
    idx_entry_t entry;
    entry            = '0;
    entry.valid      = 1'b1;
    entry.dirty      = 1'b1;
    entry.addr       = addr;
    entry.asid       = asid_t'($urandom % 4);
    entry.vmid       = vmid_t'(vmid);
    entry.ptr.core   = core_id_t'($urandom % 4);
    entry.ptr.seq    = seq_t'({$urandom, $urandom});
    entry.ptr.slot   = slot_t'($urandom % 12);
    entry.succ_count = 2'($urandom % 3);
    entry.succ0      = {$urandom, $urandom};
    entry.succ1      = {$urandom, $urandom};
    return entry;
  endfunction

  task automatic put_slot(int unsigned bucket, int unsigned slot, idx_mem_entry_t mem);
    tbl[bucket*8+slot]                       = mem;
    u_mem.mem[(bucket_addr(bucket)>>5)+slot] = beat_data_t'(mem);
  endtask

  // Whole table preloaded
  task automatic preload(int unsigned valid_pct);
    for (int unsigned b = 0; b < table_buckets(); b++) begin
      for (int unsigned k = 0; k < 8; k++) begin
        if (($urandom % 100) < valid_pct) begin
          put_slot(b, k, mem_of(random_entry(addr_in_bucket(b), 1 + $urandom % 2), $urandom % 8));
        end else begin
          put_slot(b, k, '0);
        end
      end
    end
  endtask

  function automatic int model_find(int unsigned bucket, line_addr_t addr, vmid_t vmid);
    for (int k = 0; k < 8; k++) begin
      if (tbl[bucket*8+k].valid && (tbl[bucket*8+k].addr == addr) && (tbl[bucket*8+k].vmid == vmid))
        return k;
    end
    return -1;
  endfunction

  // Same address, invalid, oldest
  task automatic model_merge(idx_entry_t entry);
    int unsigned bucket;
    int          target;
    int unsigned oldest_age;
    bucket = bucket_of(entry.addr);
    target = model_find(bucket, entry.addr, entry.vmid);
    if (target < 0) begin
      for (int k = 0; k < 8; k++) begin
        if (!tbl[bucket*8+k].valid) begin
          target = k;
          break;
        end
      end
    end
    if (target < 0) begin
      target     = 0;
      oldest_age = tbl[bucket*8].age;
      for (int k = 1; k < 8; k++) begin
        if (tbl[bucket*8+k].age > oldest_age) begin
          target     = k;
          oldest_age = tbl[bucket*8+k].age;
        end
      end
    end
    for (int k = 0; k < 8; k++) begin
      if (k == target) begin
        tbl[bucket*8+k] = mem_of(entry, 0);
      end else if (tbl[bucket*8+k].valid && (tbl[bucket*8+k].age != 7)) begin
        tbl[bucket*8+k].age = tbl[bucket*8+k].age + 1;
      end
    end
  endtask

  function automatic bit flush_match(idx_entry_t entry);
    if (!maint_q.flush || !(maint_q.flush_use_asid || maint_q.flush_use_vmid)) return 1'b0;
    if (maint_q.flush_use_asid && (entry.asid != maint_q.flush_asid)) return 1'b0;
    if (maint_q.flush_use_vmid && (entry.vmid != maint_q.flush_vmid)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int unsigned tag_src(mif_tag_t tag);
    return int'(tag[4:3]);
  endfunction

  // Cleared by running flush
  function automatic bit walk_match(idx_mem_entry_t mem);
    if (!mem.valid || !(maint_q.flush_use_asid || maint_q.flush_use_vmid)) return 1'b0;
    if (maint_q.flush_use_asid && (mem.asid != maint_q.flush_asid)) return 1'b0;
    if (maint_q.flush_use_vmid && (mem.vmid != maint_q.flush_vmid)) return 1'b0;
    return 1'b1;
  endfunction

  // Whole table against model
  task automatic check_table(string what);
    for (int unsigned b = 0; b < table_buckets(); b++) begin
      for (int unsigned k = 0; k < 8; k++) begin
        beat_data_t got;
        got = u_mem.read_beat((bucket_addr(b) >> 5) + k);
        if (got != beat_data_t'(tbl[b*8+k]))
          $fatal(
              1,
              "%s: bucket %0d slot %0d is %h, expected %h",
              what,
              b,
              k,
              got,
              beat_data_t'(tbl[b*8+k])
          );
      end
    end
  endtask

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  fill_req_t   [TrigLanes-1:0] fill_next;
  idx_victim_t                 victim_next;
  logic                        inv_all_next;
  logic                        flush_start_next;

  task automatic clear_next();
    fill_next        = '0;
    victim_next      = '0;
    inv_all_next     = 1'b0;
    flush_start_next = 1'b0;
  endtask

  // Queued for next edge
  task automatic send_fill(int lane, line_addr_t addr, asid_t asid, vmid_t vmid, int unsigned core,
                           bit starts);
    fill_next[lane] = '{
        valid: 1'b1,
        core: core_id_t'(core),
        addr: addr,
        asid: asid,
        vmid: vmid
    };
    if (starts) begin
      idx_entry_t  probe;
      int unsigned bucket;
      probe      = '0;
      probe.addr = addr;
      probe.asid = asid;
      probe.vmid = vmid;
      bucket     = bucket_of(addr);
      ops[bucket].push_back('{is_victim: 1'b0, core: core, entry: probe, killed: 1'b0,
                            read_err: 1'b0});
    end else begin
      exp_fills_dropped++;
    end
  endtask

  // A victim that matches the running flush is discarded without a count.
  task automatic send_victim_flushed(idx_entry_t entry);
    victim_next = '{valid: 1'b1, entry: entry};
  endtask

  task automatic send_victim(idx_entry_t entry, bit starts);
    victim_next = '{valid: 1'b1, entry: entry};
    if (starts) begin
      int unsigned bucket = bucket_of(entry.addr);
      ops[bucket].push_back('{is_victim: 1'b1, core: entry.ptr.core, entry: entry, killed: 1'b0,
                            read_err: 1'b0});
    end else begin
      exp_victims_dropped++;
    end
  endtask

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  function automatic int unsigned live_ops();
    int unsigned n;
    n = 0;
    foreach (ops[b]) n += ops[b].size();
    foreach (install_hold[b]) n += install_hold[b];
    return n;
  endfunction

  task automatic wait_idle(string what);
    int guard;
    guard = 0;
    while ((live_ops() != 0) || (exp_install.size() != 0) || (exp_err.size() != 0)) begin
      step();
      guard++;
      if (guard > 50000) $fatal(1, "%s: %0d operations did not finish", what, live_ops());
    end
    repeat (10) step();
  endtask

  task automatic check_counts(string what);
    if ((fills_seen != exp_fills) || (fills_dropped_seen != exp_fills_dropped)
        || (victims_written_seen != exp_victims_written) || (victims_dropped_seen != exp_victims_dropped))
      $fatal(
          1,
          "%s: counters fills %0d/%0d dropped %0d/%0d written %0d/%0d victims dropped %0d/%0d",
          what,
          fills_seen,
          exp_fills,
          fills_dropped_seen,
          exp_fills_dropped,
          victims_written_seen,
          exp_victims_written,
          victims_dropped_seen,
          exp_victims_dropped
      );
  endtask

  // ==========================================================================
  // Drivers and monitors
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // Stimulus queued during reset is presented in the first cycle after it.
      fill_q              <= fill_next;
      victim_q            <= victim_next;
      install_ready_q     <= 1'b0;
      maint_q.inv_all     <= 1'b0;
      maint_q.flush_start <= 1'b0;
      w_mid_burst = 1'b0;
      clear_next();
    end else begin
      cycle++;
      if (cycle > cycle_limit) $fatal(1, "watchdog: %0d cycles", cycle);

      // Stimulus, one-cycle pulses
      fill_q              <= fill_next;
      victim_q            <= victim_next;
      maint_q.inv_all     <= inv_all_next;
      maint_q.flush_start <= flush_start_next;
      if (inv_all_next) begin
        foreach (ops[b]) begin
          foreach (ops[b][i]) ops[b][i].killed = 1'b1;
        end
      end
      if (inv_all_next || flush_start_next) begin
        walk_mode = inv_all_next ? 1 : 2;
        walk_reads.delete();
        walk_writes.delete();
        walk_write_due.delete();
        walk_errors = 0;
      end
      if (flush_start_next) begin
        maint_q.flush = 1'b1;

        // An install already decided may still appear, or be filtered.
        for (int i = exp_install.size() - 1; i >= 0; i--) begin
          if (flush_match(exp_install[i].entry)) begin
            maybe_install.push_back(exp_install[i]);
            install_hold[exp_install[i].bucket]--;
            if (install_hold[exp_install[i].bucket] == 0)
              install_hold.delete(exp_install[i].bucket);
            exp_install.delete(i);
          end
        end
      end
      clear_next();
      install_ready_q <= (($urandom % 100) < install_ready_pct);

      // One read per bucket
      if (rd_req_valid && rd_req_ready) begin
        int unsigned b;
        b = addr_bucket(64'(rd_req.addr));
        if ((64'(rd_req.addr) != bucket_addr(b)) || (rd_req.len != 7))
          $fatal(1, "ifl: read %h/%0d is not a bucket", rd_req.addr, rd_req.len);
        if ((rd_out[b] != 0) || (wr_out[b] != 0)) $fatal(1, "ifl: bucket %0d read while busy", b);
        if (tag_src(rd_req.tag) == SrcWalk) begin
          if (walk_mode != 2) $fatal(1, "ifl: walk read of bucket %0d outside a flush walk", b);
          if (victim_open.exists(b))
            $fatal(1, "ifl: walk read of bucket %0d inside a victim write-back", b);
          if (rd_req.core != 0) $fatal(1, "ifl: walk read with core %0d", rd_req.core);
          if (walk_reads.exists(b)) walk_reads[b]++;
          else walk_reads[b] = 1;
        end else begin
          if (ops[b].size() == 0) $fatal(1, "ifl: read of bucket %0d without an operation", b);
          if (rd_req.core != core_id_t'(ops[b][0].core))
            $fatal(1, "ifl: read core %0d, operation core %0d", rd_req.core, ops[b][0].core);
          if (tag_src(rd_req.tag) != (ops[b][0].is_victim ? SrcVictim : SrcFill))
            $fatal(1, "ifl: read tag %h of the wrong source", rd_req.tag);
        end
        rd_out[b]++;
        rd_tag_bucket[rd_req.tag] = b;
        rd_tag_err[rd_req.tag]    = 1'b0;
        rd_tag_beats[rd_req.tag]  = 0;
      end
      if (rdata_valid) begin
        int unsigned b;
        b = rd_tag_bucket[rdata.tag];
        rd_tag_err[rdata.tag] |= rdata.err;
        rd_tag_beats[rdata.tag]++;
        if (rdata.last && (tag_src(rdata.tag) == SrcWalk)) begin
          rd_out[b]--;
          if (rd_tag_err[rdata.tag]) begin
            exp_err.push_back('{core: 0, addr: bucket_addr(b), src: SrcWalk,
                              kind:
                              4 + (
                              (
                              err_region(err_en && !u_mem.err_wr_only, bucket_addr(b)) == ErrDec
                              ) ?
                              1
                              : 0
                              )
                              });
            walk_errors++;
          end else begin
            bit any;
            any = 1'b0;
            for (int k = 0; k < 8; k++) begin
              walk_clear[b][k] = walk_match(tbl[b*8+k]);
              any |= walk_clear[b][k];
            end
            if (any) walk_write_due[b] = 1'b1;
          end
        end else if (rdata.last) begin
          op_t op;
          rd_out[b]--;
          op = ops[b][0];
          if (rd_tag_err[rdata.tag]) begin
            int unsigned region;
            region = err_region(err_en && !u_mem.err_wr_only, bucket_addr(b));
            exp_err.push_back('{core: op.core, addr: bucket_addr(b),
                              src: op.is_victim ? SrcVictim : SrcFill,
                              kind: 4 + ((region == ErrDec) ? 1 : 0)});
            void'(ops[b].pop_front());
          end else if (!op.is_victim) begin
            int slot;
            exp_fills++;
            slot = model_find(b, op.entry.addr, op.entry.vmid);
            if ((slot >= 0) && !op.killed && !flush_match(chip_of(tbl[b*8+slot]))) begin
              exp_install.push_back('{core: op.core, entry: chip_of(tbl[b*8+slot]), bucket: b});
              install_hold[b]++;
            end
            void'(ops[b].pop_front());
          end else begin
            victim_open[b] = 1'b1;
          end
        end
      end

      // Bucket writes
      if (wr_req_valid && wr_req_ready) begin
        int unsigned b;
        b = addr_bucket(64'(wr_req.addr));
        if ((64'(wr_req.addr) != bucket_addr(b)) || (wr_req.len != 7))
          $fatal(1, "ifl: write %h/%0d is not a bucket", wr_req.addr, wr_req.len);
        if ((rd_out[b] != 0) || (wr_out[b] != 0))
          $fatal(1, "ifl: bucket %0d written while busy", b);
        if (tag_src(wr_req.tag) == SrcWalk) begin
          if (wr_req.core != 0) $fatal(1, "ifl: walk write with core %0d", wr_req.core);
          if (walk_mode == 2) begin
            if (!walk_write_due.exists(b))
              $fatal(1, "ifl: walk wrote bucket %0d without a matching entry", b);
            walk_write_due.delete(b);
          end else if (walk_mode != 1) begin
            $fatal(1, "ifl: walk write of bucket %0d outside a walk", b);
          end
          if (walk_writes.exists(b)) walk_writes[b]++;
          else walk_writes[b] = 1;
        end else begin
          if ((ops[b].size() == 0) || !ops[b][0].is_victim)
            $fatal(1, "ifl: write of bucket %0d without a victim", b);
          if (wr_req.core != core_id_t'(ops[b][0].core))
            $fatal(1, "ifl: write core %0d, victim core %0d", wr_req.core, ops[b][0].core);
          if (tag_src(wr_req.tag) != SrcVictim) $fatal(1, "ifl: victim write tag %h", wr_req.tag);
        end
        wr_out[b]++;
        wr_tag_bucket[wr_req.tag] = b;
      end
      if (wrsp_valid) begin
        int unsigned b;
        bit          walk;
        b    = wr_tag_bucket[wrsp.tag];
        walk = (tag_src(wrsp.tag) == SrcWalk);
        wr_out[b]--;
        if (wrsp.err) begin
          int unsigned region;
          region = err_region(err_en, bucket_addr(b));
          exp_err.push_back('{core: walk ? 0 : ops[b][0].core, addr: bucket_addr(b),
                            src: walk ? SrcWalk : SrcVictim,
                            kind: 6 + ((region == ErrDec) ? 1 : 0)});
          if (walk) walk_errors++;
        end
        if (walk) begin
          if (!wrsp.err) begin
            for (int k = 0; k < 8; k++) begin
              if ((walk_mode == 1) || walk_clear[b][k]) tbl[b*8+k] = '0;
            end
          end
        end else begin
          if (!wrsp.err) begin
            model_merge(ops[b][0].entry);
            exp_victims_written++;
          end
          victim_open.delete(b);
          void'(ops[b].pop_front());
        end
      end

      // Index write IDs in use
      if (axi_req.aw_valid && axi_rsp.aw_ready && (axi_req.aw.id >= 14)) idx_writes_out++;
      if (axi_rsp.b_valid && axi_req.b_ready && (axi_rsp.b.id >= 14)) idx_writes_out--;
      if (idx_writes_out > idx_writes_max) idx_writes_max = idx_writes_out;

      // W never pauses in a burst
      if (wdata_ready && !wdata_valid) $fatal(1, "ifl: mif waited for write data");
      if (w_mid_burst && !axi_req.w_valid) $fatal(1, "W paused inside a burst");
      if (axi_req.w_valid && axi_rsp.w_ready) w_mid_burst = !axi_req.w.last;

      // Installs
      if (install.valid && install_ready_q) begin
        bit found;
        found = 1'b0;
        if (install.entry.dirty) $fatal(1, "ifl: install marked dirty");
        foreach (exp_install[i]) begin
          if ((exp_install[i].core == install.core) && (exp_install[i].entry == install.entry)) begin
            install_hold[exp_install[i].bucket]--;
            if (install_hold[exp_install[i].bucket] == 0)
              install_hold.delete(exp_install[i].bucket);
            exp_install.delete(i);
            found = 1'b1;
            break;
          end
        end
        foreach (maybe_install[i]) begin
          if (!found && (maybe_install[i].core == install.core) && (maybe_install[i].entry == install.entry)) begin
            maybe_install.delete(i);
            found = 1'b1;
          end
        end
        if (!found)
          $fatal(1, "ifl: unexpected install of %h for core %0d", install.entry.addr, install.core);
        installs_seen++;
      end

      // Errors from mif
      if (err.valid) begin
        bit found;
        found = 1'b0;
        foreach (exp_err[i]) begin
          if ((exp_err[i].core == err.core) && (exp_err[i].addr == 64'(err.addr))
              && (exp_err[i].kind == int'(err.kind)) && (exp_err[i].src == int'(err.src))) begin
            exp_err.delete(i);
            found = 1'b1;
            break;
          end
        end
        if (!found)
          $fatal(
              1,
              "unexpected err_o core %0d addr %h kind %0d source %0d",
              err.core,
              err.addr,
              err.kind,
              err.src
          );
        errors_seen++;
      end
      if (hist_rdata_valid || hist_wrsp_valid || (err_cnt.stray != 0))
        $fatal(1, "traffic on the history side");

      // Counters
      fills_seen += cnt.fills;
      fills_dropped_seen += cnt.fills_dropped;
      victims_written_seen += cnt.victims_written;
      victims_dropped_seen += cnt.victims_dropped;
      walk_done_seen += walk_done;
      walk_failed_seen += walk_done && walk_failed;
      if (walk_done) begin
        if (walk_mode == 0) $fatal(1, "ifl: walk done without a walk");
        if (walk_failed != (walk_errors != 0))
          $fatal(
              1, "ifl: walk failed flag %0d after %0d failed transactions", walk_failed, walk_errors
          );
        if (walk_mode == 2) begin
          if (walk_write_due.size() != 0)
            $fatal(1, "ifl: %0d walk writes missing", walk_write_due.size());
          for (int unsigned b = 0; b < table_buckets(); b++) begin
            if (!walk_reads.exists(b) || (walk_reads[b] != 1))
              $fatal(1, "ifl: bucket %0d not read once by the walk", b);
          end
          maint_q.flush = 1'b0;
        end else begin
          for (int unsigned b = 0; b < table_buckets(); b++) begin
            if (!walk_writes.exists(b) || (walk_writes[b] != 1))
              $fatal(1, "ifl: bucket %0d not written once by the walk", b);
          end
        end
        walk_mode = 0;
      end
    end
  end

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic test_fill();
    line_addr_t present     [$];
    vmid_t      present_vmid[$];
    preload(60);
    foreach (tbl[i]) begin
      if (tbl[i].valid) begin
        present.push_back(tbl[i].addr);
        present_vmid.push_back(tbl[i].vmid);
      end
    end
    for (int n = 0; n < 60; n++) begin
      int unsigned pick;
      int unsigned kind;
      pick = $urandom % present.size();
      kind = $urandom % 4;
      if (kind <= 1) send_fill(0, present[pick], 2, present_vmid[pick], $urandom % 4, 1'b1);
      else if (kind == 2)
        send_fill(0, present[pick], 2, present_vmid[pick] ^ 16'h3, $urandom % 4, 1'b1);
      else send_fill(0, {$urandom, $urandom}, 2, 1, $urandom % 4, 1'b1);
      step();
      wait_idle("fill");
    end

    // Two lanes, then one bucket
    send_fill(0, present[0], 0, present_vmid[0], 1, 1'b1);
    send_fill(1, addr_in_bucket((bucket_of(present[0]) + 1) % table_buckets()), 0, 1, 2, 1'b1);
    step();
    wait_idle("fill pair");
    send_fill(0, present[1], 0, present_vmid[1], 3, 1'b1);
    send_fill(1, addr_in_bucket(bucket_of(present[1])), 0, 1, 2, 1'b0);
    step();
    wait_idle("fill same bucket");
    check_counts("fill");
    if (installs_seen < 20) $fatal(1, "fill: only %0d installs", installs_seen);
  endtask

  task automatic test_merge();
    idx_entry_t entry;
    line_addr_t addr;
    preload(100);

    // Same address, bucket 1
    entry = chip_of(tbl[1*8+3]);
    entry = random_entry(entry.addr, entry.vmid);
    send_victim(entry, 1'b1);
    step();
    wait_idle("merge same");
    if (u_mem.read_beat((bucket_addr(1) >> 5) + 3) != beat_data_t'(mem_of(entry, 0)))
      $fatal(1, "merge: same address not replaced in place");

    // First invalid slot, bucket 2
    put_slot(2, 5, '0);
    put_slot(2, 6, '0);
    entry = random_entry(addr_in_bucket(2), 1);
    send_victim(entry, 1'b1);
    step();
    wait_idle("merge invalid");
    if (u_mem.read_beat((bucket_addr(2) >> 5) + 5) != beat_data_t'(mem_of(entry, 0)))
      $fatal(1, "merge: first invalid slot not used");

    // Oldest of a full bucket
    for (int k = 0; k < 8; k++) begin
      idx_mem_entry_t mem;
      mem     = tbl[3*8+k];
      mem.age = 3'(k == 2 ? 7 : (k == 6 ? 7 : k % 5));
      put_slot(3, k, mem);
    end
    entry = random_entry(addr_in_bucket(3), 2);
    send_victim(entry, 1'b1);
    step();
    wait_idle("merge oldest");
    if (u_mem.read_beat((bucket_addr(3) >> 5) + 2) != beat_data_t'(mem_of(entry, 0)))
      $fatal(1, "merge: oldest slot not replaced");
    check_table("merge directed");

    // Random victims, one by one
    for (int n = 0; n < 80; n++) begin
      int unsigned b;
      b = $urandom % table_buckets();
      if ($urandom % 3 == 0) begin
        int unsigned k;
        k = $urandom % 8;
        if (tbl[b*8+k].valid) addr = tbl[b*8+k].addr;
        else addr = addr_in_bucket(b);
        entry = random_entry(addr, tbl[b*8+k].valid ? tbl[b*8+k].vmid : 1);
      end else begin
        entry = random_entry(addr_in_bucket(b), 1 + $urandom % 2);
      end
      send_victim(entry, 1'b1);
      step();
      wait_idle("merge random");
    end
    check_table("merge random");
    check_counts("merge");
  endtask

  task automatic test_serial();
    idx_entry_t first;
    idx_entry_t entry;
    preload(100);
    u_mem.r_lat_min = 20;
    u_mem.r_lat_max = 40;

    // Three victims on one bucket
    first           = random_entry(addr_in_bucket(4), 1);
    send_victim(first, 1'b1);
    step();
    send_fill(0, addr_in_bucket(4), 0, 1, 2, 1'b0);
    send_victim(random_entry(addr_in_bucket(4), 2), 1'b1);
    step();
    send_victim(random_entry(addr_in_bucket(9), 1), 1'b1);
    step();
    entry = random_entry(first.addr, first.vmid);
    send_victim(entry, 1'b1);
    step();
    send_fill(1, addr_in_bucket(4), 0, 1, 3, 1'b0);
    step();
    wait_idle("serial");
    check_table("serial");

    // Dense victims, few buckets
    for (int n = 0; n < 200; n++) begin
      if (live_ops() < 6) begin
        send_victim(random_entry(addr_in_bucket($urandom % 3), 1 + $urandom % 2), 1'b1);
      end
      step();
    end
    wait_idle("serial burst");
    check_table("serial burst");
    check_counts("serial");
  endtask

  task automatic test_full();
    int unsigned b;
    cfg.table_log2 = 8;
    preload(0);
    u_mem.r_lat_min = 300;
    u_mem.r_lat_max = 400;
    b               = 0;

    // Two fills a cycle
    for (int n = 0; n < 20; n++) begin
      send_fill(0, addr_in_bucket(b), 0, 1, 1, (n < 4));
      send_fill(1, addr_in_bucket(b + 1), 0, 1, 2, (n < 4));
      b += 2;
      step();
    end
    for (int n = 0; n < 5; n++) begin
      send_victim(random_entry(addr_in_bucket(200 + n), 1), 1'b0);
      step();
    end
    repeat (20) step();
    check_counts("full, while busy");
    u_mem.r_lat_min = 5;
    u_mem.r_lat_max = 10;
    wait_idle("full");
    send_fill(0, addr_in_bucket(250), 0, 1, 3, 1'b1);
    send_victim(random_entry(addr_in_bucket(251), 1), 1'b1);
    step();
    wait_idle("full after");
    check_table("full");
    check_counts("full");
  endtask

  task automatic test_errors();
    idx_entry_t entry;
    err_en       = 1'b1;
    u_mem.err_en = 1'b1;
    preload(100);

    // Failed reads
    send_fill(0, tbl[13*8+2].addr, 0, tbl[13*8+2].vmid, 3, 1'b1);
    send_victim(random_entry(addr_in_bucket(14), 1), 1'b1);
    step();
    wait_idle("errors read");
    check_table("errors read");

    // Failed writes keep bucket
    u_mem.err_wr_only = 1'b1;
    send_victim(random_entry(addr_in_bucket(13), 2), 1'b1);
    step();
    send_victim(random_entry(addr_in_bucket(14), 1), 1'b1);
    step();
    entry = random_entry(addr_in_bucket(2), 1);
    send_victim(entry, 1'b1);
    step();
    wait_idle("errors write");
    send_fill(0, tbl[14*8+5].addr, 0, tbl[14*8+5].vmid, 1, 1'b1);
    step();
    wait_idle("errors write");
    check_table("errors write");
    check_counts("errors");
    if (errors_seen != 4) $fatal(1, "errors: %0d errors reported, 4 expected", errors_seen);
  endtask

  task automatic test_walk();
    int unsigned done_before;
    cfg.table_log2 = 6;
    preload(70);

    // Fill in flight at walk start
    u_mem.r_lat_min = 30;
    u_mem.r_lat_max = 30;
    send_fill(0, tbl[7*8+1].valid ? tbl[7*8+1].addr : addr_in_bucket(7), 0, tbl[7*8+1].vmid, 2,
              1'b1);
    step();
    step();
    inv_all_next = 1'b1;
    step();
    for (int n = 0; n < 30; n++) begin
      send_fill(n % 2, addr_in_bucket(n), 0, 1, 1, 1'b0);
      if (n % 3 == 0) send_victim(random_entry(addr_in_bucket(n), 1), 1'b0);
      step();
    end
    u_mem.r_lat_min = 1;
    u_mem.r_lat_max = 20;
    while (walk_done_seen == 0) step();
    foreach (tbl[i]) begin
      if (tbl[i] != '0) $fatal(1, "walk: slot %0d not cleared in the model", i);
    end
    repeat (50) step();
    if (walk_done_seen != 1) $fatal(1, "walk: %0d done pulses", walk_done_seen);
    check_table("walk");
    if (idx_writes_max != 2)
      $fatal(1, "walk: %0d index writes at once, 2 expected", idx_writes_max);

    // Write errors reported, walk continues
    preload(50);
    err_en            = 1'b1;
    u_mem.err_en      = 1'b1;
    u_mem.err_wr_only = 1'b1;
    done_before       = walk_done_seen;
    inv_all_next      = 1'b1;
    step();
    while (walk_done_seen == done_before) step();
    repeat (20) step();
    if (walk_done_seen != done_before + 1) $fatal(1, "walk: extra done pulses");
    wait_idle("walk errors");
    check_table("walk errors");
    if (errors_seen != 8) $fatal(1, "walk: %0d errors, 8 expected", errors_seen);

    // Fills run again afterwards
    send_fill(0, addr_in_bucket(3), 0, 1, 1, 1'b1);
    step();
    wait_idle("walk after");
    check_counts("walk");
  endtask

  task automatic test_flush();
    idx_entry_t entry;
    preload(0);
    for (int n = 0; n < 8; n++) begin
      entry      = random_entry(addr_in_bucket(n), 1 + n % 2);
      entry.asid = asid_t'(n % 4 == 0 ? 16'h77 : 16'h12);
      put_slot(n, 4, mem_of(entry, 1));
    end
    maint_q.flush          = 1'b1;
    maint_q.flush_use_asid = 1'b1;
    maint_q.flush_use_vmid = 1'b0;
    maint_q.flush_asid     = 16'h77;
    for (int n = 0; n < 8; n++) begin
      send_fill(0, tbl[n*8+4].addr, 16'h12, tbl[n*8+4].vmid, 1, 1'b1);
      step();
      wait_idle("flush asid");
    end
    if (installs_seen != 6) $fatal(1, "flush: %0d installs by asid, 6 expected", installs_seen);
    maint_q.flush_use_asid = 1'b0;
    maint_q.flush_use_vmid = 1'b1;
    maint_q.flush_vmid     = 16'h2;
    for (int n = 0; n < 8; n++) begin
      send_fill(1, tbl[n*8+4].addr, 16'h12, tbl[n*8+4].vmid, 2, 1'b1);
      step();
      wait_idle("flush vmid");
    end
    if (installs_seen != 10) $fatal(1, "flush: %0d installs in all, 10 expected", installs_seen);
    maint_q.flush = 1'b0;
    check_counts("flush");
  endtask

  // Two ASIDs and VMIDs preloaded
  task automatic preload_tenants(int unsigned valid_pct);
    for (int unsigned b = 0; b < table_buckets(); b++) begin
      for (int unsigned k = 0; k < 8; k++) begin
        if (($urandom % 100) < valid_pct) begin
          idx_entry_t entry;
          entry      = random_entry(addr_in_bucket(b), 1 + $urandom % 2);
          entry.asid = ($urandom % 3 == 0) ? 16'h77 : 16'h12;
          put_slot(b, k, mem_of(entry, $urandom % 8));
        end else begin
          put_slot(b, k, '0);
        end
      end
    end
  endtask

  // No entry of the memory matches the flush, except in buckets whose walk
  // failed.
  task automatic check_flushed(string what, bit allow_failed);
    for (int unsigned b = 0; b < table_buckets(); b++) begin
      bit failed_bucket;
      failed_bucket = allow_failed && (err_region(1'b1, bucket_addr(b)) != ErrNone);
      for (int unsigned k = 0; k < 8; k++) begin
        if (!failed_bucket && walk_match(
                idx_mem_entry_t'(u_mem.read_beat((bucket_addr(b) >> 5) + k))
            ))
          $fatal(1, "%s: bucket %0d slot %0d still matches the flush", what, b, k);
      end
    end
  endtask

  task automatic start_flush(bit use_asid, bit use_vmid, asid_t asid, vmid_t vmid);
    maint_q.flush_use_asid = use_asid;
    maint_q.flush_use_vmid = use_vmid;
    maint_q.flush_asid     = asid;
    maint_q.flush_vmid     = vmid;
    flush_start_next       = 1'b1;
  endtask

  task automatic wait_walk(string what, int unsigned done_before);
    int guard;
    guard = 0;
    while (walk_done_seen == done_before) begin
      step();
      guard++;
      if (guard > 100000) $fatal(1, "%s: walk did not finish", what);
    end
  endtask

  // Flush walks, small table
  task automatic test_walk_flush();
    int unsigned b0;
    int          k0;
    idx_entry_t  entry;
    int unsigned done_before;
    int unsigned errors_before;
    cfg.table_log2 = 6;
    preload_tenants(60);

    // Matching fill in flight
    b0         = 5 + $urandom % 8;
    k0         = $urandom % 8;
    entry      = random_entry(addr_in_bucket(b0), 1);
    entry.asid = 16'h77;
    put_slot(b0, k0, mem_of(entry, 2));
    u_mem.r_lat_min = 40;
    u_mem.r_lat_max = 40;
    send_fill(0, entry.addr, 16'h77, entry.vmid, 2, 1'b1);
    step();
    step();
    done_before = walk_done_seen;
    start_flush(1'b1, 1'b0, 16'h77, '0);
    step();
    u_mem.r_lat_min = 1;
    u_mem.r_lat_max = 20;

    // Traffic during the walk
    for (int n = 0; n < 60; n++) begin
      if (n % 3 == 0)
        send_fill(n % 2, addr_in_bucket($urandom % table_buckets()), 16'h12, 1, 1, 1'b0);
      if (n % 7 == 0) begin
        entry      = random_entry(addr_in_bucket($urandom % table_buckets()), 1);
        entry.asid = (n % 14 == 0) ? 16'h77 : 16'h12;
        if (entry.asid == 16'h77) send_victim_flushed(entry);
        else if (live_ops() < 2) send_victim(entry, 1'b1);
      end
      step();
    end
    wait_walk("walk asid", done_before);
    wait_idle("walk asid");
    check_table("walk asid");
    maint_q.flush_use_asid = 1'b1;
    maint_q.flush_asid     = 16'h77;
    check_flushed("walk asid", 1'b0);
    if (walk_failed_seen != 0) $fatal(1, "walk asid: failure reported without an error");

    // VMID walk, backpressure, beat error
    preload_tenants(50);
    err_en             = 1'b1;
    u_mem.err_en       = 1'b1;
    u_mem.ar_ready_pct = 30;
    u_mem.aw_ready_pct = 30;
    u_mem.w_ready_pct  = 40;
    u_mem.b_lat_min    = 5;
    u_mem.b_lat_max    = 60;
    errors_before      = errors_seen;
    done_before        = walk_done_seen;
    start_flush(1'b0, 1'b1, '0, 16'h2);
    step();
    wait_walk("walk vmid", done_before);
    wait_idle("walk vmid");
    check_table("walk vmid");
    maint_q.flush_use_asid = 1'b0;
    maint_q.flush_use_vmid = 1'b1;
    maint_q.flush_vmid     = 16'h2;
    check_flushed("walk vmid", 1'b1);
    if (walk_failed_seen != 1)
      $fatal(1, "walk vmid: %0d failed walks, 1 expected", walk_failed_seen);
    if (errors_seen - errors_before != 8)
      $fatal(1, "walk vmid: %0d errors, 8 expected", errors_seen - errors_before);

    // Both fields, write errors
    preload_tenants(70);
    u_mem.err_wr_only = 1'b1;
    done_before       = walk_done_seen;
    start_flush(1'b1, 1'b1, 16'h12, 16'h1);
    step();
    wait_walk("walk both", done_before);
    wait_idle("walk both");
    check_table("walk both");
    maint_q.flush_use_asid = 1'b1;
    maint_q.flush_use_vmid = 1'b1;
    maint_q.flush_asid     = 16'h12;
    maint_q.flush_vmid     = 16'h1;
    check_flushed("walk both", 1'b1);

    // Fills run again afterwards
    u_mem.err_en = 1'b0;
    err_en       = 1'b0;
    send_fill(0, addr_in_bucket(3), 0, 1, 1, 1'b1);
    step();
    wait_idle("walk after");
    check_counts("walk flush");
  endtask

  // Random traffic without drops
  task automatic test_random();
    line_addr_t pool[$];
    random_start(pool);
    u_mem.r_lat_min    = 1;
    u_mem.r_lat_max    = 40;
    u_mem.b_lat_min    = 1;
    u_mem.b_lat_max    = 40;
    u_mem.ar_ready_pct = 60;
    u_mem.aw_ready_pct = 60;
    u_mem.w_ready_pct  = 60;
    install_ready_pct  = 60;
    random_traffic(8000, pool);
    wait_idle("random");
    check_table("random");
    check_counts("random");
    if ((installs_seen < 60) || (exp_victims_written < 250))
      $fatal(1, "random: %0d installs, %0d victims written", installs_seen, exp_victims_written);
  endtask

  // Small preloaded table and pool
  task automatic random_start(output line_addr_t pool[$]);
    cfg.table_log2 = 3;
    preload(50);
    for (int n = 0; n < 24; n++) pool.push_back(addr_in_bucket(n % table_buckets()));
  endtask

  task automatic random_traffic(int unsigned steps, line_addr_t pool[$]);
    for (int n = 0; n < steps; n++) begin
      if ((live_ops() < 6) && ($urandom % 2 == 0)) begin
        line_addr_t addr;
        addr = pool[$urandom%pool.size()];
        if ($urandom % 2 == 0) begin
          send_victim(random_entry(addr, 1 + $urandom % 2), 1'b1);
        end else if ((ops[bucket_of(
                addr
            )].size() == 0) && !install_hold.exists(
                bucket_of(addr)
            )) begin
          send_fill($urandom % 2, addr, 0, 1 + $urandom % 2, $urandom % 4, 1'b1);
        end
      end
      step();
    end
  endtask

  // Reset in mid-traffic
  task automatic test_reset();
    line_addr_t pool[$];
    random_start(pool);
    u_mem.r_lat_min = 1;
    u_mem.r_lat_max = 30;
    for (int round = 0; round < 4; round++) begin
      random_traffic(300 + $urandom % 300, pool);
      @(negedge clk);
      rst_n = 1'b0;
      step();

      // Each bucket holds its old or its new contents, never a mix.
      ops.delete();
      install_hold.delete();
      exp_install.delete();
      exp_err.delete();
      rd_out.delete();
      wr_out.delete();
      for (int unsigned b = 0; b < table_buckets(); b++) begin
        for (int unsigned k = 0; k < 8; k++) begin
          tbl[b*8+k] = idx_mem_entry_t'(u_mem.read_beat((bucket_addr(b) >> 5) + k));
        end
      end
      fills_seen           = exp_fills;
      fills_dropped_seen   = exp_fills_dropped;
      victims_written_seen = exp_victims_written;
      victims_dropped_seen = exp_victims_dropped;
      send_fill(0, tbl[5*8+2].valid ? tbl[5*8+2].addr : pool[5], 0,
                tbl[5*8+2].valid ? tbl[5*8+2].vmid : 1, 2, 1'b1);
      send_victim(random_entry(pool[6], 1), 1'b1);
      step();
      @(negedge clk);
      rst_n = 1'b1;
      random_traffic(200, pool);
      wait_idle("reset");
      check_table("reset");
      check_counts("reset");
    end
  endtask

  initial begin
    string       test;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", test)) test = "fill";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle          = 0;
    cfg            = '0;
    maint_q        = '0;
    cfg.table_base = page_base_t'(TableBase >> 12);
    cfg.table_log2 = 4;
    clear_next();
    exp_fills            = 0;
    exp_fills_dropped    = 0;
    exp_victims_written  = 0;
    exp_victims_dropped  = 0;
    fills_seen           = 0;
    fills_dropped_seen   = 0;
    victims_written_seen = 0;
    victims_dropped_seen = 0;
    walk_done_seen       = 0;
    walk_failed_seen     = 0;
    walk_errors          = 0;
    installs_seen        = 0;
    errors_seen          = 0;
    idx_writes_out       = 0;
    idx_writes_max       = 0;
    u_mem.r_lat_min      = 2;
    u_mem.r_lat_max      = 12;
    u_mem.b_lat_min      = 2;
    u_mem.b_lat_max      = 12;
    u_mem.ar_ready_pct   = 80;
    u_mem.aw_ready_pct   = 80;
    u_mem.w_ready_pct    = 80;
    install_ready_pct    = 70;
    rst_n                = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (3) step();

    case (test)
      "fill":                              test_fill();
      "merge":                             test_merge();
      "serial":                            test_serial();
      "full":                              test_full();
      "errors":                            test_errors();
      "walk":                              test_walk();
      "walk_flush", "walk_flush_seed_two": test_walk_flush();
      "flush":                             test_flush();
      "random":                            test_random();
      "reset":                             test_reset();
      default:                             $fatal(1, "unknown test %s", test);
    endcase

    $display(
        "%s: fills %0d dropped %0d, victims written %0d dropped %0d, installs %0d, errors %0d, %0d cycles",
        test, fills_seen, fills_dropped_seen, victims_written_seen, victims_dropped_seen,
        installs_seen, errors_seen, cycle);
    passed = 1'b1;
    $finish;
  end

  final begin
    if (passed) $display("TEST PASSED");
  end

endmodule
