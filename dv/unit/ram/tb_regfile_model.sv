// ============================================================================
// tb_regfile_model.sv : Shared behaviour of the register file models
// ============================================================================

module tb_regfile_model
  import dpf_ram_model_pkg::*;
#(
  parameter  int unsigned                    Rows      = 32,
  parameter  int unsigned                    Width     = 46,
  parameter  dpf_ram_model_pkg::macro_kind_e Kind      = dpf_ram_model_pkg::Regfile32x46,
  localparam int unsigned                    AddrWidth = $clog2(Rows)
) (
  input  logic                 rclk,
  input  logic                 ren_in,
  input  logic [AddrWidth-1:0] raddr_in,
  output logic [    Width-1:0] rdata_out,
  input  logic                 wclk,
  input  logic                 wen_in,
  input  logic [AddrWidth-1:0] waddr_in,
  input  logic [    Width-1:0] wdata_in,
  input  logic [    Width-1:0] wmask_in
);

  logic [Width-1:0] mem[Rows];

  initial begin
    instances[Kind]++;
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read data changes only on a read. A read of the row written in the same
  // cycle returns unknown data.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= (wen_in && (waddr_in == raddr_in)) ? 'x : mem[raddr_in];
    end
  end

endmodule
