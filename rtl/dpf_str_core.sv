// ============================================================================
// dpf_str_core.sv : Per-core trigger, candidate and replacement logic
// ============================================================================

module dpf_str_core
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg        = DefaultCfg,
  parameter  int unsigned Core       = 0,
  localparam int unsigned Spc        = Cfg.NumStreams / Cfg.NumCores,
  localparam int unsigned QCntWidth  = $clog2(Cfg.StreamQueueDepth + 1),
  localparam int unsigned IssueWidth = 5,
  localparam int unsigned HeldWidth  = 6,
  localparam int unsigned PopWidth   = 3,
  localparam int unsigned RelWidth   = 4,
  localparam int unsigned PickLanes  = StreamAllocLanes,
  localparam int unsigned SkipWidth  = 2
) (
  input logic       clk_i,
  input logic       rst_ni,
  input logic       pf_active_i,
  input lookahead_t lookahead_i,

  // Trigger decision
  input  pbuf_lookup_t lookup_i,
  output trig_req_t    trig_o,
  output logic         trig_held_o,
  output logic         mismatch_o,
  output logic         late_o,

  // Contexts of this core
  input  logic       [Spc-1:0]                       active_i,
  input  gen_t       [Spc-1:0]                       gen_i,
  input  logic       [Spc-1:0][       QCntWidth-1:0] qcount_i,
  input  line_addr_t [Spc-1:0][StreamQueueMatch-1:0] front_i,
  input  logic       [Spc-1:0][       HeldWidth-1:0] held_i,
  input  logic       [Spc-1:0]                       reading_i,
  input  logic       [Spc-1:0]                       alloc_i,
  input  logic       [Spc-1:0]                       kill_i,
  output logic       [Spc-1:0][        PopWidth-1:0] pop_o,
  output logic       [Spc-1:0]                       issue_o,
  output logic       [Spc-1:0][        RelWidth-1:0] release_o,
  output logic       [Spc-1:0][        RelWidth-1:0] confirm_o,
  output logic       [Spc-1:0][        RelWidth-1:0] refund_o,
  output logic       [Spc-1:0]                       advance_o,
  output logic       [Spc-1:0]                       choose_o,
  output logic       [Spc-1:0]                       match_o,
  output logic       [Spc-1:0]                       hist_hit_o,
  output logic       [Spc-1:0]                       dup_kill_o,
  output logic       [Spc-1:0][  StreamRetained-1:0] retain_clear_o,
  output logic       [Spc-1:0]                       resolve_o,
  output logic       [Spc-1:0]                       resolve_drop_o,
  output logic       [Spc-1:0]                       skip_set_o,
  output logic       [Spc-1:0][       SkipWidth-1:0] skip_value_o,
  output logic       [       SkipWidth-1:0]          skip_distance_o,
  input  line_addr_t [Spc-1:0][  StreamRetained-1:0] retained_i,
  input  logic       [Spc-1:0][  StreamRetained-1:0] retained_valid_i,
  input  logic       [Spc-1:0][  StreamRetained-1:0] retained_hist_i,
  input  logic       [Spc-1:0][  StreamRetained-1:0] retained_wait_i,
  input  logic       [Spc-1:0][  StreamRetained-1:0] retained_done_i,
  input  logic       [Spc-1:0]                       keep_room_i,
  input  logic       [Spc-1:0]                       wait_lost_i,
  input  logic       [Spc-1:0][StreamQueueMatch-1:0] front_hist_i,
  input  logic       [Spc-1:0][       SkipWidth-1:0] skip_i,
  input  logic       [Spc-1:0]                       confirmed_i,
  input  logic       [Spc-1:0]                       catching_i,
  input  logic       [Spc-1:0]                       first_out_i,
  input  logic       [Spc-1:0][      IssueWidth-1:0] ahead_i,
  input  logic       [Spc-1:0][      IssueWidth-1:0] depth_i,
  input  logic       [Spc-1:0]                       exempt_i,
  output logic                                       starved_o,

  // Replacement order for new streams
  output logic [PickLanes-1:0]          pick_valid_o,
  output logic [PickLanes-1:0][Spc-1:0] pick_o,

  // Ordinary candidates
  output pf_cand_t cand_o,
  input  logic     cand_ready_i,
  input  logic     cand_turn_i,

  // Events that end an issued line
  input pf_event_t [PbufEventLanes-1:0] pbuf_event_i,
  input pf_event_t                      cand_drop_i,
  input pf_event_t [     TrigLanes-1:0] head_drop_i,

  // Pending lines allocated for this core's LLC requests
  input pbuf_alloc_t [NumLlcPorts-1:0] issued_i
);

  localparam int unsigned LocalWidth = (Spc > 1) ? $clog2(Spc) : 1;
  localparam int unsigned EvLanes = PbufEventLanes + 1 + TrigLanes;
  localparam int unsigned StreamBase = Core * Spc;

  logic [Spc-1:0] credit;
  logic           start_held;

  // ==========================================================================
  // Queue match against the lookup
  // ==========================================================================

  localparam int unsigned TurnCycles = Cfg.NumCores / NumLlcPorts;
  localparam int unsigned GapWidth   = $clog2(TurnCycles + 6);
  localparam int unsigned GapMax     = (1 << GapWidth) - 1;
  localparam int unsigned SkipMax    = StreamRetained - 1;

  // Skip distance for a lookup gap, the least D with (gap-1)*D >= W+5-gap.
  // A kept match leaves at most three kept addresses after it, so a larger D
  // would be renewed by every lookup and never run out.
  function automatic logic [SkipWidth-1:0] skip_for_gap(int unsigned gap);
    int unsigned need;
    int unsigned distance;
    need = TurnCycles + 5;
    if (gap >= need) begin
      distance = 0;
    end else if (gap <= 1) begin
      distance = SkipMax;
    end else begin
      distance = (need - gap + gap - 2) / (gap - 1);
    end
    return SkipWidth'((distance > SkipMax) ? SkipMax : distance);
  endfunction

  function automatic logic [GapMax:0][SkipWidth-1:0] skip_table();
    logic [GapMax:0][SkipWidth-1:0] table_values;
    for (int unsigned g = 0; g <= GapMax; g++) begin
      table_values[g] = skip_for_gap(g);
    end
    return table_values;
  endfunction

  localparam logic [GapMax:0][SkipWidth-1:0] SkipTable = skip_table();

  logic [Spc-1:0][StreamQueueMatch-1:0] addr_match;
  logic [Spc-1:0][  StreamRetained-1:0] kept_match;
  logic [Spc-1:0]                       front_any;
  logic [Spc-1:0]                       kept_any;
  logic [Spc-1:0]                       addr_match_any;
  logic [Spc-1:0]                       late_hit;
  logic [Spc-1:0][        PopWidth-1:0] late_pop;
  logic [Spc-1:0][  StreamRetained-1:0] kept_clear;
  logic [Spc-1:0][       SkipWidth-1:0] kept_skip;
  logic [Spc-1:0]                       live_any;
  logic [Spc-1:0]                       found_pending;
  logic                                 lookup_miss;
  logic                                 trigger;

  assign lookup_miss = lookup_i.valid && !lookup_i.hit;

  // Lookup gap of the core and the skip distance it needs. A lookup's own
  // skip takes the gap that ends at it, and a catch-up the latest gap.
  logic [ GapWidth-1:0] since_q;
  logic [SkipWidth-1:0] skip_distance_q;
  logic [SkipWidth-1:0] skip_distance;

  assign skip_distance = SkipTable[since_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_q         <= '1;
      skip_distance_q <= SkipTable[GapMax];
    end else if (lookup_i.valid) begin
      since_q         <= GapWidth'(1);
      skip_distance_q <= skip_distance;
    end else if (since_q != '1) begin
      since_q <= since_q + 1'b1;
    end
  end

  assign skip_distance_o = skip_distance_q;

  // A stream skips ahead only while the arbiter makes the core's candidates
  // wait for their port turns. With the ports free the next address is
  // requested before the core gets there, and skipping would only lose
  // coverage.
  for (genvar s = 0; s < Spc; s++) begin : g_match
    for (genvar k = 0; k < StreamQueueMatch; k++) begin : g_slot
      assign addr_match[s][k] = lookup_i.valid && active_i[s] && (32'(qcount_i[s]) > k) &&
                                (front_i[s][k] == lookup_i.addr);
    end
    // A requested address no longer matches a miss. It marks where the core
    // is only for a lookup that finds its line pending or hits it.
    for (genvar j = 0; j < StreamRetained; j++) begin : g_kept
      assign kept_match[s][j] = lookup_i.valid && active_i[s] && retained_valid_i[s][j] &&
                                (retained_i[s][j] == lookup_i.addr) &&
                                (!retained_done_i[s][j] || lookup_i.hit || lookup_i.pending);
    end
    assign front_any[s]      = |addr_match[s];
    assign kept_any[s]       = |kept_match[s];
    assign live_any[s]       = |(kept_match[s] & ~retained_done_i[s]);
    assign addr_match_any[s] = front_any[s] || kept_any[s];

    // The first matching position and every address ahead of it leave
    always_comb begin
      late_pop[s] = '0;
      for (int k = StreamQueueMatch - 1; k >= 0; k--) begin
        if (addr_match[s][k]) begin
          late_pop[s] = PopWidth'(k + 1);
        end
      end
    end

    // The oldest kept match, the kept addresses before it, and the distance
    // still to skip beyond those chosen or skipped after it
    always_comb begin
      kept_clear[s] = '0;
      kept_skip[s]  = skip_distance;
      for (int j = 0; j < StreamRetained; j++) begin
        if (kept_match[s][j]) begin
          kept_clear[s] = ~((StreamRetained'(1) << j) - 1'b1);
          kept_skip[s]  = (SkipWidth'(j) >= skip_distance) ? '0 : skip_distance - SkipWidth'(j);
        end
      end
    end

    assign hist_hit_o[s] = |(addr_match[s] & front_hist_i[s]) ||
                           |(kept_match[s] & retained_hist_i[s]);
    assign match_o[s] = addr_match_any[s];

    // A miss on a kept address advances from there and skips again. A hit
    // only retires the kept addresses up to it. A lookup that finds a
    // requested line pending is late in the buffer alone, and it skips the
    // stream as a late advance would.
    assign late_hit[s] = lookup_miss && (front_any[s] || live_any[s]);
    assign found_pending[s] = lookup_miss && kept_any[s] && !live_any[s];
    assign retain_clear_o[s] = kept_any[s] ? kept_clear[s] : late_hit[s] ? '1 : '0;
    assign skip_set_o[s] = (late_hit[s] || found_pending[s]) && cand_turn_i;
    assign skip_value_o[s] = kept_any[s] ? kept_skip[s] : skip_distance;
  end

  // Where exactly one of contexts i and j has an event, order[i][j] takes
  // event_value when it is i and the inverse when it is j
  function automatic logic [Spc-1:0][Spc-1:0] order_next(logic [Spc-1:0][Spc-1:0] order,
                                                         logic [Spc-1:0] events, logic event_value);
    logic [Spc-1:0][Spc-1:0] updated;
    updated = order;
    for (int i = 0; i < Spc; i++) begin
      for (int j = 0; j < Spc; j++) begin
        if (i != j) begin
          if (events[i] && !events[j]) begin
            updated[i][j] = event_value;
          end else if (!events[i] && events[j]) begin
            updated[i][j] = !event_value;
          end
        end
      end
    end
    return updated;
  endfunction

  // Streams started in allocation order, so that of two on one walk the
  // younger is killed. younger_q[i][j] is set when i was allocated after j.
  logic [Spc-1:0][Spc-1:0] younger_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      younger_q <= '0;
    end else begin
      younger_q <= order_next(younger_q, alloc_i, 1'b1);
    end
  end

  for (genvar s = 0; s < Spc; s++) begin : g_dup
    assign dup_kill_o[s] = addr_match_any[s] && !alloc_i[s] &&
                           ((addr_match_any & ~alloc_i & younger_q[s]) != '0);
  end
  assign late_o     = |late_hit;
  assign mismatch_o = lookup_miss && !lookup_i.pending && !late_o;
  assign trigger    = mismatch_o && pf_active_i && !start_held;

  // A miss held back by a waiting stream counts as a refused trigger
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trig_o      <= '0;
      trig_held_o <= 1'b0;
    end else begin
      trig_held_o  <= mismatch_o && pf_active_i && start_held;
      trig_o.valid <= trigger;
      trig_o.addr  <= lookup_i.addr;
      trig_o.asid  <= lookup_i.asid;
      trig_o.vmid  <= lookup_i.vmid;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  pf_event_t [EvLanes-1:0] events;

  assign events = {head_drop_i, cand_drop_i, pbuf_event_i};

  for (genvar s = 0; s < Spc; s++) begin : g_event
    logic [EvLanes-1:0] hit;

    for (genvar e = 0; e < EvLanes; e++) begin : g_lane
      assign hit[e] = events[e].valid &&
                      (events[e].stream == StreamIdWidth'(StreamBase + s)) &&
                      (events[e].gen == gen_i[s]);
    end

    always_comb begin
      release_o[s] = '0;
      credit[s]    = 1'b0;
      confirm_o[s] = '0;
      refund_o[s]  = '0;
      for (int e = 0; e < EvLanes; e++) begin
        release_o[s] = release_o[s] + RelWidth'(hit[e]);
        if (hit[e] && (events[e].kind == EvUsed)) begin
          credit[s] = 1'b1;
        end
        if (hit[e] && ((events[e].kind == EvUsed) || (events[e].kind == EvLate))) begin
          confirm_o[s] = confirm_o[s] + 1'b1;
        end
        if (hit[e] && (events[e].kind == EvDropped)) begin
          refund_o[s] = refund_o[s] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Requests and drops of chosen addresses
  // ==========================================================================

  // The buffer allocates a request's pending line in the request cycle, and a
  // drop event arrives in the cycle the request would have been valid, so
  // either one ends the stream's oldest chosen address that still waits
  logic [Spc-1:0][NumLlcPorts-1:0] requested;
  logic                            unused_issued;

  for (genvar s = 0; s < Spc; s++) begin : g_resolve
    for (genvar p = 0; p < NumLlcPorts; p++) begin : g_port
      assign requested[s][p] = issued_i[p].valid &&
                               (issued_i[p].stream == StreamIdWidth'(StreamBase + s)) &&
                               (issued_i[p].gen == gen_i[s]);
    end
    assign resolve_o[s]      = (requested[s] != '0) || (refund_o[s] != '0);
    assign resolve_drop_o[s] = (refund_o[s] != '0);
  end

  always_comb begin
    unused_issued = 1'b0;
    for (int p = 0; p < NumLlcPorts; p++) begin
      unused_issued = unused_issued ^ (^{issued_i[p].addr, issued_i[p].inflight});
    end
  end

  // ==========================================================================
  // Credit age order
  // ==========================================================================

  // older_q[i][j] is set when context i was credited before context j
  logic [Spc-1:0][Spc-1:0] older_q;
  logic [Spc-1:0]          refresh;

  assign refresh = credit | alloc_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Spc; i++) begin
        for (int j = 0; j < Spc; j++) begin
          older_q[i][j] <= (i < j);
        end
      end
    end else begin
      older_q <= order_next(older_q, refresh, 1'b0);
    end
  end

  // ==========================================================================
  // Context for a new stream
  // ==========================================================================

  // A stream still waiting for its first line is replaced unless confirmed.
  // Otherwise a free context is taken first, then the oldest credit among
  // those that are not confirmed and catching up. One start per cycle.
  logic [       Spc-1:0] waiting;
  logic [       Spc-1:0] free;
  logic [       Spc-1:0] open;
  logic                  free_any;
  logic [       Spc-1:0] lowest_free;
  logic [LocalWidth-1:0] free_index;
  logic                  unused_free_index;
  logic [       Spc-1:0] oldest;
  logic [       Spc-1:0] pick;

  assign waiting = active_i & first_out_i;
  assign free    = ~active_i;
  assign open    = active_i & ~(confirmed_i & catching_i);

  // A confirmed stream waiting for its first line refuses every index hit of
  // its core, so a miss in that time is no trigger. An admitted trigger holds
  // a port slot of the arbiter whether or not its hit starts a stream.
  assign start_held = |(waiting & confirmed_i);

  dpf_first_set #(
    .Width(Spc)
  ) u_lowest_free (
    .bits_i (free),
    .found_o(free_any),
    .first_o(lowest_free),
    .index_o(free_index)
  );

  assign unused_free_index = ^free_index;

  for (genvar i = 0; i < Spc; i++) begin : g_oldest
    logic [Spc-1:0] beaten;

    for (genvar j = 0; j < Spc; j++) begin : g_pair
      if (i == j) begin : g_self
        assign beaten[j] = 1'b0;
      end else begin : g_other
        assign beaten[j] = open[j] && !older_q[i][j];
      end
    end
    assign oldest[i] = open[i] && (beaten == '0);
  end

  always_comb begin
    if (waiting != '0) begin
      pick = waiting & ~confirmed_i;
    end else if (free_any) begin
      pick = lowest_free;
    end else begin
      pick = oldest;
    end
  end

  // Whether a context can be had, from the flops without the choice itself,
  // because it gates the first successor's issue. The credit order is total,
  // so an open context always has an oldest one.
  logic pick_any;

  assign pick_any = (waiting != '0) ? ((waiting & ~confirmed_i) != '0) :
                                      ((active_i & confirmed_i & catching_i) != '1);

  assign pick_o[0] = pick;
  assign pick_valid_o[0] = pick_any;
  for (genvar p = 1; p < PickLanes; p++) begin : g_no_pick
    assign pick_o[p]       = '0;
    assign pick_valid_o[p] = 1'b0;
  end

  // ==========================================================================
  // Ordinary candidate
  // ==========================================================================

  // An address leaves the queue when it is chosen and stays matchable among
  // the kept addresses, so a lookup after its take is still a late match.
  // The choice and the take reach the context from flops, one cycle later,
  // and the context shows the core its state with both already applied.
  pf_cand_t                  cand_q;
  logic     [       Spc-1:0] choose_q;
  logic     [       Spc-1:0] issue_q;
  logic     [       Spc-1:0] take;
  logic     [LocalWidth-1:0] cand_local;
  logic                      handshake;
  logic                      cand_kill;
  logic                      load;
  logic                      choose;
  logic     [       Spc-1:0] eligible;
  logic     [       Spc-1:0] gnt;
  logic     [LocalWidth-1:0] gnt_idx;
  logic                      gnt_valid;
  logic     [IssueWidth-1:0] limit;
  logic     [       Spc-1:0] starved;

  assign cand_local = LocalWidth'(cand_q.stream - StreamIdWidth'(StreamBase));
  assign handshake = cand_q.valid && cand_ready_i;
  assign cand_kill = cand_q.valid && kill_i[cand_local];

  // A candidate of a stream killed in this cycle is withdrawn unless taken.
  // In turn mode the next address is chosen only when the arbiter can take it
  // at once, so that it does not wait a turn behind the one just taken.
  assign load   = !cand_q.valid || handshake || cand_kill;
  assign choose = load && (!cand_turn_i || (cand_ready_i && !cand_q.valid));
  assign limit      = (lookahead_i > lookahead_t'(LookaheadMax)) ? IssueWidth'(LookaheadMax) :
                      (lookahead_i == '0)                        ? IssueWidth'(1) :
                                                                   IssueWidth'(lookahead_i);

  for (genvar s = 0; s < Spc; s++) begin : g_cand
    logic                  is_cand;
    logic [IssueWidth-1:0] ahead_next;
    logic                  within_limits;
    logic                  held_room;

    assign is_cand = (cand_local == LocalWidth'(s));
    assign take[s] = handshake && is_cand && (cand_q.gen == gen_i[s]);
    assign ahead_next = ahead_i[s] + IssueWidth'(take[s]);
    assign within_limits = (ahead_next < limit) && (ahead_next < depth_i[s]);
    // Detached lines included, a stream holds at most twice its lookahead
    assign held_room = (held_i[s] + HeldWidth'(take[s])) < {limit, 1'b0};

    // Allowed to issue, nothing queued, and a history read under way
    assign starved[s] = active_i[s] && (qcount_i[s] == '0) && reading_i[s] &&
                        (ahead_i[s] < limit) && (ahead_i[s] < depth_i[s]);

    // The second stored successor goes whatever the counts
    assign eligible[s] = active_i[s] && !alloc_i[s] && !kill_i[s] && !addr_match_any[s] &&
                         (qcount_i[s] != '0) && (skip_i[s] == '0) && keep_room_i[s] &&
                         ((within_limits && held_room) || exempt_i[s]);
    assign advance_o[s] = late_hit[s];
    assign pop_o[s] = (late_hit[s] && !kept_any[s]) ? late_pop[s] : '0;
  end

  dpf_rr_arb #(
    .N(Spc)
  ) u_cand_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (eligible),
    .advance_i(choose),
    .gnt_o    (gnt),
    .gnt_idx_o(gnt_idx),
    .valid_o  (gnt_valid)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q <= '0;
    end else if (load) begin
      cand_q.valid <= gnt_valid && choose;
      if (gnt_valid) begin
        cand_q.addr   <= front_i[gnt_idx][0];
        cand_q.stream <= StreamIdWidth'(StreamBase) + StreamIdWidth'(gnt_idx);
        cand_q.gen    <= gen_i[gnt_idx];
      end
    end
  end

  // A take in the cycle of a reallocation belongs to the previous occupant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      choose_q <= '0;
      issue_q  <= '0;
    end else begin
      choose_q <= choose ? gnt : '0;
      issue_q  <= take & ~alloc_i;
    end
  end

  assign choose_o  = choose_q;
  assign issue_o   = issue_q;
  assign cand_o    = cand_q;
  assign starved_o = |starved;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_cand_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_q.valid && !cand_ready_i && !cand_kill |=> cand_q.valid && $stable(cand_q))
    else $error("dpf_str_core: candidate changed before acceptance");
  a_cand_own: assert property (@(posedge clk_i) disable iff (!rst_ni)
    cand_q.valid |-> (32'(cand_q.stream) - StreamBase) < Spc)
    else $error("dpf_str_core: candidate of another core");
  a_one_waiting: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(waiting))
    else $error("dpf_str_core: two streams wait for their first line");
  a_pick_onehot: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(pick))
    else $error("dpf_str_core: two contexts picked");
  for (genvar s = 0; s < Spc; s++) begin : g_resolve_checks
    logic       oldest_wait;
    line_addr_t oldest_addr;

    always_comb begin
      oldest_wait = 1'b0;
      oldest_addr = '0;
      for (int j = 0; j < StreamRetained; j++) begin
        if (retained_wait_i[s][j]) begin
          oldest_wait = 1'b1;
          oldest_addr = retained_i[s][j];
        end
      end
    end

    a_one_resolve: assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0({requested[s], refund_o[s] != '0}) && (refund_o[s] <= RelWidth'(1)))
      else $error("dpf_str_core: stream %0d ends two chosen addresses in one cycle", StreamBase + s);
    for (genvar p = 0; p < NumLlcPorts; p++) begin : g_port
      a_request_order: assert property (@(posedge clk_i) disable iff (!rst_ni)
        requested[s][p] && active_i[s] && !wait_lost_i[s] && oldest_wait |->
          oldest_addr == issued_i[p].addr)
        else $error("dpf_str_core: stream %0d request %h out of choice order", StreamBase + s,
                    issued_i[p].addr);
    end
  end
  a_pick_any: assert property (@(posedge clk_i) disable iff (!rst_ni)
    pick_any == (pick != '0))
    else $error("dpf_str_core: context availability differs from the pick");
  if (SkipMax >= (1 << SkipWidth)) begin : g_skip_width
    $error("dpf_str_core: skip distance %0d does not fit its %0d bits", SkipMax, SkipWidth);
  end
  a_skip_distance: assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(skip_distance_q) <= SkipMax)
    else $error("dpf_str_core: skip distance %0d above the kept places", skip_distance_q);
  a_no_trigger_on_hit: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_i.valid && (lookup_i.hit || lookup_i.pending) |-> !trigger)
    else $error("dpf_str_core: trigger on a buffer hit or pending line");
  a_held_alone: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(trig_held_o && trig_o.valid))
    else $error("dpf_str_core: held miss beside a trigger");
  // verilog_format: on
`endif

endmodule
