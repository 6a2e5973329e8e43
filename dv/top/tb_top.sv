// ============================================================================
// tb_top.sv : Downpour-PF top-level testbench
// ============================================================================

module tb_top
  import dpf_pkg::*;
  import tb_pkg::*;
  import tb_ref_pkg::*;
  import tb_l1_pkg::*;
#(
  parameter int unsigned Build = 1
);

  localparam dpf_cfg_t Cfg = (Build == 1) ? SmallCfg :
                             (Build == 2) ? MidCfg   :
                             (Build == 3) ? WideCfg  : DefaultCfg;
  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned BankLines = Cfg.PbufLines / 2;

  // Metadata and data regions
  localparam phys_addr_t TableBase = 46'h0001_0000_0000;
  localparam phys_addr_t RingRegion = 46'h0002_0000_0000;
  localparam phys_addr_t RingStride = 46'h0000_1000_0000;
  localparam line_addr_t DataRegion = 40'h00_0100_0000;

  // ==========================================================================
  // Clock, reset and ports
  // ==========================================================================

  // Reset falls at time 0 so the asynchronous reset reaches every flop before the first edge
  logic                          clk = 1'b0;
  logic                          rst_ni = 1'b1;

  lookup_req_t [   NumCores-1:0] lookup_req;
  logic        [   NumCores-1:0] lookup_ready;
  lookup_rsp_t [   NumCores-1:0] lookup_rsp;
  retire_req_t [   NumCores-1:0] retire_req;
  logic        [   NumCores-1:0] retire_ready;
  hint_req_t   [   NumCores-1:0] hint_req;
  logic        [   NumCores-1:0] hint_ready;
  snoop_req_t                    snoop_req;
  logic                          snoop_ready;
  logic                          snoop_ack;
  llc_req_t    [NumLlcPorts-1:0] llc_req;
  llc_rsp_t    [NumLlcPorts-1:0] llc_rsp;
  llc_rsp_t    [NumLlcPorts-1:0] llc_rsp_model;
  axi_req_t                      axi_req;
  axi_rsp_t                      axi_rsp;
  apb_req_t                      apb_req;
  apb_rsp_t                      apb_rsp;
  logic                          irq;

  // Stray response injection, one cycle on one port
  llc_rsp_t                      stray_rsp;
  int                            stray_port = -1;

  // The clock stops after the verdict so the run ends with it as the last line
  bit                            clock_run = 1'b1;

  initial begin
    while (clock_run) #1 clk = ~clk;
  end

  // A reset synchronizer that starts low gives the flops behind it no falling
  // reset edge, so the simulator resets them only at the first clock edge.
  // Assertions stay off until that edge has passed.
  initial begin
    $assertoff;
    @(negedge clk);
    $asserton;
  end

  // Cycle count moves on the falling edge so every rising-edge block sees one value
  always @(negedge clk) cycle++;

  longint unsigned watchdog_limit = 200_000;
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("[%0d] ERROR: watchdog, test %s ran past %0d cycles", cycle, test_name,
               watchdog_limit);
      $fatal(1, "TEST FAILED");
    end
  end

  dpf_top #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_ni),
    .lookup_req_i  (lookup_req),
    .lookup_ready_o(lookup_ready),
    .lookup_rsp_o  (lookup_rsp),
    .retire_req_i  (retire_req),
    .retire_ready_o(retire_ready),
    .hint_req_i    (hint_req),
    .hint_ready_o  (hint_ready),
    .snoop_req_i   (snoop_req),
    .snoop_ready_o (snoop_ready),
    .snoop_ack_o   (snoop_ack),
    .llc_req_o     (llc_req),
    .llc_rsp_i     (llc_rsp),
    .axi_req_o     (axi_req),
    .axi_rsp_i     (axi_rsp),
    .apb_req_i     (apb_req),
    .apb_rsp_o     (apb_rsp),
    .irq_o         (irq)
  );

  // ==========================================================================
  // Peers and checkers
  // ==========================================================================

  tb_llc #(
    .NumCores  (NumCores),
    .LlcCredits(Cfg.LlcCredits)
  ) u_llc (
    .clk_i        (clk),
    .rst_ni       (rst_ni),
    .llc_req_i    (llc_req),
    .llc_rsp_o    (llc_rsp_model),
    .snoop_req_o  (snoop_req),
    .snoop_ready_i(snoop_ready),
    .snoop_ack_i  (snoop_ack)
  );

  // Number of the current cycle after a reset release, counted here and not taken from the
  // block. It is updated after each edge, so an edge sees the number of the cycle it ends.
  localparam int unsigned ReleaseCycleLimit = 15;
  int unsigned release_cycle;

  always @(posedge clk) begin
    if (rst_ni !== 1'b1) release_cycle <= 0;
    else if (release_cycle < ReleaseCycleLimit) release_cycle <= release_cycle + 1;
  end

  // Stray responses on both ports in the first accepting cycle after a reset
  bit stray_at_first_ready;

  always_comb begin
    llc_rsp = llc_rsp_model;
    if (stray_port >= 0 && !llc_rsp_model[stray_port].valid) begin
      llc_rsp[stray_port].valid  = 1'b1;
      llc_rsp[stray_port].id     = stray_rsp.id;
      llc_rsp[stray_port].poison = 1'b0;
      llc_rsp[stray_port].data   = stray_rsp.data;
    end
    if (stray_at_first_ready && rst_ni === 1'b1 && release_cycle == FirstAcceptCycle) begin
      for (int p = 0; p < NumLlcPorts; p++) begin
        llc_rsp[p].valid  = 1'b1;
        llc_rsp[p].id     = stray_rsp.id;
        llc_rsp[p].poison = 1'b0;
        llc_rsp[p].data   = stray_rsp.data;
      end
    end
  end

  tb_axi_mem u_axi_mem (
    .clk_i    (clk),
    .rst_ni   (rst_ni),
    .axi_req_i(axi_req),
    .axi_rsp_o(axi_rsp)
  );

  tb_axi_check #(
    .MaxReads (Cfg.AxiReadIds),
    .MaxWrites(Cfg.AxiWriteIds)
  ) u_axi_check (
    .clk_i    (clk),
    .rst_ni   (rst_ni),
    .axi_req_i(axi_req),
    .axi_rsp_i(axi_rsp)
  );

  tb_score #(
    .NumCores  (NumCores),
    .PbufLines (Cfg.PbufLines),
    .LlcCredits(Cfg.LlcCredits)
  ) u_score (
    .clk_i         (clk),
    .rst_ni        (rst_ni),
    .lookup_req_i  (lookup_req),
    .lookup_ready_i(lookup_ready),
    .lookup_rsp_i  (lookup_rsp),
    .retire_req_i  (retire_req),
    .retire_ready_i(retire_ready),
    .hint_req_i    (hint_req),
    .hint_ready_i  (hint_ready),
    .snoop_req_i   (snoop_req),
    .snoop_ready_i (snoop_ready),
    .snoop_ack_i   (snoop_ack),
    .llc_req_i     (llc_req),
    .llc_rsp_i     (llc_rsp),
    .axi_req_i     (axi_req),
    .apb_rsp_i     (apb_rsp),
    .irq_i         (irq)
  );

  // ==========================================================================
  // Core drivers
  // ==========================================================================

  typedef struct {
    bit              is_hint;
    bit              is_end;
    bit              retire;
    line_addr_t      addr;
    asid_t           asid;
    vmid_t           vmid;
    longint unsigned done;
  } commit_t;

  localparam longint unsigned NotDone = 64'hFFFF_FFFF_FFFF_FFFF;

  commit_t         commits    [NumCores] [$];
  int unsigned     answer_slot[NumCores] [$];
  int unsigned     commit_seq [NumCores];
  longint unsigned idle_until [NumCores];
  longint unsigned last_data  [NumCores];
  int unsigned     gap_cycles [NumCores];
  bit              lookup_wait[NumCores];

  for (genvar gc = 0; gc < NumCores; gc++) begin : g_core
    always @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        commits[gc].delete();
        answer_slot[gc].delete();
        commit_seq[gc]  = 0;
        idle_until[gc]  = 0;
        last_data[gc]   = 0;
        lookup_wait[gc] = 1'b0;
        core_busy[gc]   = 0;
        lookup_req[gc] <= '0;
        retire_req[gc] <= '0;
        hint_req[gc]   <= '0;
      end else begin
        lookup_req_t lk;
        retire_req_t rt;
        hint_req_t   hn;
        lk = lookup_req[gc];
        rt = retire_req[gc];
        hn = hint_req[gc];

        // Answers: a hit has its data now, a miss fetches the line itself
        if (lookup_rsp[gc].valid && answer_slot[gc].size() != 0) begin
          int unsigned     seq_no;
          longint unsigned done;
          seq_no = answer_slot[gc].pop_front();
          done   = lookup_rsp[gc].hit ? cycle : cycle + rand_range(demand_lat_min, demand_lat_max);
          foreach (commits[gc][i]) begin
            if (commits[gc][i].done == NotDone - seq_no) commits[gc][i].done = done;
          end
          if (done > last_data[gc] || last_data[gc] == NotDone) last_data[gc] = done;
        end

        // Lookup handshake
        if (lk.valid && lookup_ready[gc]) begin
          lk.valid        = 1'b0;
          lookup_wait[gc] = 1'b0;
        end

        // Commit order: retires and hints leave in program order
        if (rt.valid && retire_ready[gc]) begin
          rt.valid = 1'b0;
          void'(commits[gc].pop_front());
        end
        if (hn.valid && hint_ready[gc]) begin
          hn.valid = 1'b0;
          void'(commits[gc].pop_front());
        end
        if (!rt.valid && !hn.valid && commits[gc].size() != 0 && commits[gc][0].done <= cycle) begin
          if (commits[gc][0].is_hint) begin
            hn.valid  = 1'b1;
            hn.is_end = commits[gc][0].is_end;
          end else if (commits[gc][0].retire) begin
            rt.valid = 1'b1;
            rt.addr  = commits[gc][0].addr;
            rt.asid  = commits[gc][0].asid;
            rt.vmid  = commits[gc][0].vmid;
          end else begin
            void'(commits[gc].pop_front());
          end
        end

        // Next operation
        // A dependent access waits for the previous data plus its compute time
        if (!lk.valid && idle_until[gc] <= cycle && core_q[gc].size() != 0 &&
            !(core_q[gc][0].dep && (last_data[gc] == NotDone || answer_slot[gc].size() != 0 ||
                                    last_data[gc] + core_q[gc][0].count > cycle))) begin
          core_op_t op;
          commit_t  cm;
          op = core_q[gc].pop_front();
          if (op.kind == OpAccess || op.kind == OpLookup || op.kind == OpAccessFast)
            pop_access(gc, op);
          cm.is_hint = 1'b0;
          cm.is_end  = 1'b0;
          cm.retire  = 1'b0;
          cm.addr    = op.addr;
          cm.asid    = op.asid;
          cm.vmid    = op.vmid;
          cm.done    = cycle;
          case (op.kind)
            OpAccess, OpLookup, OpAccessFast: begin
              lk.valid = 1'b1;
              lk.addr  = op.addr;
              lk.asid  = op.asid;
              lk.vmid  = op.vmid;
              commit_seq[gc]++;
              answer_slot[gc].push_back(commit_seq[gc]);
              cm.retire = (op.kind != OpLookup);
              cm.done   = (op.kind == OpAccessFast) ? cycle : NotDone - commit_seq[gc];
              if (op.kind != OpAccessFast) last_data[gc] = NotDone;
              commits[gc].push_back(cm);
              if (!op.dep) idle_until[gc] = cycle + op.count;
            end
            OpRetire: begin
              cm.retire = 1'b1;
              commits[gc].push_back(cm);
              idle_until[gc] = cycle + op.count;
            end
            OpHintBegin, OpHintEnd: begin
              cm.is_hint = 1'b1;
              cm.is_end  = (op.kind == OpHintEnd);
              commits[gc].push_back(cm);
            end
            OpIdle:  idle_until[gc] = cycle + op.count;
            OpStore: home_write(op.addr, data_random(), core_mask_t'(1) << gc);
            OpL1Hit: begin
              if (op.dep) last_data[gc] = cycle + L1HitCycles;
              else idle_until[gc] = cycle + op.count;
            end
            default: ;
          endcase
        end

        core_busy[gc] = commits[gc].size() + answer_slot[gc].size() + (lk.valid ? 1 : 0) +
                        (idle_until[gc] > cycle ? 1 : 0);
        lookup_req[gc] <= lk;
        retire_req[gc] <= rt;
        hint_req[gc]   <= hn;
      end
    end
  end

  // ==========================================================================
  // APB master
  // ==========================================================================

  task automatic apb_access(input logic [15:0] addr, input bit write, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit slverr);
    int unsigned waits = 0;
    @(posedge clk);
    apb_req.paddr   <= addr;
    apb_req.pwrite  <= write;
    apb_req.pwdata  <= wdata;
    apb_req.pstrb   <= 4'hF;
    apb_req.pprot   <= 3'b000;
    apb_req.psel    <= 1'b1;
    apb_req.penable <= 1'b0;
    @(posedge clk);
    apb_req.penable <= 1'b1;
    do begin
      @(posedge clk);
      waits++;
      if (waits > 1000) begin
        tb_error($sformatf("APB access to %h never completed", addr));
        break;
      end
    end while (apb_rsp.pready !== 1'b1);
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    apb_req.psel    <= 1'b0;
    apb_req.penable <= 1'b0;
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
    bit slverr;
    apb_access(addr, 1'b0, '0, data, slverr);
    if (slverr) tb_error($sformatf("APB read of %h answered PSLVERR", addr));
  endtask

  // MARKS_DROPPED read just before the ring check, which needs it wherever region ends were
  // recorded. The history must be settled, so the read is made after the test's traffic.
  task automatic check_history_rings();
    logic [31:0] value;
    reg_read(RegMarksDropped, value);
    u_score.marks_dropped = longint'(value);
    u_score.check_rings(NumCores);
  endtask

  // --------------------------------------------------------------------------
  // Invalidate-all in the reference model
  // --------------------------------------------------------------------------

  // The model applies the command after the events of cycle w, the cycle the MAINT_CMD write
  // completes, and after those of cycle w+1. It does so on the falling edge, when the
  // scoreboard has taken the events of the cycle and none of the next.
  bit              inv_armed;
  int unsigned     inv_stage;
  int unsigned     inv_applied;
  longint unsigned inv_write_cycle;

  always @(posedge clk) begin
    if (rst_ni && inv_armed && apb_req.psel && apb_req.penable && apb_req.pwrite &&
        apb_rsp.pready === 1'b1 && apb_req.paddr == RegMaintCmd &&
        apb_req.pwdata[2:0] == 3'(OpInvAll)) begin
      inv_armed       = 1'b0;
      inv_write_cycle = cycle;
      inv_stage       = 1;
    end
  end

  always @(negedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_stage = 0;
    end else if (inv_stage == 1) begin
      model_inv_all_start(inv_write_cycle);
      inv_stage = 2;
    end else if (inv_stage == 2) begin
      model_inv_all_next();
      inv_stage = 0;
      inv_applied++;
    end
  end

  // Writes update the register shadow of the reference model
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
    logic        [31:0] unused;
    bit                 slverr;
    int unsigned        applied_before = inv_applied;
    int unsigned        waited = 0;
    if (addr == RegMaintCmd && data[2:0] == 3'(OpInvAll)) inv_armed = 1'b1;
    apb_access(addr, 1'b1, data, unused, slverr);
    if (slverr) tb_error($sformatf("APB write of %h answered PSLVERR", addr));
    if (addr == RegCtrl) sh_enable = data[0];
    if (addr == RegTableBaseLo) sh_table_base[31:12] = data[31:12];
    if (addr == RegTableBaseHi) sh_table_base[45:32] = data[13:0];
    if (addr == RegTableSize) sh_table_log2 = data[4:0];
    if (addr == RegThrottle) begin
      sh_pin_sample = data[12];
      sh_sample_exp = data[18:16];
    end
    if (addr >= CoreBase && addr < CoreBase + CoreStride * 16'(NumCores)) begin
      int          core;
      logic [15:0] offset;
      core   = int'((addr - CoreBase) / CoreStride);
      offset = (addr - CoreBase) % CoreStride;
      case (offset)
        CoreCtrl: begin
          if (data[8] && !sh_rec_enable[core]) model_ring_written(core);
          if (data[8]) model_drain_release(core);
          sh_mode[core]       = data[1:0];
          sh_pf_enable[core]  = data[4];
          sh_rec_enable[core] = data[8];
        end
        CoreRingBaseLo: begin
          sh_ring_base[core][31:12] = data[31:12];
          model_ring_written(core);
        end
        CoreRingBaseHi: begin
          sh_ring_base[core][45:32] = data[13:0];
          model_ring_written(core);
        end
        CoreRingSize: begin
          sh_ring_log2[core] = data[4:0];
          model_ring_written(core);
        end
        default: ;
      endcase
    end
    if (addr == RegMaintCmd && data[2:0] != 3'd0) begin
      sh_maint_busy = 1'b1;
      if (data[2:0] == 3'(OpInvAll)) begin
        while (inv_applied == applied_before && waited < 8) begin
          @(negedge clk);
          waited++;
        end
        if (inv_applied == applied_before)
          tb_error("invalidate-all write not seen completing on APB");
        inv_armed = 1'b0;
      end
      if (data[2:0] >= 3'(OpFlushAsid) && data[2:0] <= 3'(OpFlushBoth)) model_flush_start();
      if (data[2:0] == 3'(OpDrain)) model_drain(int'(data[11:8]));
    end
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] expected, string name);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected)
      tb_error($sformatf("register %s (%h) reads %h, expected %h", name, addr, data, expected));
  endtask

  task automatic core_counter(input int core, input logic [15:0] offset, output logic [31:0] value);
    reg_read(core_reg(core, offset), value);
  endtask

  // ==========================================================================
  // Test helpers
  // ==========================================================================

  task automatic do_reset(input int unsigned cycles);
    @(posedge clk);
    rst_ni  <= 1'b0;
    apb_req <= '0;
    repeat (cycles) @(posedge clk);
    rst_ni <= 1'b1;
  endtask

  // Waits for the first cycle whose ready may be high after release
  task automatic wait_ready_after_reset();
    int unsigned waits = 0;
    while (lookup_ready[0] !== 1'b1) begin
      @(posedge clk);
      waits++;
      if (waits > 20) begin
        tb_error("lookup ready never rose after reset");
        break;
      end
    end
  endtask

  task automatic wait_cycles(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_maint_done(input int unsigned limit);
    logic        [31:0] status;
    int unsigned        polls = 0;
    do begin
      wait_cycles(8);
      reg_read(RegMaintStatus, status);
      polls++;
    end while (!(status[StDone] && !status[StBusy]) && polls * 12 < limit);
    if (!(status[StDone] && !status[StBusy]))
      tb_error($sformatf("maintenance command not done after %0d cycles (status %h)", limit, status
               ));
    reg_write(RegMaintStatus, 32'h1 << StDone);
    sh_maint_busy = 1'b0;
  endtask

  task automatic invalidate_all();
    logic        [31:0] status;
    int unsigned        saved  [3];
    saved            = '{axi_aw_ready_pct, axi_w_ready_pct, axi_b_lat_max};
    axi_aw_ready_pct = 100;
    axi_w_ready_pct  = 100;
    axi_b_lat_max    = axi_b_lat_min + 4;
    reg_write(RegMaintCmd, 32'(OpInvAll));
    wait_maint_done(200_000);
    axi_aw_ready_pct = saved[0];
    axi_w_ready_pct  = saved[1];
    axi_b_lat_max    = saved[2];
    reg_read(RegMaintStatus, status);
    if (!status[StInitDone]) tb_error("MAINT_STATUS.init_done clear after invalidate-all");
    model_inv_all_done();
  endtask

  // Program table, rings and modes, then invalidate-all
  task automatic init_block(input logic [1:0] mode, input int unsigned ring_log2,
                            input int unsigned sample_exp, input int unsigned lookahead,
                            input int unsigned kill_threshold);
    reg_write(RegTableBaseLo, TableBase[31:0]);
    reg_write(RegTableBaseHi, 32'(TableBase[45:32]));
    reg_write(RegTableSize, 32'($clog2(Cfg.IndexEntries / 8)));
    for (int c = 0; c < NumCores; c++) begin
      phys_addr_t base;
      base = RingRegion + RingStride * c;
      reg_write(core_reg(c, CoreRingBaseLo), base[31:0]);
      reg_write(core_reg(c, CoreRingBaseHi), 32'(base[45:32]));
      reg_write(core_reg(c, CoreRingSize), 32'(ring_log2));
    end
    reg_write(RegThrottle,
              32'h1 | (32'(lookahead) << 4) | (32'h1 << 12) | (32'(sample_exp) << 16) |
                           (32'(kill_threshold) << 24));
    invalidate_all();
    for (int c = 0; c < NumCores; c++) begin
      reg_write(core_reg(c, CoreCtrl), 32'(mode) | (32'h1 << 4) | (32'h1 << 8));
    end
    reg_write(RegCtrl, 32'h1);
  endtask

  // Table image after invalidate-all: every bucket zero
  task automatic check_table_zero();
    int unsigned beats = (1 << sh_table_log2) * 8;
    int unsigned bad = 0;
    for (int unsigned i = 0; i < beats; i++) begin
      if (axi_read_beat(beat_addr_t'((sh_table_base >> 5) + i)) !== '0) bad++;
    end
    if (bad != 0)
      tb_error($sformatf("%0d of %0d table beats not zero after invalidate-all", bad, beats));
    else tb_info($sformatf("table of %0d beats is zero", beats));
  endtask

  task automatic wait_idle(input int unsigned limit);
    int unsigned waited = 0;
    while (!(cores_idle(
        NumCores
    ) && flights.size() == 0 && u_axi_check.writes_outstanding() == 0 &&
        u_axi_check.reads_outstanding() == 0 && snoop_q.size() == 0)) begin
      @(posedge clk);
      waited++;
      if (waited > limit) begin
        tb_error($sformatf(
                 "block not idle after %0d cycles (cores %0d, flights %0d)",
                 limit,
                 cores_idle(
                     NumCores
                 ),
                 flights.size()
                 ));
        break;
      end
    end
  endtask

  function automatic line_addr_t fresh_line();
    return DataRegion + line_addr_t'($urandom % 32'h0100_0000) * 3 + 7;
  endfunction

  // ==========================================================================
  // Trace generators
  // ==========================================================================

  // The generators present loads through each core's L1, so only its misses reach the lookup
  // and retire ports. Clearing l1_filter presents every load.
  bit   l1_filter = 1'b1;
  tb_l1 l1_cache         [NumCores];

  function automatic tb_l1 core_l1(int core);
    if (l1_cache[core] == null) l1_cache[core] = new();
    return l1_cache[core];
  endfunction

  function automatic void push_load(int core, line_addr_t addr, asid_t asid, vmid_t vmid, bit dep,
                                    int unsigned gap);
    bit hit = l1_filter && core_l1(core).access(addr);
    push_op(core, hit ? OpL1Hit : OpAccess, addr, asid, vmid, dep, gap);
  endfunction

  function automatic void l1_invalidate(line_addr_t addr, core_mask_t mask);
    for (int c = 0; c < NumCores; c++) if (mask[c]) core_l1(c).invalidate(addr);
  endfunction

  // Dependent walk with compute between the accesses
  task automatic gen_walk(input int core, input line_addr_t addrs[$], input int unsigned gap,
                          input asid_t asid, input vmid_t vmid, input bit hinted);
    if (hinted) push_op(core, OpHintBegin, '0, asid, vmid, 1'b0, 0);
    foreach (addrs[i]) push_load(core, addrs[i], asid, vmid, 1'b1, gap);
    if (hinted) push_op(core, OpHintEnd, '0, asid, vmid, 1'b0, 0);
  endtask


  // Address families, each in its own part of the data region
  function automatic line_addr_t mix_line(int unsigned family, int unsigned major,
                                          int unsigned minor);
    logic [31:0] h;
    h                = major * 32'h9E37_79B1 ^ (minor + 32'h7F4A_7C15) * 32'h85EB_CA77;
    h                = h ^ (h >> 15);
    h                = h * 32'h2C1B_3C6D;
    h                = h ^ (h >> 12);
    mix_line         = DataRegion + (line_addr_t'(family) << 28) + line_addr_t'(h[23:0]);
    origin[mix_line] = '{family: family, major: major, minor: minor};
  endfunction

  // B+-tree of 32-way nodes: a root, one inner level, and leaves linked to their siblings
  localparam int unsigned TreeFanout = 32;

  function automatic line_addr_t leaf_line(int unsigned leaf);
    return mix_line(1, 7, leaf);
  endfunction

  function automatic line_addr_t inner_line(int unsigned node);
    return mix_line(2, 11, node);
  endfunction

  function automatic line_addr_t root_line();
    return mix_line(2, 12, 0);
  endfunction

  // Range scan: descent from the root, then sibling links to the end of the range
  task automatic gen_scan(input int core, input int unsigned start, input int unsigned length,
                          input int unsigned gap, input bit hinted);
    asid_t asid = 16'h10;
    vmid_t vmid = 16'h2;
    new_piece(1, 7, start, start + length - 1);
    if (hinted) push_op(core, OpHintBegin, '0, asid, vmid, 1'b0, 0);
    push_load(core, root_line(), asid, vmid, 1'b1, gap);
    push_load(core, inner_line(start / TreeFanout), asid, vmid, 1'b1, gap);
    for (int unsigned i = 0; i < length; i++) begin
      push_load(core, leaf_line(start + i), asid, vmid, 1'b1, gap);
    end
    if (hinted) push_op(core, OpHintEnd, '0, asid, vmid, 1'b0, 0);
  endtask

  // Linked-list walk from its head
  task automatic gen_list(input int core, input int unsigned list, input int unsigned length,
                          input int unsigned gap, input bit hinted);
    asid_t asid = 16'h10;
    vmid_t vmid = 16'h2;
    new_piece(3, list, 0, length - 1);
    if (hinted) push_op(core, OpHintBegin, '0, asid, vmid, 1'b0, 0);
    for (int unsigned i = 0; i < length; i++) begin
      push_load(core, mix_line(3, list, i), asid, vmid, 1'b1, gap);
    end
    if (hinted) push_op(core, OpHintEnd, '0, asid, vmid, 1'b0, 0);
  endtask

  // Every bucket holds one chain of fixed length, 2 to 100 entries
  function automatic int unsigned chain_length(int unsigned bucket);
    return 2 + (bucket * 37 + (bucket >> 3) * 11) % 99;
  endfunction

  // Hash-chain walk: bucket head, then the chain up to the key, at least two entries
  task automatic gen_hash(input int core, input int unsigned bucket, input int unsigned gap,
                          input bit hinted);
    asid_t       asid = 16'h10;
    vmid_t       vmid = 16'h2;
    int unsigned length = rand_range(2, chain_length(bucket));
    new_piece(4, bucket, 0, length - 1);
    if (hinted) push_op(core, OpHintBegin, '0, asid, vmid, 1'b0, 0);
    for (int unsigned i = 0; i < length; i++) begin
      push_load(core, mix_line(4, bucket, i), asid, vmid, 1'b1, gap);
    end
    if (hinted) push_op(core, OpHintEnd, '0, asid, vmid, 1'b0, 0);
  endtask

  // Array walk at a fixed stride, independent accesses
  task automatic gen_stride(input int core, input int unsigned length, input int unsigned gap);
    line_addr_t  base = mix_line(5, $urandom, 0);
    int unsigned stride = rand_range(1, 8);
    new_piece(5, 0, 0, 0);
    for (int unsigned i = 0; i < length; i++) begin
      push_load(core, base + line_addr_t'(i * stride), 16'h10, 16'h2, 1'b0, gap);
    end
  endtask

  task automatic gen_noise(input int core, input int unsigned length, input int unsigned gap);
    new_piece(6, 0, 0, 0);
    for (int unsigned i = 0; i < length; i++) begin
      push_load(core, mix_line(6, $urandom, i), 16'h10, 16'h2, 1'b0, gap);
    end
  endtask

  // One random piece of the mixed trace
  task automatic gen_mixed(input int core, input int unsigned leaves, input bit hinted);
    int unsigned pick = $urandom % 100;
    if (pick < 35) begin
      int unsigned length = rand_range(2, 60);
      gen_scan(core, $urandom % (leaves - length), length, rand_range(2, 20), hinted);
    end else if (pick < 55) begin
      gen_list(core, $urandom % 24, rand_range(2, 100), rand_range(2, 20), hinted);
    end else if (pick < 75) begin
      gen_hash(core, $urandom % 64, rand_range(2, 20), hinted);
    end else if (pick < 88) begin
      gen_stride(core, rand_range(4, 24), rand_range(0, 6));
    end else begin
      gen_noise(core, rand_range(1, 12), rand_range(0, 10));
    end
  endtask

  // Drop every queued operation of the cores. The L1s have seen the dropped loads, so they are
  // emptied too.
  task automatic clear_cores();
    for (int c = 0; c < NumCores; c++) begin
      core_q[c].delete();
      if (l1_cache[c] != null) l1_cache[c].flush();
    end
    future_at.delete();
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  bit counters_checked = 1'b0;

  task automatic finish_test();
    logic [31:0] refused     [MaxCores];
    logic [31:0] index_hits  [MaxCores];
    final_counter_check();
    wait_cycles(20);
    for (int c = 0; c < MaxCores; c++) begin
      refused[c]    = 0;
      index_hits[c] = 0;
    end
    for (int c = 0; c < NumCores; c++) begin
      reg_read(core_reg(c, CntRefused), refused[c]);
      reg_read(core_reg(c, CntIndexHits), index_hits[c]);
    end
    u_score.report_latency(refused, index_hits);
    u_score.report_breakdown();
    tb_info($sformatf(
            "stats: lookups %0d hits %0d issued %0d retires %0d records %0d snoops %0d poisoned %0d",
            stat_lookups,
            stat_hits,
            stat_issued,
            stat_retires,
            stat_records,
            stat_snoops,
            stat_poisoned
            ));
    tb_info($sformatf(
            "AXI: %0d reads (peak %0d), %0d writes (peak %0d)",
            u_axi_check.reads_seen,
            u_axi_check.reads_peak,
            u_axi_check.writes_seen,
            u_axi_check.writes_peak
            ));
    if (errors != 0) begin
      $display("%0d errors", errors);
      $fatal(1, "TEST FAILED");
    end
    $display("TEST PASSED");
    clock_run = 1'b0;
  endtask

  // Reset values, an unmapped access, and initialization
  task automatic test_smoke();
    logic [31:0] data;
    bit          slverr;
    reg_expect(RegId, IdValue, "ID");
    reg_expect(
        RegBuild, {
        3'b0, 5'($clog2(Cfg.IndexEntries)), 8'(Cfg.PbufLines), 8'(Cfg.NumStreams), 8'(NumCores)},
        "BUILD");
    reg_expect(RegCtrl, 32'h0, "CTRL");
    reg_expect(RegTableSize, 32'($clog2(Cfg.IndexEntries / 8)), "TABLE_SIZE");
    reg_expect(RegThrottle, 32'h1 | (32'd8 << 4) | (32'h1 << 12) | (32'd2 << 16) | (32'd4 << 24),
               "THROTTLE");
    reg_expect(RegThrLimits, 32'h2 | (32'h1 << 8) | (32'h2 << 16), "THR_LIMITS");
    reg_expect(RegMaintStatus, 32'h0, "MAINT_STATUS");
    reg_expect(RegIrqEnable, 32'h0, "IRQ_ENABLE");
    reg_expect(core_reg(0, CoreCtrl), 32'h0, "CORE_CTRL[0]");
    reg_expect(core_reg(NumCores - 1, CoreRingSize), 32'd10, "RING_SIZE[last]");
    reg_expect(core_reg(1, CntRecords), 32'h0, "RECORDS[1]");
    apb_access(16'h0ffc, 1'b0, '0, data, slverr);
    if (!slverr || data != 0)
      tb_error($sformatf("unmapped read: pslverr %0d data %h", slverr, data));
    apb_access(16'h0ffc, 1'b1, 32'hdead_beef, data, slverr);
    if (!slverr) tb_error("unmapped write without PSLVERR");
    reg_write(RegId, 32'h0);
    reg_expect(RegId, IdValue, "ID after write");

    // Retires before initialization are never recorded
    for (int c = 0; c < NumCores; c++) begin
      reg_write(core_reg(c, CoreCtrl), 32'h1 | (32'h1 << 4) | (32'h1 << 8));
    end
    reg_write(RegCtrl, 32'h1);
    for (int i = 0; i < 20; i++) push_op(0, OpAccess, fresh_line(), 16'h1, 16'h1, 1'b0, 0);
    wait_idle(2000);
    reg_expect(core_reg(0, CntRecords), 32'h0, "RECORDS before init");

    // Initialization and the table image
    reg_write(RegIrqEnable, 32'h2);
    init_block(2'd1, 6, 0, 8, 4);
    check_table_zero();
    reg_read(RegIrqStatus, data);
    if (!data[1]) tb_error("IRQ_STATUS.maint_done not set after invalidate-all");
    if (irq !== 1'b1) tb_error("irq_o low with maint_done enabled and set");
    reg_write(RegIrqStatus, 32'h2);
    wait_cycles(2);
    if (irq !== 1'b0) tb_error("irq_o high after maint_done cleared");

    // A few records: one full history line of core 0
    for (int i = 0; i < 13; i++) push_op(0, OpAccess, fresh_line(), 16'h1, 16'h1, 1'b0, 0);
    wait_idle(4000);
    wait_cycles(200);
    reg_expect(core_reg(0, CntRecords), 32'(model_records[0]), "RECORDS[0]");
    check_history_rings();
  endtask

  // Every chain line after the head is hit or found pending. A line whose
  // fill lands in or after the cycle of its lookup is found late, not hit.
  function automatic void check_chain_replay(longint unsigned hits, longint unsigned late,
                                             int unsigned length);
    if (hits + late != length - 1)
      tb_error($sformatf(
               "core 1 hit %0d and found %0d pending of the %0d chain lines after the head",
               hits,
               late,
               length - 1
               ));
  endfunction

  // Core 0 records a chain in a hot region, core 1 replays it from the buffer
  task automatic test_e2e_chain();
    line_addr_t             chain       [$];
    int unsigned            length = 40;
    longint unsigned        hits_before;
    longint unsigned        late_before;
    longint unsigned        hits;
    longint unsigned        late;
    logic            [31:0] value;
    logic            [31:0] index_hits;
    u_score.expect_samples = 1'b1;
    init_block(2'd2, 10, 0, 8, 4);
    for (int i = 0; i < length; i++) chain.push_back(fresh_line());

    gen_walk(0, chain, 4, 16'h7, 16'h3, 1'b1);
    wait_idle(20_000);
    wait_cycles(300);
    reg_expect(core_reg(0, CntRecords), 32'(length), "RECORDS[0] after the chain");

    hits_before = u_score.hits_per_core[1];
    late_before = tb_late[1];
    gen_walk(1, chain, 30, 16'h7, 16'h3, 1'b0);
    wait_idle(40_000);
    wait_cycles(200);
    hits = u_score.hits_per_core[1] - hits_before;
    late = tb_late[1] - late_before;
    tb_info($sformatf(
            "e2e: core 1 hits %0d of %0d lookups, %0d lines found pending", hits, length, late));
    core_counter(1, CntIndexHits, index_hits);
    if (index_hits == 0) tb_error("core 1 trigger did not hit the index");

    check_chain_replay(hits, late, length);
    core_counter(1, CntLate, value);
    if (value != 32'(tb_late[1]))
      tb_error($sformatf(
               "LATE[1] %0d, testbench saw %0d lookups of pending lines", value, tb_late[1]));
    if (u_score.lat_samples == 0) tb_error("no first-successor request matched the head trigger");
    if (u_score.lat_over != 0) tb_error("first successor later than cycle 6");
    core_counter(1, CntUsed, value);
    if (value != 32'(u_score.hits_per_core[1]))
      tb_error($sformatf("USED[1] %0d, testbench counted %0d hits", value, u_score.hits_per_core[1]
               ));
    core_counter(1, CntIssued, value);
    if (value != 32'(u_score.issued_per_core[1]))
      tb_error($sformatf("ISSUED[1] %0d, testbench counted %0d", value, u_score.issued_per_core[1]
               ));
    check_history_rings();
  endtask

  // Counter snapshot of every core
  typedef logic [31:0] counters_t[MaxCores][CoreCounters];

  task automatic read_counters(output counters_t snap);
    for (int c = 0; c < NumCores; c++) begin
      for (int i = 0; i < CoreCounters; i++) begin
        reg_read(core_reg(c, CntRecords + 16'(4 * i)), snap[c][i]);
      end
    end
  endtask

  // Counters are read one register at a time, so the pass is repeated until no prefetch, lookup
  // or retire crossed the ports while it ran, and every register then shows one moment.
  task automatic read_counters_settled(output counters_t snap);
    longint unsigned activity;
    for (int attempt = 0; attempt < 8; attempt++) begin
      activity = stat_issued + stat_lookups + stat_retires + stat_snoops + u_axi_check.reads_seen;
      read_counters(snap);
      if (activity == stat_issued + stat_lookups + stat_retires + stat_snoops +
              u_axi_check.reads_seen)
        return;
      wait_cycles(200);
    end
    tb_error("counters never read while the ports were quiet");
  endtask

  // Tests that do not check the counters themselves get the check at their end
  task automatic final_counter_check();
    counters_t snap;
    if (counters_checked) return;
    wait_idle(40_000);
    wait_cycles(200);
    read_counters_settled(snap);
    check_counters(snap, 1'b1);
  endtask

  function automatic int unsigned cnt_global(logic [15:0] offset);
    return int'((offset - RegUpdSampled) / 4);
  endfunction

  function automatic int unsigned cnt_index(logic [15:0] offset);
    return int'((offset - CntRecords) / 4);
  endfunction

  // Counters against the testbench's own counts. Exact where the testbench sees every event,
  // bounds and sum rules where an event is internal (queue matches, drops, evictions, streams).
  task automatic check_counters(input counters_t snap, input bit exact_records);
    logic [31:0] totals          [GlobalCounters];
    logic [31:0] records_all = 0;
    logic [31:0] hits_all = 0;
    counters_checked = 1'b1;
    for (int i = 0; i < GlobalCounters; i++) reg_read(RegUpdSampled + 16'(4 * i), totals[i]);
    for (int c = 0; c < NumCores; c++) begin
      logic [31:0] records = snap[c][cnt_index(CntRecords)];
      logic [31:0] dropped = snap[c][cnt_index(CntRecDropped)];
      logic [31:0] dups = snap[c][cnt_index(CntDuplicates)];
      logic [31:0] gated = snap[c][cnt_index(CntGated)];
      logic [31:0] triggers = snap[c][cnt_index(CntTriggers)];
      logic [31:0] refused = snap[c][cnt_index(CntRefused)];
      logic [31:0] ihits = snap[c][cnt_index(CntIndexHits)];
      logic [31:0] issued = snap[c][cnt_index(CntIssued)];
      logic [31:0] used = snap[c][cnt_index(CntUsed)];
      logic [31:0] late = snap[c][cnt_index(CntLate)];
      logic [31:0] evicted = snap[c][cnt_index(CntEvicted)];
      logic [31:0] snooped = snap[c][cnt_index(CntSnooped)];
      logic [31:0] poisoned = snap[c][cnt_index(CntPoisoned)];
      logic [31:0] started = snap[c][cnt_index(CntStarted)];
      logic [31:0] killed = snap[c][cnt_index(CntKilled)];
      logic [31:0] starved = snap[c][cnt_index(CntHistStarved)];
      records_all += records;
      hits_all += ihits;

      // Seen at the ports: exact
      if (used != 32'(u_score.hits_per_core[c]))
        tb_error($sformatf(
                 "USED[%0d] %0d, testbench saw %0d hits", c, used, u_score.hits_per_core[c]));
      if (issued != 32'(u_score.issued_per_core[c]))
        tb_error(
            $sformatf(
            "ISSUED[%0d] %0d, testbench saw %0d requests", c, issued, u_score.issued_per_core[c]));

      // Recording: every eligible retire is recorded, dropped at the FIFO or a duplicate
      if (dropped != 0) ring_check_off[c] = 1'b1;
      if (exact_records) begin
        if (gated != 32'(model_gated[c]))
          tb_error($sformatf("GATED[%0d] %0d, model %0d", c, gated, model_gated[c]));
        if (records + dropped + dups != 32'(model_eligible[c]))
          tb_error($sformatf(
                   "RECORDS + REC_DROPPED + DUPLICATES of core %0d is %0d, model saw %0d eligible retires",
                   c,
                   records + dropped + dups,
                   model_eligible[c]
                   ));
        if (dropped > 32'(maybe_drops[c]))
          tb_error($sformatf(
                   "REC_DROPPED[%0d] %0d, but the record FIFO can have been full for only %0d records",
                   c,
                   dropped,
                   maybe_drops[c]
                   ));
        if (maybe_drops[c] == 0 && !dup_unsure[c]) begin
          if (records != 32'(model_records[c]))
            tb_error($sformatf("RECORDS[%0d] %0d, model %0d", c, records, model_records[c]));
          if (dups != 32'(model_dups[c]))
            tb_error($sformatf("DUPLICATES[%0d] %0d, model %0d", c, dups, model_dups[c]));
        end
      end

      // Prefetch outcomes: late lines are at least those looked up while pending, queue matches add more
      if (late < 32'(tb_late[c]))
        tb_error($sformatf(
                 "LATE[%0d] %0d, testbench saw %0d lookups of pending lines", c, late, tb_late[c]));
      if (snooped > 32'(tb_snooped[c]) || snooped + 32'(u_score.snoop_unsure[c]) < 32'(tb_snooped[c]))
        tb_error($sformatf(
                 "SNOOPED[%0d] %0d, testbench saw %0d snooped lines (%0d possibly evicted first)",
                 c,
                 snooped,
                 tb_snooped[c],
                 u_score.snoop_unsure[c]
                 ));
      if (poisoned < 32'(tb_poisoned[c]) || poisoned > 32'(tb_poisoned[c] + tb_poison_dead[c]))
        tb_error($sformatf(
                 "POISONED[%0d] %0d, testbench saw %0d poisoned fills of pending lines and %0d of dropped ones",
                 c,
                 poisoned,
                 tb_poisoned[c],
                 tb_poison_dead[c]
                 ));
      if (used + evicted + snooped + poisoned + 32'(tb_late[c]) > issued)
        tb_error($sformatf(
                 "core %0d: USED + EVICTED + SNOOPED + POISONED + late lines %0d exceed ISSUED %0d",
                 c,
                 used + evicted + snooped + poisoned + 32'(tb_late[c]),
                 issued
                 ));

      // Triggers and streams are internal: bounds only
      if (triggers > 32'(u_score.trigger_misses[c]))
        tb_error($sformatf(
                 "TRIGGERS[%0d] %0d, but only %0d lookups missed without a pending line",
                 c,
                 triggers,
                 u_score.trigger_misses[c]
                 ));

      // REFUSED holds triggers refused at admission, and index hits and bucket-fill starts that the
      // stream engine refuses. Every index hit is started or refused, and every start candidate
      // comes from an admitted trigger, so INDEX_HITS <= REFUSED + STARTED <= TRIGGERS.
      if (refused + started > triggers)
        tb_error($sformatf(
                 "core %0d: REFUSED %0d + STARTED %0d exceed TRIGGERS %0d",
                 c,
                 refused,
                 started,
                 triggers
                 ));
      if (refused + started < ihits)
        tb_error($sformatf(
                 "core %0d: REFUSED %0d + STARTED %0d below INDEX_HITS %0d",
                 c,
                 refused,
                 started,
                 ihits
                 ));
      if (started > ihits + totals[3])
        tb_error($sformatf(
                 "STARTED[%0d] %0d exceeds INDEX_HITS %0d plus all bucket fills %0d",
                 c,
                 started,
                 ihits,
                 totals[3]
                 ));
      if (killed > started)
        tb_error($sformatf("KILLED[%0d] %0d exceeds STARTED %0d", c, killed, started));

      // A starved cycle needs a stream of the core, and each cycle counts once
      if (started == 0 && starved != 0)
        tb_error($sformatf("HIST_STARVED[%0d] %0d, but no stream of the core started", c, starved));
      if (longint'(starved) > cycle)
        tb_error($sformatf("HIST_STARVED[%0d] %0d exceeds the %0d cycles run", c, starved, cycle));
    end

    // Global counters
    if (longint'(totals[cnt_global(RegMarksDropped)]) > longint'(model_marks.sum() with (longint'(item))))
      tb_error($sformatf(
               "MARKS_DROPPED %0d exceeds the %0d region ends recorded",
               totals[cnt_global(RegMarksDropped)],
               model_marks.sum() with (longint'(item))
               ));
    if (totals[0] > records_all)
      tb_error($sformatf("UPD_SAMPLED %0d exceeds all records %0d", totals[0], records_all));
    if (totals[1] > totals[0] || totals[2] > totals[0])
      tb_error(
          $sformatf(
          "UPD_DROPPED %0d or MERGES %0d exceed UPD_SAMPLED %0d", totals[1], totals[2], totals[0]));
    if (totals[3] + totals[5] > 32'(table_reads))
      tb_error($sformatf(
               "FILLS %0d + VICTIMS_WRITTEN %0d exceed the %0d bucket reads seen",
               totals[3],
               totals[5],
               table_reads
               ));
    // Bucket writes during a maintenance command may be walk writes or victims
    if (axi_error_txns == 0 &&
        (totals[5] < 32'(table_writes_ok) || totals[5] > 32'(table_writes_ok + table_writes_maint)))
      tb_error($sformatf(
               "VICTIMS_WRITTEN %0d, testbench saw %0d bucket writes outside maintenance and %0d during it",
               totals[5],
               table_writes_ok,
               table_writes_maint
               ));
    if (totals[7] != 32'(llc_strays + axi_error_txns))
      tb_error($sformatf(
               "STRAY_OR_ERROR %0d, testbench sent %0d stray responses and %0d failed transactions",
               totals[7],
               llc_strays,
               axi_error_txns
               ));
    tb_info($sformatf(
            "counters: updates sampled %0d dropped %0d merged %0d, fills %0d dropped %0d, victims %0d dropped %0d, stray or error %0d",
            totals[0],
            totals[1],
            totals[2],
            totals[3],
            totals[4],
            totals[5],
            totals[6],
            totals[7]
            ));
    tb_info(
        "counters: FILLS_DROPPED, VICTIMS_DROPPED, INDEX_HITS, STARTED and KILLED have no independent count and are checked by bounds only");
  endtask

  task automatic print_counters(input counters_t snap);
    for (int c = 0; c < NumCores; c++) begin
      tb_info($sformatf(
              "core %0d: rec %0d drop %0d dup %0d gated %0d trig %0d refused %0d ihit %0d issued %0d used %0d late %0d evict %0d snoop %0d poison %0d start %0d kill %0d starved %0d",
              c,
              snap[c][0],
              snap[c][1],
              snap[c][2],
              snap[c][3],
              snap[c][4],
              snap[c][5],
              snap[c][6],
              snap[c][7],
              snap[c][8],
              snap[c][9],
              snap[c][10],
              snap[c][11],
              snap[c][12],
              snap[c][13],
              snap[c][14],
              snap[c][cnt_index(
                  CntHistStarved
              )]
              ));
    end
  endtask

  function automatic logic [31:0] sum_counter(counters_t snap, logic [15:0] offset);
    logic [31:0] total = 0;
    for (int c = 0; c < NumCores; c++) total += snap[c][cnt_index(offset)];
    return total;
  endfunction

  // Random snoops and stores over the trace families
  task automatic random_coherence(input int unsigned leaves);
    line_addr_t  line;
    int unsigned pick = $urandom % 4;
    case (pick)
      0:       line = leaf_line($urandom % leaves);
      1:       line = mix_line(3, $urandom % 24, $urandom % 40);
      2:       line = mix_line(4, $urandom % 64, $urandom % 4);
      default: line = mix_line(6, $urandom, 0);
    endcase
    if (chance(50)) begin
      home_write(line, data_random(), core_mask_t'($urandom));
      l1_invalidate(line, '1);
    end else if (chance(50)) begin
      core_mask_t mask = core_mask_t'($urandom);
      home_snoop(line, mask);
      l1_invalidate(line, mask);
    end else begin
      int unsigned writer = $urandom % NumCores;
      push_op(writer, OpStore, line, 16'h10, 16'h2, 1'b0, 0);
      l1_invalidate(line, ~(core_mask_t'(1) << writer));
      void'(core_l1(writer).access(line));
    end
  endtask

  // Mixed traffic on every core for a number of cycles
  task automatic run_mixed(input longint unsigned cycles, input int unsigned leaves,
                           input bit hinted, input int unsigned snoop_pct);
    longint unsigned stop = cycle + cycles;
    while (cycle < stop) begin
      for (int c = 0; c < NumCores; c++) begin
        if (core_q[c].size() < 8) gen_mixed(c, leaves, hinted);
      end
      if (chance(snoop_pct)) random_coherence(leaves);
      @(posedge clk);
    end
    clear_cores();
  endtask

  task automatic set_backpressure();
    axi_aw_ready_pct = 40;
    axi_w_ready_pct  = 50;
    axi_ar_ready_pct = 40;
    axi_b_lat_min    = 2;
    axi_b_lat_max    = 120;
    axi_r_lat_min    = 2;
    axi_r_lat_max    = 80;
    axi_r_gap_pct    = 30;
    llc_credit_pct   = 25;
    llc_poison_pct   = 3;
  endtask

  // Multi-core traffic with backpressure, snoops, stores and poison
  task automatic test_random();
    counters_t       snap;
    longint unsigned length = 20_000;
    if ($value$plusargs("cycles=%d", length));
    set_backpressure();
    u_score.expect_samples = 1'b1;
    init_block(2'd2, 8, 1, 8, 4);
    reg_write(core_reg(NumCores - 1, CoreCtrl), 32'h1 | (32'h1 << 4) | (32'h1 << 8));
    sh_mode[NumCores-1] = 2'd1;
    run_mixed(length, 512, 1'b1, 8);
    wait_idle(40_000);
    wait_cycles(500);
    read_counters_settled(snap);
    print_counters(snap);
    check_counters(snap, 1'b1);
    check_history_rings();
    u_score.check_table(NumCores);
  endtask

  // Reset one cycle after a snoop handshake, then after an AW under W backpressure
  task automatic test_reset_mid();
    counters_t   snap;
    int unsigned waited;
    set_backpressure();
    llc_credit_pct = 60;
    init_block(2'd1, 8, 1, 8, 4);

    // Reset right after a snoop handshake
    fork
      run_mixed(3000, 256, 1'b0, 30);
    join_none
    wait_cycles(1500);
    waited = 0;
    while (!(snoop_req.valid && snoop_ready)) begin
      if (snoop_q.size() == 0) home_write(leaf_line($urandom % 256), data_random(), '1);
      @(posedge clk);
      waited++;
      if (waited > 5000) begin
        tb_error("no snoop handshake to reset against");
        break;
      end
    end
    disable fork;
    reset_with_access();
    if (u_llc.ack_q.size() != 0) tb_error("snoop acknowledge state kept across reset");

    // Reset after an AW whose W beats are held back
    init_block(2'd1, 8, 1, 8, 4);
    fork
      run_mixed(4000, 256, 1'b0, 5);
    join_none
    wait_cycles(800);
    axi_w_ready_pct = 0;
    waited          = 0;
    while (u_axi_check.aw_lens.size() == 0) begin
      @(posedge clk);
      waited++;
      if (waited > 10_000) begin
        tb_error("no AW outstanding to reset against");
        break;
      end
    end
    @(posedge clk);
    disable fork;
    tb_info($sformatf("reset with %0d writes outstanding", u_axi_check.writes_outstanding()));
    reset_with_access();
    axi_w_ready_pct = 50;

    // Traffic after the second reset, every checker active
    init_block(2'd1, 8, 1, 8, 4);
    run_mixed(6000, 256, 1'b0, 5);
    wait_idle(40_000);
    wait_cycles(400);
    read_counters_settled(snap);
    check_counters(snap, 1'b0);
    check_history_rings();
  endtask

  // Reset now, with a lookup and a retire waiting for the first ready cycle
  task automatic reset_with_access();
    longint unsigned released_at;
    line_addr_t      line = mix_line(7, $urandom, 0);
    rst_ni <= 1'b0;
    clear_cores();
    snoop_q.delete();
    wait_cycles(3);
    push_op(0, OpAccess, line, 16'h10, 16'h2, 1'b0, 0);
    first_armed        = 1'b1;
    first_seen         = 1'b0;
    first_pready_early = 1'b0;
    rst_ni <= 1'b1;
    released_at = cycle;
    wait_ready_after_reset();
    tb_info($sformatf("first ready %0d cycles after reset release", cycle - released_at));
    wait_cycles(4);
    if (u_score.lookups_per_core[0] == 0 || stat_lookups == 0) tb_error("no lookup after reset");
    if (!first_seen) tb_error("no accepting cycle after reset release");
    else if (!first_lookup[0]) tb_error("core 0 lookup not accepted in the first accepting cycle");
    if (first_ready_low) tb_error("a core or snoop ready low in the first accepting cycle");
    wait_idle(2000);
  endtask

  // Record a chain on one core with full sampling, then let the updates settle
  task automatic record_chain(input int core, input line_addr_t chain[$], input asid_t asid,
                              input vmid_t vmid);
    foreach (chain[i]) push_op(core, OpAccessFast, chain[i], asid, vmid, 1'b0, 1);
    wait_idle(20_000);
    wait_cycles(100);
  endtask

  function automatic void new_chain(output line_addr_t chain[$], input int unsigned length);
    chain.delete();
    for (int i = 0; i < length; i++) chain.push_back(mix_line(8, $urandom, i));
  endfunction

  // Review R2: the buffer's own core upgrades a line the stream prefetched
  task automatic test_r2_upgrade();
    line_addr_t chain[$];
    line_addr_t line;
    counters_t  snap;
    init_block(2'd1, 10, 0, 8, 4);
    new_chain(chain, 12);
    record_chain(1, chain, 16'h5, 16'h5);

    // Core 0 fetches the line itself, then triggers the stream. The line is
    // the second stored successor, because a stream runs further only on
    // demand confirmation.
    line = chain[2];
    push_op(0, OpLookup, line, 16'h5, 16'h5, 1'b0, 0);
    wait_idle(2000);
    push_op(0, OpLookup, chain[0], 16'h5, 16'h5, 1'b0, 0);
    wait_cycles(150);
    if (!held.exists(make_key(0, line))) tb_error("the stream did not prefetch the upgraded line");

    // Upgrade and write by core 0, then the load
    push_op(0, OpStore, line, 16'h5, 16'h5, 1'b0, 0);
    wait_idle(2000);
    for (int i = 1; i < 12; i++) push_op(0, OpLookup, chain[i], 16'h5, 16'h5, 1'b1, 10);
    wait_idle(5000);
    read_counters(snap);
    print_counters(snap);
    if (snap[0][cnt_index(CntSnooped)] == 0) tb_error("SNOOPED[0] is zero after the upgrade");
  endtask

  // Review R5: trigger bursts with the in-flight table near full
  task automatic test_r5_latency();
    localparam int unsigned Length = 240;
    localparam int unsigned Far = Length - 20;
    localparam int unsigned RampLength = 20;
    localparam int unsigned BurstFirst = 100;
    localparam int unsigned BurstPair = 130;
    localparam int unsigned BurstCore = 160;
    line_addr_t      background              [MaxCores] [$];
    line_addr_t      heads                   [       7] [$];
    line_addr_t      burst_lines             [       $];
    int unsigned     burst_cores             [       $];
    counters_t       cnt_start;
    counters_t       cnt_end;
    longint unsigned triggers_start;
    longint unsigned matched_start;
    longint unsigned filtered_start;
    longint unsigned unsure_start;
    int unsigned     peak = 0;
    int unsigned     burst_low = MaxInflight;
    int unsigned     burst_seen = 0;
    int unsigned     index_hits;
    int unsigned     refused;
    int unsigned     triggers;
    int unsigned     matched;
    int unsigned     filtered;
    int unsigned     unsure;
    int unsigned     waited = 0;
    int unsigned     walk_gap                [Length];
    // Recording at one record per cycle, so no sampled update is dropped. The walk builds every
    // stream's lead of lookahead lines while the ports have room, then asks for slightly more
    // than two lines per cycle shortly before each burst, so the ports stay busy with lines the
    // cores look up later. The leads shrink only in those windows and grow back between them.
    int unsigned     record_gap = NumCores;
    int unsigned     first_gap = 72;
    int unsigned     ramp_gap = 20;
    int unsigned     middle_gap = 10;
    int unsigned     fast_eighths = 60;
    int unsigned     fast_lead = 12;
    if ($value$plusargs("first_gap=%d", first_gap));
    if ($value$plusargs("ramp_gap=%d", ramp_gap));
    if ($value$plusargs("middle_gap=%d", middle_gap));
    if ($value$plusargs("fast_eighths=%d", fast_eighths));
    if ($value$plusargs("fast_lead=%d", fast_lead));
    llc_lat_min = 60;
    llc_lat_max = 60;
    init_block(2'd1, 10, 0, 16, 0);

    // One background chain per core and seven trigger chains, two of them in one bank
    for (int c = 0; c < NumCores; c++) new_chain(background[c], Length);
    for (int i = 0; i < 7; i++) begin
      do new_chain(heads[i], 4);
          while (i == 5 && line_hash(heads[5][0]) [1:0] != line_hash(heads[4][0]) [1:0]);
    end

    // Paced background recording, staggered over the cores
    for (int c = 0; c < NumCores; c++) begin
      if (c != 0) push_op(c, OpIdle, '0, 16'h9, 16'h9, 1'b0, c);
      foreach (background[c][k])
      push_op(c, OpAccessFast, background[c][k], 16'h9, 16'h9, 1'b0, record_gap);
    end
    wait_idle(40_000);
    for (int i = 0; i < 7; i++) record_chain(0, heads[i], 16'h9, 16'h9);
    read_counters_settled(cnt_start);
    tb_info($sformatf(
            "R5: %0d background records dropped at the record FIFO",
            sum_counter(
                cnt_start, CntRecDropped
            )
            ));

    // Expected first successors of the watched triggers, where no record of the core was dropped
    u_score.expect_samples = 1'b1;
    u_score.lat_watch.delete();
    for (int c = 0; c < NumCores; c++) begin
      if (cnt_start[c][cnt_index(CntRecDropped)] == 0)
        u_score.lat_watch[make_key(c, background[c][0])] = background[c][1];
    end
    for (int i = 0; i < 4; i++) u_score.lat_watch[make_key(i, heads[i][0])] = heads[i][1];
    u_score.lat_watch[make_key(0, heads[4][0])]        = heads[4][1];
    u_score.lat_watch[make_key(1, heads[5][0])]        = heads[5][1];
    u_score.lat_watch[make_key(2, heads[6][0])]        = heads[6][1];
    u_score.lat_watch[make_key(2, background[0][Far])] = background[0][Far+1];
    u_score.lat_watch[make_key(2, background[1][Far])] = background[1][Far+1];
    triggers_start                                     = u_score.watch_triggers;
    matched_start                                      = u_score.watch_matched;
    filtered_start                                     = u_score.watch_filtered;
    unsure_start                                       = u_score.watch_unsure;

    // Lookup gaps of the walk, the same on every core. The first gap covers the first
    // successor's fill and the ramp covers the first history read and the growth of the lead.
    // The fast gap is given in eighths of a cycle.
    foreach (walk_gap[k]) begin
      if (k == 0) walk_gap[k] = first_gap;
      else if (k < RampLength) walk_gap[k] = ramp_gap;
      else if ((k + fast_lead >= BurstFirst && k < BurstFirst) ||
               (k + fast_lead >= BurstPair && k < BurstPair) ||
               (k + fast_lead >= BurstCore && k < BurstCore))
        walk_gap[k] = ((k + 1) * fast_eighths) / 8 - (k * fast_eighths) / 8;
      else walk_gap[k] = middle_gap;
    end

    // Every core walks its chain, so the hits confirm its stream and the in-flight table fills.
    // The walks start two cycles apart, so no two first triggers meet, and cores 0 to 3 wait
    // before the first burst so that cores 0 and 1 look up in one cycle and cores 2 and 3 in the
    // next. An idle of n cycles delays the next lookup by exactly n cycles.
    for (int c = 0; c < NumCores; c++) begin
      if (c != 0) push_op(c, OpIdle, '0, 16'h9, 16'h9, 1'b0, 2 * c);
      for (int k = 0; k < Length; k++) begin
        // Four hits in two cycles on cores 0 to 3
        if (k == BurstFirst && c < 4) begin
          push_op(c, OpIdle, '0, 16'h9, 16'h9, 1'b0, 6 - 2 * c + c / 2 + 1);
          push_op(c, OpLookup, heads[c][0], 16'h9, 16'h9, 1'b0, 0);
        end

        // A same-bank pair in one cycle
        if (k == BurstPair && c < 2) push_op(c, OpLookup, heads[4+c][0], 16'h9, 16'h9, 1'b0, 0);

        // One core in three consecutive cycles
        if (k == BurstCore && c == 2) begin
          push_op(c, OpLookup, heads[6][0], 16'h9, 16'h9, 1'b0, 0);
          push_op(c, OpLookup, background[0][Far], 16'h9, 16'h9, 1'b0, 0);
          push_op(c, OpLookup, background[1][Far], 16'h9, 16'h9, 1'b0, 0);
        end
        push_op(c, OpLookup, background[c][k], 16'h9, 16'h9, 1'b0, walk_gap[k]);
      end
    end
    for (int i = 0; i < 7; i++) begin
      burst_lines.push_back(heads[i][0]);
      burst_cores.push_back(i < 4 ? i : i - 4);
    end
    burst_lines.push_back(background[0][Far]);
    burst_cores.push_back(2);
    burst_lines.push_back(background[1][Far]);
    burst_cores.push_back(2);

    // In-flight count at every burst lookup
    while (!cores_idle(
        NumCores
    )) begin
      @(posedge clk);
      if (flights.size() > peak) peak = flights.size();
      foreach (burst_lines[i]) begin
        int unsigned c = burst_cores[i];
        if (lookup_req[c].valid && lookup_ready[c] && lookup_req[c].addr == burst_lines[i]) begin
          burst_seen++;
          if (flights.size() < burst_low) burst_low = flights.size();
        end
      end
      waited++;
      if (waited > 100_000) begin
        tb_error("background walk not done after 100000 cycles");
        break;
      end
    end
    wait_idle(40_000);
    wait_cycles(200);
    read_counters_settled(cnt_end);
    check_counters(cnt_end, 1'b1);

    // Index hits, refusals and the latency figure side by side
    index_hits = sum_counter(cnt_end, CntIndexHits) - sum_counter(cnt_start, CntIndexHits);
    refused    = sum_counter(cnt_end, CntRefused) - sum_counter(cnt_start, CntRefused);
    triggers   = int'(u_score.watch_triggers - triggers_start);
    matched    = int'(u_score.watch_matched - matched_start);
    filtered   = int'(u_score.watch_filtered - filtered_start);
    unsure     = int'(u_score.watch_unsure - unsure_start);
    tb_info($sformatf(
            "R5: in flight at the burst lookups at least %0d of %0d, peak %0d",
            burst_low,
            Cfg.InflightMax,
            peak
            ));
    tb_info($sformatf(
            "R5: %0d watched lookups missed, %0d first successors matched, %0d filtered, %0d unserved where the index may have lost the trigger, maximum %0d cycles",
            triggers,
            matched,
            filtered,
            unsure,
            lat_max
            ));
    tb_info($sformatf(
            "R5: all triggers in the walk: %0d index hits, %0d refused (REFUSED counters)",
            index_hits,
            refused
            ));
    tb_info($sformatf(
            "R5: walk prefetches: %0d issued, %0d used, %0d late lookups, %0d dropped by the demand rule",
            sum_counter(cnt_end, CntIssued) - sum_counter(cnt_start, CntIssued),
            sum_counter(cnt_end, CntUsed) - sum_counter(cnt_start, CntUsed),
            sum_counter(cnt_end, CntLate) - sum_counter(cnt_start, CntLate),
            sum_counter(cnt_end, CntFiltDemand) - sum_counter(cnt_start, CntFiltDemand)
            ));
    if (burst_seen != burst_lines.size())
      tb_error($sformatf("%0d of %0d burst lookups seen", burst_seen, burst_lines.size()));
    if (burst_low * 8 < Cfg.InflightMax * 7)
      tb_error("stimulus did not bring the in-flight table near full at the bursts");
    if (triggers != u_score.lat_watch.size())
      tb_error($sformatf(
               "%0d of %0d watched lookups missed the buffer", triggers, u_score.lat_watch.size()));
    if (u_score.watch_over != 0) tb_error("a watched first successor issued after cycle 6");
    // A watched trigger whose index entry the reference model cannot vouch for (its set
    // overfilled, or its update unsure or not yet settled) is outside the bound. At most half of
    // the watched triggers may be so.
    if (matched + filtered + refused + unsure < triggers)
      tb_error($sformatf(
               "%0d watched triggers, but only %0d first successors matched, %0d filtered, %0d triggers refused and %0d possibly not in the index",
               triggers,
               matched,
               filtered,
               refused,
               unsure
               ));
    if (unsure * 2 > triggers)
      tb_error($sformatf(
               "%0d of %0d watched triggers possibly not in the index", unsure, triggers));
    u_score.lat_watch.delete();
  endtask

  // Review R6: a dependent 40-leaf chain at 60-cycle LLC latency
  task automatic test_r6_chain40();
    line_addr_t  chain     [$];
    counters_t   cnt_start;
    counters_t   cnt_end;
    int unsigned started;
    int unsigned killed;
    llc_lat_min            = 60;
    llc_lat_max            = 60;
    u_score.expect_samples = 1'b1;
    init_block(2'd1, 10, 0, 8, 4);
    new_chain(chain, 40);
    record_chain(1, chain, 16'h3, 16'h3);
    read_counters(cnt_start);
    foreach (chain[i]) push_op(0, OpLookup, chain[i], 16'h3, 16'h3, 1'b1, 2);
    wait_idle(20_000);
    wait_cycles(200);
    read_counters(cnt_end);
    started = cnt_end[0][cnt_index(CntStarted)] - cnt_start[0][cnt_index(CntStarted)];
    killed  = cnt_end[0][cnt_index(CntKilled)] - cnt_start[0][cnt_index(CntKilled)];
    print_counters(cnt_end);
    tb_info(
        $sformatf(
        "R6: streams started %0d, killed %0d, hits %0d", started, killed, u_score.hits_per_core[0]
        ));
    if (started != 1) tb_error($sformatf("%0d streams started for one chain", started));
    if (killed != 0) tb_error("the chain's stream was killed");
    if (flights.size() != 0) tb_error("prefetches still in flight at the end");
    if (u_score.hits_per_core[0] == 0) tb_error("no prefetch of the chain was used");
  endtask

  // Lines of core 1 in flight or held, per bank, while a walk is watched
  bit          bank_watch = 1'b0;
  int unsigned bank_peak      [NumLlcPorts];
  int unsigned bank_peak_total;

  always @(posedge clk) begin
    if (bank_watch) begin
      int unsigned total;
      int unsigned lines;
      total = 0;
      for (int p = 0; p < NumLlcPorts; p++) begin
        lines = bank_flights[1][p] + bank_held[1][p];
        if (lines > bank_peak[p]) bank_peak[p] = lines;
        total += lines;
      end
      if (total > bank_peak_total) bank_peak_total = total;
    end
  end

  function automatic longint unsigned evicted_total();
    longint unsigned n = 0;
    for (int i = 0; i < NoteKinds; i++) n += pf_end[EndEvicted][i];
    return n;
  endfunction

  // A lone core walks a chain with a lookahead above half its buffer. By the
  // port choice its lines alternate over both banks while both hold an
  // invalid line, so the walk's lines fit and none is evicted before use.
  task automatic test_lone_core_banks();
    line_addr_t             chain          [$];
    int unsigned            length = 40;
    int unsigned            lookahead;
    longint unsigned        hits_before;
    longint unsigned        late_before;
    longint unsigned        evicted_before;
    longint unsigned        hits;
    longint unsigned        late;
    longint unsigned        evicted;
    logic            [31:0] value;
    lookahead = Cfg.PbufLines * 3 / 4;
    if (lookahead > 16) begin
      tb_error($sformatf("a buffer of %0d lines needs a lookahead above 16", Cfg.PbufLines));
      return;
    end
    init_block(2'd2, 10, 0, lookahead, 4);
    for (int i = 0; i < length; i++) chain.push_back(fresh_line());
    gen_walk(0, chain, 4, 16'h7, 16'h3, 1'b1);
    wait_idle(20_000);
    wait_cycles(300);

    hits_before     = u_score.hits_per_core[1];
    late_before     = tb_late[1];
    evicted_before  = evicted_total();
    bank_peak       = '{default: 0};
    bank_peak_total = 0;
    bank_watch      = 1'b1;
    gen_walk(1, chain, 30, 16'h7, 16'h3, 1'b0);
    wait_idle(40_000);
    wait_cycles(200);
    bank_watch = 1'b0;

    hits    = u_score.hits_per_core[1] - hits_before;
    late    = tb_late[1] - late_before;
    evicted = evicted_total() - evicted_before;
    tb_info($sformatf(
            "lone core: %0d hits, %0d pending, %0d evicted, peak %0d lines (banks %0d and %0d)",
            hits, late, evicted, bank_peak_total, bank_peak[0], bank_peak[1]));

    // The case needs more lines at once than one bank holds
    if (bank_peak_total <= BankLines)
      tb_error($sformatf("the walk held at most %0d lines, not above one bank of %0d",
                         bank_peak_total, BankLines));
    if (bank_peak[0] == 0 || bank_peak[1] == 0) tb_error("the walk used one bank only");
    check_chain_replay(hits, late, length);
    if (evicted != 0) tb_error($sformatf("%0d lines evicted before use", evicted));
    core_counter(1, CntEvicted, value);
    if (value != 0) tb_error($sformatf("EVICTED[1] %0d", value));
    core_counter(1, CntUsed, value);
    if (value != 32'(u_score.hits_per_core[1]))
      tb_error($sformatf("USED[1] %0d, testbench counted %0d hits", value, u_score.hits_per_core[1]
               ));
  endtask

  // History starvation within the read bound. Core 1 starts a stream on a chain that core 0
  // recorded and hits its first successor before the first history line returns. From the hit
  // the stream may offer an address but has none until that line returns, so HIST_STARVED counts
  // those cycles. Core 2 runs no stream and counts none. The read latency stays inside the 80
  // cycles of the read bound, because a first line answered later than the bound plus the request
  // path kills a catching-up stream before any starved cycle.
  localparam int unsigned StarveReadLatency = 76;
  localparam int unsigned StarveLlcLatency = 40;
  localparam int unsigned StarveGap = 50;
  // Fewest starved cycles for the case to count as reached
  localparam int unsigned StarveMinimum = 10;
  // Cycles from the hit's lookup handshake until the stream's counts allow an offer
  localparam int unsigned StarveHitMargin = 8;
  // The request and answer path inside the block, about 16 cycles by the specification
  localparam int unsigned StarvePath = 16;

  task automatic test_hist_starved();
    localparam int Recorder = 0;
    localparam int Follower = 1;
    localparam int Idle = 2;
    line_addr_t             chain          [       $];
    asid_t                  asid = 16'h21;
    vmid_t                  vmid = 16'h21;
    logic            [31:0] first_count    [MaxCores];
    logic            [31:0] last_count     [MaxCores];
    logic            [31:0] first_killed;
    logic            [31:0] last_killed;
    longint unsigned        hits_before;
    longint unsigned        trigger_at = 0;
    longint unsigned        hit_at = 0;
    longint unsigned        first_done = 0;
    longint unsigned        last_done;
    longint unsigned        low;
    longint unsigned        high;
    longint unsigned        rise;
    int unsigned            waited = 0;
    counters_t              snap;

    // Four complete history lines of the recorder, written back to memory
    init_block(2'd1, 10, 0, 8, 4);
    pad_open_line(Recorder, asid, vmid);
    new_chain(chain, 4 * SlotsPerLine);
    foreach (chain[i]) push_op(Recorder, OpRetire, chain[i], asid, vmid, 1'b0, 2);
    wait_idle(20_000);
    wait_cycles(300);
    if (cur_slot[Recorder] != 0)
      tb_error($sformatf("recorder's open line holds %0d records, expected 0", cur_slot[Recorder]));

    // History reads from memory take StarveReadLatency cycles
    axi_ar_ready_pct = 100;
    axi_r_gap_pct    = 0;
    axi_r_lat_min    = StarveReadLatency;
    axi_r_lat_max    = StarveReadLatency;
    llc_lat_min      = StarveLlcLatency;
    llc_lat_max      = StarveLlcLatency;
    region_watch(sh_ring_base[Recorder], ring_end(Recorder));
    for (int c = 0; c < NumCores; c++) core_counter(c, CntHistStarved, first_count[c]);
    core_counter(Follower, CntKilled, first_killed);
    hits_before = u_score.hits_per_core[Follower];

    // Trigger on the chain head, then a hit on its first successor
    push_op(Follower, OpLookup, chain[0], asid, vmid, 1'b0, StarveGap);
    push_op(Follower, OpLookup, chain[1], asid, vmid, 1'b0, 0);
    while (hit_at == 0 && waited < 4 * StarveReadLatency) begin
      @(posedge clk);
      waited++;
      if (lookup_req[Follower].valid === 1'b1 && lookup_ready[Follower] === 1'b1) begin
        if (lookup_req[Follower].addr == chain[0]) trigger_at = cycle;
        if (lookup_req[Follower].addr == chain[1]) hit_at = cycle;
      end
    end

    // First and last answer of the stream's history reads
    while ((region_reads == 0 || region_outstanding != 0) && waited < 4 * StarveReadLatency) begin
      @(posedge clk);
      waited++;
      if (first_done == 0 && region_reads != 0 && region_outstanding < region_reads)
        first_done = cycle;
    end
    last_done = region_last_done;
    wait_idle(20_000);
    wait_cycles(200);
    for (int c = 0; c < NumCores; c++) core_counter(c, CntHistStarved, last_count[c]);
    core_counter(Follower, CntKilled, last_killed);
    if (trigger_at == 0 || hit_at == 0 || first_done == 0) begin
      tb_error($sformatf(
               "trigger at %0d, hit lookup at %0d, first history answer at %0d",
               trigger_at,
               hit_at,
               first_done
               ));
      return;
    end
    if (u_score.hits_per_core[Follower] != hits_before + 1)
      tb_error($sformatf(
               "core %0d hit %0d lines, expected its first successor only",
               Follower,
               u_score.hits_per_core[Follower] - hits_before
               ));
    if (first_done < hit_at + StarveHitMargin + StarveMinimum)
      tb_error(
          $sformatf(
          "first history answer at %0d, too soon after the hit at %0d to starve", first_done, hit_at
          ));

    // The stream starves from the hit until its first line is answered. Before the hit its
    // run-ahead count equals its depth, so it is held by its counts and not starved.
    low  = first_done - (hit_at + StarveHitMargin);
    high = last_done + StarvePath - hit_at;
    rise = last_count[Follower] - first_count[Follower];
    tb_info($sformatf(
            "starvation: trigger %0d, hit %0d, %0d history reads answered from %0d to %0d, HIST_STARVED[%0d] rose by %0d, bounds %0d to %0d",
            trigger_at,
            hit_at,
            region_reads,
            first_done,
            last_done,
            Follower,
            rise,
            low,
            high
            ));
    if (rise < low || rise > high)
      tb_error($sformatf(
               "HIST_STARVED[%0d] rose by %0d, expected %0d to %0d", Follower, rise, low, high));
    foreach (last_count[c]) begin
      if (c < NumCores && c != Follower && last_count[c] != first_count[c])
        tb_error($sformatf(
                 "HIST_STARVED[%0d] of a core without a stream rose by %0d",
                 c,
                 last_count[c] - first_count[c]
                 ));
    end
    if (last_count[Idle] != 0)
      tb_error($sformatf("HIST_STARVED[%0d] of an idle core is %0d", Idle, last_count[Idle]));

    // Answered within the bound, two lookups and no mismatch: the stream lives
    if (last_killed != first_killed)
      tb_error($sformatf(
               "KILLED[%0d] rose by %0d, expected no kill of a stream answered within the read bound",
               Follower,
               last_killed - first_killed
               ));

    axi_r_lat_min = 4;
    axi_r_lat_max = 40;
    llc_lat_min   = 40;
    llc_lat_max   = 60;
    read_counters_settled(snap);
    print_counters(snap);
    check_counters(snap, 1'b1);
    check_history_rings();
  endtask

  // Review R8: flush by ASID during active streams
  task automatic test_r8_flush();
    line_addr_t      chain         [$];
    longint unsigned issued_before;
    init_block(2'd1, 10, 0, 8, 0);
    new_chain(chain, 60);
    record_chain(0, chain, 16'h7, 16'h4);
    for (int i = 0; i < 10; i++) push_op(1, OpLookup, chain[i], 16'h7, 16'h4, 1'b1, 20);
    wait_idle(5000);
    for (int i = 10; i < 30; i++) push_op(1, OpLookup, chain[i], 16'h7, 16'h4, 1'b1, 20);
    wait_cycles(30);
    reg_write(RegMaintArg, 32'h0000_0007);
    reg_write(RegMaintCmd, 32'(OpFlushAsid));
    wait_maint_done(100_000);
    wait_idle(10_000);
    wait_cycles(100);
    issued_before = u_score.issued_per_core[1];
    push_op(1, OpLookup, chain[40], 16'h7, 16'h4, 1'b0, 0);
    wait_cycles(300);
    if (u_score.issued_per_core[1] != issued_before)
      tb_error($sformatf(
               "%0d prefetches issued after a miss on a flushed line",
               u_score.issued_per_core[1] - issued_before
               ));
  endtask

  // Review R9 (a): a pre-reset line with the tag of a line whose write failed
  task automatic test_r9_stale_tag();
    line_addr_t        old_chain      [$];
    line_addr_t        new_chain_lines[$];
    logic       [31:0] value;
    init_block(2'd1, 6, 0, 8, 4);
    new_chain(old_chain, 30);
    record_chain(0, old_chain, 16'h2, 16'h2);
    reg_write(RegMaintCmd, 32'(OpDrain) | (32'd0 << 8));
    wait_maint_done(20_000);
    wait_idle(5000);

    do_reset(5);
    wait_ready_after_reset();

    // The first line after reset fails to write
    begin
      err_range_t range;
      range.lo       = RingRegion;
      range.hi       = RingRegion + 63;
      range.resp     = AxiRespSlvErr;
      range.on_read  = 1'b0;
      range.on_write = 1'b1;
      err_ranges.push_back(range);
    end
    reg_write(RegIrqEnable, 32'h1);
    init_block(2'd1, 6, 0, 8, 4);
    new_chain(new_chain_lines, 30);
    record_chain(0, new_chain_lines, 16'h2, 16'h2);
    ring_check_off[0] = 1'b1;
    wait_cycles(300);
    reg_read(RegErrStatus, value);
    if (!value[0] || value[6:4] != 3'd2 || value[11:8] != 4'd0)
      tb_error($sformatf("ERR_STATUS %h, expected a history write SLVERR of core 0", value));
    reg_expect(RegErrAddrLo, RingRegion[31:0], "ERR_ADDR_LO");
    reg_read(core_reg(0, CoreCtrl), value);
    if (value[8]) tb_error("rec_enable of core 0 still set after its history write failed");
    if (irq !== 1'b1) tb_error("irq_o low after a metadata error");
    err_ranges.delete();

    // A trigger on the new chain reads ring line 0: stale, so no old address issues
    u_score.watch_core = 1;
    u_score.watch_allowed.delete();
    u_score.watch_allowed[new_chain_lines[1]] = 1'b1;
    u_score.watch_allowed[new_chain_lines[2]] = 1'b1;
    push_op(1, OpLookup, new_chain_lines[0], 16'h2, 16'h2, 1'b0, 0);
    wait_cycles(400);
    u_score.watch_core = -1;
  endtask

  // A snoop in the fill cycle and in the cycle after it
  task automatic test_snoop_fill_race();
    line_addr_t chain[$];
    u_score.expect_samples = 1'b1;
    init_block(2'd1, 10, 0, 8, 0);
    new_chain(chain, 30);
    record_chain(1, chain, 16'h4, 16'h4);
    u_llc.race_addr   = chain[6];
    u_llc.race_offset = 0;
    u_llc.race_armed  = 1'b1;
    foreach (chain[i]) push_op(0, OpLookup, chain[i], 16'h4, 16'h4, 1'b1, 40);
    wait_idle(20_000);
    u_llc.race_addr   = chain[9];
    u_llc.race_offset = 1;
    u_llc.race_armed  = 1'b1;
    foreach (chain[i]) push_op(2, OpLookup, chain[i], 16'h4, 16'h4, 1'b1, 40);
    wait_idle(20_000);
    if (u_llc.race_fills != 2)
      tb_error($sformatf("%0d of 2 snoop and fill races exercised", u_llc.race_fills));
  endtask

  // A ring wrap leaves a stale index pointer: only the stored successors may issue
  task automatic test_ring_wrap();
    line_addr_t      chain         [$];
    longint unsigned issued_before;
    counters_t       cnt_start;
    counters_t       cnt_end;
    init_block(2'd1, 6, 0, 8, 0);
    new_chain(chain, 20);
    record_chain(0, chain, 16'h6, 16'h6);
    for (int i = 0; i < 64 * 12 + 40; i++)
      push_op(0, OpAccessFast, mix_line(9, $urandom, i), 16'h6, 16'h6, 1'b0, 1);
    wait_idle(20_000);
    wait_cycles(200);
    read_counters(cnt_start);
    issued_before      = u_score.issued_per_core[1];
    u_score.watch_core = 1;
    u_score.watch_allowed.delete();
    u_score.watch_allowed[chain[1]] = 1'b1;
    u_score.watch_allowed[chain[2]] = 1'b1;
    push_op(1, OpLookup, chain[0], 16'h6, 16'h6, 1'b0, 0);
    wait_cycles(400);
    u_score.watch_core = -1;
    read_counters(cnt_end);
    tb_info($sformatf(
            "ring wrap: %0d prefetches after the stale trigger, kills %0d",
            u_score.issued_per_core[1] - issued_before,
            cnt_end[1][cnt_index(
                CntKilled
            )] - cnt_start[1][cnt_index(
                CntKilled
            )]
            ));
  endtask

  // A stream head reads a line still in the combiner
  task automatic test_combiner_head();
    line_addr_t      chain       [$];
    longint unsigned hits_before;
    u_score.expect_samples = 1'b1;
    init_block(2'd1, 10, 0, 8, 0);
    new_chain(chain, 8);
    foreach (chain[i]) push_op(0, OpAccessFast, chain[i], 16'h8, 16'h8, 1'b0, 1);
    wait_idle(2000);
    wait_cycles(30);
    hits_before = u_score.hits_per_core[1];
    foreach (chain[i]) push_op(1, OpLookup, chain[i], 16'h8, 16'h8, 1'b1, 60);
    wait_idle(10_000);
    tb_info($sformatf("combiner head: %0d of 7 hits", u_score.hits_per_core[1] - hits_before));
    if (u_score.hits_per_core[1] - hits_before != 7)
      tb_error(
          $sformatf(
          "%0d of 7 lines after the head hit the buffer", u_score.hits_per_core[1] - hits_before));
  endtask

  // Stray LLC response and AXI errors on history and bucket traffic
  task automatic test_errors();
    line_addr_t        chain        [$];
    logic       [31:0] value;
    logic       [31:0] stray_before;
    reg_write(RegIrqEnable, 32'h1);
    init_block(2'd1, 8, 0, 8, 4);

    // Stray response on port 1
    reg_read(RegStrayOrError, stray_before);
    @(posedge clk);
    stray_rsp.id   <= 7'h55;
    stray_rsp.data <= data_random();
    stray_port     <= 1;
    llc_strays++;
    @(posedge clk);
    stray_port <= -1;
    wait_cycles(4);
    reg_read(RegStrayOrError, value);
    if (value != stray_before + 1)
      tb_error($sformatf("STRAY_OR_ERROR %0d after a stray response", value));

    // History write error on core 1, core 0 keeps recording
    begin
      err_range_t range;
      range.lo       = RingRegion + RingStride;
      range.hi       = RingRegion + RingStride + 4095;
      range.resp     = AxiRespDecErr;
      range.on_read  = 1'b0;
      range.on_write = 1'b1;
      err_ranges.push_back(range);
    end
    new_chain(chain, 30);
    foreach (chain[i]) begin
      push_op(0, OpAccessFast, chain[i], 16'h1, 16'h1, 1'b0, 1);
      push_op(1, OpAccessFast, mix_line(10, $urandom, i), 16'h1, 16'h1, 1'b0, 1);
    end
    wait_idle(20_000);
    wait_cycles(300);
    ring_check_off[1] = 1'b1;
    reg_read(RegErrStatus, value);
    if (!value[0] || value[6:4] != 3'd3 || value[11:8] != 4'd1)
      tb_error($sformatf("ERR_STATUS %h, expected a history write DECERR of core 1", value));
    reg_read(core_reg(1, CoreStatus), value);
    if (!value[0]) tb_error("CORE_STATUS.rec_error of core 1 clear after its write error");
    reg_read(core_reg(0, CoreCtrl), value);
    if (!value[8]) tb_error("core 0 lost rec_enable on core 1's error");
    if (irq !== 1'b1) tb_error("irq_o low after a metadata error");
    reg_write(RegErrStatus, 32'h3);
    reg_write(RegIrqStatus, 32'h1);
    wait_cycles(2);
    if (irq !== 1'b0) tb_error("irq_o high after the error status was cleared");
    err_ranges.delete();

    // History read error: the reading stream is killed and the ring's core logged
    begin
      err_range_t range;
      counters_t  cnt_start;
      counters_t  cnt_end;
      range.lo       = RingRegion;
      range.hi       = RingRegion + (phys_addr_t'(1) << 20);
      range.resp     = AxiRespSlvErr;
      range.on_read  = 1'b1;
      range.on_write = 1'b0;
      err_ranges.push_back(range);
      read_counters(cnt_start);
      push_op(2, OpLookup, chain[0], 16'h1, 16'h1, 1'b0, 0);
      wait_cycles(400);
      read_counters(cnt_end);
      reg_read(RegErrStatus, value);
      if (!value[0] || value[6:4] != 3'd0 || value[11:8] != 4'd0)
        tb_error($sformatf("ERR_STATUS %h, expected a history read SLVERR of core 0", value));
      if (cnt_end[2][cnt_index(CntKilled)] == cnt_start[2][cnt_index(CntKilled)])
        tb_error("the stream whose history read failed was not killed");
      err_ranges.delete();
    end
    check_history_rings();
  endtask

  // Acceptance: every trace family interleaved over the cores, hinted, 1/4 sampling, light snoops
  task automatic test_accept_mixed();
    counters_t   snap;
    int unsigned pieces = 40;
    int unsigned left          [MaxCores];
    int unsigned leaves = 1024;
    if ($value$plusargs("pieces=%d", pieces));
    u_score.expect_samples = 1'b1;
    init_block(2'd2, 10, 2, 8, 4);

    // Sampling stays pinned at 1/4, and the lookahead is left to the throttle
    reg_write(RegThrottle, (32'd8 << 4) | (32'h1 << 12) | (32'd2 << 16) | (32'd4 << 24));
    for (int c = 0; c < MaxCores; c++) left[c] = (c < NumCores) ? pieces : 0;
    while (!cores_idle(
        NumCores
    ) || left.sum() with (int'(item)) != 0) begin
      for (int c = 0; c < NumCores; c++) begin
        if (left[c] != 0 && core_q[c].size() < 8) begin
          gen_mixed(c, leaves, 1'b1);
          left[c]--;
        end
      end
      if (chance(1)) random_coherence(leaves);
      @(posedge clk);
    end
    drain_trace(200_000);
    read_counters_settled(snap);
    print_counters(snap);
    check_counters(snap, 1'b1);
    report_acceptance("accept_mixed", snap, 1'b0);
    check_history_rings();
    u_score.check_table(NumCores);
  endtask

  // ==========================================================================
  // Maintenance and build-range tests
  // ==========================================================================

  `include "tb_top_maint.svh"
  `include "tb_top_race.svh"
  `include "tb_top_sat.svh"
  `include "tb_top_pfrate.svh"
  `include "tb_top_rate.svh"
  // The supply accounting reads the stream engine, combiner and manager
  // inside, so the gate-level build leaves it out
`ifndef DPF_GATE_LEVEL
  `include "tb_top_supply.svh"
`endif
  `include "tb_top_accept.svh"
  `include "tb_top_region.svh"
  `include "tb_top_spec.svh"
  `include "tb_top_audit.svh"
  `include "tb_top_reset.svh"
  `include "tb_top_invall.svh"
  `include "tb_top_stray.svh"

  // ==========================================================================
  // Main
  // ==========================================================================

  // Common start of every test
  task automatic start_test();
    int unsigned seed;
    rst_ni     = 1'b0;
    lookup_req = '0;
    retire_req = '0;
    hint_req   = '0;
    apb_req    = '0;
    stray_rsp  = '0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if ($value$plusargs("max_cycles=%d", watchdog_limit));
    if ($value$plusargs("max_errors=%d", max_errors));
    idx_sets    = Cfg.IndexEntries / IndexWays;
    stall_lines = Cfg.WriteQueueLines / 2;
    tb_info($sformatf("test %s, build %0d, seed %0d", test_name, Build, seed));

    do_reset(10);
    wait_ready_after_reset();
  endtask

  // Lookahead curve on the L1-miss range scan, one test per pinned value
  task automatic run_curve_point(input int unsigned lookahead);
    scan_lookahead = lookahead;
    test_accept_scan();
  endtask

  // Test dispatch
  // Each test runs in a fork of its own, which Verilator compiles to a function of its own.
  // Called directly, every test task is inlined into this one process, and the C++ compile of
  // that single function then dominates the build.
  task automatic run_test(input string name, output bit known);
    known = 1'b1;
    case (name)
      "smoke":                 fork test_smoke(); join
      "e2e_chain":             fork test_e2e_chain(); join
      "random":                fork test_random(); join
      "reset_mid":             fork test_reset_mid(); join
      "r2_upgrade":            fork test_r2_upgrade(); join
      "r5_latency":            fork test_r5_latency(); join
      "r5_latency_unserved":   fork test_r5_latency(); join
      "r6_chain40":            fork test_r6_chain40(); join
      "lone_core_banks":       fork test_lone_core_banks(); join
      "hist_starved":          fork test_hist_starved(); join
      "r8_flush":              fork test_r8_flush(); join
      "r9_stale_tag":          fork test_r9_stale_tag(); join
      "snoop_race":            fork test_snoop_fill_race(); join
      "ring_wrap":             fork test_ring_wrap(); join
      "combiner_head":         fork test_combiner_head(); join
      "errors":                fork test_errors(); join
      "accept_scan":           fork test_accept_scan(); join
      "accept_scan_unfiltered": begin
        l1_filter = 1'b0;
        fork test_accept_scan(); join
      end
      "accept_mixed":          fork test_accept_mixed(); join
      "saturation":            fork test_sat_recurring(4000, 256, 1500); join
      "saturation_short":      fork test_sat_recurring(1000, 128, 1000); join
      "saturation_chains":     fork test_sat_chains(); join
      "saturation_overload":   fork test_sat_overload(2000); join
      "record_rate_new":       fork test_record_rate_new(3000); join
      "v1_open_line":          fork test_v1_open_line(); join
      "v2_realloc":            fork test_v2_realloc(1'b0, 1'b0); join
      "v2_realloc_stale":      fork test_v2_realloc(1'b1, 1'b0); join
      "v2_realloc_held":       fork test_v2_realloc(1'b0, 1'b1); join
      "v2_drain_move":         fork test_v2_drain_move(); join
      "flush_asid":            fork test_flush_active(OpFlushAsid, 16'h0007, 16'h0000); join
      "flush_vmid":            fork test_flush_active(OpFlushVmid, 16'h0000, 16'h0005); join
      "flush_both":            fork test_flush_active(OpFlushBoth, 16'h0007, 16'h0005); join
      "flush_fill":            fork test_flush_fill(); join
      "drain_resize":          fork test_drain_resize(); join
      "invall_traffic":        fork test_invall_traffic(); join
      "invall_lookups":        fork test_invall_lookups(); join
      "invall_records":        fork test_invall_records(); join
      "invall_line_complete":  fork test_invall_line_complete(); join
      "invall_first_updates":  fork test_invall_first_updates(); join
      "reset_ports":           fork test_reset_ports(); join
      "fill_lookup":           fork test_fill_lookup(); join
      "fill_snoop":            fork test_fill_snoop(); join
      "lookup_snoop":          fork test_lookup_snoop(); join
      "inflight_full":         fork test_inflight_full(); join
      "spec_registers":        fork test_spec_registers(); join
      "spec_err_fill":         fork test_spec_err_fill(); join
      "spec_err_victim":       fork test_spec_err_victim(); join
      "spec_err_walk":         fork test_spec_err_walk(1'b0); join
      "spec_wrap_stale":       fork test_spec_wrap(1'b0); join
      "spec_wrap_torn":        fork test_spec_wrap(1'b1); join
      "spec_poison":           fork test_spec_poison(); join
      "spec_reset_noinit":     fork test_spec_reset_noinit(); join
      "spec_dedup":            fork test_spec_dedup(); join
      "spec_hint_retire":      fork test_spec_hint_retire(); join
      "spec_throttle":         fork test_spec_throttle(); join
      "spec_combiner_queued":  fork test_spec_combiner_queued(); join
      "spec_ring_hold":        fork test_spec_ring_hold(); join
      "spec_snoop_mask":       fork test_spec_snoop_mask(); join
      "spec_planted":          fork test_spec_planted(); join
      "spec_err_walk_write":   fork test_spec_err_walk(1'b1); join
      "reset_hold_outputs":    fork test_reset_hold_outputs(); join
      "kill_threshold":        fork test_kill_threshold(); join
      "sample_range":          fork test_sample_range(); join
      "successors_at_once":    fork test_successors_at_once(); join
      "record_overflow":       fork test_record_overflow(); join
      "drain_boundary":        fork test_drain_boundary(); join
      "first_successor_pair":  fork test_first_successor_pair(); join
      "drain_release":         fork test_drain_release(); join
      "drain_kills_readers":   fork test_drain_kills_readers(); join
      "drain_hit_race":        fork test_drain_hit_race(); join
      "stray_same_cycle":      fork test_stray_same_cycle(); join
      "reset_apb_setup":       fork test_reset_apb_setup(); join
      "reset_lookup_flight":   fork test_reset_lookup_flight(); join
      "w1_first_successor":    fork test_w1_first_successor(); join
      "w2_fast_core":          fork test_w2_fast_core(1000, 800); join
      "pf_rate_chain":         fork test_pf_rate_chain(4); join
      "pf_rate_chain_g6":      fork test_pf_rate_chain(6); join
      "pf_rate_chain_g8":      fork test_pf_rate_chain(8); join
      "pf_rate_chain_lost":    fork test_pf_rate_chain(4); join
      "pf_rate_chain_lost_b":  fork test_pf_rate_chain(4); join
      "pf_rate_chain_lost_g6": fork test_pf_rate_chain(6); join
      "pf_rate_chain_convoy":  fork test_pf_rate_chain(4); join
      "pf_rate_chain_convoy_b": fork test_pf_rate_chain(4); join
      "pf_rate_chain_convoy_c": fork test_pf_rate_chain(4); join
      "pf_rate_chain_four_g2": fork test_pf_rate_chain(2); join
      "region_end_short":      fork test_region_scan(20); join
      "region_end_long":       fork test_region_scan(60); join
      "region_end_saturation": fork test_region_saturation(2000); join
      "region_end_saturation_long": fork test_region_saturation(4000); join
      "scan_la1":              fork run_curve_point(1); join
      "scan_la2":              fork run_curve_point(2); join
      "scan_la4":              fork run_curve_point(4); join
      "scan_la6":              fork run_curve_point(6); join
      "scan_la8":              fork run_curve_point(8); join
      "scan_la12":             fork run_curve_point(12); join
      "scan_la16":             fork run_curve_point(16); join
      default:                 known = 1'b0;
    endcase
  endtask

  initial begin
    bit known;
    start_test();
    run_test(test_name, known);
    if (!known) tb_error($sformatf("unknown test %s", test_name));
    finish_test();
  end

endmodule
