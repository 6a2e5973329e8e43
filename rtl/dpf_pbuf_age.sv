// ============================================================================
// dpf_pbuf_age.sv : Buffer bank allocation order and victim choice
// ============================================================================

module dpf_pbuf_age #(
  parameter int unsigned Lines = 16
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic [Lines-1:0] invalid_i,
  input  logic [Lines-1:0] valid_i,
  input  logic [Lines-1:0] matched_i,
  input  logic [Lines-1:0] unlinked_i,
  input  logic             alloc_i,
  output logic [Lines-1:0] victim_o,
  output logic             found_o
);

  // ==========================================================================
  // Allocation order
  // ==========================================================================

  // One bit per pair i < j, set while line i was allocated before line j
  localparam int unsigned PairCount = (Lines * (Lines - 1)) / 2;
  localparam int unsigned PairWidth = (PairCount > 0) ? PairCount : 1;

  function automatic int unsigned pair_index(int unsigned i, int unsigned j);
    return (i * (2 * Lines - i - 1)) / 2 + (j - i - 1);
  endfunction

  logic [PairWidth-1:0] older_q;
  logic [PairWidth-1:0] older_d;
  logic [    Lines-1:0] candidate;
  logic [    Lines-1:0] oldest;
  logic [    Lines-1:0] stale;
  logic [    Lines-1:0] oldest_stale;

  function automatic logic older(logic [PairWidth-1:0] order, int unsigned i, int unsigned j);
    if (i < j) begin
      return order[pair_index(i, j)];
    end
    return !order[pair_index(j, i)];
  endfunction

  // Lowest set bit, each bit against a reduction of the bits below it
  function automatic logic [Lines-1:0] first_set(logic [Lines-1:0] mask);
    logic [Lines-1:0] result;
    logic [Lines-1:0] below;
    for (int unsigned i = 0; i < Lines; i++) begin
      below     = mask & ~({Lines{1'b1}} << i);
      result[i] = mask[i] && (below == '0);
    end
    return result;
  endfunction

  // ==========================================================================
  // Victim choice
  // ==========================================================================

  // Unmatched valid lines only, matched ones are freed this cycle anyway.
  // Lines whose stream was killed or whose context was reallocated go before
  // lines of live streams, each group oldest first.
  assign candidate = valid_i & ~matched_i;
  assign stale     = candidate & unlinked_i;

  always_comb begin
    for (int unsigned i = 0; i < Lines; i++) begin
      oldest[i]       = candidate[i];
      oldest_stale[i] = stale[i];
      for (int unsigned j = 0; j < Lines; j++) begin
        if (j != i && candidate[j] && !older(older_q, i, j)) begin
          oldest[i] = 1'b0;
        end
        if (j != i && stale[j] && !older(older_q, i, j)) begin
          oldest_stale[i] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (|invalid_i) begin
      victim_o = first_set(invalid_i);
    end else if (|stale) begin
      victim_o = oldest_stale;
    end else if (|candidate) begin
      victim_o = oldest;
    end else begin
      victim_o = first_set(valid_i & matched_i);
    end
  end

  assign found_o = |(invalid_i | valid_i);

  // ==========================================================================
  // Order update
  // ==========================================================================

  // The new line becomes the youngest
  always_comb begin
    older_d = older_q;
    if (alloc_i) begin
      for (int unsigned i = 0; i < Lines; i++) begin
        for (int unsigned j = i + 1; j < Lines; j++) begin
          if (victim_o[i]) begin
            older_d[pair_index(i, j)] = 1'b0;
          end else if (victim_o[j]) begin
            older_d[pair_index(i, j)] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '1;
    end else begin
      older_q <= older_d;
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  a_victim_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) found_o |-> $onehot(victim_o))
  else $error("dpf_pbuf_age: victim is not one-hot");

  a_oldest_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|candidate) |-> $onehot(oldest))
  else $error("dpf_pbuf_age: allocation order is not total");

  a_stale_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|stale) |-> $onehot(oldest_stale))
  else $error("dpf_pbuf_age: allocation order of unlinked lines is not total");
`endif

  // verilog_format: on
endmodule
