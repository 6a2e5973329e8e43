// ============================================================================
// dpf_pfq_filter.sv : Recent-prefetch filter with partial tags
// ============================================================================

module dpf_pfq_filter
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t    Cfg    = DefaultCfg,
  parameter int unsigned Reads  = TrigLanes + NumLlcPorts,
  parameter int unsigned Writes = NumLlcPorts,
  parameter int unsigned Banks  = 4
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    clear_i,
  input  core_id_t   [ Reads-1:0] rd_core_i,
  input  line_addr_t [ Reads-1:0] rd_addr_i,
  output logic       [ Reads-1:0] rd_hit_o,
  input  logic       [Writes-1:0] wr_valid_i,
  input  core_id_t   [Writes-1:0] wr_core_i,
  input  line_addr_t [Writes-1:0] wr_addr_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned Sets = Cfg.FilterSets;
  localparam int unsigned Ways = Cfg.FilterWays;
  localparam int unsigned TagBits = Cfg.FilterTagWidth;
  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1;
  localparam int unsigned WayWidth = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned FlopBits = Sets * Ways * (1 + TagBits) + Sets * WayWidth;

  // ==========================================================================
  // Banks
  // ==========================================================================

  // Every bank hashes each port itself and answers only for its own sets, so
  // a hit is the OR of the banks
  logic [Banks-1:0][Reads-1:0] bank_hit;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    dpf_pfq_filter_bank #(
      .Cfg   (Cfg),
      .Reads (Reads),
      .Writes(Writes),
      .Banks (Banks),
      .Bank  (b)
    ) u_bank (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .clear_i   (clear_i),
      .rd_core_i (rd_core_i),
      .rd_addr_i (rd_addr_i),
      .rd_hit_o  (bank_hit[b]),
      .wr_valid_i(wr_valid_i),
      .wr_core_i (wr_core_i),
      .wr_addr_i (wr_addr_i)
    );
  end

  always_comb begin
    rd_hit_o = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      rd_hit_o = rd_hit_o | bank_hit[b];
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  for (genvar r = 0; r < Reads; r++) begin : g_read_checks
    logic [Banks-1:0] answered;

    for (genvar b = 0; b < Banks; b++) begin : g_answer
      assign answered[b] = bank_hit[b][r];
    end

    a_one_bank: assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0(answered))
      else $error("dpf_pfq_filter: two banks answered one read");
  end

  if (FlopBits >= 4096) begin : g_size_check
    $error("dpf_pfq_filter: filter needs %0d bits, at least the 4,096-bit flop limit", FlopBits);
  end

  if ((1 << SetWidth) != Sets || (1 << WayWidth) != Ways) begin : g_pow2_check
    $error("dpf_pfq_filter: sets and ways must be powers of two");
  end
`endif

  // verilog_format: on
endmodule
