// ============================================================================
// idx_progress_tb.sv : Random stimulus for the waiting access bound harness
// ============================================================================

module idx_progress_tb;
  import dpf_pkg::*;

  localparam int unsigned Watchdog = 1_000_000;

  // ==========================================================================
  // Clock, reset and stimulus
  // ==========================================================================

  logic                        clk_i = 1'b0;
  logic                        rst_ni = 1'b0;
  logic                        flush_active;
  logic                        trig_lane;
  logic                        trig_row;
  line_addr_t                  trig_addr;
  vmid_t                       trig_vmid;
  logic        [TrigLanes-1:0] lane_admit;
  logic                        install_valid;
  logic                        install_kill;
  core_id_t                    install_core;
  logic                        install_row;
  idx_entry_t                  install_entry;
  logic                        upd_valid;
  logic                        upd_pair;
  upd_cand_t                   upd_first;
  upd_cand_t                   upd_second;
  logic                        upd_row;
  logic                        walk_start;
  logic                        walk_inv;

  int unsigned                 cycles;
  int unsigned                 run_cycles;
  int unsigned                 holds;
  int unsigned                 served;

  always #5 clk_i = !clk_i;

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Few addresses, so updates and installs meet valid and dirty ways
  function automatic line_addr_t pick_addr();
    return line_addr_t'($urandom % 24);
  endfunction

  function automatic upd_cand_t pick_update();
    upd_cand_t cand;
    cand       = '0;
    cand.valid = 1'b1;
    cand.core  = core_id_t'($urandom % 4);
    cand.addr  = pick_addr();
    cand.vmid  = vmid_t'($urandom % 2);
    cand.succ0 = pick_addr();
    cand.succ1 = pick_addr();
    return cand;
  endfunction

  // Requests stay until taken, a walk starts only on an idle array
  task automatic drive();
    flush_active = chance(2);
    trig_lane    = chance(50);
    trig_row     = chance(50);
    trig_addr    = pick_addr();
    trig_vmid    = vmid_t'($urandom % 2);
    lane_admit   = TrigLanes'($urandom);
    walk_inv     = chance(50);
    walk_start   = !u_fv.walk_busy && chance(1);
    if (!install_valid || u_fv.install_take) begin
      install_valid            = chance(30);
      install_kill             = chance(10);
      install_core             = core_id_t'($urandom % 4);
      install_row              = chance(50);
      install_entry            = '0;
      install_entry.valid      = 1'b1;
      install_entry.dirty      = chance(50);
      install_entry.addr       = pick_addr();
      install_entry.vmid       = vmid_t'($urandom % 2);
      install_entry.succ_count = 2'd2;
    end
    if (!upd_valid || u_fv.upd_take) begin
      upd_valid  = chance(40);
      upd_pair   = chance(50);
      upd_first  = pick_update();
      upd_second = pick_update();
      upd_row    = chance(50);
    end
  endtask

  idx_progress_fv u_fv (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .flush_active_i  (flush_active),
    .flush_use_asid_i(1'b0),
    .flush_use_vmid_i(1'b1),
    .flush_asid_i    ('0),
    .flush_vmid_i    ('0),
    .trig_lane_i     (trig_lane),
    .trig_row_i      (trig_row),
    .trig_addr_i     (trig_addr),
    .trig_vmid_i     (trig_vmid),
    .lane_admit_i    (lane_admit),
    .install_valid_i (install_valid),
    .install_kill_i  (install_kill),
    .install_core_i  (install_core),
    .install_row_i   (install_row),
    .install_entry_i (install_entry),
    .upd_valid_i     (upd_valid),
    .upd_pair_i      (upd_pair),
    .upd_first_i     (upd_first),
    .upd_second_i    (upd_second),
    .upd_row_i       (upd_row),
    .walk_start_i    (walk_start),
    .walk_inv_i      (walk_inv)
  );

  // ==========================================================================
  // Run
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_ni && u_fv.u_dut.hold_q) begin
      holds++;
    end
    if (rst_ni && u_fv.waiting && u_fv.served) begin
      served++;
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", run_cycles)) begin
      run_cycles = 20_000;
    end
    holds         = 0;
    served        = 0;
    install_valid = 1'b0;
    upd_valid     = 1'b0;
    drive();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    for (cycles = 0; cycles < run_cycles; cycles++) begin
      @(negedge clk_i);
      drive();
    end
    if (holds == 0 || served == 0) begin
      $fatal(1, "idx_progress_tb: stimulus reached %0d holds and %0d served accesses", holds,
             served);
    end
    $display("idx_progress_tb: PASS %0d cycles, %0d holds, %0d served accesses", run_cycles, holds,
             served);
    $finish;
  end

  initial begin
    #(10 * Watchdog);
    $fatal(1, "idx_progress_tb: watchdog after %0d cycles", Watchdog);
  end

endmodule
