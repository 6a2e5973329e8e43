// ============================================================================
// dpf_str_ctx.sv : One stream context with its address queue
// ============================================================================

module dpf_str_ctx
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg        = DefaultCfg,
  localparam int unsigned QueueDepth = Cfg.StreamQueueDepth,
  localparam int unsigned QIdxWidth  = $clog2(QueueDepth),
  localparam int unsigned QCntWidth  = $clog2(QueueDepth + 1),
  localparam int unsigned IssueWidth = 5,
  localparam int unsigned PopWidth   = 3,
  localparam int unsigned RelWidth   = 4,
  localparam int unsigned OfferSlots = 2,
  localparam int unsigned PushWidth  = 4
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic [KillThreshWidth-1:0] kill_threshold_i,

  // Allocation
  input logic                        alloc_i,
  input logic                        alloc_start_i,
  input idx_entry_t                  alloc_entry_i,
  input logic       [IssueWidth-1:0] alloc_issued_i,

  // Per-cycle control from the core logic
  input logic                kill_i,
  input logic                mismatch_i,
  input logic                credit_i,
  input logic [RelWidth-1:0] release_i,
  input logic                issue_i,
  input logic [PopWidth-1:0] pop_i,
  input logic [RelWidth-1:0] confirm_i,
  input logic [RelWidth-1:0] refund_i,
  input logic                advance_i,

  // History reads
  input logic                        hist_grant_i,
  input logic                        rsp_done_i,
  input logic                        rsp_apply_i,
  input logic                        rsp_kill_i,
  input logic                        rsp_complete_i,
  input logic                        rsp_end_i,
  input slot_t                       rsp_next_slot_i,
  input logic       [ PushWidth-1:0] rsp_push_count_i,
  input logic       [QueueDepth-1:0] rsp_push_mask_i,
  input line_addr_t [QueueDepth-1:0] rsp_push_data_i,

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
  output logic       [      IssueWidth-1:0] issued_o,
  output logic       [      IssueWidth-1:0] ahead_o,
  output logic       [      IssueWidth-1:0] depth_o,
  output logic       [      OfferSlots-1:0] exempt_o,
  output logic                              hist_want_o,
  output logic                              kill_o
);

  localparam int unsigned RefillLevel = 4;
  localparam int unsigned DepthStart = 2;
  localparam int unsigned Banks = StreamQueueMatch;
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned BankRows = QueueDepth / Banks;
  localparam int unsigned RowWidth = QIdxWidth - BankWidth;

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
  logic                             rd_busy_q;
  logic                             end_q;
  logic       [KillThreshWidth-1:0] mismatch_q;
  logic       [     IssueWidth-1:0] issued_q;
  logic       [     IssueWidth-1:0] ahead_q;
  logic       [     IssueWidth-1:0] depth_q;
  logic       [      QIdxWidth-1:0] head_q;
  logic       [      QCntWidth-1:0] qcount_q;
  line_addr_t [     QueueDepth-1:0] queue_q;

  logic                             confirmed;
  logic                             mismatch_kill;
  logic                             end_kill;
  logic                             kill;
  logic       [  KillThreshWidth:0] mismatch_inc;
  logic                             push;

  // Start of the history walk
  logic       [ SuccCountWidth-1:0] succ_count;
  logic       [        SlotWidth:0] first_slot;
  logic                             first_next_line;
  logic       [      QCntWidth-1:0] init_count;

  // Address and flags of the entry are not needed here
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
  // Kill decision
  // ==========================================================================

  assign confirmed = (confirm_i != '0) || advance_i;
  assign mismatch_inc = {1'b0, mismatch_q} + 1'b1;
  assign mismatch_kill = mismatch_i && !confirmed && (kill_threshold_i != '0) &&
                         (mismatch_inc >= {1'b0, kill_threshold_i});
  assign end_kill = end_q && (qcount_q == '0);
  assign kill = active_q && !alloc_i && (kill_i || mismatch_kill || end_kill || rsp_kill_i);
  assign push = rsp_apply_i && !kill && !alloc_i;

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
      mismatch_q <= '0;
    end else if (kill) begin
      active_q     <= 1'b0;
      rd_pending_q <= 1'b0;
      rd_wait_q    <= 1'b0;
      end_q        <= 1'b0;
      mismatch_q   <= '0;
    end else begin
      // Mismatch count
      if (confirmed) begin
        mismatch_q <= '0;
      end else if (mismatch_i && active_q && (mismatch_q != '1)) begin
        mismatch_q <= mismatch_inc[KillThreshWidth-1:0];
      end

      // History pointer
      if (push) begin
        if (rsp_end_i) begin
          rd_pending_q <= 1'b0;
          end_q        <= 1'b1;
        end else if (rsp_complete_i) begin
          seq_q  <= seq_q + 1'b1;
          slot_q <= '0;
        end else begin
          slot_q    <= rsp_next_slot_i;
          rd_wait_q <= 1'b1;
        end
      end else if (credit_i) begin
        rd_wait_q <= 1'b0;
      end
    end
  end

  // One read per context id, whatever the generation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_busy_q <= 1'b0;
    end else if (hist_grant_i) begin
      rd_busy_q <= 1'b1;
    end else if (rsp_done_i) begin
      rd_busy_q <= 1'b0;
    end
  end

  // Issued but unresolved lines
  logic [IssueWidth:0] issued_sum;
  logic                detached_q;

  assign issued_sum = {1'b0, issued_q} + (IssueWidth + 1)'(issue_i);

  // A late advance detaches every line issued so far. Events of detached
  // lines cannot be told from later ones, so the count stops at zero.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else if (alloc_i) begin
      issued_q <= alloc_issued_i;
    end else if (advance_i || ((IssueWidth + 1)'(release_i) >= issued_sum)) begin
      issued_q <= '0;
    end else begin
      issued_q <= IssueWidth'(issued_sum - (IssueWidth + 1)'(release_i));
    end
  end

  // Set once a late advance has detached lines of this occupant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      detached_q <= 1'b0;
    end else if (alloc_i) begin
      detached_q <= 1'b0;
    end else if (advance_i) begin
      detached_q <= 1'b1;
    end
  end

  // Run-ahead count and depth
  logic [IssueWidth:0] ahead_sum;
  logic [IssueWidth:0] ahead_drop;
  logic [IssueWidth:0] depth_sum;

  assign ahead_sum  = {1'b0, ahead_q} + (IssueWidth + 1)'(issue_i);
  assign ahead_drop = (IssueWidth + 1)'(confirm_i) + (IssueWidth + 1)'(refund_i);
  assign depth_sum  = {1'b0, depth_q} + (IssueWidth + 1)'(confirm_i) + (IssueWidth + 1)'(advance_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
      depth_q <= '0;
    end else if (alloc_i) begin
      ahead_q <= alloc_issued_i;
      depth_q <= IssueWidth'(DepthStart);
    end else if (kill) begin
      ahead_q <= '0;
      depth_q <= '0;
    end else begin
      if (advance_i || (ahead_drop >= ahead_sum)) begin
        ahead_q <= '0;
      end else begin
        ahead_q <= IssueWidth'(ahead_sum - ahead_drop);
      end
      if (depth_sum > (IssueWidth + 1)'(LookaheadMax)) begin
        depth_q <= IssueWidth'(LookaheadMax);
      end else begin
        depth_q <= IssueWidth'(depth_sum);
      end
    end
  end

  // Second stored successor, exempt from the lookahead and run-ahead limits
  logic                 exempt_q;
  logic [QIdxWidth-1:0] exempt_slot_q;
  logic [  QIdxWidth:0] head_after_pop;

  assign head_after_pop = {1'b0, head_q} + (QIdxWidth + 1)'(pop_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exempt_q      <= 1'b0;
      exempt_slot_q <= '0;
    end else if (alloc_i) begin
      exempt_q      <= (succ_count == 2'd2);
      exempt_slot_q <= alloc_start_i ? QIdxWidth'(1) : '0;
    end else if (kill || (head_after_pop > {1'b0, exempt_slot_q})) begin
      exempt_q <= 1'b0;
    end
  end

  for (genvar k = 0; k < OfferSlots; k++) begin : g_exempt
    assign exempt_o[k] = exempt_q && (head_q + QIdxWidth'(k) == exempt_slot_q);
  end

  // ==========================================================================
  // Address queue
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q   <= '0;
      qcount_q <= '0;
    end else if (alloc_i) begin
      head_q   <= '0;
      qcount_q <= init_count;
    end else if (kill) begin
      qcount_q <= '0;
    end else begin
      head_q   <= head_q + QIdxWidth'(pop_i);
      qcount_q <= qcount_q - QCntWidth'(pop_i) + (push ? QCntWidth'(rsp_push_count_i) : '0);
    end
  end

  // Queue payload, not reset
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

  assign active_o = active_q;
  assign gen_o    = gen_q;
  assign asid_o   = asid_q;
  assign vmid_o   = vmid_q;
  assign ring_o   = ring_q;
  assign seq_o    = seq_q;
  assign slot_o   = slot_q;
  assign tail_o   = head_q + QIdxWidth'(qcount_q);
  assign qcount_o = qcount_q;
  assign issued_o = issued_q;
  assign ahead_o  = ahead_q;
  assign depth_o  = depth_q;
  assign kill_o   = kill;

  // The front is read through interleaved banks, so that each entry feeds one
  // small multiplexer rather than every front read port.
  logic       [BankWidth-1:0] head_bank;
  line_addr_t [    Banks-1:0] bank_out;

  assign head_bank = head_q[BankWidth-1:0];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    line_addr_t [ BankRows-1:0] rows;
    logic       [QIdxWidth-1:0] reach;

    for (genvar r = 0; r < BankRows; r++) begin : g_row
      assign rows[r] = queue_q[r*Banks+b];
    end

    // Banks below the head bank hold entries of the next row
    assign reach       = head_q + QIdxWidth'(Banks - 1 - b);
    assign bank_out[b] = rows[RowWidth'(reach>>BankWidth)];
  end

  for (genvar k = 0; k < StreamQueueMatch; k++) begin : g_front
    assign front_o[k] = bank_out[head_bank+BankWidth'(k)];
  end

  // Refill when few addresses remain and a whole line fits
  assign hist_want_o = active_q && rd_pending_q && !rd_wait_q && !rd_busy_q &&
                       (qcount_q <= QCntWidth'(RefillLevel)) &&
                       (32'(qcount_q) + SlotsPerLine <= QueueDepth);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if ((QueueDepth & (QueueDepth - 1)) != 0 || QueueDepth < 16) begin : g_depth_check
    $error("dpf_str_ctx: StreamQueueDepth must be a power of two of at least 16");
  end
  if ((Banks & (Banks - 1)) != 0 || Banks < 2 || Banks > QueueDepth) begin : g_bank_check
    $error("dpf_str_ctx: StreamQueueMatch must be a power of two within the queue depth");
  end

  // verilog_format: off
  a_issued_no_wrap: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !alloc_i |-> 33'(issued_q) + 33'(issue_i) < 33'(2 ** IssueWidth))
    else $error("dpf_str_ctx: issued count wrapped (%0d + %0d)", issued_q, issue_i);
  a_release_attached: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !alloc_i && !detached_q |-> 33'(issued_q) + 33'(issue_i) >= 33'(release_i))
    else $error("dpf_str_ctx: %0d releases against %0d + %0d issued lines", release_i, issued_q,
                issue_i);
  a_pop_within: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !alloc_i && !kill |-> 32'(pop_i) <= 32'(qcount_q))
    else $error("dpf_str_ctx: pop beyond queued addresses");
  a_push_fits: assert property (@(posedge clk_i) disable iff (!rst_ni)
    push |-> 32'(qcount_q) + 32'(rsp_push_count_i) <= QueueDepth)
    else $error("dpf_str_ctx: queue overflow");
  a_grant_idle: assert property (@(posedge clk_i) disable iff (!rst_ni)
    hist_grant_i |-> !rd_busy_q)
    else $error("dpf_str_ctx: second history read for one context");
  a_rsp_busy: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_done_i |-> rd_busy_q)
    else $error("dpf_str_ctx: history response without a request");
  a_depth_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    active_q |-> (32'(depth_q) >= DepthStart) && (32'(depth_q) <= LookaheadMax))
    else $error("dpf_str_ctx: depth %0d out of range", depth_q);
  a_exempt_near_head: assert property (@(posedge clk_i) disable iff (!rst_ni)
    exempt_q |-> head_q <= exempt_slot_q)
    else $error("dpf_str_ctx: exempt successor behind the queue head");
  a_ahead_range: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(ahead_q) <= LookaheadMax)
    else $error("dpf_str_ctx: run-ahead count %0d above the maximum lookahead", ahead_q);
  // verilog_format: on
`endif

endmodule
