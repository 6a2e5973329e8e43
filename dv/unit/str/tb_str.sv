// ============================================================================
// tb_str.sv : Unit testbench of the stream engine
// ============================================================================

module tb_str;
  import dpf_pkg::*;

`ifndef STR_TB_CFG
  `define STR_TB_CFG SmallCfg
`endif

  // Other sizes via STR_TB_CFG
  localparam dpf_cfg_t Cfg = `STR_TB_CFG;
  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned NumStreams = Cfg.NumStreams;
  localparam int unsigned Spc = NumStreams / NumCores;
  localparam int unsigned QCntWidth = $clog2(Cfg.StreamQueueDepth + 1);
  localparam int unsigned LaneCandDrop = PbufEventLanes;
  localparam int unsigned LaneHeadDrop = PbufEventLanes + 1;
  localparam int TurnGap = NumCores / NumLlcPorts;

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================

  logic   clk;
  logic   rst_n;
  longint cyc;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  csr_cfg_t                                                   cfg;
  maint_t                                                     maint;
  logic            [        NumCores-1:0]                     pf_active;
  lookahead_t      [        NumCores-1:0]                     lookahead;
  pbuf_lookup_t    [        NumCores-1:0]                     lookup;
  trig_req_t       [        NumCores-1:0]                     trig;
  trig_rsp_t       [       TrigLanes-1:0]                     trig_rsp;
  stream_start_t                                              start;
  head_cand_t      [       TrigLanes-1:0]                     head;
  pf_cand_t        [        NumCores-1:0]                     cand;
  logic            [        NumCores-1:0]                     cand_ready;
  logic            [        NumCores-1:0]                     cand_turn;
  pf_event_t       [        NumCores-1:0]                     cand_drop;
  pf_event_t       [       TrigLanes-1:0]                     head_drop;
  pf_event_t       [       TrigLanes-1:0]                     head_drop_late;
  pf_event_t       [        NumCores-1:0][PbufEventLanes-1:0] pbuf_event;
  pbuf_alloc_t     [        NumCores-1:0][   NumLlcPorts-1:0] pbuf_alloc;
  stream_realloc_t [StreamAllocLanes-1:0]                     realloc;
  logic            [  Cfg.NumStreams-1:0]                     stream_kill;
  hist_req_t                                                  hist_req;
  logic                                                       hist_req_ready;
  hist_rsp_t                                                  hist_rsp;
  str_cnt_t        [        NumCores-1:0]                     cnt;

  dpf_str #(
    .Cfg(Cfg)
  ) dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .maint_i         (maint),
    .pf_active_i     (pf_active),
    .lookahead_i     (lookahead),
    .lookup_i        (lookup),
    .trig_o          (trig),
    .trig_rsp_i      (trig_rsp),
    .start_i         (start),
    .head_o          (head),
    .cand_o          (cand),
    .cand_ready_i    (cand_ready),
    .cand_turn_i     (cand_turn),
    .cand_drop_i     (cand_drop),
    .head_drop_i     (head_drop),
    .pbuf_event_i    (pbuf_event),
    .pbuf_alloc_i    (pbuf_alloc),
    .realloc_o       (realloc),
    .kill_o          (stream_kill),
    .hist_req_o      (hist_req),
    .hist_req_ready_i(hist_req_ready),
    .hist_rsp_i      (hist_rsp),
    .cnt_o           (cnt)
  );

  tb_str_model #(
    .Cfg(Cfg)
  ) model (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .maint_i         (maint),
    .pf_active_i     (pf_active),
    .lookahead_i     (lookahead),
    .lookup_i        (lookup),
    .trig_o          (trig),
    .trig_rsp_i      (trig_rsp),
    .start_i         (start),
    .head_o          (head),
    .cand_o          (cand),
    .cand_ready_i    (cand_ready),
    .cand_turn_i     (cand_turn),
    .cand_drop_i     (cand_drop),
    .head_drop_i     (head_drop),
    .pbuf_event_i    (pbuf_event),
    .pbuf_alloc_i    (pbuf_alloc),
    .realloc_o       (realloc),
    .hist_req_o      (hist_req),
    .hist_req_ready_i(hist_req_ready),
    .hist_rsp_i      (hist_rsp),
    .cnt_o           (cnt),
    .dut_active      (dut.active),
    .dut_gen         (dut.gen),
    .dut_ahead       (dut.ahead),
    .dut_depth       (dut.depth),
    .dut_qcount      (dut.qcount),
    .dut_front       (dut.front),
    .dut_take        (dut.hist_take)
  );

  // The arbiter drops a head from the cycle after its allocation on
  assign head_drop = head_drop_late;

  // ==========================================================================
  // Testbench state
  // ==========================================================================

  typedef struct {
    line_addr_t   slot[SlotsPerLine];
    int           filled;
    bit           from_mem;
    hist_tag_t    tag;
    hist_status_e status;
  } hline_t;

  typedef struct {
    longint    due;
    hist_req_t req;
  } hpend_t;

  typedef struct {
    longint    due;
    int        core;
    int        lane;
    pf_event_t ev;
  } sched_t;

  typedef struct {
    longint     cycle;
    int         core;
    line_addr_t addr;
    int         stream;
    gen_t       gen;
    bit         is_head;
    int         lane;
  } issue_t;

  // Buffer model line
  typedef struct {
    bit     valid;
    longint land;
    int     stream;
    gen_t   gen;
    bit     drop;
  } pline_t;

  typedef struct {
    longint     due;
    int         core;
    line_addr_t addr;
    int         stream;
    gen_t       gen;
    bit         is_head;
    int         lane;
  } pfq_t;

  pfq_t          pfq_pending     [          $];
  pfq_t          llc_requests    [          $];
  longint        core_ended      [   NumCores];
  longint        last_miss       [   NumCores] [line_addr_t];
  int            tb_errors;
  bit            passed;
  bit            debug;
  hline_t        hmem            [longint];
  seq_t          ring_top        [int];
  hpend_t        hpend           [          $];
  sched_t        sched           [          $];
  idx_entry_t    idx_map         [line_addr_t];
  trig_rsp_t     idx_due         [longint]     [          $];
  issue_t        issued_log      [          $];
  line_addr_t    cand_log        [ NumStreams] [          $];
  int            head_count;
  int            index_reads;
  int            hist_req_count;
  pline_t        pbuf_model      [   NumCores] [line_addr_t];

  // Knobs
  int            cand_ready_pct;
  int            hist_ready_pct;
  int            hist_lat_min;
  int            hist_lat_max;
  bit            auto_events;
  bit            auto_requests;
  bit            events_used;
  bit            coherent_pbuf;
  int            ev_lat_min;
  int            ev_lat_max;
  int            llc_latency;
  int            ev_delivered    [ NumStreams];
  bit            watch_offers;

  // Arbiter input stage at one port turn per core every turn_period cycles
  // (0 leaves the take to cand_ready_pct)
  int            turn_period;
  bit            offer_waited    [   NumCores];
  bit            offer_taken     [   NumCores];
  bit            arb_main        [   NumCores];
  bit            arb_skid        [   NumCores];
  bit            arb_new         [   NumCores];
  bit            arb_turn        [   NumCores];
  bit            arb_select      [   NumCores];
  longint        turn_request    [line_addr_t];
  bit            turn_take       [   NumCores] [longint];

  // Skip distance of each core's latest lookup, from the gap before it
  longint        lk_last         [   NumCores];
  int            lk_dist         [   NumCores];

  // One-cycle test requests
  pbuf_lookup_t  lk_req          [   NumCores];
  bit            lk_set          [   NumCores];
  stream_start_t start_req;
  bit            start_set;
  bit            flush_start_req;
  bit            inv_all_req;
  maint_t        mt;

  typedef struct {
    longint cycle;
    int     lane;
    int     stream;
    gen_t   gen;
  } alloc_t;

  alloc_t alloc_log[$];

  // Takes seen by the offer monitor
  typedef logic [StreamIdWidth+$bits(gen_t)+$bits(line_addr_t)-1:0] offer_key_t;

  longint taken_keys[offer_key_t];

  function automatic void err(string msg);
    tb_errors++;
    if (tb_errors <= 20) $display("[%0t] TB ERROR cycle %0d: %s", $time, cyc, msg);
  endfunction

  function automatic longint hkey(int core, seq_t seq);
    return (longint'(core) << 48) | longint'(seq);
  endfunction

  function automatic int urange(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // ==========================================================================
  // End-of-cycle monitor
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      // Index answers after two
      for (int c = 0; c < NumCores; c++) begin
        if (trig[c].valid) begin
          trig_rsp_t r;
          index_reads++;
          r       = '0;
          r.valid = 1'b1;
          r.core  = core_id_t'(c);
          if (idx_map.exists(trig[c].addr)) begin
            r.hit   = 1'b1;
            r.entry = idx_map[trig[c].addr];
          end
          idx_due[cyc+2].push_back(r);
        end
      end

      // Reallocation unlinks the old lines, so that their events are not sent.
      for (int l = 0; l < StreamAllocLanes; l++) begin
        if (realloc[l].valid) begin
          sched_t keep[$];
          keep.delete();
          alloc_log.push_back('{cyc, l, int'(realloc[l].stream), dut.gen[realloc[l].stream] + 2'd1
                              });
          if (debug) $display("cycle %0d alloc lane %0d stream %0d", cyc, l, realloc[l].stream);
          foreach (sched[i]) begin
            if (!(int'(sched[i].ev.stream) == int'(realloc[l].stream) && sched[i].due > cyc + 1 &&
                  sched[i].ev.gen != dut.gen[realloc[l].stream] + 2'd1)) begin
              keep.push_back(sched[i]);
            end
          end
          sched = keep;
          begin
            pfq_t left[$];
            left.delete();
            foreach (llc_requests[i]) begin
              if (!(llc_requests[i].stream == int'(realloc[l].stream) &&
                    llc_requests[i].gen != dut.gen[realloc[l].stream] + 2'd1))
                left.push_back(llc_requests[i]);
            end
            llc_requests = left;
          end
        end
      end

      // History requests
      if (hist_req.valid && hist_req_ready) begin
        hpend.push_back('{cyc + longint'(urange(hist_lat_min, hist_lat_max)), hist_req});
        hist_req_count++;
      end

      // Issued lines
      for (int l = 0; l < TrigLanes; l++) begin
        if (head[l].valid && head[l].issue) begin
          issued_log.push_back('{cyc, int'(head[l].core), head[l].addr, int'(head[l].stream),
                               head[l].gen, 1'b1, l});
          head_count++;
          if (debug)
            $display(
                "cycle %0d head lane %0d stream %0d gen %0d addr %h",
                cyc,
                l,
                head[l].stream,
                head[l].gen,
                head[l].addr
            );
          line_issued(int'(head[l].core), head[l].addr, int'(head[l].stream), head[l].gen, 1'b1, l);
        end
      end
      for (int c = 0; c < NumCores; c++) begin
        offer_waited[c] = cand[c].valid && !cand_ready[c];
        offer_taken[c]  = cand[c].valid && cand_ready[c];
        if (offer_taken[c] && cand_turn[c]) turn_take[c][cyc] = 1'b1;
      end

      // A taken address of a stream generation is never offered again
      for (int c = 0; c < NumCores; c++) begin
        if (watch_offers && cand[c].valid) begin
          offer_key_t key;
          key = {cand[c].stream, cand[c].gen, cand[c].addr};
          if (taken_keys.exists(key)) begin
            err($sformatf("cycle %0d core %0d offers %h of stream %0d gen %0d again, taken in cycle %0d",
                          cyc, c, cand[c].addr, cand[c].stream, cand[c].gen, taken_keys[key]));
          end
        end
        if (cand[c].valid && cand_ready[c]) begin
          taken_keys[{cand[c].stream, cand[c].gen, cand[c].addr}] = cyc;
        end
      end
      for (int c = 0; c < NumCores; c++) begin
        if (cand[c].valid && cand_ready[c]) begin
          issued_log.push_back('{cyc, c, cand[c].addr, int'(cand[c].stream), cand[c].gen, 1'b0, 0});
          if (debug)
            $display(
                "cycle %0d cand core %0d stream %0d gen %0d addr %h",
                cyc,
                c,
                cand[c].stream,
                cand[c].gen,
                cand[c].addr
            );
          cand_log[cand[c].stream].push_back(cand[c].addr);
          line_issued(c, cand[c].addr, int'(cand[c].stream), cand[c].gen, 1'b0, 0);
        end
      end
    end
    cyc <= cyc + 1;
  end

  // The arbiter requests or drops a head in the cycle after its allocation,
  // and a core's candidates in the order taken, from three cycles after the
  // take. The cycle is left open (-1) while no test mode resolves lines.
  function automatic longint request_cycle(int c, bit is_head, int wait_cycles);
    longint ends;
    if (is_head) return cyc + 1;
    if (turn_period != 0) return -1;
    ends = cyc + 3 + longint'(wait_cycles);
    if (ends <= core_ended[c]) ends = core_ended[c] + 1;
    core_ended[c] = ends;
    return ends;
  endfunction

  // One ending event per line
  function automatic void line_issued(int c, line_addr_t addr, int stream, gen_t gen, bit is_head,
                                      int lane);
    pf_event_t ev;
    int        pick;
    int        ev_lane;
    longint    due;
    longint    ends;
    ev.valid  = 1'b1;
    ev.stream = stream_id_t'(stream);
    ev.gen    = gen;
    if (coherent_pbuf) begin
      pfq_pending.push_back('{request_cycle(c, is_head, 0), c, addr, stream, gen, is_head, lane});
      return;
    end
    if (!auto_events) begin
      ends = auto_requests ? request_cycle(c, is_head, 0) : -1;
      llc_requests.push_back('{ends, c, addr, stream, gen, is_head, lane});
      return;
    end

    // A candidate taken after or while its context is replaced is unlinked.
    if (!is_head && gen != dut.gen[stream]) return;
    for (int l = 0; l < StreamAllocLanes; l++) begin
      if (!is_head && realloc[l].valid && int'(realloc[l].stream) == stream) return;
    end

    // Some candidates wait in the arbiter, as for a credit, where the test
    // does not take every offer
    ends = request_cycle(c, is_head,
                         (cand_ready_pct < 100 && urange(0, 99) < 25) ? urange(1, 8) : 0);
    due  = cyc + longint'(urange(ev_lat_min, ev_lat_max));
    if (due <= ends) due = ends + 1;
    pick = events_used ? 0 : urange(0, 99);
    if (pick < 40) begin
      ev.kind = EvUsed;
      ev_lane = 0;
    end else if (pick < 50) begin
      ev.kind = EvLate;
      ev_lane = 0;
    end else if (pick < 65) begin
      ev.kind = EvEvicted;
      ev_lane = 2 + urange(0, 1);
    end else if (pick < 75) begin
      ev.kind = EvSnooped;
      ev_lane = 1;
    end else if (pick < 85) begin
      ev.kind = EvPoisoned;
      ev_lane = 4 + urange(0, 1);
    end else begin
      ev.kind = EvDropped;
      ev_lane = is_head ? LaneHeadDrop + lane : LaneCandDrop;
      due     = ends;
    end
    if (ev.kind != EvDropped) llc_requests.push_back('{ends, c, addr, stream, gen, is_head, lane});
    sched.push_back('{due, c, ev_lane, ev});
    if (debug)
      $display(
          "cycle %0d schedule %s stream %0d gen %0d at %0d lane %0d",
          cyc,
          ev.kind.name(),
          stream,
          gen,
          due,
          ev_lane
      );
  endfunction

  // ==========================================================================
  // Mid-cycle drivers
  // ==========================================================================

  always @(negedge clk) begin
    if (!rst_n) begin
      lookup         <= '0;
      maint          <= '0;
      trig_rsp       <= '0;
      start          <= '0;
      cand_ready     <= '0;
      cand_drop      <= '0;
      head_drop_late <= '0;
      pbuf_event     <= '0;
      pbuf_alloc     <= '0;
      hist_req_ready <= 1'b0;
      hist_rsp       <= '0;
    end else begin
      drive_cycle();
    end
  end

  task automatic drive_cycle();
    trig_rsp_t    rsp_lanes[TrigLanes];
    pf_event_t    ev_pbuf  [ NumCores] [                PbufEventLanes];
    pf_event_t    ev_cand  [ NumCores];
    pf_event_t    ev_head  [TrigLanes];
    bit           busy     [ NumCores] [PbufEventLanes + 1 + TrigLanes];
    sched_t       keep     [        $];
    pbuf_lookup_t lk_now   [ NumCores];
    hist_rsp_t    hr;

    // Test lookups and starts
    for (int c = 0; c < NumCores; c++) begin
      lk_now[c] = '0;
      if (lk_set[c]) begin
        lk_now[c] = lk_req[c];
        lk_set[c] = 0;
      end
    end
    start <= start_set ? start_req : '0;
    start_set = 0;
    begin
      maint_t m;
      m             = mt;
      m.flush_start = flush_start_req;
      m.inv_all     = inv_all_req;
      maint <= m;
    end
    flush_start_req = 0;
    inv_all_req     = 0;

    // Index responses, two lanes
    for (int l = 0; l < TrigLanes; l++) rsp_lanes[l] = '0;
    if (idx_due.exists(cyc)) begin
      int l;
      l = 0;
      foreach (idx_due[cyc][i]) begin
        if (l < TrigLanes) begin
          rsp_lanes[l]      = idx_due[cyc][i];
          rsp_lanes[l].port = 1'(l);
          l++;
        end
      end
      idx_due.delete(cyc);
    end
    for (int l = 0; l < TrigLanes; l++) trig_rsp[l] <= rsp_lanes[l];

    // Coherent buffer model
    if (coherent_pbuf) pbuf_cycle(lk_now);

    // Events per lane
    for (int c = 0; c < NumCores; c++) begin
      for (int e = 0; e < PbufEventLanes; e++) ev_pbuf[c][e] = '0;
      ev_cand[c] = '0;
      for (int e = 0; e < PbufEventLanes + 1 + TrigLanes; e++) busy[c][e] = 0;
    end
    for (int l = 0; l < TrigLanes; l++) ev_head[l] = '0;
    foreach (sched[i]) begin
      sched_t s;
      s = sched[i];
      if (s.due > cyc || busy[(s.lane>=LaneHeadDrop)?0 : s.core][s.lane]) begin
        keep.push_back(s);
        continue;
      end
      busy[(s.lane>=LaneHeadDrop)?0 : s.core][s.lane] = 1;
      if (s.lane < PbufEventLanes) ev_pbuf[s.core][s.lane] = s.ev;
      else if (s.lane == LaneCandDrop) ev_cand[s.core] = s.ev;
      else ev_head[s.lane-LaneHeadDrop] = s.ev;
      if (int'(s.ev.stream) < NumStreams) ev_delivered[s.ev.stream]++;
      if (debug)
        $display(
            "cycle %0d event core %0d lane %0d kind %s stream %0d gen %0d",
            cyc,
            s.core,
            s.lane,
            s.ev.kind.name(),
            s.ev.stream,
            s.ev.gen
        );
    end
    sched = keep;

    // LLC requests, as the buffer allocations of their pending lines
    begin
      pbuf_alloc_t al      [NumCores] [NumLlcPorts];
      int          used    [NumCores];
      pfq_t        waiting [$];
      for (int c = 0; c < NumCores; c++) begin
        used[c] = 0;
        for (int p = 0; p < NumLlcPorts; p++) al[c][p] = '0;
      end
      foreach (llc_requests[i]) begin
        pfq_t r;
        r = llc_requests[i];

        // Lines taken while no test mode resolved them go once one does
        if (r.due < 0 && (auto_events || auto_requests || coherent_pbuf)) begin
          r.due = (core_ended[r.core] < cyc) ? cyc : core_ended[r.core] + 1;
          core_ended[r.core] = r.due;
        end
        if (r.due < 0 || r.due > cyc || used[r.core] == NumLlcPorts) begin
          if (r.due >= 0 && r.due <= cyc)
            err($sformatf("core %0d: more than two requests in one cycle", r.core));
          waiting.push_back(r);
          continue;
        end
        al[r.core][used[r.core]] = '{
            valid: 1'b1,
            addr: r.addr,
            inflight: '0,
            stream: stream_id_t'(r.stream),
            gen: r.gen
        };
        used[r.core]++;
        if (debug)
          $display("cycle %0d request core %0d stream %0d gen %0d addr %h", cyc, r.core, r.stream,
                   r.gen, r.addr);
      end
      llc_requests = waiting;
      for (int c = 0; c < NumCores; c++) begin
        for (int p = 0; p < NumLlcPorts; p++) pbuf_alloc[c][p] <= al[c][p];
      end
    end

    for (int c = 0; c < NumCores; c++) begin
      lookup[c]    <= lk_now[c];
      cand_drop[c] <= ev_cand[c];
      for (int e = 0; e < PbufEventLanes; e++) pbuf_event[c][e] <= ev_pbuf[c][e];
      // The arbiter's input stage fills while its candidates wait
      if (turn_period == 0) begin
        cand_ready[c] <= (urange(0, 99) < cand_ready_pct) && (core_ended[c] <= cyc + 3);
        cand_turn[c]  <= offer_waited[c];
      end
    end
    if (turn_period != 0) arbiter_turns();
    for (int l = 0; l < TrigLanes; l++) begin
      head_drop_late[l] <= ev_head[l];
    end

    // History responses, any order
    hr = '0;
    begin
      int due_idx[$];
      foreach (hpend[i]) if (hpend[i].due <= cyc) due_idx.push_back(i);
      if (due_idx.size() != 0) begin
        int pick;
        pick = due_idx[urange(0, due_idx.size()-1)];
        hr   = hist_answer(hpend[pick].req);
        hpend.delete(pick);
      end
    end
    hist_rsp       <= hr;
    hist_req_ready <= (urange(0, 99) < hist_ready_pct);
  endtask

  function automatic hist_rsp_t hist_answer(hist_req_t rq);
    hist_rsp_t r;
    longint    k;
    r        = '0;
    r.valid  = 1'b1;
    r.stream = rq.stream;
    r.gen    = rq.gen;
    r.slot   = rq.slot;
    r.seq    = rq.seq;
    k        = hkey(int'(rq.core), rq.seq);
    if (!hmem.exists(k)) begin
      // Beyond newest, not written
      r.status = (!ring_top.exists(int'(rq.core)) || rq.seq > ring_top[int'(rq.core)]) ?
          HistUnwritten : HistStale;
      return r;
    end
    r.status   = hmem[k].status;
    r.from_mem = hmem[k].from_mem;
    r.filled   = 4'(hmem[k].filled);
    r.line.tag = hmem[k].tag;
    for (int i = 0; i < SlotsPerLine; i++) begin
      r.line.slot[i] = (i < hmem[k].filled) ? hmem[k].slot[i] : EmptySlot;
    end
    return r;
  endfunction

  // Dependent chain buffer model. Lines land after the LLC latency, a hit ends
  // the line as used and a pending match ends it as late.
  function automatic void pbuf_cycle(ref pbuf_lookup_t lk_now[NumCores]);
    for (int c = 0; c < NumCores; c++) begin
      line_addr_t gone[$];
      foreach (pbuf_model[c][a]) begin
        if (!pbuf_model[c][a].valid && pbuf_model[c][a].land <= cyc) begin
          if (pbuf_model[c][a].drop) gone.push_back(a);
          else pbuf_model[c][a].valid = 1'b1;
        end
      end
      foreach (gone[i]) pbuf_model[c].delete(gone[i]);
      if (debug && lk_now[c].valid)
        $display(
            "cycle %0d lookup %h present %0b",
            cyc,
            lk_now[c].addr,
            pbuf_model[c].exists(
                lk_now[c].addr
            )
        );
      if (lk_now[c].valid) last_miss[c][lk_now[c].addr] = cyc;
      if (lk_now[c].valid && pbuf_model[c].exists(
              lk_now[c].addr
          ) && !pbuf_model[c][lk_now[c].addr].drop) begin
        pf_event_t ev;
        pline_t    pl;
        pl        = pbuf_model[c][lk_now[c].addr];
        ev.valid  = 1'b1;
        ev.stream = stream_id_t'(pl.stream);
        ev.gen    = pl.gen;
        if (pl.valid) begin
          ev.kind       = EvUsed;
          lk_now[c].hit = 1'b1;
          pbuf_model[c].delete(lk_now[c].addr);
        end else begin
          ev.kind                            = EvLate;
          lk_now[c].pending                  = 1'b1;
          pbuf_model[c][lk_now[c].addr].drop = 1'b1;
        end
        sched.push_front('{cyc, c, 0, ev});
        if (pl.valid) last_miss[c].delete(lk_now[c].addr);
      end
    end

    // Selection in pfq. A line already held, or missed by its core in this or
    // the previous two cycles, is dropped, and any other goes to the LLC.
    begin
      pfq_t keep[$];
      foreach (pfq_pending[i]) begin
        pfq_t      p;
        pf_event_t ev;
        p = pfq_pending[i];
        if (p.due < 0 && turn_period == 0) p.due = cyc;
        if (p.due < 0 || p.due > cyc) begin
          keep.push_back(p);
          continue;
        end
        if (pbuf_model[p.core].exists(
                p.addr
            ) || (last_miss[p.core].exists(
                p.addr
            ) && last_miss[p.core][p.addr] + 2 >= p.due)) begin
          ev.valid  = 1'b1;
          ev.kind   = EvDropped;
          ev.stream = stream_id_t'(p.stream);
          ev.gen    = p.gen;
          sched.push_back('{cyc, p.core, p.is_head ? LaneHeadDrop + p.lane : LaneCandDrop, ev});
          if (debug) $display("cycle %0d pfq drops %h", cyc, p.addr);
        end else begin
          pbuf_model[p.core][p.addr] = '{
              1'b0,
              cyc + longint'(llc_latency) - 1,
              p.stream,
              p.gen,
              1'b0
          };
          llc_requests.push_back('{cyc, p.core, p.addr, p.stream, p.gen, p.is_head, p.lane});
          if (debug) $display("cycle %0d buffer line %h pending", cyc, p.addr);
        end
      end
      pfq_pending = keep;
    end
  endfunction

  // The input register of a core as in dpf_pfq_sel, with a selection of the
  // core in every turn_period cycles, core c in cycle c mod turn_period. The
  // oldest waiting candidate of a selected core is requested two cycles
  // later.
  task automatic arbiter_turns();
    for (int c = 0; c < NumCores; c++) begin
      bit main_next;
      bit skid_next;
      bit turn_next;
      if (arb_select[c]) turn_next = arb_turn[c] && !arb_new[c];
      else if (arb_main[c]) turn_next = arb_turn[c] || !arb_new[c];
      else turn_next = arb_turn[c];
      if (!arb_main[c] || arb_select[c]) begin
        main_next = arb_skid[c] || offer_taken[c];
        skid_next = 1'b0;
        arb_new[c] = main_next;
      end else begin
        main_next = 1'b1;
        skid_next = arb_skid[c] || offer_taken[c];
        arb_new[c] = 1'b0;
      end
      arb_main[c]   = main_next;
      arb_skid[c]   = skid_next;
      arb_turn[c]   = turn_next;
      arb_select[c] = arb_main[c] && ((cyc % longint'(turn_period)) == longint'(c % turn_period));
      cand_ready[c] <= !skid_next && !(main_next && turn_next);
      cand_turn[c]  <= turn_next;
      if (arb_select[c]) begin
        foreach (pfq_pending[i]) begin
          if (pfq_pending[i].core == c && !pfq_pending[i].is_head && pfq_pending[i].due < 0) begin
            pfq_pending[i].due = cyc + 2;
            turn_request[pfq_pending[i].addr] = cyc + 2;
            break;
          end
        end
      end
    end
  endtask

  // Evict held lines
  task automatic pbuf_flush_all();
    bit left;
    do begin
      left = 0;
      @(posedge clk);
      #1;
      for (int c = 0; c < NumCores; c++) begin
        line_addr_t gone[$];
        foreach (pbuf_model[c][a]) begin
          if (pbuf_model[c][a].valid) begin
            pf_event_t ev;
            ev.valid  = 1'b1;
            ev.kind   = EvEvicted;
            ev.stream = stream_id_t'(pbuf_model[c][a].stream);
            ev.gen    = pbuf_model[c][a].gen;
            sched.push_back('{cyc, c, 2, ev});
            gone.push_back(a);
          end else if (!pbuf_model[c][a].drop) begin
            left = 1;
          end
        end
        foreach (gone[i]) pbuf_model[c].delete(gone[i]);
      end
    end while (left);
  endtask

  // ==========================================================================
  // Test helpers
  // ==========================================================================

  task automatic tick(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Least D with (gap-1)*D >= W+5-gap, at most three (section 5.2)
  function automatic int skip_for_gap(longint gap);
    int d;
    d = 0;
    while (d < 3 && (gap - 1) * d < longint'(TurnGap + 5) - gap) d++;
    return d;
  endfunction

  // Skip distance that a late advance by the latest lookup of core c sets,
  // from the gap that ends at that lookup
  function automatic int skip_dist(int c);
    return lk_dist[c];
  endfunction

  task automatic do_lookup(int c, line_addr_t addr, bit hit = 0, bit pending = 0);
    lk_dist[c] = (lk_last[c] < 0) ? 0 : skip_for_gap(cyc - lk_last[c]);
    lk_last[c] = cyc;
    lk_req[c]         = '0;
    lk_req[c].valid   = 1'b1;
    lk_req[c].addr    = addr;
    lk_req[c].asid    = 16'h11;
    lk_req[c].vmid    = 16'h22;
    lk_req[c].hit     = hit;
    lk_req[c].pending = pending;
    lk_set[c]         = 1;
  endtask

  function automatic void note_line(int core, seq_t seq);
    if (!ring_top.exists(core) || seq > ring_top[core]) ring_top[core] = seq;
  endfunction

  // Ring recording
  task automatic hist_write(int core, seq_t seq0, int slot0, line_addr_t addrs[$],
                            bit last_open = 0);
    seq_t sq;
    int   sl;
    sq = seq0;
    sl = slot0;
    foreach (addrs[i]) begin
      longint k;
      k = hkey(core, sq);
      if (!hmem.exists(k)) begin
        hmem[k].filled   = 0;
        hmem[k].from_mem = 1;
        hmem[k].tag      = sq[31:0];
        hmem[k].status   = HistOk;
        for (int j = 0; j < SlotsPerLine; j++) hmem[k].slot[j] = EmptySlot;
      end
      hmem[k].slot[sl] = addrs[i];
      note_line(core, sq);
      if (sl + 1 > hmem[k].filled) hmem[k].filled = sl + 1;
      sl++;
      if (sl == SlotsPerLine) begin
        sl = 0;
        sq++;
      end
    end
    if (last_open) hmem[hkey(core, sq)].from_mem = 0;
  endtask

  // Empty open line
  task automatic hist_open_empty(int core, seq_t seq);
    longint k;
    note_line(core, seq);
    k                = hkey(core, seq);
    hmem[k].filled   = 0;
    hmem[k].from_mem = 0;
    hmem[k].tag      = seq[31:0];
    hmem[k].status   = HistOk;
    for (int j = 0; j < SlotsPerLine; j++) hmem[k].slot[j] = EmptySlot;
  endtask

  // Pad line to twelve
  task automatic hist_close(int core, seq_t seq);
    longint k;
    k              = hkey(core, seq);
    hmem[k].filled = SlotsPerLine;
  endtask

  function automatic idx_entry_t make_entry(line_addr_t addr, int ring, seq_t seq, int slot,
                                            line_addr_t s0, line_addr_t s1, int count = 2,
                                            asid_t asid = 16'h11, vmid_t vmid = 16'h22);
    idx_entry_t e;
    e            = '0;
    e.valid      = 1'b1;
    e.addr       = addr;
    e.asid       = asid;
    e.vmid       = vmid;
    e.ptr.core   = core_id_t'(ring);
    e.ptr.seq    = seq;
    e.ptr.slot   = slot_t'(slot);
    e.succ_count = 2'(count);
    e.succ0      = s0;
    e.succ1      = s1;
    return e;
  endfunction

  task automatic do_start(int c, idx_entry_t e);
    start_req.valid = 1'b1;
    start_req.core  = core_id_t'(c);
    start_req.entry = e;
    start_set       = 1;
  endtask

  task automatic send_event(int c, int lane, pf_event_e kind, int stream, gen_t gen);
    pf_event_t ev;
    ev.valid  = 1'b1;
    ev.kind   = kind;
    ev.stream = stream_id_t'(stream);
    ev.gen    = gen;
    sched.push_back('{cyc, c, lane, ev});

    // A drop ends the stream's oldest line not yet requested
    if (kind == EvDropped) begin
      foreach (llc_requests[i]) begin
        if (llc_requests[i].stream == stream && llc_requests[i].gen == gen) begin
          llc_requests.delete(i);
          break;
        end
      end
    end
  endtask

  function automatic bit offering();
    for (int c = 0; c < NumCores; c++) begin
      if (cand[c].valid) return 1;
    end
    for (int l = 0; l < TrigLanes; l++) begin
      if (head[l].valid) return 1;
    end
    return 0;
  endfunction

  function automatic bit requests_due();
    foreach (llc_requests[i]) if (llc_requests[i].due >= 0) return 1;
    return 0;
  endfunction

  // An event can let a stream issue again, so quiet means four cycles with
  // nothing outstanding.
  task automatic wait_quiet(int max_cycles = 5000);
    int n;
    int idle;
    n    = 0;
    idle = 0;
    while (idle < 4 && n < max_cycles) begin
      tick();
      n++;
      idle = (sched.size() != 0 || requests_due() || hpend.size() != 0 || hist_req.valid ||
              offering()) ? 0 : idle + 1;
    end
    if (n >= max_cycles) err("events or history responses still outstanding");
  endtask

  task automatic check(bit cond, string msg);
    if (!cond) err(msg);
  endtask

  function automatic line_addr_t la_of(int i);
    return line_addr_t'(40'h10_0000_0000 + 40'(i) * 40'h40);
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  string  test_name;
  longint max_cycles;

  initial begin
    int seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "trigger";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 200000;
    void'($urandom(seed));

    tb_errors      = 0;
    passed         = 1'b0;
    debug          = $test$plusargs("DEBUG");
    cyc            = 0;
    head_count     = 0;
    index_reads    = 0;
    hist_req_count = 0;
    foreach (ev_delivered[i]) ev_delivered[i] = 0;
    cand_ready_pct  = 100;
    hist_ready_pct  = 100;
    hist_lat_min    = 3;
    hist_lat_max    = 12;
    auto_events     = 0;
    auto_requests   = 0;
    events_used     = 0;
    coherent_pbuf   = 0;
    ev_lat_min      = 5;
    ev_lat_max      = 40;
    watch_offers    = 0;
    turn_period     = 0;
    llc_latency     = 60;
    start_set       = 0;
    start_req       = '0;
    flush_start_req = 0;
    inv_all_req     = 0;
    for (int c = 0; c < NumCores; c++) begin
      lk_set[c]       = 0;
      lk_req[c]       = '0;
      core_ended[c]   = 0;
      lk_last[c]      = -1;
      lk_dist[c]      = 0;
    end

    cfg                = '0;
    cfg.enable         = 1'b1;
    cfg.kill_threshold = 4'd4;
    mt                 = '0;
    pf_active          = '1;
    for (int c = 0; c < NumCores; c++) lookahead[c] = 5'd8;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    tick(2);

    case (test_name)
      "trigger":                test_trigger();
      "alloc":                  test_alloc();
      "head":                   test_head();
      "fill10":                 test_fill(10);
      "fill11":                 test_fill(11);
      "fill0":                  test_fill(0);
      "partial":                test_partial();
      "lookahead":              test_lookahead();
      "lookahead_one":          test_lookahead_one();
      "release":                test_release();
      "mismatch":               test_mismatch();
      "stale":                  test_hist_kill(0);
      "tagbad":                 test_hist_kill(1);
      "histerr":                test_hist_kill(2);
      "emptyslot":              test_empty_slot();
      "mark_mid":               test_mark_mid();
      "mark_start":             test_mark_start();
      "mark_last":              test_mark_last();
      "gen":                    test_gen();
      "maint":                  test_maint();
      "r6chain":                test_r6_chain();
      "r6late":                 test_r6_chain(2, 4, 6);
      "r6fast":                 test_r6_chain(1, 1, 1);
      "p1_l1_lines":            test_p1_l1_lines();
      "p1_off_path":            test_p1_off_path();
      "p7_detached_hit":        test_p1_off_path(1);
      "late_clears_mismatch":   test_late_clears_mismatch();
      "kept_waiting_one":       test_kept_waiting();
      "kept_waiting_two":       test_kept_waiting();
      "kept_skipped_one":       test_kept_skipped();
      "kept_skipped_two":       test_kept_skipped();
      "v1_open_line":           test_v1_open_line();
      "v2_token":               test_v2_token();
      "v3_late_front":          test_v3_late_front();
      "v4_first_line":          test_v4_first_line();
      "detach_bound":           test_detach_bound();
      "p8_alloc_cycle":         test_p8_alloc_cycle();
      "p9_taken_lookup":        test_p9_taken_lookup();
      "p10_snooped_ahead":      test_p10_snooped_ahead();
      "p18_late_once":          test_p18_late_once();
      "p19_killed_no_match":    test_p19_killed_no_match();
      "p16_drop_after_advance": test_p16_drop_after_advance();
      "p12_out_of_order":       test_p12_out_of_order();
      "first_succ_cycle4":      test_first_succ_cycle4();
      "level_skip":             test_level_skip();
      "level_turn":             test_level_turn(4, int'(NumCores / NumLlcPorts), int'(NumCores / NumLlcPorts), 1);
      "level_turn_gap2":        test_level_turn(2, int'(NumCores / NumLlcPorts), 8, 1);
      // A turn every four cycles keeps the core in turn mode while its stream
      // falls behind a walk at one lookup every two. The skip distance is
      // capped below the bound there, so late requests are allowed, but the
      // stream must still take one address per four turns.
      "level_turn_slow":        test_level_turn(2, 4, 16, 0);
      "catch_two_lines":        test_catch_two_lines();
      "catch_no_match":         test_catch_no_match();
      "one_first_line":         test_one_first_line();
      "w3_diverging":           test_w3_diverging();
      "start_slot_race":        test_start_slot_race();
      "x3_kept_until_request":  test_x3_kept_until_request();
      "read_ahead_wait":        test_read_ahead_wait();
      "offer_every_cycle":      test_offer_takes(0);
      "offer_after_wait":       test_offer_takes(1);
      "offer_take_realloc":     test_offer_take_realloc();
      "offer_take_kill":        test_offer_take_kill();
      "mark_end_kill":          test_mark_end_kill();
      "hit_blocked":            test_hit_blocked();
      default: begin
        if (test_name.substr(0, 5) == "random") test_random();
        else err({"unknown test ", test_name});
      end
    endcase

    tick(4);
    model.check_counters();
    if (tb_errors == 0 && model.errors == 0) begin
      $display("checked %0d cycles, %0d heads, %0d history reads, late pops %0d, pushes %0d", cyc,
               head_count, hist_req_count, model.n_late_pops, model.n_pushes);
      $display("events of detached lines absorbed at zero: %0d", model.n_absorbed);
      $display("kills: mismatch %0d, history %0d, end %0d, maintenance %0d, ends at a mark %0d",
               model.n_kills_mismatch, model.n_kills_hist, model.n_kills_end, model.n_kills_maint,
               model.n_mark_ends);
      passed = 1'b1;
      $finish(0);
    end else begin
      $display("TEST FAILED: %0d testbench errors, %0d model errors", tb_errors, model.errors);
      $fatal(1, "tb_str: %s failed", test_name);
    end
  end

  // Verdict printed last
  final begin
    if (passed) $display("TEST PASSED");
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cyc > max_cycles) begin
      $display("TEST FAILED: watchdog at cycle %0d", cyc);
      $fatal(1, "tb_str: watchdog");
    end
  end

  `include "tb_str_tests.svh"

endmodule
