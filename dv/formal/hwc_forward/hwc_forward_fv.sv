// ============================================================================
// hwc_forward_fv.sv : History combiner forwarding proof harness
// ============================================================================

module hwc_forward_fv
  import dpf_pkg::*;
#(
  parameter int unsigned AddrBits = 8
) (
  input logic                      clk_i,
  input logic                      rst_ni,
  input logic       [         1:0] track_seq_i,
  input slot_t                     track_slot_i,
  input stream_id_t                track_stream_i,
  input logic                      rec_valid_i,
  input logic       [AddrBits-1:0] rec_addr_i,
  input logic                      req_valid_i,
  input logic                      req_core_i,
  input seq_t                      req_seq_i,
  input stream_id_t                req_stream_i,
  input hist_slot_t                req_slot_i,
  input logic                      hold_i,
  input logic                      wr_req_ready_i,
  input logic                      wdata_ready_i,
  input logic                      wrsp_valid_i,
  input mif_tag_t                  wrsp_tag_i,
  input logic                      wrsp_err_i,
  input logic                      rd_req_ready_i,
  input logic                      rdata_valid_i,
  input mif_tag_t                  rdata_tag_i,
  input logic                      rdata_err_i
);

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // One core, a write queue of eight lines, the smallest ring of 64 lines and
  // four history read IDs, so that the combiner keeps eight read tags
  function automatic dpf_cfg_t harness_cfg();
    dpf_cfg_t cfg = SmallCfg;
    cfg.NumCores        = 1;
    cfg.NumStreams      = 4;
    cfg.WriteQueueLines = 8;
    cfg.AxiReadIds      = cfg.AxiIndexReadIds + 4;
    return cfg;
  endfunction

  localparam dpf_cfg_t Cfg = harness_cfg();

  localparam ring_log2_t RingLog2 = ring_log2_t'(RingLog2Min);
  localparam int unsigned Tags = 2 ** $bits(mif_tag_t);

  typedef logic [Tags-1:0] tag_mask_t;

  // ==========================================================================
  // Combiner under test
  // ==========================================================================

  // Addresses are only moved, so a narrow range stands for the line address.
  csr_cfg_t                  cfg;
  maint_t                    maint;
  rec_entry_t                rec;
  hwc_cnt_t                  hwc_cnt;
  logic                      rec_ready;
  upd_cand_t  [UpdLanes-1:0] upd;
  hist_req_t                 hist_req;
  logic                      hist_req_ready;
  hist_rsp_t                 hist_rsp;
  logic                      wr_req_valid;
  mif_req_t                  wr_req;
  logic                      wdata_valid;
  mif_wdata_t                wdata;
  logic                      rd_req_valid;
  mif_req_t                  rd_req;
  logic                      drain_done;
  logic                      hist_busy;
  mif_wrsp_t                 wrsp;
  mif_rdata_t                rdata;
  logic                      wrsp_valid;
  logic                      rdata_valid;
  logic                      req_valid;

  tag_mask_t                 write_out_q;
  tag_mask_t                 read_out_q;
  tag_mask_t                 read_beat_q;

  always_comb begin
    cfg              = '0;
    cfg.enable       = 1'b1;
    cfg.ring_log2[0] = RingLog2;
    maint            = '0;
    rec              = '0;
    rec.addr         = line_addr_t'(rec_addr_i);
    hist_req         = '0;
    hist_req.valid   = req_valid;
    hist_req.core    = core_id_t'(req_core_i);
    hist_req.seq     = req_seq_i;
    hist_req.stream  = req_stream_i;
    hist_req.slot    = req_slot_i;
  end

  // Responses only for tags in flight, reads in two beats
  assign wrsp_valid  = wrsp_valid_i && write_out_q[wrsp_tag_i];
  assign rdata_valid = rdata_valid_i && read_out_q[rdata_tag_i];

  always_comb begin
    wrsp       = '0;
    wrsp.tag   = wrsp_tag_i;
    wrsp.err   = wrsp_err_i;
    rdata      = '0;
    rdata.tag  = rdata_tag_i;
    rdata.last = read_beat_q[rdata_tag_i];
    rdata.err  = rdata_err_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_out_q <= '0;
      read_out_q  <= '0;
      read_beat_q <= '0;
    end else begin
      if (wrsp_valid) begin
        write_out_q[wrsp_tag_i] <= 1'b0;
      end
      if (wr_req_valid && wr_req_ready_i) begin
        write_out_q[wr_req.tag] <= 1'b1;
      end
      if (rdata_valid) begin
        read_beat_q[rdata_tag_i] <= !read_beat_q[rdata_tag_i];
        if (read_beat_q[rdata_tag_i]) begin
          read_out_q[rdata_tag_i] <= 1'b0;
        end
      end
      if (rd_req_valid && rd_req_ready_i) begin
        read_out_q[rd_req.tag]  <= 1'b1;
        read_beat_q[rd_req.tag] <= 1'b0;
      end
    end
  end

  dpf_hwc #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cfg_i           (cfg),
    .maint_i         (maint),
    .rec_valid_i     (rec_valid_i),
    .rec_i           (rec),
    .rec_ready_o     (rec_ready),
    .rec_idle_i      (1'b1),
    .rec_mark_i      ('0),
    .upd_o           (upd),
    .hist_req_i      (hist_req),
    .hist_req_ready_o(hist_req_ready),
    .hist_rsp_o      (hist_rsp),
    .wr_req_valid_o  (wr_req_valid),
    .wr_req_o        (wr_req),
    .wr_req_ready_i  (wr_req_ready_i),
    .wdata_valid_o   (wdata_valid),
    .wdata_o         (wdata),
    .wdata_ready_i   (wdata_ready_i),
    .wrsp_valid_i    (wrsp_valid),
    .wrsp_i          (wrsp),
    .rd_req_valid_o  (rd_req_valid),
    .rd_req_o        (rd_req),
    .rd_req_ready_i  (rd_req_ready_i),
    .rdata_valid_i   (rdata_valid),
    .rdata_i         (rdata),
    .drain_done_o    (drain_done),
    .ring_hold_i     (hold_i),
    .hist_busy_o     (hist_busy),
    .cnt_o           (hwc_cnt)
  );

  // ==========================================================================
  // Record model
  // ==========================================================================

  // Without drains, record n lands in line n / 12 at slot n mod 12
  seq_t       model_seq_q;
  slot_t      model_slot_q;
  logic       rec_fire;
  logic       track_rec;
  logic       track_taken_q;
  line_addr_t track_addr_q;
  seq_t       track_seq;
  phys_addr_t track_line_addr;

  assign rec_fire        = rec_valid_i && rec_ready;
  assign track_seq       = seq_t'(track_seq_i);
  assign track_rec       = rec_fire && model_seq_q == track_seq && model_slot_q == track_slot_i;
  assign track_line_addr = phys_addr_t'({track_seq[RingLog2Min-1:0], 6'b0});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_seq_q   <= '0;
      model_slot_q  <= '0;
      track_taken_q <= 1'b0;
    end else begin
      if (rec_fire) begin
        if (model_slot_q == slot_t'(SlotsPerLine - 1)) begin
          model_slot_q <= '0;
          model_seq_q  <= model_seq_q + 1'b1;
        end else begin
          model_slot_q <= model_slot_q + 1'b1;
        end
      end
      if (track_rec) begin
        track_taken_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_rec) begin
      track_addr_q <= rec.addr;
    end
  end

  // A write burst of up to four lines names the tracked line
  logic track_written_q;
  logic burst_covers;

  assign burst_covers = wr_req.addr <= track_line_addr &&
                        track_line_addr < wr_req.addr + ((phys_addr_t'(wr_req.len) + 1'b1) << 5);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_written_q <= 1'b0;
    end else if (wr_req_valid && wr_req_ready_i && burst_covers && track_taken_q) begin
      track_written_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Tracked request
  // ==========================================================================

  // A stream has one history read at a time, so the answer of a request of
  // the tracked stream is known by its stream. The window is judged against
  // the model when the request is sent and when it is answered, because the
  // line count only grows.
  logic       req_fire;
  logic       track_req;
  logic       track_open_q;
  seq_t       req_seq_q;
  logic       req_core_q;
  logic       req_old_q;
  logic       req_after_rec_q;
  hist_slot_t req_slot_q;
  logic       req_held_all_q;
  logic       req_held_any_q;
  logic       track_rsp;

  assign req_valid = req_valid_i && !(req_stream_i == track_stream_i && track_open_q);
  assign req_fire  = req_valid && hist_req_ready;
  assign track_req = req_fire && req_stream_i == track_stream_i;
  assign track_rsp = hist_rsp.valid && hist_rsp.stream == track_stream_i && track_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_open_q <= 1'b0;
    end else begin
      if (track_req) begin
        track_open_q <= 1'b1;
      end else if (track_rsp) begin
        track_open_q <= 1'b0;
      end
    end
  end

  // Ring hold over the life of the tracked request, from its acceptance to
  // the cycle before its answer
  always_ff @(posedge clk_i) begin
    if (track_req) begin
      req_held_all_q <= hold_i;
      req_held_any_q <= hold_i;
    end else if (track_open_q) begin
      req_held_all_q <= req_held_all_q && hold_i;
      req_held_any_q <= req_held_any_q || hold_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_req) begin
      req_seq_q       <= req_seq_i;
      req_slot_q      <= req_slot_i;
      req_core_q      <= req_core_i;
      req_old_q       <= (model_seq_q >= seq_t'(64)) && (req_seq_i <= model_seq_q - seq_t'(64));
      req_after_rec_q <= track_taken_q;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic is_track_line;
  logic local_ok;
  logic rsp_recorded;
  logic rsp_filled;
  logic rsp_stale;
  logic rsp_unwritten;
  logic rsp_token;
  logic busy_open;
  logic held_no_read;
  logic read_wait_q;
  logic hold_q;
  logic read_new;
  logic read_after_write;

  assign is_track_line = !req_core_q && req_seq_q == track_seq;
  assign local_ok = hist_rsp.status == HistOk && !hist_rsp.from_mem;
  assign rsp_recorded     = !(track_rsp && is_track_line && local_ok &&
                              hist_rsp.filled > track_slot_i) ||
                            (track_taken_q &&
                             hist_rsp.line.slot[track_slot_i] == track_addr_q);
  assign rsp_filled       = !(track_rsp && is_track_line && local_ok && req_after_rec_q) ||
                            hist_rsp.filled > track_slot_i;
  assign rsp_stale        = !(track_rsp && (req_core_q || req_old_q || req_held_all_q)) ||
                            hist_rsp.status == HistStale;
  assign rsp_unwritten    = !(track_rsp && !req_core_q && req_seq_q > model_seq_q &&
                              !req_held_any_q) || hist_rsp.status == HistUnwritten;
  assign rsp_token = !track_rsp || (hist_rsp.slot == req_slot_q && hist_rsp.seq == req_seq_q);
  assign busy_open = !(track_open_q && !track_rsp && !req_core_q) || hist_busy;

  // A memory read is requested in the cycle after its lookup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q <= 1'b0;
      hold_q      <= 1'b0;
    end else begin
      read_wait_q <= rd_req_valid && !rd_req_ready_i;
      hold_q      <= hold_i;
    end
  end

  assign read_new = rd_req_valid && !read_wait_q;
  assign held_no_read = !(read_new && hold_q);
  assign read_after_write = !(rd_req_valid && rd_req.addr == track_line_addr && track_taken_q) ||
                            track_written_q;

`ifdef FORMAL
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (32'(track_slot_i) < SlotsPerLine);
  end

  always_ff @(posedge clk_i) begin
    if (started_q) begin
      assume (track_seq_i == $past(track_seq_i));
      assume (track_slot_i == $past(track_slot_i));
      assume (track_stream_i == $past(track_stream_i));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_forward_recorded : assert (rsp_recorded);
      a_forward_filled : assert (rsp_filled);
      a_outside_stale : assert (rsp_stale);
      a_ahead_unwritten : assert (rsp_unwritten);
      a_token_echo : assert (rsp_token);
      a_busy_open : assert (busy_open);
      a_held_no_read : assert (held_no_read);
      a_read_after_write : assert (read_after_write);
    end
  end
`else
  a_forward_recorded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_rsp && is_track_line && local_ok && hist_rsp.filled > track_slot_i |->
    track_taken_q && hist_rsp.line.slot[track_slot_i] == track_addr_q)
  else $error("hwc_forward_fv: forwarded slot differs from the record");

  a_forward_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_rsp && is_track_line && local_ok && req_after_rec_q |-> hist_rsp.filled > track_slot_i)
  else $error("hwc_forward_fv: forwarded line misses a record taken before the read");

  a_outside_stale :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_rsp && (req_core_q || req_old_q || req_held_all_q) |-> hist_rsp.status == HistStale)
  else $error("hwc_forward_fv: read below the window or of a held ring not answered stale");

  a_ahead_unwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_rsp && !req_core_q && req_seq_q > model_seq_q && !req_held_any_q |->
    hist_rsp.status == HistUnwritten)
  else $error("hwc_forward_fv: read beyond the current line not answered as not yet written");

  a_token_echo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_rsp |-> hist_rsp.slot == req_slot_q && hist_rsp.seq == req_seq_q)
  else $error("hwc_forward_fv: answer does not carry the request's token");

  a_busy_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    track_open_q && !track_rsp && !req_core_q |-> hist_busy)
  else $error("hwc_forward_fv: ring not busy with a read in progress");

  a_held_no_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_new |-> !hold_q)
  else $error("hwc_forward_fv: memory read of a held ring");

  a_read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid && rd_req.addr == track_line_addr && track_taken_q |-> track_written_q)
  else $error("hwc_forward_fv: memory read of a line not yet written");
`endif

endmodule
