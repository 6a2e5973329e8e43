// ============================================================================
// dpf_pfq_issue.sv : Arbiter drop checks and LLC request registers
// ============================================================================

module dpf_pfq_issue
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg          = DefaultCfg,
  parameter  type         lookup_req_t = dpf_pkg::lookup_req_t,
  localparam int unsigned Queries      = TrigLanes + NumLlcPorts
) (
  input  logic                                                       clk_i,
  input  logic                                                       rst_ni,
  input  head_cand_t      [       TrigLanes-1:0]                     head_i,
  input  logic            [     NumLlcPorts-1:0]                     slot_valid_i,
  input  pf_cand_t        [     NumLlcPorts-1:0]                     slot_i,
  input  core_id_t        [     NumLlcPorts-1:0]                     slot_core_i,
  input  logic            [     NumLlcPorts-1:0]                     slot_seen_i,
  input  logic            [     NumLlcPorts-1:0][Cfg.NumStreams-1:0] slot_stream_i,
  output logic            [     NumLlcPorts-1:0]                     slot_hold_o,
  input  stream_realloc_t [StreamAllocLanes-1:0]                     realloc_i,
  input  logic            [  Cfg.NumStreams-1:0]                     kill_i,
  input  lookup_req_t     [    Cfg.NumCores-1:0]                     lookup_req_i,
  input  logic                                                       port_ready_i,
  input  pbuf_lookup_t    [    Cfg.NumCores-1:0]                     lookup_i,
  output line_addr_t      [    Cfg.NumCores-1:0][    PbufProbes-1:0] probe_addr_o,
  input  logic            [    Cfg.NumCores-1:0][    PbufProbes-1:0] probe_hit_i,
  output line_addr_t      [         Queries-1:0]                     query_addr_o,
  output core_id_t        [         Queries-1:0]                     query_core_o,
  input  logic            [         Queries-1:0]                     filter_hit_i,
  input  logic            [         Queries-1:0]                     inflight_hit_i,
  input  inflight_idx_t   [     NumLlcPorts-1:0]                     free_idx_i,
  output logic            [     NumLlcPorts-1:0]                     issue_valid_d_o,
  output pfq_issue_t      [     NumLlcPorts-1:0]                     issue_d_o,
  output logic            [     NumLlcPorts-1:0]                     issue_valid_o,
  output pfq_issue_t      [     NumLlcPorts-1:0]                     issue_o,
  output pf_event_t       [    Cfg.NumCores-1:0]                     cand_drop_o,
  output pf_event_t       [       TrigLanes-1:0]                     head_drop_o,
  output pfq_core_cnt_t   [    Cfg.NumCores-1:0]                     filt_cnt_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned NumCores = Cfg.NumCores;

  typedef logic [NumCores-1:0] core_vec_t;

  typedef struct packed {
    stream_id_t stream;
    gen_t       gen;
  } drop_t;

  // ==========================================================================
  // State
  // ==========================================================================

  core_vec_t                       miss_valid_q;
  line_addr_t    [   NumCores-1:0] miss_addr_q;
  logic          [NumLlcPorts-1:0] issue_valid_q;
  pfq_issue_t    [NumLlcPorts-1:0] issue_q;
  core_vec_t                       cand_drop_valid_q;
  drop_t         [   NumCores-1:0] cand_drop_q;
  logic          [  TrigLanes-1:0] head_drop_valid_q;
  drop_t         [  TrigLanes-1:0] head_drop_q;
  pfq_core_cnt_t [   NumCores-1:0] filt_cnt_q;

  // ==========================================================================
  // Recent lookups
  // ==========================================================================

  // A lookup handshaked in this cycle or the one before stops a request of
  // the next cycle, and so does a miss two cycles before. An ordinary
  // candidate also carries the misses of its whole wait in slot_seen_i.
  function automatic logic demand_hit(logic raw_valid, line_addr_t raw_addr, logic now_valid,
                                      line_addr_t now_addr, logic miss_valid, line_addr_t miss_addr,
                                      line_addr_t addr);
    return (raw_valid && (raw_addr == addr)) || (now_valid && (now_addr == addr)) ||
           (miss_valid && (miss_addr == addr));
  endfunction

  core_vec_t raw_lookup;

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      raw_lookup[c] = lookup_req_i[c].valid && port_ready_i;
    end
  end

  // ==========================================================================
  // Queries
  // ==========================================================================

  // Heads take the first queries and the slots the last ones. No check
  // waits for the head's issue bit or a kill, which come late from the
  // stream engine and are applied after the compares.
  localparam int unsigned SlotQuery = TrigLanes;

  line_addr_t [Queries-1:0] query_addr;
  core_id_t   [Queries-1:0] query_core;
  logic       [Queries-1:0] query_demand;

  always_comb begin
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      query_addr[l] = head_i[l].addr;
      query_core[l] = head_i[l].core;
    end
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      query_addr[SlotQuery+p] = slot_i[p].addr;
      query_core[SlotQuery+p] = slot_core_i[p];
    end

    // Lookups of the query's core first, then one compare of each
    for (int unsigned q = 0; q < Queries; q++) begin
      logic       raw_valid;
      line_addr_t raw_addr;
      logic       now_valid;
      line_addr_t now_addr;
      logic       miss_valid;
      line_addr_t miss_addr;
      raw_valid  = 1'b0;
      raw_addr   = '0;
      now_valid  = 1'b0;
      now_addr   = '0;
      miss_valid = 1'b0;
      miss_addr  = '0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        logic own;
        own        = query_core[q] == core_id_t'(c);
        raw_valid  = raw_valid | (own && raw_lookup[c]);
        raw_addr   = raw_addr | ({LineAddrWidth{own}} & lookup_req_i[c].addr);
        now_valid  = now_valid | (own && lookup_i[c].valid);
        now_addr   = now_addr | ({LineAddrWidth{own}} & lookup_i[c].addr);
        miss_valid = miss_valid | (own && miss_valid_q[c]);
        miss_addr  = miss_addr | ({LineAddrWidth{own}} & miss_addr_q[c]);
      end
      query_demand[q] = demand_hit(raw_valid, raw_addr, now_valid, now_addr, miss_valid, miss_addr,
                                   query_addr[q]);
    end
  end

  assign query_addr_o = query_addr;
  assign query_core_o = query_core;

  // ==========================================================================
  // Head candidates
  // ==========================================================================

  // Every reason to drop a head is known early, and the late issue bits
  // only gate the result
  logic [TrigLanes-1:0] head_issue;
  logic [TrigLanes-1:0] head_probe;
  logic [TrigLanes-1:0] head_reject;
  logic                 head_same;
  logic [TrigLanes-1:0] head_drop;
  logic [TrigLanes-1:0] head_select;
  logic                 head_twin;

  always_comb begin
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      head_issue[l] = head_i[l].valid && head_i[l].issue;
      head_probe[l] = 1'b0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (head_i[l].core == core_id_t'(c)) begin
          head_probe[l] = probe_hit_i[c][l];
        end
      end
      head_reject[l] = filter_hit_i[l] || inflight_hit_i[l] || head_probe[l] || query_demand[l];
    end
    head_same      = head_i[0].addr == head_i[1].addr;

    head_select[0] = head_issue[0] && !head_reject[0];
    head_drop[0]   = head_issue[0] && head_reject[0];
    head_twin      = head_select[0] && head_same;
    head_select[1] = head_issue[1] && !head_reject[1] && !head_twin;
    head_drop[1]   = head_issue[1] && (head_reject[1] || head_twin);
  end

  // ==========================================================================
  // Slot candidates
  // ==========================================================================

  // A candidate of a stream killed or reallocated in this cycle leaves its
  // slot without an event. The slot's stream is one-hot, so the late kill
  // meets it in an AND-OR rather than through a mux over every stream.
  // A slot waits while a head stands on its port, or a head of its core on
  // either port, so a core never gets a head and an ordinary in one cycle.
  // The hold reads the registered valid bit and not the late issue bit, so a
  // refused or withdrawn head, or one that missed the index, holds as well.
  logic [NumLlcPorts-1:0]                  slot_kill;
  logic [NumLlcPorts-1:0]                  slot_hold;
  logic [NumLlcPorts-1:0]                  slot_probe;
  logic [NumLlcPorts-1:0]                  slot_reject;
  logic [  TrigLanes-1:0][NumLlcPorts-1:0] slot_head_core;
  logic [  TrigLanes-1:0][NumLlcPorts-1:0] slot_head_line;
  logic                                    slot_same;
  logic [NumLlcPorts-1:0]                  slot_eq_head;
  logic [NumLlcPorts-1:0]                  slot_twin;
  logic [NumLlcPorts-1:0]                  slot_check;
  logic [NumLlcPorts-1:0]                  slot_drop;
  logic [NumLlcPorts-1:0]                  slot_select;

  // Compares
  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      slot_probe[p] = 1'b0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (slot_core_i[p] == core_id_t'(c)) begin
          slot_probe[p] = probe_hit_i[c][PbufProbes-1];
        end
      end
      slot_reject[p] = filter_hit_i[SlotQuery+p] || inflight_hit_i[SlotQuery+p] || slot_probe[p] ||
                       query_demand[SlotQuery+p] || slot_seen_i[p];
      for (int unsigned l = 0; l < TrigLanes; l++) begin
        slot_head_core[l][p] = head_i[l].core == slot_core_i[p];
        slot_head_line[l][p] = head_i[l].addr == slot_i[p].addr;
      end
    end
    slot_same = slot_i[0].addr == slot_i[1].addr;
  end

  // Late qualifiers. The kill comes last from the stream engine, so every
  // other term is settled without it and the kill only gates the result.
  logic [NumLlcPorts-1:0] slot_head_wait;
  logic [NumLlcPorts-1:0] slot_ready;
  logic [NumLlcPorts-1:0] slot_pass;
  logic                   slot_pass_twin;

  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      slot_kill[p] = slot_valid_i[p] && ((slot_stream_i[p] & kill_i) != '0);
      for (int unsigned k = 0; k < StreamAllocLanes; k++) begin
        if (realloc_i[k].valid && (realloc_i[k].stream == slot_i[p].stream)) begin
          slot_kill[p] = slot_valid_i[p];
        end
      end
      slot_head_wait[p] = head_i[p].valid || (head_i[0].valid && slot_head_core[0][p]) ||
                          (head_i[1].valid && slot_head_core[1][p]);
      slot_hold[p] = slot_valid_i[p] && !slot_kill[p] && slot_head_wait[p];
      slot_eq_head[p] = (head_select[0] && slot_head_line[0][p]) ||
                        (head_select[1] && slot_head_line[1][p]);
      slot_ready[p] = slot_valid_i[p] && !slot_head_wait[p];
      slot_check[p] = slot_ready[p] && !slot_kill[p];
    end

    // Drop rules for the two slots, then the equal-line rule in port order
    slot_pass[0]   = slot_ready[0] && !slot_reject[0] && !slot_eq_head[0];
    slot_pass[1]   = slot_ready[1] && !slot_reject[1] && !slot_eq_head[1];
    slot_pass_twin = slot_pass[0] && slot_same;

    slot_twin[0]   = slot_eq_head[0];
    slot_select[0] = slot_pass[0] && !slot_kill[0];
    slot_drop[0]   = slot_check[0] && (slot_reject[0] || slot_twin[0]);
    slot_twin[1]   = slot_eq_head[1] || (slot_pass_twin && !slot_kill[0]);
    slot_select[1] = slot_pass[1] && !slot_kill[1] && !(slot_pass_twin && !slot_kill[0]);
    slot_drop[1]   = slot_check[1] && (slot_reject[1] || slot_twin[1]);
  end

  assign slot_hold_o = slot_hold;

  // ==========================================================================
  // Probes
  // ==========================================================================

  // The two slots never hold one core, so each core probes for at most one
  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      for (int unsigned l = 0; l < TrigLanes; l++) begin
        probe_addr_o[c][l] = head_i[l].addr;
      end
      probe_addr_o[c][PbufProbes-1] = (slot_valid_i[1] && (slot_core_i[1] == core_id_t'(c))) ?
                                      slot_i[1].addr : slot_i[0].addr;
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================

  // Port 0 takes the lowest free entry and port 1 the highest
  logic       [NumLlcPorts-1:0] issue_valid_d;
  pfq_issue_t [NumLlcPorts-1:0] issue_d;

  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      issue_valid_d[p] = head_select[p] || slot_select[p];
      if (head_select[p]) begin
        issue_d[p].addr   = head_i[p].addr;
        issue_d[p].core   = head_i[p].core;
        issue_d[p].stream = head_i[p].stream;
        issue_d[p].gen    = head_i[p].gen;
      end else begin
        issue_d[p].addr   = slot_i[p].addr;
        issue_d[p].core   = slot_core_i[p];
        issue_d[p].stream = slot_i[p].stream;
        issue_d[p].gen    = slot_i[p].gen;
      end
      issue_d[p].id = free_idx_i[p];
    end
  end

  assign issue_valid_d_o = issue_valid_d;
  assign issue_d_o       = issue_d;

  // ==========================================================================
  // Drop reasons
  // ==========================================================================

  // A drop is counted once, under the first reason in the order in flight,
  // held, recent, demand. A line equal to the other selection of the cycle
  // counts as in flight.
  typedef enum logic [1:0] {
    ReasonInflight = 2'd0,
    ReasonHeld     = 2'd1,
    ReasonRecent   = 2'd2,
    ReasonDemand   = 2'd3
  } reason_e;

  localparam int unsigned Checks = TrigLanes + NumLlcPorts;

  function automatic reason_e drop_reason(logic inflight, logic held, logic recent);
    if (inflight) begin
      return ReasonInflight;
    end else if (held) begin
      return ReasonHeld;
    end else if (recent) begin
      return ReasonRecent;
    end
    return ReasonDemand;
  endfunction

  logic          [  Checks-1:0] check_drop;
  core_id_t      [  Checks-1:0] check_core;
  reason_e       [  Checks-1:0] check_reason;
  pfq_core_cnt_t [NumCores-1:0] filt_cnt_d;

  always_comb begin
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      check_drop[l] = head_drop[l];
      check_core[l] = head_i[l].core;
      check_reason[l] =
          drop_reason(inflight_hit_i[l] || ((l == 1) && head_twin), head_probe[l], filter_hit_i[l]);
    end
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      check_drop[TrigLanes+p] = slot_drop[p];
      check_core[TrigLanes+p] = slot_core_i[p];
      check_reason[TrigLanes+p] = drop_reason(inflight_hit_i[SlotQuery+p] || slot_twin[p],
                                              slot_probe[p], filter_hit_i[SlotQuery+p]);
    end

    // A port checks its head or its slot, so a core counts two drops at most
    for (int unsigned c = 0; c < NumCores; c++) begin
      filt_cnt_d[c] = '0;
      for (int unsigned k = 0; k < Checks; k++) begin
        if (check_drop[k] && (check_core[k] == core_id_t'(c))) begin
          unique case (check_reason[k])
            ReasonInflight: filt_cnt_d[c].filt_inflight = filt_cnt_d[c].filt_inflight + 2'd1;
            ReasonHeld:     filt_cnt_d[c].filt_held = filt_cnt_d[c].filt_held + 2'd1;
            ReasonRecent:   filt_cnt_d[c].filt_recent = filt_cnt_d[c].filt_recent + 2'd1;
            default:        filt_cnt_d[c].filt_demand = filt_cnt_d[c].filt_demand + 2'd1;
          endcase
        end
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  core_vec_t                cand_drop_valid_d;
  drop_t     [NumCores-1:0] cand_drop_d;

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      cand_drop_valid_d[c] = 1'b0;
      cand_drop_d[c]       = '0;
      for (int unsigned p = 0; p < NumLlcPorts; p++) begin
        if (slot_drop[p] && (slot_core_i[p] == core_id_t'(c))) begin
          cand_drop_valid_d[c] = 1'b1;
          cand_drop_d[c]       = '{stream: slot_i[p].stream, gen: slot_i[p].gen};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_valid_q      <= '0;
      issue_valid_q     <= '0;
      cand_drop_valid_q <= '0;
      head_drop_valid_q <= '0;
      filt_cnt_q        <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        miss_valid_q[c] <= lookup_i[c].valid && !lookup_i[c].hit;
      end
      issue_valid_q     <= issue_valid_d;
      cand_drop_valid_q <= cand_drop_valid_d;
      head_drop_valid_q <= head_drop;
      filt_cnt_q        <= filt_cnt_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      miss_addr_q[c] <= lookup_i[c].addr;
      cand_drop_q[c] <= cand_drop_d[c];
    end
    issue_q <= issue_d;
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      head_drop_q[l] <= '{stream: head_i[l].stream, gen: head_i[l].gen};
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign issue_valid_o = issue_valid_q;
  assign issue_o       = issue_q;
  assign filt_cnt_o    = filt_cnt_q;

  always_comb begin
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      head_drop_o[l] = '{
          valid: head_drop_valid_q[l],
          kind: EvDropped,
          stream: head_drop_q[l].stream,
          gen: head_drop_q[l].gen
      };
    end
    for (int unsigned c = 0; c < NumCores; c++) begin
      cand_drop_o[c] = '{
          valid: cand_drop_valid_q[c],
          kind: EvDropped,
          stream: cand_drop_q[c].stream,
          gen: cand_drop_q[c].gen
      };
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  for (genvar l = 0; l < TrigLanes; l++) begin : g_lane_checks
    a_head_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_i[l].valid |-> head_i[l].port == 1'(l))
    else $error("dpf_pfq_issue: head port differs from its lane");
  end

  // No request for a line its core looked up one or two cycles before
  for (genvar c = 0; c < NumCores; c++) begin : g_demand_checks
    for (genvar p = 0; p < NumLlcPorts; p++) begin : g_port
      a_no_request_after_lookup :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        issue_valid_q[p] && (issue_q[p].core == core_id_t'(c)) |->
          !($past(raw_lookup[c]) && ($past(lookup_req_i[c].addr) == issue_q[p].addr)) && !($past(lookup_i[c].valid) && ($past(lookup_i[c].addr) == issue_q[p].addr)))
      else $error("dpf_pfq_issue: request for a line of a recent lookup");
    end
  end

  for (genvar p = 0; p < NumLlcPorts; p++) begin : g_port_checks
    a_one_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(head_select[p] && slot_select[p]))
    else $error("dpf_pfq_issue: head and slot requested on one port");
  end

  a_two_checks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(check_drop) <= NumLlcPorts)
  else $error("dpf_pfq_issue: more drops than ports in one cycle");

  a_distinct_lines :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_valid_q[0] && issue_valid_q[1] |-> issue_q[0].addr != issue_q[1].addr)
  else $error("dpf_pfq_issue: one line requested twice in a cycle");
  a_slot_cores :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_valid_i[0] && slot_valid_i[1] |-> slot_core_i[0] != slot_core_i[1])
  else $error("dpf_pfq_issue: both slots hold one core");

  if (TrigLanes != NumLlcPorts) begin : g_lane_check
    $error("dpf_pfq_issue: every port needs one head lane");
  end
`endif

  // verilog_format: on
endmodule
