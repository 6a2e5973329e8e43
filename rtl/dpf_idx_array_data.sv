// ============================================================================
// dpf_idx_array_data.sv : Index array pending rows and LRU ages
// ============================================================================

module dpf_idx_array_data
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg       = DefaultCfg,
  parameter  int unsigned PendDepth = 2,
  localparam int unsigned Rows      = index_rows(Cfg)
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  logic       [     Rows-1:0]                  row_one_i,
  input  logic                                        ages_write_i,
  input  logic       [IndexWays-1:0][LruAgeWidth-1:0] next_ages_i,
  output logic       [IndexWays-1:0][LruAgeWidth-1:0] row_ages_o,
  input  idx_entry_t [IndexWays-1:0]                  next_data_i,
  input  logic       [PendDepth-1:0]                  pend_load_i,
  input  logic                                        pend_shift_i,
  output idx_entry_t [IndexWays-1:0]                  pend_data_o,
  input  idx_entry_t [IndexWays-1:0]                  ram_data_i,
  input  logic                                        ram_use_i,
  input  logic       [PendDepth-1:0]                  pend_use_i,
  output idx_entry_t [IndexWays-1:0]                  row_data_o
);

  typedef idx_entry_t [IndexWays-1:0] row_data_t;
  typedef logic [IndexWays-1:0][LruAgeWidth-1:0] ages_t;

  function automatic ages_t ages_reset();
    ages_t ages;
    for (int unsigned w = 0; w < IndexWays; w++) begin
      ages[w] = LruAgeWidth'(w);
    end
    return ages;
  endfunction

  // ==========================================================================
  // LRU ages
  // ==========================================================================

  ages_t [Rows-1:0] ages_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < Rows; r++) begin
        ages_q[r] <= ages_reset();
      end
    end else begin
      for (int unsigned r = 0; r < Rows; r++) begin
        if (ages_write_i && row_one_i[r]) begin
          ages_q[r] <= next_ages_i;
        end
      end
    end
  end

  always_comb begin
    row_ages_o = '0;
    for (int unsigned r = 0; r < Rows; r++) begin
      row_ages_o = row_ages_o | (row_one_i[r] ? ages_q[r] : '0);
    end
  end

  // ==========================================================================
  // Pending rows, oldest first
  // ==========================================================================

  row_data_t [PendDepth-1:0] pend_q;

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

  // Row with pending writes merged
  always_comb begin
    row_data_o = ram_use_i ? ram_data_i : '0;
    for (int unsigned p = 0; p < PendDepth; p++) begin
      row_data_o = row_data_o | (pend_use_i[p] ? pend_q[p] : '0);
    end
  end

endmodule
