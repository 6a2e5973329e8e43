// ============================================================================
// tb_sram_model.sv : Shared behaviour of the one-port RAM models
// ============================================================================

// Read data changes only on an access, and a write leaves it unknown, as the
// RAM wrapper's flop array does. An unknown enable, write enable or address
// in an access makes the read data unknown, and the whole array as well when
// a write may happen, so that an X that reaches a macro shows up in simulation.
module tb_sram_model #(
  parameter  int unsigned Rows      = 64,
  parameter  int unsigned Width     = 21,
  localparam int unsigned AddrWidth = $clog2(Rows)
) (
  input  logic                 clk,
  input  logic                 ce_in,
  input  logic                 we_in,
  input  logic [AddrWidth-1:0] addr_in,
  input  logic [    Width-1:0] wd_in,
  output logic [    Width-1:0] rd_out
);

  logic [Width-1:0] mem[Rows];

  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown(we_in))) begin
      for (int unsigned row = 0; row < Rows; row++) begin
        mem[row] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in && $isunknown(addr_in)) begin
      if (we_in) begin
        for (int unsigned row = 0; row < Rows; row++) begin
          mem[row] <= 'x;
        end
      end
      rd_out <= 'x;
    end else if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
