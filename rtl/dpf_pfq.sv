// ============================================================================
// dpf_pfq.sv : Prefetch arbiter and in-flight table
// ============================================================================

module dpf_pfq
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg          = DefaultCfg,
  parameter type      lookup_req_t = dpf_pkg::lookup_req_t,
  parameter type      llc_req_t    = dpf_pkg::llc_req_t,
  parameter type      llc_rsp_t    = dpf_pkg::llc_rsp_t
) (
  input  logic                                                    clk_i,
  input  logic                                                    rst_ni,
  input  maint_t                                                  maint_i,
  input  head_cand_t      [       TrigLanes-1:0]                  head_i,
  input  pf_cand_t        [    Cfg.NumCores-1:0]                  cand_i,
  output logic            [    Cfg.NumCores-1:0]                  cand_ready_o,
  output logic            [    Cfg.NumCores-1:0]                  cand_turn_o,
  output pf_event_t       [    Cfg.NumCores-1:0]                  cand_drop_o,
  output pf_event_t       [       TrigLanes-1:0]                  head_drop_o,
  input  rsv_req_t        [       TrigLanes-1:0]                  rsv_req_i,
  output logic            [       TrigLanes-1:0]                  rsv_gnt_o,
  input  lookup_req_t     [    Cfg.NumCores-1:0]                  lookup_req_i,
  input  logic                                                    port_ready_i,
  input  pbuf_lookup_t    [    Cfg.NumCores-1:0]                  lookup_i,
  output line_addr_t      [    Cfg.NumCores-1:0][ PbufProbes-1:0] probe_addr_o,
  input  logic            [    Cfg.NumCores-1:0][ PbufProbes-1:0] probe_hit_i,
  input  pbuf_idx_t       [    Cfg.NumCores-1:0][NumLlcPorts-1:0] pbuf_free_i,
  output pbuf_alloc_t     [    Cfg.NumCores-1:0][NumLlcPorts-1:0] alloc_o,
  input  pbuf_idx_t       [    Cfg.NumCores-1:0][NumLlcPorts-1:0] alloc_line_i,
  output pfq_fill_t       [    Cfg.NumCores-1:0][NumLlcPorts-1:0] fill_o,
  output line_data_t      [     NumLlcPorts-1:0]                  fill_data_o,
  input  stream_realloc_t [StreamAllocLanes-1:0]                  realloc_i,
  input  logic            [  Cfg.NumStreams-1:0]                  kill_i,
  output llc_req_t        [     NumLlcPorts-1:0]                  llc_req_o,
  input  llc_rsp_t        [     NumLlcPorts-1:0]                  llc_rsp_i,
  output pfq_core_cnt_t   [    Cfg.NumCores-1:0]                  cnt_o,
  output err_cnt_t                                                err_cnt_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned CountWidth = $clog2(Cfg.InflightMax + 1);
  localparam int unsigned Queries = TrigLanes + NumLlcPorts;

  typedef struct packed {
    core_id_t      core;
    pbuf_idx_t     line;
    inflight_idx_t id;
    logic          poison;
  } fill_ctrl_t;

  // ==========================================================================
  // Reservations, credits and room
  // ==========================================================================

  logic          [ CountWidth-1:0]                     inflight_free;
  inflight_idx_t [NumLlcPorts-1:0]                     free_idx;
  logic          [   NumCores-1:0][   NumLlcPorts-1:0] issuing;
  logic          [   NumCores-1:0][   NumLlcPorts-1:0] bank_room;
  logic          [NumLlcPorts-1:0]                     port_room;
  logic          [            1:0]                     inflight_room;
  logic          [NumLlcPorts-1:0]                     slot_valid;
  pf_cand_t      [NumLlcPorts-1:0]                     slot;
  core_id_t      [NumLlcPorts-1:0]                     slot_core;
  logic          [NumLlcPorts-1:0]                     slot_seen;
  logic          [NumLlcPorts-1:0][Cfg.NumStreams-1:0] slot_stream;
  logic          [NumLlcPorts-1:0]                     slot_hold;
  logic          [NumLlcPorts-1:0]                     issue_valid_d;
  pfq_issue_t    [NumLlcPorts-1:0]                     issue_d;
  logic          [NumLlcPorts-1:0]                     issue_valid;
  pfq_issue_t    [NumLlcPorts-1:0]                     issue;
  logic          [NumLlcPorts-1:0]                     rsp_credit;
  logic          [  TrigLanes-1:0]                     head_valid;
  core_id_t      [  TrigLanes-1:0]                     head_core;

  always_comb begin
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      head_valid[l] = head_i[l].valid;
      head_core[l]  = head_i[l].core;
    end
    for (int unsigned c = 0; c < NumCores; c++) begin
      for (int unsigned p = 0; p < NumLlcPorts; p++) begin
        issuing[c][p] = issue_valid[p] && (issue[p].core == core_id_t'(c));
      end
    end
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      rsp_credit[p] = llc_rsp_i[p].credit;
    end
  end

  dpf_pfq_rsv #(
    .Cfg(Cfg)
  ) u_rsv (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rsv_req_i      (rsv_req_i),
    .rsv_gnt_o      (rsv_gnt_o),
    .head_i         (head_i),
    .inflight_free_i(inflight_free),
    .pbuf_free_i    (pbuf_free_i),
    .issuing_i      (issuing),
    .slot_valid_i   (slot_valid),
    .slot_core_i    (slot_core),
    .issue_valid_i  (issue_valid_d),
    .credit_return_i(rsp_credit),
    .bank_room_o    (bank_room),
    .port_room_o    (port_room),
    .inflight_room_o(inflight_room)
  );

  // ==========================================================================
  // Selection
  // ==========================================================================

  dpf_pfq_sel #(
    .Cfg(Cfg)
  ) u_sel (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cand_i         (cand_i),
    .cand_ready_o   (cand_ready_o),
    .cand_turn_o    (cand_turn_o),
    .realloc_i      (realloc_i),
    .kill_i         (kill_i),
    .bank_room_i    (bank_room),
    .port_room_i    (port_room),
    .inflight_room_i(inflight_room),
    .slot_hold_i    (slot_hold),
    .head_valid_i   (head_valid),
    .head_core_i    (head_core),
    .lookup_i       (lookup_i),
    .slot_valid_o   (slot_valid),
    .slot_o         (slot),
    .slot_core_o    (slot_core),
    .slot_seen_o    (slot_seen),
    .slot_stream_o  (slot_stream)
  );

  // ==========================================================================
  // Drop checks and issue
  // ==========================================================================

  line_addr_t    [ Queries-1:0] query_addr;
  core_id_t      [ Queries-1:0] query_core;
  logic          [ Queries-1:0] filter_hit;
  logic          [ Queries-1:0] inflight_hit;
  pfq_core_cnt_t [NumCores-1:0] filt_cnt;

  dpf_pfq_issue #(
    .Cfg         (Cfg),
    .lookup_req_t(lookup_req_t)
  ) u_issue (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .head_i         (head_i),
    .slot_valid_i   (slot_valid),
    .slot_i         (slot),
    .slot_core_i    (slot_core),
    .slot_seen_i    (slot_seen),
    .slot_stream_i  (slot_stream),
    .slot_hold_o    (slot_hold),
    .realloc_i      (realloc_i),
    .kill_i         (kill_i),
    .lookup_req_i   (lookup_req_i),
    .port_ready_i   (port_ready_i),
    .lookup_i       (lookup_i),
    .probe_addr_o   (probe_addr_o),
    .probe_hit_i    (probe_hit_i),
    .query_addr_o   (query_addr),
    .query_core_o   (query_core),
    .filter_hit_i   (filter_hit),
    .inflight_hit_i (inflight_hit),
    .free_idx_i     (free_idx),
    .issue_valid_d_o(issue_valid_d),
    .issue_d_o      (issue_d),
    .issue_valid_o  (issue_valid),
    .issue_o        (issue),
    .cand_drop_o    (cand_drop_o),
    .head_drop_o    (head_drop_o),
    .filt_cnt_o     (filt_cnt)
  );

  // ==========================================================================
  // Filter
  // ==========================================================================

  logic       [NumLlcPorts-1:0] insert_valid;
  core_id_t   [NumLlcPorts-1:0] insert_core;
  line_addr_t [NumLlcPorts-1:0] insert_addr;

  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      insert_valid[p] = issue_valid[p];
      insert_core[p]  = issue[p].core;
      insert_addr[p]  = issue[p].addr;
    end
  end

  dpf_pfq_filter #(
    .Cfg   (Cfg),
    .Reads (Queries),
    .Writes(NumLlcPorts)
  ) u_filter (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .clear_i   (maint_i.inv_all),
    .rd_core_i (query_core),
    .rd_addr_i (query_addr),
    .rd_hit_o  (filter_hit),
    .wr_valid_i(insert_valid),
    .wr_core_i (insert_core),
    .wr_addr_i (insert_addr)
  );

  // ==========================================================================
  // In-flight table
  // ==========================================================================

  // Buffer line returned in the request cycle
  logic          [NumLlcPorts-1:0] line_valid;
  pbuf_idx_t     [NumLlcPorts-1:0] line_alloc;
  inflight_idx_t [NumLlcPorts-1:0] line_idx;

  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      line_valid[p] = issue_valid[p];
      line_idx[p]   = issue[p].id;
      line_alloc[p] = '0;
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (issuing[c][p]) begin
          line_alloc[p] = alloc_line_i[c][p];
        end
      end
    end
  end

  logic          [NumLlcPorts-1:0] rsp_valid;
  inflight_idx_t [NumLlcPorts-1:0] rsp_idx;
  logic          [NumLlcPorts-1:0] rsp_hit;
  core_id_t      [NumLlcPorts-1:0] rsp_core;
  pbuf_idx_t     [NumLlcPorts-1:0] rsp_line;

  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      rsp_valid[p] = llc_rsp_i[p].valid;
      rsp_idx[p]   = llc_rsp_i[p].id;
    end
  end

  dpf_pfq_inflight #(
    .Cfg    (Cfg),
    .Queries(Queries)
  ) u_inflight (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .free_count_o (inflight_free),
    .free_idx_o   (free_idx),
    .alloc_valid_i(issue_valid_d),
    .alloc_core_i ({issue_d[1].core, issue_d[0].core}),
    .alloc_addr_i ({issue_d[1].addr, issue_d[0].addr}),
    .line_valid_i (line_valid),
    .line_idx_i   (line_idx),
    .line_i       (line_alloc),
    .query_addr_i (query_addr),
    .query_hit_o  (inflight_hit),
    .rsp_valid_i  (rsp_valid),
    .rsp_idx_i    (rsp_idx),
    .rsp_hit_o    (rsp_hit),
    .rsp_core_o   (rsp_core),
    .rsp_line_o   (rsp_line)
  );

  // ==========================================================================
  // Fills
  // ==========================================================================

  // Fills go to the buffer one cycle after the response
  logic       [NumLlcPorts-1:0] fill_valid_q;
  fill_ctrl_t [NumLlcPorts-1:0] fill_q;
  line_data_t [NumLlcPorts-1:0] fill_data_q;
  logic       [            1:0] stray_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_valid_q <= '0;
      stray_q      <= '0;
    end else begin
      fill_valid_q <= rsp_hit;
      stray_q      <= 2'(rsp_valid[0] && !rsp_hit[0]) + 2'(rsp_valid[1] && !rsp_hit[1]);
    end
  end

  // The data register loads in every cycle, because only the fill of the
  // next cycle reads it, and an enable would cost a mux per bit
  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      fill_q[p] <= '{
          core: rsp_core[p],
          line: rsp_line[p],
          id: rsp_idx[p],
          poison: llc_rsp_i[p].poison
      };
      fill_data_q[p] <= llc_rsp_i[p].data;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign err_cnt_o   = '{stray: stray_q};
  assign fill_data_o = fill_data_q;

  always_comb begin
    for (int unsigned p = 0; p < NumLlcPorts; p++) begin
      llc_req_o[p]       = '0;
      llc_req_o[p].valid = issue_valid[p];
      llc_req_o[p].addr  = issue[p].addr;
      llc_req_o[p].core  = issue[p].core;
      llc_req_o[p].id    = issue[p].id;
    end
    for (int unsigned c = 0; c < NumCores; c++) begin
      for (int unsigned p = 0; p < NumLlcPorts; p++) begin
        alloc_o[c][p] = '{
            valid: issuing[c][p],
            addr: issue[p].addr,
            inflight: issue[p].id,
            stream: issue[p].stream,
            gen: issue[p].gen
        };
        fill_o[c][p] = '{
            valid: fill_valid_q[p] && (fill_q[p].core == core_id_t'(c)),
            line: fill_q[p].line,
            inflight: fill_q[p].id,
            poison: fill_q[p].poison
        };
      end
      cnt_o[c]        = filt_cnt[c];
      cnt_o[c].issued = 2'(issuing[c][0]) + 2'(issuing[c][1]);
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{maint_i.flush_start, maint_i.flush, maint_i.flush_use_asid,
                           maint_i.flush_use_vmid, maint_i.flush_asid, maint_i.flush_vmid,
                           maint_i.drain, maint_i.ring_reset};

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  // Every request is counted once, against the core it names
  for (genvar p = 0; p < NumLlcPorts; p++) begin : g_count_checks
    a_issue_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      llc_req_o[p].valid |-> (32'(llc_req_o[p].core) < NumCores) &&
                             (cnt_o[llc_req_o[p].core].issued != '0))
    else $error("dpf_pfq: request of a core that counts no issue");
  end

  a_issue_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $countones(issuing) == 32'(llc_req_o[0].valid) + 32'(llc_req_o[1].valid))
  else $error("dpf_pfq: issue counts differ from the LLC requests");
`endif

  // verilog_format: on
endmodule
