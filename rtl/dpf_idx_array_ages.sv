// ============================================================================
// dpf_idx_array_ages.sv : Index array LRU ages per row
// ============================================================================

module dpf_idx_array_ages
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg  = DefaultCfg,
  localparam int unsigned Rows = index_rows(Cfg)
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic [     Rows-1:0]                  row_one_i,
  input  logic                                  ages_write_i,
  input  logic [IndexWays-1:0][LruAgeWidth-1:0] next_ages_i,
  output logic [IndexWays-1:0][LruAgeWidth-1:0] row_ages_o
);

  typedef logic [IndexWays-1:0][LruAgeWidth-1:0] ages_t;

  function automatic ages_t ages_reset();
    ages_t ages;
    for (int unsigned w = 0; w < IndexWays; w++) begin
      ages[w] = LruAgeWidth'(w);
    end
    return ages;
  endfunction

  // ==========================================================================
  // Ages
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

  // Selected row
  always_comb begin
    row_ages_o = '0;
    for (int unsigned r = 0; r < Rows; r++) begin
      row_ages_o = row_ages_o | (row_one_i[r] ? ages_q[r] : '0);
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  a_row_one_hot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ages_write_i |-> $onehot(row_one_i))
    else $error("dpf_idx_array_ages: ages written to other than one row");

  // verilog_format: on
`endif

endmodule
