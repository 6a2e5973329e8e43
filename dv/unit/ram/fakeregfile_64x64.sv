// ============================================================================
// fakeregfile_64x64.sv : Simulation model of the ASAP7 register file
// ============================================================================

module fakeregfile_64x64 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 5:0] raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 5:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);

  tb_regfile_model #(
    .Rows (32'd64),
    .Width(32'd64),
    .Kind (dpf_ram_model_pkg::Regfile64x64)
  ) u_model (
    .rclk     (rclk),
    .ren_in   (ren_in),
    .raddr_in (raddr_in),
    .rdata_out(rdata_out),
    .wclk     (wclk),
    .wen_in   (wen_in),
    .waddr_in (waddr_in),
    .wdata_in (wdata_in),
    .wmask_in (wmask_in)
  );

endmodule
