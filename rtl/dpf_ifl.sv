// ============================================================================
// dpf_ifl.sv : Index fill and victim write-back
// ============================================================================

module dpf_ifl
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg = DefaultCfg
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  csr_cfg_t                      cfg_i,
  input  maint_t                        maint_i,
  input  fill_req_t     [TrigLanes-1:0] fill_req_i,
  input  idx_victim_t                   victim_i,
  output idx_install_t                  install_o,
  input  logic                          install_ready_i,
  output logic                          rd_req_valid_o,
  output mif_req_t                      rd_req_o,
  input  logic                          rd_req_ready_i,
  input  logic                          rdata_valid_i,
  input  mif_rdata_t                    rdata_i,
  output logic                          wr_req_valid_o,
  output mif_req_t                      wr_req_o,
  input  logic                          wr_req_ready_i,
  output logic                          wdata_valid_o,
  output mif_wdata_t                    wdata_o,
  input  logic                          wdata_ready_i,
  input  logic                          wrsp_valid_i,
  input  mif_wrsp_t                     wrsp_i,
  output logic                          walk_done_o,
  output ifl_cnt_t                      cnt_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned NumEntries  = Cfg.IflEntries;
  localparam int unsigned EntryW      = $clog2(NumEntries);
  localparam int unsigned Beats       = AxiBucketBeats;
  localparam int unsigned BeatW       = $clog2(Beats);
  localparam int unsigned BufDepth    = NumEntries * Beats;
  localparam int unsigned BufAddrW    = $clog2(BufDepth);
  localparam int unsigned StageDepth  = 3;
  localparam int unsigned StageCountW = $clog2(StageDepth + 1);
  localparam int unsigned WalkW       = HashWidth + 1;
  localparam int unsigned WalkOutW    = 3;
  localparam int unsigned DropCountW  = 8;

  localparam int unsigned WalkTagW    = 4;

  // Walker writes carry tags above the miss entries
  localparam mif_tag_t               WalkTag   = mif_tag_t'(NumEntries);
  localparam core_id_t               WalkCore  = '0;
  localparam axi_len_t               BucketLen = axi_len_t'(Beats - 1);
  localparam logic [LruAgeWidth-1:0] AgeMax    = '1;

  typedef logic [EntryW-1:0]     entry_idx_t;
  typedef logic [NumEntries-1:0] entry_vec_t;
  typedef logic [BeatW-1:0]      beat_t;
  typedef logic [HashWidth-1:0]  bucket_t;

  typedef enum logic [2:0] {
    EntIdle    = 3'd0,
    EntWait    = 3'd1,
    EntRdReq   = 3'd2,
    EntRdData  = 3'd3,
    EntInstall = 3'd4,
    EntWrReq   = 3'd5,
    EntWrBusy  = 3'd6
  } ent_state_e;

  typedef enum logic [1:0] {
    WalkIdle  = 2'd0,
    WalkDrain = 2'd1,
    WalkRun   = 2'd2
  } walk_state_e;

  typedef struct packed {
    logic       valid;
    core_id_t   core;
    line_addr_t addr;
    asid_t      asid;
    vmid_t      vmid;
    bucket_t    bucket;
  } fill_in_t;

  typedef struct packed {
    logic       valid;
    idx_entry_t entry;
    bucket_t    bucket;
  } victim_in_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic idx_mem_entry_t age_one(idx_mem_entry_t mem);
    idx_mem_entry_t aged;
    aged = mem;
    if (mem.valid && (mem.age != AgeMax)) begin
      aged.age = mem.age + 1'b1;
    end
    return aged;
  endfunction

  // ==========================================================================
  // Bucket of an address
  // ==========================================================================

  bucket_t                       bucket_mask;
  logic                          walk_active;
  logic [$bits(csr_cfg_t)-1:0]   cfg_unused;
  logic [$bits(maint_t)-1:0]     maint_unused;

  // Only the table registers and the flush and invalidate fields are used here
  assign cfg_unused   = cfg_i;
  assign maint_unused = maint_i;

  always_comb begin
    for (int unsigned i = 0; i < HashWidth; i++) begin
      bucket_mask[i] = (i < 32'(cfg_i.table_log2));
    end
  end

  function automatic phys_addr_t bucket_addr(bucket_t bucket);
    return {cfg_i.table_base, 12'b0} + PhysAddrWidth'({bucket, 8'b0});
  endfunction

  // ==========================================================================
  // Input registers
  // ==========================================================================

  fill_in_t   [TrigLanes-1:0] fill_in_q;
  victim_in_t                 victim_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_in_q   <= '0;
      victim_in_q <= '0;
    end else begin
      for (int unsigned l = 0; l < TrigLanes; l++) begin
        fill_in_q[l] <= '{
          valid:  fill_req_i[l].valid,
          core:   fill_req_i[l].core,
          addr:   fill_req_i[l].addr,
          asid:   fill_req_i[l].asid,
          vmid:   fill_req_i[l].vmid,
          bucket: line_hash(fill_req_i[l].addr) & bucket_mask
        };
      end
      victim_in_q <= '{
        valid:  victim_i.valid,
        entry:  victim_i.entry,
        bucket: line_hash(victim_i.entry.addr) & bucket_mask
      };
    end
  end

  // ==========================================================================
  // Miss entries
  // ==========================================================================

  ent_state_e                   state_q      [NumEntries];
  logic       [NumEntries-1:0]  victim_q;
  logic       [NumEntries-1:0]  kill_q;
  logic       [NumEntries-1:0]  err_q;
  logic       [NumEntries-1:0]  hit_q;
  logic       [NumEntries-1:0]  free_found_q;
  entry_vec_t                   dep_q        [NumEntries];
  bucket_t                      bucket_q     [NumEntries];
  core_id_t                     core_q       [NumEntries];
  idx_entry_t                   payload_q    [NumEntries];
  beat_t                        beat_q       [NumEntries];
  beat_t                        hit_slot_q   [NumEntries];
  beat_t                        free_slot_q  [NumEntries];
  beat_t                        old_slot_q   [NumEntries];
  logic       [LruAgeWidth-1:0] old_age_q    [NumEntries];
  entry_vec_t                   live;
  entry_vec_t                   in_state_rd_req;
  entry_vec_t                   in_state_install;
  entry_vec_t                   in_state_wr_req;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      live[e]             = (state_q[e] != EntIdle);
      in_state_rd_req[e]  = (state_q[e] == EntRdReq);
      in_state_install[e] = (state_q[e] == EntInstall);
      in_state_wr_req[e]  = (state_q[e] == EntWrReq);
    end
  end

  function automatic entry_idx_t first_set(entry_vec_t vec);
    entry_idx_t idx;
    idx = '0;
    for (int i = NumEntries - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = entry_idx_t'(i);
      end
    end
    return idx;
  endfunction

  // ==========================================================================
  // Allocation
  // ==========================================================================

  entry_vec_t                 victim_same;
  entry_vec_t [TrigLanes-1:0] fill_same;
  entry_vec_t                 free0;
  entry_vec_t                 free1;
  entry_vec_t                 free2;
  entry_idx_t                 victim_pick;
  entry_idx_t [TrigLanes-1:0] fill_pick;
  logic                       victim_alloc;
  logic                       victim_drop;
  logic       [TrigLanes-1:0] fill_alloc;
  logic       [TrigLanes-1:0] fill_drop;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      victim_same[e] = live[e] && (bucket_q[e] == victim_in_q.bucket);
      for (int unsigned l = 0; l < TrigLanes; l++) begin
        fill_same[l][e] = live[e] && (bucket_q[e] == fill_in_q[l].bucket);
      end
    end
  end

  // Victims take an entry first and wait behind older work on their bucket.
  // A fill whose bucket is busy is dropped, because a fill is only a hint.
  always_comb begin
    free0        = ~live;
    victim_pick  = first_set(free0);
    victim_alloc = victim_in_q.valid && !walk_active && (free0 != '0);
    victim_drop  = victim_in_q.valid && !victim_alloc;
    free1        = free0;
    if (victim_alloc) begin
      free1[victim_pick] = 1'b0;
    end

    fill_pick[0]  = first_set(free1);
    fill_alloc[0] = fill_in_q[0].valid && !walk_active && (free1 != '0)
                 && (fill_same[0] == '0)
                 && !(victim_in_q.valid && (victim_in_q.bucket == fill_in_q[0].bucket));
    free2 = free1;
    if (fill_alloc[0]) begin
      free2[fill_pick[0]] = 1'b0;
    end

    fill_pick[1]  = first_set(free2);
    fill_alloc[1] = fill_in_q[1].valid && !walk_active && (free2 != '0)
                 && (fill_same[1] == '0)
                 && !(victim_in_q.valid && (victim_in_q.bucket == fill_in_q[1].bucket))
                 && !(fill_in_q[0].valid && (fill_in_q[0].bucket == fill_in_q[1].bucket));

    for (int unsigned l = 0; l < TrigLanes; l++) begin
      fill_drop[l] = fill_in_q[l].valid && !fill_alloc[l];
    end
  end

  // ==========================================================================
  // Bucket read requests
  // ==========================================================================

  logic       rd_valid_q;
  mif_req_t   rd_q;
  logic       rd_load;
  entry_idx_t rd_pick;

  assign rd_pick = first_set(in_state_rd_req);
  assign rd_load = (!rd_valid_q || rd_req_ready_i) && (in_state_rd_req != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else if (rd_load) begin
      rd_valid_q <= 1'b1;
    end else if (rd_req_ready_i) begin
      rd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_load) begin
      rd_q <= '{
        addr: bucket_addr(bucket_q[rd_pick]),
        len:  BucketLen,
        tag:  mif_tag_t'(rd_pick),
        core: core_q[rd_pick]
      };
    end
  end

  assign rd_req_valid_o = rd_valid_q;
  assign rd_req_o       = rd_q;

  // ==========================================================================
  // Bucket read data
  // ==========================================================================

  entry_idx_t                        rx_entry;
  beat_t                             rx_beat;
  idx_mem_entry_t                    rx_mem;
  logic [$bits(idx_mem_entry_t)-1:0] rx_mem_unused;
  logic                              rx_take;
  logic                              rx_match;
  logic                              rx_err;
  logic                              rx_hit;
  beat_t                             rx_hit_slot;
  logic                              rx_free_found;
  beat_t                             rx_free_slot;
  beat_t                             rx_old_slot;
  logic [LruAgeWidth-1:0]            rx_old_age;
  beat_t                             rx_target;

  assign rx_entry      = entry_idx_t'(rdata_i.tag);
  assign rx_beat       = beat_q[rx_entry];
  assign rx_mem        = idx_mem_entry_t'(rdata_i.data);
  assign rx_mem_unused = rx_mem;
  assign rx_take       = rdata_valid_i && (state_q[rx_entry] == EntRdData);
  assign rx_match      = rx_mem.valid
                      && (rx_mem.addr == payload_q[rx_entry].addr)
                      && (rx_mem.vmid == payload_q[rx_entry].vmid);
  assign rx_err        = err_q[rx_entry] || rdata_i.err;

  // Search state including this beat
  always_comb begin
    rx_hit        = hit_q[rx_entry];
    rx_hit_slot   = hit_slot_q[rx_entry];
    rx_free_found = free_found_q[rx_entry];
    rx_free_slot  = free_slot_q[rx_entry];
    rx_old_slot   = old_slot_q[rx_entry];
    rx_old_age    = old_age_q[rx_entry];
    if (rx_match && !rx_hit) begin
      rx_hit      = 1'b1;
      rx_hit_slot = rx_beat;
    end
    if (!rx_mem.valid && !rx_free_found) begin
      rx_free_found = 1'b1;
      rx_free_slot  = rx_beat;
    end
    if (rx_mem.valid && (rx_mem.age > rx_old_age)) begin
      rx_old_age  = rx_mem.age;
      rx_old_slot = rx_beat;
    end
    if (rx_hit) begin
      rx_target = rx_hit_slot;
    end else if (rx_free_found) begin
      rx_target = rx_free_slot;
    end else begin
      rx_target = rx_old_slot;
    end
  end

  // ==========================================================================
  // Bucket buffer
  // ==========================================================================

  logic                buf_re;
  logic [BufAddrW-1:0] buf_raddr;
  logic [AxiDataWidth-1:0] buf_rdata;

  dpf_ram_1r1w #(
    .Depth(BufDepth),
    .Width(AxiDataWidth)
  ) u_bucket_buffer (
    .clk_i  (clk_i),
    .re_i   (buf_re),
    .raddr_i(buf_raddr),
    .rdata_o(buf_rdata),
    .we_i   (rx_take),
    .waddr_i({rx_entry, rx_beat}),
    .wdata_i(rdata_i.data)
  );

  // ==========================================================================
  // Write-back stager
  // ==========================================================================

  logic                   stg_active_q;
  logic                   stg_walk_q;
  entry_idx_t             stg_entry_q;
  logic [BeatW:0]         stg_next_q;
  logic                   stg_sent_q;
  mif_req_t               stg_req_q;
  logic                   stg_read;
  logic                   stg_start;
  logic                   stg_start_walk;
  entry_idx_t             stg_pick;
  logic                   stg_accept;
  logic                   stg_done;
  logic                   pipe_valid_q;
  logic                   pipe_zero_q;
  entry_idx_t             pipe_entry_q;
  beat_t                  pipe_beat_q;
  mif_wdata_t             pipe_data;
  logic [StageCountW-1:0] stage_count;
  logic                   stage_in_ready_unused;
  walk_state_e            walk_state_q;
  logic [WalkW-1:0]       walk_next_q;
  logic [WalkW-1:0]       walk_buckets;
  logic [WalkOutW-1:0]    walk_out_q;
  beat_t                  target_q     [NumEntries];

  assign walk_buckets   = (cfg_i.table_log2 > TableLog2Width'(HashWidth))
                        ? WalkW'(1) << HashWidth
                        : WalkW'(1) << cfg_i.table_log2;
  assign stg_pick       = first_set(in_state_wr_req);
  assign stg_start_walk = !stg_active_q && (walk_state_q == WalkRun) && (walk_next_q != walk_buckets);
  assign stg_start      = !stg_active_q && ((in_state_wr_req != '0) || stg_start_walk);
  assign stg_read       = stg_active_q && !stg_next_q[BeatW]
                       && (32'(stage_count) + 32'(pipe_valid_q) < StageDepth);
  assign stg_accept     = stg_active_q && !stg_sent_q && wr_req_valid_o && wr_req_ready_i;
  assign stg_done       = stg_active_q && stg_next_q[BeatW] && (stg_sent_q || stg_accept);

  // Request raised once two beats are staged, so W never waits on the buffer
  assign wr_req_valid_o = stg_active_q && !stg_sent_q && (stg_next_q >= (BeatW + 1)'(2));
  assign wr_req_o       = stg_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_active_q <= 1'b0;
      stg_walk_q   <= 1'b0;
      stg_entry_q  <= '0;
      stg_next_q   <= '0;
      stg_sent_q   <= 1'b0;
      pipe_valid_q <= 1'b0;
      pipe_zero_q  <= 1'b0;
      pipe_entry_q <= '0;
      pipe_beat_q  <= '0;
    end else begin
      if (stg_start) begin
        stg_active_q <= 1'b1;
        stg_walk_q   <= stg_start_walk;
        stg_entry_q  <= stg_pick;
        stg_next_q   <= '0;
        stg_sent_q   <= 1'b0;
      end else begin
        if (stg_read) begin
          stg_next_q <= stg_next_q + 1'b1;
        end
        if (stg_accept) begin
          stg_sent_q <= 1'b1;
        end
        if (stg_done) begin
          stg_active_q <= 1'b0;
        end
      end
      pipe_valid_q <= stg_read;
      if (stg_read) begin
        pipe_zero_q  <= stg_walk_q;
        pipe_entry_q <= stg_entry_q;
        pipe_beat_q  <= beat_t'(stg_next_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stg_start) begin
      if (stg_start_walk) begin
        stg_req_q <= '{
          addr: bucket_addr(walk_next_q[HashWidth-1:0]),
          len:  BucketLen,
          tag:  WalkTag + mif_tag_t'(walk_next_q[WalkTagW-1:0]),
          core: WalkCore
        };
      end else begin
        stg_req_q <= '{
          addr: bucket_addr(bucket_q[stg_pick]),
          len:  BucketLen,
          tag:  mif_tag_t'(stg_pick),
          core: core_q[stg_pick]
        };
      end
    end
  end

  // Merge of one beat
  idx_entry_t     merge_entry;
  idx_mem_entry_t merge_mem;
  logic           merge_dirty_unused;

  assign merge_entry        = payload_q[pipe_entry_q];
  assign merge_dirty_unused = merge_entry.dirty;

  always_comb begin
    merge_mem            = '0;
    merge_mem.valid      = merge_entry.valid;
    merge_mem.addr       = merge_entry.addr;
    merge_mem.asid       = merge_entry.asid;
    merge_mem.vmid       = merge_entry.vmid;
    merge_mem.ptr        = merge_entry.ptr;
    merge_mem.succ_count = merge_entry.succ_count;
    merge_mem.succ0      = merge_entry.succ0;
    merge_mem.succ1      = merge_entry.succ1;
  end

  always_comb begin
    pipe_data.last = (pipe_beat_q == beat_t'(Beats - 1));
    if (pipe_zero_q) begin
      pipe_data.data = '0;
    end else if (pipe_beat_q == target_q[pipe_entry_q]) begin
      pipe_data.data = AxiDataWidth'(merge_mem);
    end else begin
      pipe_data.data = AxiDataWidth'(age_one(idx_mem_entry_t'(buf_rdata)));
    end
  end

  dpf_fifo #(
    .T    (mif_wdata_t),
    .Depth(StageDepth)
  ) u_stage (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (pipe_valid_q),
    .in_ready_o (stage_in_ready_unused),
    .in_data_i  (pipe_data),
    .out_valid_o(wdata_valid_o),
    .out_ready_i(wdata_ready_i),
    .out_data_o (wdata_o),
    .count_o    (stage_count)
  );

  // ==========================================================================
  // Install
  // ==========================================================================

  logic                              inst_read;
  entry_idx_t                        inst_pick;
  logic                              inst_pipe_q;
  logic                              inst_pipe_kill_q;
  core_id_t                          inst_pipe_core_q;
  logic                              inst_valid_q;
  core_id_t                          inst_core_q;
  idx_entry_t                        inst_entry_q;
  idx_mem_entry_t                    inst_mem;
  logic [$bits(idx_mem_entry_t)-1:0] inst_mem_unused;
  idx_entry_t                        inst_entry;
  logic                              inst_flushed;

  // The buffer read port goes to the write-back stager first
  assign inst_pick       = first_set(in_state_install);
  assign inst_read       = (in_state_install != '0) && !stg_read && !inst_pipe_q && !inst_valid_q;
  assign inst_mem        = idx_mem_entry_t'(buf_rdata);
  assign inst_mem_unused = inst_mem;

  // Installed clean
  always_comb begin
    inst_entry            = '0;
    inst_entry.valid      = 1'b1;
    inst_entry.addr       = inst_mem.addr;
    inst_entry.asid       = inst_mem.asid;
    inst_entry.vmid       = inst_mem.vmid;
    inst_entry.ptr        = inst_mem.ptr;
    inst_entry.succ_count = inst_mem.succ_count;
    inst_entry.succ0      = inst_mem.succ0;
    inst_entry.succ1      = inst_mem.succ1;
  end

  assign inst_flushed = (maint_i.flush || maint_i.flush_start)
                     && (maint_i.flush_use_asid || maint_i.flush_use_vmid)
                     && (!maint_i.flush_use_asid || (inst_entry.asid == maint_i.flush_asid))
                     && (!maint_i.flush_use_vmid || (inst_entry.vmid == maint_i.flush_vmid));

  assign buf_re    = stg_read || inst_read;
  assign buf_raddr = stg_read ? {stg_entry_q, beat_t'(stg_next_q)} : {inst_pick, target_q[inst_pick]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_pipe_q      <= 1'b0;
      inst_pipe_kill_q <= 1'b0;
      inst_pipe_core_q <= '0;
      inst_valid_q     <= 1'b0;
    end else begin
      inst_pipe_q <= inst_read;
      if (inst_read) begin
        inst_pipe_kill_q <= kill_q[inst_pick] || maint_i.inv_all;
        inst_pipe_core_q <= core_q[inst_pick];
      end
      if (inst_pipe_q && !inst_pipe_kill_q && !maint_i.inv_all && !inst_flushed) begin
        inst_valid_q <= 1'b1;
      end else if (install_ready_i) begin
        inst_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (inst_pipe_q) begin
      inst_core_q  <= inst_pipe_core_q;
      inst_entry_q <= inst_entry;
    end
  end

  assign install_o = '{valid: inst_valid_q, core: inst_core_q, entry: inst_entry_q};

  // ==========================================================================
  // Entry state
  // ==========================================================================

  entry_idx_t rsp_entry;
  logic       rsp_entry_valid;

  assign rsp_entry       = entry_idx_t'(wrsp_i.tag);
  assign rsp_entry_valid = wrsp_valid_i && (32'(wrsp_i.tag) < NumEntries);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        state_q[e]      <= EntIdle;
        dep_q[e]        <= '0;
        beat_q[e]       <= '0;
        hit_slot_q[e]   <= '0;
        free_slot_q[e]  <= '0;
        old_slot_q[e]   <= '0;
        old_age_q[e]    <= '0;
        target_q[e]     <= '0;
      end
      victim_q     <= '0;
      kill_q       <= '0;
      err_q        <= '0;
      hit_q        <= '0;
      free_found_q <= '0;
    end else begin
      // Ordering bits fall away as older entries retire
      for (int unsigned e = 0; e < NumEntries; e++) begin
        dep_q[e] <= dep_q[e] & live;
        if (state_q[e] == EntWait && ((dep_q[e] & live) == '0)) begin
          state_q[e] <= EntRdReq;
        end
      end

      // New work
      if (victim_alloc) begin
        state_q[victim_pick]  <= (victim_same != '0) ? EntWait : EntRdReq;
        dep_q[victim_pick]    <= victim_same;
        victim_q[victim_pick] <= 1'b1;
      end
      for (int unsigned l = 0; l < TrigLanes; l++) begin
        if (fill_alloc[l]) begin
          state_q[fill_pick[l]]  <= EntRdReq;
          dep_q[fill_pick[l]]    <= '0;
          victim_q[fill_pick[l]] <= 1'b0;
        end
      end
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if ((victim_alloc && (victim_pick == entry_idx_t'(e)))
            || (fill_alloc[0] && (fill_pick[0] == entry_idx_t'(e)))
            || (fill_alloc[1] && (fill_pick[1] == entry_idx_t'(e)))) begin
          kill_q[e]       <= 1'b0;
          err_q[e]        <= 1'b0;
          hit_q[e]        <= 1'b0;
          free_found_q[e] <= 1'b0;
          beat_q[e]       <= '0;
          old_slot_q[e]   <= '0;
          old_age_q[e]    <= '0;
        end
      end

      // Read issued
      if (rd_load) begin
        state_q[rd_pick] <= EntRdData;
      end

      // Read beats
      if (rx_take) begin
        beat_q[rx_entry]       <= rx_beat + 1'b1;
        err_q[rx_entry]        <= rx_err;
        hit_q[rx_entry]        <= rx_hit;
        hit_slot_q[rx_entry]   <= rx_hit_slot;
        free_found_q[rx_entry] <= rx_free_found;
        free_slot_q[rx_entry]  <= rx_free_slot;
        old_slot_q[rx_entry]   <= rx_old_slot;
        old_age_q[rx_entry]    <= rx_old_age;
        if (rdata_i.last) begin
          target_q[rx_entry] <= rx_target;
          if (rx_err) begin
            state_q[rx_entry] <= EntIdle;
          end else if (victim_q[rx_entry]) begin
            state_q[rx_entry] <= EntWrReq;
          end else if (rx_hit && !kill_q[rx_entry] && !maint_i.inv_all) begin
            state_q[rx_entry] <= EntInstall;
          end else begin
            state_q[rx_entry] <= EntIdle;
          end
        end
      end

      // Install read retires the entry
      if (inst_read) begin
        state_q[inst_pick] <= EntIdle;
      end

      // Write-back
      if (stg_start && !stg_start_walk) begin
        state_q[stg_pick] <= EntWrBusy;
      end
      if (rsp_entry_valid) begin
        state_q[rsp_entry] <= EntIdle;
      end

      // Invalidate-all cancels pending installs
      if (maint_i.inv_all) begin
        kill_q <= '1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (victim_alloc) begin
      bucket_q[victim_pick]  <= victim_in_q.bucket;
      payload_q[victim_pick] <= victim_in_q.entry;
      core_q[victim_pick]    <= victim_in_q.entry.ptr.core;
    end
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      if (fill_alloc[l]) begin
        bucket_q[fill_pick[l]]       <= fill_in_q[l].bucket;
        payload_q[fill_pick[l]]      <= '0;
        payload_q[fill_pick[l]].addr <= fill_in_q[l].addr;
        payload_q[fill_pick[l]].asid <= fill_in_q[l].asid;
        payload_q[fill_pick[l]].vmid <= fill_in_q[l].vmid;
        core_q[fill_pick[l]]         <= fill_in_q[l].core;
      end
    end
  end

  // ==========================================================================
  // Table walker
  // ==========================================================================

  logic walk_done_q;

  assign walk_active = (walk_state_q != WalkIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_state_q <= WalkIdle;
      walk_next_q  <= '0;
      walk_out_q   <= '0;
      walk_done_q  <= 1'b0;
    end else begin
      walk_done_q <= 1'b0;
      walk_out_q  <= walk_out_q
                   + WalkOutW'(stg_accept && stg_walk_q)
                   - WalkOutW'(wrsp_valid_i && (wrsp_i.tag >= WalkTag));
      if (stg_start_walk) begin
        walk_next_q <= walk_next_q + 1'b1;
      end
      unique case (walk_state_q)
        WalkIdle: begin
          if (maint_i.inv_all) begin
            walk_state_q <= WalkDrain;
            walk_next_q  <= '0;
          end
        end
        WalkDrain: begin
          if ((live == '0) && !stg_active_q) begin
            walk_state_q <= WalkRun;
          end
        end
        WalkRun: begin
          if (maint_i.inv_all) begin
            walk_next_q <= '0;
          end else if ((walk_next_q == walk_buckets) && !stg_active_q && (walk_out_q == '0)) begin
            walk_state_q <= WalkIdle;
            walk_done_q  <= 1'b1;
          end
        end
        default: begin
          walk_state_q <= WalkIdle;
        end
      endcase
    end
  end

  assign walk_done_o = walk_done_q;

  // ==========================================================================
  // Counters
  // ==========================================================================

  // Two fills can drop in one cycle while the counter field is one bit wide,
  // so the extra pulses are owed and paid one per cycle. The owed count
  // saturates, which loses drops only after 255 cycles of double drops.
  logic [DropCountW:0]   drops_sum;
  logic [DropCountW-1:0] drops_owed_q;
  logic [DropCountW-1:0] drops_owed_next;
  logic                  fill_done;
  ifl_cnt_t              cnt_q;

  assign drops_sum       = {1'b0, drops_owed_q} + (DropCountW + 1)'(fill_drop[0])
                         + (DropCountW + 1)'(fill_drop[1]);
  assign drops_owed_next = drops_sum[DropCountW] ? '1 : drops_sum[DropCountW-1:0];
  assign fill_done       = rx_take && rdata_i.last && !victim_q[rx_entry] && !rx_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drops_owed_q <= '0;
      cnt_q        <= '0;
    end else begin
      cnt_q.fills           <= fill_done;
      cnt_q.fills_dropped   <= (drops_owed_next != '0);
      cnt_q.victims_dropped <= victim_drop;
      cnt_q.victims_written <= rsp_entry_valid && !wrsp_i.err && victim_q[rsp_entry];
      drops_owed_q          <= drops_owed_next - DropCountW'(drops_owed_next != '0);
    end
  end

  assign cnt_o = cnt_q;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  a_rd_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_q && !rd_req_ready_i |=> rd_valid_q && $stable(rd_q))
    else $error("dpf_ifl: read request changed before ready");
  a_wr_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(wr_req_o))
    else $error("dpf_ifl: write request changed before ready");
  a_install_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    install_o.valid && !install_ready_i |=> install_o.valid && $stable(install_o))
    else $error("dpf_ifl: install changed before ready");
  a_rdata_owner: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rdata_valid_i |-> (32'(rdata_i.tag) < NumEntries) && (state_q[rx_entry] == EntRdData))
    else $error("dpf_ifl: read beat for an entry not reading");
  a_rdata_last: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rx_take |-> rdata_i.last == (rx_beat == beat_t'(Beats - 1)))
    else $error("dpf_ifl: read burst length differs from a bucket");
  a_wrsp_owner: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_entry_valid |-> state_q[rsp_entry] == EntWrBusy)
    else $error("dpf_ifl: write response for an entry not writing");
  a_stage_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pipe_valid_q |-> 32'(stage_count) < StageDepth)
    else $error("dpf_ifl: staging buffer overflow");
  for (genvar e = 0; e < NumEntries; e++) begin : g_entry_checks
    for (genvar f = 0; f < NumEntries; f++) begin : g_pair
      if (e < f) begin : g_distinct
        // Two entries on one bucket only while the younger waits
        a_bucket_serial: assert property (@(posedge clk_i) disable iff (!rst_ni)
          live[e] && live[f] && (bucket_q[e] == bucket_q[f])
          |-> (state_q[e] == EntWait) || (state_q[f] == EntWait))
          else $error("dpf_ifl: two live operations on one bucket");
      end
    end
  end
`endif

endmodule
