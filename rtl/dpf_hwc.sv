// ============================================================================
// dpf_hwc.sv : History write combiner and ring manager
// ============================================================================

module dpf_hwc
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg = DefaultCfg
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  csr_cfg_t                      cfg_i,
  input  maint_t                        maint_i,
  input  logic       [Cfg.NumCores-1:0] rec_valid_i,
  input  rec_entry_t [Cfg.NumCores-1:0] rec_i,
  output logic       [Cfg.NumCores-1:0] rec_ready_o,
  input  logic       [Cfg.NumCores-1:0] rec_idle_i,
  input  logic       [Cfg.NumCores-1:0] rec_mark_i,
  output upd_cand_t  [    UpdLanes-1:0] upd_o,
  input  hist_req_t                     hist_req_i,
  output logic                          hist_req_ready_o,
  output hist_rsp_t                     hist_rsp_o,
  output logic                          wr_req_valid_o,
  output mif_req_t                      wr_req_o,
  input  logic                          wr_req_ready_i,
  output logic                          wdata_valid_o,
  output mif_wdata_t                    wdata_o,
  input  logic                          wdata_ready_i,
  input  logic                          wrsp_valid_i,
  input  mif_wrsp_t                     wrsp_i,
  output logic                          rd_req_valid_o,
  output mif_req_t                      rd_req_o,
  input  logic                          rd_req_ready_i,
  input  logic                          rdata_valid_i,
  input  mif_rdata_t                    rdata_i,
  output logic       [Cfg.NumCores-1:0] drain_done_o,
  input  logic       [Cfg.NumCores-1:0] ring_hold_i,
  output logic       [Cfg.NumCores-1:0] hist_busy_o,
  output hwc_cnt_t                      cnt_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned CoreSelWidth = (NumCores > 1) ? $clog2(NumCores) : 1;
  localparam int unsigned QueueLines = Cfg.WriteQueueLines;
  localparam int unsigned EntryWidth = $clog2(QueueLines);
  localparam int unsigned OrderCntWidth = $clog2(NumCores + 1);

  // The close order ring wraps with its core_sel_t pointers, so it holds a
  // power of two entries (two with one core)
  localparam int unsigned OrderDepth = 2 ** CoreSelWidth;

  localparam slot_t LastSlot = slot_t'(SlotsPerLine - 1);

  typedef logic [CoreSelWidth-1:0] core_sel_t;
  typedef logic [EntryWidth-1:0] entry_t;

  // Thermometer count of requests, bit k set for more than k
  typedef logic [UpdLanes-1:0] count_t;
  typedef count_t [NumCores-1:0] counts_t;

  // One recorded miss kept for the update candidates
  typedef struct packed {
    line_addr_t addr;
    asid_t      asid;
    vmid_t      vmid;
    hist_ptr_t  ptr;
  } past_rec_t;

  // ==========================================================================
  // Functions
  // ==========================================================================

  function automatic count_t count_add(count_t a, count_t b);
    count_t sum;
    for (int unsigned k = 0; k < UpdLanes; k++) begin
      sum[k] = a[k] || b[k];
      for (int unsigned i = 0; i < k; i++) begin
        sum[k] = sum[k] || (a[i] && b[k-1-i]);
      end
    end
    return sum;
  endfunction

  // Inclusive prefix counts, Kogge-Stone order
  function automatic counts_t prefix_count(logic [NumCores-1:0] bits);
    counts_t level;
    counts_t next;
    for (int unsigned c = 0; c < NumCores; c++) begin
      level[c] = count_t'(bits[c]);
    end
    for (int unsigned span = 1; span < NumCores; span = span * 2) begin
      next = level;
      for (int unsigned c = span; c < NumCores; c++) begin
        next[c] = count_add(level[c], level[c-span]);
      end
      level = next;
    end
    return level;
  endfunction

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Per-core line state
  line_addr_t [     NumCores-1:0][SlotsPerLine-1:0] open_slot_q;
  slot_t      [     NumCores-1:0]                   open_count_q;
  seq_t       [     NumCores-1:0]                   seq_q;
  seq_t       [     NumCores-1:0]                   first_valid_q;
  logic       [     NumCores-1:0]                   failed_q;
  past_rec_t  [     NumCores-1:0]                   past0_q;
  past_rec_t  [     NumCores-1:0]                   past1_q;
  logic       [     NumCores-1:0]                   past0_valid_q;
  logic       [     NumCores-1:0]                   past1_valid_q;
  logic       [     NumCores-1:0]                   past0_marked_q;
  logic       [     NumCores-1:0]                   past1_marked_q;

  // Record selector
  core_sel_t                                        rr_ptr_q;
  logic       [     NumCores-1:0]                   at_last;
  logic       [     NumCores-1:0]                   closing;
  logic       [     NumCores-1:0]                   can_take;
  logic       [     NumCores-1:0]                   take_req;
  logic       [     NumCores-1:0]                   grant;
  logic       [     NumCores-1:0][             1:0] grant_lane;
  core_sel_t                                        rr_ptr_next;
  logic                                             rr_advance;
  logic       [     NumCores-1:0]                   after_ptr;
  logic       [     NumCores-1:0]                   req_after;
  logic       [     NumCores-1:0]                   req_before;
  counts_t                                          count_after;
  counts_t                                          count_before;
  count_t                                           total_after;
  counts_t                                          rank;
  logic       [     NumCores-1:0]                   grant_before;
  logic       [     NumCores-1:0]                   grant_after;
  core_sel_t                                        last_core;
  count_t                                           total_take;

  // Region-end marks
  logic                                             mark_room;
  logic       [     NumCores-1:0]                   mark_pend_q;
  logic       [     NumCores-1:0]                   mark_set;
  logic       [     NumCores-1:0]                   mark_kill;
  logic       [     NumCores-1:0]                   mark_want;
  logic       [     NumCores-1:0]                   mark_grant;
  logic       [     NumCores-1:0]                   mark_drop_old;
  logic       [     NumCores-1:0]                   mark_drop_new;
  logic       [     NumCores-1:0]                   mark_closing;
  logic       [     NumCores-1:0][             1:0] mark_lane;
  logic       [     NumCores-1:0]                   want_after;
  logic       [     NumCores-1:0]                   want_before;
  counts_t                                          want_count_after;
  counts_t                                          want_count_before;
  counts_t                                          mark_pos;
  hwc_cnt_t                                         cnt_q;

  // Closed lines and drain
  logic                                             write_ready;
  logic       [     NumCores-1:0]                   drain_want;
  logic                                             drain_close;
  core_sel_t                                        drain_close_core;
  logic       [     NumCores-1:0]                   line_close;
  line_addr_t [     NumCores-1:0][SlotsPerLine-1:0] closed_slot_q;
  seq_t       [     NumCores-1:0]                   closed_seq_q;
  logic       [     NumCores-1:0]                   closed_valid_q;
  logic       [     UpdLanes-1:0]                   lane_close;
  core_sel_t  [     UpdLanes-1:0]                   lane_core;
  core_sel_t  [   OrderDepth-1:0]                   order_q;
  core_sel_t                                        order_head_q;
  core_sel_t                                        order_tail_q;
  logic       [OrderCntWidth-1:0]                   order_count_q;
  logic       [OrderCntWidth-1:0]                   order_pushes;
  core_sel_t                                        write_core;
  logic                                             close_pop;
  hist_line_t                                       write_line;
  logic       [     NumCores-1:0]                   core_queued;
  logic       [     NumCores-1:0]                   drain_done_q;

  // Update candidates
  upd_cand_t  [     UpdLanes-1:0]                   upd_d;
  upd_cand_t  [     UpdLanes-1:0]                   upd_q;

  // Write queue and read path links
  logic                                             wr_err_valid;
  core_id_t                                         wr_err_core;
  core_id_t                                         lookup_core;
  seq_t                                             lookup_seq;
  logic                                             lookup_hit;
  entry_t                                           lookup_entry;
  logic                                             queue_read_valid;
  entry_t                                           queue_read_entry;
  logic                                             queue_read_grant;
  line_data_t                                       queue_read_data;
  logic       [   QueueLines-1:0]                   pinned;

  // Flush and the cores above the build's count do not reach this unit
  logic                                             unused_maint;
  assign unused_maint = ^{maint_i.flush_start, maint_i.flush, maint_i.flush_use_asid,
                          maint_i.flush_use_vmid, maint_i.flush_asid, maint_i.flush_vmid,
                          maint_i.drain, maint_i.ring_reset};

  // ==========================================================================
  // Record selector
  // ==========================================================================

  // The record that completes a line needs the core's closed line register
  // free. A core fills at most one line in twelve of its records, and the
  // register empties within NumCores cycles of a ready write queue, so a
  // core only waits here while the write queue itself is full.
  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      at_last[c]  = (open_count_q[c] == LastSlot);
      can_take[c] = !at_last[c] || !closed_valid_q[c];
      take_req[c] = rec_valid_i[c] && can_take[c] && !maint_i.inv_all;
    end
  end

  // First four requesters from the pointer
  // A serial rank count over the sixteen cores sets rec_ready_o too late in
  // the cycle, so every core's rank is a prefix count in log depth. Cores at
  // or after the pointer rank first, and the cores before it follow the
  // total of those. Counts are thermometer codes that stop at UpdLanes.
  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      after_ptr[c] = (core_sel_t'(c) >= rr_ptr_q);
    end
    req_after    = take_req & after_ptr;
    req_before   = take_req & ~after_ptr;
    count_after  = prefix_count(req_after);
    count_before = prefix_count(req_before);
    total_after  = count_after[NumCores-1];
    rank[0]      = after_ptr[0] ? '0 : total_after;
    for (int unsigned c = 1; c < NumCores; c++) begin
      if (after_ptr[c]) begin
        rank[c] = count_after[c-1];
      end else begin
        rank[c] = count_add(total_after, count_before[c-1]);
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      grant[c]         = take_req[c] && !rank[c][UpdLanes-1];
      grant_lane[c][1] = grant[c] && rank[c][1];
      grant_lane[c][0] = grant[c] && (rank[c][0] ^ rank[c][1] ^ rank[c][2]);
    end
  end

  // The last grant in pointer order is the highest granted core before the
  // pointer, or else the highest at or after it
  always_comb begin
    grant_before = grant & ~after_ptr;
    grant_after  = grant & after_ptr;
    last_core    = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      if ((grant_before == '0) ? grant_after[c] : grant_before[c]) begin
        last_core = core_sel_t'(c);
      end
    end
    rr_advance  = (take_req != '0);
    rr_ptr_next = last_core + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_ptr_q <= '0;
    end else if (rr_advance) begin
      rr_ptr_q <= rr_ptr_next;
    end
  end

  assign rec_ready_o = grant;

  // ==========================================================================
  // Region-end marks
  // ==========================================================================

  // A pending mark waits for a turn that no record takes, and the core's
  // next placed record, a drain or an invalidate-all drops it. Marks rank
  // after every requesting record, from the same pointer.
  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      mark_set[c]  = (grant[c] && rec_i[c].mark) || rec_mark_i[c];
      mark_kill[c] = maint_i.inv_all || maint_i.drain[c];
      mark_want[c] = mark_pend_q[c] && !take_req[c] && can_take[c] && mark_room && !mark_kill[c];
    end
    total_take        = count_add(total_after, count_before[NumCores-1]);
    want_after        = mark_want & after_ptr;
    want_before       = mark_want & ~after_ptr;
    want_count_after  = prefix_count(want_after);
    want_count_before = prefix_count(want_before);
  end

  always_comb begin
    count_t ahead;
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (after_ptr[c]) begin
        ahead = (c == 0) ? '0 : want_count_after[c-1];
      end else begin
        ahead = want_count_after[NumCores-1];
        if (c != 0) begin
          ahead = count_add(ahead, want_count_before[c-1]);
        end
      end
      mark_pos[c]      = count_add(total_take, ahead);
      mark_grant[c]    = mark_want[c] && !mark_pos[c][UpdLanes-1];
      mark_lane[c][1]  = mark_pos[c][1];
      mark_lane[c][0]  = mark_pos[c][0] ^ mark_pos[c][1] ^ mark_pos[c][2];
      mark_closing[c]  = mark_grant[c] && at_last[c];
      mark_drop_old[c] = mark_pend_q[c] && (grant[c] || mark_kill[c]);
      mark_drop_new[c] = mark_set[c] && mark_kill[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_pend_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (mark_set[c]) begin
          mark_pend_q[c] <= !mark_kill[c];
        end else if (mark_grant[c] || mark_drop_old[c]) begin
          mark_pend_q[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      cnt_q.marks_dropped <= MarkDropCountWidth'($countones(mark_drop_old)) +
          MarkDropCountWidth'($countones(mark_drop_new));
    end
  end

  assign cnt_o   = cnt_q;

  // ==========================================================================
  // Close selection
  // ==========================================================================

  assign closing = grant & at_last;

  // Drain closes a partial line once the core's record FIFO is empty
  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      drain_want[c] = maint_i.drain[c] && rec_idle_i[c] && (open_count_q[c] != '0)
                   && !closed_valid_q[c];
    end
  end

  always_comb begin
    drain_close      = 1'b0;
    drain_close_core = '0;
    for (int i = NumCores - 1; i >= 0; i--) begin
      if (drain_want[i]) begin
        drain_close      = 1'b1;
        drain_close_core = core_sel_t'(i);
      end
    end
    drain_close = drain_close && (closing == '0) && (mark_closing == '0) && !maint_i.inv_all;
  end

  // Closing cores by lane, a drain close uses lane 0. Only the 4-bit core
  // number crosses from the cores to the lanes, because the line itself is
  // copied into the core's own closed line register. Marks take the lanes
  // after the records.
  always_comb begin
    for (int unsigned l = 0; l < UpdLanes; l++) begin
      lane_close[l] = 1'b0;
      lane_core[l]  = '0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        if ((closing[c] && (grant_lane[c] == 2'(l)))
            || (mark_closing[c] && (mark_lane[c] == 2'(l)))) begin
          lane_close[l] = 1'b1;
          lane_core[l]  = lane_core[l] | core_sel_t'(c);
        end
      end
    end
    if (drain_close) begin
      lane_close[0] = 1'b1;
      lane_core[0]  = drain_close_core;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      line_close[c] = closing[c] || mark_closing[c]
                   || (drain_close && (drain_close_core == core_sel_t'(c)));
    end
  end

  // ==========================================================================
  // Open lines
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      for (int unsigned k = 0; k < SlotsPerLine; k++) begin
        if (grant[c] && (open_count_q[c] == slot_t'(k))) begin
          open_slot_q[c][k] <= rec_i[c].addr;
        end else if (mark_grant[c] && (open_count_q[c] == slot_t'(k))) begin
          open_slot_q[c][k] <= MarkSlot;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_count_q <= '0;
      seq_q        <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (maint_i.inv_all) begin
          open_count_q[c] <= '0;
        end else if (grant[c] || mark_grant[c]) begin
          if (at_last[c]) begin
            open_count_q[c] <= '0;
            seq_q[c]        <= seq_q[c] + 1'b1;
          end else begin
            open_count_q[c] <= open_count_q[c] + 1'b1;
          end
        end else if (drain_close && (drain_close_core == core_sel_t'(c))) begin
          open_count_q[c] <= '0;
          seq_q[c]        <= seq_q[c] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Closed lines
  // ==========================================================================

  // A full line closes with the open count at slot 11, so the same slot
  // compare pads a drained partial line and passes a full one.
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (line_close[c]) begin
        closed_seq_q[c] <= seq_q[c];
        for (int unsigned k = 0; k < SlotsPerLine - 1; k++) begin
          closed_slot_q[c][k] <= (slot_t'(k) < open_count_q[c]) ? open_slot_q[c][k] : EmptySlot;
        end
        if (closing[c]) begin
          closed_slot_q[c][SlotsPerLine-1] <= rec_i[c].addr;
        end else if (mark_closing[c]) begin
          closed_slot_q[c][SlotsPerLine-1] <= MarkSlot;
        end else begin
          closed_slot_q[c][SlotsPerLine-1] <= EmptySlot;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closed_valid_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (line_close[c]) begin
          closed_valid_q[c] <= 1'b1;
        end else if (close_pop && (write_core == core_sel_t'(c))) begin
          closed_valid_q[c] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Close order
  // ==========================================================================

  // Core numbers of the closed lines in closing order, up to four per cycle.
  // A core holds at most one closed line, so the ring never overflows.
  always_comb begin
    order_pushes = '0;
    for (int unsigned l = 0; l < UpdLanes; l++) begin
      order_pushes = order_pushes + OrderCntWidth'(lane_close[l]);
    end
  end

  assign close_pop  = (order_count_q != '0) && write_ready;
  assign write_core = order_q[order_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_head_q  <= '0;
      order_tail_q  <= '0;
      order_count_q <= '0;
    end else begin
      if (close_pop) begin
        order_head_q <= order_head_q + 1'b1;
      end
      order_tail_q  <= order_tail_q + core_sel_t'(order_pushes);
      order_count_q <= order_count_q + order_pushes - OrderCntWidth'(close_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    core_sel_t slot;
    slot = order_tail_q;
    for (int unsigned l = 0; l < UpdLanes; l++) begin
      if (lane_close[l]) begin
        order_q[slot] <= lane_core[l];
        slot = slot + 1'b1;
      end
    end
  end

  always_comb begin
    write_line.tag  = closed_seq_q[write_core][TagWidth-1:0];
    write_line.slot = closed_slot_q[write_core];
  end

  // ==========================================================================
  // Update candidates
  // ==========================================================================

  // Same lane select as the closing lines
  upd_cand_t [NumCores-1:0]               core_upd;
  logic      [UpdLanes-1:0][NumCores-1:0] upd_pick;

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      core_upd[c].valid = 1'b1;
      core_upd[c].core  = core_id_t'(c);
      core_upd[c].addr  = past1_q[c].addr;
      core_upd[c].asid  = past1_q[c].asid;
      core_upd[c].vmid  = past1_q[c].vmid;
      core_upd[c].ptr   = past1_q[c].ptr;
      if (past1_marked_q[c]) begin
        core_upd[c].succ_count = SuccCountWidth'(0);
        core_upd[c].succ0      = '0;
        core_upd[c].succ1      = '0;
      end else if (past0_marked_q[c]) begin
        core_upd[c].succ_count = SuccCountWidth'(1);
        core_upd[c].succ0      = past0_q[c].addr;
        core_upd[c].succ1      = '0;
      end else begin
        core_upd[c].succ_count = SuccCountWidth'(2);
        core_upd[c].succ0      = past0_q[c].addr;
        core_upd[c].succ1      = rec_i[c].addr;
      end
      for (int unsigned l = 0; l < UpdLanes; l++) begin
        upd_pick[l][c] = grant[c] && past0_valid_q[c] && past1_valid_q[c] &&
                         (grant_lane[c] == 2'(l));
      end
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < UpdLanes; l++) begin
      upd_d[l] = '0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        upd_d[l] = upd_d[l] | (upd_pick[l][c] ? core_upd[c] : '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_q <= '0;
    end else begin
      upd_q <= upd_d;
    end
  end

  assign upd_o = upd_q;

  // Last two records of every core, each marked when a written mark follows it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past0_valid_q  <= '0;
      past1_valid_q  <= '0;
      past0_marked_q <= '0;
      past1_marked_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (maint_i.inv_all || (drain_close && (drain_close_core == core_sel_t'(c)))) begin
          past0_valid_q[c]  <= 1'b0;
          past1_valid_q[c]  <= 1'b0;
          past0_marked_q[c] <= 1'b0;
          past1_marked_q[c] <= 1'b0;
        end else if (grant[c]) begin
          past0_valid_q[c]  <= 1'b1;
          past1_valid_q[c]  <= past0_valid_q[c];
          past0_marked_q[c] <= 1'b0;
          past1_marked_q[c] <= past0_marked_q[c];
        end else if (mark_grant[c]) begin
          past0_marked_q[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (grant[c]) begin
        past1_q[c]          <= past0_q[c];
        past0_q[c].addr     <= rec_i[c].addr;
        past0_q[c].asid     <= rec_i[c].asid;
        past0_q[c].vmid     <= rec_i[c].vmid;
        past0_q[c].ptr.core <= core_id_t'(c);
        past0_q[c].ptr.seq  <= seq_q[c];
        past0_q[c].ptr.slot <= open_count_q[c];
      end
    end
  end

  // ==========================================================================
  // Ring state
  // ==========================================================================

  // A write error in the same cycle as a ring reset wins, so the ring stays
  // stale rather than trusting a line that was never written.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_valid_q <= '0;
      failed_q      <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (maint_i.ring_reset[c]) begin
          first_valid_q[c] <= seq_q[c];
          failed_q[c]      <= 1'b0;
        end
        if (wr_err_valid && (wr_err_core == core_id_t'(c))) begin
          failed_q[c] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Drain completion
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_done_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        drain_done_q[c] <= maint_i.drain[c] && rec_idle_i[c] && !rec_valid_i[c]
                        && (open_count_q[c] == '0)
                        && !closed_valid_q[c]
                        && !core_queued[c];
      end
    end
  end

  assign drain_done_o = drain_done_q;

  // ==========================================================================
  // Write queue and bursts
  // ==========================================================================

  dpf_hwc_wq #(
    .Cfg(Cfg)
  ) u_wq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cfg_i         (cfg_i),
    .write_ready_o (write_ready),
    .mark_room_o   (mark_room),
    .write_valid_i (close_pop),
    .write_core_i  (core_id_t'(write_core)),
    .write_seq_i   (closed_seq_q[write_core]),
    .write_line_i  (write_line),
    .core_queued_o (core_queued),
    .lookup_core_i (lookup_core),
    .lookup_seq_i  (lookup_seq),
    .lookup_hit_o  (lookup_hit),
    .lookup_entry_o(lookup_entry),
    .read_valid_i  (queue_read_valid),
    .read_entry_i  (queue_read_entry),
    .read_grant_o  (queue_read_grant),
    .read_data_o   (queue_read_data),
    .pinned_i      (pinned),
    .wr_req_valid_o(wr_req_valid_o),
    .wr_req_o      (wr_req_o),
    .wr_req_ready_i(wr_req_ready_i),
    .wdata_valid_o (wdata_valid_o),
    .wdata_o       (wdata_o),
    .wdata_ready_i (wdata_ready_i),
    .wrsp_valid_i  (wrsp_valid_i),
    .wrsp_i        (wrsp_i),
    .wr_err_valid_o(wr_err_valid),
    .wr_err_core_o (wr_err_core)
  );

  // ==========================================================================
  // History reads
  // ==========================================================================

  dpf_hwc_rd #(
    .Cfg(Cfg)
  ) u_rd (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_i           (cfg_i),
    .hist_req_i      (hist_req_i),
    .hist_req_ready_o(hist_req_ready_o),
    .hist_rsp_o      (hist_rsp_o),
    .seq_i           (seq_q),
    .first_valid_i   (first_valid_q),
    .failed_i        (failed_q),
    .open_slot_i     (open_slot_q),
    .open_count_i    (open_count_q),
    .closed_valid_i  (closed_valid_q),
    .closed_seq_i    (closed_seq_q),
    .closed_slot_i   (closed_slot_q),
    .lookup_core_o   (lookup_core),
    .lookup_seq_o    (lookup_seq),
    .lookup_hit_i    (lookup_hit),
    .lookup_entry_i  (lookup_entry),
    .read_valid_o    (queue_read_valid),
    .read_entry_o    (queue_read_entry),
    .read_grant_i    (queue_read_grant),
    .read_data_i     (queue_read_data),
    .pinned_o        (pinned),
    .rd_req_valid_o  (rd_req_valid_o),
    .rd_req_o        (rd_req_o),
    .rd_req_ready_i  (rd_req_ready_i),
    .rdata_valid_i   (rdata_valid_i),
    .rdata_i         (rdata_i),
    .ring_hold_i     (ring_hold_i),
    .hist_busy_o     (hist_busy_o)
  );

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  a_cores_pow2 :
  assert property (@(posedge clk_i) (NumCores & (NumCores - 1)) == 0)
  else $error("dpf_hwc: core count must be a power of two");
  a_grant_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant & ~rec_valid_i) == '0)
  else $error("dpf_hwc: record taken without valid");
  a_grant_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(grant) <= UpdLanes)
  else $error("dpf_hwc: more records than lanes");
  a_close_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (line_close & closed_valid_q) == '0)
  else $error("dpf_hwc: line closed over a closed line still waiting");
  a_close_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(order_count_q) == 32'($countones(closed_valid_q)))
  else $error("dpf_hwc: close order count out of step");
  a_close_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    close_pop |-> closed_valid_q[write_core])
  else $error("dpf_hwc: close order names a core without a closed line");
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_count_q[rr_ptr_q] <= LastSlot)
  else $error("dpf_hwc: open line count out of range");
  a_drain_done_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (drain_done_q & ~$past(maint_i.drain[NumCores-1:0])) == '0)
  else $error("dpf_hwc: drain done without drain");
  a_mark_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant & mark_grant) == '0)
  else $error("dpf_hwc: record and mark of one core placed in one cycle");
  a_mark_turns :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $countones(grant) + $countones(mark_grant) <= UpdLanes)
  else $error("dpf_hwc: more records and marks than turns");
  a_mark_spare_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mark_grant != '0) |-> ($countones(take_req) < UpdLanes))
  else $error("dpf_hwc: mark placed in a cycle every turn was wanted by a record");
  a_mark_set_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rec_mark_i & ~grant & (mark_pend_q | rec_valid_i)) == '0)
  else $error("dpf_hwc: direct mark over a pending mark or a waiting record");
  a_mark_lane_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mark_grant != '0) |-> !drain_close || (mark_closing == '0))
  else $error("dpf_hwc: mark close and drain close in one cycle");
  a_update_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (upd_q[0].valid || upd_q[1].valid || upd_q[2].valid || upd_q[3].valid)
      |-> $past(rr_advance))
  else $error("dpf_hwc: update candidate without a placed record");
`endif

  // verilog_format: on
endmodule
