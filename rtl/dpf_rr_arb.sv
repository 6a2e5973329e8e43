// ============================================================================
// dpf_rr_arb.sv : Round-robin arbiter
// ============================================================================

// A grant that is not taken keeps its priority, because the pointer moves
// only with advance_i.
module dpf_rr_arb #(
  parameter  int unsigned N        = 4,
  localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [       N-1:0] req_i,
  input  logic                advance_i,
  output logic [       N-1:0] gnt_o,
  output logic [IdxWidth-1:0] gnt_idx_o,
  output logic                valid_o
);

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      gnt_idx_o = gnt_idx_o | (gnt_o[i] ? IdxWidth'(i) : '0);
    end
  end

  // ==========================================================================
  // Grant
  // ==========================================================================

  if (N == 1) begin : g_single
    // A single requester is granted whenever it asks
    logic unused_advance;

    assign valid_o        = req_i[0];
    assign gnt_o          = req_i;
    assign unused_advance = advance_i;
  end else begin : g_multi
    logic [       N-1:0] mask_q;
    logic [       N-1:0] req_masked;
    logic                masked_found;
    logic [       N-1:0] gnt_masked;
    logic [IdxWidth-1:0] idx_masked;
    logic [       N-1:0] gnt_plain;
    logic [IdxWidth-1:0] idx_plain;
    logic [       N-1:0] mask_next;
    logic                unused_index;

    assign req_masked = req_i & mask_q;

    // Lowest set bit, masked requests first
    dpf_first_set #(
      .Width(N)
    ) u_masked (
      .bits_i (req_masked),
      .found_o(masked_found),
      .first_o(gnt_masked),
      .index_o(idx_masked)
    );

    dpf_first_set #(
      .Width(N)
    ) u_plain (
      .bits_i (req_i),
      .found_o(valid_o),
      .first_o(gnt_plain),
      .index_o(idx_plain)
    );

    assign gnt_o        = masked_found ? gnt_masked : gnt_plain;
    assign unused_index = ^{idx_masked, idx_plain};

    // Requesters above the granted one keep priority
    assign mask_next    = ~((gnt_o << 1) - 1'b1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask_q <= '1;
      end else if (advance_i && valid_o) begin
        mask_q <= (mask_next == '0) ? '1 : mask_next;
      end
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Grants passing a held request
  logic [N-1:0][IdxWidth:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!req_i[i] || gnt_o[i]) begin
          passed_q[i] <= '0;
        end else if (advance_i && valid_o) begin
          passed_q[i] <= passed_q[i] + 1'b1;
        end
      end
    end
  end

  // verilog_format: off
  a_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(gnt_o))
    else $error("dpf_rr_arb: grant not one-hot");
  a_grant_requested: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (gnt_o & ~req_i) == '0)
    else $error("dpf_rr_arb: grant without request");
  a_progress: assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> gnt_o != '0)
    else $error("dpf_rr_arb: requests without a grant");
  for (genvar i = 0; i < N; i++) begin : g_fair
    a_fair_wait: assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(passed_q[i]) < N)
      else $error("dpf_rr_arb: request %0d passed over by %0d grants", i, N);
  end
`endif

  // verilog_format: on
endmodule
