// ============================================================================
// tb_top_reset.svh : Drain release and drain kill tests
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
