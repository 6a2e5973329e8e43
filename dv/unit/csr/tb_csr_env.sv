// ============================================================================
// tb_csr_env.sv : APB master, register model and tests of dpf_csr
// ============================================================================

module tb_csr_env
  import dpf_pkg::*;
  import tb_csr_pkg::*;
#(
  parameter dpf_cfg_t Cfg     = DefaultCfg,
  parameter string    EnvName = "default"
) ();

  localparam int NumCores = Cfg.NumCores;
  localparam int ClockPeriod = 10;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrBuild = 16'h0004;
  localparam logic [15:0] AddrCtrl = 16'h0008;
  localparam logic [15:0] AddrTableBaseLo = 16'h0010;
  localparam logic [15:0] AddrTableBaseHi = 16'h0014;
  localparam logic [15:0] AddrTableSize = 16'h0018;
  localparam logic [15:0] AddrThrottle = 16'h0020;
  localparam logic [15:0] AddrThrLimits = 16'h0024;
  localparam logic [15:0] AddrMaintCmd = 16'h0030;
  localparam logic [15:0] AddrMaintArg = 16'h0034;
  localparam logic [15:0] AddrMaintStatus = 16'h0038;
  localparam logic [15:0] AddrErrStatus = 16'h0040;
  localparam logic [15:0] AddrErrAddrLo = 16'h0044;
  localparam logic [15:0] AddrErrAddrHi = 16'h0048;
  localparam logic [15:0] AddrIrqEnable = 16'h0050;
  localparam logic [15:0] AddrIrqStatus = 16'h0054;
  localparam logic [15:0] AddrGlobalCnt = 16'h0100;

  localparam int OffCoreCtrl = 'h00;
  localparam int OffRingBaseLo = 'h04;
  localparam int OffRingBaseHi = 'h08;
  localparam int OffRingSize = 'h0c;
  localparam int OffCoreStatus = 'h10;
  localparam int OffCoreCnt = 'h40;
  localparam int OffHistStarved = 'h8c;


  function automatic logic [15:0] core_addr(int core, int offset);
    return 16'(32'h1000 + core * 32'h100 + offset);
  endfunction

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  bit                           active;
  logic                         clk;

  // Reset falls at time 0, so that the asynchronous reset reaches every flop
  // before the first edge. A reset that starts low has no falling edge, and
  // the simulator would reset the flops only at that edge.
  logic                         rst_ni = 1'b1;

  // Reset through the block's synchronizer, chosen by the reset window test
  bit                           sync_reset_on;
  logic                         rst_raw_n = 1'b1;
  logic                         rst_sync_n;
  logic                         dut_rst_n;

  apb_req_t                     apb_req;
  apb_rsp_t                     apb_rsp;
  logic                         irq;
  csr_cfg_t                     cfg;
  maint_t                       maint;
  logic          [NumCores-1:0] rec_active;
  logic          [NumCores-1:0] pf_active;
  logic                         port_ready;
  logic                         idx_walk_done;
  logic                         ifl_walk_done;
  logic                         ifl_walk_failed;
  logic          [NumCores-1:0] drain_done;
  logic          [NumCores-1:0] hist_busy;
  logic          [NumCores-1:0] ring_hold;
  mif_err_t                     err;
  lookahead_t    [NumCores-1:0] lookahead;
  sample_exp_t   [NumCores-1:0] sample_exp;
  rec_cnt_t      [NumCores-1:0] rec_cnt;
  str_cnt_t      [NumCores-1:0] str_cnt;
  idx_core_cnt_t [NumCores-1:0] idx_core_cnt;
  idx_cnt_t                     idx_cnt;
  pfq_core_cnt_t [NumCores-1:0] pfq_core_cnt;
  pbuf_cnt_t     [NumCores-1:0] pbuf_cnt;
  ifl_cnt_t                     ifl_cnt;
  hwc_cnt_t                     hwc_cnt;
  err_cnt_t                     pfq_err_cnt;
  err_cnt_t                     mif_err_cnt;

  dpf_sync_reset u_sync_reset (
    .clk_i      (clk),
    .rst_ni     (rst_raw_n),
    .rst_sync_no(rst_sync_n)
  );

  assign dut_rst_n = sync_reset_on ? rst_sync_n : rst_ni;

  dpf_csr #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i            (clk),
    .rst_ni           (dut_rst_n),
    .apb_req_i        (apb_req),
    .apb_rsp_o        (apb_rsp),
    .irq_o            (irq),
    .cfg_o            (cfg),
    .maint_o          (maint),
    .rec_active_o     (rec_active),
    .pf_active_o      (pf_active),
    .port_ready_o     (port_ready),
    .idx_walk_done_i  (idx_walk_done),
    .ifl_walk_done_i  (ifl_walk_done),
    .ifl_walk_failed_i(ifl_walk_failed),
    .drain_done_i     (drain_done),
    .hist_busy_i      (hist_busy),
    .ring_hold_o      (ring_hold),
    .err_i            (err),
    .lookahead_i      (lookahead),
    .sample_exp_i     (sample_exp),
    .rec_cnt_i        (rec_cnt),
    .str_cnt_i        (str_cnt),
    .idx_core_cnt_i   (idx_core_cnt),
    .idx_cnt_i        (idx_cnt),
    .pfq_core_cnt_i   (pfq_core_cnt),
    .pbuf_cnt_i       (pbuf_cnt),
    .ifl_cnt_i        (ifl_cnt),
    .hwc_cnt_i        (hwc_cnt),
    .pfq_err_cnt_i    (pfq_err_cnt),
    .mif_err_cnt_i    (mif_err_cnt)
  );

  dpf_thr #(
    .Cfg(Cfg)
  ) u_thr (
    .clk_i       (clk),
    .rst_ni      (dut_rst_n),
    .cfg_i       (cfg),
    .issued_i    (pfq_core_cnt),
    .pbuf_cnt_i  (pbuf_cnt),
    .str_cnt_i   (str_cnt),
    .lookahead_o (lookahead),
    .sample_exp_o(sample_exp)
  );

  // The clock stops at the end of a test, so that the run ends without $finish
  // and TEST PASSED stays the last line of the log.
  bit clock_run;

  initial begin
    clk       = 1'b0;
    clock_run = active_from_args();
    while (clock_run) #(ClockPeriod / 2) clk = ~clk;
  end

  function automatic bit active_from_args();
    string name;
    if (!$value$plusargs("CFG=%s", name)) begin
      name = "default";
    end
    return name == EnvName;
  endfunction

  // ==========================================================================
  // Checking and watchdog
  // ==========================================================================

  // Loop bounds add this zero, so that the loops around bus tasks are not
  // unrolled and the generated model stays small.
  int          unroll_guard;
  tb_csr_model m;
  int          cycle;
  int          watchdog_limit;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (active && cycle > watchdog_limit) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // ==========================================================================
  // Output monitors
  // ==========================================================================

  int inv_all_pulses;
  int flush_start_pulses;
  int ring_reset_pulses  [MaxCores];
  bit inv_all_last;
  bit flush_start_last;
  bit ring_reset_last    [NumCores];

  // Pulse counters
  always @(posedge clk) begin
    if (active && rst_ni) begin
      if (maint.inv_all) begin
        inv_all_pulses <= inv_all_pulses + 1;
        if (inv_all_last) m.fail("inv_all longer than one cycle");
      end
      if (maint.flush_start) begin
        flush_start_pulses <= flush_start_pulses + 1;
        if (flush_start_last) m.fail("flush_start longer than one cycle");
        if (!maint.flush) m.fail("flush_start without flush");
      end
      for (int c = 0; c < NumCores + unroll_guard; c++) begin
        if (maint.ring_reset[c]) begin
          ring_reset_pulses[c] <= ring_reset_pulses[c] + 1;
          if (ring_reset_last[c]) m.fail($sformatf("ring_reset[%0d] longer than one cycle", c));
        end
        ring_reset_last[c] <= maint.ring_reset[c];
      end
      for (int c = NumCores; c < MaxCores + unroll_guard; c++) begin
        if (maint.drain[c] || maint.ring_reset[c]) m.fail("maintenance bit of a missing core");
      end
      inv_all_last     <= maint.inv_all;
      flush_start_last <= maint.flush_start;
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================

  task automatic idle_inputs();
    apb_req         = '0;
    idx_walk_done   = 1'b0;
    ifl_walk_done   = 1'b0;
    ifl_walk_failed = 1'b0;
    drain_done      = '0;
    hist_busy       = '0;
    err             = '0;
    rec_cnt         = '0;
    str_cnt         = '0;
    idx_core_cnt    = '0;
    idx_cnt         = '0;
    pfq_core_cnt    = '0;
    pbuf_cnt        = '0;
    ifl_cnt         = '0;
    hwc_cnt         = '0;
    pfq_err_cnt     = '0;
    mif_err_cnt     = '0;
  endtask

  // Inputs one unit after edge
  task automatic step(int cycles = 1);
    repeat (cycles + unroll_guard) @(posedge clk);
    #1;
  endtask

  // Reset, port_ready held low
  task automatic reset_dut();
    #3;
    rst_ni = 1'b0;
    #1;
    if (port_ready !== 1'b0) m.fail("port_ready high in reset");
    step(3);
    if (port_ready !== 1'b0) m.fail("port_ready high in reset");
    rst_ni = 1'b1;
    m.model_reset();
    for (int c = 0; c < NumCores + unroll_guard; c++) ring_reset_pulses[c] = 0;
    inv_all_pulses     = 0;
    flush_start_pulses = 0;
    if (port_ready !== 1'b0) m.fail("port_ready high in the first cycle after reset");
    step();
    if (port_ready !== 1'b1) m.fail("port_ready low in the second cycle after reset");
  endtask

  // Events for next transfer
  mif_err_t hook_err;
  bit       hook_idx_walk;
  bit       hook_ifl_walk;

  // One APB transfer, one wait state
  task automatic apb_transfer(bit write, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strobe,
                              output logic [31:0] rdata, output logic slverr);
    int waits;
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = addr;
    apb_req.pwdata  = write ? wdata : 32'($urandom);
    apb_req.pstrb   = write ? strobe : 4'b0;
    apb_req.pprot   = 3'($urandom);
    #2;
    if (apb_rsp.pready) m.fail("PREADY in the setup phase");
    step();
    apb_req.penable = 1'b1;
    waits           = 0;
    forever begin
      #7;
      if (apb_rsp.pready) break;
      waits++;
      if (waits > 4) begin
        m.fail("PREADY never came");
        break;
      end
      step();

      // Events land on completion
      if (waits == 1) begin
        if (hook_err.valid) err = hook_err;
        idx_walk_done = hook_idx_walk;
        ifl_walk_done = hook_ifl_walk;
      end
    end
    if (waits != 1) m.fail($sformatf("access at 0x%0h took %0d wait states", addr, waits));
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    step();
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
    if (hook_err.valid) err = '0;
    idx_walk_done = 1'b0;
    ifl_walk_done = 1'b0;
    hook_err      = '0;
    hook_idx_walk = 1'b0;
    hook_ifl_walk = 1'b0;
  endtask

  task automatic csr_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hf);
    logic [31:0] rdata;
    logic        slverr;
    bit          mapped;
    mapped = m.model_mapped(addr);
    apb_transfer(1'b1, addr, data, strobe, rdata, slverr);
    if (slverr !== !mapped) begin
      m.fail($sformatf("write 0x%0h: PSLVERR %0b, mapped %0b", addr, slverr, mapped));
    end
    m.model_write(addr, data, strobe);
  endtask

  task automatic csr_read(logic [15:0] addr, output logic [31:0] data);
    logic slverr;
    bit   mapped;
    mapped = m.model_mapped(addr);
    apb_transfer(1'b0, addr, '0, '0, data, slverr);
    if (slverr !== !mapped) begin
      m.fail($sformatf("read 0x%0h: PSLVERR %0b, mapped %0b", addr, slverr, mapped));
    end
    if (!mapped && data !== '0) m.fail($sformatf("unmapped read 0x%0h returned 0x%0h", addr, data));
  endtask

  task automatic csr_check(logic [15:0] addr);
    logic [31:0] data;
    csr_read(addr, data);
    m.check_eq($sformatf("read 0x%04h", addr), data, m.model_value(addr));
  endtask

  task automatic check_all_registers();
    logic [15:0] list[$];
    list = '{
        AddrId,
        AddrBuild,
        AddrCtrl,
        AddrTableBaseLo,
        AddrTableBaseHi,
        AddrTableSize,
        AddrThrottle,
        AddrThrLimits,
        AddrMaintCmd,
        AddrMaintArg,
        AddrMaintStatus,
        AddrErrStatus,
        AddrErrAddrLo,
        AddrErrAddrHi,
        AddrIrqEnable,
        AddrIrqStatus
    };
    foreach (list[i]) csr_check(list[i]);
    for (int i = 0; i < GlobalCnts + unroll_guard; i++) csr_check(16'(AddrGlobalCnt + 4 * i));
    for (int c = 0; c < NumCores + unroll_guard; c++) begin
      csr_check(core_addr(c, OffCoreCtrl));
      csr_check(core_addr(c, OffRingBaseLo));
      csr_check(core_addr(c, OffRingBaseHi));
      csr_check(core_addr(c, OffRingSize));
      csr_check(core_addr(c, OffCoreStatus));
      for (int i = 0; i < CoreCnts + unroll_guard; i++) csr_check(core_addr(c, OffCoreCnt + 4 * i));
    end
  endtask

  // Direct register outputs
  task automatic check_outputs();
    lookahead_t  [MaxCores-1:0] lookahead_wide;
    sample_exp_t [MaxCores-1:0] sample_exp_wide;
    lookahead_wide                = '0;
    sample_exp_wide               = '0;
    lookahead_wide[NumCores-1:0]  = lookahead;
    sample_exp_wide[NumCores-1:0] = sample_exp;
    m.check_outputs(cfg, maint, MaxCores'(rec_active), MaxCores'(pf_active), lookahead_wide,
                    sample_exp_wide, irq, ring_reset_pulses);
  endtask

  // Drain completion of core k
  task automatic finish_drain(int k);
    m.model_finish();
    step(2);
    check_outputs();
    csr_check(AddrMaintStatus);
    csr_check(core_addr(k, OffCoreStatus));
  endtask

  // Clear done and interrupt
  task automatic clear_done();
    csr_write(AddrMaintStatus, 32'h2);
    csr_write(AddrIrqStatus, 32'h2);
  endtask

  task automatic pulse_walk(bit idx, bit ifl, bit failed = 1'b0);
    idx_walk_done   = idx;
    ifl_walk_done   = ifl;
    ifl_walk_failed = ifl && failed;
    step();
    idx_walk_done   = 1'b0;
    ifl_walk_done   = 1'b0;
    ifl_walk_failed = 1'b0;
  endtask

  task automatic inject_error(int core, logic [45:0] addr, logic [2:0] kind,
                              logic [1:0] src = 2'd0);
    err.valid = 1'b1;
    err.core  = 4'(core);
    err.addr  = addr;
    err.kind  = err_kind_e'(kind);
    err.src   = err_src_e'(src);
    m.model_error(core, addr, kind, src);
    step();
    err = '0;
  endtask

  // Model events, one cycle
  task automatic account_and_step();
    int late_total;
    for (int c = 0; c < NumCores + unroll_guard; c++) begin
      late_total = int'(pbuf_cnt[c].late) + int'(str_cnt[c].late);
      m.m_core_cnt[c][0] += 32'(rec_cnt[c].records);
      m.m_core_cnt[c][1] += 32'(rec_cnt[c].dropped);
      m.m_core_cnt[c][2] += 32'(rec_cnt[c].duplicates);
      m.m_core_cnt[c][3] += 32'(rec_cnt[c].gated);
      m.m_core_cnt[c][4] += 32'(str_cnt[c].triggers);
      m.m_core_cnt[c][5] += 32'(idx_core_cnt[c].refused);
      m.m_core_cnt[c][6] += 32'(idx_core_cnt[c].hits);
      m.m_core_cnt[c][7] += 32'(pfq_core_cnt[c].issued);
      m.m_core_cnt[c][8] += 32'(pbuf_cnt[c].used);
      m.m_core_cnt[c][9] += 32'(late_total);
      m.m_core_cnt[c][10] += 32'(pbuf_cnt[c].evicted);
      m.m_core_cnt[c][11] += 32'(pbuf_cnt[c].snooped);
      m.m_core_cnt[c][12] += 32'(pbuf_cnt[c].poisoned);
      m.m_core_cnt[c][13] += 32'(str_cnt[c].started);
      m.m_core_cnt[c][14] += 32'(str_cnt[c].killed);
      m.m_core_cnt[c][15] += 32'(pfq_core_cnt[c].filt_inflight);
      m.m_core_cnt[c][16] += 32'(pfq_core_cnt[c].filt_held);
      m.m_core_cnt[c][17] += 32'(pfq_core_cnt[c].filt_recent);
      m.m_core_cnt[c][18] += 32'(pfq_core_cnt[c].filt_demand);
      m.m_core_cnt[c][19] += 32'(str_cnt[c].starved);
      m.model_thr_cycle(c, int'(pfq_core_cnt[c].issued), int'(pbuf_cnt[c].used), late_total,
                        int'(pbuf_cnt[c].evicted));
    end
    m.m_global_cnt[0] += 32'(idx_cnt.upd_sampled);
    m.m_global_cnt[1] += 32'(idx_cnt.upd_dropped);
    m.m_global_cnt[2] += 32'(idx_cnt.merges);
    m.m_global_cnt[3] += 32'(ifl_cnt.fills);
    m.m_global_cnt[4] += 32'(ifl_cnt.fills_dropped);
    m.m_global_cnt[5] += 32'(ifl_cnt.victims_written);
    m.m_global_cnt[6] += 32'(ifl_cnt.victims_dropped);
    m.m_global_cnt[7] += 32'(pfq_err_cnt.stray) + 32'(mif_err_cnt.stray);
    m.m_global_cnt[8] += 32'(hwc_cnt.marks_dropped);
    step();
  endtask

  function automatic int bounded(int max_step, int field_max);
    return $urandom_range(0, (max_step > field_max) ? field_max : max_step);
  endfunction

  // Random event counts
  task automatic drive_events(int max_step);
    for (int c = 0; c < NumCores + unroll_guard; c++) begin
      rec_cnt[c] = 4'($urandom);
      str_cnt[c].triggers = 1'($urandom);
      str_cnt[c].started = 2'(bounded(max_step, 3));
      str_cnt[c].killed =
          $bits(str_cnt[c].killed)'(bounded(max_step, (1 << $bits(str_cnt[c].killed)) - 1));
      str_cnt[c].late = 1'($urandom);
      str_cnt[c].starved = 1'($urandom);
      idx_core_cnt[c].refused = 2'(bounded(max_step, 3));
      idx_core_cnt[c].hits = 2'(bounded(max_step, 3));
      pfq_core_cnt[c].issued = 2'(bounded(max_step, 2));
      pfq_core_cnt[c].filt_inflight = 2'(bounded(max_step, 2));
      pfq_core_cnt[c].filt_held = 2'(bounded(max_step, 2));
      pfq_core_cnt[c].filt_recent = 2'(bounded(max_step, 2));
      pfq_core_cnt[c].filt_demand = 2'(bounded(max_step, 2));
      pbuf_cnt[c].used = 2'(bounded(max_step, 3));
      pbuf_cnt[c].late = 2'(bounded(max_step, 3));
      pbuf_cnt[c].evicted = 2'(bounded(max_step, 3));
      pbuf_cnt[c].snooped = 2'(bounded(max_step, 3));
      pbuf_cnt[c].poisoned = 2'(bounded(max_step, 3));
    end
    idx_cnt.upd_sampled = 3'(bounded(max_step, 4));
    idx_cnt.upd_dropped = 3'(bounded(max_step, 7));
    idx_cnt.merges      = 2'(bounded(max_step, 3));
    ifl_cnt             = ifl_cnt_t'($bits(ifl_cnt_t)'($urandom));
    hwc_cnt.marks_dropped = $bits(hwc_cnt.marks_dropped)'(bounded(max_step, MaxCores));
    pfq_err_cnt.stray   = 2'(bounded(max_step, 3));
    mif_err_cnt.stray   = 2'(bounded(max_step, 3));
    account_and_step();
  endtask

  task automatic clear_events();
    rec_cnt      = '0;
    str_cnt      = '0;
    idx_core_cnt = '0;
    idx_cnt      = '0;
    pfq_core_cnt = '0;
    pbuf_cnt     = '0;
    ifl_cnt      = '0;
    hwc_cnt      = '0;
    pfq_err_cnt  = '0;
    mif_err_cnt  = '0;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Block enabled, cores active
  task automatic bring_up(bit run_inv_all);
    csr_write(AddrCtrl, 32'h1);
    for (int c = 0; c < NumCores + unroll_guard; c++) begin
      csr_write(core_addr(c, OffCoreCtrl), 32'h0000_0111);
    end
    if (run_inv_all) begin
      csr_write(AddrMaintCmd, OpInvAll);
      step(3);
      pulse_walk(1'b1, 1'b1);
      m.model_finish();
      csr_write(AddrMaintStatus, 32'h2);
      csr_write(AddrIrqStatus, 32'h3);
      step(2);
    end
    step();
    check_outputs();
  endtask

  // --------------------------------------------------------------------------
  // Reset values of every register
  // --------------------------------------------------------------------------

  task automatic test_reset_values();
    check_outputs();
    m.check_eq("maint.inv_all", maint.inv_all, 0);
    m.check_eq("maint.flush", maint.flush, 0);
    m.check_eq("irq", irq, 0);
    check_all_registers();
    check_outputs();
  endtask

  // --------------------------------------------------------------------------
  // Random register writes
  // --------------------------------------------------------------------------

  task automatic test_rw_regs();
    logic [15:0] targets    [$];
    logic [15:0] addr;
    logic [31:0] data;
    logic [ 3:0] strobe;
    int          iterations;
    if (!$value$plusargs("ITER=%d", iterations)) iterations = 400;
    targets = '{
        AddrId,
        AddrBuild,
        AddrCtrl,
        AddrTableBaseLo,
        AddrTableBaseHi,
        AddrTableSize,
        AddrThrottle,
        AddrThrLimits,
        AddrMaintArg,
        AddrMaintStatus,
        AddrErrStatus,
        AddrErrAddrLo,
        AddrErrAddrHi,
        AddrIrqEnable,
        AddrIrqStatus,
        AddrGlobalCnt,
        16'(AddrGlobalCnt + 'h1c)
    };
    for (int c = 0; c < NumCores + unroll_guard; c++) begin
      targets.push_back(core_addr(c, OffCoreCtrl));
      targets.push_back(core_addr(c, OffRingBaseLo));
      targets.push_back(core_addr(c, OffRingBaseHi));
      targets.push_back(core_addr(c, OffRingSize));
      targets.push_back(core_addr(c, OffCoreStatus));
      targets.push_back(core_addr(c, OffCoreCnt + 4 * ($urandom % CoreCnts)));
    end
    for (int n = 0; n < iterations + unroll_guard; n++) begin
      addr = targets[$urandom%targets.size()];
      data = $urandom;

      // Clamped field edges
      case ($urandom % 8)
        0:       data[4:0] = 5'($urandom_range(0, 6));
        1:       data[4:0] = 5'($urandom_range(23, 31));
        2:       data[8:4] = 5'($urandom_range(0, 1));
        3:       data[8:4] = 5'($urandom_range(16, 31));
        default: ;
      endcase
      strobe = ($urandom % 3 == 0) ? 4'($urandom) : 4'hf;
      csr_write(addr, data, strobe);
      csr_check(addr);
      step();
      check_outputs();
      if (n % 100 == 99) check_all_registers();
    end
    check_all_registers();
  endtask

  // --------------------------------------------------------------------------
  // Byte strobes on RW registers
  // --------------------------------------------------------------------------

  task automatic test_pstrb();
    csr_write(AddrMaintArg, 32'h0);
    for (int b = 0; b < 16 + unroll_guard; b++) begin
      csr_write(AddrMaintArg, 32'hA5C3_5A3C ^ 32'(b * 32'h0101_0101), 4'(b));
      csr_check(AddrMaintArg);
    end
    csr_write(AddrMaintArg, 32'hffff_ffff, 4'b0001);
    csr_write(AddrMaintArg, 32'h0000_0000, 4'b0000);
    csr_check(AddrMaintArg);
    csr_write(AddrThrottle, 32'h0000_0000, 4'b0010);
    csr_check(AddrThrottle);
    csr_write(AddrThrottle, 32'h0f07_1f01, 4'b1100);
    csr_check(AddrThrottle);
    csr_write(AddrTableBaseLo, 32'hffff_ffff, 4'b0110);
    csr_check(AddrTableBaseLo);
    for (int c = 0; c < NumCores + unroll_guard; c++) begin
      csr_write(core_addr(c, OffRingBaseLo), $urandom, 4'($urandom));
      csr_write(core_addr(c, OffRingBaseHi), $urandom, 4'($urandom));
      csr_write(core_addr(c, OffCoreCtrl), 32'h0000_0113, 4'b0001);
      csr_check(core_addr(c, OffCoreCtrl));
      csr_write(core_addr(c, OffCoreCtrl), 32'h0000_0100, 4'b0010);
      csr_check(core_addr(c, OffCoreCtrl));
    end
    step();
    check_outputs();
    check_all_registers();
  endtask

  // --------------------------------------------------------------------------
  // Unmapped addresses
  // --------------------------------------------------------------------------

  task automatic test_unmapped();
    logic [15:0] addr;
    logic [31:0] data;
    int          unmapped_seen;
    int          iterations;
    if (!$value$plusargs("ITER=%d", iterations)) iterations = 600;
    unmapped_seen = 0;
    for (int n = 0; n < iterations + unroll_guard; n++) begin
      case ($urandom % 4)
        0:       addr = 16'($urandom);
        1:       addr = 16'($urandom_range(0, 'h1ff));
        2:       addr = core_addr($urandom % 16, $urandom_range(0, 'hff));
        default: addr = 16'($urandom_range('h2000, 'hffff));
      endcase
      if (m.model_mapped(addr)) begin
        csr_check(addr);
      end else begin
        unmapped_seen++;
        csr_write(addr, $urandom, 4'($urandom));
        csr_read(addr, data);
      end
    end
    if (unmapped_seen < iterations / 4) m.fail("too few unmapped addresses drawn");
    step();
    check_outputs();
    check_all_registers();
  endtask

  // --------------------------------------------------------------------------
  // Invalidate-all, any pulse order
  // --------------------------------------------------------------------------

  task automatic test_inv_all();
    int base;
    bring_up(1'b0);
    csr_write(AddrIrqEnable, 32'h2);

    // Idle walk-done pulses
    pulse_walk(1'b1, 1'b1);
    step(2);
    csr_check(AddrMaintStatus);
    check_outputs();

    for (int order = 0; order < 4 + unroll_guard; order++) begin
      base = inv_all_pulses;
      csr_write(AddrMaintCmd, OpInvAll);
      m.check_eq("inv_all in the cycle after the write", maint.inv_all, 1);
      check_outputs();
      step();
      m.check_eq("inv_all second cycle", maint.inv_all, 0);
      csr_check(AddrMaintStatus);
      case (order)
        0: begin
          step(5);
          pulse_walk(1'b1, 1'b0);
          step(3);
          pulse_walk(1'b1, 1'b0);
          csr_check(AddrMaintStatus);
          check_outputs();
          pulse_walk(1'b0, 1'b1);
        end
        1: begin
          pulse_walk(1'b0, 1'b1);
          step(7);
          csr_check(AddrMaintStatus);
          pulse_walk(1'b1, 1'b0);
        end
        2: begin
          step(4);
          pulse_walk(1'b1, 1'b1);
        end
        default: begin
          // Both in adjacent cycles
          pulse_walk(1'b0, 1'b1);
          pulse_walk(1'b1, 1'b0);
        end
      endcase
      m.model_finish();
      step(2);
      check_outputs();
      csr_check(AddrMaintStatus);
      csr_check(AddrIrqStatus);
      m.check_eq("inv_all pulses", inv_all_pulses, base + 1);
      m.check_eq("irq after maint done", irq, 1);
      csr_write(AddrIrqStatus, 32'h2);
      step(2);
      m.check_eq("irq after clear", irq, 0);
      csr_write(AddrMaintStatus, 32'h2);
      csr_check(AddrMaintStatus);
      check_outputs();
    end
    check_all_registers();
  endtask

  // --------------------------------------------------------------------------
  // Commands written while another runs
  // --------------------------------------------------------------------------

  task automatic test_reject();
    int base_inv;
    int base_flush;
    bring_up(1'b1);
    base_inv   = inv_all_pulses;
    base_flush = flush_start_pulses;
    csr_write(AddrMaintArg, 32'h0003_0007);
    csr_write(AddrMaintCmd, OpFlushAsid);
    step();
    csr_write(AddrMaintCmd, OpInvAll);
    csr_write(AddrMaintCmd, OpDrain | (1 << 8));
    csr_write(AddrMaintCmd, OpFlushVmid);
    csr_check(AddrMaintStatus);
    check_outputs();
    m.check_eq("flush held", maint.flush, 1);
    m.check_eq("flush asid kept", maint.flush_use_asid, 1);
    m.check_eq("flush vmid not used", maint.flush_use_vmid, 0);
    csr_write(AddrMaintStatus, 32'h4);
    csr_check(AddrMaintStatus);

    // Op none, also busy
    csr_write(AddrMaintCmd, 32'h0000_0f00);
    csr_check(AddrMaintStatus);
    pulse_walk(1'b1, 1'b0);
    step(2);
    csr_check(AddrMaintStatus);
    pulse_walk(1'b0, 1'b1);
    m.model_finish();
    step(2);
    csr_check(AddrMaintStatus);
    check_outputs();

    // Rejected commands while idle
    csr_write(AddrMaintCmd, 32'h6);
    csr_check(AddrMaintStatus);
    csr_write(AddrMaintStatus, 32'h4);
    csr_write(AddrMaintCmd, 32'h7);
    csr_check(AddrMaintStatus);
    csr_write(AddrMaintStatus, 32'h4);
    csr_write(AddrMaintCmd, OpInvAll, 4'b1110);
    csr_check(AddrMaintStatus);
    for (int c = NumCores; c < 16 + unroll_guard; c++) begin
      csr_write(AddrMaintCmd, OpDrain | (c << 8));
      csr_check(AddrMaintStatus);
      csr_write(AddrMaintStatus, 32'h4);
    end
    step(2);
    m.check_eq("inv_all pulses", inv_all_pulses, base_inv);
    m.check_eq("flush_start pulses", flush_start_pulses, base_flush + 1);
    check_outputs();
    check_all_registers();
  endtask

  // --------------------------------------------------------------------------
  // Flush by ASID and VMID
  // --------------------------------------------------------------------------

  task automatic test_flush();
    logic [31:0] arg;
    int          base;
    bring_up(1'b1);
    for (int n = 0; n < 6 + unroll_guard; n++) begin
      int op;
      op   = OpFlushAsid + (n % 3);
      arg  = $urandom;
      base = flush_start_pulses;
      csr_write(AddrMaintArg, arg);
      csr_write(AddrMaintCmd, op);
      m.check_eq("flush_start", maint.flush_start, 1);
      m.check_eq("flush", maint.flush, 1);
      m.check_eq("flush asid", maint.flush_asid, arg[15:0]);
      m.check_eq("flush vmid", maint.flush_vmid, arg[31:16]);
      m.check_eq("flush_use_asid", maint.flush_use_asid, op != OpFlushVmid);
      m.check_eq("flush_use_vmid", maint.flush_use_vmid, op != OpFlushAsid);
      check_outputs();
      step();
      m.check_eq("flush_start second cycle", maint.flush_start, 0);
      csr_write(AddrMaintArg, ~arg);
      m.check_eq("flush asid held", maint.flush_asid, arg[15:0]);
      m.check_eq("flush vmid held", maint.flush_vmid, arg[31:16]);
      pulse_walk(1'b0, 1'b1, n % 2 == 1);
      step(3);
      m.check_eq("flush after ifl walk", maint.flush, 1);
      csr_check(AddrMaintStatus);
      pulse_walk(1'b1, 1'b0);
      m.model_finish(n % 2 == 1);
      m.check_eq("flush after idx walk", maint.flush, 0);
      step(2);
      csr_check(AddrMaintStatus);
      m.check_eq("flush_start pulses", flush_start_pulses, base + 1);
      check_outputs();
      clear_done();
    end
    check_all_registers();
  endtask

  // --------------------------------------------------------------------------
  // Drain and its release
  // --------------------------------------------------------------------------

  task automatic test_drain();
    int k;
    int other;
    bring_up(1'b1);
    for (int n = 0; n < 4 + unroll_guard; n++) begin
      k     = $urandom % NumCores;
      other = (k + 1) % NumCores;
      csr_write(AddrMaintCmd, OpDrain | (k << 8));
      check_outputs();

      // Other core's drain-done
      drain_done[other] = 1'b1;
      step(3);
      drain_done[other] = 1'b0;
      csr_check(AddrMaintStatus);

      // Early re-enable keeps drain
      csr_write(core_addr(k, OffCoreCtrl), 32'h0000_0111);
      step();
      check_outputs();

      drain_done[k] = 1'b1;
      step();
      finish_drain(k);

      // Ring writes keep drain
      csr_write(core_addr(k, OffRingBaseLo), $urandom);
      csr_write(core_addr(k, OffRingSize), $urandom_range(6, 24));
      csr_write(core_addr(k, OffCoreCtrl), 32'h0000_0011);
      step();
      check_outputs();
      csr_check(core_addr(k, OffCoreStatus));

      // Drained core drains at once
      if (n == 2) begin
        csr_write(AddrMaintCmd, OpDrain | (k << 8));
        step(2);
        m.model_finish();
        step();
        check_outputs();
        csr_check(AddrMaintStatus);
      end

      // rec_enable releases drain
      csr_write(core_addr(k, OffCoreCtrl), 32'h0000_0111);
      step();
      check_outputs();
      drain_done[k] = 1'b0;
      csr_check(AddrMaintStatus);
      csr_check(core_addr(k, OffCoreStatus));
      clear_done();
    end

    // Two cores drained at once
    if (NumCores > 1) begin
      csr_write(AddrMaintCmd, OpDrain | (0 << 8));
      drain_done[0] = 1'b1;
      step(2);
      m.model_finish();
      csr_write(AddrMaintCmd, OpDrain | (1 << 8));
      drain_done[1] = 1'b1;
      step(2);
      m.model_finish();
      step();
      check_outputs();
      csr_check(AddrMaintStatus);
      csr_write(core_addr(1, OffCoreCtrl), 32'h0000_0111);
      step();
      check_outputs();
      drain_done[1] = 1'b0;
      csr_check(AddrMaintStatus);
    end
    check_all_registers();
  endtask

  // --------------------------------------------------------------------------
  // Ring writes during history reads
  // --------------------------------------------------------------------------

  // A ring-register write completes in the first access cycle after a cycle
  // with no history read of its ring in progress. The ring is held from the
  // cycle after the first access cycle until the cycle after the write
  // lands, and while the core is drained.
  task automatic held_ring_write(int k, int offset, logic [31:0] data, int busy_cycles);
    int          waits;
    logic [15:0] addr;
    bit          busy_before;
    addr = core_addr(k, offset);
    if (busy_cycles > 0) hist_busy[k] = 1'b1;
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = 1'b1;
    apb_req.paddr   = addr;
    apb_req.pwdata  = data;
    apb_req.pstrb   = 4'hf;
    apb_req.pprot   = 3'($urandom);
    step();
    apb_req.penable = 1'b1;
    #7;
    if (apb_rsp.pready) m.fail("PREADY in the first access cycle");
    if (ring_hold[k] !== m.m_drained[k]) m.fail("ring held before the first access cycle ended");
    busy_before = hist_busy[k];
    step();
    waits = 1;
    forever begin
      #7;
      if (ring_hold[k] !== 1'b1) m.fail($sformatf("ring %0d not held during its write", k));
      for (int c = 0; c < NumCores + unroll_guard; c++) begin
        if ((c != k) && (ring_hold[c] !== m.m_drained[c])) begin
          m.fail($sformatf("ring %0d held by a write to ring %0d", c, k));
        end
      end
      if (apb_rsp.pready !== !busy_before) begin
        m.fail($sformatf(
               "PREADY %b after a cycle with reads in progress %b, wait %0d",
               apb_rsp.pready,
               busy_before,
               waits
               ));
      end
      if (apb_rsp.pready) break;
      check_outputs();
      busy_before = hist_busy[k];
      step();
      waits++;
      if (waits >= busy_cycles) hist_busy[k] = 1'b0;
      if (waits > busy_cycles + 4) begin
        m.fail("held write never completed");
        break;
      end
    end
    if (apb_rsp.pslverr) m.fail("PSLVERR on a ring write");
    step();
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
    m.model_write(addr, data, 4'hf);
    #1;
    if (ring_hold[k] !== 1'b1) m.fail("ring hold ended in the cycle the write landed");
    step();
    #1;
    if (ring_hold[k] !== m.m_drained[k]) m.fail("ring hold did not end after the write");
    check_outputs();
  endtask

  task automatic test_ring_hold();
    int k;
    int offset;
    int busy_cycles;
    bring_up(1'b1);
    for (int n = 0; n < 20 + unroll_guard; n++) begin
      k           = $urandom % NumCores;
      offset      = (n % 3 == 0) ? OffRingBaseLo : (n % 3 == 1) ? OffRingBaseHi : OffRingSize;
      busy_cycles = (n < 3) ? n : $urandom_range(0, 20);

      // Other rings never hold
      for (int c = 0; c < NumCores + unroll_guard; c++) hist_busy[c] = (c != k) && ($urandom % 2);
      held_ring_write(k, offset, $urandom, busy_cycles);
      hist_busy    = '0;

      // Reads and other registers
      hist_busy[k] = 1'b1;
      csr_check(core_addr(k, offset));
      csr_write(core_addr(k, OffCoreCtrl), 32'h0000_0111);
      check_outputs();
      hist_busy[k] = 1'b0;
    end

    // Drain waits for ring reads
    for (int n = 0; n < 3 + unroll_guard; n++) begin
      k = $urandom % NumCores;
      csr_write(AddrMaintCmd, OpDrain | (k << 8));
      #1;
      if (ring_hold[k] !== 1'b1) m.fail("ring not held while its core drains");
      hist_busy[k]  = 1'b1;
      drain_done[k] = 1'b1;
      step(8);
      csr_check(AddrMaintStatus);
      csr_check(core_addr(k, OffCoreStatus));
      hist_busy[k] = 1'b0;
      step();
      finish_drain(k);

      // Drained ring stays held
      held_ring_write(k, OffRingBaseLo, $urandom, 0);
      held_ring_write(k, OffRingSize, $urandom_range(6, 24), 5);
      if (ring_hold[k] !== 1'b1) m.fail("drained ring not held");
      csr_write(core_addr(k, OffCoreCtrl), 32'h0000_0111);
      step();
      #1;
      if (ring_hold[k] !== 1'b0) m.fail("ring still held after the drain was released");
      drain_done[k] = 1'b0;
      check_outputs();
      clear_done();
    end
    check_all_registers();
  endtask

  // --------------------------------------------------------------------------
  // Error log and interrupt
  // --------------------------------------------------------------------------

  task automatic test_errors();
    int cores[4];
    bring_up(1'b1);
    for (int i = 0; i < 4 + unroll_guard; i++) cores[i] = $urandom % NumCores;

    inject_error(cores[0], 46'($urandom) << 14 | 46'($urandom), 3'($urandom));
    step(2);
    check_outputs();
    csr_check(AddrErrStatus);
    csr_check(AddrErrAddrLo);
    csr_check(AddrErrAddrHi);
    csr_check(AddrIrqStatus);
    csr_check(core_addr(cores[0], OffCoreStatus));
    csr_check(core_addr(cores[0], OffCoreCtrl));

    // Second error overflows
    inject_error(cores[1], {14'h3fff, 32'($urandom)}, 3'($urandom));
    step(2);
    check_outputs();
    csr_check(AddrErrStatus);
    csr_check(AddrErrAddrLo);
    csr_check(AddrErrAddrHi);

    // Interrupt follows the enable
    csr_write(AddrIrqEnable, 32'h2);
    step(2);
    check_outputs();
    csr_write(AddrIrqEnable, 32'h1);
    step(2);
    check_outputs();
    m.check_eq("irq with error enabled", irq, 1);

    // Valid clear, overflow kept
    csr_write(AddrErrStatus, 32'h1);
    csr_check(AddrErrStatus);
    inject_error(cores[2], {14'h1234, 32'($urandom)}, 3'($urandom));
    step(2);
    csr_check(AddrErrStatus);
    csr_check(AddrErrAddrLo);
    csr_check(AddrErrAddrHi);
    csr_write(AddrErrStatus, 32'h3, 4'b0000);
    csr_check(AddrErrStatus);
    csr_write(AddrErrStatus, 32'h3);
    csr_check(AddrErrStatus);

    // Errors in consecutive cycles
    err.valid = 1'b1;
    err.core  = 4'(cores[3]);
    err.addr  = 46'h1;
    err.kind  = ErrIdxWriteDec;
    m.model_error(cores[3], 46'h1, 3'(ErrIdxWriteDec));
    step();
    err.core = 4'((cores[3] + 1) % NumCores);
    err.addr = 46'h2;
    m.model_error((cores[3] + 1) % NumCores, 46'h2, 3'(ErrIdxWriteDec));
    step();
    err = '0;
    step(2);
    check_outputs();
    csr_check(AddrErrStatus);
    csr_check(AddrErrAddrLo);

    // Table-walk error disables nothing
    csr_write(AddrErrStatus, 32'h3);
    inject_error(cores[0], {14'h0abc, 32'($urandom)}, 3'(ErrIdxReadSlv), 2'd3);
    step(2);
    check_outputs();
    csr_check(AddrErrStatus);
    csr_check(AddrErrAddrLo);
    csr_check(core_addr(cores[0], OffCoreCtrl));
    csr_check(core_addr(cores[0], OffCoreStatus));
    csr_write(AddrErrStatus, 32'h3);
    inject_error(cores[1], 46'h40, 3'(ErrIdxWriteSlv), 2'd2);
    step(2);
    csr_check(AddrErrStatus);

    // Error of absent core
    if (NumCores < 16) begin
      inject_error(15, 46'h3ff_0000_0040, 3'(ErrHistReadDec));
      step(2);
      check_outputs();
    end

    // Interrupt clear, then re-enable recording
    csr_write(AddrIrqStatus, 32'h1);
    step(2);
    check_outputs();
    m.check_eq("irq after clear", irq, 0);
    for (int i = 0; i < 4 + unroll_guard; i++) begin
      csr_write(core_addr(cores[i], OffCoreCtrl), 32'h0000_0111);
      step();
      check_outputs();
      csr_check(core_addr(cores[i], OffCoreStatus));
    end
    step(4);
    check_all_registers();
  endtask

  // --------------------------------------------------------------------------
  // Counters and wrapping
  // --------------------------------------------------------------------------

  task automatic test_counters();
    int steps[4] = '{1, 2, 3, 7};
    for (int s = 0; s < 4 + unroll_guard; s++) begin
      repeat (150 + unroll_guard) drive_events(steps[s]);
      clear_events();
      step(3);
      check_all_registers();
    end

    // Late from two sources
    for (int c = 0; c < NumCores + unroll_guard; c++) begin
      pbuf_cnt[c].late = 2'd2;
      str_cnt[c].late  = 1'b1;
    end
    pfq_err_cnt.stray = 2'd3;
    mif_err_cnt.stray = 2'd3;

    // Every core's pending mark dropped in one cycle
    hwc_cnt.marks_dropped = $bits(hwc_cnt.marks_dropped)'(MaxCores);
    repeat (40 + unroll_guard) account_and_step();
    clear_events();
    step(3);
    check_all_registers();

    // Starved runs, 21 cycles
    begin
      int          runs                               [       4] = '{1, 2, 5, 13};
      int          starved_core = $urandom % NumCores;
      logic [31:0] first_count                        [MaxCores];
      logic [31:0] last_count;
      for (int c = 0; c < NumCores + unroll_guard; c++) begin
        csr_read(core_addr(c, OffHistStarved), first_count[c]);
      end
      for (int r = 0; r < 4 + unroll_guard; r++) begin
        str_cnt[starved_core].starved = 1'b1;
        repeat (runs[r] + unroll_guard) account_and_step();
        str_cnt[starved_core].starved = 1'b0;
        repeat (3 + unroll_guard) account_and_step();
      end
      step(3);
      for (int c = 0; c < NumCores + unroll_guard; c++) begin
        csr_read(core_addr(c, OffHistStarved), last_count);
        m.check_eq($sformatf("HIST_STARVED[%0d] rise", c), last_count - first_count[c],
                   (c == starved_core) ? 32'd21 : 32'd0);
      end
      check_all_registers();
    end

    // Preset near top, wrap
    for (int c = 0; c < NumCores + unroll_guard; c++) begin
      for (int i = 0; i < CoreCnts + unroll_guard; i++) begin
        m.m_core_cnt[c][i]             = 32'hffff_ffff - 32'($urandom_range(0, 40));
        u_dut.u_cnt.core_count_q[c][i] = m.m_core_cnt[c][i];
      end
    end
    for (int i = 0; i < GlobalCnts + unroll_guard; i++) begin
      m.m_global_cnt[i]             = 32'hffff_ffff - 32'($urandom_range(0, 40));
      u_dut.u_cnt.global_count_q[i] = m.m_global_cnt[i];
    end
    repeat (60 + unroll_guard) drive_events(3);
    clear_events();
    step(3);
    check_all_registers();
    for (int c = 0; c < NumCores + unroll_guard; c++) begin
      if (m.m_core_cnt[c][9] > 32'h1000_0000) m.fail("late counter did not wrap");
    end
  endtask

  // --------------------------------------------------------------------------
  // Ring reset pulses
  // --------------------------------------------------------------------------

  task automatic test_ring_reset();
    int          c;
    logic [31:0] data;
    int          iterations;
    if (!$value$plusargs("ITER=%d", iterations)) iterations = 300;
    bring_up(1'b1);
    for (int n = 0; n < iterations + unroll_guard; n++) begin
      c    = $urandom % NumCores;
      data = $urandom;
      case ($urandom % 5)
        0:       csr_write(core_addr(c, OffRingBaseLo), data, 4'($urandom));
        1:       csr_write(core_addr(c, OffRingBaseHi), data, 4'($urandom));
        2:       csr_write(core_addr(c, OffRingSize), data, 4'($urandom));
        3:       csr_write(core_addr(c, OffCoreStatus), data);
        default: csr_write(core_addr(c, OffCoreCtrl), data, 4'($urandom));
      endcase
      step();
      check_outputs();
    end
    check_all_registers();
  endtask

  // --------------------------------------------------------------------------
  // Reset in mid-traffic
  // --------------------------------------------------------------------------

  task automatic test_reset_midway();
    logic [31:0] data;
    logic        slverr;
    for (int round = 0; round < 3 + unroll_guard; round++) begin
      bring_up(round != 1);
      csr_write(AddrThrottle, 32'h0507_0c00);
      csr_write(AddrIrqEnable, 32'h3);
      csr_write(AddrMaintCmd, (round == 2) ? OpDrain : OpInvAll);
      inject_error(0, 46'h40, 3'(ErrHistWriteSlv));
      repeat (30 + round + unroll_guard) drive_events(3);

      // Reset with events driven
      #3;
      rst_ni = 1'b0;
      #1;
      m.check_eq("port_ready in reset", port_ready, 0);
      step();
      clear_events();
      step(2);
      rst_ni = 1'b1;
      m.model_reset();
      for (int c = 0; c < NumCores + unroll_guard; c++) ring_reset_pulses[c] = 0;
      inv_all_pulses     = 0;
      flush_start_pulses = 0;
      m.check_eq("port_ready in the first cycle", port_ready, 0);

      // Setup right after reset
      apb_transfer(1'b0, AddrId, '0, '0, data, slverr);
      m.check_eq("ID in the first access after reset", data, 32'h4450_4631);
      m.check_eq("PSLVERR in the first access after reset", slverr, 0);
      m.check_eq("port_ready after reset", port_ready, 1);
      check_outputs();
      m.check_eq("maint.flush after reset", maint.flush, 0);
      check_all_registers();
    end
  endtask

  // --------------------------------------------------------------------------
  // Throttle, pinned
  // --------------------------------------------------------------------------

  task automatic test_thr_pinned();
    logic [31:0] values[$];
    values = '{
        32'h0402_1081,
        32'h0507_10d1,
        32'h0400_1001,
        32'h0403_1101,
        32'h0406_11f1,
        32'h0401_1001
    };
    foreach (values[v]) begin
      csr_write(AddrThrottle, values[v]);
      check_outputs();
      for (int n = 0; n < 200 + unroll_guard; n++) begin
        drive_events(2);
        if (n % 20 == 0) check_outputs();
      end
      clear_events();
      step(5);
      check_outputs();
      for (int c = 0; c < NumCores + unroll_guard; c++) csr_check(core_addr(c, OffCoreStatus));
    end
  endtask

  // --------------------------------------------------------------------------
  // Throttle, adaptive windows
  // --------------------------------------------------------------------------

  // Throttle traffic, one cycle
  task automatic drive_thr(int issue_rate, int used_rate, int late_rate, int evict_rate);
    clear_events();
    for (int c = 0; c < NumCores + unroll_guard; c++) begin
      int issued;
      issued = 0;
      for (int k = 0; k < 2 + unroll_guard; k++) if ($urandom_range(1, 100) <= issue_rate) issued++;
      pfq_core_cnt[c].issued = 2'(issued);
      for (int k = 0; k < issued + unroll_guard; k++) begin
        if ($urandom_range(1, 100) <= used_rate) pbuf_cnt[c].used++;
        if ($urandom_range(1, 100) <= late_rate) pbuf_cnt[c].late++;
        if ($urandom_range(1, 100) <= evict_rate) pbuf_cnt[c].evicted++;
      end
      if ($urandom_range(1, 100) <= late_rate / 2) str_cnt[c].late = 1'b1;
    end
    account_and_step();
  endtask

  task automatic test_thr_adaptive();
    int profile;
    int segments;
    if (!$value$plusargs("ITER=%d", segments)) segments = 60;

    // Unpinned from the reset values
    csr_write(AddrThrottle, 32'h0402_0080);
    check_outputs();

    // Saturate upward: accurate and late
    for (int n = 0; n < 12 * 64 + unroll_guard; n++) drive_thr(100, 100, 60, 0);
    clear_events();
    step(6);
    check_outputs();
    for (int c = 0; c < NumCores + unroll_guard; c++)
      m.check_eq("lookahead at the top", lookahead[c], 16);

    // Saturate downward: inaccurate
    for (int n = 0; n < 20 * 64 + unroll_guard; n++) drive_thr(100, 0, 0, 50);
    clear_events();
    step(6);
    check_outputs();
    for (int c = 0; c < NumCores + unroll_guard; c++) begin
      m.check_eq("lookahead at the bottom", lookahead[c], 1);
      m.check_eq("sample_exp at the top", sample_exp[c], 7);
    end

    // Random profiles and limits
    for (int s = 0; s < segments + unroll_guard; s++) begin
      if (s % 5 == 0) begin
        csr_write(AddrThrLimits, {
                  12'b0,
                  4'($urandom_range(0, 8)),
                  4'b0,
                  4'($urandom_range(0, 8)),
                  4'b0,
                  4'($urandom_range(0, 8))
                  });
      end
      profile = $urandom % 4;
      repeat ($urandom_range(
          40, 300
      ) + unroll_guard) begin
        case (profile)
          0: drive_thr(80, 95, 40, 2);
          1: drive_thr(60, 10, 5, 40);
          2: drive_thr(70, 70, 10, 30);
          default:
          drive_thr($urandom_range(0, 100), $urandom_range(0, 100), $urandom_range(0, 100),
                    $urandom_range(0, 100));
        endcase
      end
      clear_events();
      step(6);
      check_outputs();
      csr_check(core_addr($urandom % NumCores, OffCoreStatus));
    end

    // Pin again, then unpin
    csr_write(AddrThrottle, 32'h0405_1031);
    check_outputs();
    repeat (200 + unroll_guard) drive_thr(90, 90, 50, 0);
    clear_events();
    csr_write(AddrThrottle, 32'h0405_0030);
    repeat (200 + unroll_guard) drive_thr(90, 90, 50, 0);
    clear_events();
    step(6);
    check_outputs();

    for (int i = 0; i < 4 + unroll_guard; i++) begin
      $display("throttle decisions of kind %0d: %0d", i, m.t_branch[i]);
      if (m.t_branch[i] == 0) m.fail($sformatf("throttle decision kind %0d never taken", i));
    end
  endtask

  // --------------------------------------------------------------------------
  // Writes meeting hardware events
  // --------------------------------------------------------------------------

  // The write takes effect first, then the event. An error of a core wins over
  // a write of its rec_enable, and then no ring reset pulses.
  task automatic write_with_error(logic [15:0] addr, logic [31:0] data, int core,
                                  logic [45:0] err_addr);
    int resets_before;
    hook_err.valid = 1'b1;
    hook_err.core  = 4'(core);
    hook_err.addr  = err_addr;
    hook_err.kind  = ErrHistWriteSlv;
    resets_before  = (core < NumCores) ? m.m_ring_resets[core] : 0;
    csr_write(addr, data);
    m.model_error(core, err_addr, 3'(ErrHistWriteSlv));
    if (core < NumCores) m.m_ring_resets[core] = resets_before;
    step(2);
    check_outputs();
  endtask

  task automatic test_same_cycle();
    int k;
    bring_up(1'b1);
    k = $urandom % NumCores;

    // Log clear and new error
    inject_error(k, 46'h100, 3'(ErrHistReadSlv));
    write_with_error(AddrErrStatus, 32'h1, (k + 1) % NumCores, 46'h200);
    csr_check(AddrErrStatus);
    csr_check(AddrErrAddrLo);

    // Overflow clear while valid
    write_with_error(AddrErrStatus, 32'h2, k, 46'h300);
    csr_check(AddrErrStatus);
    csr_check(AddrErrAddrLo);

    // Interrupt clear and error
    csr_write(AddrIrqEnable, 32'h1);
    write_with_error(AddrIrqStatus, 32'h1, k, 46'h400);
    csr_check(AddrIrqStatus);
    m.check_eq("irq after clear with a new error", irq, 1);

    // Re-enable, same-core error
    csr_write(core_addr(k, OffCoreCtrl), 32'h0000_0111);
    step();
    check_outputs();
    csr_write(core_addr(k, OffCoreCtrl), 32'h0000_0011);
    step();
    write_with_error(core_addr(k, OffCoreCtrl), 32'h0000_0111, k, 46'h500);
    csr_check(core_addr(k, OffCoreCtrl));
    csr_check(core_addr(k, OffCoreStatus));

    // Re-enable, other-core error
    if (NumCores > 1) begin
      write_with_error(core_addr(k, OffCoreCtrl), 32'h0000_0111, (k + 1) % NumCores, 46'h600);
      csr_check(core_addr(k, OffCoreCtrl));
    end

    // Flush left done
    csr_write(AddrMaintCmd, OpFlushBoth);
    step();
    pulse_walk(1'b1, 1'b1);
    m.model_finish();

    // Pulses with command write
    hook_idx_walk = 1'b1;
    hook_ifl_walk = 1'b1;
    csr_write(AddrMaintCmd, OpInvAll);
    step(3);
    csr_check(AddrMaintStatus);
    check_outputs();

    // Done clear at finish
    pulse_walk(1'b1, 1'b0);
    hook_ifl_walk = 1'b1;
    csr_write(AddrMaintStatus, 32'h2);
    m.model_finish();
    step(2);
    csr_check(AddrMaintStatus);
    check_outputs();
    check_all_registers();
  endtask

  // --------------------------------------------------------------------------
  // APB transfers set up around the release of the reset
  // --------------------------------------------------------------------------

  // Cycle 0 ends with the first edge at which the block's reset input is
  // sampled high, and the synchronizer holds the registers in reset through
  // cycle 1. A transfer set up in cycle 0, 1 or 2 completes in cycle 4 at its
  // own address, and one set up in cycle 3 in cycle 5. PREADY is low before.
  task automatic reset_window_transfer(int setup_cycle, bit write, logic [15:0] addr,
                                       logic [31:0] wdata);
    int          done_cycle;
    int          expected_done;
    logic [31:0] rdata;
    logic        slverr;
    string       what;
    what = $sformatf("%s 0x%04h set up in cycle %0d", write ? "write" : "read", addr, setup_cycle);

    // Reset through the synchronizer, then release one unit after an edge
    rst_raw_n = 1'b0;
    #1;
    sync_reset_on = 1'b1;
    #1;
    m.check_eq({what, ": block reset"}, dut_rst_n, 0);
    step(3);
    rst_raw_n = 1'b1;
    m.model_reset();
    inv_all_pulses     = 0;
    flush_start_pulses = 0;
    for (int c = 0; c < NumCores + unroll_guard; c++) ring_reset_pulses[c] = 0;

    // Cycle 0 starts here
    expected_done = (setup_cycle <= 2) ? 4 : setup_cycle + 2;
    done_cycle    = -1;
    rdata         = '0;
    slverr        = 1'b1;
    for (int n = 0; n < 12 + unroll_guard; n++) begin
      if (n == setup_cycle) begin
        apb_req.psel    = 1'b1;
        apb_req.penable = 1'b0;
        apb_req.pwrite  = write;
        apb_req.paddr   = addr;
        apb_req.pwdata  = write ? wdata : 32'($urandom);
        apb_req.pstrb   = write ? 4'hf : 4'h0;
        apb_req.pprot   = 3'($urandom);
      end else if (n > setup_cycle) begin
        apb_req.penable = 1'b1;
      end
      #7;
      if (apb_rsp.pready) begin
        done_cycle = n;
        rdata      = apb_rsp.prdata;
        slverr     = apb_rsp.pslverr;
      end
      step();
      if (done_cycle >= 0) break;
    end
    apb_req = '0;
    m.check_eq({what, ": completion cycle"}, done_cycle, expected_done);
    m.check_eq({what, ": PSLVERR"}, slverr, 0);
    if (write) begin
      m.model_write(addr, wdata, 4'hf);
    end else begin
      m.check_eq({what, ": read data"}, rdata, m.model_value(addr));
    end
    csr_check(addr);
    check_outputs();
  endtask

  task automatic test_reset_window();
    for (int setup = 0; setup < 4 + unroll_guard; setup++) begin
      reset_window_transfer(setup, 1'b0, AddrTableSize, '0);
      reset_window_transfer(setup, 1'b1, AddrCtrl, 32'h1);
      reset_window_transfer(setup, 1'b0, AddrBuild, '0);
      reset_window_transfer(setup, 1'b1, AddrMaintArg, 32'($urandom));
    end
  endtask

  // --------------------------------------------------------------------------
  // Dispatch
  // --------------------------------------------------------------------------

  task automatic run_test(string name);
    case (name)
      "reset_values":             test_reset_values();
      "reset_values_seed_maple":  test_reset_values();
      "reset_values_seed_linden": test_reset_values();
      "rw_regs":                  test_rw_regs();
      "pstrb":                    test_pstrb();
      "unmapped":                 test_unmapped();
      "inv_all":                  test_inv_all();
      "reject":                   test_reject();
      "flush":                    test_flush();
      "drain":                    test_drain();
      "ring_hold":                test_ring_hold();
      "errors":                   test_errors();
      "counters":                 test_counters();
      "ring_reset":               test_ring_reset();
      "reset_midway":             test_reset_midway();
      "thr_pinned":               test_thr_pinned();
      "thr_adaptive":             test_thr_adaptive();
      "same_cycle":               test_same_cycle();
      "reset_window":             test_reset_window();
      default:                    m.fail($sformatf("unknown test %s", name));
    endcase
  endtask

  initial begin
    string test;
    int    seed;
    unroll_guard  = 0;
    m             = new(Cfg);
    active        = active_from_args();
    cycle         = 0;
    rst_ni        = 1'b0;
    sync_reset_on = 1'b0;
    hook_err      = '0;
    hook_idx_walk = 1'b0;
    hook_ifl_walk = 1'b0;
    idle_inputs();
    m.model_reset();
    if (active) begin
      if (!$value$plusargs("TEST=%s", test)) test = "reset_values";
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 200000;
      void'($urandom(seed));
      if (test.len() > 6 && test.substr(test.len() - 6, test.len() - 1) == "_small") begin
        test = test.substr(0, test.len() - 7);
      end
      $display("tb_csr: %s build, test %s, seed %0d", EnvName, test, seed);
      reset_dut();
      run_test(test);
      step(4);
      if (m.errors != 0) $fatal(1, "%0d errors", m.errors);
      $display("TEST PASSED");
      clock_run = 1'b0;
    end
  end

endmodule
