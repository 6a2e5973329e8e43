// ============================================================================
// tb_pbuf.sv : Prefetch buffer unit testbench with reference model
// ============================================================================

module tb_pbuf;
  import dpf_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  localparam dpf_cfg_t Cfg = SmallCfg;
  localparam int unsigned CoreId = 1;
  localparam int unsigned Lines = Cfg.PbufLines;
  localparam int unsigned BankLines = Lines / 2;
  localparam int unsigned Ids = MaxInflight;
  localparam int unsigned PoolMax = 64;

  // Static context split
  localparam int unsigned OwnStreams = Cfg.NumStreams / Cfg.NumCores;
  localparam int unsigned OwnBase = CoreId * OwnStreams;

  typedef enum int {
    StInvalid,
    StPending,
    StDrop,
    StValid
  } ref_state_e;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  logic            clk_i = 1'b0;
  logic            rst_ni = 1'b0;
  longint unsigned cycle = 0;
  longint unsigned watchdog_limit = 200000;
  bit              clock_run = 1'b1;

  // The run ends when the clock stops, so that TEST PASSED stays the last line.
  initial begin
    while (clock_run) begin
      #5 clk_i = ~clk_i;
    end
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                                   port_ready_i;
  lookup_req_t                            lookup_i;
  lookup_rsp_t                            lookup_rsp_o;
  pbuf_lookup_t                           lookup_o;
  snoop_req_t                             snoop_i;
  logic                                   snoop_ack_o;
  pbuf_alloc_t     [     NumLlcPorts-1:0] alloc_i;
  pbuf_idx_t       [     NumLlcPorts-1:0] alloc_line_o;
  pbuf_fill_t      [     NumLlcPorts-1:0] fill_i;
  line_addr_t      [      PbufProbes-1:0] probe_addr_i;
  logic            [      PbufProbes-1:0] probe_hit_o;
  pbuf_idx_t       [     NumLlcPorts-1:0] free_o;
  pf_event_t       [  PbufEventLanes-1:0] event_o;
  stream_realloc_t [StreamAllocLanes-1:0] realloc_i;
  logic            [  Cfg.NumStreams-1:0] kill_i;
  maint_t                                 maint_i;
  pbuf_cnt_t                              cnt_o;

  dpf_pbuf #(
    .Cfg   (Cfg),
    .CoreId(CoreId)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .port_ready_i(port_ready_i),
    .lookup_i    (lookup_i),
    .lookup_rsp_o(lookup_rsp_o),
    .lookup_o    (lookup_o),
    .snoop_i     (snoop_i),
    .snoop_ack_o (snoop_ack_o),
    .alloc_i     (alloc_i),
    .alloc_line_o(alloc_line_o),
    .fill_i      (fill_i),
    .probe_addr_i(probe_addr_i),
    .probe_hit_o (probe_hit_o),
    .free_o      (free_o),
    .event_o     (event_o),
    .realloc_i   (realloc_i),
    .kill_i      (kill_i),
    .maint_i     (maint_i),
    .cnt_o       (cnt_o)
  );

  // ==========================================================================
  // Memory and home node
  // ==========================================================================

  line_addr_t      pool           [    PoolMax];
  int unsigned     pool_size = 24;
  int unsigned     version        [line_addr_t];
  bit              owning         [line_addr_t];
  longint unsigned own_ack        [line_addr_t];

  function automatic line_data_t line_value(line_addr_t addr, int unsigned ver);
    line_data_t value;
    for (int unsigned w = 0; w < LineWidth / 64; w++) begin
      value[w*64+:64] = {addr[31:0] ^ (32'h9e37_79b9 * (w + 1)), ver};
    end
    return value;
  endfunction

  function automatic line_data_t current_value(line_addr_t addr);
    return line_value(addr, version.exists(addr) ? version[addr] : 0);
  endfunction

  // ==========================================================================
  // Prefetch queue side
  // ==========================================================================

  typedef struct {
    bit              busy;
    bit              served;
    bit              poison;
    line_addr_t      addr;
    int unsigned     bank;
    pbuf_idx_t       line;
    longint unsigned serve_at;
    longint unsigned respond_at;
    line_data_t      data;
  } flight_t;

  flight_t     flight         [           Ids];
  pbuf_fill_t  fill_next      [   NumLlcPorts];

  // ==========================================================================
  // Reference model of the buffer
  // ==========================================================================

  ref_state_e  m_state        [         Lines];
  line_addr_t  m_addr         [         Lines];
  int unsigned m_infl         [         Lines];
  int unsigned m_stream       [         Lines];
  int unsigned m_gen          [         Lines];
  bit          m_linked       [         Lines];
  line_data_t  m_data         [         Lines];
  int unsigned m_order        [   NumLlcPorts] [$];

  bit          m_lookup_valid;
  line_addr_t  m_lookup_addr;
  asid_t       m_lookup_asid;
  vmid_t       m_lookup_vmid;
  bit          m_snoop_valid;
  line_addr_t  m_snoop_addr;
  bit          m_any_snoop;

  // Next registered outputs
  bit          x_answer_valid;
  bit          x_answer_hit;
  line_data_t  x_answer_data;
  line_addr_t  x_answer_addr;
  bit          x_ack;
  pf_event_t   x_event        [PbufEventLanes];
  int unsigned x_used, x_late, x_evicted, x_snooped, x_poisoned;
  int unsigned x_free         [NumLlcPorts];
  bit          x_valid = 1'b0;

  // Statistics
  int unsigned n_hits, n_misses, n_events, n_evictions, n_poison, n_snoop_kills, n_fills;

  function automatic int bank_of(int unsigned line);
    return line / BankLines;
  endfunction

  function automatic int find_line(line_addr_t addr);
    for (int unsigned i = 0; i < Lines; i++) begin
      if (m_state[i] != StInvalid && m_addr[i] == addr) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic int non_pending(int unsigned bank);
    int count = 0;
    for (int unsigned i = bank * BankLines; i < (bank + 1) * BankLines; i++) begin
      if (m_state[i] == StInvalid || m_state[i] == StValid) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic pf_event_t make_event(int line, pf_event_e kind);
    pf_event_t ev = '0;
    ev.kind = kind;
    if (line >= 0 && m_linked[line]) begin
      ev.valid  = 1'b1;
      ev.stream = stream_id_t'(m_stream[line]);
      ev.gen    = gen_t'(m_gen[line]);
    end
    return ev;
  endfunction

  task automatic fail(string message);
    $fatal(1, "cycle %0d: %s", cycle, message);
  endtask

  task automatic model_reset();
    for (int unsigned i = 0; i < Lines; i++) begin
      m_state[i]  = StInvalid;
      m_linked[i] = 1'b0;
    end
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      m_order[b].delete();
    end
    m_lookup_valid = 1'b0;
    m_snoop_valid  = 1'b0;
    m_any_snoop    = 1'b0;
    x_valid        = 1'b0;
    for (int unsigned k = 0; k < Ids; k++) begin
      flight[k].busy = 1'b0;
    end
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      fill_next[b] = '0;
    end
  endtask

  // Check outputs, apply cycle
  task automatic model_step();
    int          lk;
    int          sn;
    bit          hit;
    int          victim         [NumLlcPorts];
    bit          lookup_snooped;
    pf_event_t   ev_lookup;
    pf_event_t   ev_snoop;
    pf_event_t   ev_evict       [NumLlcPorts];
    pf_event_t   ev_poison      [NumLlcPorts];
    int unsigned evictions;
    int unsigned poisons;

    lk             = m_lookup_valid ? find_line(m_lookup_addr) : -1;
    sn             = m_snoop_valid ? find_line(m_snoop_addr) : -1;
    lookup_snooped = (lk >= 0) && (lk == sn);

    // Lookup result
    hit            = (lk >= 0) && !lookup_snooped && m_state[lk] == StValid;
    if (lookup_o.valid !== m_lookup_valid) fail("lookup_o.valid");
    if (m_lookup_valid) begin
      if (lookup_o.addr !== m_lookup_addr || lookup_o.asid !== m_lookup_asid ||
          lookup_o.vmid !== m_lookup_vmid) begin
        fail("lookup_o address fields");
      end
      if (lookup_o.hit !== hit) fail($sformatf("lookup_o.hit %0b expected %0b", lookup_o.hit, hit));
      if (lookup_o.pending !== (lk >= 0 && (m_state[lk] == StPending || m_state[lk] == StDrop))) begin
        fail("lookup_o.pending");
      end
    end

    // Banks holding an invalid line, in every cycle
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      bit any_invalid = 1'b0;
      for (int unsigned i = b * BankLines; i < (b + 1) * BankLines; i++) begin
        if (m_state[i] == StInvalid) any_invalid = 1'b1;
      end
      if (lookup_o.bank_free[b] !== any_invalid) begin
        fail($sformatf("lookup_o.bank_free[%0d] %0b expected %0b", b, lookup_o.bank_free[b],
                       any_invalid));
      end
    end

    // Probes
    for (int unsigned k = 0; k < PbufProbes; k++) begin
      bit expect_hit = find_line(probe_addr_i[k]) >= 0;
      for (int unsigned b = 0; b < NumLlcPorts; b++) begin
        if (alloc_i[b].valid && alloc_i[b].addr == probe_addr_i[k]) expect_hit = 1'b1;
      end
      if (probe_hit_o[k] !== expect_hit) fail($sformatf("probe %0d", k));
    end

    // Victim legality, in order: invalid, the oldest unmatched valid line of a
    // reallocated stream, the oldest unmatched valid line, a matched valid
    // line.
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      victim[b] = -1;
      if (alloc_i[b].valid) begin
        int chosen = alloc_line_o[b];
        bit any_invalid = 1'b0;
        int oldest = -1;
        int oldest_unlinked = -1;
        bit any_free = 1'b0;
        if (bank_of(chosen) != b) fail($sformatf("victim %0d outside bank %0d", chosen, b));
        for (int unsigned i = b * BankLines; i < (b + 1) * BankLines; i++) begin
          if (m_state[i] == StInvalid) any_invalid = 1'b1;
          if (m_state[i] == StInvalid || m_state[i] == StValid) any_free = 1'b1;
        end
        foreach (m_order[b][n]) begin
          int i = m_order[b][n];
          if (oldest < 0 && m_state[i] == StValid && i != lk && i != sn) oldest = i;
          if (oldest_unlinked < 0 && m_state[i] == StValid && i != lk && i != sn && !m_linked[i]) begin
            oldest_unlinked = i;
          end
        end
        if (oldest_unlinked >= 0) oldest = oldest_unlinked;
        if (!any_free) fail("test error: allocation without a non-pending line");
        if (any_invalid) begin
          if (m_state[chosen] != StInvalid)
            fail($sformatf("victim %0d is not an invalid line", chosen));
        end else if (oldest >= 0) begin
          if (chosen != oldest) fail($sformatf("victim %0d, oldest valid is %0d", chosen, oldest));
        end else if (!(m_state[chosen] == StValid && (chosen == lk || chosen == sn))) begin
          fail($sformatf("victim %0d is neither free nor freed this cycle", chosen));
        end
        victim[b] = chosen;
      end
    end

    // A stream reallocation drops links before any event of this cycle.
    for (int unsigned k = 0; k < StreamAllocLanes; k++) begin
      if (realloc_i[k].valid) begin
        for (int unsigned i = 0; i < Lines; i++) begin
          if (m_stream[i] == realloc_i[k].stream) m_linked[i] = 1'b0;
        end
      end
    end

    // So does a kill of one of the core's own streams.
    for (int unsigned i = 0; i < Lines; i++) begin
      if (own_kill(m_stream[i])) m_linked[i] = 1'b0;
    end

    // snoop first
    ev_snoop      = '0;
    ev_snoop.kind = EvSnooped;
    x_snooped     = 0;
    if (sn >= 0 && (m_state[sn] == StValid || m_state[sn] == StPending)) begin
      ev_snoop    = make_event(sn, EvSnooped);
      m_state[sn] = (m_state[sn] == StValid) ? StInvalid : StDrop;
      x_snooped   = 1;
      n_snoop_kills++;
    end

    // lookup
    ev_lookup      = '0;
    ev_lookup.kind = EvLate;
    x_answer_valid = m_lookup_valid;
    x_answer_hit   = 1'b0;
    x_answer_addr  = m_lookup_addr;
    x_used         = 0;
    x_late         = 0;
    if (lk >= 0 && !lookup_snooped) begin
      if (m_state[lk] == StValid) begin
        ev_lookup     = make_event(lk, EvUsed);
        x_answer_hit  = 1'b1;
        x_answer_data = m_data[lk];
        m_state[lk]   = StInvalid;
        x_used        = 1;
      end else if (m_state[lk] == StPending) begin
        ev_lookup   = make_event(lk, EvLate);
        m_state[lk] = StDrop;
        x_late      = 1;
      end
    end
    if (m_lookup_valid) begin
      if (x_answer_hit) n_hits++;
      else n_misses++;
    end

    // Fills, own index only
    poisons = 0;
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      ev_poison[b]      = '0;
      ev_poison[b].kind = EvPoisoned;
      if (fill_i[b].valid) begin
        int f = fill_i[b].line;
        if ((m_state[f] == StPending || m_state[f] == StDrop) && m_infl[f] == fill_i[b].inflight) begin
          n_fills++;
          if (m_state[f] == StPending && !fill_i[b].poison && !maint_i.inv_all) begin
            m_state[f] = StValid;
            m_data[f]  = fill_i[b].data;
          end else begin
            if (m_state[f] == StPending && fill_i[b].poison) begin
              ev_poison[b] = make_event(f, EvPoisoned);
              poisons++;
              n_poison++;
            end
            m_state[f] = StInvalid;
          end
        end
      end
    end

    // invalidate all
    if (maint_i.inv_all) begin
      for (int unsigned i = 0; i < Lines; i++) begin
        if (m_state[i] == StValid) m_state[i] = StInvalid;
        if (m_state[i] == StPending) m_state[i] = StDrop;
        m_linked[i] = 1'b0;
      end
    end

    // allocations
    evictions = 0;
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      ev_evict[b]      = '0;
      ev_evict[b].kind = EvEvicted;
      if (victim[b] >= 0) begin
        int v = victim[b];
        if (m_state[v] == StValid) begin
          ev_evict[b] = make_event(v, EvEvicted);
          evictions++;
          n_evictions++;
        end
        m_state[v]  = maint_i.inv_all ? StDrop : StPending;
        m_addr[v]   = alloc_i[b].addr;
        m_infl[v]   = alloc_i[b].inflight;
        m_stream[v] = alloc_i[b].stream;
        m_gen[v]    = alloc_i[b].gen;
        m_linked[v] = !maint_i.inv_all;
        for (int unsigned k = 0; k < StreamAllocLanes; k++) begin
          if (realloc_i[k].valid && realloc_i[k].stream == alloc_i[b].stream) m_linked[v] = 1'b0;
        end
        if (own_kill(alloc_i[b].stream)) m_linked[v] = 1'b0;
        foreach (m_order[b][n]) begin
          if (m_order[b][n] == v) begin
            m_order[b].delete(n);
            break;
          end
        end
        m_order[b].push_back(v);
      end
    end

    // expected registered outputs
    x_event[0] = ev_lookup;
    x_event[1] = ev_snoop;
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      x_event[2+b] = ev_evict[b];
      x_event[4+b] = ev_poison[b];
      x_free[b]    = non_pending(b);
    end
    x_evicted      = evictions;
    x_poisoned     = poisons;
    x_ack          = m_any_snoop;
    x_valid        = 1'b1;

    // Handshakes reach match next cycle
    m_lookup_valid = lookup_i.valid && port_ready_i;
    m_lookup_addr  = lookup_i.addr;
    m_lookup_asid  = lookup_i.asid;
    m_lookup_vmid  = lookup_i.vmid;
    m_snoop_valid  = snoop_i.valid && port_ready_i && snoop_i.core_mask[CoreId];
    m_snoop_addr   = snoop_i.addr;
    m_any_snoop    = snoop_i.valid && port_ready_i;
  endtask

  // ==========================================================================
  // Registered output checks
  // ==========================================================================

  int unsigned     directed_answer[longint unsigned];
  longint unsigned now = 0;

  task automatic check_registered();
    if (!x_valid) return;
    if (lookup_rsp_o.valid !== x_answer_valid) fail("lookup_rsp_o.valid");
    if (x_answer_valid) begin
      if (lookup_rsp_o.hit !== x_answer_hit) begin
        fail($sformatf("lookup_rsp_o.hit %0b expected %0b", lookup_rsp_o.hit, x_answer_hit));
      end
      if (x_answer_hit) begin
        if (lookup_rsp_o.data !== x_answer_data) fail("hit data differs from the model");
        if (lookup_rsp_o.data !== current_value(x_answer_addr)) begin
          fail($sformatf("hit on %h returns a stale value", x_answer_addr));
        end
      end
    end
    if (directed_answer.exists(now)) begin
      if (!lookup_rsp_o.valid || lookup_rsp_o.hit !== directed_answer[now][0]) begin
        fail($sformatf(
             "directed: answer hit %0b expected %0b", lookup_rsp_o.hit, directed_answer[now][0]));
      end
      directed_answer.delete(now);
    end
    if (snoop_ack_o !== x_ack) fail("snoop_ack_o");
    for (int unsigned l = 0; l < PbufEventLanes; l++) begin
      if (event_o[l].valid !== x_event[l].valid) begin
        fail($sformatf(
             "event lane %0d valid %0b expected %0b", l, event_o[l].valid, x_event[l].valid));
      end
      if (x_event[l].valid) begin
        n_events++;
        if (event_o[l].kind !== x_event[l].kind || event_o[l].stream !== x_event[l].stream ||
            event_o[l].gen !== x_event[l].gen) begin
          fail($sformatf(
               "event lane %0d is %s/%0d/%0d expected %s/%0d/%0d",
               l,
               event_o[l].kind.name(),
               event_o[l].stream,
               event_o[l].gen,
               x_event[l].kind.name(),
               x_event[l].stream,
               x_event[l].gen
               ));
        end
      end
    end
    if (cnt_o.used !== 2'(x_used) || cnt_o.late !== 2'(x_late) || cnt_o.snooped !== 2'(x_snooped) ||
        cnt_o.evicted !== 2'(x_evicted) || cnt_o.poisoned !== 2'(x_poisoned)) begin
      fail($sformatf("counters %p", cnt_o));
    end
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      if (free_o[b] !== pbuf_idx_t'(x_free[b]))
        fail($sformatf("free_o[%0d] %0d expected %0d", b, free_o[b], x_free[b]));
    end
  endtask

  // ==========================================================================
  // Cycle
  // ==========================================================================

  int unsigned serve_min = 1, serve_max = 8, respond_min = 1, respond_max = 8;
  int unsigned store_delay_max = 3;

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  task automatic clear_inputs();
    lookup_i  = '0;
    snoop_i   = '0;
    alloc_i   = '0;
    realloc_i = '0;
    kill_i    = '0;
    maint_i   = '0;
    for (int unsigned k = 0; k < PbufProbes; k++) probe_addr_i[k] = pool[$urandom%pool_size];
  endtask

  // Acknowledged stores applied
  task automatic home_stores();
    foreach (owning[addr]) begin
      if (owning[addr] && now >= own_ack[addr]) begin
        version[addr] = (version.exists(addr) ? version[addr] : 0) + 1;
        owning[addr]  = 1'b0;
      end
    end
  endtask

  // One clock cycle runs in this process only, so that its code exists once.
  bit tick_go = 1'b0;
  bit trace = 1'b0;

  task automatic tick();
    tick_go = 1'b1;
    wait (!tick_go);
  endtask

  initial begin : cycle_engine
    forever begin
      wait (tick_go);
      cycle_body();
      tick_go = 1'b0;
    end
  end

  task automatic cycle_body();
    for (int unsigned b = 0; b < NumLlcPorts; b++) fill_i[b] = fill_next[b];
    #1;
    if (trace) begin
      $display("[%0d] lk %0b %h sn %0b %h al %0b/%0b fill %0b/%0b rsp %0b/%0b", now, lookup_i.valid,
               lookup_i.addr, snoop_i.valid, snoop_i.addr, alloc_i[0].valid, alloc_i[1].valid,
               fill_i[0].valid, fill_i[1].valid, lookup_rsp_o.valid, lookup_rsp_o.hit);
    end
    model_step();

    // new in-flight entries
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      if (alloc_i[b].valid) begin
        int unsigned id = alloc_i[b].inflight;
        if (flight[id].busy) fail("test error: in-flight index reused");
        flight[id].busy   = 1'b1;
        flight[id].served = 1'b0;
        flight[id].addr   = alloc_i[b].addr;
        flight[id].bank   = b;
        flight[id].line   = alloc_line_o[b];
        if (flight[id].serve_at == 0) flight[id].serve_at = now + pick(serve_min, serve_max);
      end
    end

    // Reads outside ownership transactions
    for (int unsigned id = 0; id < Ids; id++) begin
      if (flight[id].busy && !flight[id].served && now >= flight[id].serve_at && !(owning.exists(
              flight[id].addr
          ) && owning[flight[id].addr])) begin
        flight[id].served = 1'b1;
        flight[id].data   = current_value(flight[id].addr);
        if (flight[id].respond_at == 0 || flight[id].respond_at <= now) begin
          flight[id].respond_at = now + pick(respond_min, respond_max);
        end
      end
    end

    // LLC responses into fill
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      int best = -1;
      fill_next[b] = '0;
      for (int unsigned id = 0; id < Ids; id++) begin
        if (flight[id].busy && flight[id].served && flight[id].bank == b &&
            flight[id].respond_at <= now) begin
          if (best < 0 || flight[id].respond_at < flight[best].respond_at) best = id;
        end
      end
      if (best >= 0) begin
        fill_next[b].valid      = 1'b1;
        fill_next[b].line       = flight[best].line;
        fill_next[b].inflight   = inflight_idx_t'(best);
        fill_next[b].poison     = flight[best].poison;
        fill_next[b].data       = flight[best].poison ? '0 : flight[best].data;
        flight[best].busy       = 1'b0;
        flight[best].serve_at   = 0;
        flight[best].respond_at = 0;
        flight[best].poison     = 1'b0;
      end
    end

    @(posedge clk_i);
    #1;
    now++;
    check_registered();
    home_stores();
    clear_inputs();
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  int unsigned next_id = 0;

  function automatic int unsigned free_id();
    for (int unsigned n = 0; n < Ids; n++) begin
      int unsigned id = (next_id + n) % Ids;
      if (!flight[id].busy) begin
        next_id = id + 1;
        return id;
      end
    end
    return Ids;
  endfunction

  function automatic bit in_flight(line_addr_t addr);
    for (int unsigned id = 0; id < Ids; id++) begin
      if (flight[id].busy && flight[id].addr == addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Prefetch request. A respond_cycle of 0 lets the home node choose.
  task automatic request(int unsigned bank, line_addr_t addr, bit poison = 0,
                         longint unsigned respond_cycle = 0, int unsigned stream = 0,
                         int unsigned id = Ids);
    if (id == Ids) id = free_id();
    alloc_i[bank].valid    = 1'b1;
    alloc_i[bank].addr     = addr;
    alloc_i[bank].inflight = inflight_idx_t'(id);
    alloc_i[bank].stream   = stream_id_t'(stream);
    alloc_i[bank].gen      = gen_t'(stream % 4);
    flight[id].poison      = poison;
    flight[id].serve_at    = now;
    flight[id].respond_at  = respond_cycle;
  endtask

  task automatic lookup(line_addr_t addr, int expect_hit = -1);
    lookup_i.valid = 1'b1;
    lookup_i.addr  = addr;
    lookup_i.asid  = asid_t'(addr[15:0] ^ 16'h5a5a);
    lookup_i.vmid  = vmid_t'(addr[31:16]);
    if (expect_hit >= 0) directed_answer[now+2] = expect_hit;
  endtask

  // Ownership request and store
  task automatic snoop_store(line_addr_t addr, bit mask_self = 1'b1);
    snoop_i.valid     = 1'b1;
    snoop_i.addr      = addr;
    snoop_i.core_mask = core_mask_t'($urandom) & ~(core_mask_t'(1) << CoreId);
    if (mask_self) begin
      snoop_i.core_mask[CoreId] = 1'b1;
      owning[addr]              = 1'b1;
      own_ack[addr]             = now + 2 + pick(0, store_delay_max);
    end
  endtask

  // Line made valid
  function automatic bit own_kill(int unsigned stream);
    return stream >= OwnBase && stream < OwnBase + OwnStreams && kill_i[stream];
  endfunction

  task automatic make_valid(int unsigned bank, line_addr_t addr, int unsigned stream = 0);
    request(bank, addr, 0, now + 2, stream);
    run(4);
    if (find_line(addr) < 0 || m_state[find_line(addr)] != StValid)
      fail("directed: line did not fill");
  endtask

  function automatic line_addr_t addr_of(int unsigned n);
    return line_addr_t'(40'h00_1234_5000) + line_addr_t'(n * 37);
  endfunction

  task automatic expect_state(line_addr_t addr, ref_state_e state);
    int         line = find_line(addr);
    ref_state_e seen = (line < 0) ? StInvalid : m_state[line];
    if (seen != state)
      fail($sformatf("directed: %h is %s expected %s", addr, seen.name(), state.name()));
  endtask

  // ==========================================================================
  // Directed tests
  // ==========================================================================

  // Fill at T, snoop at T + offset
  task automatic test_snoop_fill(int offset);
    line_addr_t      a = addr_of(1);
    longint unsigned start = now;
    longint unsigned arrive = start + 6;
    longint          target = longint'(arrive) + longint'(offset);
    request(0, a, 0, arrive, 3);
    while (now < arrive + 6) begin
      if (longint'(now) == target) snoop_store(a);

      // Match after snoop
      if (longint'(now) == target + 1) lookup(a, 0);
      tick();
    end
    run(4);
    lookup(a, 0);
    run(4);
    expect_state(a, StInvalid);
    if (n_snoop_kills != 1) fail("directed: snoop did not take the line");
  endtask

  task automatic test_snoop_lookup_same_cycle();
    line_addr_t a = addr_of(2);
    line_addr_t b = addr_of(3);
    make_valid(0, a, 1);
    make_valid(1, b, 2);

    // same cycle: the snoop wins
    snoop_store(a);
    lookup(a, 0);
    tick();
    run(4);

    // Earlier lookup still hits
    lookup(b, 1);
    tick();
    snoop_store(b);
    run(5);
    expect_state(a, StInvalid);
    expect_state(b, StInvalid);
  endtask

  task automatic test_poison();
    line_addr_t a = addr_of(4);
    line_addr_t b = addr_of(5);
    request(0, a, 1, now + 3, 5);
    request(1, b, 1, now + 6, 6);
    run(3);

    // The lookup makes b late, so its poison raises nothing.
    lookup(b, 0);
    run(8);
    lookup(a, 0);
    run(3);
    expect_state(a, StInvalid);
    expect_state(b, StInvalid);
    if (n_poison != 1) fail("directed: expected one poisoned event");
  endtask

  task automatic test_late();
    line_addr_t a = addr_of(6);
    request(1, a, 0, now + 8, 7);
    run(3);
    lookup(a, 0);
    tick();
    tick();

    // Second lookup, no event
    lookup(a, 0);
    run(12);
    lookup(a, 0);
    run(3);
    expect_state(a, StInvalid);
  endtask

  // Bank 0 filled in order
  task automatic fill_bank(int unsigned bank, int unsigned n0);
    for (int unsigned k = 0; k < BankLines; k++) begin
      make_valid(bank, addr_of(n0 + k), k % 4);
    end
  endtask

  task automatic test_replace();
    fill_bank(0, 10);

    // oldest valid goes first
    request(0, addr_of(30));
    tick();
    expect_state(addr_of(10), StInvalid);

    // Oldest hit, next evicted
    lookup(addr_of(11), 1);
    tick();
    request(0, addr_of(31));
    tick();
    expect_state(addr_of(11), StInvalid);
    expect_state(addr_of(12), StInvalid);
    expect_state(addr_of(31), StPending);

    // Freed line taken next
    request(0, addr_of(33));
    tick();
    expect_state(addr_of(33), StPending);

    // the same with a snoop
    snoop_store(addr_of(13));
    tick();
    request(0, addr_of(32));
    tick();
    expect_state(addr_of(13), StInvalid);
    expect_state(addr_of(14), StInvalid);
    expect_state(addr_of(32), StPending);
    run(12);

    // Only non-pending line taken
    for (int unsigned k = 0; k < BankLines - 1; k++) begin
      request(0, addr_of(40 + k), 0, now + 40);
      tick();
    end
    if (non_pending(0) != 1) fail("directed: expected one non-pending line");
    begin
      line_addr_t last = '0;
      for (int unsigned i = 0; i < BankLines; i++) begin
        if (m_state[i] == StValid) last = m_addr[i];
      end
      lookup(last, 1);
      tick();
      request(0, addr_of(50), 0, now + 4);
      tick();
      expect_state(last, StInvalid);
      expect_state(addr_of(50), StPending);
    end
    run(50);
    expect_state(addr_of(50), StValid);
  endtask

  // Match at alloc + offset
  task automatic test_r1(bit use_snoop, int offset);
    line_addr_t x = addr_of(60);
    int         x_line;
    int         stale_id;
    fill_bank(0, 60);
    x_line   = find_line(x);
    stale_id = m_infl[x_line];

    // Handshake one cycle earlier
    if (offset == -1) begin
      if (use_snoop) snoop_store(x);
      else lookup(x, 1);
      tick();
      tick();
      request(0, addr_of(90), 0, now + 6);
      tick();
    end else if (offset == 0) begin
      if (use_snoop) snoop_store(x);
      else lookup(x, 1);
      tick();
      request(0, addr_of(90), 0, now + 6);
      tick();
    end else begin
      request(0, addr_of(90), 0, now + 6);
      tick();
      if (use_snoop) snoop_store(x);
      else lookup(x, 0);
      tick();
    end
    if (offset == 0) begin
      if (find_line(addr_of(90)) == x_line)
        fail("directed: matched line taken while others were free");
    end else begin
      if (find_line(addr_of(90)) != x_line) fail("directed: victim is not the oldest line");

      // Stray fill discarded
      fill_next[0].valid    = 1'b1;
      fill_next[0].line     = pbuf_idx_t'(x_line);
      fill_next[0].inflight = inflight_idx_t'(stale_id);
      fill_next[0].poison   = 1'b0;
      fill_next[0].data     = line_value(x, 999);
      tick();
      expect_state(addr_of(90), StPending);
    end
    run(10);
    expect_state(addr_of(90), StValid);
    lookup(x, 0);
    run(3);
    lookup(addr_of(90), 1);
    run(3);
  endtask

  // Own upgrade snoops buffer
  task automatic test_own_upgrade();
    line_addr_t a = addr_of(70);
    make_valid(1, a, 2);
    snoop_store(a);
    run(6);
    lookup(a, 0);
    run(3);
    request(1, a, 0, now + 3, 2);
    run(6);
    lookup(a, 1);
    run(3);
  endtask

  task automatic test_inv_all();
    make_valid(0, addr_of(80), 1);
    make_valid(1, addr_of(81), 2);
    request(0, addr_of(82), 0, now + 6, 3);
    request(1, addr_of(83), 0, now + 3, 3);
    tick();
    maint_i.inv_all = 1'b1;
    request(0, addr_of(84), 0, now + 4, 3);
    tick();
    for (int unsigned n = 80; n <= 84; n++) begin
      lookup(addr_of(n), 0);
      tick();
    end
    run(10);
    for (int unsigned n = 80; n <= 84; n++) expect_state(addr_of(n), StInvalid);
  endtask

  // Reallocated lines evicted first
  task automatic test_replace_unlinked();
    fill_bank(0, 100);
    realloc_i[0].valid  = 1'b1;
    realloc_i[0].stream = stream_id_t'(2);
    realloc_i[1].valid  = 1'b1;
    realloc_i[1].stream = stream_id_t'(3);
    tick();
    request(0, addr_of(130), 0, 0, 5);
    tick();
    expect_state(addr_of(100), StValid);
    expect_state(addr_of(102), StInvalid);
    request(0, addr_of(131), 0, 0, 5);
    tick();
    expect_state(addr_of(103), StInvalid);

    // Oldest unlinked hit, next evicted
    lookup(addr_of(106), 1);
    tick();
    request(0, addr_of(132), 0, 0, 5);
    tick();
    expect_state(addr_of(106), StInvalid);
    expect_state(addr_of(107), StInvalid);
    expect_state(addr_of(100), StValid);

    // A line allocated in its stream's reallocation cycle is unlinked at once.
    request(0, addr_of(133), 0, now + 2, 6);
    realloc_i[1].valid  = 1'b1;
    realloc_i[1].stream = stream_id_t'(6);
    tick();
    run(12);
    expect_state(addr_of(133), StValid);
    request(0, addr_of(134), 0, 0, 5);
    tick();
    expect_state(addr_of(133), StInvalid);
    expect_state(addr_of(100), StValid);
    run(12);
  endtask

  // Lines of a killed stream are evicted first, oldest first. A kill counts for
  // victim choices from the next cycle, and a line allocated in its stream's
  // kill cycle is stale at once.
  task automatic test_kill_unlinked();
    for (int unsigned k = 0; k < BankLines; k++) begin
      make_valid(0, addr_of(140 + k), OwnBase + k % OwnStreams);
    end
    kill_i[OwnBase+2] = 1'b1;
    request(0, addr_of(170), 0, 0, OwnBase);
    tick();
    expect_state(addr_of(140), StInvalid);
    expect_state(addr_of(142), StValid);
    request(0, addr_of(171), 0, 0, OwnBase);
    tick();
    expect_state(addr_of(142), StInvalid);
    request(0, addr_of(172), 0, 0, OwnBase);
    tick();
    expect_state(addr_of(142 + OwnStreams), StInvalid);
    expect_state(addr_of(141), StValid);

    // Other core's stream number
    kill_i[(OwnBase+OwnStreams+1)%Cfg.NumStreams] = 1'b1;
    tick();
    request(0, addr_of(173), 0, 0, OwnBase);
    tick();
    expect_state(addr_of(141), StInvalid);

    // The kill of the allocation cycle does not steer its own victim choice.
    request(0, addr_of(174), 0, now + 2, OwnBase + 3);
    kill_i[OwnBase+3] = 1'b1;
    tick();
    expect_state(addr_of(143), StInvalid);
    expect_state(addr_of(147), StValid);
    run(12);
    expect_state(addr_of(174), StValid);
    request(0, addr_of(175), 0, 0, OwnBase);
    tick();
    expect_state(addr_of(147), StInvalid);
    request(0, addr_of(176), 0, 0, OwnBase);
    tick();
    expect_state(addr_of(174), StInvalid);
    expect_state(addr_of(144), StValid);
    run(12);
  endtask

  task automatic test_realloc();
    make_valid(0, addr_of(85), 9);
    make_valid(1, addr_of(86), 9);
    realloc_i[1].valid  = 1'b1;
    realloc_i[1].stream = stream_id_t'(9);
    tick();
    lookup(addr_of(85), 1);
    snoop_store(addr_of(86));
    run(4);
  endtask

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  line_addr_t foreign[8];

  task automatic random_cycle(int unsigned lookup_pct, int unsigned snoop_pct,
                              int unsigned alloc_pct, int unsigned poison_pct);
    line_addr_t taken[NumLlcPorts];
    port_ready_i = ($urandom % 100) >= 3;
    if (($urandom % 100) < lookup_pct) begin
      int line = $urandom % Lines;
      if (($urandom % 2) == 0 && m_state[line] != StInvalid) lookup(m_addr[line]);
      else lookup(pool[$urandom%pool_size]);
    end
    if (($urandom % 100) < snoop_pct) begin
      line_addr_t a = pool[$urandom%pool_size];
      if (($urandom % 8) == 0) begin
        snoop_store(foreign[$urandom%8], 1'b0);
      end else if (!(owning.exists(a) && owning[a])) begin
        if (port_ready_i) snoop_store(a);
        else begin
          snoop_i.valid     = 1'b1;
          snoop_i.addr      = a;
          snoop_i.core_mask = '1;
        end
      end
    end
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      taken[b] = '1;
      if (($urandom % 100) < alloc_pct && non_pending(b) > 0) begin
        line_addr_t a = pool[$urandom%pool_size];
        if (find_line(a) < 0 && !in_flight(a) && (b == 0 || taken[0] != a)) begin
          int unsigned id = free_id();
          if (id < Ids) begin
            alloc_i[b].valid      = 1'b1;
            alloc_i[b].addr       = a;
            alloc_i[b].inflight   = inflight_idx_t'(id);
            alloc_i[b].stream     = stream_id_t'($urandom % 8);
            alloc_i[b].gen        = gen_t'($urandom);
            flight[id].poison     = ($urandom % 100) < poison_pct;
            flight[id].serve_at   = 0;
            flight[id].respond_at = 0;
            taken[b]              = a;
          end
        end
      end
    end
    if (($urandom % 100) < 2) begin
      int unsigned lane = $urandom % StreamAllocLanes;
      realloc_i[lane].valid  = 1'b1;
      realloc_i[lane].stream = stream_id_t'($urandom % 8);
    end
    if (($urandom % 100) < 2) kill_i[$urandom%(2*OwnStreams)] = 1'b1;
    if (($urandom % 1000) < 3) maint_i.inv_all = 1'b1;
    tick();
  endtask

  task automatic test_random(int unsigned cycles);
    for (int unsigned k = 0; k < 8; k++)
      foreign[k] = line_addr_t'(40'h99_0000_0000) + line_addr_t'(k);
    for (int unsigned c = 0; c < cycles; c++) begin
      random_cycle(40, 10, 35, 5);
    end
    port_ready_i = 1'b1;
    run(40);
  endtask

  // Reset in mid-traffic
  task automatic test_reset(int unsigned cycles);
    test_random(cycles);
    for (int unsigned k = 0; k < 20; k++) random_cycle(40, 10, 35, 5);
    rst_ni       = 1'b0;
    port_ready_i = 1'b0;
    @(posedge clk_i);
    #1;
    model_reset();
    owning.delete();
    repeat (3) @(posedge clk_i);
    #1;
    rst_ni = 1'b1;

    // Port not ready after reset
    lookup(addr_of(1));
    snoop_i.valid     = 1'b1;
    snoop_i.addr      = addr_of(1);
    snoop_i.core_mask = '1;
    tick();
    port_ready_i = 1'b1;
    lookup(addr_of(1), 0);
    tick();
    make_valid(0, addr_of(1));
    lookup(addr_of(1), 1);
    run(3);
    test_random(cycles);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string       name;
    int unsigned seed = 1;
    int          offset = 0;
    int unsigned cycles = 20000;
    if (!$value$plusargs("CASE=%s", name) && !$value$plusargs("TEST=%s", name)) name = "basic";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("OFFSET=%d", offset));
    void'($value$plusargs("CYCLES=%d", cycles));
    void'($value$plusargs("POOL=%d", pool_size));
    trace = $test$plusargs("TRACE");
    void'($urandom(seed));
    if (pool_size > PoolMax) pool_size = PoolMax;
    for (int unsigned k = 0; k < PoolMax; k++) pool[k] = addr_of(200 + k);
    watchdog_limit = cycles * 2 + 20000;

    port_ready_i   = 1'b0;
    fill_i         = '0;
    clear_inputs();
    model_reset();
    repeat (3) @(posedge clk_i);
    #1;
    rst_ni = 1'b1;
    tick();
    port_ready_i = 1'b1;
    run(2);

    case (name)
      "basic": begin
        make_valid(0, addr_of(0));
        lookup(addr_of(0), 1);
        tick();
        lookup(addr_of(0), 0);
        run(4);
      end
      "snoop_fill":        test_snoop_fill(offset);
      "snoop_lookup_same": test_snoop_lookup_same_cycle();
      "poison":            test_poison();
      "late":              test_late();
      "replace":           test_replace();
      "replace_unlinked":  test_replace_unlinked();
      "kill_unlinked":     test_kill_unlinked();
      "r1_lookup":         test_r1(1'b0, offset);
      "r1_snoop":          test_r1(1'b1, offset);
      "own_upgrade":       test_own_upgrade();
      "inv_all":           test_inv_all();
      "realloc":           test_realloc();
      "random":            test_random(cycles);
      "reset":             test_reset(cycles);
      default:             fail($sformatf("unknown test %s", name));
    endcase

    run(4);
    if (directed_answer.size() != 0) fail("directed answers left unchecked");
    $display("hits %0d misses %0d events %0d evictions %0d poisoned %0d snoop kills %0d fills %0d",
             n_hits, n_misses, n_events, n_evictions, n_poison, n_snoop_kills, n_fills);
    $display("TEST PASSED");
    clock_run = 1'b0;
  end

endmodule
