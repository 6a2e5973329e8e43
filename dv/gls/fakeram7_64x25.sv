// ============================================================================
// fakeram7_64x25.sv : Simulation model of the ASAP7 one-port RAM
// ============================================================================

module fakeram7_64x25 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 5:0] addr_in,
  input  logic [24:0] wd_in,
  output logic [24:0] rd_out
);

  tb_sram_model #(
    .Rows (32'd64),
    .Width(32'd25)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule
