// ============================================================================
// tb_str_model.sv : Cycle reference model and checker of dpf_str
// ============================================================================

// The model accepts any legal context choice and any legal candidate or history
// request order of the design.
module tb_str_model
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg        = SmallCfg,
  localparam int unsigned NumCores   = Cfg.NumCores,
  localparam int unsigned NumStreams = Cfg.NumStreams,
  localparam int unsigned Spc        = NumStreams / NumCores,
  localparam int unsigned QCntWidth  = $clog2(Cfg.StreamQueueDepth + 1),
  localparam int          QueueDepth = Cfg.StreamQueueDepth,
  localparam int          LineSlots  = Cfg.StreamQueueDepth / SlotsPerLine,
  localparam int          DepthStart = 2,
  localparam int          DepthMax   = 16,
  localparam int          HeldMax    = 32,
  localparam int          Kept       = StreamRetained,
  localparam int          HoldLimit  = 2 + QueueDepth,
  localparam int          FirstBound = HistReadBound + HistPathCycles,
  localparam int          TurnGap    = Cfg.NumCores / NumLlcPorts
) (
  input logic                                                         clk_i,
  input logic                                                         rst_ni,
  input csr_cfg_t                                                     cfg_i,
  input maint_t                                                       maint_i,
  input logic            [        NumCores-1:0]                       pf_active_i,
  input lookahead_t      [        NumCores-1:0]                       lookahead_i,
  input pbuf_lookup_t    [        NumCores-1:0]                       lookup_i,
  input trig_req_t       [        NumCores-1:0]                       trig_o,
  input trig_rsp_t       [       TrigLanes-1:0]                       trig_rsp_i,
  input stream_start_t                                                start_i,
  input head_cand_t      [       TrigLanes-1:0]                       head_o,
  input pf_cand_t        [        NumCores-1:0]                       cand_o,
  input logic            [        NumCores-1:0]                       cand_ready_i,
  input logic            [        NumCores-1:0]                       cand_turn_i,
  input pf_event_t       [        NumCores-1:0]                       cand_drop_i,
  input pf_event_t       [       TrigLanes-1:0]                       head_drop_i,
  input pf_event_t       [        NumCores-1:0][  PbufEventLanes-1:0] pbuf_event_i,
  input pbuf_alloc_t     [        NumCores-1:0][     NumLlcPorts-1:0] pbuf_alloc_i,
  input stream_realloc_t [StreamAllocLanes-1:0]                       realloc_o,
  input hist_req_t                                                    hist_req_o,
  input logic                                                         hist_req_ready_i,
  input hist_rsp_t                                                    hist_rsp_i,
  input str_cnt_t        [        NumCores-1:0]                       cnt_o,
  // Probes of the design state
  input logic            [      NumStreams-1:0]                       dut_active,
  input gen_t            [      NumStreams-1:0]                       dut_gen,
  input logic            [      NumStreams-1:0][                 4:0] dut_ahead,
  input logic            [      NumStreams-1:0][                 4:0] dut_depth,
  input logic            [      NumStreams-1:0][       QCntWidth-1:0] dut_qcount,
  input line_addr_t      [      NumStreams-1:0][StreamQueueMatch-1:0] dut_front,
  input logic            [      NumStreams-1:0]                       dut_take
);

  // ==========================================================================
  // Model state
  // ==========================================================================

  typedef struct {
    line_addr_t addr;
    int         id;
    bit         hist;
    bit         skipped;
  } qentry_t;

  bit         m_active     [NumStreams];
  gen_t       m_gen        [NumStreams];
  asid_t      m_asid       [NumStreams];
  vmid_t      m_vmid       [NumStreams];
  int         m_ring       [NumStreams];
  seq_t       m_seq        [NumStreams];
  int         m_slot       [NumStreams];
  qentry_t    m_q          [NumStreams] [        $];
  int         m_issued     [NumStreams];
  int         m_ahead      [NumStreams];
  int         m_depth      [NumStreams];
  int         m_exempt     [NumStreams];
  int         m_mism       [NumStreams];
  longint     m_age        [NumStreams];
  bit         m_pend       [NumStreams];
  bit         m_wait       [NumStreams];
  bit         m_end        [NumStreams];
  bit         m_mark       [NumStreams];
  bit         m_first      [NumStreams];
  bit         m_detached   [NumStreams];
  int         m_held       [NumStreams];

  // Start state and kept addresses (newest first)
  qentry_t    m_kept       [NumStreams] [        $];
  qentry_t    m_out        [NumStreams] [        $];
  int         m_ended_out  [NumStreams];
  bit         m_requested  [       int];
  bit         m_dropped    [       int];
  int         m_skip       [NumStreams];
  int         m_since      [  NumCores];
  int         m_dist       [  NumCores];
  bit         m_confirmed  [NumStreams];
  bit         m_catching   [NumStreams];
  bit         m_compared   [NumStreams];
  bit         m_caught     [NumStreams];
  bit         m_chosen_hist[NumStreams];
  bit         m_first_out  [NumStreams];
  int         m_first_slot [NumStreams];
  int         m_first_age  [NumStreams];
  int         m_lookups    [NumStreams];
  longint     m_alloc_cyc  [NumStreams];
  bit         m_flushed    [NumStreams];
  bit         m_ln_catch   [NumStreams] [LineSlots];
  int         m_ln_skip    [NumStreams] [LineSlots];
  line_addr_t m_lk         [  NumCores] [        $];
  line_addr_t m_lk_snap    [         $];

  // Line slots, oldest first
  int         m_ln_head    [NumStreams];
  int         m_ln_out     [NumStreams];
  bit         m_ln_filled  [NumStreams] [LineSlots];
  bit         m_ln_end     [NumStreams] [LineSlots];
  bit         m_ln_mark    [NumStreams] [LineSlots];
  line_addr_t m_ln_data    [NumStreams] [LineSlots] [$];
  bit         m_busy       [NumStreams] [LineSlots];
  int         m_want_age   [NumStreams];

  // History request log
  typedef struct {
    longint cycle;
    int     stream;
    bit     first;
    seq_t   seq;
  } hreq_log_t;
  hreq_log_t                hreq_log         [       $];
  int                       m_staged         [NumCores];
  int                       next_id;

  // Checks for next cycle
  trig_req_t                exp_trig         [NumCores];
  bit                       hist_load_prev;
  bit                       hist_exp_valid;
  hist_req_t                hist_exp;
  bit                       hist_exp_first;
  hist_req_t                hist_prev;
  bit                       cand_load_prev   [NumCores];
  bit                       cand_ok_prev     [NumCores] [NumStreams];
  pf_cand_t                 cand_exp_prev    [NumCores] [NumStreams];
  int                       cand_id_prev     [NumCores] [NumStreams];
  bit                       cand_must_prev   [NumCores];
  bit                       cand_clear_prev  [NumCores];
  hist_rsp_t                rsp_pipe;
  logic      [MaxCores-1:0] drain_prev;

  // Totals
  int                       errors;
  bit                       debug_on;
  longint                   cyc;
  int                       m_cnt_trig       [NumCores];
  int                       m_cnt_started    [NumCores];
  int                       m_cnt_killed     [NumCores];
  int                       m_cnt_late       [NumCores];
  int                       m_cnt_starved    [NumCores];
  int                       m_cnt_refused    [NumCores];
  int                       d_cnt_refused    [NumCores];
  int                       n_kills_catch;
  int                       n_kills_dup;
  int                       n_catch_hits;
  int                       n_kept_late;
  int                       n_refused;
  int                       d_cnt_starved    [NumCores];
  int                       d_cnt_trig       [NumCores];
  int                       d_cnt_started    [NumCores];
  int                       d_cnt_killed     [NumCores];
  int                       d_cnt_late       [NumCores];
  int                       n_kills_mismatch;
  int                       n_kills_hist;
  int                       n_kills_end;
  int                       n_mark_ends;
  int                       n_kills_maint;
  int                       n_late_pops;
  int                       n_pushes;
  int                       n_absorbed;
  int                       n_unwritten;
  int                       n_partial;
  int                       n_ignored;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("[%0t] MODEL ERROR cycle %0d: %s", $time, cyc, msg);
    end
  endfunction

  function automatic int core_of(int s);
    return s / Spc;
  endfunction

  // Skip distance after a lookup gap: the least D for which a choice made after
  // D skips is requested before the core looks it up, (gap-1)*D >= W+5-gap,
  // at most Kept-1. A gap of one cycle has no such D.
  function automatic int skip_for_gap(int gap);
    for (int d = 0; d < Kept - 1; d++) begin
      if ((gap - 1) * d >= TurnGap + 5 - gap) return d;
    end
    return Kept - 1;
  endfunction

  // A confirmed stream waiting for its first line: a miss of its core is no
  // trigger, since allocation rule 2 would refuse the hit
  function automatic bit start_held(int c);
    for (int t = c * Spc; t < (c + 1) * Spc; t++)
    if (m_active[t] && m_first_out[t] && m_confirmed[t]) return 1;
    return 0;
  endfunction

  function automatic bit flush_hit(asid_t a, vmid_t v);
    return (!maint_i.flush_use_asid || (a == maint_i.flush_asid)) &&
           (!maint_i.flush_use_vmid || (v == maint_i.flush_vmid));
  endfunction

  function automatic int la_limit(int c);
    int la;
    la = int'(lookahead_i[c]);
    if (la < 1) la = 1;
    if (la > 16) la = 16;
    return la;
  endfunction

  function automatic int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  // Next run-ahead count
  function automatic int ahead_next(int s, bit issue, int confirms, int refunds, bit advance);
    int a;
    if (advance) return 0;
    a = m_ahead[s] + int'(issue) - confirms - refunds;
    return (a < 0) ? 0 : a;
  endfunction

  // Next unresolved count
  function automatic int issued_next(int s, bit issue, int releases, bit advance);
    int n;
    if (advance) return 0;
    n = m_issued[s] + int'(issue) - releases;
    return (n < 0) ? 0 : n;
  endfunction

  function automatic int slot_step(int base, int step);
    return (base + step) % LineSlots;
  endfunction

  // Room for one more line
  function automatic bit line_room(int s);
    return m_q[s].size() + SlotsPerLine * (m_ln_out[s] + 1) - m_slot[s] <= QueueDepth;
  endfunction

  // A new kept address takes the place of the oldest requested or dropped
  // one, or a free place, and never pushes out one still to be requested
  localparam int KeptFull = -2;
  localparam int KeptFree = -1;

  function automatic int kept_place(int s);
    if (m_kept[s].size() < Kept) return KeptFree;
    for (int j = m_kept[s].size() - 1; j >= 0; j--) begin
      if (m_requested.exists(m_kept[s][j].id) || m_dropped.exists(m_kept[s][j].id))
        return m_kept[s][j].id;
    end
    return KeptFull;
  endfunction

  function automatic void keep_address(int s, qentry_t e, int place);
    if (place == KeptFull) begin
      fail($sformatf("stream %0d keeps %h with every kept address still to be requested", s,
                     e.addr));
    end else if (place != KeptFree) begin
      for (int j = 0; j < m_kept[s].size(); j++) begin
        if (m_kept[s][j].id == place) begin
          m_kept[s].delete(j);
          break;
        end
      end
    end
    m_kept[s].push_front(e);
    if (m_kept[s].size() > Kept) fail($sformatf("stream %0d keeps %0d addresses", s, m_kept[s].size()));
  endfunction

  function automatic bit hist_eligible(int s);
    return m_active[s] && m_pend[s] && !m_wait[s] && (m_ln_out[s] < LineSlots) &&
           !m_busy[s][slot_step(m_ln_head[s], m_ln_out[s])] && line_room(s);
  endfunction

  function automatic int depth_next(int s, int confirms, bit advance);
    return min_int(DepthMax, m_depth[s] + confirms + int'(advance));
  endfunction

  function automatic void reset_model();
    for (int s = 0; s < NumStreams; s++) begin
      m_active[s] = 0;
      m_gen[s]    = '0;
      m_asid[s]   = '0;
      m_vmid[s]   = '0;
      m_ring[s]   = 0;
      m_seq[s]    = '0;
      m_slot[s]   = 0;
      m_q[s].delete();
      m_issued[s]   = 0;
      m_detached[s] = 0;
      m_held[s]     = 0;
      m_ln_head[s]  = 0;
      m_ln_out[s]   = 0;
      m_first[s]    = 0;
      m_want_age[s] = 0;
      m_ended_out[s] = 0;
      for (int k = 0; k < LineSlots; k++) begin
        m_ln_filled[s][k] = 0;
        m_ln_end[s][k]    = 0;
        m_ln_mark[s][k]   = 0;
        m_busy[s][k]      = 0;
        m_ln_data[s][k].delete();
      end
      m_kept[s].delete();
      m_out[s].delete();
      m_skip[s]        = 0;
      m_confirmed[s]   = 0;
      m_catching[s]    = 0;
      m_compared[s]    = 0;
      m_caught[s]      = 0;
      m_chosen_hist[s] = 0;
      m_first_out[s]   = 0;
      m_first_slot[s]  = 0;
      m_first_age[s]   = 0;
      m_lookups[s]     = 0;
      m_alloc_cyc[s]   = 0;
      m_flushed[s]     = 0;
      for (int k = 0; k < LineSlots; k++) begin
        m_ln_catch[s][k] = 0;
        m_ln_skip[s][k]  = 0;
      end
      m_ahead[s]  = 0;
      m_depth[s]  = 0;
      m_exempt[s] = -1;
      m_mism[s]   = 0;
      m_age[s]    = 0;
      m_pend[s]   = 0;
      m_wait[s]   = 0;
      m_end[s]    = 0;
      m_mark[s]   = 0;
    end
    m_lk_snap.delete();
    for (int c = 0; c < NumCores; c++) begin
      m_lk[c].delete();
      m_since[c]        = -1;
      m_dist[c]         = 0;
      m_staged[c]       = -1;
      exp_trig[c]       = '0;
      cand_load_prev[c] = 0;
      cand_must_prev[c] = 0;
      cand_clear_prev[c] = 0;
      for (int s = 0; s < NumStreams; s++) cand_ok_prev[c][s] = 0;
    end
    hist_load_prev = 1;
    hist_exp_valid = 0;
    hist_exp       = '0;
    hist_exp_first = 0;
    hist_prev      = '0;
    rsp_pipe       = '0;
    drain_prev     = '0;
  endfunction

  initial begin
    errors   = 0;
    debug_on = $test$plusargs("DEBUG");
    next_id  = 1;
    cyc      = 0;
    for (int c = 0; c < NumCores; c++) begin
      m_cnt_trig[c]    = 0;
      m_cnt_started[c] = 0;
      m_cnt_killed[c]  = 0;
      m_cnt_late[c]    = 0;
      m_cnt_starved[c] = 0;
      d_cnt_starved[c] = 0;
      m_cnt_refused[c] = 0;
      d_cnt_refused[c] = 0;
      d_cnt_trig[c]    = 0;
      d_cnt_started[c] = 0;
      d_cnt_killed[c]  = 0;
      d_cnt_late[c]    = 0;
    end
    n_kills_mismatch = 0;
    n_kills_hist     = 0;
    n_kills_end      = 0;
    n_mark_ends      = 0;
    n_kills_maint    = 0;
    n_late_pops      = 0;
    n_pushes         = 0;
    n_absorbed       = 0;
    n_unwritten      = 0;
    n_partial        = 0;
    n_ignored        = 0;
    n_kills_catch    = 0;
    n_kills_dup      = 0;
    n_catch_hits     = 0;
    n_kept_late      = 0;
    n_refused        = 0;
    reset_model();
  end

  // ==========================================================================
  // Per-cycle step
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_model();
    end else begin
      step();
    end
  end

  task automatic step();
    // Decisions on start state
    bit                       alloc_now       [NumStreams];
    bit                       kill_now        [NumStreams];
    bit                       counted_now     [NumStreams];
    int                       late_pop        [NumStreams];
    int                       rel             [NumStreams];
    bit                       credit          [NumStreams];
    bit                       on_path         [NumStreams];
    bit                       late_seen       [NumStreams];
    int                       confirm         [NumStreams];
    int                       refund          [NumStreams];
    line_addr_t               requested       [NumStreams] [$];
    bit                       inc             [NumStreams];
    bit                       adv             [NumStreams];
    bit                       any_match       [NumStreams];
    bit                       hist_hit        [NumStreams];
    int                       kept_cut        [NumStreams];
    int                       skip_new        [NumStreams];
    bit                       dup_k           [NumStreams];
    bit                       catch_here;
    bit                       live_hit;
    int                       gap_dist;
    int                       catch_skip;
    int                       refused_now     [  NumCores];
    bit                       keep_room       [NumStreams];
    int                       keep_victim     [NumStreams];
    bit                       mism_core       [  NumCores];
    bit                       late_core       [  NumCores];
    bit                       held_core       [  NumCores];
    bit                       addr_hit        [NumStreams];
    bit                       push_now        [NumStreams];
    bit                       r_match;
    bit                       r_unwritten;
    int                       r_dist;
    qentry_t                  push_list       [         $];
    int                       push_stream;
    bit                       push_end;
    bit                       push_mark;
    bit                       push_complete;
    bit                       take_now        [NumStreams];
    int                       snap_head       [NumStreams];
    int                       snap_out        [NumStreams];
    hist_req_t                snap_req        [NumStreams];
    bit                       snap_first      [NumStreams];
    int                       push_next_slot;
    int                       rsp_kill_stream;
    logic      [MaxCores-1:0] drain_start;
    int                       taken           [  NumCores] [$];
    int                       started_now     [  NumCores];
    int                       killed_now      [  NumCores];
    trig_req_t                trig_next       [  NumCores];

    cyc++;

    // ------------------------------------------------------------------------
    // Choices of the previous cycle
    // ------------------------------------------------------------------------
    // New candidates
    for (int c = 0; c < NumCores; c++) begin
      if (cand_clear_prev[c]) begin
        m_staged[c] = -1;
        if (cand_o[c].valid) fail($sformatf("core %0d chose a candidate in turn mode", c));
      end
      if (cand_load_prev[c]) begin
        if (cand_o[c].valid) begin
          int s;
          s = int'(cand_o[c].stream);
          if (s >= NumStreams || !cand_ok_prev[c][s]) begin
            fail($sformatf("core %0d candidate from stream %0d not eligible", c, s));
            m_staged[c] = -1;
          end else begin
            if (cand_o[c].addr !== cand_exp_prev[c][s].addr || cand_o[c].gen !== cand_exp_prev[c][s].gen)
              fail($sformatf(
                   "core %0d candidate %h gen %0d, model %h gen %0d",
                   c,
                   cand_o[c].addr,
                   cand_o[c].gen,
                   cand_exp_prev[c][s].addr,
                   cand_exp_prev[c][s].gen
                   ));
            m_staged[c] = cand_id_prev[c][s];
            // Waiting for its LLC request or drop, in the order chosen
            m_out[s].push_back('{cand_o[c].addr, cand_id_prev[c][s], 0, 0});
            // The chosen address leaves the queue and is kept matchable,
            // unless a catch-up match replaced the queue in that cycle
            if (!m_flushed[s]) begin
              if (m_q[s].size() == 0 || m_q[s][0].id != cand_id_prev[c][s]) begin
                fail($sformatf("stream %0d chosen address not at the queue head", s));
              end else begin
                qentry_t e;
                e = m_q[s].pop_front();
                if (e.hist) m_chosen_hist[s] = 1;
                if (e.id == m_exempt[s]) m_exempt[s] = -1;
                keep_address(s, e, kept_place(s));
              end
            end
          end
        end else begin
          m_staged[c] = -1;
          if (cand_must_prev[c]) fail($sformatf("core %0d candidate withheld", c));
        end
      end
    end


    // Places for a skipped address, and room for the next choice, as the kept
    // addresses stand before this cycle's requests and lookup clears
    for (int s = 0; s < NumStreams; s++) begin
      keep_victim[s] = kept_place(s);
      keep_room[s]   = (keep_victim[s] != KeptFull);
    end

    // ------------------------------------------------------------------------
    // Design state against the model
    // ------------------------------------------------------------------------
    for (int s = 0; s < NumStreams; s++) begin
      if (dut_active[s] !== m_active[s])
        fail($sformatf("stream %0d active %0b, model %0b", s, dut_active[s], m_active[s]));
      if (dut_gen[s] !== m_gen[s])
        fail($sformatf("stream %0d gen %0d, model %0d", s, dut_gen[s], m_gen[s]));
      if (m_active[s] && int'(dut_ahead[s]) != m_ahead[s])
        fail($sformatf("stream %0d run-ahead %0d, model %0d", s, dut_ahead[s], m_ahead[s]));
      if (m_active[s] && int'(dut_depth[s]) != m_depth[s])
        fail($sformatf("stream %0d depth %0d, model %0d", s, dut_depth[s], m_depth[s]));
      if (int'(dut_qcount[s]) != m_q[s].size())
        fail($sformatf("stream %0d queue %0d, model %0d", s, dut_qcount[s], m_q[s].size()));
      for (int k = 0; k < StreamQueueMatch; k++) begin
        if (k < m_q[s].size() && dut_front[s][k] !== m_q[s][k].addr)
          fail($sformatf("stream %0d queue[%0d] %h, model %h", s, k, dut_front[s][k], m_q[s][k].addr
               ));
      end
    end

    for (int c = 0; c < NumCores; c++) begin
      if (trig_o[c].valid !== exp_trig[c].valid)
        fail($sformatf("core %0d trig valid %0b, model %0b", c, trig_o[c].valid, exp_trig[c].valid
             ));
      else if (trig_o[c].valid && (trig_o[c].addr !== exp_trig[c].addr ||
               trig_o[c].asid !== exp_trig[c].asid || trig_o[c].vmid !== exp_trig[c].vmid))
        fail($sformatf("core %0d trig fields %h, model %h", c, trig_o[c].addr, exp_trig[c].addr));
    end

    // History request at port
    if (hist_exp_valid) begin
      if (!hist_req_o.valid || hist_req_o.stream !== hist_exp.stream || hist_req_o.gen !== hist_exp.gen ||
          hist_req_o.slot !== hist_exp.slot || hist_req_o.seq !== hist_exp.seq ||
          hist_req_o.core !== hist_exp.core) begin
        fail($sformatf(
             "history request stream %0d gen %0d slot %0d core %0d seq %0d, model %0d %0d %0d %0d %0d",
             hist_req_o.stream,
             hist_req_o.gen,
             hist_req_o.slot,
             hist_req_o.core,
             hist_req_o.seq,
             hist_exp.stream,
             hist_exp.gen,
             hist_exp.slot,
             hist_exp.core,
             hist_exp.seq
             ));
      end
      hreq_log.push_back('{cyc, int'(hist_exp.stream), hist_exp_first, hist_exp.seq});
    end else if (!hist_load_prev) begin
      if (hist_req_o !== hist_prev) fail("history request changed before acceptance");
    end else if (hist_req_o.valid) begin
      fail($sformatf("history request for stream %0d not taken by its context", hist_req_o.stream));
    end
    hist_load_prev = !hist_req_o.valid || hist_req_ready_i;
    hist_prev      = hist_req_o;
    hist_exp_valid = 0;

    // Counters seen at the ports
    for (int c = 0; c < NumCores; c++) begin
      d_cnt_trig[c] += int'(cnt_o[c].triggers);
      d_cnt_started[c] += int'(cnt_o[c].started);
      d_cnt_killed[c] += int'(cnt_o[c].killed);
      d_cnt_late[c] += int'(cnt_o[c].late);
      d_cnt_starved[c] += int'(cnt_o[c].starved);
      d_cnt_refused[c] += int'(cnt_o[c].refused);
    end

    // Streams that may issue with nothing queued while a line is read
    for (int c = 0; c < NumCores; c++) begin
      bit starved;
      starved = 0;
      for (int i = 0; i < Spc; i++) begin
        int s;
        s = c * Spc + i;
        if (m_active[s] && m_q[s].size() == 0 && m_ln_out[s] != 0 && m_ahead[s] < min_int(
                la_limit(c), m_depth[s]
            ))
          starved = 1;
      end
      m_cnt_starved[c] += int'(starved);
    end

    // ------------------------------------------------------------------------
    // Decisions of this cycle
    // ------------------------------------------------------------------------

    // Core stage request fields
    for (int s = 0; s < NumStreams; s++) begin
      snap_head[s]       = m_ln_head[s];
      snap_out[s]        = m_ln_out[s];
      snap_first[s]      = m_first[s];
      snap_req[s]        = '0;
      snap_req[s].valid  = 1'b1;
      snap_req[s].core   = core_id_t'(m_ring[s]);
      snap_req[s].seq    = m_seq[s] + seq_t'(m_ln_out[s]);
      snap_req[s].stream = StreamIdWidth'(s);
      snap_req[s].gen    = m_gen[s];
      snap_req[s].slot   = hist_slot_t'(slot_step(m_ln_head[s], m_ln_out[s]));
    end
    for (int s = 0; s < NumStreams; s++) begin
      alloc_now[s] = 0;
      kill_now[s]  = 0;
      counted_now[s] = 0;
      late_pop[s]  = 0;
      rel[s]       = 0;
      credit[s]    = 0;
      late_seen[s] = 0;
      confirm[s]   = 0;
      refund[s]    = 0;
      inc[s]       = 0;
      addr_hit[s]  = 0;
      push_now[s]  = 0;
      adv[s]       = 0;
      any_match[s] = 0;
      hist_hit[s]  = 0;
      kept_cut[s]  = -1;
      skip_new[s]  = -1;
      dup_k[s]     = 0;
    end
    for (int c = 0; c < NumCores; c++) begin
      started_now[c] = 0;
      killed_now[c]  = 0;
      refused_now[c] = 0;
      held_core[c]   = 0;
    end
    drain_start = maint_i.drain & ~drain_prev;

    // Lookup
    for (int c = 0; c < NumCores; c++) begin
      mism_core[c] = 0;
      late_core[c] = 0;
      trig_next[c] = '0;
      if (lookup_i[c].valid) begin
        // The gap that ends at this lookup
        gap_dist = (m_since[c] < 0) ? 0 : skip_for_gap(m_since[c]);
        for (int i = 0; i < Spc; i++) begin
          int s;
          s = c * Spc + i;
          if (!m_active[s]) continue;
          // Kept addresses come before the queue. The oldest match decides. A
          // requested address only marks the core's place for a lookup that
          // hits it or finds it pending, and a dropped one is gone.
          live_hit = 0;
          for (int j = 0; j < m_kept[s].size(); j++) begin
            int id;
            id = m_kept[s][j].id;
            if (m_kept[s][j].addr != lookup_i[c].addr || m_dropped.exists(id)) continue;
            if (m_requested.exists(id) && !lookup_i[c].hit && !lookup_i[c].pending) continue;
            addr_hit[s] = 1;
            kept_cut[s] = j;
            if (!m_requested.exists(id)) live_hit = 1;
            if (m_kept[s][j].hist) hist_hit[s] = 1;
          end
          for (int k = 0; k < StreamQueueMatch && k < m_q[s].size(); k++) begin
            if (m_q[s][k].addr == lookup_i[c].addr) begin
              addr_hit[s] = 1;
              live_hit    = 1;
              if (m_q[s][k].hist) hist_hit[s] = 1;
              if (!lookup_i[c].hit && late_pop[s] == 0 && kept_cut[s] < 0) late_pop[s] = k + 1;
            end
          end
          any_match[s] = addr_hit[s];
          // Late in the buffer alone, and a skip as after a late advance
          if (!lookup_i[c].hit && addr_hit[s] && !live_hit && cand_turn_i[c])
            skip_new[s] = (kept_cut[s] >= gap_dist) ? 0 : gap_dist - kept_cut[s];
          if (!lookup_i[c].hit && live_hit) begin
            adv[s] = 1;
            // Skipping only while the core's candidates wait for port turns
            if (cand_turn_i[c])
              skip_new[s] = (kept_cut[s] >= 0) ? ((kept_cut[s] >= gap_dist) ? 0 : gap_dist - kept_cut[s]) :
                                               gap_dist;
            if (kept_cut[s] >= 0) n_kept_late++;
          end
          if (adv[s]) late_core[c] = 1;
        end
        if (!lookup_i[c].hit && !lookup_i[c].pending && !late_core[c]) begin
          mism_core[c] = 1;
          if (pf_active_i[c] && !start_held(c)) begin
            trig_next[c].valid = 1;
            trig_next[c].addr  = lookup_i[c].addr;
            trig_next[c].asid  = lookup_i[c].asid;
            trig_next[c].vmid  = lookup_i[c].vmid;
          end
          // Held back by a waiting stream: a trigger refused at admission
          if (pf_active_i[c] && start_held(c)) held_core[c] = 1;
        end
      end
    end

    // Events
    for (int c = 0; c < NumCores; c++) begin
      pf_event_t evs[$];
      for (int e = 0; e < PbufEventLanes; e++) evs.push_back(pbuf_event_i[c][e]);
      evs.push_back(cand_drop_i[c]);
      foreach (evs[e]) begin
        int s;
        if (!evs[e].valid) continue;
        s = int'(evs[e].stream);
        if (s < NumStreams && core_of(s) == c && evs[e].gen == m_gen[s]) begin
          rel[s]++;
          if (evs[e].kind == EvUsed) credit[s] = 1;
          if (evs[e].kind == EvLate) late_seen[s] = 1;
          if (evs[e].kind == EvUsed || evs[e].kind == EvLate) confirm[s]++;
          if (evs[e].kind == EvDropped) refund[s]++;
        end
      end
    end
    for (int l = 0; l < TrigLanes; l++) begin
      int s;
      if (!head_drop_i[l].valid) continue;
      s = int'(head_drop_i[l].stream);
      if (s < NumStreams && head_drop_i[l].gen == m_gen[s]) begin
        rel[s]++;
        refund[s]++;
      end
    end

    // LLC requests, seen as the buffer allocating their pending lines
    for (int c = 0; c < NumCores; c++) begin
      for (int p = 0; p < NumLlcPorts; p++) begin
        int s;
        if (!pbuf_alloc_i[c][p].valid) continue;
        s = int'(pbuf_alloc_i[c][p].stream);
        if (s < NumStreams && core_of(s) == c && pbuf_alloc_i[c][p].gen == m_gen[s])
          requested[s].push_back(pbuf_alloc_i[c][p].addr);
      end
    end

    // Candidate handshakes
    for (int c = 0; c < NumCores; c++) begin
      if (cand_o[c].valid && cand_ready_i[c]) begin
        int s;
        s = int'(cand_o[c].stream);
        if (s < NumStreams) begin
          if (cand_o[c].gen == m_gen[s]) inc[s] = 1;
        end
      end
    end

    // Allocation lanes in order
    for (int l = 0; l < StreamAllocLanes; l++) begin
      bit         valid;
      bit         want;
      int         c;
      idx_entry_t e;
      bit         is_start;
      is_start = (l == StreamAllocLanes - 1);
      if (is_start) begin
        valid = start_i.valid;
        c     = int'(start_i.core);
        e     = start_i.entry;
      end else begin
        valid = trig_rsp_i[l].valid && trig_rsp_i[l].hit;
        c     = int'(trig_rsp_i[l].core);
        e     = trig_rsp_i[l].entry;
      end
      want = valid && (c < NumCores) && pf_active_i[c] && !maint_i.inv_all &&
             !((maint_i.flush || maint_i.flush_start) && flush_hit(e.asid, e.vmid)) &&
          !drain_start[c] && !drain_start[e.ptr.core];

      if (!is_start && trig_rsp_i[l].valid) begin
        if (!head_o[l].valid) fail($sformatf("lane %0d head not valid", l));
        if (head_o[l].core !== trig_rsp_i[l].core || head_o[l].port !== trig_rsp_i[l].port)
          fail($sformatf("lane %0d head core/port", l));
      end else if (!is_start && head_o[l].valid) begin
        fail($sformatf("lane %0d head valid without a trigger response", l));
      end

      if (!want) begin
        if (realloc_o[l].valid) fail($sformatf("lane %0d allocated without cause", l));
        if (!is_start && head_o[l].valid && head_o[l].issue)
          fail($sformatf("lane %0d head issued without allocation", l));
        // A blocked index hit is refused, a blocked start dropped uncounted
        if (!is_start && valid && c < NumCores) begin
          refused_now[c]++;
          n_refused++;
        end
        continue;
      end

      begin
        int     pick_list[$];
        int     s;
        bit     ok;
        bit     refuse;
        int     waiting;
        longint oldest;
        // One start per core and cycle. A stream waiting for its first line
        // is replaced unless confirmed, otherwise a free context is taken,
        // then the oldest credit among those not confirmed and catching up.
        refuse  = (taken[c].size() != 0);
        waiting = -1;
        for (int i = 0; i < Spc; i++) begin
          int t;
          t = c * Spc + i;
          if (m_active[t] && m_first_out[t]) waiting = t;
        end
        if (!refuse) begin
          if (waiting >= 0) begin
            if (m_confirmed[waiting]) refuse = 1;
            else pick_list.push_back(waiting);
          end else begin
            for (int i = 0; i < Spc; i++) if (!m_active[c*Spc+i]) pick_list.push_back(c * Spc + i);
            if (pick_list.size() == 0) begin
              int open_list[$];
              for (int i = 0; i < Spc; i++) begin
                int t;
                t = c * Spc + i;
                if (!(m_confirmed[t] && m_catching[t])) open_list.push_back(t);
              end
              if (open_list.size() != 0) begin
                oldest = m_age[open_list[0]];
                foreach (open_list[j])
                if (m_age[open_list[j]] < oldest) oldest = m_age[open_list[j]];
                foreach (open_list[j])
                if (m_age[open_list[j]] == oldest) pick_list.push_back(open_list[j]);
              end
            end
            if (pick_list.size() == 0) refuse = 1;
          end
        end
        taken[c].push_back(-1);
        if (refuse) begin
          if (realloc_o[l].valid) fail($sformatf("lane %0d allocated although refused", l));
          if (!is_start && head_o[l].issue)
            fail($sformatf("lane %0d head issued although refused", l));
          refused_now[c]++;
          n_refused++;
          continue;
        end
        if (!realloc_o[l].valid) begin
          fail($sformatf("lane %0d did not allocate", l));
          continue;
        end
        s  = int'(realloc_o[l].stream);
        ok = 0;
        foreach (pick_list[j]) if (pick_list[j] == s) ok = 1;
        if (!ok) fail($sformatf("lane %0d took stream %0d against the context rules", l, s));
        if (s >= NumStreams || core_of(s) != c) begin
          fail($sformatf("lane %0d stream %0d outside core %0d", l, s, c));
          continue;
        end
        alloc_now[s] = 1;
        started_now[c]++;

        // Head candidate
        begin
          bit   head_issue;
          bit   dropped;
          gen_t new_gen;
          int   sc;
          int   first;
          new_gen    = m_gen[s] + 1'b1;
          head_issue = !is_start && (e.succ_count != 0);
          if (!is_start) begin
            if (head_o[l].issue !== head_issue)
              fail($sformatf("lane %0d head issue %0b, model %0b", l, head_o[l].issue, head_issue));
            if (head_issue && (head_o[l].addr !== e.succ0 || head_o[l].stream !== realloc_o[l].stream ||
                               head_o[l].gen !== new_gen))
              fail($sformatf("lane %0d head fields", l));
          end
          dropped     = 0;

          // Context reset
          sc          = (e.succ_count > 2) ? 2 : int'(e.succ_count);
          m_gen[s]    = new_gen;
          m_active[s] = 1;
          m_asid[s]   = e.asid;
          m_vmid[s]   = e.vmid;
          m_ring[s]   = int'(e.ptr.core);
          first       = int'(e.ptr.slot) + 1 + sc;
          if (first >= SlotsPerLine) begin
            m_seq[s]  = e.ptr.seq + 1;
            m_slot[s] = first - SlotsPerLine;
          end else begin
            m_seq[s]  = e.ptr.seq;
            m_slot[s] = first;
          end
          m_q[s].delete();
          if (is_start) begin
            if (sc >= 1) m_q[s].push_back('{e.succ0, next_id++, 0, 0});
            if (sc >= 2) m_q[s].push_back('{e.succ1, next_id++, 0, 0});
          end else if (sc == 2) begin
            m_q[s].push_back('{e.succ1, next_id++, 0, 0});
          end

          // The head on its path stays matchable from allocation on
          m_kept[s].delete();
          m_out[s].delete();
          m_ended_out[s] = 0;
          if (head_issue) begin
            m_kept[s].push_back('{e.succ0, next_id++, 0, 0});
            m_out[s].push_back(m_kept[s][0]);
          end
          m_skip[s]        = 0;
          m_confirmed[s]   = 0;
          m_catching[s]    = 1;
          m_compared[s]    = 0;
          m_caught[s]      = 0;
          m_chosen_hist[s] = 0;
          m_first_out[s]   = 1;
          m_first_age[s]   = 0;
          m_lookups[s]     = 0;
          m_alloc_cyc[s]   = cyc;

          // The second stored successor is offered whatever the counts.
          m_exempt[s]      = (sc == 2) ? m_q[s][m_q[s].size()-1].id : -1;
          m_issued[s]      = (head_issue && !dropped) ? 1 : 0;
          m_detached[s]    = 0;
          m_held[s]        = m_issued[s];
          m_ahead[s]       = m_issued[s];
          m_depth[s]       = DepthStart;
          m_mism[s]        = 0;
          m_pend[s]        = 1;
          m_wait[s]        = 0;
          m_end[s]         = 0;
          m_mark[s]        = 0;
          m_first[s]       = 1;
          m_ln_out[s]      = 0;
          m_want_age[s]    = 0;
          // Not on the slot whose read is taken in this cycle
          for (int k = LineSlots - 1; k >= 0; k--)
          if (!m_busy[s][k] && !(dut_take[s] && k == slot_step(snap_head[s], snap_out[s])))
            m_ln_head[s] = k;
          m_first_slot[s] = m_ln_head[s];
          m_age[s]        = cyc;
          for (int cc = 0; cc < NumCores; cc++)
          if (m_staged[cc] >= 0 && cand_o[cc].valid && int'(cand_o[cc].stream) == s)
            m_staged[cc] = -1;
        end
      end
    end

    // History response registered in the previous cycle. Only the line the
    // stream waits for is taken, so stream, generation, slot and seq must
    // match.
    push_stream     = -1;
    rsp_kill_stream = -1;
    r_match         = 0;
    r_unwritten     = 0;
    r_dist          = 0;
    push_end        = 0;
    push_mark       = 0;
    push_complete   = 0;
    push_next_slot  = 0;
    catch_here      = 0;
    catch_skip      = -1;
    if (rsp_pipe.valid) begin
      int s;
      s = int'(rsp_pipe.stream);
      if (s < NumStreams && m_active[s] && m_gen[s] == rsp_pipe.gen && !alloc_now[s] &&
          int'(rsp_pipe.slot) < LineSlots) begin
        r_dist = (int'(rsp_pipe.slot) - m_ln_head[s] + LineSlots) % LineSlots;
        if (r_dist < m_ln_out[s] && !m_ln_filled[s][rsp_pipe.slot] &&
            rsp_pipe.seq == m_seq[s] + seq_t'(r_dist))
          r_match = 1;
      end
      if (!r_match) n_ignored++;
      if (r_match) begin
        push_stream = s;
        if (rsp_pipe.status == HistStale || rsp_pipe.status == HistError ||
            (rsp_pipe.status == HistOk && rsp_pipe.from_mem &&
             rsp_pipe.line.tag != rsp_pipe.seq[TagWidth-1:0])) begin
          rsp_kill_stream = s;
          push_stream     = -1;
        end else if (rsp_pipe.status == HistUnwritten) begin
          r_unwritten = 1;
          n_unwritten++;
        end else begin
          int start;
          int lim;
          int k;
          start         = (r_dist == 0) ? m_slot[s] : 0;
          push_complete = (rsp_pipe.filled >= SlotsPerLine);
          lim           = push_complete ? SlotsPerLine : int'(rsp_pipe.filled);
          k             = start;
          while (k < lim && rsp_pipe.line.slot[k] != EmptySlot && rsp_pipe.line.slot[k] != MarkSlot) begin
            push_list.push_back('{rsp_pipe.line.slot[k], 0, 1, 0});
            k++;
          end
          push_mark = (k < lim) && (rsp_pipe.line.slot[k] == MarkSlot);

          // Catch-up compare: the most recent lookup found, at its last slot
          for (int j = 0; j < m_lk_snap.size() && !catch_here; j++) begin
            foreach (push_list[i]) begin
              if (push_list[i].addr == m_lk_snap[j]) begin
                catch_skip = i + 1;
                catch_here = 1;
              end
            end
          end
          catch_here     = catch_here && (m_catching[s] || m_caught[s]);
          // A mark ends the walk in a complete line, and in a partial one
          // only when it is the oldest line waited for
          push_end       = (push_complete && (k < SlotsPerLine)) || (push_mark && r_dist == 0);
          push_next_slot = (k > start) ? k : start;
          if (!push_complete) n_partial++;
        end
      end
    end

    // Mismatch count cleared
    for (int s = 0; s < NumStreams; s++) on_path[s] = credit[s] || late_seen[s] || adv[s];

    // Kills
    for (int s = 0; s < NumStreams; s++) begin
      int c;
      bit maint_k;
      bit mism_k;
      c = core_of(s);

      // A stream that ended at a mark with chosen addresses still waiting
      // for their request or drop has them withdrawn by a maintenance kill,
      // which counts as a kill of the stream
      if (!m_active[s] && !alloc_now[s] && m_ended_out[s] > 0) begin
        if (maint_i.inv_all || (maint_i.flush_start && flush_hit(m_asid[s], m_vmid[s])) ||
            drain_start[c] || drain_start[m_ring[s]] || !pf_active_i[c]) begin
          counted_now[s] = 1;
          killed_now[c]++;
          m_ended_out[s] = 0;
        end
      end
      if (!m_active[s] || alloc_now[s]) continue;
      maint_k = maint_i.inv_all || (maint_i.flush_start && flush_hit(m_asid[s], m_vmid[s])) ||
          drain_start[c] || drain_start[m_ring[s]] || !pf_active_i[c];
      mism_k  = mism_core[c] && !on_path[s] && !m_catching[s] && (cfg_i.kill_threshold != 0) &&
                (m_mism[s] + 1 >= int'(cfg_i.kill_threshold));

      // Of two streams matched by one lookup, the younger goes
      for (int i = 0; i < Spc; i++) begin
        int t;
        t = c * Spc + i;
        if (t != s && any_match[s] && any_match[t] && !alloc_now[t] && m_alloc_cyc[s] > m_alloc_cyc[t])
          dup_k[s] = 1;
      end
      begin
        bit catch_k;
        bit can_ask;
        can_ask = m_pend[s] && !m_wait[s] && (m_ln_out[s] < LineSlots) && line_room(s);
        catch_k = m_catching[s] && ((cfg_i.kill_threshold != 0 && m_mism[s] >= int'(cfg_i.kill_threshold) &&
                                     m_compared[s] && m_ln_out[s] == 0 && !can_ask) ||
                                    (m_lookups[s] > HoldLimit) ||
                                    (m_first_out[s] && m_first_age[s] >= FirstBound));
        if (maint_k) n_kills_maint++;
        else if (mism_k) n_kills_mismatch++;
        else if (s == rsp_kill_stream) n_kills_hist++;
        else if (m_end[s] && !m_mark[s] && m_q[s].size() == 0) n_kills_end++;
        else if (dup_k[s]) n_kills_dup++;
        else if (catch_k) n_kills_catch++;
        kill_now[s] = dup_k[s] || catch_k;
      end
      kill_now[s] = kill_now[s] || maint_k || mism_k || (s == rsp_kill_stream) ||
                    (m_end[s] && !m_mark[s] && m_q[s].size() == 0);
      counted_now[s] = kill_now[s];
      if (kill_now[s]) killed_now[c]++;

      // A stream that reached a mark ends uncounted once its queue is empty
      if (m_end[s] && m_mark[s] && m_q[s].size() == 0) begin
        if (!kill_now[s]) begin
          n_mark_ends++;
          m_ended_out[s] = m_out[s].size() - requested[s].size() - refund[s];
          if (m_ended_out[s] < 0) m_ended_out[s] = 0;
        end
        kill_now[s] = 1;
      end
      if (kill_now[s] && debug_on)
        $display(
            "cycle %0d model kill stream %0d maint %0b mismatch %0b history %0b end %0b dup %0b catch-up %0b",
            cyc,
            s,
            maint_k,
            mism_k,
            s == rsp_kill_stream,
            m_end[s] && m_q[s].size() == 0,
            dup_k[s],
            kill_now[s] && !(maint_k || mism_k || s == rsp_kill_stream ||
                 (m_end[s] && m_q[s].size() == 0) || dup_k[s])
        );
    end

    // Candidate choices
    for (int c = 0; c < NumCores; c++) begin
      bit load;
      bit staged_killed;
      staged_killed     = cand_o[c].valid && int'(cand_o[c].stream) < NumStreams &&
                          counted_now[int'(cand_o[c].stream)];
      load = !cand_o[c].valid || cand_ready_i[c] || staged_killed;
      // In turn mode a choice waits until the arbiter can take it at once
      if (cand_turn_i[c] && !(cand_ready_i[c] && !cand_o[c].valid)) begin
        cand_clear_prev[c] = load;
        load               = 0;
      end else begin
        cand_clear_prev[c] = 0;
      end
      cand_load_prev[c] = load;
      cand_must_prev[c] = 0;
      for (int i = 0; i < Spc; i++) begin
        int s;
        int pops;
        bit exempt;
        s                  = c * Spc + i;
        cand_ok_prev[c][s] = 0;
        // Skipped addresses are passed over, and a stream matched by the
        // lookup chooses nothing in that cycle
        if (!m_active[s] || alloc_now[s] || kill_now[s] || addr_hit[s] || m_skip[s] != 0) continue;
        // Every kept address still to be requested
        if (!keep_room[s]) continue;
        pops = 0;
        if (m_q[s].size() <= pops) continue;
        exempt = (m_q[s][pops].id == m_exempt[s]);
        if (!exempt && (m_held[s] + int'(inc[s]) >= 2 * la_limit(c))) continue;
        if (!exempt && (ahead_next(
                s, inc[s], confirm[s], refund[s], adv[s]
            ) >= min_int(
                la_limit(c), depth_next(s, confirm[s], adv[s])
            )))
          continue;
        cand_ok_prev[c][s]         = 1;
        cand_exp_prev[c][s].valid  = 1;
        cand_exp_prev[c][s].addr   = m_q[s][pops].addr;
        cand_exp_prev[c][s].stream = StreamIdWidth'(s);
        cand_exp_prev[c][s].gen    = m_gen[s];
        cand_id_prev[c][s]         = m_q[s][pops].id;
        if (load && !addr_hit[s] && (exempt || ((m_ahead[s] + int'(inc[s]) < min_int(
                la_limit(c), m_depth[s]
            )) && (m_held[s] + int'(inc[s]) < 2 * la_limit(
                c
            )))))
          cand_must_prev[c] = 1;
      end
    end

    // History requests taken from the core stage. A take in a cycle that cuts,
    // kills or reallocates the stream still leaves, and only marks its slot
    // busy.
    for (int s = 0; s < NumStreams; s++) begin
      take_now[s] = 0;
      if (!dut_take[s]) continue;
      begin
        int        slot;
        bit        cut;
        hist_req_t rq;
        slot = slot_step(snap_head[s], snap_out[s]);
        cut  = (s == push_stream) && (r_unwritten || !push_complete || push_end);
        if (m_busy[s][slot])
          fail($sformatf("stream %0d history request on busy slot %0d", s, slot));
        rq = snap_req[s];
        if (hist_exp_valid) fail("two history requests taken in one cycle");
        hist_exp_valid = 1;
        hist_exp       = rq;
        hist_exp_first = snap_first[s];
        if (kill_now[s] || alloc_now[s] || cut) begin
          m_busy[s][slot] = 1;
          continue;
        end
        if (!hist_eligible(s))
          fail($sformatf(
               "stream %0d history request not eligible (pend %0b wait %0b lines %0d room %0b)",
               s,
               m_pend[s],
               m_wait[s],
               m_ln_out[s],
               line_room(
                   s
               )
               ));
        m_busy[s][slot] = 1;
        take_now[s]     = 1;
      end
    end

    // A response clears the busy slot it names, whatever it carries.
    if (rsp_pipe.valid && int'(rsp_pipe.stream) < NumStreams && int'(rsp_pipe.slot) < LineSlots) begin
      if (!m_busy[rsp_pipe.stream][rsp_pipe.slot])
        fail(
            $sformatf(
            "history response stream %0d slot %0d without a request", rsp_pipe.stream, rsp_pipe.slot
            ));
      m_busy[rsp_pipe.stream][rsp_pipe.slot] = 0;
    end

    // Readable stream is served
    for (int s = 0; s < NumStreams; s++) begin
      if (hist_eligible(s) && !alloc_now[s] && !kill_now[s] && !take_now[s]) begin
        m_want_age[s]++;
        if (m_want_age[s] == 400) fail($sformatf("stream %0d history read withheld", s));
      end else begin
        m_want_age[s] = 0;
      end
    end

    // ------------------------------------------------------------------------
    // State update
    // ------------------------------------------------------------------------
    for (int s = 0; s < NumStreams; s++) begin
      int c;
      c = core_of(s);
      if (alloc_now[s]) continue;

      // Only events of detached lines may outnumber the lines issued.
      if (!m_detached[s] && m_issued[s] + int'(inc[s]) - rel[s] < 0)
        fail($sformatf("stream %0d issued count below zero", s));
      if (!adv[s] && m_issued[s] + int'(inc[s]) - rel[s] < 0)
        n_absorbed += rel[s] - m_issued[s] - int'(inc[s]);
      m_issued[s] = issued_next(s, inc[s], rel[s], adv[s]);
      if (adv[s]) m_detached[s] = 1;

      // Every line ends in one event, so the lines held are exact.
      m_held[s] = m_held[s] + int'(inc[s]) - rel[s];
      if (m_held[s] < 0) fail($sformatf("stream %0d holds fewer than zero lines", s));
      if (m_held[s] > HeldMax) fail($sformatf("stream %0d holds %0d lines", s, m_held[s]));
      m_ahead[s]   = ahead_next(s, inc[s], confirm[s], refund[s], adv[s]);
      m_depth[s]   = depth_next(s, confirm[s], adv[s]);
      m_flushed[s] = 0;
      if (kill_now[s]) begin
        m_active[s] = 0;
        m_q[s].delete();
        m_kept[s].delete();
        m_out[s].delete();
        m_skip[s]      = 0;
        m_confirmed[s] = 0;
        m_catching[s]  = 0;
        m_caught[s]    = 0;
        m_first_out[s] = 0;
        m_pend[s]      = 0;
        m_wait[s]      = 0;
        m_end[s]       = 0;
        m_mark[s]      = 0;
        m_mism[s]      = 0;
        m_ln_out[s]    = 0;
        continue;
      end

      // A chosen address, or the head, stops being matchable once its
      // request is valid or it is dropped. The arbiter ends a core's
      // candidates in the order it takes them.
      if (m_active[s] && requested[s].size() + refund[s] > 1)
        fail($sformatf("stream %0d: %0d requests and %0d drops in one cycle", s,
                       requested[s].size(), refund[s]));
      if (!m_active[s] && m_ended_out[s] > 0) begin
        m_ended_out[s] -= requested[s].size() + refund[s];
        if (m_ended_out[s] < 0) m_ended_out[s] = 0;
      end
      foreach (requested[s][k]) begin
        if (m_out[s].size() == 0) begin
          if (m_active[s]) fail($sformatf("stream %0d request %h with no address chosen", s,
                                          requested[s][k]));
        end else begin
          qentry_t e;
          e = m_out[s].pop_front();
          if (e.addr != requested[s][k])
            fail($sformatf("stream %0d request %h, oldest chosen address %h", s, requested[s][k],
                           e.addr));
          m_requested[e.id] = 1;
        end
      end
      repeat (refund[s]) begin
        if (m_out[s].size() == 0) begin
          if (m_active[s]) fail($sformatf("stream %0d drop with no address chosen", s));
        end else begin
          qentry_t e;
          e = m_out[s].pop_front();
          m_dropped[e.id] = 1;
        end
      end

      if (credit[s]) m_age[s] = cyc;
      if (on_path[s] || ((s == push_stream) && !r_unwritten && (push_complete || r_dist == 0) &&
                         catch_here)) begin
        m_mism[s] = 0;
      end else if (mism_core[c] && m_active[s] && m_mism[s] < 15) begin
        m_mism[s]++;
      end

      // Start state
      begin
        bit keep_here;
        keep_here = (s == push_stream) && !r_unwritten && (push_complete || r_dist == 0);
        if (keep_here && m_catching[s] && !catch_here) m_compared[s] = 1;
        if (keep_here && catch_here) m_caught[s] = 1;
        else if (any_match[s]) m_caught[s] = 0;
        if (any_match[s] || confirm[s] != 0 || adv[s]) m_confirmed[s] = 1;
        if (hist_hit[s] || (confirm[s] != 0 && m_chosen_hist[s]) || (keep_here && catch_here))
          m_catching[s] = 0;
        if (m_first_out[s] && m_first_age[s] < 127) m_first_age[s]++;
        if (r_match && s == int'(rsp_pipe.stream) && int'(rsp_pipe.slot) == m_first_slot[s])
          m_first_out[s] = 0;
        if (lookup_i[c].valid && m_lookups[s] < 63) m_lookups[s]++;
      end

      // Matched, chosen and skipped addresses
      if (late_pop[s] != 0) begin
        n_late_pops++;
        repeat (late_pop[s]) void'(m_q[s].pop_front());
      end
      if (kept_cut[s] >= 0) begin
        while (m_kept[s].size() > kept_cut[s]) void'(m_kept[s].pop_back());
      end else if (adv[s]) begin
        m_kept[s].delete();
      end
      // A skip set by a match of kept addresses alone starts in its own cycle
      if (skip_new[s] >= 0) m_skip[s] = skip_new[s];
      if (m_skip[s] != 0 && m_q[s].size() != 0 && late_pop[s] == 0 && keep_room[s]) begin
        qentry_t e;
        e         = m_q[s].pop_front();
        e.skipped = 1;
        if (e.id == m_exempt[s]) m_exempt[s] = -1;
        keep_address(s, e, keep_victim[s]);
        m_skip[s]--;
      end
      begin
        bit stored;
        bit keep;
        bit cut;
        bit apply;
        int cut_lines;
        int head;
        int alloc_slot;
        head       = m_ln_head[s];
        alloc_slot = slot_step(head, m_ln_out[s]);
        stored     = (m_ln_out[s] != 0) && m_ln_filled[s][head];
        keep       = (s == push_stream) && !r_unwritten && (push_complete || r_dist == 0);
        cut        = (s == push_stream) && (r_unwritten || !push_complete || push_end);
        apply      = stored || (keep && r_dist == 0);

        // A later line waits for the older ones, and a partial one is kept only
        // as the oldest.
        if (keep && r_dist != 0) begin
          int slot;
          slot                 = int'(rsp_pipe.slot);
          m_ln_filled[s][slot] = 1;
          m_ln_end[s][slot]    = push_end;
          m_ln_mark[s][slot]   = push_mark;
          m_ln_catch[s][slot]  = catch_here;
          m_ln_skip[s][slot]   = catch_skip;
          m_ln_data[s][slot].delete();
          foreach (push_list[j]) m_ln_data[s][slot].push_back(push_list[j].addr);
        end

        // One line joins per cycle
        if (apply) begin
          line_addr_t data    [$];
          bit         ends;
          bit         marks;
          bit         partial;
          bit         flush;
          int         skip;
          if (stored) begin
            data                 = m_ln_data[s][head];
            ends                 = m_ln_end[s][head];
            marks                = m_ln_mark[s][head];
            partial              = 0;
            flush                = m_ln_catch[s][head];
            skip                 = m_ln_skip[s][head];
            m_ln_filled[s][head] = 0;
          end else begin
            foreach (push_list[j]) data.push_back(push_list[j].addr);
            ends    = push_end;
            marks   = push_mark;
            partial = !push_complete;
            flush   = catch_here;
            skip    = catch_skip;
          end

          // A catch-up match replaces the queue with what follows it
          if (flush) begin
            n_catch_hits++;
            m_q[s].delete();
            m_kept[s].delete();
            m_exempt[s]  = -1;
            m_skip[s]    = m_dist[core_of(s)];
            m_flushed[s] = 1;
            repeat (skip) void'(data.pop_front());
          end
          foreach (data[j]) m_q[s].push_back('{data[j], next_id++, 1, 0});
          n_pushes += data.size();
          if (partial) begin
            m_slot[s] = push_next_slot;
          end else begin
            m_seq[s]  = m_seq[s] + 1;
            m_slot[s] = 0;
          end
          if (ends) begin
            m_end[s]  = 1;
            m_mark[s] = marks;
          end
          m_ln_head[s] = slot_step(head, 1);
        end

        cut_lines = (push_end || (!push_complete && !r_unwritten && r_dist == 0)) ? r_dist + 1 :
                                                                                  r_dist;
        m_ln_out[s] = (cut ? cut_lines : m_ln_out[s]) - int'(apply) + int'(take_now[s]);
        if (take_now[s]) begin
          m_ln_filled[s][alloc_slot] = 0;
          m_first[s]                 = 0;
        end
        if (cut && push_end) m_pend[s] = 0;
        if (cut && !push_end) m_wait[s] = 1;
        else if (confirm[s] != 0 || adv[s]) m_wait[s] = 0;
      end
      if (m_q[s].size() > QueueDepth) fail($sformatf("stream %0d queue over %0d", s, QueueDepth));
    end
    for (int s = 0; s < NumStreams; s++) if (credit[s] && alloc_now[s]) m_age[s] = cyc;

    for (int c = 0; c < NumCores; c++) begin
      exp_trig[c] = trig_next[c];
      m_cnt_trig[c] += int'(trig_next[c].valid) + int'(held_core[c]);
      m_cnt_started[c] += started_now[c];
      m_cnt_killed[c] += killed_now[c];
      m_cnt_late[c] += int'(late_core[c]);
      m_cnt_refused[c] += refused_now[c] + int'(held_core[c]);
    end

    // Lookups of the answering stream's core, taken beside the answer
    if (hist_rsp_i.valid && int'(hist_rsp_i.stream) < NumStreams)
      m_lk_snap = m_lk[core_of(int'(hist_rsp_i.stream))];
    for (int c = 0; c < NumCores; c++) begin
      if (lookup_i[c].valid) begin
        m_lk[c].push_front(lookup_i[c].addr);
        if (m_lk[c].size() > StreamLookups) void'(m_lk[c].pop_back());
      end
    end

    // Lookup gap of each core, and the skip distance from the next cycle on
    for (int c = 0; c < NumCores; c++) begin
      if (lookup_i[c].valid) begin
        m_dist[c]  = (m_since[c] < 0) ? 0 : skip_for_gap(m_since[c]);
        m_since[c] = 1;
      end else if (m_since[c] >= 0) begin
        m_since[c]++;
      end
    end

    rsp_pipe   = hist_rsp_i;
    drain_prev = maint_i.drain;
  endtask

  // ==========================================================================
  // End-of-test counter check
  // ==========================================================================

  function automatic void check_counters();
    for (int c = 0; c < NumCores; c++) begin
      if (d_cnt_trig[c] != m_cnt_trig[c])
        fail($sformatf("core %0d triggers counted %0d, model %0d", c, d_cnt_trig[c], m_cnt_trig[c]
             ));
      if (d_cnt_started[c] != m_cnt_started[c])
        fail($sformatf(
             "core %0d started counted %0d, model %0d", c, d_cnt_started[c], m_cnt_started[c]));
      if (d_cnt_killed[c] != m_cnt_killed[c])
        fail($sformatf("core %0d killed counted %0d, model %0d", c, d_cnt_killed[c], m_cnt_killed[c]
             ));
      if (d_cnt_late[c] != m_cnt_late[c])
        fail($sformatf("core %0d late counted %0d, model %0d", c, d_cnt_late[c], m_cnt_late[c]));
      if (d_cnt_refused[c] != m_cnt_refused[c])
        fail($sformatf(
             "core %0d refused counted %0d, model %0d", c, d_cnt_refused[c], m_cnt_refused[c]));
      if (d_cnt_starved[c] != m_cnt_starved[c])
        fail($sformatf(
             "core %0d starved counted %0d, model %0d", c, d_cnt_starved[c], m_cnt_starved[c]));
    end
  endfunction

endmodule
