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
