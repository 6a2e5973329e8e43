// ============================================================================
// tb_top_reset.svh : Reset release, drain release and drain kill tests
// ============================================================================

// ==========================================================================
// Drain release
// ==========================================================================

// A drained core stays drained through a ring-register write and records again only after a
// CORE_CTRL write with rec_enable set
task automatic drain_release_retires(input int core, input int unsigned count, input asid_t asid,
                                     input vmid_t vmid, output logic [31:0] records_gained);
  logic [31:0] records_before;
  logic [31:0] records_after;
  core_counter(core, CntRecords, records_before);
  for (int i = 0; i < count; i++) push_op(core, OpRetire, fresh_line(), asid, vmid, 1'b0, 2);
  wait_core_idle(core, 5000);
  wait_cycles(20);
  core_counter(core, CntRecords, records_after);
  records_gained = records_after - records_before;
endtask

task automatic drain_status_expect(input int core, input bit drained, input string when);
  logic [31:0] value;
  reg_read(core_reg(core, CoreStatus), value);
  if (value[16] != drained)
    tb_error($sformatf("CORE_STATUS.drained of core %0d is %0d %s", core, value[16], when));
  reg_read(RegMaintStatus, value);
  if (value[16+core] != drained)
    tb_error($sformatf("MAINT_STATUS.drained[%0d] is %0d %s", core, value[16+core], when));
endtask

task automatic test_drain_release();
  localparam int unsigned Retires = 8;
  logic      [31:0] gained;
  counters_t        snap;
  asid_t            asid = 16'h61;
  vmid_t            vmid = 16'h61;
  init_block(2'd1, 8, 0, 8, 4);

  drain_release_retires(0, Retires, asid, vmid, gained);
  if (gained != Retires)
    tb_error($sformatf("case not reached: %0d of %0d retires recorded before the drain", gained,
                       Retires));

  reg_write(RegMaintCmd, 32'(OpDrain) | (32'd0 << 8));
  wait_maint_done(40_000);
  drain_status_expect(0, 1'b1, "after the drain");

  // Ring-register write: still drained, nothing recorded
  reg_write(core_reg(0, CoreRingSize), 32'd9);
  drain_status_expect(0, 1'b1, "after a ring-register write");
  drain_release_retires(0, Retires, asid, vmid, gained);
  tb_info($sformatf("drained core after a ring-register write: %0d of %0d retires recorded",
                    gained, Retires));
  if (gained != 0)
    tb_error($sformatf(
             "drained core 0 recorded %0d retires after a ring-register write, before any CORE_CTRL write",
             gained
             ));

  // CORE_CTRL with rec_enable set releases the core
  reg_write(core_reg(0, CoreCtrl), 32'h1 | (32'h1 << 4) | (32'h1 << 8));
  drain_status_expect(0, 1'b0, "after a CORE_CTRL write with rec_enable set");
  drain_release_retires(0, Retires, asid, vmid, gained);
  tb_info($sformatf("released core: %0d of %0d retires recorded", gained, Retires));
  if (gained != Retires)
    tb_error($sformatf("released core 0 recorded %0d of %0d retires", gained, Retires));

  wait_idle(5000);
  read_counters_settled(snap);
  check_counters(snap, 1'b1);
  u_score.check_rings(NumCores);
endtask

// ==========================================================================
// Drain kills the readers of the ring
// ==========================================================================

// Three streams run on confirmed chains: core 1 on a chain in core 0's ring, core 0 on a chain
// in core 2's ring, and core 3 on another chain in core 2's ring. Core 0 is drained, which kills
// its own stream and the stream reading its ring. The lookups then go on under another VMID,
// so that they can start no stream from the index and only a stream that is still alive can
// prefetch further lines. Core 3's stream shows that they would.
localparam int unsigned DrainChainLength = 30;
localparam int unsigned DrainConfirmed = 8;
localparam int unsigned DrainLookahead = 4;

task automatic test_drain_kills_readers();
  int              recorder   [3] = '{0, 2, 2};
  int              follower   [3] = '{1, 0, 3};
  bit              killed     [3] = '{1'b1, 1'b1, 1'b0};
  line_addr_t      chains     [3] [$];
  logic     [31:0] kills_before [3];
  logic     [31:0] kills_after  [3];
  longint unsigned start;
  longint unsigned command_at;
  int unsigned     later;
  counters_t       snap;
  asid_t           asid = 16'h71;
  vmid_t           vmid = 16'h71;
  vmid_t           other_vmid = 16'h72;
  init_block(2'd1, 10, 0, DrainLookahead, 0);

  // Chains recorded at 1/1 sampling
  for (int k = 0; k < 3; k++) begin
    new_chain(chains[k], DrainChainLength);
    record_chain(recorder[k], chains[k], asid, vmid);
  end

  // Each follower confirms its stream on the first lines of its chain
  start = cycle;
  for (int k = 0; k < 3; k++) begin
    for (int i = 0; i < DrainConfirmed; i++)
      push_op(follower[k], OpLookup, chains[k][i], asid, vmid, 1'b1, 20);
  end
  for (int k = 0; k < 3; k++) wait_core_idle(follower[k], 20_000);
  wait_cycles(200);
  for (int k = 0; k < 3; k++) begin
    if (!requested_since(follower[k], chains[k][DrainConfirmed], start))
      tb_error($sformatf(
               "case not reached: core %0d has no stream ahead of its lookups on chain %0d",
               follower[k],
               k
               ));
    reg_read(core_reg(follower[k], CntKilled), kills_before[k]);
  end

  // Drain of core 0: its streams die in cycle w+1, and none requests a line from cycle w+2
  reg_write(RegMaintCmd, 32'(OpDrain) | (32'd0 << 8));
  command_at = cycle;
  wait_maint_done(40_000);
  drain_status_expect(0, 1'b1, "after the drain");

  // The followers go on under another VMID
  for (int k = 0; k < 3; k++) begin
    for (int i = DrainConfirmed; i < DrainChainLength; i++)
      push_op(follower[k], OpLookup, chains[k][i], asid, other_vmid, 1'b1, 20);
  end
  for (int k = 0; k < 3; k++) wait_core_idle(follower[k], 40_000);
  wait_cycles(300);

  for (int k = 0; k < 3; k++) begin
    reg_read(core_reg(follower[k], CntKilled), kills_after[k]);
    later = requested_lines(follower[k], chains[k], 0, command_at + 2);
    tb_info($sformatf(
            "drain: core %0d on core %0d's chain, %0d lines requested from cycle w+2, KILLED +%0d",
            follower[k],
            recorder[k],
            later,
            kills_after[k] - kills_before[k]
            ));
    if (killed[k]) begin
      if (later != 0)
        tb_error($sformatf(
                 "core %0d requested %0d lines of its chain in core %0d's ring after the drain of core 0",
                 follower[k],
                 later,
                 recorder[k]
                 ));
      if (kills_after[k] == kills_before[k])
        tb_error($sformatf("KILLED[%0d] unchanged by the drain of core 0", follower[k]));
    end else begin
      if (later == 0)
        tb_error($sformatf(
                 "case not reached: core %0d's stream requested nothing after the drain, so a live stream would not show",
                 follower[k]
                 ));
      if (kills_after[k] != kills_before[k])
        tb_error($sformatf("KILLED[%0d] rose by %0d with its ring not drained", follower[k],
                           kills_after[k] - kills_before[k]));
    end
  end

  // Release, then the final counter check
  reg_write(core_reg(0, CoreCtrl), 32'h1 | (32'h1 << 4) | (32'h1 << 8));
  drain_status_expect(0, 1'b0, "after the release");
  wait_idle(10_000);
  wait_cycles(200);
  read_counters_settled(snap);
  check_counters(snap, 1'b1);
  u_score.check_rings(NumCores);
endtask

// ==========================================================================
// APB transfers set up around the reset release
// ==========================================================================

// APB port at each edge after the release, indexed by the cycle the edge ends
localparam int unsigned ApbWatchCycles = 8;

bit          apb_watch_on;
logic        apb_watch_psel   [ApbWatchCycles];
logic        apb_watch_enable [ApbWatchCycles];
logic        apb_watch_ready  [ApbWatchCycles];
logic        apb_watch_error  [ApbWatchCycles];
logic [31:0] apb_watch_rdata  [ApbWatchCycles];

always @(posedge clk) begin
  if (apb_watch_on && rst_ni === 1'b1 && release_cycle < ApbWatchCycles) begin
    apb_watch_psel[release_cycle]   = apb_req.psel;
    apb_watch_enable[release_cycle] = apb_req.penable;
    apb_watch_ready[release_cycle]  = apb_rsp.pready;
    apb_watch_error[release_cycle]  = apb_rsp.pslverr;
    apb_watch_rdata[release_cycle]  = apb_rsp.prdata;
  end
end

// Reset, then one transfer whose setup phase falls in cycle setup after the release. The
// forked master waits setup edges from the cycle before cycle 0, so its first edge is the
// one that releases the reset.
task automatic reset_apb_round(input int unsigned setup, input logic [15:0] addr,
                               input bit write, input logic [31:0] wdata, input string name,
                               output logic [31:0] rdata);
  bit          done = 1'b0;
  logic [31:0] read_value;
  rst_ni  <= 1'b0;
  apb_req <= '0;
  wait_cycles(4);
  for (int i = 0; i < ApbWatchCycles; i++) begin
    apb_watch_psel[i]   = 1'bx;
    apb_watch_enable[i] = 1'bx;
    apb_watch_ready[i]  = 1'bx;
    apb_watch_error[i]  = 1'bx;
    apb_watch_rdata[i]  = 'x;
  end
  apb_watch_on = 1'b1;
  fork
    begin
      repeat (setup) @(posedge clk);
      if (write) reg_write(addr, wdata);
      else reg_read(addr, read_value);
      done = 1'b1;
    end
  join_none
  @(posedge clk);
  rst_ni <= 1'b1;
  wait_cycles(ApbWatchCycles + 2);
  apb_watch_on = 1'b0;
  rdata        = read_value;
  if (!done) begin
    tb_error($sformatf("%s with its setup in cycle %0d never completed", name, setup));
    return;
  end

  // Setup phase placed where asked
  for (int i = 0; i < setup; i++) begin
    if (apb_watch_psel[i] !== 1'b0)
      tb_error($sformatf("case not reached: psel high in cycle %0d before the %s setup", i, name));
  end
  if (apb_watch_psel[setup] !== 1'b1 || apb_watch_enable[setup] !== 1'b0)
    tb_error($sformatf("case not reached: no %s setup phase in cycle %0d", name, setup));

  // Reset values through cycle 2, then held until cycle 4
  for (int i = 0; i < FirstApbCycle; i++) begin
    if (apb_watch_ready[i] !== 1'b0)
      tb_error($sformatf("%s set up in cycle %0d: pready %b in cycle %0d", name, setup,
                         apb_watch_ready[i], i));
    if (i < FirstAcceptCycle && (apb_watch_error[i] !== 1'b0 || apb_watch_rdata[i] !== '0))
      tb_error($sformatf("%s set up in cycle %0d: pslverr %b prdata %h in cycle %0d", name, setup,
                         apb_watch_error[i], apb_watch_rdata[i], i));
  end

  // Completion in cycle 4 without an error
  if (apb_watch_psel[FirstApbCycle] !== 1'b1 || apb_watch_enable[FirstApbCycle] !== 1'b1 ||
      apb_watch_ready[FirstApbCycle] !== 1'b1)
    tb_error($sformatf("%s set up in cycle %0d: psel %b penable %b pready %b in cycle %0d", name,
                       setup, apb_watch_psel[FirstApbCycle], apb_watch_enable[FirstApbCycle],
                       apb_watch_ready[FirstApbCycle], FirstApbCycle));
  if (apb_watch_error[FirstApbCycle] !== 1'b0)
    tb_error($sformatf("%s set up in cycle %0d completed with pslverr", name, setup));
  if (apb_watch_psel[FirstApbCycle+1] !== 1'b0)
    tb_error($sformatf("%s set up in cycle %0d still selected in cycle %0d", name, setup,
                       FirstApbCycle + 1));
endtask

task automatic test_reset_apb_setup();
  logic [31:0] value;
  counters_t   snap;
  for (int setup = 0; setup <= int'(FirstApbSetupCycle); setup++) begin

    // CTRL write
    reset_apb_round(setup, RegCtrl, 1'b1, 32'h1, "CTRL write", value);
    reg_read(RegCtrl, value);
    if (value !== 32'h1)
      tb_error($sformatf("CTRL reads %h after a write set up in cycle %0d", value, setup));

    // MAINT_CMD drain of core 0
    reset_apb_round(setup, RegMaintCmd, 1'b1, 32'(OpDrain) | (32'd0 << 8), "MAINT_CMD write",
                    value);
    wait_maint_done(2000);
    reg_read(RegMaintStatus, value);
    if (value[StRejected])
      tb_error($sformatf("MAINT_CMD write set up in cycle %0d rejected", setup));
    drain_status_expect(0, 1'b1, $sformatf("after a drain written with its setup in cycle %0d",
                                           setup));

    // ID read, decoded at its own address
    reset_apb_round(setup, RegId, 1'b0, '0, "ID read", value);
    if (value !== IdValue)
      tb_error($sformatf("ID read set up in cycle %0d returned %h", setup, value));
    tb_info($sformatf("APB setup in cycle %0d after release: CTRL, MAINT_CMD and ID checked",
                      setup));
  end

  // Traffic after the last reset
  do_reset(4);
  wait_ready_after_reset();
  init_block(2'd1, 8, 1, 8, 4);
  run_mixed(2000, 256, 1'b0, 5);
  wait_idle(40_000);
  wait_cycles(400);
  read_counters_settled(snap);
  check_counters(snap, 1'b1);
  check_history_rings();
endtask

// ==========================================================================
// Reset with a lookup in flight
// ==========================================================================

// Outputs from the fall of rst_ni to the end of the silent window after the release. Nothing
// is sent to the block in the window, so every valid output there is a leak.
localparam int unsigned FlightWindow = 64;

bit              flight_watch_on;
int              flight_core;
longint unsigned flight_answer_cycle;
bit              flight_answer_seen;
int unsigned     flight_quiet_edges;
int unsigned     flight_open_edges;

always @(posedge clk) begin
  if (flight_watch_on) flight_check_outputs();
end

function automatic void flight_check_outputs();
  bit quiet = rst_ni !== 1'b1 || release_cycle < FirstAcceptCycle;
  if (flight_core >= 0 && cycle == flight_answer_cycle && lookup_rsp[flight_core].valid !== 1'b0)
    flight_answer_seen = 1'b1;
  for (int c = 0; c < NumCores; c++) begin
    if (lookup_rsp[c].valid !== 1'b0)
      tb_error($sformatf("core %0d lookup answer after the reset of a lookup in flight", c));
  end
  if (snoop_ack !== 1'b0) tb_error("snoop acknowledge after the reset of a lookup in flight");
  for (int p = 0; p < NumLlcPorts; p++) begin
    if (llc_req[p].valid !== 1'b0)
      tb_error($sformatf("LLC request on port %0d after the reset of a lookup in flight", p));
  end
  if (axi_req.aw_valid !== 1'b0 || axi_req.w_valid !== 1'b0 || axi_req.ar_valid !== 1'b0)
    tb_error("AXI request after the reset of a lookup in flight");
  if (irq !== 1'b0) tb_error("irq_o high after the reset of a lookup in flight");
  if (quiet) begin
    flight_quiet_edges++;
    if (apb_rsp.pready !== 1'b0 || apb_rsp.pslverr !== 1'b0 || apb_rsp.prdata !== '0)
      tb_error($sformatf("APB response pready %b pslverr %b prdata %h in reset or cycle %0d",
                         apb_rsp.pready, apb_rsp.pslverr, apb_rsp.prdata, release_cycle));
    if (lookup_ready !== '0 || retire_ready !== '0 || hint_ready !== '0 || snoop_ready !== 1'b0)
      tb_error($sformatf("ready high in reset or cycle %0d (lookup %b retire %b hint %b snoop %b)",
                         release_cycle, lookup_ready, retire_ready, hint_ready, snoop_ready));
    if (axi_req.b_ready !== 1'b0 || axi_req.r_ready !== 1'b0)
      tb_error($sformatf("AXI b_ready or r_ready high in reset or cycle %0d", release_cycle));
  end else begin
    flight_open_edges++;
  end
endfunction

// Waits for a lookup handshake with fills in flight, then asserts rst_ni in cycle t+1 at its
// first edge or mid-cycle, or mid-cycle in t+2, the cycle of the answer
typedef enum int {
  FlightEdge,
  FlightMid,
  FlightAnswer
} flight_when_e;

task automatic reset_flight_round(input flight_when_e when);
  int unsigned     waited = 0;
  longint unsigned handshake;
  longint unsigned quiet_before;
  flight_core = -1;
  while (flight_core < 0) begin
    @(posedge clk);
    waited++;
    if (waited > 20_000) begin
      tb_error("case not reached: no lookup handshake with fills in flight");
      return;
    end
    if (flights.size() == 0) continue;
    for (int c = 0; c < NumCores; c++) begin
      if (lookup_req[c].valid === 1'b1 && lookup_ready[c] === 1'b1) begin
        flight_core = c;
        break;
      end
    end
  end

  // This edge ends cycle t, the handshake cycle
  handshake           = cycle;
  flight_answer_cycle = handshake + 2;
  flight_answer_seen  = 1'b0;
  tb_info($sformatf(
          "reset %s after core %0d's lookup handshake, %0d fills in flight, %0d AXI writes and %0d reads outstanding",
          when.name(),
          flight_core,
          flights.size(),
          u_axi_check.writes_outstanding(),
          u_axi_check.reads_outstanding()
          ));
  if (irq !== 1'b1) tb_error("case not reached: irq_o low before the reset");
  // The watch starts at the fall of rst_ni, so it never sees the edge that ends cycle t
  case (when)
    FlightEdge: begin
      rst_ni <= 1'b0;
      @(negedge clk);
    end
    FlightMid: begin
      @(negedge clk);
      rst_ni = 1'b0;
    end
    default: begin
      @(negedge clk);
      @(posedge clk);
      @(negedge clk);
      rst_ni = 1'b0;
    end
  endcase
  flight_watch_on = 1'b1;
  traffic_on      = 1'b0;
  clear_cores();
  snoop_q.delete();
  apb_req      <= '0;
  quiet_before = flight_quiet_edges;
  wait_cycles(3 + $urandom % 4);
  rst_ni <= 1'b1;
  wait_cycles(FlightWindow);
  flight_watch_on = 1'b0;
  if (flight_answer_seen)
    tb_error($sformatf("core %0d lookup of cycle %0d answered in cycle %0d after the reset",
                       flight_core, handshake, flight_answer_cycle));
  if (flight_quiet_edges - quiet_before < 3 + FirstAcceptCycle)
    tb_error($sformatf("reset outputs checked at only %0d edges", flight_quiet_edges - quiet_before));
  wait_ready_after_reset();
endtask

task automatic test_reset_lookup_flight();
  flight_when_e whens [3] = '{FlightEdge, FlightMid, FlightAnswer};
  counters_t    snap;
  set_backpressure();
  llc_credit_pct = 60;
  for (int c = 0; c < MaxCores; c++) traffic_core[c] = (c < NumCores);
  traffic_lookup_only = 1'b0;
  foreach (whens[i]) begin
    init_block(2'd1, 8, 1, 8, 4);
    reg_write(RegIrqEnable, 32'h2);
    traffic_on = 1'b1;
    fork
      maint_traffic(256, 20);
    join_none
    wait_cycles(800 + $urandom % 600);
    reset_flight_round(whens[i]);
  end
  tb_info($sformatf("reset: outputs checked at %0d edges in reset or cycles 0 to 2, %0d later",
                    flight_quiet_edges, flight_open_edges));

  // Traffic after the last reset, every checker active
  init_block(2'd1, 8, 1, 8, 4);
  run_mixed(3000, 256, 1'b0, 5);
  wait_idle(40_000);
  wait_cycles(400);
  read_counters_settled(snap);
  check_counters(snap, 1'b1);
  check_history_rings();
endtask
