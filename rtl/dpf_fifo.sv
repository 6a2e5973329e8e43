// ============================================================================
// dpf_fifo.sv : Flop-based FIFO
// ============================================================================

module dpf_fifo #(
  parameter  type         T          = logic,
  parameter  int unsigned Depth      = 4,
  parameter  bit          TailSet    = 1'b0,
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
  output logic [CountWidth-1:0] count_o,
  // Left open unless TailSet is set
  input  logic                  tail_set_i = 1'b0,
  input  T                      tail_bits_i = '0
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

  // Bits ORed into the newest entry
  logic                tail_set;
  logic [PtrWidth-1:0] tail_ptr;

  if (TailSet) begin : g_tail_set
    assign tail_set = tail_set_i;
    assign tail_ptr = (wr_ptr_q == '0) ? PtrWidth'(Depth - 1) : wr_ptr_q - 1'b1;
  end else begin : g_no_tail_set
    logic unused_tail;

    assign tail_set    = 1'b0;
    assign tail_ptr    = '0;
    assign unused_tail = ^{tail_set_i, tail_bits_i};
  end

  // Storage
  // Bits set on an entry that is popped in the same cycle are lost
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
    if (tail_set) begin
      mem_q[tail_ptr] <= T'(mem_q[tail_ptr] | tail_bits_i);
    end
  end

`ifndef SYNTHESIS
  // Assertions
  // verilog_format: off

  // A push into a full FIFO is refused and not flagged here, because the
  // recorder drops records that way. Callers that must not overflow check
  // their own room.

  // A push in a flush cycle is lost although the caller sees in_ready_o,
  // because the flush wins.
  a_flush_no_push: assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_i |-> !in_valid_i)
    else $error("dpf_fifo: push offered during a flush");

  // Head held until popped
  if (TailSet) begin : g_tail_checks
    logic head_set;

    assign head_set = tail_set_i && (count_q == CountWidth'(1));

    a_tail_set_held: assert property (@(posedge clk_i) disable iff (!rst_ni)
      tail_set_i |-> out_valid_o && !flush_i)
      else $error("dpf_fifo: tail bits set on an empty or flushed FIFO");
    a_head_held: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      out_valid_o && !out_ready_i |=> out_valid_o &&
        (out_data_o == T'($past(out_data_o) | ($past(head_set) ? $past(tail_bits_i) : T'('0)))))
      else $error("dpf_fifo: head changed before it was popped");
  end else begin : g_head_checks
    a_head_held: assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
      else $error("dpf_fifo: head changed before it was popped");
  end
`endif

  // verilog_format: on
endmodule
