// ============================================================================
// dpf_ram_1r1w.sv : Two-port RAM wrapper, one read and one write
// ============================================================================

// Read data one cycle after the request. A read of the address written in the
// same cycle returns unknown data, as the register-file macros do, so callers
// forward around it.
module dpf_ram_1r1w #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 32,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 re_i,
  input  logic [AddrWidth-1:0] raddr_i,
  output logic [Width-1:0]     rdata_o,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] waddr_i,
  input  logic [Width-1:0]     wdata_i
);

  logic [Width-1:0] mem_q [Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      if (we_i && (waddr_i == raddr_i)) begin
        rdata_q <= 'x;
      end else begin
        rdata_q <= mem_q[raddr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  // Assertions
  a_raddr_range: assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < Depth)
    else $error("dpf_ram_1r1w: read address out of range");
  a_waddr_range: assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < Depth)
    else $error("dpf_ram_1r1w: write address out of range");
`endif

endmodule
