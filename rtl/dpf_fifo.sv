// ============================================================================
// dpf_fifo.sv : Flop-based FIFO
// ============================================================================

module dpf_fifo #(
  parameter  type         T          = logic,
  parameter  int unsigned Depth      = 4,
  localparam int unsigned PtrWidth   = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  flush_i,
  input  logic                  in_valid_i,
  output logic                  in_ready_o,
  input  T                      in_data_i,
  output logic                  out_valid_o,
  input  logic                  out_ready_i,
  output T                      out_data_o,
  output logic [CountWidth-1:0] count_o
);

  T                      mem_q    [Depth];
  logic [  PtrWidth-1:0] rd_ptr_q;
  logic [  PtrWidth-1:0] wr_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic                  push;
  logic                  pop;

  assign in_ready_o  = (count_q != CountWidth'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = mem_q[rd_ptr_q];
  assign count_o     = count_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else if (flush_i) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (32'(wr_ptr_q) == Depth - 1) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (32'(rd_ptr_q) == Depth - 1) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountWidth'(push) - CountWidth'(pop);
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  // verilog_format: off
  a_no_overflow: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(count_q) <= Depth)
    else $error("dpf_fifo: count above depth");
  a_out_stable: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i |=> out_valid_o)
    else $error("dpf_fifo: output valid dropped without pop");
  a_count_track: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    push && !pop |=> count_q == $past(count_q) + 1'b1)
    else $error("dpf_fifo: count did not follow push");
`endif

  // verilog_format: on
endmodule
