// ============================================================================
// dpf_idx_admit.sv : Trigger admission, retry and reservation lanes
// ============================================================================

module dpf_idx_admit
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg       = DefaultCfg,
  localparam int unsigned NumCores  = Cfg.NumCores,
  localparam int unsigned SetWidth  = index_set_width(Cfg),
  localparam int unsigned CoreSel   = (NumCores > 1) ? $clog2(NumCores) : 1,
  localparam int unsigned NumArrays = IndexBanks * 2,
  localparam int unsigned Rows      = index_rows(Cfg),
  localparam int unsigned RowWidth  = (Rows > 1) ? $clog2(Rows) : 1
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  pbuf_lookup_t [ NumCores-1:0]               lookup_i,
  input  trig_req_t    [ NumCores-1:0]               trig_i,
  input  logic         [ NumCores-1:0]               pf_active_i,
  input  logic         [NumArrays-1:0]               array_hold_i,
  output rsv_req_t     [TrigLanes-1:0]               rsv_req_o,
  input  logic         [TrigLanes-1:0]               rsv_gnt_i,
  output logic         [TrigLanes-1:0]               lane_admit_o,
  output trig_req_t    [TrigLanes-1:0]               lane_trig_o,
  output core_id_t     [TrigLanes-1:0]               lane_core_o,
  output logic         [TrigLanes-1:0][SetWidth-1:0] lane_set_o,
  output logic         [NumArrays-1:0]               array_read_o,
  output logic         [NumArrays-1:0]               array_lane_o,
  output logic         [NumArrays-1:0][RowWidth-1:0] array_row_o,
  output logic         [ NumCores-1:0][         1:0] refused_o
);

  // ==========================================================================
  // Types and state
  // ==========================================================================

  localparam int unsigned ArrayBits = 3;
  localparam int unsigned Spc = Cfg.NumStreams / NumCores;

  typedef logic [NumCores-1:0] core_vec_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [NumArrays-1:0] array_vec_t;

  logic                       retry_q;
  trig_req_t                  retry_trig_q;
  core_id_t                   retry_core_q;
  set_t                       retry_set_q;
  array_vec_t                 retry_array_q;
  core_vec_t                  prio_mask_q;

  core_vec_t                  new_req;
  core_vec_t                  new_inactive;
  core_vec_t                  new_blocked;
  core_vec_t                  retry_block;
  logic                       retry_ok;
  logic                       retry_inactive;
  core_vec_t                  first_pick;
  core_vec_t                  second_pick;
  core_vec_t                  picked;
  core_vec_t                  last_pick;
  logic                       conflict;

  logic       [TrigLanes-1:0] lane_valid;
  trig_req_t  [TrigLanes-1:0] lane_trig;
  core_id_t   [TrigLanes-1:0] lane_core;
  set_t       [TrigLanes-1:0] lane_set;
  logic       [TrigLanes-1:0] lane_read;
  logic       [TrigLanes-1:0] lane_hold;

  function automatic set_t set_of(line_addr_t addr);
    return set_t'(line_hash(addr));
  endfunction

  function automatic row_t row_of(set_t set);
    return row_t'(set >> ArrayBits);
  endfunction

  function automatic array_vec_t array_of(logic [ArrayBits-1:0] array);
    return array_vec_t'(1) << array;
  endfunction

  // ==========================================================================
  // Lookup sets (cycle 1)
  // ==========================================================================

  // Every lookup's set and array are registered in cycle 1, so the trigger
  // that follows it in cycle 2 starts its array read from flops.
  set_t       [NumCores-1:0] core_set_q;
  array_vec_t [NumCores-1:0] core_array_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_array_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (lookup_i[c].valid) begin
          core_array_q[c] <= array_of(ArrayBits'(set_of(lookup_i[c].addr)));
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (lookup_i[c].valid) begin
        core_set_q[c] <= set_of(lookup_i[c].addr);
      end
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  assign retry_ok       = retry_q && pf_active_i[CoreSel'(retry_core_q)];
  assign retry_inactive = retry_q && !pf_active_i[CoreSel'(retry_core_q)];

  // With one stream context per core, a new trigger of the retried core
  // would hit the index without a context for its stream, so it is refused
  always_comb begin
    retry_block = '0;
    if (Spc < 2 && retry_ok) begin
      retry_block[CoreSel'(retry_core_q)] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      new_req[c]      = trig_i[c].valid && pf_active_i[c] && !retry_block[c];
      new_blocked[c]  = trig_i[c].valid && pf_active_i[c] && retry_block[c];
      new_inactive[c] = trig_i[c].valid && !pf_active_i[c];
    end
  end

  // ==========================================================================
  // First two cores from pointer
  // ==========================================================================

  // The masked and the plain picks are formed side by side and the pointer
  // only selects among them. The lanes select their triggers one-hot.
  function automatic core_vec_t lowest(core_vec_t cores);
    return cores & ~(cores - 1'b1);
  endfunction

  function automatic core_id_t core_of(core_vec_t one);
    core_id_t core;
    core = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      core = core | (one[c] ? core_id_t'(c) : '0);
    end
    return core;
  endfunction

  core_vec_t masked_req;
  core_vec_t masked_first;
  core_vec_t masked_second;
  core_vec_t plain_first;
  core_vec_t plain_second;
  core_vec_t second_any;

  assign masked_req    = new_req & prio_mask_q;
  assign masked_first  = lowest(masked_req);
  assign masked_second = lowest(masked_req & ~masked_first);
  assign plain_first   = lowest(new_req);
  assign plain_second  = lowest(new_req & ~plain_first);

  always_comb begin
    if (masked_req == '0) begin
      first_pick = plain_first;
      second_any = plain_second;
    end else begin
      first_pick = masked_first;
      if (masked_second != '0) begin
        second_any = masked_second;
      end else if ((plain_first & masked_first) != '0) begin
        second_any = plain_second;
      end else begin
        second_any = plain_first;
      end
    end
  end

  assign second_pick = retry_ok ? '0 : second_any;
  assign picked      = first_pick | second_pick;
  assign last_pick   = (second_pick != '0) ? second_pick : first_pick;

  // ==========================================================================
  // Lanes, retry in lane 0
  // ==========================================================================

  core_vec_t                  core_hold;
  core_vec_t  [TrigLanes-1:0] lane_pick;
  array_vec_t [TrigLanes-1:0] lane_array;

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      core_hold[c] = ((core_array_q[c] & array_hold_i) != '0);
    end
  end

  assign lane_pick[0] = first_pick;
  assign lane_pick[1] = retry_ok ? first_pick : second_any;

  always_comb begin
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      lane_valid[l] = (lane_pick[l] != '0);
      lane_trig[l]  = '0;
      lane_set[l]   = '0;
      lane_array[l] = '0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        lane_trig[l]  = lane_trig[l] | (lane_pick[l][c] ? trig_i[c] : '0);
        lane_set[l]   = lane_set[l] | (lane_pick[l][c] ? core_set_q[c] : '0);
        lane_array[l] = lane_array[l] | (lane_pick[l][c] ? core_array_q[c] : '0);
      end
      lane_core[l] = core_of(lane_pick[l]);
      lane_hold[l] = ((lane_pick[l] & core_hold) != '0);
    end
    if (retry_ok) begin
      lane_valid[0] = 1'b1;
      lane_trig[0]  = retry_trig_q;
      lane_core[0]  = retry_core_q;
      lane_set[0]   = retry_set_q;
      lane_array[0] = retry_array_q;
      lane_hold[0]  = ((retry_array_q & array_hold_i) != '0);
    end
  end

  // Lane 1 is never a retry, so it loses a shared array
  assign conflict = lane_valid[0] && lane_valid[1] && !lane_hold[0] &&
                    ((lane_array[0] & lane_array[1]) != '0);
  assign lane_read[0] = lane_valid[0] && !lane_hold[0];
  assign lane_read[1] = lane_valid[1] && !lane_hold[1] && !conflict;

  // ==========================================================================
  // Array reads
  // ==========================================================================

  // Each array's read is formed from the picks and the registered arrays
  // directly, beside the lane selects, to keep the lane multiplexers off the
  // path to the RAM enables.
  always_comb begin
    for (int unsigned a = 0; a < NumArrays; a++) begin
      core_vec_t in_array;
      logic      first_in;
      logic      second_in;
      logic      lane0_in;
      logic      lane1_in;
      for (int unsigned c = 0; c < NumCores; c++) begin
        in_array[c] = core_array_q[c][a];
      end
      first_in        = ((first_pick & in_array) != '0);
      second_in       = ((second_any & in_array) != '0);
      lane0_in        = retry_ok ? retry_array_q[a] : first_in;
      lane1_in        = retry_ok ? first_in : second_in;
      array_read_o[a] = !array_hold_i[a] && (lane0_in || lane1_in);
      array_lane_o[a] = !lane0_in;
      array_row_o[a]  = lane0_in ? row_of(lane_set[0]) : row_of(lane_set[1]);
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      rsv_req_o[l].valid = lane_read[l];
      rsv_req_o[l].core  = lane_core[l];
      rsv_req_o[l].port  = 1'(l);
      lane_admit_o[l]    = lane_read[l] && rsv_gnt_i[l];
    end
  end

  assign lane_trig_o = lane_trig;
  assign lane_core_o = lane_core;
  assign lane_set_o  = lane_set;

  // ==========================================================================
  // Refusals per core
  // ==========================================================================

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      refused_o[c] = 2'(new_inactive[c]) + 2'(new_blocked[c]) + 2'(new_req[c] && !picked[c]);
      for (int unsigned l = 0; l < TrigLanes; l++) begin
        if (((lane_read[l] && !rsv_gnt_i[l]) || (lane_valid[l] && lane_hold[l])) &&
            lane_core[l] == core_id_t'(c)) begin
          refused_o[c] = refused_o[c] + 2'd1;
        end
      end
      if (retry_inactive && retry_core_q == core_id_t'(c)) begin
        refused_o[c] = refused_o[c] + 2'd1;
      end
    end
  end

  // ==========================================================================
  // Retry and pointer state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_q     <= 1'b0;
      prio_mask_q <= '1;
    end else begin
      retry_q <= conflict;
      if (picked != '0) begin
        prio_mask_q <= (last_pick[NumCores-1]) ? '1 : ~((last_pick << 1) - 1'b1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (conflict) begin
      retry_trig_q  <= lane_trig[1];
      retry_core_q  <= lane_core[1];
      retry_set_q   <= lane_set[1];
      retry_array_q <= lane_array[1];
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  a_retry_lane0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retry_ok && !lane_hold[0] |-> lane_read[0])
  else $error("dpf_idx_admit: retry not issued on lane 0");

  // A retry on a held array is refused like a new trigger
  a_retry_held_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    retry_ok && lane_hold[0] |-> refused_o[CoreSel'(retry_core_q)] != '0)
  else $error("dpf_idx_admit: held retry not counted as refused");

  a_lane_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_valid[1] |-> lane_valid[0])
  else $error("dpf_idx_admit: lane 1 used without lane 0");

  a_one_array :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (lane_read[0] && lane_read[1]) |->
    lane_set[0][ArrayBits-1:0] != lane_set[1][ArrayBits-1:0])
  else $error("dpf_idx_admit: two reads on one array");

  a_picked_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (picked & ~new_req) == '0)
  else $error("dpf_idx_admit: picked a core without a trigger");

  a_hold_no_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lane_read & lane_hold) == '0)
  else $error("dpf_idx_admit: trigger read on a held array");

  if (Spc < 2) begin : g_single_context
    a_one_lane_per_core :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_read[0] && lane_read[1] |-> lane_core[0] != lane_core[1])
    else $error("dpf_idx_admit: two triggers of a single-context core read in one cycle");
  end

  // Trigger follows its lookup
  for (genvar c = 0; c < NumCores; c++) begin : g_lookup_set
    a_lookup_set :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      trig_i[c].valid |-> core_set_q[c] == set_of(trig_i[c].addr))
    else $error("dpf_idx_admit: trigger of core %0d without its lookup", c);
  end

  // Array index width
  if (ArrayBits != $clog2(NumArrays)) begin : g_array_bits
    $error("dpf_idx_admit: ArrayBits is %0d for %0d arrays", ArrayBits, NumArrays);
  end

  a_loser_is_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) conflict |-> (first_pick != '0))
  else $error("dpf_idx_admit: a retried trigger lost an array");
`endif

  // verilog_format: on
endmodule
