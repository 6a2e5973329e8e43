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
  output logic       [Cfg.NumCores-1:0] drain_done_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned CoreSelWidth = (NumCores > 1) ? $clog2(NumCores) : 1;
  localparam int unsigned QueueLines = Cfg.WriteQueueLines;
  localparam int unsigned EntryWidth = $clog2(QueueLines);
  localparam int unsigned RankWidth = $clog2(MaxCores + 1);
  localparam int unsigned CloseDepth = 8;
  localparam int unsigned ClosePtrW = $clog2(CloseDepth);
  localparam int unsigned CloseCntW = $clog2(CloseDepth + 1);

  localparam slot_t LastSlot = slot_t'(SlotsPerLine - 1);

  typedef logic [CoreSelWidth-1:0] core_sel_t;
  typedef logic [EntryWidth-1:0] entry_t;

  // One recorded miss kept for the update candidates
  typedef struct packed {
    line_addr_t addr;
    asid_t      asid;
    vmid_t      vmid;
    hist_ptr_t  ptr;
  } past_rec_t;

  // Line moving from the open line to the write queue
  typedef struct packed {
    core_id_t   core;
    seq_t       seq;
    hist_line_t line;
  } close_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Per-core line state
  line_addr_t [  NumCores-1:0][SlotsPerLine-1:0] open_slot_q;
  slot_t      [  NumCores-1:0]                   open_count_q;
  seq_t       [  NumCores-1:0]                   seq_q;
  seq_t       [  NumCores-1:0]                   first_valid_q;
  logic       [  NumCores-1:0]                   failed_q;
  past_rec_t  [  NumCores-1:0]                   past0_q;
  past_rec_t  [  NumCores-1:0]                   past1_q;
  logic       [  NumCores-1:0]                   past0_valid_q;
  logic       [  NumCores-1:0]                   past1_valid_q;

  // Record selector
  core_sel_t                                     rr_ptr_q;
  logic       [  NumCores-1:0]                   at_last;
  logic       [  NumCores-1:0]                   closing;
  logic       [  NumCores-1:0]                   can_take;
  logic       [  NumCores-1:0]                   take_req;
  logic       [  NumCores-1:0]                   grant;
  logic       [  NumCores-1:0][             1:0] grant_lane;
  core_sel_t                                     rr_ptr_next;
  logic                                          rr_advance;

  // Close buffer and drain
  logic                                          write_ready;
  logic                                          close_room;
  logic       [  UpdLanes-1:0]                   lane_close;
  close_t     [  UpdLanes-1:0]                   lane_line;
  logic       [  NumCores-1:0]                   drain_want;
  logic                                          drain_close;
  core_sel_t                                     drain_close_core;
  close_t     [CloseDepth-1:0]                   close_q;
  logic       [CloseDepth-1:0]                   close_valid_q;
  logic       [ ClosePtrW-1:0]                   close_head_q;
  logic       [ ClosePtrW-1:0]                   close_tail_q;
  logic       [ CloseCntW-1:0]                   close_count_q;
  logic       [ CloseCntW-1:0]                   close_pushes;
  logic                                          close_pop;
  logic       [  NumCores-1:0]                   close_core_busy;
  logic       [  NumCores-1:0]                   core_queued;
  logic       [  NumCores-1:0]                   drain_done_q;

  // Update candidates
  upd_cand_t  [  UpdLanes-1:0]                   upd_d;
  upd_cand_t  [  UpdLanes-1:0]                   upd_q;

  // Write queue and read path links
  logic                                          wr_err_valid;
  core_id_t                                      wr_err_core;
  core_id_t                                      lookup_core;
  seq_t                                          lookup_seq;
  logic                                          lookup_hit;
  entry_t                                        lookup_entry;
  logic                                          queue_read_valid;
  entry_t                                        queue_read_entry;
  logic                                          queue_read_grant;
  line_data_t                                    queue_read_data;
  logic       [QueueLines-1:0]                   pinned;

  // Flush and the cores above the build's count do not reach this unit
  logic                                          unused_maint;
  assign unused_maint = ^{maint_i.flush_start, maint_i.flush, maint_i.flush_use_asid,
                          maint_i.flush_use_vmid, maint_i.flush_asid, maint_i.flush_vmid,
                          maint_i.drain, maint_i.ring_reset};

  // ==========================================================================
  // Record selector
  // ==========================================================================

  // A line closing with slot 11 goes to the close buffer, which takes up
  // to four lines per cycle and drains one per cycle into the queue RAM, so
  // cores that fill their lines together never stall.
  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      at_last[c]  = (open_count_q[c] == LastSlot);
      can_take[c] = !at_last[c] || close_room;
      take_req[c] = rec_valid_i[c] && can_take[c] && !maint_i.inv_all;
    end
  end

  assign close_room = (32'(close_count_q) + UpdLanes <= CloseDepth);

  // First four requesters from the pointer
  always_comb begin
    logic      [RankWidth-1:0] rank;
    core_sel_t                 index;
    core_sel_t                 last_pos;
    grant      = '0;
    grant_lane = '0;
    rank       = '0;
    last_pos   = '0;
    rr_advance = 1'b0;
    for (int unsigned i = 0; i < NumCores; i++) begin
      index = rr_ptr_q + core_sel_t'(i);
      if (take_req[index] && (rank < RankWidth'(UpdLanes))) begin
        grant[index]      = 1'b1;
        grant_lane[index] = rank[1:0];
        last_pos          = core_sel_t'(i);
        rr_advance        = 1'b1;
      end
      rank = rank + RankWidth'(take_req[index]);
    end
    rr_ptr_next = rr_ptr_q + last_pos + 1'b1;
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
  // Close selection
  // ==========================================================================

  assign closing     = grant & at_last;

  // Drain closes a partial line once the core's record FIFO is empty
  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      drain_want[c] = maint_i.drain[c] && rec_idle_i[c] && (open_count_q[c] != '0);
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
    drain_close = drain_close && (closing == '0) && close_room && !maint_i.inv_all;
  end

  // Closing lines by lane, a drain close uses lane 0. Granted cores hold
  // distinct lanes, so each lane is an AND-OR select over the cores rather
  // than a chain of indexed writes, which would unroll into a mux per core.
  close_t [NumCores-1:0]               core_line;
  logic   [UpdLanes-1:0][NumCores-1:0] lane_pick;
  close_t                              drain_line;

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      core_line[c].core     = core_id_t'(c);
      core_line[c].seq      = seq_q[c];
      core_line[c].line.tag = seq_q[c][TagWidth-1:0];
      for (int unsigned k = 0; k < SlotsPerLine - 1; k++) begin
        core_line[c].line.slot[k] = open_slot_q[c][k];
      end
      core_line[c].line.slot[SlotsPerLine-1] = rec_i[c].addr;
      for (int unsigned l = 0; l < UpdLanes; l++) begin
        lane_pick[l][c] = closing[c] && (grant_lane[c] == 2'(l));
      end
    end
  end

  always_comb begin
    drain_line          = '0;
    drain_line.core     = core_id_t'(drain_close_core);
    drain_line.seq      = seq_q[drain_close_core];
    drain_line.line.tag = seq_q[drain_close_core][TagWidth-1:0];
    for (int unsigned k = 0; k < SlotsPerLine; k++) begin
      drain_line.line.slot[k] = (slot_t'(k) < open_count_q[drain_close_core]) ?
                                open_slot_q[drain_close_core][k] : EmptySlot;
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < UpdLanes; l++) begin
      lane_close[l] = (lane_pick[l] != '0);
      lane_line[l]  = '0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        lane_line[l] = lane_line[l] | (lane_pick[l][c] ? core_line[c] : '0);
      end
    end
    if (drain_close) begin
      lane_close[0] = 1'b1;
      lane_line[0]  = drain_line;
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
        end else if (grant[c]) begin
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
  // Close buffer
  // ==========================================================================

  always_comb begin
    close_pushes = '0;
    for (int unsigned l = 0; l < UpdLanes; l++) begin
      close_pushes = close_pushes + CloseCntW'(lane_close[l]);
    end
  end

  assign close_pop = close_valid_q[close_head_q] && write_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_valid_q <= '0;
      close_head_q  <= '0;
      close_tail_q  <= '0;
      close_count_q <= '0;
    end else begin
      logic [ClosePtrW-1:0] slot;
      slot = close_tail_q;
      for (int unsigned l = 0; l < UpdLanes; l++) begin
        if (lane_close[l]) begin
          close_valid_q[slot] <= 1'b1;
          slot = slot + 1'b1;
        end
      end
      if (close_pop) begin
        close_valid_q[close_head_q] <= 1'b0;
        close_head_q                <= close_head_q + 1'b1;
      end
      close_tail_q  <= close_tail_q + ClosePtrW'(close_pushes);
      close_count_q <= close_count_q + close_pushes - CloseCntW'(close_pop);
    end
  end

  // Lanes fill consecutive entries from the tail, each entry from one lane
  logic   [  UpdLanes-1:0][ClosePtrW-1:0] lane_slot;
  logic   [CloseDepth-1:0]                entry_write;
  close_t [CloseDepth-1:0]                entry_line;

  always_comb begin
    logic [ClosePtrW-1:0] slot;
    slot = close_tail_q;
    for (int unsigned l = 0; l < UpdLanes; l++) begin
      lane_slot[l] = slot;
      slot         = slot + ClosePtrW'(lane_close[l]);
    end
    for (int unsigned i = 0; i < CloseDepth; i++) begin
      entry_write[i] = 1'b0;
      entry_line[i]  = '0;
      for (int unsigned l = 0; l < UpdLanes; l++) begin
        if (lane_close[l] && (lane_slot[l] == ClosePtrW'(i))) begin
          entry_write[i] = 1'b1;
          entry_line[i]  = entry_line[i] | lane_line[l];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < CloseDepth; i++) begin
      if (entry_write[i]) begin
        close_q[i] <= entry_line[i];
      end
    end
  end

  always_comb begin
    close_core_busy = '0;
    for (int unsigned i = 0; i < CloseDepth; i++) begin
      if (close_valid_q[i] && (32'(close_q[i].core) < NumCores)) begin
        close_core_busy[core_sel_t'(close_q[i].core)] = 1'b1;
      end
    end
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
      core_upd[c].succ0 = past0_q[c].addr;
      core_upd[c].succ1 = rec_i[c].addr;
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

  // Last two records of every core
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past0_valid_q <= '0;
      past1_valid_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (maint_i.inv_all || (drain_close && (drain_close_core == core_sel_t'(c)))) begin
          past0_valid_q[c] <= 1'b0;
          past1_valid_q[c] <= 1'b0;
        end else if (grant[c]) begin
          past0_valid_q[c] <= 1'b1;
          past1_valid_q[c] <= past0_valid_q[c];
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
                        && !close_core_busy[c]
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
    .write_valid_i (close_pop),
    .write_core_i  (close_q[close_head_q].core),
    .write_seq_i   (close_q[close_head_q].seq),
    .write_line_i  (close_q[close_head_q].line),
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

  core_id_t   [CloseDepth-1:0] close_core_arr;
  seq_t       [CloseDepth-1:0] close_seq_arr;
  hist_line_t [CloseDepth-1:0] close_line_arr;

  always_comb begin
    for (int unsigned i = 0; i < CloseDepth; i++) begin
      close_core_arr[i] = close_q[i].core;
      close_seq_arr[i]  = close_q[i].seq;
      close_line_arr[i] = close_q[i].line;
    end
  end

  dpf_hwc_rd #(
    .Cfg       (Cfg),
    .CloseDepth(CloseDepth)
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
    .close_valid_i   (close_valid_q),
    .close_core_i    (close_core_arr),
    .close_seq_i     (close_seq_arr),
    .close_line_i    (close_line_arr),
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
    .rdata_i         (rdata_i)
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
  a_close_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(close_count_q) + 32'(close_pushes) <= CloseDepth)
  else $error("dpf_hwc: close buffer overflow");
  a_close_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(close_count_q) == 32'($countones(close_valid_q)))
  else $error("dpf_hwc: close buffer count out of step");
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_count_q[rr_ptr_q] <= LastSlot)
  else $error("dpf_hwc: open line count out of range");
  a_drain_done_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (drain_done_q & ~$past(maint_i.drain[NumCores-1:0])) == '0)
  else $error("dpf_hwc: drain done without drain");
  a_update_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (upd_q[0].valid || upd_q[1].valid || upd_q[2].valid || upd_q[3].valid)
      |-> $past(rr_advance))
  else $error("dpf_hwc: update candidate without a placed record");
`endif

  // verilog_format: on
endmodule
