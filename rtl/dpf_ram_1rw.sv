// ============================================================================
// dpf_ram_1rw.sv : Single-port RAM wrapper
// ============================================================================

// One access per cycle, whole-word write, read data one cycle after the
// request. The contents are never reset, so callers keep valid bits in flops.
module dpf_ram_1rw #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 32,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 req_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  output logic [Width-1:0]     rdata_o
);

  logic [Width-1:0] mem_q [Depth];
  logic [Width-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
        rdata_q       <= 'x;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  // Assertions
  a_addr_range: assert property (@(posedge clk_i) req_i |-> 32'(addr_i) < Depth)
    else $error("dpf_ram_1rw: address out of range");
`endif

endmodule
