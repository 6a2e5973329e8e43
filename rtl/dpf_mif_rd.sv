// ============================================================================
// dpf_mif_rd.sv : Read slots and AXI read address channel
// ============================================================================

module dpf_mif_rd
  import dpf_pkg::*;
#(
  parameter int unsigned NumClients = 2,
  parameter int unsigned RdSlots    = 4,
  parameter int unsigned NumWrIds   = 16
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  logic        [NumClients-1:0]               accept_i,
  input  mif_queued_t [NumClients-1:0]               req_i,
  input  logic        [NumClients-1:0][NumWrIds-1:0] dep_i,
  output logic        [NumClients-1:0]               slot_free_o,
  input  logic        [  NumWrIds-1:0]               b_clear_i,
  output logic                                       ar_valid_o,
  output axi_ax_t                                    ar_o,
  input  logic                                       ar_ready_i
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned NumRdSlots = NumClients * RdSlots;
  localparam int unsigned RdSlotW = $clog2(NumRdSlots);

  typedef logic [NumWrIds-1:0] wr_vec_t;
  typedef logic [RdSlotW-1:0] slot_idx_t;

  // ==========================================================================
  // Slot choice
  // ==========================================================================

  // Reads are not ordered among themselves, so every waiting read sits in a
  // slot of its own and a blocked read never holds up a later one.
  logic        [NumRdSlots-1:0] slot_valid_q;
  mif_queued_t                  slot_q       [NumRdSlots];
  wr_vec_t                      slot_dep_q   [NumRdSlots];
  slot_idx_t                    slot_pick    [NumClients];
  logic        [NumRdSlots-1:0] cand;
  logic        [NumRdSlots-1:0] gnt;
  slot_idx_t                    sel;
  logic                         any_cand;
  logic                         ar_valid_q;
  axi_ax_t                      ar_q;
  logic                         ar_load;

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      slot_free_o[c] = 1'b0;
      slot_pick[c]   = '0;
      for (int i = RdSlots - 1; i >= 0; i--) begin
        if (!slot_valid_q[c*RdSlots+i]) begin
          slot_free_o[c] = 1'b1;
          slot_pick[c]   = RdSlotW'(c * RdSlots + i);
        end
      end
    end
    for (int unsigned i = 0; i < NumRdSlots; i++) begin
      cand[i] = slot_valid_q[i] && (slot_dep_q[i] == '0);
    end
  end

  dpf_rr_arb #(
    .N(NumRdSlots)
  ) u_rd_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (cand),
    .advance_i(ar_load),
    .gnt_o    (gnt),
    .gnt_idx_o(sel),
    .valid_o  (any_cand)
  );

  // ==========================================================================
  // Slots and read address register
  // ==========================================================================

  assign ar_load = (!ar_valid_q || ar_ready_i) && any_cand;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      ar_valid_q   <= 1'b0;
      for (int unsigned i = 0; i < NumRdSlots; i++) begin
        slot_dep_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NumRdSlots; i++) begin
        slot_dep_q[i] <= slot_dep_q[i] & ~b_clear_i;
      end
      for (int unsigned c = 0; c < NumClients; c++) begin
        if (accept_i[c]) begin
          slot_dep_q[slot_pick[c]] <= dep_i[c] & ~b_clear_i;
        end
      end
      if (ar_load) begin
        slot_valid_q[sel] <= 1'b0;
      end
      for (int unsigned c = 0; c < NumClients; c++) begin
        if (accept_i[c]) begin
          slot_valid_q[slot_pick[c]] <= 1'b1;
        end
      end
      if (ar_load) begin
        ar_valid_q <= 1'b1;
      end else if (ar_ready_i) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (accept_i[c]) begin
        slot_q[slot_pick[c]] <= req_i[c];
      end
    end
    if (ar_load) begin
      ar_q <= axi_ax_beat(slot_q[sel].id, slot_q[sel].addr, slot_q[sel].len);
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o       = ar_q;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_q && !ar_ready_i |=> ar_valid_q && $stable(ar_q))
  else $error("dpf_mif_rd: AR changed before ready");
  a_gnt_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt))
  else $error("dpf_mif_rd: more than one read slot granted");
  for (genvar c = 0; c < NumClients; c++) begin : g_client_checks
    a_accept_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni) accept_i[c] |-> slot_free_o[c])
    else $error("dpf_mif_rd: read accepted without a free slot");
  end
`endif

  // verilog_format: on
endmodule
