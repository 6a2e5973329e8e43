// ============================================================================
// dpf_idx_array_way.sv : Index array pending entries of one way
// ============================================================================

module dpf_idx_array_way
  import dpf_pkg::*;
#(
  parameter int unsigned PendDepth = 2
) (
  input  logic                       clk_i,
  input  idx_entry_t                 next_data_i,
  input  logic       [PendDepth-1:0] pend_load_i,
  input  logic                       pend_shift_i,
  output idx_entry_t                 pend_data_o,
  input  idx_entry_t                 ram_data_i,
  input  logic                       ram_use_i,
  input  logic       [PendDepth-1:0] pend_use_i,
  output idx_entry_t                 row_data_o
);

  // ==========================================================================
  // Pending entries, oldest first
  // ==========================================================================

  idx_entry_t [PendDepth-1:0] pend_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < PendDepth; p++) begin
      if (pend_load_i[p]) begin
        pend_q[p] <= next_data_i;
      end else if (pend_shift_i && p + 1 < PendDepth) begin
        pend_q[p] <= pend_q[(p+1)%PendDepth];
      end
    end
  end

  assign pend_data_o = pend_q[0];

  // Entry with pending writes merged
  always_comb begin
    row_data_o = ram_use_i ? ram_data_i : '0;
    for (int unsigned p = 0; p < PendDepth; p++) begin
      row_data_o = row_data_o | (pend_use_i[p] ? pend_q[p] : '0);
    end
  end

endmodule
