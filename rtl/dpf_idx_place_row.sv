// ============================================================================
// dpf_idx_place_row.sv : Index row data selects of the placement
// ============================================================================

module dpf_idx_place_row
  import dpf_pkg::*;
(
  input  idx_entry_t [IndexWays-1:0] row_data_i,
  input  idx_entry_t                 first_i,
  input  idx_entry_t                 second_i,
  input  logic       [IndexWays-1:0] keep_i,
  input  logic       [IndexWays-1:0] put_first_i,
  input  logic       [IndexWays-1:0] put_second_i,
  input  logic       [IndexWays-1:0] clear_i,
  input  logic       [IndexWays-1:0] read_one_i,
  input  logic       [IndexWays-1:0] second_one_i,
  input  logic                       second_on_first_i,
  output idx_entry_t [IndexWays-1:0] next_data_o,
  output idx_entry_t                 read_entry_o,
  output idx_entry_t                 second_victim_o
);

  // Next row, the way selects being one-hot
  always_comb begin
    for (int unsigned w = 0; w < IndexWays; w++) begin
      next_data_o[w] = (keep_i[w] ? row_data_i[w] : '0) | (put_first_i[w] ? first_i : '0) |
                       (put_second_i[w] ? second_i : '0);
      if (clear_i[w]) begin
        next_data_o[w].valid = 1'b0;
        next_data_o[w].dirty = 1'b0;
      end
    end
  end

  // Entries as read
  idx_entry_t second_read;

  always_comb begin
    read_entry_o = '0;
    second_read  = '0;
    for (int unsigned w = 0; w < IndexWays; w++) begin
      read_entry_o = read_entry_o | (read_one_i[w] ? row_data_i[w] : '0);
      second_read  = second_read | (second_one_i[w] ? row_data_i[w] : '0);
    end
    second_victim_o = second_on_first_i ? first_i : second_read;
  end

endmodule
