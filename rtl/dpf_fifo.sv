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

  // A push in a flush cycle is lost although the caller sees in_ready_o,
  // because the flush wins.
  a_flush_no_push: assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_i |-> !in_valid_i)
    else $error("dpf_fifo: push offered during a flush");

  // A push into a full FIFO is refused and not flagged here, because the
  // recorder drops records that way. Callers that must not overflow check
  // their own room.
  a_head_held: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
    else $error("dpf_fifo: head changed before it was popped");
`endif

  // verilog_format: on
endmodule
