// ============================================================================
// tb_top_stray.svh : Index hit against a drain, same-cycle stray responses
// ============================================================================

// ==========================================================================
// Index hit against the start of a drain
// ==========================================================================

// First-successor bound of an index hit, counted from the lookup handshake
localparam int HitDrainBound = 6;

// Watched lookup, its first successor and the drain command
int              hit_drain_core = -1;
line_addr_t      hit_drain_line;
line_addr_t      hit_drain_successor;
longint unsigned hit_drain_lookup_at;
longint unsigned hit_drain_command_at;
longint unsigned hit_drain_write_at;
longint unsigned hit_drain_request_at;
int unsigned     hit_drain_requests;

always @(posedge clk) begin
  if (rst_ni === 1'b1) begin
    if (apb_req.psel && apb_req.penable && apb_req.pwrite && apb_rsp.pready === 1'b1) begin
      hit_drain_write_at = cycle;
      if (apb_req.paddr == RegMaintCmd && apb_req.pwdata[2:0] == 3'(OpDrain))
        hit_drain_command_at = cycle;
    end
    if (hit_drain_core >= 0) begin
      if (lookup_req[hit_drain_core].valid && lookup_ready[hit_drain_core] &&
          lookup_req[hit_drain_core].addr == hit_drain_line && hit_drain_lookup_at == 0)
        hit_drain_lookup_at = cycle;
      for (int p = 0; p < NumLlcPorts; p++) begin
        if (llc_req[p].valid === 1'b1 && int'(llc_req[p].core) == hit_drain_core &&
            llc_req[p].addr == hit_drain_successor) begin
          hit_drain_requests++;
          if (hit_drain_request_at == 0) hit_drain_request_at = cycle;
        end
      end
    end
  end
end

function automatic void hit_drain_clear(int core, line_addr_t line, line_addr_t successor);
  hit_drain_core       = core;
  hit_drain_line       = line;
  hit_drain_successor  = successor;
  hit_drain_lookup_at  = 0;
  hit_drain_command_at = 0;
  hit_drain_request_at = 0;
  hit_drain_requests   = 0;
endfunction

// Cycles from a falling edge to the completion of an APB write started there, and to the
// handshake of a lookup pushed there, both counted from the rising edge before it
task automatic hit_drain_calibrate(output int unsigned apb_delay, output int unsigned push_delay);
  longint unsigned start;
  line_addr_t      line = mix_line(8, $urandom, 0);
  int unsigned     waited = 0;
  @(posedge clk);
  start = cycle;
  @(negedge clk);
  reg_write(RegMaintArg, 32'h0);
  // The monitor takes the completion in the same time step, so it is read after the edge
  @(negedge clk);
  apb_delay = int'(hit_drain_write_at - start);
  wait_idle(2000);
  hit_drain_clear(1, line, line);
  @(posedge clk);
  start = cycle;
  @(negedge clk);
  push_op(1, OpLookup, line, 16'h30, 16'h30, 1'b0, 0);
  while (hit_drain_lookup_at == 0 && waited < 100) begin
    @(posedge clk);
    waited++;
  end
  push_delay     = int'(hit_drain_lookup_at - start);
  hit_drain_core = -1;
  wait_idle(2000);
  tb_info($sformatf(
          "APB write completes %0d cycles after its start, a lookup handshakes after %0d",
          apb_delay,
          push_delay
          ));
endtask

// One trial: core 0 records a fresh chain, core 1 looks up its head in cycle T and the drain of
// core 0 completes in cycle T+k. The hit is started, with the first successor valid by cycle
// T+6, or refused, with no request of that line. Exactly one of them, and one index hit.
task automatic hit_drain_trial(input int k, input int unsigned apb_delay,
                               input int unsigned push_delay, output bit started_out,
                               output bit refused_out);
  line_addr_t         chain         [$];
  logic        [31:0] at_start      [4];
  logic        [31:0] at_end        [4];
  logic        [15:0] counter       [4] = '{CntTriggers, CntIndexHits, CntStarted, CntRefused};
  int                 offset;
  int unsigned        apb_wait;
  int unsigned        push_wait;
  int                 seen_k;
  int                 latency;
  asid_t              asid = 16'h31;
  vmid_t              vmid = 16'h31;
  started_out = 1'b0;
  refused_out = 1'b0;

  new_chain(chain, 30);
  record_chain(0, chain, asid, vmid);
  for (int i = 0; i < 4; i++) core_counter(1, counter[i], at_start[i]);
  hit_drain_clear(1, chain[0], chain[1]);

  // Offsets of the two starts from one rising edge
  offset    = k - int'(apb_delay) + int'(push_delay);
  apb_wait  = offset > 0 ? offset : 0;
  push_wait = offset < 0 ? -offset : 0;
  @(posedge clk);
  fork
    begin
      repeat (apb_wait) @(posedge clk);
      @(negedge clk);
      reg_write(RegMaintCmd, 32'(OpDrain) | (32'd0 << 8));
    end
    begin
      repeat (push_wait) @(posedge clk);
      @(negedge clk);
      push_op(1, OpLookup, chain[0], asid, vmid, 1'b0, 0);
    end
  join
  wait_maint_done(40_000);
  drain_status_expect(0, 1'b1, "after its drain");
  wait_core_idle(1, 2000);
  wait_cycles(100);
  for (int i = 0; i < 4; i++) core_counter(1, counter[i], at_end[i]);
  hit_drain_core = -1;

  // Release for the next trial
  reg_write(core_reg(0, CoreCtrl), 32'h1 | (32'h1 << 4) | (32'h1 << 8));

  seen_k  = int'(hit_drain_command_at) - int'(hit_drain_lookup_at);
  latency = int'(hit_drain_request_at) - int'(hit_drain_lookup_at);
  tb_info($sformatf(
          "k %0d: lookup in %0d, drain write done in %0d, TRIGGERS +%0d INDEX_HITS +%0d STARTED +%0d REFUSED +%0d, %0d requests of the successor%s",
          k,
          hit_drain_lookup_at,
          hit_drain_command_at,
          at_end[0] - at_start[0],
          at_end[1] - at_start[1],
          at_end[2] - at_start[2],
          at_end[3] - at_start[3],
          hit_drain_requests,
          hit_drain_request_at != 0 ? $sformatf(
              ", first in cycle T+%0d", latency
          ) : ""
          ));
  if (hit_drain_lookup_at == 0 || hit_drain_command_at == 0 || seen_k != k) begin
    tb_error($sformatf(
             "k %0d: stimulus missed, lookup in %0d and drain write in %0d",
             k,
             hit_drain_lookup_at,
             hit_drain_command_at
             ));
    return;
  end
  if (at_end[1] - at_start[1] != 1) begin
    tb_error($sformatf(
             "k %0d: case not reached, INDEX_HITS of core 1 rose by %0d", k, at_end[1] - at_start[1]
             ));
    return;
  end

  started_out = at_end[2] - at_start[2] == 1;
  refused_out = at_end[3] - at_start[3] == 1;
  if (at_end[2] - at_start[2] + at_end[3] - at_start[3] != 1)
    tb_error($sformatf(
             "k %0d: index hit of core 1 neither started nor refused exactly once (STARTED +%0d, REFUSED +%0d)",
             k,
             at_end[2] - at_start[2],
             at_end[3] - at_start[3]
             ));
  else if (started_out && (hit_drain_request_at == 0 || latency > HitDrainBound))
    tb_error($sformatf(
             "k %0d: started stream without an LLC request of the first successor %h by cycle T+%0d",
             k,
             chain[1],
             HitDrainBound
             ));
  else if (refused_out && hit_drain_requests != 0)
    tb_error($sformatf(
             "k %0d: refused hit, but the first successor %h was requested in cycle T+%0d",
             k,
             chain[1],
             latency
             ));
endtask

localparam int HitDrainFirst = -2;
localparam int HitDrainLast = 8;

task automatic test_drain_hit_race();
  int unsigned apb_delay;
  int unsigned push_delay;
  bit          started;
  bit          refused;
  int unsigned started_count = 0;
  int unsigned refused_count = 0;
  init_block(2'd1, 10, 0, 8, 4);
  hit_drain_calibrate(apb_delay, push_delay);
  for (int k = HitDrainFirst; k <= HitDrainLast; k++) begin
    hit_drain_trial(k, apb_delay, push_delay, started, refused);
    if (started) started_count++;
    if (refused) refused_count++;
  end
  tb_info($sformatf(
          "drain and index hit: %0d trials, %0d started, %0d refused",
          HitDrainLast - HitDrainFirst + 1,
          started_count,
          refused_count
          ));
  wait_idle(10_000);
  check_history_rings();
endtask

// ==========================================================================
// Stray LLC responses in the cycle of a request
// ==========================================================================

// Requests by id from the cycle after the request until a response on the request's port, and
// the lines they hold. Any other response is stray.
typedef struct {
  line_addr_t      addr;
  int unsigned     core;
  int unsigned     port;
  longint unsigned at;
} stray_flight_t;

typedef struct {
  inflight_idx_t   id;
  int unsigned     core;
  line_addr_t      addr;
  int unsigned     request_port;
  int unsigned     response_port;
  longint unsigned at;
} stray_sent_t;

bit              stray_watch;
stray_flight_t   stray_flights     [inflight_idx_t];
int unsigned     stray_line_flights[   line_addr_t];
bit              stray_waiting     [inflight_idx_t];
bit              stray_key_since   [         key_t];
line_addr_t      stray_lookup_lines[      MaxCores] [$];
longint unsigned stray_by_rule;
longint unsigned stray_answered;
longint unsigned stray_lookups;
longint unsigned stray_hits;

always @(posedge clk) begin
  if (rst_ni === 1'b1 && stray_watch) begin
    // Responses end the flights of earlier cycles before this cycle's requests are added
    for (int p = 0; p < NumLlcPorts; p++) begin
      if (llc_rsp[p].valid === 1'b1) begin
        inflight_idx_t id;
        id = llc_rsp[p].id;
        if (stray_flights.exists(id) && stray_flights[id].port == p) begin
          line_addr_t line;
          line = stray_flights[id].addr;
          if (stray_waiting.exists(id)) begin
            stray_answered++;
            stray_waiting.delete(id);
          end
          stray_flights.delete(id);
          stray_line_flights[line]--;
          if (stray_line_flights[line] == 0) stray_line_flights.delete(line);
        end else begin
          stray_by_rule++;
        end
      end
    end

    for (int p = 0; p < NumLlcPorts; p++) begin
      if (llc_req[p].valid === 1'b1) begin
        inflight_idx_t id;
        stray_flight_t fl;
        id = llc_req[p].id;
        if (stray_flights.exists(id))
          tb_error($sformatf(
                   "id %0d requested on port %0d for core %0d line %h while outstanding since cycle %0d for core %0d line %h",
                   id,
                   p,
                   llc_req[p].core,
                   llc_req[p].addr,
                   stray_flights[id].at,
                   stray_flights[id].core,
                   stray_flights[id].addr
                   ));
        if (stray_line_flights.exists(llc_req[p].addr))
          tb_error($sformatf(
                   "core %0d request of line %h while another request of the line is outstanding",
                   llc_req[p].core,
                   llc_req[p].addr
                   ));
        fl.addr           = llc_req[p].addr;
        fl.core           = int'(llc_req[p].core);
        fl.port           = p;
        fl.at             = cycle;
        stray_flights[id] = fl;
        if (!stray_line_flights.exists(fl.addr)) stray_line_flights[fl.addr] = 0;
        stray_line_flights[fl.addr]++;
      end
    end

    // Later lookups of the lines a stray named, and their hits
    for (int c = 0; c < NumCores; c++) begin
      if (lookup_rsp[c].valid === 1'b1 && stray_lookup_lines[c].size() != 0) begin
        line_addr_t line;
        line = stray_lookup_lines[c].pop_front();
        if (lookup_rsp[c].hit === 1'b1 && stray_key_since.exists(make_key(c, line))) stray_hits++;
      end
      if (lookup_req[c].valid && lookup_ready[c]) begin
        stray_lookup_lines[c].push_back(lookup_req[c].addr);
        if (stray_key_since.exists(make_key(c, lookup_req[c].addr))) stray_lookups++;
      end
    end
  end
end

// Arms the model for the next request and waits for the stray to go out
task automatic stray_inject(input bit other_port, output stray_sent_t sent, output bit done);
  longint unsigned count_before = u_llc.stray_sent;
  int unsigned     waited = 0;
  bit              matched;
  u_llc.stray_cross = other_port;
  u_llc.stray_armed = 1'b1;
  while (u_llc.stray_sent == count_before && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  done = u_llc.stray_sent != count_before;
  if (!done) begin
    u_llc.stray_armed = 1'b0;
    return;
  end
  sent.id            = u_llc.stray_id;
  sent.core          = int'(u_llc.stray_core);
  sent.addr          = u_llc.stray_addr;
  sent.request_port  = u_llc.stray_req_port;
  sent.response_port = u_llc.stray_rsp_port;
  sent.at            = cycle;

  // The request must still stand at the edge that takes the stray
  @(negedge clk);
  matched = stray_flights.exists(sent.id);
  if (matched)
    matched = stray_flights[sent.id].at == sent.at && stray_flights[sent.id].addr == sent.addr &&
        stray_flights[sent.id].port == sent.request_port;
  if (!matched)
    tb_error($sformatf(
             "stray id %0d of cycle %0d does not match a request of that cycle", sent.id, sent.at));
endtask

localparam int unsigned StrayChainLength = 150;
localparam int unsigned StrayFollowers = 3;

// Followers replay a chain of core 0, 40 cycles apart, so their streams run and one core's
// request of a line meets another core's candidate for it. A stray is sent with the id of a
// request in that request's cycle, on its port or on the other one, and the real response
// follows at the model's latency.
task automatic test_stray_same_cycle();
  line_addr_t         chain           [$];
  stray_sent_t        sent_list       [$];
  stray_sent_t        sent;
  bit                 done;
  int unsigned        variant = 0;
  int unsigned        strays = 20;
  int unsigned        cross_count = 0;
  logic        [31:0] counter_before;
  logic        [31:0] counter_after;
  counters_t          snap;
  asid_t              asid = 16'h41;
  vmid_t              vmid = 16'h41;
  if ($value$plusargs("stray_variant=%d", variant));
  if ($value$plusargs("strays=%d", strays));
  init_block(2'd1, 10, 0, 8, 4);
  stray_flights.delete();
  stray_line_flights.delete();
  stray_waiting.delete();
  stray_key_since.delete();
  for (int c = 0; c < MaxCores; c++) stray_lookup_lines[c].delete();
  stray_by_rule  = 0;
  stray_answered = 0;
  stray_lookups  = 0;
  stray_hits     = 0;
  stray_watch    = 1'b1;

  new_chain(chain, StrayChainLength);
  record_chain(0, chain, asid, vmid);
  reg_read(RegStrayOrError, counter_before);

  for (int f = 1; f <= StrayFollowers; f++) begin
    if (f > 1) push_op(f, OpIdle, '0, asid, vmid, 1'b0, 40 * (f - 1));
    foreach (chain[i]) push_op(f, OpLookup, chain[i], asid, vmid, 1'b1, 10);
  end

  // Strays until the target count or the end of the replay
  wait_cycles(200);
  while (sent_list.size() < strays && !cores_idle(
      NumCores
  )) begin
    bit other_port;
    wait_cycles(rand_range(20, 120));
    other_port = (variant == 2) || (variant == 0 && sent_list.size() % 2 == 1);
    stray_inject(other_port, sent, done);
    if (!done) break;
    sent_list.push_back(sent);
    stray_waiting[sent.id]                          = 1'b1;
    stray_key_since[make_key(sent.core, sent.addr)] = 1'b1;
    if (other_port) cross_count++;
    tb_info($sformatf(
            "stray id %0d for core %0d line %h, request on port %0d, response on port %0d",
            sent.id,
            sent.core,
            sent.addr,
            sent.request_port,
            sent.response_port
            ));
  end
  for (int f = 1; f <= StrayFollowers; f++) wait_core_idle(f, 40_000);
  wait_idle(20_000);
  wait_cycles(200);
  reg_read(RegStrayOrError, counter_after);
  stray_watch = 1'b0;

  tb_info($sformatf(
          "strays: %0d sent (%0d on the other port), %0d stray by the port rule, %0d real responses of their ids, STRAY_OR_ERROR +%0d, %0d later lookups of their lines, %0d hits",
          sent_list.size(),
          cross_count,
          stray_by_rule,
          stray_answered,
          counter_after - counter_before,
          stray_lookups,
          stray_hits
          ));
  if (sent_list.size() < strays)
    tb_error($sformatf("case not reached: %0d of %0d strays sent", sent_list.size(), strays));
  if (variant == 0 && (cross_count == 0 || cross_count == sent_list.size()))
    tb_error("case not reached: strays not sent on both the request's port and the other one");
  if (stray_by_rule != sent_list.size())
    tb_error(
        $sformatf(
        "%0d responses stray by the port rule, %0d strays sent", stray_by_rule, sent_list.size()));
  if (counter_after - counter_before != 32'(sent_list.size()))
    tb_error($sformatf(
             "STRAY_OR_ERROR rose by %0d, %0d strays sent",
             counter_after - counter_before,
             sent_list.size()
             ));
  if (stray_answered != sent_list.size())
    tb_error($sformatf(
             "%0d of %0d stray ids got their real response while outstanding",
             stray_answered,
             sent_list.size()
             ));
  if (stray_lookups * 2 < sent_list.size())
    tb_error($sformatf(
             "case not reached: %0d later lookups of the %0d lines a stray named",
             stray_lookups,
             sent_list.size()
             ));

  read_counters_settled(snap);
  check_counters(snap, 1'b1);
  check_history_rings();
endtask
