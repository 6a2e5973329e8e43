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

  // ==========================================================================
  // LRU ages
  // ==========================================================================

  dpf_idx_array_ages #(
    .Cfg(Cfg)
  ) u_ages (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .row_one_i   (row_one_i),
    .ages_write_i(ages_write_i),
    .next_ages_i (next_ages_i),
    .row_ages_o  (row_ages_o)
  );

  // ==========================================================================
  // Pending rows, one way per slice
  // ==========================================================================

  for (genvar w = 0; w < IndexWays; w++) begin : g_way
    dpf_idx_array_way #(
      .PendDepth(PendDepth)
    ) u_way (
      .clk_i       (clk_i),
      .next_data_i (next_data_i[w]),
      .pend_load_i (pend_load_i),
      .pend_shift_i(pend_shift_i),
      .pend_data_o (pend_data_o[w]),
      .ram_data_i  (ram_data_i[w]),
      .ram_use_i   (ram_use_i),
      .pend_use_i  (pend_use_i),
      .row_data_o  (row_data_o[w])
    );
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  a_one_load: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(pend_load_i))
    else $error("dpf_idx_array_data: one write loaded into two pending rows");

  // verilog_format: on
`endif

endmodule
