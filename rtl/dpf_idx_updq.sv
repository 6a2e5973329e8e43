// ============================================================================
// dpf_idx_updq.sv : Bank update queue with per-array oldest pick
// ============================================================================

module dpf_idx_updq
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg      = DefaultCfg,
  localparam int unsigned Depth    = Cfg.UpdQueueDepth,
  localparam int unsigned Rows     = index_rows(Cfg),
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   clear_i,
  input  logic      [UpdLanes-1:0]               push_i,
  input  upd_cand_t [UpdLanes-1:0]               push_cand_i,
  input  logic      [UpdLanes-1:0]               push_parity_i,
  input  logic      [UpdLanes-1:0][RowWidth-1:0] push_row_i,
  output logic      [UpdLanes-1:0]               push_drop_o,
  output logic      [         1:0]               pop_valid_o,
  output logic      [         1:0]               pop_pair_o,
  output upd_cand_t [         1:0]               pop_first_o,
  output upd_cand_t [         1:0]               pop_second_o,
  output logic      [         1:0][RowWidth-1:0] pop_row_o,
  input  logic      [         1:0]               pop_take_i
);

  // ==========================================================================
  // Storage
  // ==========================================================================

  typedef logic [Depth-1:0] slot_vec_t;
  typedef logic [RowWidth-1:0] row_t;

  slot_vec_t                valid_q;
  slot_vec_t [   Depth-1:0] older_q;
  logic      [   Depth-1:0] parity_q;
  row_t      [   Depth-1:0] row_q;

  // ==========================================================================
  // Slot allocation
  // ==========================================================================

  slot_vec_t [UpdLanes-1:0] free_slot;
  slot_vec_t [UpdLanes-1:0] lane_slot;
  slot_vec_t                push_slots;

  // Nth lowest free slot
  always_comb begin
    slot_vec_t remaining;
    remaining = ~valid_q;
    for (int unsigned k = 0; k < UpdLanes; k++) begin
      free_slot[k] = remaining & ~(remaining - 1'b1);
      remaining    = remaining & ~free_slot[k];
    end
  end

  always_comb begin
    int unsigned rank;
    rank       = 0;
    push_slots = '0;
    for (int unsigned l = 0; l < UpdLanes; l++) begin
      lane_slot[l]   = '0;
      push_drop_o[l] = 1'b0;
      if (push_i[l] && !clear_i) begin
        lane_slot[l]   = free_slot[rank];
        push_drop_o[l] = (free_slot[rank] == '0);
        rank           = rank + 1;
      end
      push_slots = push_slots | lane_slot[l];
    end
  end

  // ==========================================================================
  // Selection per array
  // ==========================================================================

  slot_vec_t [1:0] first_sel;
  slot_vec_t [1:0] second_sel;

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      slot_vec_t eligible;
      slot_vec_t same_set;
      row_t      first_row;

      for (int unsigned i = 0; i < Depth; i++) begin
        eligible[i] = valid_q[i] && (parity_q[i] == 1'(p));
      end
      for (int unsigned i = 0; i < Depth; i++) begin
        first_sel[p][i] = eligible[i] && ((older_q[i] & eligible) == '0);
      end

      first_row = '0;
      for (int unsigned i = 0; i < Depth; i++) begin
        first_row = first_row | (first_sel[p][i] ? row_q[i] : '0);
      end

      for (int unsigned i = 0; i < Depth; i++) begin
        same_set[i] = eligible[i] && !first_sel[p][i] && (row_q[i] == first_row);
      end
      for (int unsigned i = 0; i < Depth; i++) begin
        second_sel[p][i] = same_set[i] && ((older_q[i] & same_set) == '0);
      end

      pop_valid_o[p] = (eligible != '0) && !clear_i;
      pop_pair_o[p]  = (same_set != '0);
      pop_row_o[p]   = first_row;
    end
  end

  // ==========================================================================
  // Valid and age state
  // ==========================================================================

  // Same-cycle push order
  function automatic logic pushed_before(core_id_t a, core_id_t b, int unsigned lane_a,
                                         int unsigned lane_b);
    return (a < b) || ((a == b) && (lane_a < lane_b));
  endfunction

  slot_vec_t popped;

  always_comb begin
    popped = '0;
    for (int unsigned p = 0; p < 2; p++) begin
      if (pop_take_i[p]) begin
        popped = popped | first_sel[p] | (pop_pair_o[p] ? second_sel[p] : '0);
      end
    end
  end

  slot_vec_t [Depth-1:0] older_d;

  always_comb begin
    older_d = older_q;

    // New entries youngest
    for (int unsigned j = 0; j < Depth; j++) begin
      if (push_slots[j]) begin
        for (int unsigned i = 0; i < Depth; i++) begin
          older_d[i][j] = 1'b0;
        end
      end
    end

    for (int unsigned l = 0; l < UpdLanes; l++) begin
      for (int unsigned i = 0; i < Depth; i++) begin
        if (lane_slot[l][i]) begin
          older_d[i] = valid_q;
          for (int unsigned m = 0; m < UpdLanes; m++) begin
            for (int unsigned j = 0; j < Depth; j++) begin
              if (m != l && lane_slot[m][j]) begin
                older_d[i][j] = pushed_before(push_cand_i[m].core, push_cand_i[l].core, m, l);
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      older_q <= '0;
    end else begin
      valid_q <= clear_i ? '0 : ((valid_q & ~popped) | push_slots);
      older_q <= older_d;
    end
  end

  // Set of each slot
  logic [Depth-1:0] parity_d;
  row_t [Depth-1:0] row_d;

  always_comb begin
    parity_d = '0;
    row_d    = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      for (int unsigned l = 0; l < UpdLanes; l++) begin
        parity_d[i] = parity_d[i] | (lane_slot[l][i] && push_parity_i[l]);
        row_d[i]    = row_d[i] | (lane_slot[l][i] ? push_row_i[l] : '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Depth; i++) begin
      if (push_slots[i]) begin
        parity_q[i] <= parity_d[i];
        row_q[i]    <= row_d[i];
      end
    end
  end

  // Payload, kept apart so that its wide selects are mapped with the slot and
  // pop selects as plain inputs
  dpf_idx_updq_store #(
    .Cfg(Cfg)
  ) u_store (
    .clk_i       (clk_i),
    .push_slot_i (lane_slot),
    .push_cand_i (push_cand_i),
    .first_sel_i (first_sel),
    .second_sel_i(second_sel),
    .first_o     (pop_first_o),
    .second_o    (pop_second_o)
  );

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  a_pop_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_take_i[0] |-> pop_valid_o[0])
    else $error("dpf_idx_updq: pop of array 0 without an entry");

  a_pop_valid_odd: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_take_i[1] |-> pop_valid_o[1])
    else $error("dpf_idx_updq: pop of array 1 without an entry");

  a_first_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(first_sel[0]) && $onehot0(first_sel[1]))
    else $error("dpf_idx_updq: oldest entry not unique");

  a_second_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(second_sel[0]) && $onehot0(second_sel[1]))
    else $error("dpf_idx_updq: merge partner not unique");

  a_push_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (push_slots & valid_q) == '0)
    else $error("dpf_idx_updq: push into an occupied slot");

  a_clear_empty: assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |=> valid_q == '0)
    else $error("dpf_idx_updq: entry kept through a clear");

  a_drop_full: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (push_drop_o != '0) |-> ($countones(push_slots) + $countones(valid_q)) == Depth)
    else $error("dpf_idx_updq: drop with a free slot");
`endif

  // verilog_format: on
endmodule
