// ============================================================================
// hwc_forward_tb.sv : Random stimulus for the combiner forwarding harness
// ============================================================================

module hwc_forward_tb;
  import dpf_pkg::*;

  localparam int unsigned AddrBits = 8;
  localparam int unsigned Episode = 120;
  localparam int unsigned Watchdog = 1_000_000;

  // ==========================================================================
  // Clock, reset and stimulus
  // ==========================================================================

  logic                       clk_i = 1'b0;
  logic                       rst_ni = 1'b0;
  logic        [         1:0] track_seq;
  slot_t                      track_slot;
  stream_id_t                 track_stream;
  logic                       rec_valid;
  logic        [AddrBits-1:0] rec_addr;
  logic                       req_valid;
  logic                       req_core;
  seq_t                       req_seq;
  stream_id_t                 req_stream;
  hist_slot_t                 req_slot;
  logic                       hold;
  logic                       wr_req_ready;
  logic                       wdata_ready;
  logic                       wrsp_valid;
  mif_tag_t                   wrsp_tag;
  logic                       rd_req_ready;
  logic                       rdata_valid;
  mif_tag_t                   rdata_tag;

  int unsigned                cycles;
  int unsigned                run_cycles;
  int unsigned                forwarded;
  int unsigned                stale;
  int unsigned                unwritten;

  always #5 clk_i = !clk_i;

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // One tag in flight, chosen at random among the set bits
  function automatic mif_tag_t pick_tag(logic [31:0] mask);
    int unsigned start;
    start = $urandom % 32;
    for (int unsigned i = 0; i < 32; i++) begin
      if (mask[(start+i)%32]) begin
        return mif_tag_t'((start + i) % 32);
      end
    end
    return '0;
  endfunction

  task automatic drive();
    rec_valid = chance(70);
    rec_addr  = AddrBits'($urandom);
    req_valid = chance(30);
    req_core  = chance(5);
    case ($urandom % 10)
      0:       req_seq = seq_t'({$urandom, $urandom});
      1, 2:    req_seq = u_fv.model_seq_q;
      3, 4, 5: req_seq = seq_t'($urandom % 8);
      default: req_seq = seq_t'(track_seq);
    endcase
    req_stream   = chance(30) ? track_stream : stream_id_t'($urandom);
    req_slot     = hist_slot_t'($urandom);
    hold         = (hold && chance(80)) || chance(3);
    wr_req_ready = chance(70);
    wdata_ready  = chance(70);
    wrsp_valid   = chance(30);
    wrsp_tag     = pick_tag(u_fv.write_out_q);
    rd_req_ready = chance(70);
    rdata_valid  = chance(50);
    rdata_tag    = pick_tag(u_fv.read_out_q);
  endtask

  hwc_forward_fv #(
    .AddrBits(AddrBits)
  ) u_fv (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .track_seq_i   (track_seq),
    .track_slot_i  (track_slot),
    .track_stream_i(track_stream),
    .rec_valid_i   (rec_valid),
    .rec_addr_i    (rec_addr),
    .req_valid_i   (req_valid),
    .req_core_i    (req_core),
    .req_seq_i     (req_seq),
    .req_stream_i  (req_stream),
    .req_slot_i    (req_slot),
    .hold_i        (hold),
    .wr_req_ready_i(wr_req_ready),
    .wdata_ready_i (wdata_ready),
    .wrsp_valid_i  (wrsp_valid),
    .wrsp_tag_i    (wrsp_tag),
    .wrsp_err_i    (($urandom % 2000) == 0),
    .rd_req_ready_i(rd_req_ready),
    .rdata_valid_i (rdata_valid),
    .rdata_tag_i   (rdata_tag),
    .rdata_err_i   (($urandom % 2000) == 0)
  );

  // ==========================================================================
  // Run
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_ni && u_fv.track_rsp && u_fv.is_track_line && u_fv.local_ok &&
        u_fv.hist_rsp.filled > track_slot) begin
      forwarded++;
    end
    if (rst_ni && u_fv.track_rsp && u_fv.hist_rsp.status == HistStale) begin
      stale++;
    end
    if (rst_ni && u_fv.track_rsp && u_fv.hist_rsp.status == HistUnwritten) begin
      unwritten++;
    end
  end

  // Each episode starts from reset with a new tracked record and stream
  initial begin
    if (!$value$plusargs("cycles=%d", run_cycles)) begin
      run_cycles = 40_000;
    end
    forwarded = 0;
    stale     = 0;
    unwritten = 0;
    hold      = 1'b0;
    cycles    = 0;
    while (cycles < run_cycles) begin
      rst_ni       = 1'b0;
      track_seq    = 2'($urandom);
      track_slot   = slot_t'($urandom % SlotsPerLine);
      track_stream = stream_id_t'($urandom);
      drive();
      repeat (3) @(negedge clk_i);
      rst_ni = 1'b1;
      for (int unsigned i = 0; i < Episode; i++) begin
        @(negedge clk_i);
        drive();
        cycles++;
      end
    end
    if (forwarded == 0 || stale == 0 || unwritten == 0) begin
      $fatal(1,
             "hwc_forward_tb: stimulus reached %0d forwarded, %0d stale and %0d unwritten answers",
             forwarded, stale, unwritten);
    end
    $display("hwc_forward_tb: PASS %0d cycles, %0d forwarded, %0d stale, %0d unwritten answers",
             cycles, forwarded, stale, unwritten);
    $finish;
  end

  initial begin
    #(10 * Watchdog);
    $fatal(1, "hwc_forward_tb: watchdog after %0d cycles", Watchdog);
  end

endmodule
