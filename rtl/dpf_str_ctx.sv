// ============================================================================
// dpf_str_ctx.sv : One stream context with its address queue
// ============================================================================

module dpf_str_ctx
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg        = DefaultCfg,
  localparam int unsigned QueueDepth = Cfg.StreamQueueDepth,
  localparam int unsigned LineSlots  = QueueDepth / SlotsPerLine,
  localparam int unsigned QIdxWidth  = $clog2(QueueDepth),
  localparam int unsigned QCntWidth  = $clog2(QueueDepth + 1),
  localparam int unsigned OutWidth   = $clog2(LineSlots + 1),
  localparam int unsigned IssueWidth = 5,
  localparam int unsigned HeldWidth  = 6,
  localparam int unsigned PopWidth   = 3,
  localparam int unsigned RelWidth   = 4,
  localparam int unsigned OfferSlots = 1,
  localparam int unsigned PushWidth  = 4,
  localparam int unsigned SkipWidth  = 2,
  localparam int unsigned LostWidth  = HeldWidth
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic [KillThreshWidth-1:0] kill_threshold_i,

  // Allocation
  input logic                        alloc_i,
  input logic                        alloc_start_i,
  input idx_entry_t                  alloc_entry_i,
  input logic       [IssueWidth-1:0] alloc_issued_i,

  // Control from the core logic
  input logic                kill_i,
  input logic                mismatch_i,
  input logic [RelWidth-1:0] release_i,
  input logic                issue_i,
  input logic [PopWidth-1:0] pop_i,
  input logic [RelWidth-1:0] confirm_i,
  input logic [RelWidth-1:0] refund_i,
  input logic                advance_i,
  input logic                choose_i,
  input logic                match_i,
  input logic                hist_hit_i,
  input logic                dup_kill_i,
  input logic                lookup_i,

  // Matchable addresses that have left the queue
  input logic [StreamRetained-1:0] retain_clear_i,
  input logic                      skip_set_i,
  input logic [     SkipWidth-1:0] skip_value_i,
  input logic [     SkipWidth-1:0] skip_distance_i,
  input logic                      resolve_i,
  input logic                      resolve_drop_i,

  // History requests
  input logic hist_grant_i,
  input logic hist_take_i,
  input logic hist_drop_i,

  // History responses
  input logic                        rsp_here_i,
  input hist_slot_t                  rsp_slot_i,
  input logic                        rsp_match_i,
  input logic                        rsp_bad_i,
  input logic                        rsp_unwritten_i,
  input logic                        rsp_complete_i,
  input logic                        rsp_end_i,
  input logic                        rsp_mark_i,
  input logic       [  OutWidth-1:0] rsp_dist_i,
  input slot_t                       rsp_next_slot_i,
  input logic       [ PushWidth-1:0] rsp_push_count_i,
  input logic       [QueueDepth-1:0] rsp_push_mask_i,
  input line_addr_t [QueueDepth-1:0] rsp_push_data_i,
  input logic                        rsp_catch_hit_i,
  input logic       [ PushWidth-1:0] rsp_catch_skip_i,

  // State
  output logic                              active_o,
  output gen_t                              gen_o,
  output asid_t                             asid_o,
  output vmid_t                             vmid_o,
  output core_id_t                          ring_o,
  output seq_t                              seq_o,
  output slot_t                             slot_o,
  output logic       [       QIdxWidth-1:0] tail_o,
  output logic       [       QCntWidth-1:0] qcount_o,
  output line_addr_t [StreamQueueMatch-1:0] front_o,
  output logic       [       HeldWidth-1:0] held_o,
  output logic       [      IssueWidth-1:0] ahead_o,
  output logic       [      IssueWidth-1:0] depth_o,
  output logic       [      OfferSlots-1:0] exempt_o,
  output hist_slot_t                        line_head_o,
  output logic       [        OutWidth-1:0] lines_out_o,
  output logic       [       LineSlots-1:0] line_filled_o,
  output hist_slot_t                        hist_slot_o,
  output logic                              hist_want_o,
  output logic                              hist_first_o,
  output logic                              hist_pend_o,
  output logic                              reading_o,
  output logic                              kill_o,

  // Start state and addresses kept matchable
  output line_addr_t [  StreamRetained-1:0] retained_o,
  output logic       [  StreamRetained-1:0] retained_valid_o,
  output logic       [  StreamRetained-1:0] retained_hist_o,
  output logic       [  StreamRetained-1:0] retained_wait_o,
  output logic       [  StreamRetained-1:0] retained_done_o,
  output logic                              keep_room_o,
  output logic                              wait_lost_o,
  output logic       [StreamQueueMatch-1:0] front_hist_o,
  output logic       [       SkipWidth-1:0] skip_o,
  output logic                              confirmed_o,
  output logic                              catching_o,
  output logic                              first_out_o
);

  localparam int unsigned DepthStart = 2;
  localparam int unsigned Banks = StreamQueueMatch;
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned BankRows = QueueDepth / Banks;
  localparam int unsigned RowWidth = QIdxWidth - BankWidth;
  localparam int unsigned RoomWidth = QCntWidth + 2;
  localparam int unsigned HoldLimit = 2 + QueueDepth;
  localparam int unsigned LookupWidth = $clog2(HoldLimit + 2);
  localparam int unsigned FirstBound = HistReadBound + HistPathCycles;
  localparam int unsigned FirstWidth = $clog2(FirstBound + 2);
  localparam int unsigned AheadWidth = IssueWidth + 2;

  typedef logic [QIdxWidth-1:0] qidx_t;

  // Queue positions wrap at the depth, which need not be a power of two
  function automatic qidx_t qwrap(logic [QIdxWidth:0] pos);
    return (pos >= (QIdxWidth + 1)'(QueueDepth)) ? qidx_t'(pos - (QIdxWidth + 1)'(QueueDepth)) :
                                                   qidx_t'(pos);
  endfunction

  function automatic hist_slot_t slot_step(hist_slot_t base, logic [OutWidth-1:0] step);
    logic [HistSlotWidth:0] sum;
    sum = {1'b0, base} + (HistSlotWidth + 1)'(step);
    return (sum >= (HistSlotWidth + 1)'(LineSlots)) ?
        hist_slot_t'(sum - (HistSlotWidth + 1)'(LineSlots)) : hist_slot_t'(sum);
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  logic                             active_q;
  gen_t                             gen_q;
  asid_t                            asid_q;
  vmid_t                            vmid_q;
  core_id_t                         ring_q;
  seq_t                             seq_q;
  slot_t                            slot_q;
  logic                             rd_pending_q;
  logic                             rd_wait_q;
  logic                             end_q;
  logic                             mark_q;
  logic       [KillThreshWidth-1:0] mismatch_q;
  logic       [     IssueWidth-1:0] depth_q;
  qidx_t                            head_q;
  logic       [      QCntWidth-1:0] qcount_q;
  line_addr_t [     QueueDepth-1:0] queue_q;

  // Start state
  logic                             confirmed_q;
  logic                             catching_q;
  logic                             compared_q;
  logic                             caught_q;
  logic                             chosen_hist_q;
  logic                             first_out_q;
  hist_slot_t                       first_slot_q;
  logic       [     FirstWidth-1:0] first_age_q;
  logic       [    LookupWidth-1:0] lookups_q;
  logic       [      SkipWidth-1:0] skip_q;
  logic       [      QCntWidth-1:0] succ_left_q;

  // Addresses chosen or skipped, newest first
  line_addr_t [ StreamRetained-1:0] retained_q;
  logic       [ StreamRetained-1:0] retained_valid_q;
  logic       [ StreamRetained-1:0] retained_hist_q;
  logic       [ StreamRetained-1:0] retained_wait_q;
  logic       [ StreamRetained-1:0] retained_done_q;
  logic       [      LostWidth-1:0] wait_lost_q;

  // Line slots, oldest first
  hist_slot_t                       line_head_q;
  logic       [       OutWidth-1:0] lines_out_q;
  logic       [      LineSlots-1:0] filled_q;
  logic       [      LineSlots-1:0] line_end_q;
  logic       [      LineSlots-1:0] line_mark_q;
  logic       [      PushWidth-1:0] line_len_q       [LineSlots];
  logic       [      LineSlots-1:0] busy_q;
  logic       [      LineSlots-1:0] line_catch_q;
  logic       [      PushWidth-1:0] line_skip_q      [LineSlots];
  logic                             pend_q;
  logic                             first_q;

  // Registered choice and take of the core, and their effect on the state
  logic                             exempt_q;
  qidx_t                            exempt_slot_q;
  logic                             flushed_q;
  logic       [      HeldWidth-1:0] held_q;
  logic       [     AheadWidth-1:0] ahead_raw_q;
  logic                             chosen;
  line_addr_t                       chosen_addr;
  logic       [        QIdxWidth:0] head_chosen;
  qidx_t                            head;
  logic       [      QCntWidth-1:0] qcount;
  logic       [      QCntWidth-1:0] succ_left;
  logic                             chosen_hist;
  logic                             exempt;
  line_addr_t [ StreamRetained-1:0] retained;
  logic       [ StreamRetained-1:0] retained_valid;
  logic       [ StreamRetained-1:0] retained_hist;
  logic       [ StreamRetained-1:0] choose_shift;
  logic       [ StreamRetained-1:0] skip_shift;
  logic                             skip_room;
  logic       [      HeldWidth-1:0] held;
  logic       [     AheadWidth-1:0] ahead_sum;
  logic       [     IssueWidth-1:0] ahead;

  logic                             confirmed;
  logic                             mismatch_kill;
  logic       [      SkipWidth-1:0] skip_now;
  logic                             skip_pop;
  logic       [       PopWidth-1:0] pop_total;
  logic                             retain_push;
  logic       [      QCntWidth-1:0] succ_pop;
  logic                             catch_kill;
  logic                             mismatch_full;
  logic                             can_ask;
  logic                             end_kill;
  logic                             killed;
  logic                             finish;
  logic                             kill;
  logic       [  KillThreshWidth:0] mismatch_inc;
  logic                             push;

  // Start of the history walk
  logic       [ SuccCountWidth-1:0] succ_count;
  logic       [        SlotWidth:0] first_slot;
  logic                             first_next_line;
  logic       [      QCntWidth-1:0] init_count;

  // Unused entry fields
  logic                             unused_entry;

  assign unused_entry    = ^{alloc_entry_i.valid, alloc_entry_i.dirty, alloc_entry_i.addr};

  assign succ_count      = (alloc_entry_i.succ_count > 2'd2) ? 2'd2 : alloc_entry_i.succ_count;
  assign first_slot      = {1'b0, alloc_entry_i.ptr.slot} + 5'd1 + 5'(succ_count);
  assign first_next_line = (first_slot >= 5'(SlotsPerLine));

  always_comb begin
    if (alloc_start_i) begin
      init_count = QCntWidth'(succ_count);
    end else begin
      init_count = (succ_count == 2'd2) ? QCntWidth'(1) : '0;
    end
  end

  // ==========================================================================
  // Choice and take of the previous cycle
  // ==========================================================================

  // The core registers its choice and the arbiter's take, so they arrive one
  // cycle late. Everything the core reads is this view, with both applied, so
  // the next choice never repeats an address that has already left.
  assign chosen      = choose_i && !flushed_q;
  assign head_chosen = {1'b0, head_q} + (QIdxWidth + 1)'(chosen);
  assign head        = qwrap(head_chosen);
  assign qcount      = qcount_q - QCntWidth'(chosen);
  assign succ_left   = (chosen && (succ_left_q != '0)) ? succ_left_q - 1'b1 : succ_left_q;
  assign chosen_hist = chosen_hist_q || (chosen && (succ_left_q == '0));
  assign exempt      = exempt_q && !(chosen && (head_chosen > {1'b0, exempt_slot_q}));

  // A new kept address takes the place of the oldest empty slot or requested
  // marker. An address not yet requested is never pushed out, because a miss
  // on it would then match nothing. The slots from the newest up to that
  // place move down by one, as a mask of ones below the place.
  function automatic logic [StreamRetained-1:0] place_mask(logic [StreamRetained-1:0] free);
    logic [StreamRetained-1:0] mask;
    mask = '0;
    for (int j = 0; j < StreamRetained; j++) begin
      if (free[j]) begin
        mask = (StreamRetained'(2) << j) - 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic logic [StreamRetained-1:0] insert_bit(logic [StreamRetained-1:0] bits,
                                                           logic [StreamRetained-1:0] mask,
                                                           logic value);
    return (bits & ~mask) | ((bits << 1) & mask) | StreamRetained'(value);
  endfunction

  function automatic line_addr_t [StreamRetained-1:0] insert_addr(
      line_addr_t [StreamRetained-1:0] addrs, logic [StreamRetained-1:0] mask, line_addr_t value);
    line_addr_t [StreamRetained-1:0] moved;
    moved = addrs;
    for (int j = StreamRetained - 1; j > 0; j--) begin
      if (mask[j]) begin
        moved[j] = addrs[j-1];
      end
    end
    moved[0] = value;
    return moved;
  endfunction

  // Slot whose occupant a mask pushes out
  function automatic logic [StreamRetained-1:0] place_of(logic [StreamRetained-1:0] mask);
    return mask & ~(mask >> 1);
  endfunction

  assign choose_shift = place_mask(~retained_valid_q | retained_done_q);

  always_comb begin
    retained       = retained_q;
    retained_valid = retained_valid_q;
    retained_hist  = retained_hist_q;
    if (chosen) begin
      retained       = insert_addr(retained_q, choose_shift, chosen_addr);
      retained_valid = insert_bit(retained_valid_q, choose_shift, 1'b1);
      retained_hist  = insert_bit(retained_hist_q, choose_shift, succ_left_q == '0);
    end
  end

  // The run-ahead register holds the count before the take and before the
  // clamp at zero, so that the late take gives the count of an early one
  assign held = held_q + HeldWidth'(issue_i);
  assign ahead_sum = ahead_raw_q + AheadWidth'(issue_i);
  assign ahead = ahead_sum[AheadWidth-1] ? '0 : IssueWidth'(ahead_sum);

  // ==========================================================================
  // Kill decision
  // ==========================================================================

  assign confirmed = (confirm_i != '0) || advance_i;
  assign mismatch_inc = {1'b0, mismatch_q} + 1'b1;
  assign mismatch_kill = mismatch_i && !confirmed && !catching_q && (kill_threshold_i != '0) &&
                         (mismatch_inc >= {1'b0, kill_threshold_i});
  assign end_kill = end_q && !mark_q && (qcount == '0);
  assign mismatch_full = (kill_threshold_i != '0) && (mismatch_q >= kill_threshold_i);

  // Catching up: every line compared with the mismatch count at the
  // threshold, the walk passed, or the first line too late
  assign catch_kill = catching_q && ((mismatch_full && compared_q && (lines_out_q == '0) && !can_ask) ||
                                     (32'(lookups_q) > HoldLimit) ||
                                     (first_out_q && (32'(first_age_q) >= FirstBound)));

  assign killed = active_q && !alloc_i && (kill_i || mismatch_kill || end_kill || dup_kill_i ||
                                           catch_kill || (rsp_here_i && rsp_match_i && rsp_bad_i));

  // A stream that reached a mark ends without a kill once its queue is
  // empty. Its last candidate is not withdrawn, so only a kill goes out.
  assign finish = active_q && !alloc_i && end_q && mark_q && (qcount == '0);
  assign kill = killed || finish;

  // ==========================================================================
  // History answers
  // ==========================================================================

  logic                       rsp_ok;
  logic                       rsp_oldest;
  logic                       rsp_partial;
  logic                       rsp_keep;
  logic                       rsp_cut;
  logic       [ OutWidth-1:0] cut_lines;
  logic                       stored_ready;
  logic                       apply;
  logic       [PushWidth-1:0] apply_len;
  logic                       apply_end;
  logic                       apply_mark;
  logic                       apply_partial;
  logic                       cancel;
  logic                       take;
  hist_slot_t                 alloc_slot;
  hist_slot_t                 start_slot;
  logic                       catch_here;
  logic                       apply_flush;
  logic       [PushWidth-1:0] apply_skip;
  logic                       flush;

  assign alloc_slot = slot_step(line_head_q, lines_out_q);

  // A new stream starts on a slot with no read outstanding, and not on the
  // one whose read is taken in the allocation cycle. With none free it keeps
  // its slot and waits for that read's answer.
  always_comb begin
    start_slot = line_head_q;
    for (int i = LineSlots - 1; i >= 0; i--) begin
      if (!busy_q[i] && !(hist_take_i && (alloc_slot == hist_slot_t'(i)))) begin
        start_slot = hist_slot_t'(i);
      end
    end
  end

  assign rsp_ok = rsp_here_i && rsp_match_i && !rsp_bad_i && !rsp_unwritten_i;
  assign rsp_oldest = (rsp_dist_i == '0);
  assign rsp_partial = rsp_ok && !rsp_complete_i;

  // A partial line is kept only as the oldest one, because a later one would
  // leave a gap behind it
  assign rsp_keep = rsp_ok && (rsp_complete_i || rsp_oldest);
  assign push = rsp_keep && !kill && !alloc_i;

  // Lines after an end, a partial line or a line not yet written are dropped
  assign rsp_cut       = rsp_here_i && rsp_match_i && !rsp_bad_i &&
                         (rsp_unwritten_i || !rsp_complete_i || rsp_end_i);
  assign cut_lines = (rsp_end_i || (rsp_partial && rsp_oldest)) ? rsp_dist_i + 1'b1 : rsp_dist_i;

  // One append per cycle
  assign stored_ready = (lines_out_q != '0) && filled_q[line_head_q];
  assign apply = (stored_ready || (rsp_keep && rsp_oldest)) && !kill && !alloc_i;
  assign apply_len = stored_ready ? line_len_q[line_head_q] : rsp_push_count_i;
  assign apply_end = stored_ready ? line_end_q[line_head_q] : rsp_end_i;
  assign apply_mark = stored_ready ? line_mark_q[line_head_q] : rsp_mark_i;
  assign apply_partial = !stored_ready && rsp_partial;

  // Catch-up match in an arriving line, applied when the line joins. Lines
  // are compared until a lookup matches the stream again, so that a later
  // line holding more recent lookups moves the queue further.
  assign catch_here = rsp_keep && (catching_q || caught_q) && rsp_catch_hit_i;
  assign apply_flush = stored_ready ? line_catch_q[line_head_q] : catch_here;
  assign apply_skip = stored_ready ? line_skip_q[line_head_q] : rsp_catch_skip_i;
  assign flush = apply && apply_flush;

  assign cancel = kill || alloc_i || rsp_cut;
  assign take = hist_take_i && !cancel;

  // A catch-up match replaces the queue, and a choice made in the same cycle
  // then takes nothing from the new one
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed_q <= 1'b0;
    end else begin
      flushed_q <= flush;
    end
  end

  // ==========================================================================
  // Context registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      gen_q        <= '0;
      asid_q       <= '0;
      vmid_q       <= '0;
      ring_q       <= '0;
      seq_q        <= '0;
      slot_q       <= '0;
      rd_pending_q <= 1'b0;
      rd_wait_q    <= 1'b0;
      end_q        <= 1'b0;
      mark_q       <= 1'b0;
      mismatch_q   <= '0;
    end else if (alloc_i) begin
      active_q <= 1'b1;
      gen_q <= gen_q + 1'b1;
      asid_q <= alloc_entry_i.asid;
      vmid_q <= alloc_entry_i.vmid;
      ring_q <= alloc_entry_i.ptr.core;
      seq_q <= first_next_line ? alloc_entry_i.ptr.seq + 1'b1 : alloc_entry_i.ptr.seq;
      slot_q       <= first_next_line ? SlotWidth'(first_slot - 5'(SlotsPerLine))
                                      : SlotWidth'(first_slot);
      rd_pending_q <= 1'b1;
      rd_wait_q <= 1'b0;
      end_q <= 1'b0;
      mark_q <= 1'b0;
      mismatch_q <= '0;
    end else if (kill) begin
      active_q     <= 1'b0;
      rd_pending_q <= 1'b0;
      rd_wait_q    <= 1'b0;
      end_q        <= 1'b0;
      mark_q       <= 1'b0;
      mismatch_q   <= '0;
    end else begin
      // Mismatch count
      // A catch-up match clears the count raised while catching up
      if (confirmed || catch_here) begin
        mismatch_q <= '0;
      end else if (mismatch_i && active_q && (mismatch_q != '1)) begin
        mismatch_q <= mismatch_inc[KillThreshWidth-1:0];
      end

      // Oldest line walk position
      if (apply) begin
        if (apply_partial) begin
          slot_q <= rsp_next_slot_i;
        end else begin
          seq_q  <= seq_q + 1'b1;
          slot_q <= '0;
        end
        if (apply_end) begin
          end_q  <= 1'b1;
          mark_q <= apply_mark;
        end
      end

      // No read past an end, and after a partial or unwritten line none
      // before the next confirmation
      if (rsp_cut && rsp_end_i) begin
        rd_pending_q <= 1'b0;
      end
      if (rsp_cut && !rsp_end_i) begin
        rd_wait_q <= 1'b1;
      end else if (confirmed) begin
        rd_wait_q <= 1'b0;
      end
    end
  end

  // Line slots. A slot stays busy while a read naming it may be answered,
  // whatever the occupant, so that every token is unique while outstanding.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_head_q  <= '0;
      lines_out_q  <= '0;
      filled_q     <= '0;
      line_end_q   <= '0;
      line_mark_q  <= '0;
      line_len_q   <= '{default: '0};
      line_catch_q <= '0;
      line_skip_q  <= '{default: '0};
      busy_q       <= '0;
      pend_q       <= 1'b0;
      first_q      <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < LineSlots; i++) begin
        if (hist_take_i && (alloc_slot == hist_slot_t'(i))) begin
          busy_q[i] <= 1'b1;
        end else if (rsp_here_i && (rsp_slot_i == hist_slot_t'(i))) begin
          busy_q[i] <= 1'b0;
        end
      end

      if (alloc_i) begin
        lines_out_q <= '0;
        pend_q      <= 1'b0;
        first_q     <= 1'b1;
        line_head_q <= start_slot;
      end else if (kill) begin
        lines_out_q <= '0;
        pend_q      <= 1'b0;
      end else begin
        lines_out_q <= (rsp_cut ? cut_lines : lines_out_q) - OutWidth'(apply) + OutWidth'(take);
        if (apply) begin
          line_head_q <= slot_step(line_head_q, OutWidth'(1));
        end

        if (take) begin
          filled_q[alloc_slot] <= 1'b0;
          first_q              <= 1'b0;
        end
        if (rsp_keep && !rsp_oldest) begin
          filled_q[rsp_slot_i]     <= 1'b1;
          line_end_q[rsp_slot_i]   <= rsp_end_i;
          line_mark_q[rsp_slot_i]  <= rsp_mark_i;
          line_len_q[rsp_slot_i]   <= rsp_push_count_i;
          line_catch_q[rsp_slot_i] <= catch_here;
          line_skip_q[rsp_slot_i]  <= rsp_catch_skip_i;
        end
        if (stored_ready) begin
          filled_q[line_head_q] <= 1'b0;
        end

        if (hist_grant_i && !cancel) begin
          pend_q <= 1'b1;
        end else if (hist_take_i || hist_drop_i || cancel) begin
          pend_q <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Issue counts
  // ==========================================================================

  // Every line ends in exactly one event, so the lines held, detached ones
  // included, are counted exactly
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else if (alloc_i) begin
      held_q <= HeldWidth'(alloc_issued_i);
    end else begin
      held_q <= held - HeldWidth'(release_i);
    end
  end

  // Run-ahead count and depth. A late advance or a kill leaves the register
  // at minus one, which a take in flight raises only to zero.
  logic [AheadWidth-1:0] ahead_drop;
  logic [  IssueWidth:0] depth_sum;

  assign ahead_drop = AheadWidth'(confirm_i) + AheadWidth'(refund_i);
  assign depth_sum  = {1'b0, depth_q} + (IssueWidth + 1)'(confirm_i) + (IssueWidth + 1)'(advance_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_raw_q <= '0;
      depth_q     <= '0;
    end else if (alloc_i) begin
      ahead_raw_q <= AheadWidth'(alloc_issued_i);
      depth_q     <= IssueWidth'(DepthStart);
    end else if (kill) begin
      ahead_raw_q <= '1;
      depth_q     <= '0;
    end else begin
      if (advance_i) begin
        ahead_raw_q <= '1;
      end else begin
        ahead_raw_q <= AheadWidth'(ahead) - ahead_drop;
      end
      if (depth_sum > (IssueWidth + 1)'(LookaheadMax)) begin
        depth_q <= IssueWidth'(LookaheadMax);
      end else begin
        depth_q <= IssueWidth'(depth_sum);
      end
    end
  end

  // Second stored successor, exempt from the lookahead and run-ahead limits
  logic [QIdxWidth:0] head_after_pop;

  assign head_after_pop = head_chosen + (QIdxWidth + 1)'(pop_total);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exempt_q      <= 1'b0;
      exempt_slot_q <= '0;
    end else if (alloc_i) begin
      exempt_q      <= (succ_count == 2'd2);
      exempt_slot_q <= alloc_start_i ? QIdxWidth'(1) : '0;
    end else if (kill || flush || (head_after_pop > {1'b0, exempt_slot_q})) begin
      exempt_q <= 1'b0;
    end
  end

  for (genvar k = 0; k < OfferSlots; k++) begin : g_exempt
    assign exempt_o[k] = exempt && (head + QIdxWidth'(k) == exempt_slot_q);
  end

  // ==========================================================================
  // Address queue
  // ==========================================================================

  qidx_t tail;

  assign tail = qwrap({1'b0, head_q} + (QIdxWidth + 1)'(qcount_q));

  // A catch-up match drops everything queued before it, earlier lines too
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      qcount_q <= '0;
    end else if (alloc_i) begin
      head_q   <= '0;
      qcount_q <= init_count;
    end else if (kill) begin
      qcount_q <= '0;
    end else if (flush) begin
      head_q   <= qwrap({1'b0, tail} + (QIdxWidth + 1)'(apply_skip));
      qcount_q <= QCntWidth'(apply_len - apply_skip);
    end else begin
      head_q   <= qwrap(head_after_pop);
      qcount_q <= qcount - QCntWidth'(pop_total) + (apply ? QCntWidth'(apply_len) : '0);
    end
  end

  // ==========================================================================
  // Start state, skip and matchable addresses
  // ==========================================================================


  // Skipped addresses leave one per cycle when nothing else pops and a kept
  // slot is free or holds a requested marker. A skip set by a match of kept
  // addresses alone starts in its own cycle, because a core that looks up
  // every other cycle would otherwise renew it before the stream can choose.
  assign skip_now    = skip_set_i ? skip_value_i : skip_q;
  assign skip_pop    = (skip_now != '0) && (qcount != '0) && (pop_i == '0) && skip_room;
  assign pop_total   = (pop_i != '0) ? pop_i : PopWidth'(skip_pop);
  assign retain_push = skip_pop;
  assign succ_pop    = (QCntWidth'(pop_total) > succ_left) ? succ_left : QCntWidth'(pop_total);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      confirmed_q   <= 1'b0;
      catching_q    <= 1'b0;
      compared_q    <= 1'b0;
      caught_q      <= 1'b0;
      chosen_hist_q <= 1'b0;
      first_out_q   <= 1'b0;
      first_slot_q  <= '0;
      first_age_q   <= '0;
      lookups_q     <= '0;
      skip_q        <= '0;
      succ_left_q   <= '0;
    end else if (alloc_i) begin
      confirmed_q   <= 1'b0;
      catching_q    <= 1'b1;
      compared_q    <= 1'b0;
      caught_q      <= 1'b0;
      chosen_hist_q <= 1'b0;
      first_out_q   <= 1'b1;
      first_slot_q  <= start_slot;
      first_age_q   <= '0;
      lookups_q     <= '0;
      skip_q        <= '0;
      succ_left_q   <= init_count;
    end else if (kill) begin
      confirmed_q <= 1'b0;
      catching_q  <= 1'b0;
      caught_q    <= 1'b0;
      first_out_q <= 1'b0;
      skip_q      <= '0;
      succ_left_q <= '0;
    end else begin
      if (match_i || confirmed) begin
        confirmed_q <= 1'b1;
      end
      if (hist_hit_i || ((confirm_i != '0) && chosen_hist) || catch_here) begin
        catching_q <= 1'b0;
      end
      if (rsp_keep && catching_q && !rsp_catch_hit_i) begin
        compared_q <= 1'b1;
      end
      if (catch_here) begin
        caught_q <= 1'b1;
      end else if (match_i) begin
        caught_q <= 1'b0;
      end
      if (chosen_hist) begin
        chosen_hist_q <= 1'b1;
      end
      if (rsp_here_i && rsp_match_i && (rsp_slot_i == first_slot_q)) begin
        first_out_q <= 1'b0;
      end
      if (first_out_q && (first_age_q != '1)) begin
        first_age_q <= first_age_q + 1'b1;
      end
      if (lookup_i && (lookups_q != '1)) begin
        lookups_q <= lookups_q + 1'b1;
      end

      if (flush) begin
        skip_q <= skip_distance_i;
      end else begin
        skip_q <= skip_now - SkipWidth'(skip_pop);
      end

      succ_left_q <= flush ? '0 : succ_left - succ_pop;
    end
  end

  // A chosen address, and the first successor, stays matchable only until its
  // LLC request is valid or it is dropped. The arbiter ends the candidates of
  // one core in the order it takes them, so each end belongs to the oldest
  // chosen address still waiting, which may have been pushed out already. A
  // requested address stays as a marker for lookups that find it pending or
  // hit it, and a dropped one leaves.
  logic [StreamRetained-1:0] retained_wait;
  logic [StreamRetained-1:0] retained_done;
  logic [     LostWidth-1:0] lost_view;
  logic [StreamRetained-1:0] resolve_clear;
  logic [StreamRetained-1:0] wait_left;
  logic [StreamRetained-1:0] done_left;
  logic [StreamRetained-1:0] valid_left;
  logic                      lost_resolve;
  logic [     LostWidth-1:0] lost_base;
  logic [     LostWidth-1:0] wait_count;
  logic [     LostWidth-1:0] lost_next;

  // The late choice enters as a waiting address. A choice that a catch-up
  // match discarded still goes to the arbiter, so it is counted as lost.
  always_comb begin
    retained_wait = retained_wait_q;
    retained_done = retained_done_q;
    if (chosen) begin
      retained_wait = insert_bit(retained_wait_q, choose_shift, 1'b1);
      retained_done = insert_bit(retained_done_q, choose_shift, 1'b0);
    end
  end

  // The place of a skipped address is found before this cycle's requests
  // and lookup clears, which only free more slots
  assign skip_shift  = place_mask(~retained_valid | retained_done);
  assign skip_room   = (skip_shift != '0);
  assign keep_room_o = skip_room;

  // A slot that a lookup cleared may still pair with a request, so a waiting
  // address pushed out from it is counted
  assign lost_view = wait_lost_q +
                     LostWidth'(chosen && ((retained_wait_q & place_of(choose_shift)) != '0)) +
                     LostWidth'(choose_i && flushed_q);
  assign lost_resolve = resolve_i && (lost_view != '0);

  always_comb begin
    resolve_clear = '0;
    for (int j = 0; j < StreamRetained; j++) begin
      if (retained_wait[j]) begin
        resolve_clear = StreamRetained'(1) << j;
      end
    end
    if (!resolve_i || lost_resolve) begin
      resolve_clear = '0;
    end
  end

  assign wait_left  = retained_wait & ~resolve_clear;
  assign done_left  = retained_done | (resolve_drop_i ? '0 : resolve_clear);
  assign valid_left = retained_valid & ~(resolve_drop_i ? resolve_clear : '0) & ~retain_clear_i;
  assign lost_base  = lost_view - LostWidth'(lost_resolve);

  always_comb begin
    wait_count = '0;
    for (int j = 0; j < StreamRetained; j++) begin
      wait_count = wait_count + LostWidth'(wait_left[j]);
    end
  end

  // Waiting addresses that leave the kept ones are counted, so that later
  // ends still pair with the right address. Each one taken is also a held
  // line, so the held count's width bounds the count whatever the arbiter's
  // depth.
  always_comb begin
    lost_next = lost_base;
    if (flush) begin
      lost_next = lost_base + wait_count;
    end else if (retain_push) begin
      lost_next = lost_base + LostWidth'((wait_left & place_of(skip_shift)) != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retained_valid_q <= '0;
      retained_hist_q  <= '0;
      retained_wait_q  <= '0;
      retained_done_q  <= '0;
      wait_lost_q      <= '0;
    end else if (alloc_i) begin
      retained_valid_q <= StreamRetained'(alloc_issued_i != '0);
      retained_hist_q  <= '0;
      retained_wait_q  <= StreamRetained'(alloc_issued_i != '0);
      retained_done_q  <= '0;
      wait_lost_q      <= '0;
    end else if (kill) begin
      retained_valid_q <= '0;
      retained_wait_q  <= '0;
      retained_done_q  <= '0;
      wait_lost_q      <= '0;
    end else if (flush) begin
      retained_valid_q <= '0;
      retained_wait_q  <= '0;
      retained_done_q  <= '0;
      wait_lost_q      <= lost_next;
    end else if (retain_push) begin
      retained_valid_q <= insert_bit(valid_left, skip_shift, 1'b1);
      retained_hist_q  <= insert_bit(retained_hist, skip_shift, succ_left == '0);
      retained_wait_q  <= insert_bit(wait_left, skip_shift, 1'b0);
      retained_done_q  <= insert_bit(done_left, skip_shift, 1'b0);
      wait_lost_q      <= lost_next;
    end else begin
      retained_valid_q <= valid_left;
      retained_hist_q  <= retained_hist;
      retained_wait_q  <= wait_left;
      retained_done_q  <= done_left;
      wait_lost_q      <= lost_next;
    end
  end

  // Candidates left by a stream that ended at a mark
  // They are counted until each one is requested or dropped. A maintenance
  // kill meanwhile is passed on as a kill of the ended stream, so the arbiter
  // withdraws them as it does the candidates of a live stream.
  logic [LostWidth-1:0] ended_wait_q;
  logic                 ended_kill;

  assign ended_kill = !active_q && !alloc_i && kill_i && (ended_wait_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_wait_q <= '0;
    end else if (alloc_i || ended_kill) begin
      ended_wait_q <= '0;
    end else if (finish && !killed) begin
      ended_wait_q <= lost_base + wait_count;
    end else if (!active_q && resolve_i && (ended_wait_q != '0)) begin
      ended_wait_q <= ended_wait_q - 1'b1;
    end
  end

  // Retained payload, not reset
  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      retained_q[0] <= alloc_entry_i.succ0;
    end else if (retain_push) begin
      retained_q <= insert_addr(retained, skip_shift, front_o[0]);
    end else if (chosen) begin
      retained_q <= retained;
    end
  end

  // Queue payload, not reset. A line is written where its slot's share of the
  // queue begins, which may be before the older lines have arrived.
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      if (alloc_i) begin
        if (i == 0) begin
          queue_q[i] <= alloc_start_i ? alloc_entry_i.succ0 : alloc_entry_i.succ1;
        end else if (i == 1) begin
          queue_q[i] <= alloc_entry_i.succ1;
        end
      end else if (push && rsp_push_mask_i[i]) begin
        queue_q[i] <= rsp_push_data_i[i];
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign active_o         = active_q;
  assign gen_o            = gen_q;
  assign asid_o           = asid_q;
  assign vmid_o           = vmid_q;
  assign ring_o           = ring_q;
  assign seq_o            = seq_q;
  assign slot_o           = slot_q;
  assign tail_o           = tail;
  assign qcount_o         = qcount;
  assign held_o           = held;
  assign ahead_o          = ahead;
  assign depth_o          = depth_q;
  assign kill_o           = killed || ended_kill;
  assign line_head_o      = line_head_q;
  assign lines_out_o      = lines_out_q;
  assign line_filled_o    = filled_q;
  assign hist_slot_o      = alloc_slot;
  assign hist_first_o     = first_q;
  assign hist_pend_o      = pend_q;
  assign reading_o        = (lines_out_q != '0);

  assign retained_o       = retained;
  assign retained_valid_o = retained_valid;
  assign retained_hist_o  = retained_hist;
  assign retained_wait_o  = retained_wait;
  assign retained_done_o  = retained_done;
  assign wait_lost_o      = (lost_view != '0);
  assign skip_o           = skip_q;
  assign confirmed_o      = confirmed_q;
  assign catching_o       = catching_q;
  assign first_out_o      = first_out_q;

  for (genvar k = 0; k < StreamQueueMatch; k++) begin : g_front_hist
    assign front_hist_o[k] = (QCntWidth'(k) >= succ_left);
  end

  // The front is read through interleaved banks, so that each entry feeds one
  // small multiplexer rather than every front read port. One entry more is
  // read for the cycle in which a choice arrives.
  logic       [BankWidth-1:0] head_bank;
  line_addr_t [    Banks-1:0] bank_out;
  line_addr_t [    Banks-1:0] bank_next;
  line_addr_t [      Banks:0] stored_front;

  assign head_bank = head_q[BankWidth-1:0];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    line_addr_t [BankRows-1:0] rows;
    qidx_t                     reach;
    logic       [RowWidth-1:0] row;
    logic       [RowWidth-1:0] row_next;

    for (genvar r = 0; r < BankRows; r++) begin : g_row
      assign rows[r] = queue_q[r*Banks+b];
    end

    // Banks below the head bank hold entries of the next row
    assign reach        = qwrap({1'b0, head_q} + (QIdxWidth + 1)'(Banks - 1 - b));
    assign row          = RowWidth'(reach >> BankWidth);
    assign row_next     = (32'(row) == BankRows - 1) ? '0 : row + 1'b1;
    assign bank_out[b]  = rows[row];
    assign bank_next[b] = rows[row_next];
  end

  for (genvar k = 0; k < Banks; k++) begin : g_stored
    assign stored_front[k] = bank_out[head_bank+BankWidth'(k)];
  end
  assign stored_front[Banks] = bank_next[head_bank];
  assign chosen_addr         = stored_front[0];

  for (genvar k = 0; k < StreamQueueMatch; k++) begin : g_front
    assign front_o[k] = chosen ? stored_front[k+1] : stored_front[k];
  end

  // Ask for the next line as soon as its share of the queue is free, counting
  // the shares of the lines already asked for
  logic [RoomWidth-1:0] room_need;

  assign room_need = RoomWidth'(qcount) + RoomWidth'(SlotsPerLine) * RoomWidth'(lines_out_q + 1'b1)
                   - RoomWidth'(slot_q);

  assign can_ask = rd_pending_q && !rd_wait_q && (32'(lines_out_q) < LineSlots) &&
                   (room_need <= RoomWidth'(QueueDepth));
  assign hist_want_o = active_q && can_ask && !pend_q && !busy_q[alloc_slot];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if ((QueueDepth % SlotsPerLine) != 0 || LineSlots < 2 || LineSlots > 2 ** HistSlotWidth ||
      (QueueDepth % Banks) != 0) begin : g_depth_check
    $error("dpf_str_ctx: StreamQueueDepth must be 2 to 4 lines of twelve slots");
  end
  if ((Banks & (Banks - 1)) != 0 || Banks < 2) begin : g_bank_check
    $error("dpf_str_ctx: StreamQueueMatch must be a power of two");
  end

  // Lines issued and not yet ended, counted without the detach rule
  int unsigned unresolved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unresolved <= 0;
    end else if (alloc_i) begin
      unresolved <= 32'(alloc_issued_i);
    end else begin
      unresolved <= unresolved + 32'(issue_i) - 32'(release_i);
    end
  end

  // verilog_format: off
  a_release_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !alloc_i |-> 33'(unresolved) + 33'(issue_i) >= 33'(release_i))
    else $error("dpf_str_ctx: %0d releases against %0d + %0d issued lines", release_i, unresolved,
                issue_i);
  a_held_exact: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(held_q) == unresolved)
    else $error("dpf_str_ctx: %0d lines held, %0d unresolved", held_q, unresolved);
  a_held_bound: assert property (@(posedge clk_i) disable iff (!rst_ni)
    unresolved <= 2 * LookaheadMax)
    else $error("dpf_str_ctx: %0d unresolved lines", unresolved);
  a_pop_within: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !alloc_i && !kill |-> 32'(pop_total) <= 32'(qcount))
    else $error("dpf_str_ctx: pop beyond queued addresses");
  a_queue_fits: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(qcount) + SlotsPerLine * 32'(lines_out_q) - 32'(slot_q) <= QueueDepth ||
    lines_out_q == '0)
    else $error("dpf_str_ctx: queue overflow");
  a_lines_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(lines_out_q) <= LineSlots)
    else $error("dpf_str_ctx: %0d lines out", lines_out_q);
  a_take_pending: assert property (@(posedge clk_i) disable iff (!rst_ni)
    hist_take_i |-> pend_q && !busy_q[alloc_slot])
    else $error("dpf_str_ctx: history request taken without a pending one");
  a_rsp_busy: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_here_i |-> busy_q[rsp_slot_i])
    else $error("dpf_str_ctx: history response without a request");
  a_match_in_use: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_here_i && rsp_match_i |-> (rsp_dist_i < lines_out_q) && !filled_q[rsp_slot_i])
    else $error("dpf_str_ctx: history response for a line not waited for");
  a_depth_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q |-> (32'(depth_q) >= DepthStart) && (32'(depth_q) <= LookaheadMax))
    else $error("dpf_str_ctx: depth %0d out of range", depth_q);
  a_exempt_near_head: assert property (@(posedge clk_i) disable iff (!rst_ni)
    exempt |-> head <= exempt_slot_q)
    else $error("dpf_str_ctx: exempt successor behind the queue head");
  a_flush_within: assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush |-> apply_skip <= apply_len)
    else $error("dpf_str_ctx: catch-up match beyond the line");
  a_chosen_queued: assert property (@(posedge clk_i) disable iff (!rst_ni)
    chosen |-> qcount_q != '0)
    else $error("dpf_str_ctx: choice of an empty queue");
  a_resolve_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    resolve_i && active_q && !alloc_i |-> (retained_wait != '0) || (lost_view != '0))
    else $error("dpf_str_ctx: request or drop without a chosen address waiting");
  a_lost_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(lost_view) + 32'($countones(retained_wait)) <= 2 ** LostWidth - 2)
    else $error("dpf_str_ctx: %0d chosen addresses wait for their request",
                32'(lost_view) + 32'($countones(retained_wait)));
  a_ended_inactive: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ended_wait_q != '0 |-> !active_q)
    else $error("dpf_str_ctx: live stream with candidates left from an ended one");
  a_chosen_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
    chosen && active_q && !alloc_i |-> choose_shift != '0)
    else $error("dpf_str_ctx: choice with every kept address still to be requested");
  a_ahead_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(ahead) <= LookaheadMax)
    else $error("dpf_str_ctx: run-ahead count %0d above the maximum lookahead", ahead);
  a_skip_at_once: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q && !alloc_i && !kill && !flush && skip_set_i && (skip_value_i != '0) &&
      (pop_i == '0) && (qcount != '0) && skip_room |-> skip_pop)
    else $error("dpf_str_ctx: skip set by a kept match waits a cycle");
  a_skip_counted: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q && !alloc_i && !kill && !flush && skip_set_i |=>
      skip_q == $past(skip_value_i) - SkipWidth'($past(skip_pop)))
    else $error("dpf_str_ctx: address skipped in the cycle of its skip not counted");
  // verilog_format: on
`endif

endmodule
