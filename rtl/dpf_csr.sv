// ============================================================================
// dpf_csr.sv : APB4 registers, maintenance and counters
// ============================================================================

module dpf_csr
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg       = DefaultCfg,
  parameter type      apb_req_t = dpf_pkg::apb_req_t,
  parameter type      apb_rsp_t = dpf_pkg::apb_rsp_t
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  apb_req_t                         apb_req_i,
  output apb_rsp_t                         apb_rsp_o,
  output logic                             irq_o,
  output csr_cfg_t                         cfg_o,
  output maint_t                           maint_o,
  output logic          [Cfg.NumCores-1:0] rec_active_o,
  output logic          [Cfg.NumCores-1:0] pf_active_o,
  output logic                             port_ready_o,
  input  logic                             idx_walk_done_i,
  input  logic                             ifl_walk_done_i,
  input  logic                             ifl_walk_failed_i,
  input  logic          [Cfg.NumCores-1:0] drain_done_i,
  input  logic          [Cfg.NumCores-1:0] hist_busy_i,
  output logic          [Cfg.NumCores-1:0] ring_hold_o,
  input  mif_err_t                         err_i,
  input  lookahead_t    [Cfg.NumCores-1:0] lookahead_i,
  input  sample_exp_t   [Cfg.NumCores-1:0] sample_exp_i,
  input  rec_cnt_t      [Cfg.NumCores-1:0] rec_cnt_i,
  input  str_cnt_t      [Cfg.NumCores-1:0] str_cnt_i,
  input  idx_core_cnt_t [Cfg.NumCores-1:0] idx_core_cnt_i,
  input  idx_cnt_t                         idx_cnt_i,
  input  pfq_core_cnt_t [Cfg.NumCores-1:0] pfq_core_cnt_i,
  input  pbuf_cnt_t     [Cfg.NumCores-1:0] pbuf_cnt_i,
  input  ifl_cnt_t                         ifl_cnt_i,
  input  hwc_cnt_t                         hwc_cnt_i,
  input  err_cnt_t                         pfq_err_cnt_i,
  input  err_cnt_t                         mif_err_cnt_i
);

  localparam int unsigned NumCores = Cfg.NumCores;

  // ==========================================================================
  // Register map
  // ==========================================================================

  typedef logic [ApbDataWidth-1:0] word_t;
  typedef logic [3:0] strobe_t;
  typedef logic [11:0] offset_t;

  localparam logic [3:0] GlobalPage = 4'h0;
  localparam logic [3:0] CorePage = 4'h1;

  localparam offset_t IdOff = 12'h000;
  localparam offset_t BuildOff = 12'h004;
  localparam offset_t CtrlOff = 12'h008;
  localparam offset_t TableBaseLoOff = 12'h010;
  localparam offset_t TableBaseHiOff = 12'h014;
  localparam offset_t TableSizeOff = 12'h018;
  localparam offset_t ThrottleOff = 12'h020;
  localparam offset_t ThrLimitsOff = 12'h024;
  localparam offset_t MaintCmdOff = 12'h030;
  localparam offset_t MaintArgOff = 12'h034;
  localparam offset_t MaintStatusOff = 12'h038;
  localparam offset_t ErrStatusOff = 12'h040;
  localparam offset_t ErrAddrLoOff = 12'h044;
  localparam offset_t ErrAddrHiOff = 12'h048;
  localparam offset_t IrqEnableOff = 12'h050;
  localparam offset_t IrqStatusOff = 12'h054;
  localparam offset_t GlobalCntOff = 12'h100;
  localparam offset_t GlobalCntEnd = 12'h120;

  localparam logic [7:0] CoreCtrlOff = 8'h00;
  localparam logic [7:0] RingBaseLoOff = 8'h04;
  localparam logic [7:0] RingBaseHiOff = 8'h08;
  localparam logic [7:0] RingSizeOff = 8'h0c;
  localparam logic [7:0] CoreStatusOff = 8'h10;
  localparam logic [7:0] CoreCntOff = 8'h40;
  localparam logic [7:0] CoreCntEnd = 8'h8c;

  localparam word_t IdValue = 32'h4450_4631;

  // Reset values and limits
  localparam int unsigned TableLog2Min = $clog2(Cfg.IndexEntries / IndexWays);
  localparam int unsigned TableLog2Max = 24;
  localparam int unsigned RingLog2Reset = 10;
  localparam lookahead_t LookaheadReset = 5'd8;
  localparam sample_exp_t SampleExpReset = 3'd2;
  localparam logic [KillThreshWidth-1:0] KillThreshReset = 4'd4;
  localparam logic [3:0] UsedHiReset = 4'd2;
  localparam logic [3:0] UsedLoReset = 4'd1;
  localparam logic [3:0] LateHiReset = 4'd2;

  localparam word_t BuildValue = {
    3'b0, 5'($clog2(Cfg.IndexEntries)), 8'(Cfg.PbufLines), 8'(Cfg.NumStreams), 8'(Cfg.NumCores)
  };

  // Interrupt causes
  localparam int unsigned IrqCauses = 2;

  // Byte lanes with their strobe set take the new value
  function automatic word_t merge_strobe(word_t old_value, word_t new_value, strobe_t strobe);
    word_t merged;
    for (int b = 0; b < 4; b++) begin
      merged[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return merged;
  endfunction

  function automatic word_t strobe_mask(strobe_t strobe);
    word_t mask;
    for (int b = 0; b < 4; b++) begin
      mask[8*b+:8] = {8{strobe[b]}};
    end
    return mask;
  endfunction

  function automatic logic [4:0] clamp_log2(logic [4:0] value, int unsigned low, int unsigned high);
    if (32'(value) < low) begin
      return 5'(low);
    end else if (32'(value) > high) begin
      return 5'(high);
    end
    return value;
  endfunction

  // ==========================================================================
  // Register state
  // ==========================================================================

  logic                              ctrl_enable_q;
  page_base_t                        table_base_q;
  logic        [ TableLog2Width-1:0] table_log2_q;
  logic                              pin_lookahead_q;
  lookahead_t                        lookahead_q;
  logic                              pin_sample_q;
  sample_exp_t                       sample_exp_q;
  logic        [KillThreshWidth-1:0] kill_threshold_q;
  logic        [                3:0] used_hi_shift_q;
  logic        [                3:0] used_lo_shift_q;
  logic        [                3:0] late_hi_shift_q;
  word_t                             maint_arg_q;
  logic        [      IrqCauses-1:0] irq_enable_q;
  logic        [      IrqCauses-1:0] irq_status;

  rec_mode_e   [       NumCores-1:0] mode_q;
  logic        [       NumCores-1:0] pf_enable_q;
  logic        [       NumCores-1:0] rec_enable_q;
  logic        [       NumCores-1:0] rec_error_q;
  page_base_t  [       NumCores-1:0] ring_base_q;
  ring_log2_t  [       NumCores-1:0] ring_log2_q;

  // Error log
  logic                              err_valid;
  logic                              err_overflow;
  err_kind_e                         err_kind;
  err_src_e                          err_src;
  core_id_t                          err_core;
  phys_addr_t                        err_addr;

  // Maintenance
  logic                              maint_busy;
  logic                              inv_all_running;
  logic                              maint_done;
  logic                              maint_rejected;
  logic                              init_done;
  logic                              walk_failed;
  logic        [       NumCores-1:0] drain;
  logic        [       NumCores-1:0] drained;
  logic        [       NumCores-1:0] ring_reset_q;
  logic        [       NumCores-1:0] hist_busy_q;
  logic        [       NumCores-1:0] drain_done_q;
  logic        [       NumCores-1:0] ring_write_hold_q;

  logic                              port_ready_q;

  // ==========================================================================
  // APB access
  // ==========================================================================

  // Every access takes two access cycles. The address is captured in the
  // setup phase, the read data is selected and registered in the first access
  // cycle, and PREADY, PRDATA and PSLVERR come from flops in the second.
  // A setup phase that fell in reset is missed, so the address is then taken
  // from the held PADDR in the first access cycle after reset, and the access
  // cycles are counted from the next one.
  logic        [   ApbAddrWidth-1:0] addr_q;
  logic                              addr_held_q;
  logic                              wait_done_q;
  word_t                             rdata_q;
  logic                              slverr_q;
  logic                              access_first;
  logic                              access_last;
  logic                              ring_wait;
  logic                              access_end;
  logic                              wr_access;
  word_t                             wdata;
  strobe_t                           wstrobe;

  assign access_first = apb_req_i.psel && apb_req_i.penable && addr_held_q && !wait_done_q;
  assign access_last  = apb_req_i.psel && apb_req_i.penable && wait_done_q;
  assign access_end   = access_last && !ring_wait;
  assign wr_access    = access_end && apb_req_i.pwrite;
  assign wdata        = apb_req_i.pwdata;
  assign wstrobe      = apb_req_i.pstrb;

  // Protection attributes are not checked
  logic unused_pprot;

  assign unused_pprot = ^apb_req_i.pprot;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  logic           global_page;
  logic           core_page;
  offset_t        global_offset;
  core_id_t       core_sel;
  logic     [7:0] core_offset;
  logic           core_exists;
  logic           global_cnt_hit;
  logic           core_cnt_hit;
  logic           global_reg_hit;
  logic           core_reg_hit;
  logic           mapped;

  // Address bits [1:0] are ignored
  assign global_page = addr_q[15:12] == GlobalPage;
  assign core_page = addr_q[15:12] == CorePage;
  assign global_offset = {addr_q[11:2], 2'b00};
  assign core_sel = addr_q[11:8];
  assign core_offset = {addr_q[7:2], 2'b00};
  assign core_exists = 32'(core_sel) < NumCores;

  assign global_cnt_hit = global_page && global_offset >= GlobalCntOff
                       && global_offset <= GlobalCntEnd;
  assign core_cnt_hit   = core_page && core_exists && core_offset >= CoreCntOff
                       && core_offset <= CoreCntEnd;

  always_comb begin
    unique case (global_offset)
      IdOff, BuildOff, CtrlOff, TableBaseLoOff, TableBaseHiOff, TableSizeOff, ThrottleOff,
      ThrLimitsOff, MaintCmdOff, MaintArgOff, MaintStatusOff, ErrStatusOff, ErrAddrLoOff,
      ErrAddrHiOff, IrqEnableOff, IrqStatusOff:
      global_reg_hit = global_page;
      default: global_reg_hit = 1'b0;
    endcase
    unique case (core_offset)
      CoreCtrlOff, RingBaseLoOff, RingBaseHiOff, RingSizeOff, CoreStatusOff:
      core_reg_hit = core_page && core_exists;
      default: core_reg_hit = 1'b0;
    endcase
  end

  assign mapped = global_reg_hit || core_reg_hit || global_cnt_hit || core_cnt_hit;

  // Ring registers of the addressed core
  logic ring_reg_hit;

  assign ring_reg_hit = core_reg_hit && (core_offset == RingBaseLoOff
                                      || core_offset == RingBaseHiOff
                                      || core_offset == RingSizeOff);

  // Write enables
  logic                wr_global;
  logic [NumCores-1:0] wr_core;

  assign wr_global = wr_access && global_reg_hit;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      wr_core[c] = wr_access && core_reg_hit && 32'(core_sel) == c;
    end
  end

  // ==========================================================================
  // Register images
  // ==========================================================================

  word_t throttle_image;
  word_t thr_limits_image;
  word_t maint_status_image;
  word_t err_status_image;

  assign throttle_image = {
    4'b0,
    kill_threshold_q,
    5'b0,
    sample_exp_q,
    3'b0,
    pin_sample_q,
    3'b0,
    lookahead_q,
    3'b0,
    pin_lookahead_q
  };

  assign thr_limits_image = {12'b0, late_hi_shift_q, 4'b0, used_lo_shift_q, 4'b0, used_hi_shift_q};

  always_comb begin
    maint_status_image               = '0;
    maint_status_image[0]            = maint_busy;
    maint_status_image[1]            = maint_done;
    maint_status_image[2]            = maint_rejected;
    maint_status_image[3]            = init_done;
    maint_status_image[4]            = walk_failed;
    maint_status_image[16+:NumCores] = drained;
  end

  assign err_status_image = {
    18'b0, err_src, err_core, 1'b0, err_kind, 2'b0, err_overflow, err_valid
  };

  // Base bits [31:12] and [45:32] of a 4 KB aligned address
  function automatic word_t base_lo_image(logic [19:0] base_low);
    return {base_low, 12'b0};
  endfunction

  function automatic word_t base_hi_image(logic [13:0] base_high);
    return {18'b0, base_high};
  endfunction

  // ==========================================================================
  // Read multiplexer
  // ==========================================================================

  word_t global_reg_value;
  word_t core_reg_value;
  word_t counter_value;
  word_t rd_value;

  always_comb begin
    global_reg_value = '0;
    unique case (global_offset)
      IdOff:          global_reg_value = IdValue;
      BuildOff:       global_reg_value = BuildValue;
      CtrlOff:        global_reg_value = word_t'(ctrl_enable_q);
      TableBaseLoOff: global_reg_value = base_lo_image(table_base_q[19:0]);
      TableBaseHiOff: global_reg_value = base_hi_image(table_base_q[33:20]);
      TableSizeOff:   global_reg_value = word_t'(table_log2_q);
      ThrottleOff:    global_reg_value = throttle_image;
      ThrLimitsOff:   global_reg_value = thr_limits_image;
      MaintArgOff:    global_reg_value = maint_arg_q;
      MaintStatusOff: global_reg_value = maint_status_image;
      ErrStatusOff:   global_reg_value = err_status_image;
      ErrAddrLoOff:   global_reg_value = err_addr[31:0];
      ErrAddrHiOff:   global_reg_value = word_t'(err_addr[PhysAddrWidth-1:32]);
      IrqEnableOff:   global_reg_value = word_t'(irq_enable_q);
      IrqStatusOff:   global_reg_value = word_t'(irq_status);
      default:        global_reg_value = '0;
    endcase
  end

  always_comb begin
    core_reg_value = '0;
    for (int c = 0; c < NumCores; c++) begin
      if (32'(core_sel) == c) begin
        unique case (core_offset)
          CoreCtrlOff: begin
            core_reg_value = {23'b0, rec_enable_q[c], 3'b0, pf_enable_q[c], 2'b0, mode_q[c]};
          end
          RingBaseLoOff: core_reg_value = base_lo_image(ring_base_q[c][19:0]);
          RingBaseHiOff: core_reg_value = base_hi_image(ring_base_q[c][33:20]);
          RingSizeOff:   core_reg_value = word_t'(ring_log2_q[c]);
          CoreStatusOff: begin
            core_reg_value = {
              15'b0, drained[c], 1'b0, sample_exp_i[c], 3'b0, lookahead_i[c], 3'b0, rec_error_q[c]
            };
          end
          default:       core_reg_value = '0;
        endcase
      end
    end
  end

  always_comb begin
    rd_value = '0;
    if (global_reg_hit) begin
      rd_value = global_reg_value;
    end else if (core_reg_hit) begin
      rd_value = core_reg_value;
    end else if (global_cnt_hit || core_cnt_hit) begin
      rd_value = counter_value;
    end
  end

  // Access pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_q      <= '0;
      addr_held_q <= 1'b0;
      wait_done_q <= 1'b0;
      rdata_q     <= '0;
      slverr_q    <= 1'b0;
    end else begin
      if (apb_req_i.psel && !addr_held_q) begin
        addr_q      <= apb_req_i.paddr;
        addr_held_q <= 1'b1;
      end else if (access_end) begin
        addr_held_q <= 1'b0;
      end
      if (access_first) begin
        wait_done_q <= 1'b1;
        rdata_q     <= apb_req_i.pwrite ? '0 : rd_value;
        slverr_q    <= !mapped;
      end else if (access_end) begin
        wait_done_q <= 1'b0;
      end
    end
  end

  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = access_end;
    apb_rsp_o.prdata  = access_end ? rdata_q : '0;
    apb_rsp_o.pslverr = access_end && slverr_q;
  end

  // ==========================================================================
  // Global registers
  // ==========================================================================

  // The stored image of a RW register is its read value, merged with the written bytes
  word_t wr_merged;
  word_t w1c_value;

  assign wr_merged = merge_strobe(
      global_reg_hit ? global_reg_value : core_reg_value, wdata, wstrobe
  );
  assign w1c_value = wdata & strobe_mask(wstrobe);

  lookahead_t lookahead_written;

  always_comb begin
    lookahead_written = wr_merged[8:4];
    if (lookahead_written == '0) begin
      lookahead_written = 5'd1;
    end else if (32'(lookahead_written) > LookaheadMax) begin
      lookahead_written = 5'(LookaheadMax);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_enable_q    <= 1'b0;
      table_base_q     <= '0;
      table_log2_q     <= 5'(TableLog2Min);
      pin_lookahead_q  <= 1'b1;
      lookahead_q      <= LookaheadReset;
      pin_sample_q     <= 1'b1;
      sample_exp_q     <= SampleExpReset;
      kill_threshold_q <= KillThreshReset;
      used_hi_shift_q  <= UsedHiReset;
      used_lo_shift_q  <= UsedLoReset;
      late_hi_shift_q  <= LateHiReset;
      maint_arg_q      <= '0;
      irq_enable_q     <= '0;
    end else if (wr_global) begin
      unique case (global_offset)
        CtrlOff:        ctrl_enable_q <= wr_merged[0];
        TableBaseLoOff: table_base_q[19:0] <= wr_merged[31:12];
        TableBaseHiOff: table_base_q[33:20] <= wr_merged[13:0];
        TableSizeOff:   table_log2_q <= clamp_log2(wr_merged[4:0], TableLog2Min, TableLog2Max);
        ThrottleOff: begin
          pin_lookahead_q  <= wr_merged[0];
          lookahead_q      <= lookahead_written;
          pin_sample_q     <= wr_merged[12];
          sample_exp_q     <= wr_merged[18:16];
          kill_threshold_q <= wr_merged[27:24];
        end
        ThrLimitsOff: begin
          used_hi_shift_q <= wr_merged[3:0];
          used_lo_shift_q <= wr_merged[11:8];
          late_hi_shift_q <= wr_merged[19:16];
        end
        MaintArgOff:    maint_arg_q <= wr_merged;
        IrqEnableOff:   irq_enable_q <= wr_merged[IrqCauses-1:0];
        default:        ;
      endcase
    end
  end

  // ==========================================================================
  // Per-core registers
  // ==========================================================================

  logic [NumCores-1:0] err_core_hit;
  logic [NumCores-1:0] rec_enable_write;
  logic [NumCores-1:0] rec_enable_set;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      err_core_hit[c]     = err_i.valid && err_i.src != ErrSrcWalk && 32'(err_i.core) == c;
      rec_enable_write[c] = wr_core[c] && core_offset == CoreCtrlOff && wstrobe[1];
      rec_enable_set[c]   = rec_enable_write[c] && wdata[8];
    end
  end

  for (genvar c = 0; c < NumCores; c++) begin : g_core_regs
    logic [1:0] mode_written;

    // Mode 3 is reserved and is stored as off
    assign mode_written = (wr_merged[1:0] == 2'd3) ? 2'(RecOff) : wr_merged[1:0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mode_q[c]       <= RecOff;
        pf_enable_q[c]  <= 1'b0;
        rec_enable_q[c] <= 1'b0;
        rec_error_q[c]  <= 1'b0;
        ring_base_q[c]  <= '0;
        ring_log2_q[c]  <= 5'(RingLog2Reset);
        ring_reset_q[c] <= 1'b0;
      end else begin
        ring_reset_q[c] <= 1'b0;
        if (wr_core[c]) begin
          unique case (core_offset)
            CoreCtrlOff: begin
              mode_q[c]      <= rec_mode_e'(mode_written);
              pf_enable_q[c] <= wr_merged[4];
            end
            RingBaseLoOff: begin
              ring_base_q[c][19:0] <= wr_merged[31:12];
              ring_reset_q[c]      <= 1'b1;
            end
            RingBaseHiOff: begin
              ring_base_q[c][33:20] <= wr_merged[13:0];
              ring_reset_q[c]       <= 1'b1;
            end
            RingSizeOff: begin
              ring_log2_q[c]  <= clamp_log2(wr_merged[4:0], RingLog2Min, RingLog2Max);
              ring_reset_q[c] <= 1'b1;
            end
            default: ;
          endcase
        end

        // An error of the core wins over a write in the same cycle
        if (err_core_hit[c]) begin
          rec_enable_q[c] <= 1'b0;
          rec_error_q[c]  <= 1'b1;
        end else if (rec_enable_write[c]) begin
          rec_enable_q[c] <= wdata[8];
          if (wdata[8]) begin
            rec_error_q[c] <= 1'b0;
            if (!rec_enable_q[c]) begin
              ring_reset_q[c] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Ring moves and history reads
  // ==========================================================================

  // A ring-register write waits with PREADY low while a history read of its
  // ring is queued or outstanding. Drain done is registered with the busy
  // bits, so both describe the same cycle. From its first access cycle until the
  // cycle after it lands, and while the core is drained, the combiner answers
  // reads of the ring stale without reading memory, so the wait ends and no
  // read mixes the old and new ring.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_busy_q       <= '0;
      drain_done_q      <= '0;
      ring_write_hold_q <= '0;
    end else begin
      hist_busy_q  <= hist_busy_i;
      drain_done_q <= drain_done_i;
      for (int c = 0; c < NumCores; c++) begin
        if (access_first && apb_req_i.pwrite && ring_reg_hit && 32'(core_sel) == c) begin
          ring_write_hold_q[c] <= 1'b1;
        end else if (ring_reset_q[c]) begin
          ring_write_hold_q[c] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    ring_wait = 1'b0;
    for (int c = 0; c < NumCores; c++) begin
      if (32'(core_sel) == c) begin
        ring_wait = apb_req_i.pwrite && ring_reg_hit && hist_busy_q[c];
      end
    end
  end

  assign ring_hold_o = ring_write_hold_q | drain;

  // ==========================================================================
  // Maintenance commands, error log and interrupt
  // ==========================================================================

  logic   cmd_write;
  maint_t maint_core;

  assign cmd_write = wr_global && global_offset == MaintCmdOff && w1c_value[2:0] != 3'(MaintNone);

  dpf_csr_maint #(
    .Cfg(Cfg)
  ) u_maint (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cmd_write_i       (cmd_write),
    .cmd_op_i          (maint_op_e'(w1c_value[2:0])),
    .cmd_core_i        (w1c_value[11:8]),
    .arg_i             (maint_arg_q),
    .status_write_i    (wr_global && global_offset == MaintStatusOff),
    .status_w1c_i      (w1c_value),
    .err_status_write_i(wr_global && global_offset == ErrStatusOff),
    .err_status_w1c_i  (w1c_value),
    .irq_status_write_i(wr_global && global_offset == IrqStatusOff),
    .irq_status_w1c_i  (w1c_value[IrqCauses-1:0]),
    .irq_enable_i      (irq_enable_q),
    .rec_enable_set_i  (rec_enable_set),
    .idx_walk_done_i   (idx_walk_done_i),
    .ifl_walk_done_i   (ifl_walk_done_i),
    .ifl_walk_failed_i (ifl_walk_failed_i),
    .drain_done_i      (drain_done_q),
    .hist_busy_i       (hist_busy_q),
    .err_i             (err_i),
    .maint_o           (maint_core),
    .busy_o            (maint_busy),
    .done_o            (maint_done),
    .rejected_o        (maint_rejected),
    .init_done_o       (init_done),
    .walk_failed_o     (walk_failed),
    .drain_o           (drain),
    .drained_o         (drained),
    .inv_all_running_o (inv_all_running),
    .err_valid_o       (err_valid),
    .err_overflow_o    (err_overflow),
    .err_kind_o        (err_kind),
    .err_src_o         (err_src),
    .err_core_o        (err_core),
    .err_addr_o        (err_addr),
    .irq_status_o      (irq_status),
    .irq_o             (irq_o)
  );

  always_comb begin
    maint_o                          = maint_core;
    maint_o.ring_reset               = '0;
    maint_o.ring_reset[NumCores-1:0] = ring_reset_q;
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [4:0] counter_index;

  assign counter_index = global_page ? 5'(addr_q[5:2]) : 5'(core_offset[7:2] - CoreCntOff[7:2]);

  dpf_csr_cnt #(
    .Cfg(Cfg)
  ) u_cnt (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .rec_cnt_i     (rec_cnt_i),
    .str_cnt_i     (str_cnt_i),
    .idx_core_cnt_i(idx_core_cnt_i),
    .idx_cnt_i     (idx_cnt_i),
    .pfq_core_cnt_i(pfq_core_cnt_i),
    .pbuf_cnt_i    (pbuf_cnt_i),
    .ifl_cnt_i     (ifl_cnt_i),
    .hwc_cnt_i     (hwc_cnt_i),
    .pfq_err_cnt_i (pfq_err_cnt_i),
    .mif_err_cnt_i (mif_err_cnt_i),
    .err_valid_i   (err_i.valid),
    .rd_global_i   (global_page),
    .rd_core_i     (core_sel),
    .rd_index_i    (counter_index),
    .rd_data_o     (counter_value)
  );

  // ==========================================================================
  // Configuration and activity
  // ==========================================================================

  always_comb begin
    cfg_o                = '0;
    cfg_o.enable         = ctrl_enable_q;
    cfg_o.table_base     = table_base_q;
    cfg_o.table_log2     = table_log2_q;
    cfg_o.pin_lookahead  = pin_lookahead_q;
    cfg_o.lookahead      = lookahead_q;
    cfg_o.pin_sample     = pin_sample_q;
    cfg_o.sample_exp     = sample_exp_q;
    cfg_o.kill_threshold = kill_threshold_q;
    cfg_o.used_hi_shift  = used_hi_shift_q;
    cfg_o.used_lo_shift  = used_lo_shift_q;
    cfg_o.late_hi_shift  = late_hi_shift_q;
    for (int c = 0; c < NumCores; c++) begin
      cfg_o.mode[c]      = mode_q[c];
      cfg_o.pf_enable[c] = pf_enable_q[c];
      cfg_o.ring_base[c] = ring_base_q[c];
      cfg_o.ring_log2[c] = ring_log2_q[c];
    end
  end

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      rec_active_o[c] = ctrl_enable_q && mode_q[c] != RecOff && rec_enable_q[c] && !drain[c]
                     && init_done;
      pf_active_o[c] = ctrl_enable_q && pf_enable_q[c] && init_done && !inv_all_running;
    end
  end

  // Low in reset and in the cycle after it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_ready_q <= 1'b0;
    end else begin
      port_ready_q <= 1'b1;
    end
  end

  assign port_ready_o = port_ready_q;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  a_pready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable)
  else $error("dpf_csr: PREADY outside an access phase");

  a_setup_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && !apb_req_i.penable |-> !addr_held_q)
  else $error("dpf_csr: setup phase before the previous transfer completed");

  a_apb_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access_first |-> apb_req_i.paddr == addr_q)
  else $error("dpf_csr: PADDR changed between setup and access");

  a_ring_write_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_access && ring_reg_hit |-> (ring_write_hold_q & ~hist_busy_q) != '0)
  else $error("dpf_csr: ring register written with a history read of its ring in progress");

  // A whole-field write stores the written lookahead clamped to 1 to 16
  a_lookahead_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_global && global_offset == ThrottleOff && wstrobe[1:0] == 2'b11 |=>
    lookahead_q == (($past(wdata[8:4]) == '0) ? 5'd1 :
                    (32'($past(wdata[8:4])) > LookaheadMax) ? 5'(LookaheadMax) : $past(wdata[8:4])))
  else $error("dpf_csr: lookahead register does not hold the written value");
`endif

  // verilog_format: on
endmodule
