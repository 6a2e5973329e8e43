// ============================================================================
// dpf_hwc_wstream.sv : Write-queue line prefetch and W beats
// ============================================================================

module dpf_hwc_wstream
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg        = DefaultCfg,
  parameter  int unsigned BurstSlots = 14,
  parameter  int unsigned GroupLines = 4,
  localparam int unsigned QueueLines = Cfg.WriteQueueLines,
  localparam int unsigned EntryWidth = $clog2(QueueLines),
  localparam int unsigned BurstWidth = $clog2(BurstSlots)
) (
  input  logic                                                        clk_i,
  input  logic                                                        rst_ni,
  input  logic                                                        form_i,
  input  logic       [BurstWidth-1:0]                                 form_burst_i,
  input  logic       [BurstSlots-1:0][           2:0]                 burst_lines_i,
  input  logic       [BurstSlots-1:0][GroupLines-1:0][EntryWidth-1:0] burst_entry_i,
  input  logic                                                        wr_accept_i,
  input  axi_len_t                                                    accept_len_i,
  output logic                                                        ram_read_o,
  output logic       [EntryWidth-1:0]                                 ram_entry_o,
  input  line_data_t                                                  ram_rdata_i,
  output logic                                                        first_ready_o,
  output logic                                                        owed_ahead_o,
  output logic                                                        wdata_valid_o,
  output mif_wdata_t                                                  wdata_o,
  input  logic                                                        wdata_ready_i
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned PrefetchDepth = 16;
  localparam int unsigned LineBufDepth = 2;
  localparam int unsigned LineBufCntW = $clog2(LineBufDepth + 1);
  localparam int unsigned OwedWidth = 8;
  localparam int unsigned AheadBeats = 2;

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [BurstWidth-1:0] burst_t;

  // Line on its way to the W channel
  typedef struct packed {
    line_data_t data;
    logic       last;
  } wline_t;

  logic                                 pf_ready;
  logic   [$clog2(PrefetchDepth+1)-1:0] pf_count;
  logic                                 wbuf_ready;
  logic                                 pf_valid;
  logic                                 pf_pop;
  burst_t                               pf_head;
  logic   [                        1:0] pf_line_q;
  logic                                 pf_read;
  logic                                 pf_inflight_q;
  logic                                 pf_first_q;
  logic                                 pf_last_q;
  logic   [            LineBufCntW-1:0] wbuf_count;
  logic                                 wbuf_valid;
  logic                                 wbuf_pop;
  wline_t                               wbuf_in;
  wline_t                               wbuf_head;
  logic                                 wbeat_q;
  logic   [              OwedWidth-1:0] owed_q;
  logic                                 wbeat_fire;

  // ==========================================================================
  // Line prefetch in request order
  // ==========================================================================

  dpf_fifo #(
    .T    (burst_t),
    .Depth(PrefetchDepth)
  ) u_prefetch (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (form_i),
    .in_ready_o (pf_ready),
    .in_data_i  (form_burst_i),
    .out_valid_o(pf_valid),
    .out_ready_i(pf_pop),
    .out_data_o (pf_head),
    .count_o    (pf_count)
  );

  assign wbuf_pop = wbeat_fire && wbeat_q;
  assign pf_read     = pf_valid
                    && ((32'(wbuf_count) + 32'(pf_inflight_q)) < (LineBufDepth + 32'(wbuf_pop)));
  assign pf_pop = pf_read && ({1'b0, pf_line_q} == burst_lines_i[pf_head] - 1'b1);
  assign ram_read_o = pf_read;
  assign ram_entry_o = burst_entry_i[pf_head][pf_line_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_line_q     <= '0;
      pf_inflight_q <= 1'b0;
    end else begin
      pf_inflight_q <= pf_read;
      if (pf_pop) begin
        pf_line_q <= '0;
      end else if (pf_read) begin
        pf_line_q <= pf_line_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pf_read) begin
      pf_first_q <= (pf_line_q == '0);
      pf_last_q  <= pf_pop;
    end
  end

  assign first_ready_o = pf_inflight_q && pf_first_q;

  // ==========================================================================
  // Line buffer and W beats
  // ==========================================================================

  assign wbuf_in.data  = ram_rdata_i;
  assign wbuf_in.last  = pf_last_q;

  dpf_fifo #(
    .T    (wline_t),
    .Depth(LineBufDepth)
  ) u_wbuf (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (pf_inflight_q),
    .in_ready_o (wbuf_ready),
    .in_data_i  (wbuf_in),
    .out_valid_o(wbuf_valid),
    .out_ready_i(wbuf_pop),
    .out_data_o (wbuf_head),
    .count_o    (wbuf_count)
  );

  assign wdata_valid_o = (owed_q != '0) && wbuf_valid;
  assign wdata_o.data  = wbeat_q ? wbuf_head.data[LineWidth-1:AxiDataWidth] :
                                   wbuf_head.data[AxiDataWidth-1:0];
  assign wdata_o.last = wbeat_q && wbuf_head.last;
  assign wbeat_fire = wdata_valid_o && wdata_ready_i;

  // With a whole line of earlier beats owed, a request accepted now has its
  // first line read before those beats are sent
  assign owed_ahead_o = (32'(owed_q) >= AheadBeats);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbeat_q <= 1'b0;
      owed_q  <= '0;
    end else begin
      if (wbeat_fire) begin
        wbeat_q <= !wbeat_q;
      end
      owed_q <= owed_q + (wr_accept_i ? OwedWidth'(accept_len_i) + 1'b1 : '0)
                       - OwedWidth'(wbeat_fire);
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  a_prefetch_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    form_i |-> pf_ready && 32'(pf_count) < BurstSlots)
  else $error("dpf_hwc_wstream: prefetch order overflow");
  a_wbuf_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pf_inflight_q |-> wbuf_ready)
  else $error("dpf_hwc_wstream: line buffer overflow");
  a_w_never_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q != '0 |-> wbuf_valid)
  else $error("dpf_hwc_wstream: W beat owed with no data buffered");
  a_owed_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wbeat_fire |-> owed_q != '0)
  else $error("dpf_hwc_wstream: W beat not owed");
`endif

  // verilog_format: on
endmodule
