// ============================================================================
// dpf_mif_wr.sv : Write queues and AXI write address and data channels
// ============================================================================

module dpf_mif_wr
  import dpf_pkg::*;
#(
  parameter  int unsigned NumWrIds   = 16,
  localparam int unsigned NumClients = 2,
  localparam int unsigned ClientHist = 0,
  localparam int unsigned ClientIdx  = 1,
  localparam int unsigned WrIdW      = $clog2(NumWrIds)
) (
  input  logic                                       clk_i,
  input  logic                                       rst_ni,
  input  logic        [NumClients-1:0]               accept_i,
  input  mif_queued_t [NumClients-1:0]               req_i,
  input  logic        [NumClients-1:0][NumWrIds-1:0] dep_i,
  output logic        [NumClients-1:0]               queue_ready_o,
  input  logic        [  NumWrIds-1:0]               b_clear_i,
  input  logic        [NumClients-1:0]               wdata_valid_i,
  input  mif_wdata_t  [NumClients-1:0]               wdata_i,
  output logic        [NumClients-1:0]               wdata_ready_o,
  output logic                                       aw_valid_o,
  output axi_ax_t                                    aw_o,
  input  logic                                       aw_ready_i,
  output logic                                       w_valid_o,
  output axi_w_t                                     w_o,
  input  logic                                       w_ready_i
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned ReqDepth = 2;
  localparam int unsigned QueueCountW = $clog2(ReqDepth + 1);
  localparam int unsigned WOrderDepth = 4;
  localparam int unsigned WBufDepth = 2;
  localparam int unsigned AgeBeats = 32;
  localparam int unsigned MaxBurstBeats = 8;
  localparam int unsigned AgeW = $clog2(AgeBeats + MaxBurstBeats);

  typedef logic [NumWrIds-1:0] wr_vec_t;
  typedef logic [WrIdW-1:0] wr_id_t;
  typedef logic [AgeW-1:0] age_t;

  typedef struct packed {
    logic     client;
    axi_len_t len;
  } worder_t;

  // ==========================================================================
  // Request queues
  // ==========================================================================

  logic        [NumClients-1:0]                  q_out_valid;
  logic        [NumClients-1:0]                  q_pop;
  mif_queued_t [NumClients-1:0]                  q_head;
  logic        [NumClients-1:0][QueueCountW-1:0] q_count_unused;

  for (genvar c = 0; c < NumClients; c++) begin : g_client_queue
    dpf_fifo #(
      .T    (mif_queued_t),
      .Depth(ReqDepth)
    ) u_wr_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (accept_i[c]),
      .in_ready_o (queue_ready_o[c]),
      .in_data_i  (req_i[c]),
      .out_valid_o(q_out_valid[c]),
      .out_ready_i(q_pop[c]),
      .out_data_o (q_head[c]),
      .count_o    (q_count_unused[c])
    );
  end

  // ==========================================================================
  // Write address channel
  // ==========================================================================

  logic                     aw_valid_q;
  axi_ax_t                  aw_q;
  logic                     aw_load;
  age_t                     idx_age_q;
  logic                     idx_due;
  logic    [NumClients-1:0] cand;
  logic                     sel;
  wr_vec_t                  dep_q            [NumWrIds];
  logic                     worder_in_ready;
  logic                     worder_out_valid;
  logic                     worder_pop;
  worder_t                  worder_head;

  // Dependences fall away as the older writes complete, before their IDs return
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < NumWrIds; i++) begin
        dep_q[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < NumWrIds; i++) begin
        dep_q[i] <= dep_q[i] & ~b_clear_i;
      end
      for (int unsigned c = 0; c < NumClients; c++) begin
        if (accept_i[c]) begin
          dep_q[req_i[c].id[WrIdW-1:0]] <= dep_i[c] & ~b_clear_i;
        end
      end
    end
  end

  for (genvar c = 0; c < NumClients; c++) begin : g_cand
    assign cand[c] = q_out_valid[c] && (dep_q[q_head[c].id[WrIdW-1:0]] == '0);
  end

  // History bursts go first. An eligible index write counts the history beats
  // loaded ahead of it and takes the next turn once they reach AgeBeats, so
  // table-walk writes keep moving while history keeps at least 32 of 40 beats.
  assign idx_due = (32'(idx_age_q) >= AgeBeats);
  assign aw_load = (!aw_valid_q || aw_ready_i) && (cand != '0) && worder_in_ready;
  assign sel     = cand[ClientIdx] && (!cand[ClientHist] || idx_due);

  always_comb begin
    q_pop = '0;
    if (aw_load) begin
      q_pop[sel] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      idx_age_q  <= '0;
    end else begin
      if (aw_load) begin
        aw_valid_q <= 1'b1;
      end else if (aw_ready_i) begin
        aw_valid_q <= 1'b0;
      end
      if (aw_load && sel) begin
        idx_age_q <= '0;
      end else if (aw_load && cand[ClientIdx]) begin
        idx_age_q <= idx_age_q + age_t'(q_head[ClientHist].len) + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_load) begin
      aw_q <= axi_ax_beat(q_head[sel].id, q_head[sel].addr, q_head[sel].len);
    end
  end

  assign aw_valid_o = aw_valid_q;
  assign aw_o       = aw_q;

  // W follows the order in which AW was loaded
  logic [$clog2(WOrderDepth+1)-1:0] worder_count_unused;

  dpf_fifo #(
    .T    (worder_t),
    .Depth(WOrderDepth)
  ) u_worder (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (aw_load),
    .in_ready_o (worder_in_ready),
    .in_data_i  ('{client: sel, len: q_head[sel].len}),
    .out_valid_o(worder_out_valid),
    .out_ready_i(worder_pop),
    .out_data_o (worder_head),
    .count_o    (worder_count_unused)
  );

  // ==========================================================================
  // Write data channel
  // ==========================================================================

  axi_len_t                           beat_q;
  logic                               wbuf_in_ready;
  logic                               wbuf_push;
  logic                               w_last;
  axi_w_t                             wbuf_in;
  logic     [$clog2(WBufDepth+1)-1:0] wbuf_count_unused;

  always_comb begin
    for (int unsigned c = 0; c < NumClients; c++) begin
      wdata_ready_o[c] = worder_out_valid && (worder_head.client == 1'(c)) && wbuf_in_ready;
    end
  end

  assign wbuf_push  = worder_out_valid && wbuf_in_ready && wdata_valid_i[worder_head.client];
  assign w_last     = (beat_q == worder_head.len);
  assign worder_pop = wbuf_push && w_last;
  assign wbuf_in    = '{data: wdata_i[worder_head.client].data, strb: '1, last: w_last};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (wbuf_push) begin
      beat_q <= w_last ? '0 : beat_q + 1'b1;
    end
  end

  // Skid keeps the client handshake off the AXI ready path
  dpf_fifo #(
    .T    (axi_w_t),
    .Depth(WBufDepth)
  ) u_wbuf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (wbuf_push),
    .in_ready_o (wbuf_in_ready),
    .in_data_i  (wbuf_in),
    .out_valid_o(w_valid_o),
    .out_ready_i(w_ready_i),
    .out_data_o (w_o),
    .count_o    (wbuf_count_unused)
  );

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  for (genvar c = 0; c < NumClients; c++) begin : g_client_checks
    a_wdata_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wdata_valid_i[c] && wdata_ready_o[c] |-> wdata_i[c].last == w_last)
    else $error("dpf_mif_wr: client write data last does not match its request");
  end

  a_idx_age_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(idx_age_q) < AgeBeats + MaxBurstBeats)
  else $error("dpf_mif_wr: index write passed over beyond its aging limit");
  a_hist_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_load && cand[ClientHist] && !idx_due |-> (sel == 1'(ClientHist)))
  else $error("dpf_mif_wr: index write loaded ahead of a history burst before its turn");
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_q && !aw_ready_i |=> aw_valid_q && $stable(aw_q))
  else $error("dpf_mif_wr: AW changed before ready");
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_o && !w_ready_i |=> w_valid_o && $stable(w_o))
  else $error("dpf_mif_wr: W changed before ready");
`endif

  // verilog_format: on
endmodule
