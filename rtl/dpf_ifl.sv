// ============================================================================
// dpf_ifl.sv : Index fill, victim write-back and table walk
// ============================================================================

module dpf_ifl
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg = DefaultCfg
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  csr_cfg_t                     cfg_i,
  input  maint_t                       maint_i,
  input  fill_req_t    [TrigLanes-1:0] fill_req_i,
  input  idx_victim_t                  victim_i,
  output idx_install_t                 install_o,
  input  logic                         install_ready_i,
  output logic                         rd_req_valid_o,
  output mif_req_t                     rd_req_o,
  input  logic                         rd_req_ready_i,
  input  logic                         rdata_valid_i,
  input  mif_rdata_t                   rdata_i,
  output logic                         wr_req_valid_o,
  output mif_req_t                     wr_req_o,
  input  logic                         wr_req_ready_i,
  output logic                         wdata_valid_o,
  output mif_wdata_t                   wdata_o,
  input  logic                         wdata_ready_i,
  input  logic                         wrsp_valid_i,
  input  mif_wrsp_t                    wrsp_i,
  output logic                         walk_done_o,
  output logic                         walk_failed_o,
  output ifl_cnt_t                     cnt_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned NumEntries = Cfg.IflEntries;
  localparam int unsigned EntryW = $clog2(NumEntries);
  localparam int unsigned Beats = AxiBucketBeats;
  localparam int unsigned BeatW = $clog2(Beats);

  // Two entries are left to victims while a walk runs
  localparam int unsigned WalkMax = NumEntries - 2;
  localparam int unsigned CountW = $clog2(NumEntries + 1);

  localparam core_id_t WalkCore = '0;
  localparam axi_len_t BucketLen = axi_len_t'(Beats - 1);

  typedef logic [EntryW-1:0] entry_idx_t;
  typedef logic [NumEntries-1:0] entry_vec_t;
  typedef logic [BeatW-1:0] beat_t;
  typedef logic [Beats-1:0] beat_vec_t;
  typedef logic [HashWidth-1:0] bucket_t;

  typedef enum logic [2:0] {
    EntIdle    = 3'd0,
    EntWait    = 3'd1,
    EntRdReq   = 3'd2,
    EntRdData  = 3'd3,
    EntInstall = 3'd4,
    EntWrReq   = 3'd5,
    EntWrBusy  = 3'd6
  } ent_state_e;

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

  bucket_t bucket_mask;
  logic    flush_on;
  assign flush_on = maint_i.flush || maint_i.flush_start;

  always_comb begin
    for (int unsigned i = 0; i < HashWidth; i++) begin
      bucket_mask[i] = (i < 32'(cfg_i.table_log2));
    end
  end

  function automatic phys_addr_t bucket_addr(bucket_t bucket);
    return {cfg_i.table_base, 12'b0} + PhysAddrWidth'({bucket, 8'b0});
  endfunction

  function automatic logic flush_hit(logic valid, asid_t asid, vmid_t vmid);
    return valid && flush_on && (maint_i.flush_use_asid || maint_i.flush_use_vmid)
        && (!maint_i.flush_use_asid || (asid == maint_i.flush_asid))
        && (!maint_i.flush_use_vmid || (vmid == maint_i.flush_vmid));
  endfunction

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

  function automatic mif_tag_t entry_tag(ifl_op_e op, entry_idx_t entry);
    ifl_tag_t tag;
    unique case (op)
      IflOpFill:   tag.src = ErrSrcFill;
      IflOpVictim: tag.src = ErrSrcVictim;
      default:     tag.src = ErrSrcWalk;
    endcase
    tag.entry = IflTagEntryWidth'(entry);
    return mif_tag_t'(tag);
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
            valid: fill_req_i[l].valid,
            core: fill_req_i[l].core,
            addr: fill_req_i[l].addr,
            asid: fill_req_i[l].asid,
            vmid: fill_req_i[l].vmid,
            bucket: line_hash(fill_req_i[l].addr) & bucket_mask
        };
      end
      victim_in_q <= '{
          valid: victim_i.valid,
          entry: victim_i.entry,
          bucket: line_hash(victim_i.entry.addr) & bucket_mask
      };
    end
  end

  // ==========================================================================
  // Miss entries
  // ==========================================================================

  ent_state_e                   state_q          [NumEntries];
  ifl_op_e                      op_q             [NumEntries];
  logic       [ NumEntries-1:0] kill_q;
  logic       [ NumEntries-1:0] err_q;
  logic       [ NumEntries-1:0] hit_q;
  logic       [ NumEntries-1:0] free_found_q;
  entry_vec_t                   dep_q            [NumEntries];
  bucket_t                      bucket_q         [NumEntries];
  core_id_t                     core_q           [NumEntries];
  idx_entry_t                   payload_q        [NumEntries];
  beat_t                        beat_q           [NumEntries];
  beat_t                        hit_slot_q       [NumEntries];
  beat_t                        free_slot_q      [NumEntries];
  beat_t                        old_slot_q       [NumEntries];
  logic       [LruAgeWidth-1:0] old_age_q        [NumEntries];
  beat_t                        target_q         [NumEntries];
  beat_vec_t                    clear_q          [NumEntries];
  entry_vec_t                   live;
  entry_vec_t                   walk_live;
  entry_vec_t                   in_state_rd_req;
  entry_vec_t                   in_state_install;
  entry_vec_t                   in_state_wr_req;
  logic       [     CountW-1:0] walk_count;

  always_comb begin
    walk_count = '0;
    for (int unsigned e = 0; e < NumEntries; e++) begin
      live[e]             = (state_q[e] != EntIdle);
      walk_live[e]        = live[e] && ((op_q[e] == IflOpScan) || (op_q[e] == IflOpZero));
      in_state_rd_req[e]  = (state_q[e] == EntRdReq);
      in_state_install[e] = (state_q[e] == EntInstall);
      in_state_wr_req[e]  = (state_q[e] == EntWrReq);
      walk_count          = walk_count + CountW'(walk_live[e]);
    end
  end

  // ==========================================================================
  // Allocation
  // ==========================================================================

  logic                       walk_req_valid;
  bucket_t                    walk_req_bucket;
  logic                       walk_req_zero;
  logic                       walk_active;
  logic                       walk_inv;
  logic                       walk_take;
  entry_vec_t                 victim_same;
  entry_vec_t [TrigLanes-1:0] fill_same;
  entry_vec_t                 walk_same;
  entry_vec_t                 walk_dep;
  entry_vec_t                 free0;
  entry_vec_t                 free1;
  entry_vec_t                 free2;
  entry_vec_t                 free3;
  entry_idx_t                 victim_pick;
  entry_idx_t [TrigLanes-1:0] fill_pick;
  entry_idx_t                 walk_pick;
  logic                       victim_flushed;
  logic                       victim_alloc;
  logic                       victim_drop;
  logic       [TrigLanes-1:0] fill_alloc;
  logic       [TrigLanes-1:0] fill_drop;

  always_comb begin
    for (int unsigned e = 0; e < NumEntries; e++) begin
      victim_same[e] = live[e] && (bucket_q[e] == victim_in_q.bucket);
      walk_same[e]   = live[e] && (bucket_q[e] == walk_req_bucket);
      for (int unsigned l = 0; l < TrigLanes; l++) begin
        fill_same[l][e] = live[e] && (bucket_q[e] == fill_in_q[l].bucket);
      end
    end
  end

  // A victim that matches a running flush is discarded, because its bucket
  // may already have been walked.
  assign victim_flushed = flush_hit(
      victim_in_q.entry.valid, victim_in_q.entry.asid, victim_in_q.entry.vmid
  );

  // Victims take an entry first and wait behind older work on their bucket.
  // A fill whose bucket is busy is dropped, because a fill is only a hint.
  // The walk takes what is left and waits behind older work on its bucket.
  always_comb begin
    free0        = ~live;
    victim_pick  = first_set(free0);
    victim_alloc = victim_in_q.valid && !victim_flushed && !walk_inv && (free0 != '0);
    victim_drop  = victim_in_q.valid && !victim_flushed && !victim_alloc;
    free1        = free0;
    if (victim_alloc) begin
      free1[victim_pick] = 1'b0;
    end

    fill_pick[0] = first_set(free1);
    fill_alloc[0] = fill_in_q[0].valid && !walk_active && (free1 != '0)
                 && (fill_same[0] == '0)
                 && !(victim_in_q.valid && (victim_in_q.bucket == fill_in_q[0].bucket));
    free2 = free1;
    if (fill_alloc[0]) begin
      free2[fill_pick[0]] = 1'b0;
    end

    fill_pick[1] = first_set(free2);
    fill_alloc[1] = fill_in_q[1].valid && !walk_active && (free2 != '0)
                 && (fill_same[1] == '0)
                 && !(victim_in_q.valid && (victim_in_q.bucket == fill_in_q[1].bucket))
                 && !(fill_in_q[0].valid && (fill_in_q[0].bucket == fill_in_q[1].bucket));
    free3 = free2;
    if (fill_alloc[1]) begin
      free3[fill_pick[1]] = 1'b0;
    end

    walk_pick = first_set(free3);
    walk_take = walk_req_valid && (free3 != '0) && (32'(walk_count) < WalkMax);
    walk_dep  = walk_same;
    if (victim_alloc && (victim_in_q.bucket == walk_req_bucket)) begin
      walk_dep[victim_pick] = 1'b1;
    end

    for (int unsigned l = 0; l < TrigLanes; l++) begin
      fill_drop[l] = fill_in_q[l].valid && !fill_alloc[l];
    end
  end

  // ==========================================================================
  // Table walk
  // ==========================================================================

  logic walk_bucket_err;

  dpf_ifl_walk #(
    .Cfg(Cfg)
  ) u_walk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .table_log2_i (cfg_i.table_log2),
    .inv_all_i    (maint_i.inv_all),
    .flush_start_i(maint_i.flush_start),
    .live_i       (live),
    .walk_live_i  (walk_live),
    .bucket_err_i (walk_bucket_err),
    .req_valid_o  (walk_req_valid),
    .req_bucket_o (walk_req_bucket),
    .req_zero_o   (walk_req_zero),
    .req_take_i   (walk_take),
    .active_o     (walk_active),
    .inv_o        (walk_inv),
    .done_o       (walk_done_o),
    .failed_o     (walk_failed_o)
  );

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
          len: BucketLen,
          tag: entry_tag(op_q[rd_pick], rd_pick),
          core: core_q[rd_pick]
      };
    end
  end

  assign rd_req_valid_o = rd_valid_q;
  assign rd_req_o       = rd_q;

  // ==========================================================================
  // Bucket read data
  // ==========================================================================

  ifl_tag_t                                    rx_tag;
  entry_idx_t                                  rx_entry;
  beat_t                                       rx_beat;
  idx_mem_entry_t                              rx_mem;
  logic           [$bits(idx_mem_entry_t)-1:0] rx_mem_unused;
  logic                                        rx_take;
  logic                                        rx_match;
  logic                                        rx_err;
  logic                                        rx_hit;
  beat_t                                       rx_hit_slot;
  logic                                        rx_free_found;
  beat_t                                       rx_free_slot;
  beat_t                                       rx_old_slot;
  logic           [           LruAgeWidth-1:0] rx_old_age;
  beat_t                                       rx_target;
  beat_vec_t                                   rx_clear;

  assign rx_tag = ifl_tag_t'(rdata_i.tag);
  assign rx_entry = entry_idx_t'(rx_tag.entry);
  assign rx_beat = beat_q[rx_entry];
  assign rx_mem = idx_mem_entry_t'(rdata_i.data);
  assign rx_mem_unused = rx_mem;
  assign rx_take = rdata_valid_i && (state_q[rx_entry] == EntRdData);
  assign rx_match      = rx_mem.valid
                      && (rx_mem.addr == payload_q[rx_entry].addr)
                      && (rx_mem.vmid == payload_q[rx_entry].vmid);
  assign rx_err = err_q[rx_entry] || rdata_i.err;

  // Search state including this beat
  always_comb begin
    rx_hit        = hit_q[rx_entry];
    rx_hit_slot   = hit_slot_q[rx_entry];
    rx_free_found = free_found_q[rx_entry];
    rx_free_slot  = free_slot_q[rx_entry];
    rx_old_slot   = old_slot_q[rx_entry];
    rx_old_age    = old_age_q[rx_entry];
    rx_clear      = clear_q[rx_entry];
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
    rx_clear[rx_beat] = flush_hit(rx_mem.valid, rx_mem.asid, rx_mem.vmid);
    if (rx_hit) begin
      rx_target = rx_hit_slot;
    end else if (rx_free_found) begin
      rx_target = rx_free_slot;
    end else begin
      rx_target = rx_old_slot;
    end
  end

  // ==========================================================================
  // Write-back, install and bucket buffer
  // ==========================================================================

  entry_idx_t wr_pick;
  entry_idx_t inst_pick;
  mif_req_t   wr_req;
  logic       wr_start;
  logic       inst_read;

  assign wr_pick   = first_set(in_state_wr_req);
  assign inst_pick = first_set(in_state_install);

  always_comb begin
    wr_req = '{
        addr: bucket_addr(bucket_q[wr_pick]),
        len: BucketLen,
        tag: entry_tag(op_q[wr_pick], wr_pick),
        core: core_q[wr_pick]
    };
  end

  dpf_ifl_wb #(
    .Cfg(Cfg)
  ) u_wb (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .maint_i        (maint_i),
    .buf_we_i       (rx_take),
    .buf_waddr_i    ({rx_entry, rx_beat}),
    .buf_wdata_i    (rdata_i.data),
    .wr_pending_i   (in_state_wr_req != '0),
    .wr_pick_i      (wr_pick),
    .wr_op_i        (op_q[wr_pick]),
    .wr_req_i       (wr_req),
    .wr_payload_i   (payload_q[wr_pick]),
    .wr_target_i    (target_q[wr_pick]),
    .wr_clear_i     (clear_q[wr_pick]),
    .wr_start_o     (wr_start),
    .wr_req_valid_o (wr_req_valid_o),
    .wr_req_o       (wr_req_o),
    .wr_req_ready_i (wr_req_ready_i),
    .wdata_valid_o  (wdata_valid_o),
    .wdata_o        (wdata_o),
    .wdata_ready_i  (wdata_ready_i),
    .inst_pending_i (in_state_install != '0),
    .inst_pick_i    (inst_pick),
    .inst_target_i  (target_q[inst_pick]),
    .inst_core_i    (core_q[inst_pick]),
    .inst_kill_i    (kill_q[inst_pick]),
    .inst_read_o    (inst_read),
    .install_o      (install_o),
    .install_ready_i(install_ready_i)
  );

  // ==========================================================================
  // Entry state
  // ==========================================================================

  ifl_tag_t   rsp_tag;
  entry_idx_t rsp_entry;
  logic       rsp_walk;
  logic       rx_last_walk;
  entry_vec_t alloc_now;

  assign rsp_tag      = ifl_tag_t'(wrsp_i.tag);
  assign rsp_entry    = entry_idx_t'(rsp_tag.entry);
  assign rsp_walk     = wrsp_valid_i && walk_live[rsp_entry];
  assign rx_last_walk = rx_take && rdata_i.last && walk_live[rx_entry];

  // Only the table registers, the flush fields and the tag's entry are used here
  logic unused_inputs;

  assign unused_inputs   = ^{cfg_i, maint_i.drain, maint_i.ring_reset, rx_tag.src, rsp_tag.src};

  // A walk bucket fails on an error of its read or of its write
  assign walk_bucket_err = (rx_last_walk && rx_err) || (rsp_walk && wrsp_i.err);

  always_comb begin
    alloc_now = '0;
    if (victim_alloc) begin
      alloc_now[victim_pick] = 1'b1;
    end
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      if (fill_alloc[l]) begin
        alloc_now[fill_pick[l]] = 1'b1;
      end
    end
    if (walk_take) begin
      alloc_now[walk_pick] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < NumEntries; e++) begin
        state_q[e]     <= EntIdle;
        op_q[e]        <= IflOpFill;
        dep_q[e]       <= '0;
        beat_q[e]      <= '0;
        hit_slot_q[e]  <= '0;
        free_slot_q[e] <= '0;
        old_slot_q[e]  <= '0;
        old_age_q[e]   <= '0;
        target_q[e]    <= '0;
        clear_q[e]     <= '0;
      end
      kill_q       <= '0;
      err_q        <= '0;
      hit_q        <= '0;
      free_found_q <= '0;
    end else begin
      // Ordering bits fall away as older entries retire
      for (int unsigned e = 0; e < NumEntries; e++) begin
        dep_q[e] <= dep_q[e] & live;
        if (state_q[e] == EntWait && ((dep_q[e] & live) == '0)) begin
          state_q[e] <= (op_q[e] == IflOpZero) ? EntWrReq : EntRdReq;
        end
      end

      // New work
      if (victim_alloc) begin
        state_q[victim_pick] <= (victim_same != '0) ? EntWait : EntRdReq;
        dep_q[victim_pick]   <= victim_same;
        op_q[victim_pick]    <= IflOpVictim;
      end
      for (int unsigned l = 0; l < TrigLanes; l++) begin
        if (fill_alloc[l]) begin
          state_q[fill_pick[l]] <= EntRdReq;
          dep_q[fill_pick[l]]   <= '0;
          op_q[fill_pick[l]]    <= IflOpFill;
        end
      end
      if (walk_take) begin
        if (walk_dep != '0) begin
          state_q[walk_pick] <= EntWait;
        end else begin
          state_q[walk_pick] <= walk_req_zero ? EntWrReq : EntRdReq;
        end
        dep_q[walk_pick] <= walk_dep;
        op_q[walk_pick]  <= walk_req_zero ? IflOpZero : IflOpScan;
      end
      for (int unsigned e = 0; e < NumEntries; e++) begin
        if (alloc_now[e]) begin
          kill_q[e]       <= 1'b0;
          err_q[e]        <= 1'b0;
          hit_q[e]        <= 1'b0;
          free_found_q[e] <= 1'b0;
          beat_q[e]       <= '0;
          old_slot_q[e]   <= '0;
          old_age_q[e]    <= '0;
          clear_q[e]      <= '0;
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
        clear_q[rx_entry]      <= rx_clear;
        if (rdata_i.last) begin
          target_q[rx_entry] <= rx_target;
          if (rx_err) begin
            state_q[rx_entry] <= EntIdle;
          end else begin
            unique case (op_q[rx_entry])
              IflOpVictim: state_q[rx_entry] <= EntWrReq;
              IflOpScan:   state_q[rx_entry] <= (rx_clear != '0) ? EntWrReq : EntIdle;
              default: begin
                if (rx_hit && !kill_q[rx_entry] && !maint_i.inv_all) begin
                  state_q[rx_entry] <= EntInstall;
                end else begin
                  state_q[rx_entry] <= EntIdle;
                end
              end
            endcase
          end
        end
      end

      // Install read retires the entry
      if (inst_read) begin
        state_q[inst_pick] <= EntIdle;
      end

      // Write-back
      if (wr_start) begin
        state_q[wr_pick] <= EntWrBusy;
      end
      if (wrsp_valid_i) begin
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
    if (walk_take) begin
      bucket_q[walk_pick]  <= walk_req_bucket;
      payload_q[walk_pick] <= '0;
      core_q[walk_pick]    <= WalkCore;
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic     fill_done;
  ifl_cnt_t cnt_q;

  assign fill_done = rx_take && rdata_i.last && (op_q[rx_entry] == IflOpFill) && !rx_err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      cnt_q.fills           <= fill_done;
      cnt_q.fills_dropped   <= 2'(fill_drop[0]) + 2'(fill_drop[1]);
      cnt_q.victims_dropped <= victim_drop;
      cnt_q.victims_written <= wrsp_valid_i && !wrsp_i.err && (op_q[rsp_entry] == IflOpVictim);
    end
  end

  assign cnt_o = cnt_q;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  initial begin
    assert (NumEntries <= (1 << IflTagEntryWidth) && NumEntries > 2)
    else $fatal(1, "dpf_ifl: miss entries must fit the index tag and leave two to victims");
  end

  a_rd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_q && !rd_req_ready_i |=> rd_valid_q && $stable(rd_q))
  else $error("dpf_ifl: read request changed before ready");
  a_rdata_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rdata_valid_i |-> (32'(rx_tag.entry) < NumEntries) && (state_q[rx_entry] == EntRdData))
  else $error("dpf_ifl: read beat for an entry not reading");
  a_rdata_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rx_take |-> rdata_i.last == (rx_beat == beat_t'(Beats - 1)))
  else $error("dpf_ifl: read burst length differs from a bucket");
  a_wrsp_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wrsp_valid_i |-> (32'(rsp_tag.entry) < NumEntries) && (state_q[rsp_entry] == EntWrBusy))
  else $error("dpf_ifl: write response for an entry not writing");
  a_walk_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(walk_count) <= WalkMax)
  else $error("dpf_ifl: more walk buckets in progress than allowed");
  a_no_fill_in_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_active |-> (fill_alloc == '0))
  else $error("dpf_ifl: fill started during a table walk");
  a_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (alloc_now & live) == '0)
  else $error("dpf_ifl: live entry allocated");
  for (genvar e = 0; e < NumEntries; e++) begin : g_entry_checks
    for (genvar f = 0; f < NumEntries; f++) begin : g_pair
      if (e < f) begin : g_distinct
        // Two entries on one bucket only while the younger waits
        a_bucket_serial :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          live[e] && live[f] && (bucket_q[e] == bucket_q[f])
          |-> (state_q[e] == EntWait) || (state_q[f] == EntWait))
        else $error("dpf_ifl: two live operations on one bucket");
      end
    end
  end
`endif

  // verilog_format: on
endmodule
