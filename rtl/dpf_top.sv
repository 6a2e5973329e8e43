// ============================================================================
// dpf_top.sv : Downpour-PF top level
// ============================================================================

module dpf_top
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg          = DefaultCfg,
  parameter type      lookup_req_t = dpf_pkg::lookup_req_t,
  parameter type      lookup_rsp_t = dpf_pkg::lookup_rsp_t,
  parameter type      retire_req_t = dpf_pkg::retire_req_t,
  parameter type      hint_req_t   = dpf_pkg::hint_req_t,
  parameter type      snoop_req_t  = dpf_pkg::snoop_req_t,
  parameter type      llc_req_t    = dpf_pkg::llc_req_t,
  parameter type      llc_rsp_t    = dpf_pkg::llc_rsp_t,
  parameter type      axi_req_t    = dpf_pkg::axi_req_t,
  parameter type      axi_rsp_t    = dpf_pkg::axi_rsp_t,
  parameter type      apb_req_t    = dpf_pkg::apb_req_t,
  parameter type      apb_rsp_t    = dpf_pkg::apb_rsp_t
) (
  input logic clk_i,
  input logic rst_ni,

  // Core ports
  input  lookup_req_t [Cfg.NumCores-1:0] lookup_req_i,
  output logic        [Cfg.NumCores-1:0] lookup_ready_o,
  output lookup_rsp_t [Cfg.NumCores-1:0] lookup_rsp_o,
  input  retire_req_t [Cfg.NumCores-1:0] retire_req_i,
  output logic        [Cfg.NumCores-1:0] retire_ready_o,
  input  hint_req_t   [Cfg.NumCores-1:0] hint_req_i,
  output logic        [Cfg.NumCores-1:0] hint_ready_o,

  // Home node
  input  snoop_req_t snoop_req_i,
  output logic       snoop_ready_o,
  output logic       snoop_ack_o,

  // LLC read ports
  output llc_req_t [NumLlcPorts-1:0] llc_req_o,
  input  llc_rsp_t [NumLlcPorts-1:0] llc_rsp_i,

  // Metadata manager
  output axi_req_t axi_req_o,
  input  axi_rsp_t axi_rsp_i,

  // Registers
  input  apb_req_t apb_req_i,
  output apb_rsp_t apb_rsp_o,
  output logic     irq_o
);

  localparam int unsigned NumCores = Cfg.NumCores;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_sync_n;

  dpf_sync_reset u_sync_reset (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rst_sync_no(rst_sync_n)
  );

  // ==========================================================================
  // Interconnect
  // ==========================================================================

  // Registers and maintenance
  csr_cfg_t                                                   cfg;
  maint_t                                                     maint;
  logic            [        NumCores-1:0]                     rec_active;
  logic            [        NumCores-1:0]                     pf_active;
  logic                                                       port_ready;
  logic                                                       idx_walk_done;
  logic                                                       ifl_walk_done;
  logic                                                       ifl_walk_failed;
  logic            [        NumCores-1:0]                     drain_done;
  logic            [        NumCores-1:0]                     hwc_hist_busy;
  logic            [        NumCores-1:0]                     hist_busy;
  logic            [        NumCores-1:0]                     ring_hold;
  mif_err_t                                                   mif_err;
  lookahead_t      [        NumCores-1:0]                     lookahead;
  sample_exp_t     [        NumCores-1:0]                     sample_exp;

  // Counter events
  rec_cnt_t        [        NumCores-1:0]                     rec_cnt;
  str_cnt_t        [        NumCores-1:0]                     str_cnt;
  idx_core_cnt_t   [        NumCores-1:0]                     idx_core_cnt;
  idx_cnt_t                                                   idx_cnt;
  pfq_core_cnt_t   [        NumCores-1:0]                     pfq_core_cnt;
  pbuf_cnt_t       [        NumCores-1:0]                     pbuf_cnt;
  ifl_cnt_t                                                   ifl_cnt;
  err_cnt_t                                                   pfq_err_cnt;
  err_cnt_t                                                   mif_err_cnt;

  // Recording path
  logic            [        NumCores-1:0]                     rec_valid;
  rec_entry_t      [        NumCores-1:0]                     rec_entry;
  logic            [        NumCores-1:0]                     rec_ready;
  logic            [        NumCores-1:0]                     rec_idle;
  logic            [        NumCores-1:0]                     rec_mark;
  hwc_cnt_t                                                   hwc_cnt;
  upd_cand_t       [        UpdLanes-1:0]                     upd_cand;
  hist_req_t                                                  hist_req;
  logic                                                       hist_req_ready;
  hist_rsp_t                                                  hist_rsp;
  logic            [        NumCores-1:0]                     str_ring_busy;

  // Metadata clients
  logic                                                       hist_rd_req_valid;
  mif_req_t                                                   hist_rd_req;
  logic                                                       hist_rd_req_ready;
  logic                                                       hist_rdata_valid;
  mif_rdata_t                                                 hist_rdata;
  logic                                                       hist_wr_req_valid;
  mif_req_t                                                   hist_wr_req;
  logic                                                       hist_wr_req_ready;
  logic                                                       hist_wdata_valid;
  mif_wdata_t                                                 hist_wdata;
  logic                                                       hist_wdata_ready;
  logic                                                       hist_wrsp_valid;
  mif_wrsp_t                                                  hist_wrsp;
  logic                                                       idx_rd_req_valid;
  mif_req_t                                                   idx_rd_req;
  logic                                                       idx_rd_req_ready;
  logic                                                       idx_rdata_valid;
  mif_rdata_t                                                 idx_rdata;
  logic                                                       idx_wr_req_valid;
  mif_req_t                                                   idx_wr_req;
  logic                                                       idx_wr_req_ready;
  logic                                                       idx_wdata_valid;
  mif_wdata_t                                                 idx_wdata;
  logic                                                       idx_wdata_ready;
  logic                                                       idx_wrsp_valid;
  mif_wrsp_t                                                  idx_wrsp;

  // Index path
  trig_req_t       [        NumCores-1:0]                     trig_req;
  rsv_req_t        [       TrigLanes-1:0]                     rsv_req;
  logic            [       TrigLanes-1:0]                     rsv_gnt;
  trig_rsp_t       [       TrigLanes-1:0]                     trig_rsp;
  fill_req_t       [       TrigLanes-1:0]                     fill_req;
  idx_install_t                                               install;
  logic                                                       install_ready;
  idx_victim_t                                                victim;
  stream_start_t                                              stream_start;

  // Prefetch path
  pbuf_lookup_t    [        NumCores-1:0]                     pbuf_lookup;
  head_cand_t      [       TrigLanes-1:0]                     head_cand;
  pf_cand_t        [        NumCores-1:0]                     pf_cand;
  logic            [        NumCores-1:0]                     pf_cand_ready;
  logic            [        NumCores-1:0]                     pf_cand_turn;
  pf_event_t       [        NumCores-1:0]                     cand_drop;
  pf_event_t       [       TrigLanes-1:0]                     head_drop;
  stream_realloc_t [StreamAllocLanes-1:0]                     realloc;
  logic            [  Cfg.NumStreams-1:0]                     stream_kill;
  pf_event_t       [        NumCores-1:0][PbufEventLanes-1:0] pbuf_event;
  line_addr_t      [        NumCores-1:0][    PbufProbes-1:0] probe_addr;
  logic            [        NumCores-1:0][    PbufProbes-1:0] probe_hit;
  pbuf_idx_t       [        NumCores-1:0][   NumLlcPorts-1:0] pbuf_free;
  pbuf_alloc_t     [        NumCores-1:0][   NumLlcPorts-1:0] pbuf_alloc;
  pbuf_idx_t       [        NumCores-1:0][   NumLlcPorts-1:0] pbuf_alloc_line;
  pbuf_fill_t      [        NumCores-1:0][   NumLlcPorts-1:0] pbuf_fill;
  pfq_fill_t       [        NumCores-1:0][   NumLlcPorts-1:0] pfq_fill;
  line_data_t      [     NumLlcPorts-1:0]                     fill_data;
  logic            [        NumCores-1:0]                     snoop_ack;

  // ==========================================================================
  // Ready outputs
  // ==========================================================================

  assign lookup_ready_o = {NumCores{port_ready}};
  assign retire_ready_o = {NumCores{port_ready}};
  assign hint_ready_o   = {NumCores{port_ready}};
  assign snoop_ready_o  = port_ready;
  assign snoop_ack_o    = snoop_ack[0];

  // ==========================================================================
  // Per-core units
  // ==========================================================================

  for (genvar c = 0; c < NumCores; c++) begin : g_core
    dpf_rec #(
      .Cfg         (Cfg),
      .retire_req_t(retire_req_t),
      .hint_req_t  (hint_req_t)
    ) u_rec (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .retire_i    (retire_req_i[c]),
      .hint_i      (hint_req_i[c]),
      .port_ready_i(port_ready),
      .mode_i      (cfg.mode[c]),
      .rec_active_i(rec_active[c]),
      .rec_valid_o (rec_valid[c]),
      .rec_o       (rec_entry[c]),
      .rec_ready_i (rec_ready[c]),
      .mark_o      (rec_mark[c]),
      .idle_o      (rec_idle[c]),
      .cnt_o       (rec_cnt[c])
    );

    dpf_pbuf #(
      .Cfg         (Cfg),
      .CoreId      (c),
      .lookup_req_t(lookup_req_t),
      .lookup_rsp_t(lookup_rsp_t),
      .snoop_req_t (snoop_req_t)
    ) u_pbuf (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .port_ready_i(port_ready),
      .lookup_i    (lookup_req_i[c]),
      .lookup_rsp_o(lookup_rsp_o[c]),
      .lookup_o    (pbuf_lookup[c]),
      .snoop_i     (snoop_req_i),
      .snoop_ack_o (snoop_ack[c]),
      .alloc_i     (pbuf_alloc[c]),
      .alloc_line_o(pbuf_alloc_line[c]),
      .fill_i      (pbuf_fill[c]),
      .probe_addr_i(probe_addr[c]),
      .probe_hit_o (probe_hit[c]),
      .free_o      (pbuf_free[c]),
      .event_o     (pbuf_event[c]),
      .realloc_i   (realloc),
      .kill_i      (stream_kill),
      .maint_i     (maint),
      .cnt_o       (pbuf_cnt[c])
    );
  end

  // ==========================================================================
  // Recording path
  // ==========================================================================

  dpf_hwc #(
    .Cfg(Cfg)
  ) u_hwc (
    .clk_i           (clk_i),
    .rst_ni          (rst_sync_n),
    .cfg_i           (cfg),
    .maint_i         (maint),
    .rec_valid_i     (rec_valid),
    .rec_i           (rec_entry),
    .rec_ready_o     (rec_ready),
    .rec_idle_i      (rec_idle),
    .rec_mark_i      (rec_mark),
    .upd_o           (upd_cand),
    .hist_req_i      (hist_req),
    .hist_req_ready_o(hist_req_ready),
    .hist_rsp_o      (hist_rsp),
    .wr_req_valid_o  (hist_wr_req_valid),
    .wr_req_o        (hist_wr_req),
    .wr_req_ready_i  (hist_wr_req_ready),
    .wdata_valid_o   (hist_wdata_valid),
    .wdata_o         (hist_wdata),
    .wdata_ready_i   (hist_wdata_ready),
    .wrsp_valid_i    (hist_wrsp_valid),
    .wrsp_i          (hist_wrsp),
    .rd_req_valid_o  (hist_rd_req_valid),
    .rd_req_o        (hist_rd_req),
    .rd_req_ready_i  (hist_rd_req_ready),
    .rdata_valid_i   (hist_rdata_valid),
    .rdata_i         (hist_rdata),
    .drain_done_o    (drain_done),
    .ring_hold_i     (ring_hold),
    .hist_busy_o     (hwc_hist_busy),
    .cnt_o           (hwc_cnt)
  );

  // Ring busy while a history read is queued in the engine or the combiner
  assign hist_busy = hwc_hist_busy | str_ring_busy;

  dpf_mif #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_mif (
    .clk_i              (clk_i),
    .rst_ni             (rst_sync_n),
    .hist_rd_req_valid_i(hist_rd_req_valid),
    .hist_rd_req_i      (hist_rd_req),
    .hist_rd_req_ready_o(hist_rd_req_ready),
    .hist_rdata_valid_o (hist_rdata_valid),
    .hist_rdata_o       (hist_rdata),
    .hist_wr_req_valid_i(hist_wr_req_valid),
    .hist_wr_req_i      (hist_wr_req),
    .hist_wr_req_ready_o(hist_wr_req_ready),
    .hist_wdata_valid_i (hist_wdata_valid),
    .hist_wdata_i       (hist_wdata),
    .hist_wdata_ready_o (hist_wdata_ready),
    .hist_wrsp_valid_o  (hist_wrsp_valid),
    .hist_wrsp_o        (hist_wrsp),
    .idx_rd_req_valid_i (idx_rd_req_valid),
    .idx_rd_req_i       (idx_rd_req),
    .idx_rd_req_ready_o (idx_rd_req_ready),
    .idx_rdata_valid_o  (idx_rdata_valid),
    .idx_rdata_o        (idx_rdata),
    .idx_wr_req_valid_i (idx_wr_req_valid),
    .idx_wr_req_i       (idx_wr_req),
    .idx_wr_req_ready_o (idx_wr_req_ready),
    .idx_wdata_valid_i  (idx_wdata_valid),
    .idx_wdata_i        (idx_wdata),
    .idx_wdata_ready_o  (idx_wdata_ready),
    .idx_wrsp_valid_o   (idx_wrsp_valid),
    .idx_wrsp_o         (idx_wrsp),
    .axi_req_o          (axi_req_o),
    .axi_rsp_i          (axi_rsp_i),
    .err_o              (mif_err),
    .err_cnt_o          (mif_err_cnt)
  );

  // ==========================================================================
  // Index path
  // ==========================================================================

  dpf_idx #(
    .Cfg(Cfg)
  ) u_idx (
    .clk_i          (clk_i),
    .rst_ni         (rst_sync_n),
    .cfg_i          (cfg),
    .maint_i        (maint),
    .rec_active_i   (rec_active),
    .pf_active_i    (pf_active),
    .sample_exp_i   (sample_exp),
    .upd_i          (upd_cand),
    .lookup_i       (pbuf_lookup),
    .trig_i         (trig_req),
    .rsv_req_o      (rsv_req),
    .rsv_gnt_i      (rsv_gnt),
    .trig_rsp_o     (trig_rsp),
    .fill_req_o     (fill_req),
    .install_i      (install),
    .install_ready_o(install_ready),
    .start_o        (stream_start),
    .victim_o       (victim),
    .walk_done_o    (idx_walk_done),
    .core_cnt_o     (idx_core_cnt),
    .cnt_o          (idx_cnt)
  );

  dpf_ifl #(
    .Cfg(Cfg)
  ) u_ifl (
    .clk_i          (clk_i),
    .rst_ni         (rst_sync_n),
    .cfg_i          (cfg),
    .maint_i        (maint),
    .fill_req_i     (fill_req),
    .victim_i       (victim),
    .install_o      (install),
    .install_ready_i(install_ready),
    .rd_req_valid_o (idx_rd_req_valid),
    .rd_req_o       (idx_rd_req),
    .rd_req_ready_i (idx_rd_req_ready),
    .rdata_valid_i  (idx_rdata_valid),
    .rdata_i        (idx_rdata),
    .wr_req_valid_o (idx_wr_req_valid),
    .wr_req_o       (idx_wr_req),
    .wr_req_ready_i (idx_wr_req_ready),
    .wdata_valid_o  (idx_wdata_valid),
    .wdata_o        (idx_wdata),
    .wdata_ready_i  (idx_wdata_ready),
    .wrsp_valid_i   (idx_wrsp_valid),
    .wrsp_i         (idx_wrsp),
    .walk_done_o    (ifl_walk_done),
    .walk_failed_o  (ifl_walk_failed),
    .cnt_o          (ifl_cnt)
  );

  // ==========================================================================
  // Prefetch path
  // ==========================================================================

  dpf_str #(
    .Cfg(Cfg)
  ) u_str (
    .clk_i           (clk_i),
    .rst_ni          (rst_sync_n),
    .cfg_i           (cfg),
    .maint_i         (maint),
    .pf_active_i     (pf_active),
    .lookahead_i     (lookahead),
    .lookup_i        (pbuf_lookup),
    .trig_o          (trig_req),
    .trig_rsp_i      (trig_rsp),
    .start_i         (stream_start),
    .head_o          (head_cand),
    .cand_o          (pf_cand),
    .cand_ready_i    (pf_cand_ready),
    .cand_turn_i     (pf_cand_turn),
    .cand_drop_i     (cand_drop),
    .head_drop_i     (head_drop),
    .pbuf_event_i    (pbuf_event),
    .pbuf_alloc_i    (pbuf_alloc),
    .realloc_o       (realloc),
    .kill_o          (stream_kill),
    .hist_req_o      (hist_req),
    .hist_req_ready_i(hist_req_ready),
    .hist_rsp_i      (hist_rsp),
    .ring_busy_o     (str_ring_busy),
    .cnt_o           (str_cnt)
  );

  dpf_pfq #(
    .Cfg         (Cfg),
    .lookup_req_t(lookup_req_t),
    .llc_req_t   (llc_req_t),
    .llc_rsp_t   (llc_rsp_t)
  ) u_pfq (
    .clk_i       (clk_i),
    .rst_ni      (rst_sync_n),
    .maint_i     (maint),
    .head_i      (head_cand),
    .cand_i      (pf_cand),
    .cand_ready_o(pf_cand_ready),
    .cand_turn_o (pf_cand_turn),
    .cand_drop_o (cand_drop),
    .head_drop_o (head_drop),
    .rsv_req_i   (rsv_req),
    .rsv_gnt_o   (rsv_gnt),
    .lookup_req_i(lookup_req_i),
    .port_ready_i(port_ready),
    .lookup_i    (pbuf_lookup),
    .probe_addr_o(probe_addr),
    .probe_hit_i (probe_hit),
    .pbuf_free_i (pbuf_free),
    .alloc_o     (pbuf_alloc),
    .alloc_line_i(pbuf_alloc_line),
    .fill_o      (pfq_fill),
    .fill_data_o (fill_data),
    .realloc_i   (realloc),
    .kill_i      (stream_kill),
    .llc_req_o   (llc_req_o),
    .llc_rsp_i   (llc_rsp_i),
    .cnt_o       (pfq_core_cnt),
    .err_cnt_o   (pfq_err_cnt)
  );

  // Fills with the data of their port
  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      for (int unsigned p = 0; p < NumLlcPorts; p++) begin
        pbuf_fill[c][p] = '{
            valid: pfq_fill[c][p].valid,
            line: pfq_fill[c][p].line,
            inflight: pfq_fill[c][p].inflight,
            poison: pfq_fill[c][p].poison,
            data: fill_data[p]
        };
      end
    end
  end

  // ==========================================================================
  // Throttle and registers
  // ==========================================================================

  dpf_thr #(
    .Cfg(Cfg)
  ) u_thr (
    .clk_i       (clk_i),
    .rst_ni      (rst_sync_n),
    .cfg_i       (cfg),
    .issued_i    (pfq_core_cnt),
    .pbuf_cnt_i  (pbuf_cnt),
    .str_cnt_i   (str_cnt),
    .lookahead_o (lookahead),
    .sample_exp_o(sample_exp)
  );

  dpf_csr #(
    .Cfg      (Cfg),
    .apb_req_t(apb_req_t),
    .apb_rsp_t(apb_rsp_t)
  ) u_csr (
    .clk_i            (clk_i),
    .rst_ni           (rst_sync_n),
    .apb_req_i        (apb_req_i),
    .apb_rsp_o        (apb_rsp_o),
    .irq_o            (irq_o),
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
    .err_i            (mif_err),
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

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  localparam int unsigned QuietCycles = 3;
  localparam int unsigned CreditW = $clog2(Cfg.LlcCredits + 1);
  localparam int unsigned NumRdIds = Cfg.AxiReadIds;
  localparam int unsigned NumWrIds = Cfg.AxiWriteIds;

  // Clock edges since the reset input was released, saturating
  logic [1:0] since_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      since_reset_q <= '0;
    end else if (32'(since_reset_q) < QuietCycles) begin
      since_reset_q <= since_reset_q + 1'b1;
    end
  end

  // Ports quiet in reset and in the synchronizer and registered cycles after it
  logic port_active;

  always_comb begin
    port_active = snoop_ready_o || snoop_ack_o || irq_o || apb_rsp_o.pready
               || axi_req_o.aw_valid || axi_req_o.w_valid || axi_req_o.ar_valid
               || axi_req_o.b_ready || axi_req_o.r_ready;
    for (int c = 0; c < NumCores; c++) begin
      port_active = port_active || lookup_ready_o[c] || retire_ready_o[c] || hint_ready_o[c]
                 || lookup_rsp_o[c].valid;
    end
    for (int p = 0; p < NumLlcPorts; p++) begin
      port_active = port_active || llc_req_o[p].valid;
    end
  end

  a_quiet_in_reset :
  assert property (@(posedge clk_i) (32'(since_reset_q) < QuietCycles) |-> !port_active)
  else $error("dpf_top: port active in reset or in the cycles after it");

  a_ready_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(since_reset_q) == QuietCycles) |-> snoop_ready_o && (&lookup_ready_o))
  else $error("dpf_top: ready low after the reset window");

  // Every buffer acknowledges every snoop in the same cycle
  for (genvar c = 0; c < NumCores; c++) begin : g_core_checks
    a_snoop_ack_same :
    assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_ack[c] == snoop_ack_o)
    else $error("dpf_top: buffer %0d snoop acknowledge differs from the port", c);

    a_lookup_answer :
    assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      lookup_req_i[c].valid && lookup_ready_o[c] |-> ##2 lookup_rsp_o[c].valid)
    else $error("dpf_top: lookup of core %0d not answered in two cycles", c);

    a_lookup_no_extra :
    assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      lookup_rsp_o[c].valid |-> $past(lookup_req_i[c].valid && lookup_ready_o[c], 2))
    else $error("dpf_top: lookup answer of core %0d without a lookup", c);
  end

  a_snoop_answer :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
    snoop_req_i.valid && snoop_ready_o |-> ##2 snoop_ack_o)
  else $error("dpf_top: snoop not acknowledged in two cycles");

  a_snoop_no_extra :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
    snoop_ack_o |-> $past(snoop_req_i.valid && snoop_ready_o, 2))
  else $error("dpf_top: snoop acknowledge without a snoop");

  // LLC credits as seen at the ports
  logic [NumLlcPorts-1:0][CreditW-1:0] credits_q;

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      for (int p = 0; p < NumLlcPorts; p++) begin
        credits_q[p] <= CreditW'(Cfg.LlcCredits);
      end
    end else begin
      for (int p = 0; p < NumLlcPorts; p++) begin
        credits_q[p] <= credits_q[p] - CreditW'(llc_req_o[p].valid) + CreditW'(llc_rsp_i[p].credit);
      end
    end
  end

  for (genvar p = 0; p < NumLlcPorts; p++) begin : g_llc_checks
    a_llc_credit :
    assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      llc_req_o[p].valid |-> credits_q[p] != '0)
    else $error("dpf_top: LLC request on port %0d without a credit", p);
    a_llc_credit_limit :
    assert property (@(posedge clk_i) disable iff (!rst_sync_n) 32'(credits_q[p]) <= Cfg.LlcCredits)
    else $error("dpf_top: LLC port %0d returned more credits than it was given", p);
  end

  // One AXI transaction per ID, as seen at the ports
  localparam int unsigned WrIdW = $clog2(NumWrIds);

  logic [NumRdIds-1:0] rd_id_busy_q;
  logic [NumWrIds-1:0] wr_id_busy_q;

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      rd_id_busy_q <= '0;
      wr_id_busy_q <= '0;
    end else begin
      if (axi_rsp_i.r_valid && axi_req_o.r_ready && axi_rsp_i.r.last
          && (32'(axi_rsp_i.r.id) < NumRdIds)) begin
        rd_id_busy_q[axi_rsp_i.r.id] <= 1'b0;
      end
      if (axi_req_o.ar_valid && axi_rsp_i.ar_ready) begin
        rd_id_busy_q[axi_req_o.ar.id] <= 1'b1;
      end
      if (axi_rsp_i.b_valid && axi_req_o.b_ready && (32'(axi_rsp_i.b.id) < NumWrIds)) begin
        wr_id_busy_q[axi_rsp_i.b.id[WrIdW-1:0]] <= 1'b0;
      end
      if (axi_req_o.aw_valid && axi_rsp_i.aw_ready) begin
        wr_id_busy_q[axi_req_o.aw.id[WrIdW-1:0]] <= 1'b1;
      end
    end
  end

  a_ar_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
    axi_req_o.ar_valid |-> (32'(axi_req_o.ar.id) < NumRdIds) && !rd_id_busy_q[axi_req_o.ar.id])
  else $error("dpf_top: AR with an ID already outstanding");
  a_aw_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
    axi_req_o.aw_valid |-> (32'(axi_req_o.aw.id) < NumWrIds)
                        && !wr_id_busy_q[axi_req_o.aw.id[WrIdW-1:0]])
  else $error("dpf_top: AW with an ID already outstanding");
`endif

  // verilog_format: on
endmodule
