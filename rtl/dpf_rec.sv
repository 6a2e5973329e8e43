// ============================================================================
// dpf_rec.sv : Per-core retire recorder
// ============================================================================

module dpf_rec
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg          = DefaultCfg,
  parameter type      retire_req_t = dpf_pkg::retire_req_t,
  parameter type      hint_req_t   = dpf_pkg::hint_req_t
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  retire_req_t retire_i,
  input  hint_req_t   hint_i,
  input  logic        port_ready_i,
  input  rec_mode_e   mode_i,
  input  logic        rec_active_i,
  output logic        rec_valid_o,
  output rec_entry_t  rec_o,
  input  logic        rec_ready_i,
  output logic        mark_o,
  output logic        idle_o,
  output rec_cnt_t    cnt_o
);

  // ==========================================================================
  // Parameters and declarations
  // ==========================================================================

  localparam int unsigned HintDepthWidth = 8;
  localparam int unsigned RecentLines = 4;
  localparam int unsigned FifoDepth = Cfg.RecFifoDepth;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);

  localparam logic [HintDepthWidth-1:0] HintDepthMax = '1;

  logic       [HintDepthWidth-1:0] hint_depth_q;
  logic                            hint_fire;
  logic                            retire_fire;
  logic                            mode_on;
  logic                            gate_open;
  logic                            reserved_addr;

  logic                            stage_valid_q;
  logic                            stage_gated_q;
  logic                            stage_hinted_q;
  rec_entry_t                      stage_entry_q;

  logic                            region_end_q;
  logic                            region_mark_ok_q;
  logic                            region_recorded_q;
  logic                            hinted_push;
  logic                            mark_fire;
  logic                            mark_on_push;
  logic                            mark_on_tail;

  line_addr_t [   RecentLines-1:0] recent_addr_q;
  logic       [   RecentLines-1:0] recent_valid_q;
  logic       [   RecentLines-1:0] recent_match;
  logic                            duplicate;

  logic                            push_valid;
  logic                            push_ready;
  logic                            pushed;
  logic                            dropped;
  logic                            popped;
  rec_entry_t                      push_entry;
  rec_entry_t                      mark_bits;
  logic       [FifoCountWidth-1:0] fifo_count;
  rec_cnt_t                        cnt_q;

  // ==========================================================================
  // Hint depth
  // ==========================================================================

  assign hint_fire = hint_i.valid && port_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hint_depth_q <= '0;
    end else if (hint_fire) begin
      if (hint_i.is_end) begin
        if (hint_depth_q != '0) begin
          hint_depth_q <= hint_depth_q - 1'b1;
        end
      end else if (hint_depth_q != HintDepthMax) begin
        hint_depth_q <= hint_depth_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Retire capture
  // ==========================================================================

  // The gate uses the depth held before this cycle's hint, so a hint only
  // reaches retires of later cycles.
  assign mode_on = (mode_i == RecAlways) || (mode_i == RecHinted);
  assign gate_open = (mode_i == RecAlways) || (hint_depth_q != '0);

  // The empty and mark slot values are reserved, so retires of those two
  // lines are ignored as if recording were off
  assign reserved_addr = (retire_i.addr[LineAddrWidth-1:1] == EmptySlot[LineAddrWidth-1:1]);
  assign retire_fire = retire_i.valid && port_ready_i && rec_active_i && mode_on && !reserved_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q  <= 1'b0;
      stage_gated_q  <= 1'b0;
      stage_hinted_q <= 1'b0;
    end else begin
      stage_valid_q  <= retire_fire;
      stage_gated_q  <= !gate_open;
      stage_hinted_q <= (mode_i == RecHinted);
    end
  end

  always_ff @(posedge clk_i) begin
    if (retire_fire) begin
      stage_entry_q.mark <= 1'b0;
      stage_entry_q.addr <= retire_i.addr;
      stage_entry_q.asid <= retire_i.asid;
      stage_entry_q.vmid <= retire_i.vmid;
    end
  end

  // ==========================================================================
  // Duplicate check against the last four recorded lines
  // ==========================================================================

  always_comb begin
    for (int unsigned k = 0; k < RecentLines; k++) begin
      recent_match[k] = recent_valid_q[k] && (recent_addr_q[k] == stage_entry_q.addr);
    end
  end

  assign duplicate  = |recent_match;
  assign push_valid = stage_valid_q && !stage_gated_q && !duplicate;
  assign pushed     = push_valid && push_ready;
  assign dropped    = push_valid && !push_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
    end else if (pushed) begin
      recent_valid_q <= {recent_valid_q[RecentLines-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk_i) begin
    if (pushed) begin
      recent_addr_q <= {recent_addr_q[RecentLines-2:0], stage_entry_q.addr};
    end
  end

  // ==========================================================================
  // Region end
  // ==========================================================================

  // The end hint that returns the depth to zero is registered, so it meets
  // the retire of its own cycle in the stage, and that retire still belongs
  // to the region. Mode and enable are taken from the hint's cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_end_q     <= 1'b0;
      region_mark_ok_q <= 1'b0;
    end else begin
      region_end_q     <= hint_fire && hint_i.is_end && (hint_depth_q == HintDepthWidth'(1));
      region_mark_ok_q <= (mode_i == RecHinted) && rec_active_i;
    end
  end

  assign hinted_push = pushed && stage_hinted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_recorded_q <= 1'b0;
    end else if (region_end_q) begin
      region_recorded_q <= 1'b0;
    end else if (hinted_push) begin
      region_recorded_q <= 1'b1;
    end
  end

  // The mark rides on the last recorded record: the one pushed now, else the
  // FIFO tail. With the FIFO empty, or its last record leaving now, the
  // combiner takes the mark directly.
  assign mark_fire = region_end_q && region_mark_ok_q && (region_recorded_q || hinted_push);
  assign mark_on_push = mark_fire && pushed;
  assign mark_on_tail = mark_fire && !pushed && (fifo_count != '0);
  assign mark_o       = mark_fire && !pushed
                     && ((fifo_count == '0) || ((fifo_count == FifoCountWidth'(1)) && popped));

  // ==========================================================================
  // Record FIFO
  // ==========================================================================

  assign popped = rec_valid_o && rec_ready_i;

  always_comb begin
    push_entry      = stage_entry_q;
    push_entry.mark = mark_on_push;
    mark_bits       = '0;
    mark_bits.mark  = 1'b1;
  end

  // A tail mark written while that entry leaves is lost in the FIFO, and
  // mark_o carries it instead
  dpf_fifo #(
    .T      (rec_entry_t),
    .Depth  (FifoDepth),
    .TailSet(1'b1)
  ) u_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (push_valid),
    .in_ready_o (push_ready),
    .in_data_i  (push_entry),
    .out_valid_o(rec_valid_o),
    .out_ready_i(rec_ready_i),
    .out_data_o (rec_o),
    .count_o    (fifo_count),
    .tail_set_i (mark_on_tail),
    .tail_bits_i(mark_bits)
  );

  assign idle_o = !stage_valid_q && (fifo_count == '0);

  // ==========================================================================
  // Counter pulses
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q <= '0;
    end else begin
      cnt_q.records    <= pushed;
      cnt_q.dropped    <= dropped;
      cnt_q.duplicates <= stage_valid_q && !stage_gated_q && duplicate;
      cnt_q.gated      <= stage_valid_q && stage_gated_q;
    end
  end

  assign cnt_o = cnt_q;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  a_one_outcome: assert property (@(posedge clk_i) disable iff (!rst_ni)
    retire_fire |-> ##2 $onehot({cnt_q.records, cnt_q.dropped, cnt_q.duplicates, cnt_q.gated}))
    else $error("dpf_rec: captured retire without exactly one outcome");
  a_no_outcome: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !retire_fire |-> ##2 cnt_q == '0)
    else $error("dpf_rec: outcome counted without a captured retire");
  a_mark_one_way: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mark_fire |-> $onehot({mark_on_push, mark_on_tail && !mark_o, mark_o}))
    else $error("dpf_rec: region-end mark not carried exactly once");
  a_mark_direct_empty: assert property (@(posedge clk_i) disable iff (!rst_ni)
    mark_o |-> !rec_valid_o || (popped && (fifo_count == FifoCountWidth'(1))))
    else $error("dpf_rec: direct mark with records left behind it");
  a_fifo_head_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rec_valid_o && !rec_ready_i |=> rec_valid_o && ($past(rec_o.addr) == rec_o.addr))
    else $error("dpf_rec: FIFO head changed before it was popped");
`endif

  // verilog_format: on
endmodule
