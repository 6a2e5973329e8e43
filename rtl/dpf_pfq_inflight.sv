// ============================================================================
// dpf_pfq_inflight.sv : In-flight table with folded-address match
// ============================================================================

module dpf_pfq_inflight
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg        = DefaultCfg,
  parameter  int unsigned Queries    = TrigLanes + NumLlcPorts,
  localparam int unsigned CountWidth = $clog2(Cfg.InflightMax + 1)
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  output logic          [ CountWidth-1:0] free_count_o,
  output inflight_idx_t [NumLlcPorts-1:0] free_idx_o,
  input  logic          [NumLlcPorts-1:0] alloc_valid_i,
  input  core_id_t      [NumLlcPorts-1:0] alloc_core_i,
  input  line_addr_t    [NumLlcPorts-1:0] alloc_addr_i,
  input  logic          [NumLlcPorts-1:0] line_valid_i,
  input  inflight_idx_t [NumLlcPorts-1:0] line_idx_i,
  input  pbuf_idx_t     [NumLlcPorts-1:0] line_i,
  input  line_addr_t    [    Queries-1:0] query_addr_i,
  output logic          [    Queries-1:0] query_hit_o,
  input  logic          [NumLlcPorts-1:0] rsp_valid_i,
  input  inflight_idx_t [NumLlcPorts-1:0] rsp_idx_i,
  output logic          [NumLlcPorts-1:0] rsp_hit_o,
  output core_id_t      [NumLlcPorts-1:0] rsp_core_o,
  output pbuf_idx_t     [NumLlcPorts-1:0] rsp_line_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned Entries = Cfg.InflightMax;
  localparam int unsigned TreeLeaves = 1 << InflightIdxWidth;
  localparam int unsigned MatchWidth = 16;

  typedef logic [MatchWidth-1:0] match_key_t;

  // Entries are matched on a 16-bit fold of the line address. A fold
  // collision only drops a prefetch, and it keeps the match to 4 x 128
  // short compares instead of 40-bit ones.
  function automatic match_key_t match_key(line_addr_t addr);
    match_key_t key;
    key = '0;
    for (int unsigned i = 0; i < LineAddrWidth; i++) begin
      key[i%MatchWidth] ^= addr[i];
    end
    return key;
  endfunction

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic       [    Entries-1:0]              valid_q;
  logic       [NumLlcPorts-1:0][Entries-1:0] sent_q;
  core_id_t   [    Entries-1:0]              core_q;
  pbuf_idx_t  [    Entries-1:0]              line_q;
  match_key_t [    Entries-1:0]              key_q;
  logic       [ CountWidth-1:0]              free_count_q;

  assign free_count_o = free_count_q;

  typedef struct packed {
    core_id_t   core;
    match_key_t key;
  } alloc_fields_t;

  // An allocation sets its valid bit at once and writes its fields in the
  // next cycle. The late kill then reaches only the valid bits, not the
  // fields of every entry. Meanwhile the match reads the fields from here.
  logic          [NumLlcPorts-1:0] pend_valid_q;
  inflight_idx_t [NumLlcPorts-1:0] pend_idx_q;
  alloc_fields_t [NumLlcPorts-1:0] pend_fields_q;
  logic          [    Entries-1:0] pend_entry;

  always_comb begin
    pend_entry = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned p = 0; p < NumLlcPorts; p++) begin
        pend_entry[e] = pend_entry[e] || (pend_valid_q[p] && (pend_idx_q[p] == inflight_idx_t'(e)));
      end
    end
  end

  // ==========================================================================
  // Free entry search
  // ==========================================================================

  // Two balanced trees over the free vector, one preferring the lowest index
  // and one the highest, so two entries can be taken in one cycle
  logic          [2*TreeLeaves-1:1] low_valid;
  inflight_idx_t [2*TreeLeaves-1:1] low_idx;
  logic          [2*TreeLeaves-1:1] high_valid;
  inflight_idx_t [2*TreeLeaves-1:1] high_idx;

  always_comb begin
    for (int unsigned i = 0; i < TreeLeaves; i++) begin
      low_valid[TreeLeaves+i]  = (i < Entries) ? !valid_q[i] : 1'b0;
      low_idx[TreeLeaves+i]    = inflight_idx_t'(i);
      high_valid[TreeLeaves+i] = low_valid[TreeLeaves+i];
      high_idx[TreeLeaves+i]   = inflight_idx_t'(i);
    end
    for (int unsigned n = TreeLeaves - 1; n >= 1; n--) begin
      low_valid[n]  = low_valid[2*n] || low_valid[2*n+1];
      low_idx[n]    = low_valid[2*n] ? low_idx[2*n] : low_idx[2*n+1];
      high_valid[n] = high_valid[2*n] || high_valid[2*n+1];
      high_idx[n]   = high_valid[2*n+1] ? high_idx[2*n+1] : high_idx[2*n];
    end
  end

  assign free_idx_o[0] = low_idx[1];
  assign free_idx_o[1] = high_idx[1];

  // ==========================================================================
  // Match
  // ==========================================================================

  always_comb begin
    for (int unsigned q = 0; q < Queries; q++) begin
      logic       [Entries-1:0] entry_hit;
      match_key_t               query_key;
      logic                     pend_hit;
      query_key = match_key(query_addr_i[q]);
      for (int unsigned e = 0; e < Entries; e++) begin
        entry_hit[e] = valid_q[e] && !pend_entry[e] && (key_q[e] == query_key);
      end
      pend_hit = 1'b0;
      for (int unsigned p = 0; p < NumLlcPorts; p++) begin
        pend_hit = pend_hit || (pend_valid_q[p] && (pend_fields_q[p].key == query_key));
      end
      query_hit_o[q] = |entry_hit || pend_hit;
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  // A response matches only an id sent on its own port in an earlier cycle.
  // The valid bit is set at allocation, a cycle before the request, and does
  // not decide a response.
  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      rsp_hit_o[p]  = rsp_valid_i[p] && (32'(rsp_idx_i[p]) < Entries) && sent_q[p][rsp_idx_i[p]];
      rsp_core_o[p] = core_q[rsp_idx_i[p]];
      rsp_line_o[p] = line_q[rsp_idx_i[p]];
    end
  end

  // ==========================================================================
  // Update
  // ==========================================================================

  logic [           1:0] free_count;
  logic [CountWidth-1:0] count_base;
  logic [CountWidth-1:0] count_next;

  assign free_count = 2'(rsp_hit_o[0]) + 2'(rsp_hit_o[1]);
  assign count_base = free_count_q + CountWidth'(free_count);

  // The allocations come late, so they only pick one of three early sums
  always_comb begin
    case (alloc_valid_i)
      2'b00:   count_next = count_base;
      2'b11:   count_next = count_base - CountWidth'(2);
      default: count_next = count_base - CountWidth'(1);
    endcase
  end

  // The buffer line is written in the request's cycle, which also marks the
  // entry sent on that port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      sent_q       <= '0;
      free_count_q <= CountWidth'(Entries);
      pend_valid_q <= '0;
    end else begin
      pend_valid_q <= alloc_valid_i;
      for (int unsigned p = 0; p < NumLlcPorts; p++) begin
        if (rsp_hit_o[p]) begin
          valid_q[rsp_idx_i[p]]   <= 1'b0;
          sent_q[p][rsp_idx_i[p]] <= 1'b0;
        end
        if (alloc_valid_i[p]) begin
          valid_q[free_idx_o[p]] <= 1'b1;
        end
        if (line_valid_i[p]) begin
          sent_q[p][line_idx_i[p]] <= 1'b1;
        end
      end
      free_count_q <= count_next;
    end
  end

  // Each entry takes a one-hot AND-OR of its own fields and the two ports'
  // writes, so that a bit maps to one gate instead of a mux per port
  alloc_fields_t [NumLlcPorts-1:0]                  alloc_fields;
  logic          [    Entries-1:0][NumLlcPorts-1:0] alloc_entry;
  logic          [    Entries-1:0][NumLlcPorts-1:0] line_entry;
  alloc_fields_t [    Entries-1:0]                  alloc_d;
  pbuf_idx_t     [    Entries-1:0]                  line_d;

  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      alloc_fields[p] = '{core: alloc_core_i[p], key: match_key(alloc_addr_i[p])};
    end
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned p = 0; p < NumLlcPorts; p++) begin
        alloc_entry[e][p] = pend_valid_q[p] && (pend_idx_q[p] == inflight_idx_t'(e));
        line_entry[e][p]  = line_valid_i[p] && (line_idx_i[p] == inflight_idx_t'(e));
      end
      alloc_d[e] = {$bits(alloc_fields_t) {!(|alloc_entry[e])}} & {core_q[e], key_q[e]};
      line_d[e]  = {PbufIdxWidth{!(|line_entry[e])}} & line_q[e];
      for (int unsigned p = 0; p < NumLlcPorts; p++) begin
        alloc_d[e] = alloc_d[e] | ({$bits(alloc_fields_t) {alloc_entry[e][p]}} & pend_fields_q[p]);
        line_d[e]  = line_d[e] | ({PbufIdxWidth{line_entry[e][p]}} & line_i[p]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    pend_idx_q    <= free_idx_o;
    pend_fields_q <= alloc_fields;
    for (int unsigned e = 0; e < Entries; e++) begin
      core_q[e] <= alloc_d[e].core;
      key_q[e]  <= alloc_d[e].key;
      line_q[e] <= line_d[e];
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  a_alloc_free: assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i[0] |-> low_valid[1] && !valid_q[free_idx_o[0]])
    else $error("dpf_pfq_inflight: allocation without a free entry");
  a_alloc_two: assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_valid_i[1] |-> high_valid[1] && !valid_q[free_idx_o[1]] &&
                         (!alloc_valid_i[0] || free_idx_o[0] != free_idx_o[1]))
    else $error("dpf_pfq_inflight: second allocation without a distinct free entry");
  a_line_apart: assert property (@(posedge clk_i) disable iff (!rst_ni)
    line_valid_i[0] && line_valid_i[1] |-> line_idx_i[0] != line_idx_i[1])
    else $error("dpf_pfq_inflight: two buffer lines written to one entry");
  a_count_track: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(free_count_q) == Entries - $countones(valid_q))
    else $error("dpf_pfq_inflight: free count differs from the valid entries");
  a_sent_valid: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((sent_q[0] | sent_q[1]) & ~valid_q) == '0)
    else $error("dpf_pfq_inflight: entry sent without being valid");
  a_sent_one_port: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sent_q[0] & sent_q[1]) == '0)
    else $error("dpf_pfq_inflight: entry sent on both ports");
  a_rsp_apart: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_hit_o[0] && rsp_hit_o[1] |-> rsp_idx_i[0] != rsp_idx_i[1])
    else $error("dpf_pfq_inflight: one entry answered on both ports");

  for (genvar p = 0; p < NumLlcPorts; p++) begin : g_port_checks
    a_line_write: assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_valid_i[p] |-> valid_q[line_idx_i[p]])
      else $error("dpf_pfq_inflight: buffer line written to a free entry");
    a_send_once: assert property (@(posedge clk_i) disable iff (!rst_ni)
      line_valid_i[p] |-> !sent_q[0][line_idx_i[p]] && !sent_q[1][line_idx_i[p]])
      else $error("dpf_pfq_inflight: entry sent twice");
    a_rsp_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_hit_o[p] |-> !(alloc_valid_i[0] && free_idx_o[0] == rsp_idx_i[p]) &&
                       !(alloc_valid_i[1] && free_idx_o[1] == rsp_idx_i[p]))
      else $error("dpf_pfq_inflight: entry freed and allocated in one cycle");
    a_rsp_written: assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_hit_o[p] |-> !pend_entry[rsp_idx_i[p]])
      else $error("dpf_pfq_inflight: response before the entry's fields were written");
  end
`endif

  // verilog_format: on
endmodule
