// ============================================================================
// dpf_pfq_sel.sv : Candidate input stage and round-robin port selection
// ============================================================================

module dpf_pfq_sel
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg = DefaultCfg
) (
  input  logic                                                       clk_i,
  input  logic                                                       rst_ni,
  input  pf_cand_t        [    Cfg.NumCores-1:0]                     cand_i,
  output logic            [    Cfg.NumCores-1:0]                     cand_ready_o,
  output logic            [    Cfg.NumCores-1:0]                     cand_turn_o,
  input  stream_realloc_t [StreamAllocLanes-1:0]                     realloc_i,
  input  logic            [  Cfg.NumStreams-1:0]                     kill_i,
  input  logic            [    Cfg.NumCores-1:0][   NumLlcPorts-1:0] bank_room_i,
  input  logic            [     NumLlcPorts-1:0]                     port_room_i,
  input  logic            [                 1:0]                     inflight_room_i,
  input  logic            [     NumLlcPorts-1:0]                     slot_hold_i,
  input  logic            [       TrigLanes-1:0]                     head_valid_i,
  input  core_id_t        [       TrigLanes-1:0]                     head_core_i,
  input  pbuf_lookup_t    [    Cfg.NumCores-1:0]                     lookup_i,
  output logic            [     NumLlcPorts-1:0]                     slot_valid_o,
  output pf_cand_t        [     NumLlcPorts-1:0]                     slot_o,
  output core_id_t        [     NumLlcPorts-1:0]                     slot_core_o,
  output logic            [     NumLlcPorts-1:0]                     slot_seen_o,
  output logic            [     NumLlcPorts-1:0][Cfg.NumStreams-1:0] slot_stream_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned NumCores = Cfg.NumCores;

  typedef logic [NumCores-1:0] core_vec_t;

  function automatic core_vec_t first_set(core_vec_t req);
    return req & ~(req - 1'b1);
  endfunction

  // Second lowest set bit, from prefix counts that saturate at two, so the
  // depth grows with log2 NumCores and not with a second find-first in series
  function automatic core_vec_t second_set(core_vec_t req);
    core_vec_t one;
    core_vec_t two;
    one = req;
    two = '0;
    for (int unsigned span = 1; span < NumCores; span = span * 2) begin
      two = two | (two << span) | (one & (one << span));
      one = one | (one << span);
    end
    return req & (one << 1) & ~(two << 1);
  endfunction

  // First set bit at or above the priority mask, else lowest overall
  function automatic core_vec_t rr_pick(core_vec_t req, core_vec_t mask);
    core_vec_t masked;
    masked = req & mask;
    if (masked != '0) begin
      return first_set(masked);
    end
    return first_set(req);
  endfunction

  // Second set bit in the same order
  function automatic core_vec_t rr_second(core_vec_t req, core_vec_t mask);
    core_vec_t masked;
    masked = req & mask;
    if (second_set(masked) != '0) begin
      return second_set(masked);
    end else if (masked != '0) begin
      return first_set(req & ~mask);
    end
    return second_set(req);
  endfunction

  // Order that starts at a core, or after it
  function automatic core_vec_t rr_from(core_vec_t core);
    return ~(core - 1'b1);
  endfunction

  function automatic core_vec_t rr_past(core_vec_t core);
    return core[NumCores-1] ? '1 : ~((core << 1) - 1'b1);
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  core_vec_t                                       main_valid_q;
  pf_cand_t  [   NumCores-1:0]                     main_q;
  core_vec_t                                       main_seen_q;
  core_vec_t                                       skid_valid_q;
  pf_cand_t  [   NumCores-1:0]                     skid_q;
  core_vec_t                                       skid_seen_q;
  core_vec_t                                       ready_q;
  core_vec_t                                       main_new_q;
  core_vec_t                                       turn_q;
  core_vec_t                                       rr_mask_q;
  core_vec_t [NumLlcPorts-1:0]                     alone_mask_q;
  core_vec_t                                       next_port_q;
  logic      [NumLlcPorts-1:0]                     slot_valid_q;
  pf_cand_t  [NumLlcPorts-1:0]                     slot_q;
  core_id_t  [NumLlcPorts-1:0]                     slot_core_q;
  logic      [NumLlcPorts-1:0]                     slot_seen_q;
  logic      [NumLlcPorts-1:0][Cfg.NumStreams-1:0] slot_stream_q;
  logic      [   NumCores-1:0][Cfg.NumStreams-1:0] main_stream_q;
  logic      [   NumCores-1:0][Cfg.NumStreams-1:0] skid_stream_q;

  // ==========================================================================
  // Reallocation and kill
  // ==========================================================================

  // Candidates of a reallocated or killed stream leave without an event, in
  // the input registers and at the handshake. A killed context is inactive
  // until reallocation resets its counts, so it needs no event. The input
  // registers keep their streams one-hot beside the candidate, because the
  // kill arrives late in the cycle and an AND-OR of the kill vector is
  // shallower than a select by stream number.
  logic      [   NumCores-1:0][Cfg.NumStreams-1:0] cand_stream;

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      cand_stream[c] = Cfg.NumStreams'(1) << cand_i[c].stream;
    end
  end

  core_vec_t main_kill;
  core_vec_t skid_kill;
  core_vec_t take_kill;
  core_vec_t cand_killed;

  always_comb begin
    main_kill   = '0;
    skid_kill   = '0;
    take_kill   = '0;
    cand_killed = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      main_kill[c]   = |(kill_i & main_stream_q[c]);
      skid_kill[c]   = |(kill_i & skid_stream_q[c]);
      cand_killed[c] = |(kill_i & cand_stream[c]);
      take_kill[c]   = cand_killed[c];
      for (int unsigned k = 0; k < StreamAllocLanes; k++) begin
        if (realloc_i[k].valid) begin
          main_kill[c] = main_kill[c] || (realloc_i[k].stream == main_q[c].stream);
          skid_kill[c] = skid_kill[c] || (realloc_i[k].stream == skid_q[c].stream);
          take_kill[c] = take_kill[c] || (realloc_i[k].stream == cand_i[c].stream);
        end
      end
    end
  end

  // ==========================================================================
  // Port selection
  // ==========================================================================

  // A slot is busy while a reserved first successor is checked on its port
  // or for its core, and its port and core sit out the selection. The test
  // reads only registered head fields, never the late issue bit or a kill,
  // so it covers every slot that dpf_pfq_issue holds.
  logic      [NumLlcPorts-1:0] slot_busy;
  core_vec_t                   busy_core;

  always_comb begin
    busy_core = '0;
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      slot_busy[p] = slot_valid_q[p] && head_valid_i[p];
      for (int unsigned l = 0; l < TrigLanes; l++) begin
        slot_busy[p] = slot_busy[p] ||
                       (slot_valid_q[p] && head_valid_i[l] && (head_core_i[l] == slot_core_q[p]));
      end
      for (int unsigned c = 0; c < NumCores; c++) begin
        busy_core[c] = busy_core[c] || (slot_busy[p] && (slot_core_q[p] == core_id_t'(c)));
      end
    end
  end

  // A core is usable on a port with room there. Every term reads registers
  // or the room flags.
  core_vec_t [NumLlcPorts-1:0] slot_core_vec;
  core_vec_t [NumLlcPorts-1:0] usable;
  core_vec_t [NumLlcPorts-1:0] bank_free;

  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      slot_core_vec[p] = '0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        slot_core_vec[p][c] = slot_valid_q[p] && (slot_core_q[p] == core_id_t'(c));
        usable[p][c] = main_valid_q[c] && !busy_core[c] && !slot_busy[p] && bank_room_i[c][p] &&
                       port_room_i[p] && inflight_room_i[0];
        bank_free[p][c] = lookup_i[c].bank_free[p];
      end
    end
  end

  // Preferred port: the only bank with an invalid line, else the port after
  // the core's last selection
  core_vec_t prefer_one;

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (usable[0][c] && usable[1][c]) begin
        prefer_one[c] = (bank_free[1][c] && !bank_free[0][c]) ||
                        (bank_free[1][c] == bank_free[0][c] && next_port_q[c]);
      end else begin
        prefer_one[c] = usable[1][c];
      end
    end
  end

  // A port without two credits, or with its slot busy, is closed to every
  // core. The other port then selects alone from its own order, and the
  // shared order stays where it is, because moving it would pass cores that
  // wait for the closed port. Each port's own pick reads only its own open
  // vector, so the closed test is not needed ahead of any find-first.
  logic      [NumLlcPorts-1:0] port_closed;
  logic                        alone;
  core_vec_t [NumLlcPorts-1:0] alone_pick;

  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      port_closed[p] = slot_busy[p] || !port_room_i[p];
      alone_pick[p]  = rr_pick(usable[p], alone_mask_q[p]);
    end
    alone = port_closed[0] || port_closed[1];
  end

  // One round-robin order serves both ports. The first open core takes the
  // port it prefers, and the other port takes the next core open to it. The
  // second pick is the port's first open core, or its second one when that
  // is the first pick, so no find-first waits on another.
  core_vec_t                   open_any;
  core_vec_t                   first_pick;
  logic                        first_port;
  core_vec_t                   open_next;
  core_vec_t [NumLlcPorts-1:0] port_lead;
  core_vec_t [NumLlcPorts-1:0] port_next;
  core_vec_t [NumLlcPorts-1:0] other_pick;
  core_vec_t [NumLlcPorts-1:0] lead_pick;
  core_vec_t [NumLlcPorts-1:0] win;
  logic      [NumLlcPorts-1:0] win_valid;

  always_comb begin
    open_any   = usable[0] | usable[1];
    first_pick = rr_pick(open_any, rr_mask_q);
    first_port = (first_pick & prefer_one) != '0;
    open_next  = rr_second(open_any, rr_mask_q);
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      port_lead[p]  = rr_pick(usable[p], rr_mask_q);
      port_next[p]  = rr_second(usable[p], rr_mask_q);
      other_pick[p] = ((usable[p] & first_pick) != '0) ? port_next[p] : port_lead[p];
      lead_pick[p]  = alone ? alone_pick[p] : first_pick;
    end
    win[0] = first_port ? other_pick[0] : lead_pick[0];
    win[1] = first_port ? lead_pick[1] : other_pick[1];

    // With one in-flight entry to spare and both ports picking, the first
    // pick stands
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      win_valid[p] = (win[p] != '0) && ((first_port == 1'(p)) || inflight_room_i[1]);
    end
  end

  // A winner moves into its slot, because a slot that is not busy is empty
  // or leaves in this cycle. A winner withdrawn in this cycle stays behind,
  // and its port takes nothing. Winners are one-hot, so their fields are
  // gathered by OR, and a core's own kill bit decides its take.
  pf_cand_t  [NumLlcPorts-1:0] win_cand;
  core_id_t  [NumLlcPorts-1:0] win_core;
  logic      [NumLlcPorts-1:0] win_kill;
  logic      [NumLlcPorts-1:0] take;
  core_vec_t                   won;
  core_vec_t                   taken;

  always_comb begin
    won = '0;
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      win_cand[p] = '0;
      win_core[p] = '0;
      win_kill[p] = 1'b0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        win_cand[p] = win_cand[p] | (win[p][c] ? main_q[c] : '0);
        win_core[p] = win_core[p] | (win[p][c] ? core_id_t'(c) : '0);
        win_kill[p] = win_kill[p] | (win[p][c] && main_kill[c]);
      end
      take[p] = win_valid[p] && !win_kill[p];
      won     = won | (win_valid[p] ? win[p] : '0);
    end
    taken = won & ~main_kill;
  end

  // ==========================================================================
  // Demand misses during the wait
  // ==========================================================================

  // A waiting candidate compares its line with each missed lookup of its core
  // in the cycle after the handshake, and keeps the result in a sticky bit
  // that moves with it into the port slot. The slot's drop check then covers
  // every lookup from the take up to cycle r-3 from one flop.
  core_vec_t                    main_miss;
  core_vec_t                    skid_miss;
  logic       [NumLlcPorts-1:0] slot_miss;
  core_vec_t                    lookup_miss;
  line_addr_t [   NumCores-1:0] lookup_addr;

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      lookup_miss[c] = lookup_i[c].valid && !lookup_i[c].hit;
      lookup_addr[c] = lookup_i[c].addr;
      main_miss[c]   = lookup_miss[c] && (lookup_addr[c] == main_q[c].addr);
      skid_miss[c]   = lookup_miss[c] && (lookup_addr[c] == skid_q[c].addr);
    end
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      logic       slot_lookup_miss;
      line_addr_t slot_lookup_addr;
      slot_lookup_miss = 1'b0;
      slot_lookup_addr = '0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        slot_lookup_miss = slot_lookup_miss | (slot_core_vec[p][c] && lookup_miss[c]);
        slot_lookup_addr = slot_lookup_addr | (slot_core_vec[p][c] ? lookup_addr[c] : '0);
      end
      slot_miss[p] = slot_lookup_miss && (slot_lookup_addr == slot_q[p].addr);
    end
  end

  // Lookup fields that the wait does not use
  logic unused_lookup;

  always_comb begin
    unused_lookup = 1'b0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      unused_lookup = unused_lookup ^ (^{lookup_i[c].asid, lookup_i[c].vmid, lookup_i[c].pending});
    end
  end

  // ==========================================================================
  // Input stage
  // ==========================================================================

  // Two entries per core, so a registered ready keeps one candidate per core
  // per cycle. A core whose candidate waits two cycles for its port turn is
  // taken one candidate at a time, and chooses each one only when the input
  // stage is empty, so that an address waits one turn between choice and
  // request. A wait of one cycle leaves the mode as it was, because a core
  // with a turn in every third cycle or more often would lose takes in it.
  core_vec_t leave;
  core_vec_t accept;
  core_vec_t keep;
  core_vec_t main_next;
  core_vec_t skid_next;
  core_vec_t turn_next;

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      leave[c]  = won[c] || (main_valid_q[c] && main_kill[c]);
      accept[c] = cand_i[c].valid && ready_q[c] && !take_kill[c];
      keep[c]   = skid_valid_q[c] && !skid_kill[c];
      if (!main_valid_q[c] || leave[c]) begin
        main_next[c] = keep[c] || accept[c];
        skid_next[c] = 1'b0;
      end else begin
        main_next[c] = 1'b1;
        skid_next[c] = keep[c] || accept[c];
      end

      // Turn mode starts on a second cycle of waiting and ends on a selection
      // in the first cycle
      if (taken[c]) begin
        turn_next[c] = turn_q[c] && !main_new_q[c];
      end else if (main_valid_q[c] && !main_kill[c]) begin
        turn_next[c] = turn_q[c] || !main_new_q[c];
      end else begin
        turn_next[c] = turn_q[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      main_valid_q <= '0;
      main_new_q   <= '0;
      main_seen_q  <= '0;
      skid_valid_q <= '0;
      skid_seen_q  <= '0;
      ready_q      <= '0;
      turn_q       <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (!main_valid_q[c] || leave[c]) begin
          main_new_q[c]  <= keep[c] || accept[c];
          main_seen_q[c] <= keep[c] && (skid_seen_q[c] || skid_miss[c]);
        end else begin
          main_new_q[c]  <= 1'b0;
          main_seen_q[c] <= main_seen_q[c] || main_miss[c];
        end
        main_valid_q[c] <= main_next[c];
        skid_valid_q[c] <= skid_next[c];
        skid_seen_q[c]  <= skid_next[c] && keep[c] && (skid_seen_q[c] || skid_miss[c]);
        ready_q[c]      <= !skid_next[c] && !(main_next[c] && turn_next[c]);
        turn_q[c]       <= turn_next[c];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      if (!main_valid_q[c] || leave[c]) begin
        main_q[c]        <= keep[c] ? skid_q[c] : cand_i[c];
        main_stream_q[c] <= keep[c] ? skid_stream_q[c] : cand_stream[c];
      end else if (accept[c]) begin
        skid_q[c]        <= cand_i[c];
        skid_stream_q[c] <= cand_stream[c];
      end
    end
  end

  // The order moves past the later pick that enters its slot. A core between
  // the two picks that was open to the first pick's port only is not passed,
  // and the order starts at it, so such a core cannot be overtaken for ever.
  // The next open core after the first pick is the second pick exactly when
  // it is open to the second pick's port. A withdrawn first pick keeps its
  // core's turn, and the order starts at it. A taken core next prefers the
  // other port.
  logic                        first_kill;
  logic                        second_take;
  core_vec_t [NumLlcPorts-1:0] resume_mask;

  always_comb begin
    first_kill  = (first_pick & main_kill) != '0;
    second_take = first_port ? take[0] : take[1];
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      resume_mask[p] = ((open_next & usable[p]) != '0) ? rr_past(open_next) : rr_from(open_next);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rr_mask_q    <= '1;
      alone_mask_q <= '1;
      next_port_q  <= '0;
    end else begin
      if (alone) begin
        for (int unsigned p = 0; p < NumLlcPorts; p++) begin
          if (take[p]) begin
            alone_mask_q[p] <= rr_past(alone_pick[p]);
          end
        end
      end else if (first_kill) begin
        rr_mask_q <= rr_from(first_pick);
      end else if (second_take) begin
        rr_mask_q <= resume_mask[!first_port];
      end else if (first_pick != '0) begin
        rr_mask_q <= rr_past(first_pick);
      end
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (take[0] && win[0][c]) begin
          next_port_q[c] <= 1'b1;
        end else if (take[1] && win[1][c]) begin
          next_port_q[c] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Port slots
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_seen_q  <= '0;
    end else begin
      for (int unsigned p = 0; p < NumLlcPorts; p++) begin
        slot_valid_q[p] <= take[p] || (slot_valid_q[p] && slot_hold_i[p]);
        slot_seen_q[p]  <= take[p] ? |(win[p] & (main_seen_q | main_miss)) :
                                     (slot_seen_q[p] || slot_miss[p]);
      end
    end
  end

  // The payload loads on every winner, withdrawn or not, so the kill reaches
  // only the valid bit. A winner's slot is empty or leaves in this cycle, and
  // the payload of an empty slot is never read. The stream is also kept
  // one-hot, so the slot's kill test is an AND-OR of the kill vector.
  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      if (win_valid[p]) begin
        slot_q[p]        <= win_cand[p];
        slot_core_q[p]   <= win_core[p];
        slot_stream_q[p] <= Cfg.NumStreams'(1) << win_cand[p].stream;
      end
    end
  end

  assign cand_ready_o  = ready_q;
  assign cand_turn_o   = turn_q;
  assign slot_valid_o  = slot_valid_q;
  assign slot_o        = slot_q;
  assign slot_core_o   = slot_core_q;
  assign slot_seen_o   = slot_seen_q;
  assign slot_stream_o = slot_stream_q;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  for (genvar c = 0; c < NumCores; c++) begin : g_core_checks
    a_cand_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cand_i[c].valid && !cand_ready_o[c] && !cand_killed[c] |=> cand_i[c].valid && $stable(cand_i[c]))
    else $error("dpf_pfq_sel: candidate changed while not accepted");

    a_main_stream :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      main_valid_q[c] |-> main_stream_q[c] == Cfg.NumStreams'(1) << main_q[c].stream)
    else $error("dpf_pfq_sel: waiting candidate's one-hot stream differs from its number");

    a_skid_stream :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      skid_valid_q[c] |-> skid_stream_q[c] == Cfg.NumStreams'(1) << skid_q[c].stream)
    else $error("dpf_pfq_sel: held candidate's one-hot stream differs from its number");
  end

  // Cores ahead of a core in the order
  function automatic core_vec_t rr_ahead(core_vec_t core, core_vec_t mask);
    return ((core & mask) != '0) ? (mask & (core - 1'b1)) : (mask | (core - 1'b1));
  endfunction

  // Order of this cycle's first pick
  core_vec_t pick_mask;

  assign pick_mask = !alone ? rr_mask_q : port_closed[0] ? alone_mask_q[1] : alone_mask_q[0];

  a_two_winners :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_valid[1] |-> win[0] != win[1])
  else $error("dpf_pfq_sel: one core picked for both ports");

  // The first open core in the order is picked for the port it prefers, and
  // that pick stands. The other port picks the first core open to it, other
  // than the first pick, and idles only when there is none.
  a_first_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    open_any != '0 |-> (win[0] != '0 && (open_any & rr_ahead(win[0], pick_mask)) == '0) ||
                       (win[1] != '0 && (open_any & rr_ahead(win[1], pick_mask)) == '0))
  else $error("dpf_pfq_sel: first open core not picked");

  for (genvar p = 0; p < NumLlcPorts; p++) begin : g_port_checks
    a_first_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      win[p] != '0 && (open_any & rr_ahead(win[p], pick_mask)) == '0 |->
        ((win[p] & prefer_one) != '0) == (p == 1) && win_valid[p])
    else $error("dpf_pfq_sel: first pick not on its preferred port %0d or not kept", p);
    a_win_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(win[p]))
    else $error("dpf_pfq_sel: port %0d picked more than one core", p);
    a_pick_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      win[p] != '0 |-> (usable[p] & ~win[1-p] & rr_ahead(win[p], pick_mask)) == '0)
    else $error("dpf_pfq_sel: port %0d passed over an open core", p);
    a_port_used :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (usable[p] & ~win[1-p]) != '0 |-> win[p] != '0)
    else $error("dpf_pfq_sel: port %0d left idle with a usable core", p);
  end

  // The orders pass only picked cores and cores that were not open
  a_order_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    take != '0 |=> ($past(open_any & ~(win[0] | win[1])) &
                    rr_ahead(first_set(rr_mask_q), $past(rr_mask_q))) == '0)
  else $error("dpf_pfq_sel: round-robin order passed an open core");

  for (genvar p = 0; p < NumLlcPorts; p++) begin : g_alone_checks
    a_alone_open :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      take != '0 |=> ($past(open_any & ~(win[0] | win[1])) &
                      rr_ahead(first_set(alone_mask_q[p]), $past(alone_mask_q[p]))) == '0)
    else $error("dpf_pfq_sel: order of port %0d alone passed an open core", p);
    a_closed_port :
    assert property (@(posedge clk_i) disable iff (!rst_ni) port_closed[p] |-> usable[p] == '0)
    else $error("dpf_pfq_sel: core open to closed port %0d", p);
  end

  // A port closed to every core leaves the shared order as it was
  a_alone_stay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alone |=> $stable(rr_mask_q))
  else $error("dpf_pfq_sel: shared order moved while one port was closed");

  // A withdrawn first pick keeps its core's turn
  a_kill_stay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !alone && first_kill |=> first_set(rr_mask_q) == $past(first_pick))
  else $error("dpf_pfq_sel: order moved past a withdrawn first pick");

  // Every hold falls on a busy slot, so a held slot never takes a winner
  for (genvar p = 0; p < NumLlcPorts; p++) begin : g_hold_checks
    a_hold_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_hold_i[p] |-> slot_busy[p])
    else $error("dpf_pfq_sel: slot %0d held outside the busy test", p);
    a_busy_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) slot_busy[p] |-> win[p] == '0 &&
                     (win[1-p] & busy_core) == '0)
    else $error("dpf_pfq_sel: busy slot %0d or its core selected", p);
  end

  a_slot_cores :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slot_valid_q[0] && slot_valid_q[1] |-> slot_core_q[0] != slot_core_q[1])
  else $error("dpf_pfq_sel: both slots hold one core");
`endif

  // verilog_format: on
endmodule
