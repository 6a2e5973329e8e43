// ============================================================================
// dpf_str.sv : Stream engine
// ============================================================================

module dpf_str
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg = DefaultCfg
) (
  input  logic                                                       clk_i,
  input  logic                                                       rst_ni,
  input  csr_cfg_t                                                   cfg_i,
  input  maint_t                                                     maint_i,
  input  logic            [    Cfg.NumCores-1:0]                     pf_active_i,
  input  lookahead_t      [    Cfg.NumCores-1:0]                     lookahead_i,
  input  pbuf_lookup_t    [    Cfg.NumCores-1:0]                     lookup_i,
  output trig_req_t       [    Cfg.NumCores-1:0]                     trig_o,
  input  trig_rsp_t       [       TrigLanes-1:0]                     trig_rsp_i,
  input  stream_start_t                                              start_i,
  output head_cand_t      [       TrigLanes-1:0]                     head_o,
  output pf_cand_t        [    Cfg.NumCores-1:0]                     cand_o,
  input  logic            [    Cfg.NumCores-1:0]                     cand_ready_i,
  input  logic            [    Cfg.NumCores-1:0]                     cand_turn_i,
  input  pf_event_t       [    Cfg.NumCores-1:0]                     cand_drop_i,
  input  pf_event_t       [       TrigLanes-1:0]                     head_drop_i,
  input  pf_event_t       [    Cfg.NumCores-1:0][PbufEventLanes-1:0] pbuf_event_i,
  input  pbuf_alloc_t     [    Cfg.NumCores-1:0][   NumLlcPorts-1:0] pbuf_alloc_i,
  output stream_realloc_t [StreamAllocLanes-1:0]                     realloc_o,
  output logic            [  Cfg.NumStreams-1:0]                     kill_o,
  output hist_req_t                                                  hist_req_o,
  input  logic                                                       hist_req_ready_i,
  input  hist_rsp_t                                                  hist_rsp_i,
  output logic            [    Cfg.NumCores-1:0]                     ring_busy_o,
  output str_cnt_t        [    Cfg.NumCores-1:0]                     cnt_o
);

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned NumStreams = Cfg.NumStreams;
  localparam int unsigned Spc = NumStreams / NumCores;
  localparam int unsigned QueueDepth = Cfg.StreamQueueDepth;
  localparam int unsigned QIdxWidth = $clog2(QueueDepth);
  localparam int unsigned QCntWidth = $clog2(QueueDepth + 1);
  localparam int unsigned LineSlots = QueueDepth / SlotsPerLine;
  localparam int unsigned OutWidth = $clog2(LineSlots + 1);
  localparam int unsigned IssueWidth = 5;
  localparam int unsigned HeldWidth = 6;
  localparam int unsigned PopWidth = 3;
  localparam int unsigned RelWidth = 4;
  localparam int unsigned PushWidth = 4;
  localparam int unsigned OfferSlots = 1;
  localparam int unsigned LocalWidth = (Spc > 1) ? $clog2(Spc) : 1;
  localparam int unsigned Lanes = StreamAllocLanes;
  localparam int unsigned StartLane = TrigLanes;
  localparam int unsigned SkipWidth = 2;
  localparam int unsigned StreamSelWidth = $clog2(NumStreams);
  localparam int unsigned LookupWidth = $clog2(StreamLookups);

  // ==========================================================================
  // Context state
  // ==========================================================================

  logic       [NumStreams-1:0]                                active;
  gen_t       [NumStreams-1:0]                                gen;
  asid_t      [NumStreams-1:0]                                asid;
  vmid_t      [NumStreams-1:0]                                vmid;
  core_id_t   [NumStreams-1:0]                                ring;
  seq_t       [NumStreams-1:0]                                seq;
  slot_t      [NumStreams-1:0]                                slot;
  logic       [NumStreams-1:0][       QIdxWidth-1:0]          tail;
  logic       [NumStreams-1:0][       QCntWidth-1:0]          qcount;
  line_addr_t [NumStreams-1:0][StreamQueueMatch-1:0]          front;
  logic       [NumStreams-1:0][       HeldWidth-1:0]          held;
  hist_slot_t [NumStreams-1:0]                                line_head;
  logic       [NumStreams-1:0][        OutWidth-1:0]          lines_out;
  logic       [NumStreams-1:0][       LineSlots-1:0]          line_filled;
  logic       [NumStreams-1:0]                                reading;
  logic       [NumStreams-1:0]                                kill;
  logic       [NumStreams-1:0]                                maint_kill;

  // Per-core control
  logic       [  NumCores-1:0]                                mismatch;
  logic       [  NumCores-1:0]                                trig_held;
  logic       [  NumCores-1:0]                                late;
  logic       [  NumCores-1:0]                                starved;
  logic       [NumStreams-1:0][        PopWidth-1:0]          pop;
  logic       [NumStreams-1:0]                                issue;
  logic       [NumStreams-1:0][        RelWidth-1:0]          release_count;
  logic       [NumStreams-1:0][        RelWidth-1:0]          confirm;
  logic       [NumStreams-1:0][        RelWidth-1:0]          refund;
  logic       [NumStreams-1:0]                                advance;
  logic       [NumStreams-1:0][      IssueWidth-1:0]          ahead;
  logic       [NumStreams-1:0][      IssueWidth-1:0]          depth;
  logic       [NumStreams-1:0][      OfferSlots-1:0]          exempt;
  logic       [  NumCores-1:0][           Lanes-1:0]          pick_valid;
  logic       [  NumCores-1:0][           Lanes-1:0][Spc-1:0] pick;

  // Start state and kept addresses
  logic       [NumStreams-1:0]                                choose;
  logic       [NumStreams-1:0]                                match;
  logic       [NumStreams-1:0]                                hist_hit;
  logic       [NumStreams-1:0]                                dup_kill;
  logic       [NumStreams-1:0][  StreamRetained-1:0]          retain_clear;
  logic       [NumStreams-1:0]                                skip_set;
  logic       [NumStreams-1:0][       SkipWidth-1:0]          skip_value;
  logic       [  NumCores-1:0][       SkipWidth-1:0]          skip_distance;
  line_addr_t [NumStreams-1:0][  StreamRetained-1:0]          retained;
  logic       [NumStreams-1:0][  StreamRetained-1:0]          retained_valid;
  logic       [NumStreams-1:0][  StreamRetained-1:0]          retained_hist;
  logic       [NumStreams-1:0][  StreamRetained-1:0]          retained_wait;
  logic       [NumStreams-1:0]                                wait_lost;
  logic       [NumStreams-1:0][  StreamRetained-1:0]          retained_done;
  logic       [NumStreams-1:0]                                keep_room;
  logic       [NumStreams-1:0]                                resolve_drop;
  logic       [NumStreams-1:0]                                resolve;
  logic       [NumStreams-1:0][StreamQueueMatch-1:0]          front_hist;
  logic       [NumStreams-1:0][       SkipWidth-1:0]          skip;
  logic       [NumStreams-1:0]                                confirmed;
  logic       [NumStreams-1:0]                                catching;
  logic       [NumStreams-1:0]                                first_out;

  // ==========================================================================
  // Maintenance
  // ==========================================================================

  logic       [  MaxCores-1:0]                                drain_q;
  logic       [  MaxCores-1:0]                                drain_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= '0;
    end else begin
      drain_q <= maint_i.drain;
    end
  end

  assign drain_start = maint_i.drain & ~drain_q;

  logic  flush_use_asid;
  logic  flush_use_vmid;
  asid_t flush_asid;
  vmid_t flush_vmid;

  assign flush_use_asid = maint_i.flush_use_asid;
  assign flush_use_vmid = maint_i.flush_use_vmid;
  assign flush_asid     = maint_i.flush_asid;
  assign flush_vmid     = maint_i.flush_vmid;

  function automatic logic flush_match(asid_t a, vmid_t v);
    return (!flush_use_asid || (a == flush_asid)) && (!flush_use_vmid || (v == flush_vmid));
  endfunction

  // Only the kill threshold is used here
  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.enable, cfg_i.mode, cfg_i.pf_enable, cfg_i.ring_base,
                        cfg_i.ring_log2, cfg_i.table_base, cfg_i.table_log2,
                        cfg_i.pin_lookahead, cfg_i.lookahead, cfg_i.pin_sample,
                        cfg_i.sample_exp, cfg_i.used_hi_shift, cfg_i.used_lo_shift,
                        cfg_i.late_hi_shift, maint_i.ring_reset};

  for (genvar s = 0; s < NumStreams; s++) begin : g_maint
    localparam int unsigned C = s / Spc;

    logic flushed;

    assign flushed = maint_i.flush_start && flush_match(asid[s], vmid[s]);
    assign maint_kill[s] = maint_i.inv_all || flushed || drain_start[C] || drain_start[ring[s]] ||
                           !pf_active_i[C];
  end

  // ==========================================================================
  // Allocation lanes
  // ==========================================================================

  logic       [     Lanes-1:0]                 lane_valid;
  core_id_t   [     Lanes-1:0]                 lane_core;
  idx_entry_t [     Lanes-1:0]                 lane_entry;
  logic       [     Lanes-1:0]                 lane_want;
  logic       [     Lanes-1:0]                 lane_pf_active;
  logic       [     Lanes-1:0]                 lane_alloc;
  logic       [     Lanes-1:0][LocalWidth-1:0] lane_local;
  stream_id_t [     Lanes-1:0]                 lane_stream;
  gen_t       [     Lanes-1:0]                 lane_gen;
  logic       [     Lanes-1:0]                 lane_head;
  logic       [     Lanes-1:0][IssueWidth-1:0] lane_issued;
  logic       [NumStreams-1:0]                 alloc;
  logic       [NumStreams-1:0]                 alloc_start;
  idx_entry_t [NumStreams-1:0]                 alloc_entry;
  logic       [NumStreams-1:0][IssueWidth-1:0] alloc_issued;

  for (genvar l = 0; l < TrigLanes; l++) begin : g_trig_lane
    assign lane_valid[l] = trig_rsp_i[l].valid && trig_rsp_i[l].hit;
    assign lane_core[l]  = trig_rsp_i[l].core;
    assign lane_entry[l] = trig_rsp_i[l].entry;
  end

  assign lane_valid[StartLane] = start_i.valid;
  assign lane_core[StartLane]  = start_i.core;
  assign lane_entry[StartLane] = start_i.entry;

  // Local index and generation of each core's pick, from registered state.
  // The pick is one-hot, so the fields are ORed rather than prioritized.
  logic [NumCores-1:0]                 pick_any;
  logic [NumCores-1:0][LocalWidth-1:0] pick_local;
  gen_t [NumCores-1:0]                 pick_gen;
  logic [NumCores-1:0]                 pick_found;
  logic [NumCores-1:0][       Spc-1:0] pick_first;

  for (genvar c = 0; c < NumCores; c++) begin : g_pick
    assign pick_any[c] = pick_valid[c][0];

    dpf_first_set #(
      .Width (Spc),
      .OneHot(1'b1)
    ) u_local (
      .bits_i (pick[c][0]),
      .found_o(pick_found[c]),
      .first_o(pick_first[c]),
      .index_o(pick_local[c])
    );

    for (genvar b = 0; b < $bits(gen_t); b++) begin : g_gen_bit
      logic [Spc-1:0] with_bit;

      for (genvar i = 0; i < Spc; i++) begin : g_ctx
        assign with_bit[i] = pick[c][0][i] && gen[c*Spc+i][b];
      end
      assign pick_gen[c][b] = |with_bit;
    end
  end

  // Unused tree outputs
  logic unused_pick;

  assign unused_pick = ^{pick_found, pick_first};

  logic [Lanes-1:0][  NumCores-1:0] lane_core_sel;
  logic [Lanes-1:0]                 lane_first;
  logic [Lanes-1:0][NumStreams-1:0] lane_target;
  logic [Lanes-1:0]                 lane_refused;

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    logic     flushed;
    logic     blocked;
    core_id_t ring_core;

    for (genvar c = 0; c < NumCores; c++) begin : g_core_sel
      assign lane_core_sel[l][c] = (32'(lane_core[l]) == c);
    end

    assign ring_core = lane_entry[l].ptr.core;
    assign flushed = (maint_i.flush || maint_i.flush_start) && flush_match(
        lane_entry[l].asid, lane_entry[l].vmid
    );
    assign blocked   = maint_i.inv_all || flushed || drain_start[lane_core[l]] ||
                       drain_start[ring_core];
    assign lane_pf_active[l] = |(pf_active_i & lane_core_sel[l]);
    assign lane_want[l] = lane_valid[l] && !blocked && lane_pf_active[l];

    // An earlier lane of the same core takes the core's one allocation
    always_comb begin
      lane_first[l] = 1'b1;
      for (int m = 0; m < l; m++) begin
        if (lane_want[m] && (lane_core[m] == lane_core[l])) begin
          lane_first[l] = 1'b0;
        end
      end
    end

    assign lane_alloc[l] = lane_want[l] && lane_first[l] && |(lane_core_sel[l] & pick_any);

    // A blocked index hit is refused, so that INDEX_HITS is matched by
    // STARTED and REFUSED. A blocked start is dropped without a count.
    if (l < StartLane) begin : g_hit_refused
      assign lane_refused[l] = lane_valid[l] && !lane_alloc[l];
    end else begin : g_start_refused
      assign lane_refused[l] = lane_want[l] && !lane_alloc[l];
    end
    assign lane_local[l] = pick_local[lane_core[l]];
    assign lane_gen[l]   = pick_gen[lane_core[l]] + 1'b1;

    for (genvar t = 0; t < NumStreams; t++) begin : g_target
      localparam int unsigned C = t / Spc;
      localparam int unsigned I = t % Spc;

      assign lane_target[l][t] = lane_alloc[l] && lane_core_sel[l][C] && pick[C][0][I];
    end

    assign lane_stream[l] = StreamIdWidth'(32'(lane_core[l]) * Spc) + StreamIdWidth'(lane_local[l]);
    assign lane_head[l] = lane_alloc[l] && (l < StartLane) && (lane_entry[l].succ_count != '0);

    // The arbiter drops a head no earlier than the cycle after its allocation
    assign lane_issued[l] = lane_head[l] ? IssueWidth'(1) : '0;

    assign realloc_o[l].valid = lane_alloc[l];
    assign realloc_o[l].stream = lane_alloc[l] ? lane_stream[l] : '0;
  end

  // A start has no head, so its generation goes only to the context
  logic unused_start_gen;

  assign unused_start_gen = ^lane_gen[StartLane];

  for (genvar l = 0; l < TrigLanes; l++) begin : g_head
    assign head_o[l].valid  = trig_rsp_i[l].valid;
    assign head_o[l].issue  = lane_head[l];
    assign head_o[l].core   = trig_rsp_i[l].core;
    assign head_o[l].port   = trig_rsp_i[l].port;
    assign head_o[l].addr   = trig_rsp_i[l].entry.succ0;
    assign head_o[l].stream = lane_alloc[l] ? lane_stream[l] : '0;
    assign head_o[l].gen    = lane_alloc[l] ? lane_gen[l] : '0;
  end

  // Steer each allocation to its context, at most one lane per context
  for (genvar s = 0; s < NumStreams; s++) begin : g_alloc
    always_comb begin
      alloc[s]        = 1'b0;
      alloc_start[s]  = lane_target[StartLane][s];
      alloc_entry[s]  = '0;
      alloc_issued[s] = '0;
      for (int l = 0; l < Lanes; l++) begin
        if (lane_target[l][s]) begin
          alloc[s]        = 1'b1;
          alloc_entry[s]  = alloc_entry[s] | lane_entry[l];
          alloc_issued[s] = alloc_issued[s] | lane_issued[l];
        end
      end
    end
  end

  // ==========================================================================
  // History responses
  // ==========================================================================

  hist_rsp_t                     rsp_q;
  stream_id_t                    rsp_stream;
  logic                          rsp_active;
  gen_t                          rsp_gen;
  seq_t                          rsp_seq;
  slot_t                         rsp_first;
  hist_slot_t                    rsp_line_head;
  logic       [    OutWidth-1:0] rsp_lines_out;
  logic       [   LineSlots-1:0] rsp_filled;
  logic       [   QIdxWidth-1:0] rsp_tail;
  logic       [    OutWidth-1:0] rsp_dist;
  seq_t       [   LineSlots-1:0] rsp_seq_back;
  logic                          rsp_match;
  logic                          rsp_tag_bad;
  logic                          rsp_bad;
  logic                          rsp_unwritten;
  slot_t                         rsp_start;
  logic                          rsp_complete;
  logic       [     SlotWidth:0] rsp_limit;
  logic       [     SlotWidth:0] rsp_stop;
  logic                          rsp_end;
  logic                          rsp_mark;
  slot_t                         rsp_next_slot;
  logic       [   PushWidth-1:0] rsp_push_count;
  logic       [   QIdxWidth-1:0] rsp_base;
  line_addr_t [SlotsPerLine-1:0] rsp_rotated;
  logic       [  QueueDepth-1:0] rsp_push_mask;
  line_addr_t [  QueueDepth-1:0] rsp_push_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.valid <= hist_rsp_i.valid;
      if (hist_rsp_i.valid) begin
        rsp_q <= hist_rsp_i;
      end
    end
  end

  assign rsp_stream = rsp_q.stream;

  // Context of the response, selected by index. A stream number beyond the
  // build is caught by a_rsp_stream.
  logic [StreamSelWidth-1:0] rsp_index;

  assign rsp_index     = rsp_stream[StreamSelWidth-1:0];
  assign rsp_active    = active[rsp_index];
  assign rsp_gen       = gen[rsp_index];
  assign rsp_seq       = seq[rsp_index];
  assign rsp_first     = slot[rsp_index];
  assign rsp_line_head = line_head[rsp_index];
  assign rsp_lines_out = lines_out[rsp_index];
  assign rsp_filled    = line_filled[rsp_index];
  assign rsp_tail      = tail[rsp_index];

  // The line k places behind the oldest one waited for has seq + k. The
  // candidates are formed from the flop, beside the context multiplexer.
  always_comb begin
    logic [HistSlotWidth:0] back;
    back = {1'b0, rsp_q.slot} - {1'b0, rsp_line_head};
    if (back[HistSlotWidth]) begin
      back = back + (HistSlotWidth + 1)'(LineSlots);
    end
    rsp_dist = OutWidth'(back);
    for (int k = 0; k < LineSlots; k++) begin
      rsp_seq_back[k] = rsp_q.seq - seq_t'(k);
    end
  end

  // Accepted only with stream, generation, slot and seq all as waited for
  assign rsp_match = rsp_q.valid && rsp_active && (rsp_gen == rsp_q.gen) &&
                     (rsp_dist < rsp_lines_out) && !rsp_filled[rsp_q.slot] &&
                     (rsp_seq_back[rsp_dist] == rsp_seq);

  assign rsp_tag_bad = rsp_q.from_mem && (rsp_q.line.tag != rsp_q.seq[TagWidth-1:0]);
  assign rsp_unwritten = (rsp_q.status == HistUnwritten);
  assign rsp_bad       = (rsp_q.status == HistStale) || (rsp_q.status == HistError) ||
                         ((rsp_q.status == HistOk) && rsp_tag_bad);
  assign rsp_start = (rsp_dist == '0) ? rsp_first : '0;
  assign rsp_complete = (rsp_q.status == HistOk) && (rsp_q.filled >= 4'(SlotsPerLine));
  assign rsp_limit     = rsp_complete ? 5'(SlotsPerLine) :
                         (rsp_q.status == HistOk) ? {1'b0, rsp_q.filled} : '0;

  // Stop at the fill limit or the first empty slot or mark from the start
  // slot
  logic [SlotsPerLine-1:0] slot_marked;
  logic [SlotsPerLine-1:0] stop_at;
  logic                    stop_found;
  logic [SlotsPerLine-1:0] stop_first;
  logic [   SlotWidth-1:0] stop_slot;

  for (genvar k = 0; k < SlotsPerLine; k++) begin : g_stop
    assign slot_marked[k] = (rsp_q.line.slot[k] == MarkSlot);
    assign stop_at[k]     = ((rsp_q.line.slot[k] == EmptySlot) || slot_marked[k]) &&
                            (k >= 32'(rsp_start)) && (k < 32'(rsp_limit));
  end

  dpf_first_set #(
    .Width(SlotsPerLine)
  ) u_stop (
    .bits_i (stop_at),
    .found_o(stop_found),
    .first_o(stop_first),
    .index_o(stop_slot)
  );

  assign rsp_mark = |(stop_first & slot_marked);
  assign rsp_stop = {1'b0, stop_slot} | (stop_found ? '0 : rsp_limit);

  // A mark in a partial line ends the walk only in the oldest line waited
  // for, because a later partial line is dropped and read again
  assign rsp_end = (rsp_complete && (rsp_stop < 5'(SlotsPerLine))) || (rsp_mark && (rsp_dist == '0));
  assign rsp_push_count = (rsp_stop > {1'b0, rsp_start}) ? PushWidth'(rsp_stop - {1'b0, rsp_start}) : '0;
  assign rsp_next_slot = (rsp_stop > {1'b0, rsp_start}) ? SlotWidth'(rsp_stop) : rsp_start;

  // A line's share of the queue follows those of the older lines waited for
  always_comb begin
    logic [QIdxWidth+1:0] base;
    base = {2'b0, rsp_tail};
    if (rsp_dist != '0) begin
      base = base + (QIdxWidth + 2)'(SlotsPerLine) * (QIdxWidth + 2)'(rsp_dist) -
             (QIdxWidth + 2)'(rsp_first);
    end
    if (base >= (QIdxWidth + 2)'(QueueDepth)) begin
      base = base - (QIdxWidth + 2)'(QueueDepth);
    end
    rsp_base = QIdxWidth'(base);
  end

  // Align the line to the start slot, then to the line's share of the queue
  always_comb begin
    for (int k = 0; k < SlotsPerLine; k++) begin
      rsp_rotated[k] = '0;
      for (int j = 0; j < SlotsPerLine; j++) begin
        if (32'(rsp_start) + k == j) begin
          rsp_rotated[k] = rsp_q.line.slot[j];
        end
      end
    end
  end

  for (genvar i = 0; i < QueueDepth; i++) begin : g_push
    logic [QIdxWidth:0] offset;

    always_comb begin
      offset = (QIdxWidth + 1)'(i) - {1'b0, rsp_base};
      if (offset[QIdxWidth]) begin
        offset = offset + (QIdxWidth + 1)'(QueueDepth);
      end
    end

    assign rsp_push_mask[i] = (32'(offset) < 32'(rsp_push_count));

    always_comb begin
      rsp_push_data[i] = '0;
      for (int k = 0; k < SlotsPerLine; k++) begin
        if (32'(offset) == k) begin
          rsp_push_data[i] = rsp_rotated[k];
        end
      end
    end
  end

  // ==========================================================================
  // Catch-up compare
  // ==========================================================================

  // Last lookups of every core, newest first
  line_addr_t [NumCores-1:0][StreamLookups-1:0] lookups_q;
  logic       [NumCores-1:0][StreamLookups-1:0] lookups_valid_q;

  for (genvar c = 0; c < NumCores; c++) begin : g_lookups
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lookups_valid_q[c] <= '0;
      end else if (lookup_i[c].valid) begin
        lookups_valid_q[c] <= {lookups_valid_q[c][StreamLookups-2:0], 1'b1};
      end
    end

    always_ff @(posedge clk_i) begin
      if (lookup_i[c].valid) begin
        lookups_q[c] <= {lookups_q[c][StreamLookups-2:0], lookup_i[c].addr};
      end
    end
  end

  // The answering stream's core lookups are taken beside the answer, and
  // compared with it in the next cycle
  line_addr_t [StreamLookups-1:0] rsp_lookups_q;
  logic       [StreamLookups-1:0] rsp_lookups_valid_q;
  core_id_t                       rsp_core_in;

  assign rsp_core_in = core_id_t'(32'(hist_rsp_i.stream) / Spc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_lookups_valid_q <= '0;
    end else if (hist_rsp_i.valid) begin
      rsp_lookups_valid_q <= lookups_valid_q[rsp_core_in];
    end
  end

  always_ff @(posedge clk_i) begin
    if (hist_rsp_i.valid) begin
      rsp_lookups_q <= lookups_q[rsp_core_in];
    end
  end

  // Most recent lookup found among the queued slots, and the last slot
  // holding it
  logic [StreamLookups-1:0][SlotsPerLine-1:0] catch_found;
  logic                                       rsp_catch_hit;
  logic [    PushWidth-1:0]                   rsp_catch_skip;

  for (genvar j = 0; j < StreamLookups; j++) begin : g_catch_lookup
    for (genvar k = 0; k < SlotsPerLine; k++) begin : g_catch_slot
      assign catch_found[j][k] = rsp_lookups_valid_q[j] && (32'(k) >= 32'(rsp_start)) &&
                                 (5'(k) < rsp_stop) && (rsp_q.line.slot[k] == rsp_lookups_q[j]);
    end
  end

  // The lowest lookup index found is the most recent lookup, and its last
  // slot is taken
  logic [StreamLookups-1:0]                   catch_any;
  logic [StreamLookups-1:0][SlotsPerLine-1:0] catch_top;
  logic [StreamLookups-1:0][   SlotWidth-1:0] catch_slot;
  logic [StreamLookups-1:0]                   catch_first;
  logic [  LookupWidth-1:0]                   catch_lookup;
  logic [    SlotWidth-1:0]                   catch_last;

  for (genvar j = 0; j < StreamLookups; j++) begin : g_catch_top
    dpf_first_set #(
      .Width  (SlotsPerLine),
      .FromTop(1'b1)
    ) u_last_slot (
      .bits_i (catch_found[j]),
      .found_o(catch_any[j]),
      .first_o(catch_top[j]),
      .index_o(catch_slot[j])
    );
  end

  dpf_first_set #(
    .Width(StreamLookups)
  ) u_recent (
    .bits_i (catch_any),
    .found_o(rsp_catch_hit),
    .first_o(catch_first),
    .index_o(catch_lookup)
  );

  always_comb begin
    for (int b = 0; b < SlotWidth; b++) begin
      logic [StreamLookups-1:0] with_bit;
      for (int j = 0; j < StreamLookups; j++) begin
        with_bit[j] = catch_slot[j][b];
      end
      catch_last[b] = |(catch_first & with_bit);
    end
  end

  assign rsp_catch_skip = PushWidth'({1'b0, catch_last} - {1'b0, rsp_start} + 1'b1);

  // Unused tree outputs
  logic unused_catch;

  assign unused_catch = ^{catch_top, catch_lookup};

  // ==========================================================================
  // History requests
  // ==========================================================================

  logic       [NumStreams-1:0] hist_want;
  logic       [NumStreams-1:0] hist_first;
  logic       [NumStreams-1:0] hist_pend;
  hist_slot_t [NumStreams-1:0] hist_slot;
  logic       [NumStreams-1:0] hist_grant;
  logic       [NumStreams-1:0] hist_take;
  logic       [NumStreams-1:0] hist_drop;

  dpf_str_hist #(
    .Cfg(Cfg)
  ) u_hist (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .want_i          (hist_want & ~alloc),
    .first_i         (hist_first),
    .pend_i          (hist_pend),
    .ring_i          (ring),
    .seq_i           (seq),
    .lines_out_i     (lines_out),
    .slot_i          (hist_slot),
    .gen_i           (gen),
    .grant_o         (hist_grant),
    .take_o          (hist_take),
    .drop_o          (hist_drop),
    .hist_req_o      (hist_req_o),
    .hist_req_ready_i(hist_req_ready_i),
    .ring_busy_o     (ring_busy_o)
  );

  // ==========================================================================
  // Contexts
  // ==========================================================================

  for (genvar s = 0; s < NumStreams; s++) begin : g_ctx
    localparam int unsigned C = s / Spc;

    logic rsp_here;

    assign rsp_here = rsp_q.valid && (rsp_stream == StreamIdWidth'(s));

    dpf_str_ctx #(
      .Cfg(Cfg)
    ) u_ctx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .kill_threshold_i(cfg_i.kill_threshold),
      .alloc_i         (alloc[s]),
      .alloc_start_i   (alloc_start[s]),
      .alloc_entry_i   (alloc_entry[s]),
      .alloc_issued_i  (alloc_issued[s]),
      .kill_i          (maint_kill[s]),
      .mismatch_i      (mismatch[C]),
      .release_i       (release_count[s]),
      .issue_i         (issue[s]),
      .pop_i           (pop[s]),
      .confirm_i       (confirm[s]),
      .refund_i        (refund[s]),
      .advance_i       (advance[s]),
      .choose_i        (choose[s]),
      .match_i         (match[s]),
      .hist_hit_i      (hist_hit[s]),
      .dup_kill_i      (dup_kill[s]),
      .lookup_i        (lookup_i[C].valid),
      .retain_clear_i  (retain_clear[s]),
      .skip_set_i      (skip_set[s]),
      .skip_value_i    (skip_value[s]),
      .skip_distance_i (skip_distance[C]),
      .resolve_i       (resolve[s]),
      .resolve_drop_i  (resolve_drop[s]),
      .hist_grant_i    (hist_grant[s]),
      .hist_take_i     (hist_take[s]),
      .hist_drop_i     (hist_drop[s]),
      .rsp_here_i      (rsp_here),
      .rsp_slot_i      (rsp_q.slot),
      .rsp_match_i     (rsp_match),
      .rsp_bad_i       (rsp_bad),
      .rsp_unwritten_i (rsp_unwritten),
      .rsp_complete_i  (rsp_complete),
      .rsp_end_i       (rsp_end),
      .rsp_mark_i      (rsp_mark),
      .rsp_dist_i      (rsp_dist),
      .rsp_next_slot_i (rsp_next_slot),
      .rsp_push_count_i(rsp_push_count),
      .rsp_push_mask_i (rsp_push_mask),
      .rsp_push_data_i (rsp_push_data),
      .rsp_catch_hit_i (rsp_catch_hit),
      .rsp_catch_skip_i(rsp_catch_skip),
      .active_o        (active[s]),
      .gen_o           (gen[s]),
      .asid_o          (asid[s]),
      .vmid_o          (vmid[s]),
      .ring_o          (ring[s]),
      .seq_o           (seq[s]),
      .slot_o          (slot[s]),
      .tail_o          (tail[s]),
      .qcount_o        (qcount[s]),
      .front_o         (front[s]),
      .held_o          (held[s]),
      .ahead_o         (ahead[s]),
      .depth_o         (depth[s]),
      .exempt_o        (exempt[s]),
      .line_head_o     (line_head[s]),
      .lines_out_o     (lines_out[s]),
      .line_filled_o   (line_filled[s]),
      .hist_slot_o     (hist_slot[s]),
      .hist_want_o     (hist_want[s]),
      .hist_first_o    (hist_first[s]),
      .hist_pend_o     (hist_pend[s]),
      .reading_o       (reading[s]),
      .kill_o          (kill[s]),
      .retained_o      (retained[s]),
      .retained_valid_o(retained_valid[s]),
      .retained_hist_o (retained_hist[s]),
      .retained_wait_o (retained_wait[s]),
      .retained_done_o (retained_done[s]),
      .keep_room_o     (keep_room[s]),
      .wait_lost_o     (wait_lost[s]),
      .front_hist_o    (front_hist[s]),
      .skip_o          (skip[s]),
      .confirmed_o     (confirmed[s]),
      .catching_o      (catching[s]),
      .first_out_o     (first_out[s])
    );
  end

  // Killed streams, whose candidates the arbiter drops
  assign kill_o = kill;

  // ==========================================================================
  // Per-core trigger and issue
  // ==========================================================================

  for (genvar c = 0; c < NumCores; c++) begin : g_core
    localparam int unsigned Lo = c * Spc;
    localparam int unsigned Hi = c * Spc + Spc - 1;

    dpf_str_core #(
      .Cfg (Cfg),
      .Core(c)
    ) u_core (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .pf_active_i     (pf_active_i[c]),
      .lookahead_i     (lookahead_i[c]),
      .lookup_i        (lookup_i[c]),
      .trig_o          (trig_o[c]),
      .trig_held_o     (trig_held[c]),
      .mismatch_o      (mismatch[c]),
      .late_o          (late[c]),
      .active_i        (active[Hi:Lo]),
      .gen_i           (gen[Hi:Lo]),
      .qcount_i        (qcount[Hi:Lo]),
      .front_i         (front[Hi:Lo]),
      .held_i          (held[Hi:Lo]),
      .reading_i       (reading[Hi:Lo]),
      .alloc_i         (alloc[Hi:Lo]),
      .kill_i          (kill[Hi:Lo]),
      .pop_o           (pop[Hi:Lo]),
      .issue_o         (issue[Hi:Lo]),
      .release_o       (release_count[Hi:Lo]),
      .confirm_o       (confirm[Hi:Lo]),
      .refund_o        (refund[Hi:Lo]),
      .advance_o       (advance[Hi:Lo]),
      .choose_o        (choose[Hi:Lo]),
      .match_o         (match[Hi:Lo]),
      .hist_hit_o      (hist_hit[Hi:Lo]),
      .dup_kill_o      (dup_kill[Hi:Lo]),
      .retain_clear_o  (retain_clear[Hi:Lo]),
      .resolve_o       (resolve[Hi:Lo]),
      .resolve_drop_o  (resolve_drop[Hi:Lo]),
      .skip_set_o      (skip_set[Hi:Lo]),
      .skip_value_o    (skip_value[Hi:Lo]),
      .skip_distance_o (skip_distance[c]),
      .retained_i      (retained[Hi:Lo]),
      .retained_valid_i(retained_valid[Hi:Lo]),
      .retained_hist_i (retained_hist[Hi:Lo]),
      .retained_wait_i (retained_wait[Hi:Lo]),
      .retained_done_i (retained_done[Hi:Lo]),
      .keep_room_i     (keep_room[Hi:Lo]),
      .wait_lost_i     (wait_lost[Hi:Lo]),
      .front_hist_i    (front_hist[Hi:Lo]),
      .skip_i          (skip[Hi:Lo]),
      .confirmed_i     (confirmed[Hi:Lo]),
      .catching_i      (catching[Hi:Lo]),
      .first_out_i     (first_out[Hi:Lo]),
      .ahead_i         (ahead[Hi:Lo]),
      .depth_i         (depth[Hi:Lo]),
      .exempt_i        (exempt[Hi:Lo]),
      .starved_o       (starved[c]),
      .pick_valid_o    (pick_valid[c]),
      .pick_o          (pick[c]),
      .cand_o          (cand_o[c]),
      .cand_ready_i    (cand_ready_i[c]),
      .cand_turn_i     (cand_turn_i[c]),
      .pbuf_event_i    (pbuf_event_i[c]),
      .cand_drop_i     (cand_drop_i[c]),
      .head_drop_i     (head_drop_i),
      .issued_i        (pbuf_alloc_i[c])
    );
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [NumCores-1:0][StrKillCountWidth-1:0] killed_q;
  logic [NumCores-1:0]                        late_q;
  logic [NumCores-1:0]                        starved_q;
  logic [NumCores-1:0][                  1:0] started_q;
  logic [NumCores-1:0][  StrRefusedWidth-1:0] refused_q;

  for (genvar c = 0; c < NumCores; c++) begin : g_cnt
    localparam int unsigned Lo = c * Spc;

    logic [StrKillCountWidth-1:0] killed_now;
    logic [                  1:0] started_now;
    logic [  StrRefusedWidth-1:0] refused_now;

    always_comb begin
      killed_now = '0;
      for (int i = 0; i < Spc; i++) begin
        killed_now = killed_now + StrKillCountWidth'(kill[Lo+i]);
      end
      started_now = '0;
      refused_now = '0;
      for (int l = 0; l < Lanes; l++) begin
        if (lane_alloc[l] && (32'(lane_core[l]) == c)) begin
          started_now = started_now + 1'b1;
        end
        if (lane_refused[l] && (32'(lane_core[l]) == c)) begin
          refused_now = refused_now + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        killed_q[c]  <= '0;
        late_q[c]    <= 1'b0;
        starved_q[c] <= 1'b0;
        started_q[c] <= '0;
        refused_q[c] <= '0;
      end else begin
        killed_q[c]  <= killed_now;
        late_q[c]    <= late[c];
        starved_q[c] <= starved[c];
        started_q[c] <= started_now;
        refused_q[c] <= refused_now;
      end
    end

    // A held miss is a trigger refused at admission. It never meets an
    // admitted trigger of its core, so TRIGGERS stays one bit wide.
    assign cnt_o[c].triggers = trig_o[c].valid || trig_held[c];
    assign cnt_o[c].started  = started_q[c];
    assign cnt_o[c].killed   = killed_q[c];
    assign cnt_o[c].late     = late_q[c];
    assign cnt_o[c].starved  = starved_q[c];
    assign cnt_o[c].refused  = refused_q[c] + StrRefusedWidth'(trig_held[c]);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if ((Spc < 1) || (Spc * NumCores != NumStreams)) begin : g_spc_check
    $error("dpf_str: NumStreams must be a multiple of NumCores");
  end

  // Every lane of one core and a held miss can be refused in one cycle
  if (Lanes + 1 >= 2 ** $bits(cnt_o[0].refused)) begin : g_refused_width
    $error("dpf_str: refused count too narrow for %0d lanes and a held miss", Lanes);
  end

  // verilog_format: off
  a_rsp_stream: assert property (@(posedge clk_i) disable iff (!rst_ni)
    hist_rsp_i.valid |-> 32'(hist_rsp_i.stream) < NumStreams)
    else $error("dpf_str: history response for an unknown stream");
  a_rsp_slot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    hist_rsp_i.valid |-> 32'(hist_rsp_i.slot) < LineSlots)
    else $error("dpf_str: history response for an unknown line slot");
  a_rsp_filled: assert property (@(posedge clk_i) disable iff (!rst_ni)
    hist_rsp_i.valid && (hist_rsp_i.status == HistOk) |-> 32'(hist_rsp_i.filled) <= SlotsPerLine)
    else $error("dpf_str: history response with more than twelve slots");
  a_one_lane_per_ctx: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_alloc[0] && lane_alloc[1] |-> lane_stream[0] != lane_stream[1])
    else $error("dpf_str: two lanes took one context");
  a_start_own_ctx: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lane_alloc[StartLane] |-> (!lane_alloc[0] || (lane_stream[0] != lane_stream[StartLane])) &&
                              (!lane_alloc[1] || (lane_stream[1] != lane_stream[StartLane])))
    else $error("dpf_str: start lane took a context of a trigger lane");

  // The index cache drops a start that meets an index hit of its core
  if (Spc < 2) begin : g_single_context
    for (genvar l = 0; l < TrigLanes; l++) begin : g_start_alone
      a_start_alone: assert property (@(posedge clk_i) disable iff (!rst_ni)
        start_i.valid |-> !(lane_valid[l] && lane_core[l] == start_i.core))
        else $error("dpf_str: start and index hit of one single-context core");
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : g_lane_check
    a_no_flushed_alloc: assert property (@(posedge clk_i) disable iff (!rst_ni)
      maint_i.flush && lane_alloc[l] |-> !flush_match(lane_entry[l].asid, lane_entry[l].vmid))
      else $error("dpf_str: stream of a flushed tag allocated");
    a_head_needs_alloc: assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_head[l] |-> lane_alloc[l] && lane_pf_active[l])
      else $error("dpf_str: head issued without a context");
  end
  // verilog_format: on
`endif

endmodule
