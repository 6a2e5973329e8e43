// ============================================================================
// dpf_pfq_filter_bank.sv : Recent-prefetch filter sets of one bank
// ============================================================================

module dpf_pfq_filter_bank
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t    Cfg    = DefaultCfg,
  parameter int unsigned Reads  = TrigLanes + NumLlcPorts,
  parameter int unsigned Writes = NumLlcPorts,
  parameter int unsigned Banks  = 4,
  parameter int unsigned Bank   = 0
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
  localparam int unsigned FoldWidth = SetWidth + TagBits;
  localparam int unsigned BankSets = Sets / Banks;
  localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned LocalShift = $clog2(BankSets);
  localparam int unsigned LocalWidth = (BankSets > 1) ? LocalShift : 1;

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [LocalWidth-1:0] local_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [FoldWidth-1:0] hash_bits_t;

  // XOR fold of the line, with the core in the top tag bits. Keeping the core
  // away from the low line bits avoids aliasing {c, X + c} patterns.
  function automatic hash_bits_t filter_hash(core_id_t core, line_addr_t addr);
    hash_bits_t hash;
    hash = '0;
    for (int unsigned i = 0; i < LineAddrWidth; i++) begin
      hash[i%FoldWidth] ^= addr[i];
    end
    hash[FoldWidth-1-:CoreIdWidth] ^= core;
    return hash;
  endfunction

  // The bank holds the sets whose top index bits equal its number
  function automatic logic own_set(set_t set);
    return (32'(set) >> LocalShift) == Bank;
  endfunction

  function automatic local_t local_set(set_t set);
    return local_t'(32'(set) & (BankSets - 1));
  endfunction

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic       [BankSets-1:0][Ways-1:0] valid_q;
  tag_t       [BankSets-1:0][Ways-1:0] tag_q;
  way_t       [BankSets-1:0]           next_way_q;

  // ==========================================================================
  // Reads
  // ==========================================================================

  hash_bits_t [   Reads-1:0]           rd_hash;

  always_comb begin
    for (int unsigned r = 0; r < Reads; r++) begin
      logic   [Ways-1:0] way_hit;
      local_t            rd_set;
      rd_hash[r] = filter_hash(rd_core_i[r], rd_addr_i[r]);
      rd_set     = local_set(rd_hash[r][SetWidth-1:0]);
      for (int unsigned w = 0; w < Ways; w++) begin
        way_hit[w] = valid_q[rd_set][w] && (tag_q[rd_set][w] == rd_hash[r][FoldWidth-1:SetWidth]);
      end
      rd_hit_o[r] = own_set(rd_hash[r][SetWidth-1:0]) && (|way_hit);
    end
  end

  // ==========================================================================
  // Inserts
  // ==========================================================================

  // A second insert into the same set takes the way after the first one
  hash_bits_t [Writes-1:0] wr_hash;
  local_t     [Writes-1:0] wr_set;
  logic       [Writes-1:0] wr_own;
  way_t       [Writes-1:0] wr_way;
  logic       [Writes-1:0] wr_same_set;

  always_comb begin
    for (int unsigned i = 0; i < Writes; i++) begin
      wr_hash[i]     = filter_hash(wr_core_i[i], wr_addr_i[i]);
      wr_set[i]      = local_set(wr_hash[i][SetWidth-1:0]);
      wr_own[i]      = own_set(wr_hash[i][SetWidth-1:0]);
      wr_same_set[i] = 1'b0;
      for (int unsigned j = 0; j < i; j++) begin
        if (wr_valid_i[j] && (wr_hash[j][SetWidth-1:0] == wr_hash[i][SetWidth-1:0])) begin
          wr_same_set[i] = 1'b1;
        end
      end
      wr_way[i] = next_way_q[wr_set[i]] + way_t'(wr_same_set[i]);
    end
  end

  // Each entry takes a one-hot AND-OR of its own tag and the two inserts, so
  // that a tag bit maps to one gate instead of a mux per port
  logic [BankSets-1:0][Ways-1:0][Writes-1:0] wr_entry;
  logic [BankSets-1:0][Ways-1:0]             entry_keep;
  tag_t [BankSets-1:0][Ways-1:0]             tag_d;

  always_comb begin
    for (int unsigned set = 0; set < BankSets; set++) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        for (int unsigned i = 0; i < Writes; i++) begin
          wr_entry[set][w][i] = wr_valid_i[i] && !clear_i && wr_own[i] &&
                                (wr_set[i] == local_t'(set)) && (wr_way[i] == way_t'(w));
        end
        entry_keep[set][w] = !(|wr_entry[set][w]);
        tag_d[set][w]      = {TagBits{entry_keep[set][w]}} & tag_q[set][w];
        for (int unsigned i = 0; i < Writes; i++) begin
          tag_d[set][w] = tag_d[set][w] |
                          ({TagBits{wr_entry[set][w][i]}} & wr_hash[i][FoldWidth-1:SetWidth]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      next_way_q <= '0;
    end else if (clear_i) begin
      valid_q <= '0;
    end else begin
      for (int unsigned set = 0; set < BankSets; set++) begin
        for (int unsigned w = 0; w < Ways; w++) begin
          valid_q[set][w] <= valid_q[set][w] || !entry_keep[set][w];
        end
      end
      for (int unsigned i = 0; i < Writes; i++) begin
        if (wr_valid_i[i] && wr_own[i]) begin
          next_way_q[wr_set[i]] <= wr_way[i] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    tag_q <= tag_d;
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  for (genvar i = 0; i < Writes; i++) begin : g_write_checks
    a_insert_lands: assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_valid_i[i] && wr_own[i] && !clear_i |=>
        valid_q[$past(wr_set[i])][$past(wr_way[i])] &&
        tag_q[$past(wr_set[i])][$past(wr_way[i])] == $past(wr_hash[i][FoldWidth-1:SetWidth]))
      else $error("dpf_pfq_filter_bank: inserted entry not held");
  end

  a_distinct_entries: assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_valid_i[0] && wr_valid_i[1] |->
      (wr_hash[0][SetWidth-1:0] != wr_hash[1][SetWidth-1:0]) || (wr_way[0] != wr_way[1]))
    else $error("dpf_pfq_filter_bank: two inserts into one entry");

  a_clear: assert property (@(posedge clk_i) disable iff (!rst_ni)
    clear_i |=> valid_q == '0)
    else $error("dpf_pfq_filter_bank: entries left after a clear");

  if (BankSets * Banks != Sets || Bank >= Banks || (1 << BankWidth) != Banks)
  begin : g_bank_check
    $error("dpf_pfq_filter_bank: sets must split evenly over a power-of-two count of banks");
  end
`endif

  // verilog_format: on
endmodule
