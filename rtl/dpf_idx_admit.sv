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
  localparam int unsigned NumArrays = IndexBanks * 2
) (
  input  logic                                    clk_i,
  input  logic                                    rst_ni,
  input  trig_req_t [ NumCores-1:0]               trig_i,
  input  logic      [ NumCores-1:0]               pf_active_i,
  input  logic      [NumArrays-1:0]               array_hold_i,
  output rsv_req_t  [TrigLanes-1:0]               rsv_req_o,
  input  logic      [TrigLanes-1:0]               rsv_gnt_i,
  output logic      [TrigLanes-1:0]               lane_read_o,
  output logic      [TrigLanes-1:0]               lane_admit_o,
  output trig_req_t [TrigLanes-1:0]               lane_trig_o,
  output core_id_t  [TrigLanes-1:0]               lane_core_o,
  output logic      [TrigLanes-1:0][SetWidth-1:0] lane_set_o,
  output logic      [ NumCores-1:0][         1:0] refused_o
);

  // ==========================================================================
  // Types and state
  // ==========================================================================

  localparam int unsigned ArrayBits = 3;
  localparam int unsigned Spc = Cfg.NumStreams / NumCores;

  typedef logic [NumCores-1:0] core_vec_t;
  typedef logic [SetWidth-1:0] set_t;

  logic                      retry_q;
  trig_req_t                 retry_trig_q;
  core_id_t                  retry_core_q;
  set_t                      retry_set_q;
  core_vec_t                 prio_mask_q;

  core_vec_t                 new_req;
  core_vec_t                 new_inactive;
  core_vec_t                 new_blocked;
  core_vec_t                 retry_block;
  logic                      retry_ok;
  logic                      retry_inactive;
  core_vec_t                 first_masked;
  core_vec_t                 first_plain;
  core_vec_t                 first_pick;
  core_vec_t                 rest_req;
  core_vec_t                 second_masked;
  core_vec_t                 second_plain;
  core_vec_t                 second_pick;
  core_vec_t                 picked;
  core_vec_t                 last_pick;
  core_id_t                  first_core;
  core_id_t                  second_core;
  logic                      conflict;

  logic      [TrigLanes-1:0] lane_valid;
  trig_req_t [TrigLanes-1:0] lane_trig;
  core_id_t  [TrigLanes-1:0] lane_core;
  set_t      [TrigLanes-1:0] lane_set;
  logic      [TrigLanes-1:0] lane_read;
  logic      [TrigLanes-1:0] lane_hold;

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
  // Round robin, first two cores from the pointer
  // ==========================================================================

  assign first_masked = new_req & prio_mask_q & ~((new_req & prio_mask_q) - 1'b1);
  assign first_plain = new_req & ~(new_req - 1'b1);
  assign first_pick = ((new_req & prio_mask_q) != '0) ? first_masked : first_plain;

  assign rest_req = new_req & ~first_pick;
  assign second_masked = rest_req & prio_mask_q & ~((rest_req & prio_mask_q) - 1'b1);
  assign second_plain = rest_req & ~(rest_req - 1'b1);
  assign second_pick   = retry_ok ? '0 :
                         ((rest_req & prio_mask_q) != '0) ? second_masked : second_plain;

  assign picked = first_pick | second_pick;
  assign last_pick = (second_pick != '0) ? second_pick : first_pick;

  always_comb begin
    first_core  = '0;
    second_core = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (first_pick[c]) begin
        first_core = core_id_t'(c);
      end
      if (second_pick[c]) begin
        second_core = core_id_t'(c);
      end
    end
  end

  // ==========================================================================
  // Lanes, a retry always takes lane 0
  // ==========================================================================

  always_comb begin
    if (retry_ok) begin
      lane_valid[0] = 1'b1;
      lane_trig[0]  = retry_trig_q;
      lane_core[0]  = retry_core_q;
      lane_valid[1] = (first_pick != '0);
      lane_trig[1]  = trig_i[first_core];
      lane_core[1]  = first_core;
    end else begin
      lane_valid[0] = (first_pick != '0);
      lane_trig[0]  = trig_i[first_core];
      lane_core[0]  = first_core;
      lane_valid[1] = (second_pick != '0);
      lane_trig[1]  = trig_i[second_core];
      lane_core[1]  = second_core;
    end
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      lane_set[l] = (retry_ok && l == 0) ? retry_set_q : set_t'(line_hash(lane_trig[l].addr));
    end
  end

  // An array held for its waiting accesses takes no trigger this cycle
  always_comb begin
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      lane_hold[l] = array_hold_i[lane_set[l][ArrayBits-1:0]];
    end
  end

  // Lane 1 is never a retry, so it loses a shared array
  assign conflict     = lane_valid[0] && lane_valid[1] && !lane_hold[0] &&
                        (lane_set[0][ArrayBits-1:0] == lane_set[1][ArrayBits-1:0]);
  assign lane_read[0] = lane_valid[0] && !lane_hold[0];
  assign lane_read[1] = lane_valid[1] && !lane_hold[1] && !conflict;

  always_comb begin
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      rsv_req_o[l].valid = lane_read[l];
      rsv_req_o[l].core  = lane_core[l];
      rsv_req_o[l].port  = 1'(l);
      lane_admit_o[l]    = lane_read[l] && rsv_gnt_i[l];
    end
  end

  assign lane_read_o = lane_read;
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
      retry_trig_q <= lane_trig[1];
      retry_core_q <= lane_core[1];
      retry_set_q  <= lane_set[1];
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

  // A retry on a held array is refused like a new trigger (section 5.1)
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

  a_loser_is_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) conflict |-> (first_pick != '0))
  else $error("dpf_idx_admit: a retried trigger lost an array");
`endif

  // verilog_format: on
endmodule
