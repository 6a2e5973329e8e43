// ============================================================================
// dpf_pfq_rsv.sv : Arbiter reservations, credits and resource room
// ============================================================================

module dpf_pfq_rsv
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg        = DefaultCfg,
  localparam int unsigned CountWidth = $clog2(Cfg.InflightMax + 1)
) (
  input  logic                                           clk_i,
  input  logic                                           rst_ni,
  input  rsv_req_t   [   TrigLanes-1:0]                  rsv_req_i,
  output logic       [   TrigLanes-1:0]                  rsv_gnt_o,
  input  head_cand_t [   TrigLanes-1:0]                  head_i,
  input  logic       [  CountWidth-1:0]                  inflight_free_i,
  input  pbuf_idx_t  [Cfg.NumCores-1:0][NumLlcPorts-1:0] pbuf_free_i,
  input  logic       [Cfg.NumCores-1:0][NumLlcPorts-1:0] issuing_i,
  input  logic       [ NumLlcPorts-1:0]                  slot_valid_i,
  input  core_id_t   [ NumLlcPorts-1:0]                  slot_core_i,
  input  logic       [ NumLlcPorts-1:0]                  issue_valid_i,
  input  logic       [ NumLlcPorts-1:0]                  credit_return_i,
  output logic       [Cfg.NumCores-1:0][NumLlcPorts-1:0] bank_room_o,
  output logic       [ NumLlcPorts-1:0]                  port_room_o,
  output logic       [             1:0]                  inflight_room_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned CreditWidth = $clog2(Cfg.LlcCredits + 1);
  localparam int unsigned RsvWidth = 2;
  localparam int unsigned RsvTotalWidth = RsvWidth + 1;
  localparam int unsigned LineCountWidth = PbufIdxWidth + 2;

  // Spare resources kept for reservations by ordinary candidates
  localparam int unsigned InflightSpare = 4;
  localparam int unsigned LineSpare = 1;
  // One credit beyond the held reservations covers a grant in the same cycle
  localparam int unsigned CreditSpare = 1;

  typedef logic [RsvWidth-1:0] rsv_count_t;
  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [LineCountWidth-1:0] line_count_t;

  // ==========================================================================
  // State
  // ==========================================================================

  rsv_count_t [    TrigLanes-1:0]                  rsv_lane_q;
  rsv_count_t [     NumCores-1:0][  TrigLanes-1:0] rsv_bank_q;
  logic       [RsvTotalWidth-1:0]                  rsv_total_q;
  credit_t    [  NumLlcPorts-1:0]                  credit_q;

  // ==========================================================================
  // Committed resources
  // ==========================================================================

  // A selected ordinary candidate waiting in its port slot already owns a
  // credit, an in-flight entry and a line of its bank
  logic       [     NumCores-1:0][NumLlcPorts-1:0] slot_here;
  logic       [     NumCores-1:0][NumLlcPorts-1:0] bank_rsv_room;
  logic       [              1:0]                  slot_count;
  logic       [  RsvTotalWidth:0]                  inflight_held;

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      for (int unsigned p = 0; p < NumLlcPorts; p++) begin
        line_count_t committed;
        slot_here[c][p] = slot_valid_i[p] && (slot_core_i[p] == core_id_t'(c));
        committed           = line_count_t'(rsv_bank_q[c][p]) + line_count_t'(issuing_i[c][p]) +
                              line_count_t'(slot_here[c][p]);
        bank_rsv_room[c][p] = line_count_t'(pbuf_free_i[c][p]) > committed;
        bank_room_o[c][p]   = line_count_t'(pbuf_free_i[c][p]) >=
                              committed + line_count_t'(LineSpare + 1);
      end
    end
  end

  assign slot_count    = 2'(slot_valid_i[0]) + 2'(slot_valid_i[1]);
  assign inflight_held = (RsvTotalWidth + 1)'(rsv_total_q) + (RsvTotalWidth + 1)'(slot_count);

  // ==========================================================================
  // Reservations
  // ==========================================================================

  logic [TrigLanes-1:0] rsv_credit_ok;
  logic [TrigLanes-1:0] rsv_bank_ok;
  logic                 rsv_inflight_one;
  logic                 rsv_inflight_two;
  logic [TrigLanes-1:0] rsv_release;

  assign rsv_inflight_one = 32'(inflight_free_i) > 32'(inflight_held);
  assign rsv_inflight_two = 32'(inflight_free_i) > 32'(inflight_held) + 1;

  always_comb begin
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      rsv_credit_ok[l] = 32'(credit_q[l]) > 32'(rsv_lane_q[l]) + 32'(slot_valid_i[l]);
      rsv_bank_ok[l]   = 1'b0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (rsv_req_i[l].core == core_id_t'(c)) begin
          rsv_bank_ok[l] = bank_rsv_room[c][l];
        end
      end
      rsv_release[l] = head_i[l].valid;
    end
  end

  // Lane 1 counts the in-flight entry taken by lane 0
  assign rsv_gnt_o[0] = rsv_req_i[0].valid && rsv_inflight_one && rsv_credit_ok[0] && rsv_bank_ok[0];
  assign rsv_gnt_o[1] = rsv_req_i[1].valid && (rsv_gnt_o[0] ? rsv_inflight_two : rsv_inflight_one) &&
                        rsv_credit_ok[1] && rsv_bank_ok[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_lane_q  <= '0;
      rsv_bank_q  <= '0;
      rsv_total_q <= '0;
    end else begin
      for (int unsigned l = 0; l < TrigLanes; l++) begin
        rsv_lane_q[l] <= rsv_lane_q[l] + rsv_count_t'(rsv_gnt_o[l]) - rsv_count_t'(rsv_release[l]);
        for (int unsigned c = 0; c < NumCores; c++) begin
          rsv_bank_q[c][l] <= rsv_bank_q[c][l] +
                              rsv_count_t'(rsv_gnt_o[l] && (rsv_req_i[l].core == core_id_t'(c))) -
                              rsv_count_t'(rsv_release[l] && (head_i[l].core == core_id_t'(c)));
        end
      end
      rsv_total_q <= rsv_total_q + RsvTotalWidth'(rsv_gnt_o[0]) + RsvTotalWidth'(rsv_gnt_o[1]) -
                     RsvTotalWidth'(rsv_release[0]) - RsvTotalWidth'(rsv_release[1]);
    end
  end

  // ==========================================================================
  // Room for ordinary candidates
  // ==========================================================================

  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      port_room_o[p] = 32'(credit_q[p]) >=
                       32'(rsv_lane_q[p]) + 32'(slot_valid_i[p]) + CreditSpare + 1;
    end
    inflight_room_o[0] = 32'(inflight_free_i) >= 32'(inflight_held) + InflightSpare + 1;
    inflight_room_o[1] = 32'(inflight_free_i) >= 32'(inflight_held) + InflightSpare + 2;
  end

  // ==========================================================================
  // Credits
  // ==========================================================================

  // The request comes late, so it only picks between two early sums
  credit_t [NumLlcPorts-1:0] credit_base;

  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      credit_base[p] = credit_q[p] + credit_t'(credit_return_i[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned p = 0; p < NumLlcPorts; p++) begin
        credit_q[p] <= credit_t'(Cfg.LlcCredits);
      end
    end else begin
      for (int unsigned p = 0; p < NumLlcPorts; p++) begin
        credit_q[p] <= issue_valid_i[p] ? credit_base[p] - 1'b1 : credit_base[p];
      end
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  for (genvar l = 0; l < TrigLanes; l++) begin : g_lane_checks
    a_rsv_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsv_req_i[l].valid |-> rsv_req_i[l].port == 1'(l))
    else $error("dpf_pfq_rsv: reservation port differs from its lane");
    a_head_reserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni) head_i[l].valid |-> rsv_lane_q[l] != '0)
    else $error("dpf_pfq_rsv: head without a held reservation");
    a_rsv_no_wrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsv_gnt_o[l] && !rsv_release[l] |-> rsv_lane_q[l] != '1)
    else $error("dpf_pfq_rsv: reservation count overflow");
    a_head_credit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_i[l].valid && head_i[l].issue |-> credit_q[l] != '0 && inflight_free_i != '0)
    else $error("dpf_pfq_rsv: reserved head without a credit or an entry");
  end

  for (genvar p = 0; p < NumLlcPorts; p++) begin : g_port_checks
    a_credit_max :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(credit_q[p]) <= Cfg.LlcCredits)
    else $error("dpf_pfq_rsv: more credits returned than issued");
    a_credit_covers :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(credit_q[p]) >= 32'(rsv_lane_q[p]) + 32'(slot_valid_i[p]))
    else $error("dpf_pfq_rsv: held reservations and slot exceed the credits");
    a_credit_used :
    assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_i[p] |-> credit_q[p] != '0)
    else $error("dpf_pfq_rsv: request without a credit");
  end

  for (genvar c = 0; c < NumCores; c++) begin : g_core_checks
    a_bank_covers :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(pbuf_free_i[c][0]) >= 32'(rsv_bank_q[c][0]) + 32'(issuing_i[c][0]) +
                                32'(slot_here[c][0]) &&
      32'(pbuf_free_i[c][1]) >= 32'(rsv_bank_q[c][1]) + 32'(issuing_i[c][1]) +
                                32'(slot_here[c][1]))
    else $error("dpf_pfq_rsv: buffer lines promised beyond the free count");
  end

  a_inflight_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(inflight_free_i) >= 32'(inflight_held))
  else $error("dpf_pfq_rsv: held reservations and slots exceed the free in-flight entries");
  a_rsv_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(rsv_total_q) == 32'(rsv_lane_q[0]) + 32'(rsv_lane_q[1]))
  else $error("dpf_pfq_rsv: reservation total differs from the lanes");
`endif

  // verilog_format: on
endmodule
