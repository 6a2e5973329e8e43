// ============================================================================
// pbuf_snoop_tb.sv : Random stimulus for the snoop race harness
// ============================================================================

module pbuf_snoop_tb;
  import dpf_pkg::*;

  localparam int unsigned AddrBits = 3;
  localparam int unsigned DataBits = 8;
  localparam int unsigned HarnessStreams = 4;
  localparam int unsigned Watchdog = 1_000_000;

  // ==========================================================================
  // Clock, reset and stimulus
  // ==========================================================================

  logic                                             clk_i = 1'b0;
  logic                                             rst_ni = 1'b0;
  logic        [        AddrBits-1:0]               track_addr;
  logic                                             port_ready;
  logic                                             lookup_valid;
  logic        [        AddrBits-1:0]               lookup_addr;
  logic                                             snoop_valid;
  logic                                             snoop_mine;
  logic        [        AddrBits-1:0]               snoop_addr;
  logic        [     NumLlcPorts-1:0]               cand_valid;
  logic        [     NumLlcPorts-1:0][AddrBits-1:0] cand_addr;
  stream_id_t  [     NumLlcPorts-1:0]               cand_stream;
  logic        [     NumLlcPorts-1:0]               fill_valid;
  logic        [     NumLlcPorts-1:0][         1:0] fill_pick;
  logic        [     NumLlcPorts-1:0]               fill_poison;
  logic        [     NumLlcPorts-1:0][DataBits-1:0] fill_data;
  logic        [StreamAllocLanes-1:0]               realloc_valid;
  stream_id_t  [StreamAllocLanes-1:0]               realloc_stream;
  logic        [  HarnessStreams-1:0]               kill;
  logic                                             inv_all;

  int unsigned                                      cycles;
  int unsigned                                      run_cycles;
  int unsigned                                      tracked_hits;
  int unsigned                                      tracked_misses;
  int unsigned                                      tracked_snoops;

  always #5 clk_i = !clk_i;

  function automatic logic chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Four lines of the eight, so snoops and lookups meet fills often
  function automatic logic [AddrBits-1:0] pick_addr();
    return AddrBits'($urandom % 4);
  endfunction

  task automatic drive();
    port_ready   = chance(95);
    lookup_valid = chance(30);
    lookup_addr  = pick_addr();
    snoop_valid  = chance(30);
    snoop_mine   = chance(80);
    snoop_addr   = pick_addr();
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      cand_valid[b]  = chance(50);
      cand_addr[b]   = pick_addr();
      cand_stream[b] = stream_id_t'($urandom % 4);
      fill_valid[b]  = chance(40);
      fill_pick[b]   = 2'($urandom);
      fill_poison[b] = chance(10);
      fill_data[b]   = DataBits'($urandom);
    end
    for (int unsigned k = 0; k < StreamAllocLanes; k++) begin
      realloc_valid[k]  = chance(5);
      realloc_stream[k] = stream_id_t'($urandom % 4);
    end
    for (int unsigned s = 0; s < HarnessStreams; s++) begin
      kill[s] = chance(3);
    end
    inv_all = chance(1);
  endtask

  pbuf_snoop_fv #(
    .AddrBits(AddrBits),
    .DataBits(DataBits)
  ) u_fv (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .track_addr_i    (track_addr),
    .port_ready_i    (port_ready),
    .lookup_valid_i  (lookup_valid),
    .lookup_addr_i   (lookup_addr),
    .snoop_valid_i   (snoop_valid),
    .snoop_mine_i    (snoop_mine),
    .snoop_addr_i    (snoop_addr),
    .cand_valid_i    (cand_valid),
    .cand_addr_i     (cand_addr),
    .cand_stream_i   (cand_stream),
    .fill_valid_i    (fill_valid),
    .fill_pick_i     (fill_pick),
    .fill_poison_i   (fill_poison),
    .fill_data_i     (fill_data),
    .realloc_valid_i (realloc_valid),
    .realloc_stream_i(realloc_stream),
    .kill_i          (kill),
    .inv_all_i       (inv_all)
  );

  // ==========================================================================
  // Run
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_ni && u_fv.lookup_rsp.valid && u_fv.track_pipe_q[1]) begin
      if (u_fv.lookup_rsp.hit) begin
        tracked_hits++;
      end else begin
        tracked_misses++;
      end
    end
    if (rst_ni && u_fv.track_snoop) begin
      tracked_snoops++;
    end
  end

  initial begin
    if (!$value$plusargs("cycles=%d", run_cycles)) begin
      run_cycles = 50_000;
    end
    tracked_hits   = 0;
    tracked_misses = 0;
    tracked_snoops = 0;
    track_addr     = pick_addr();
    drive();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    for (cycles = 0; cycles < run_cycles; cycles++) begin
      @(negedge clk_i);
      drive();
    end
    if (tracked_hits == 0 || tracked_snoops == 0) begin
      $fatal(1, "pbuf_snoop_tb: stimulus reached %0d tracked hits and %0d tracked snoops",
             tracked_hits, tracked_snoops);
    end
    $display("pbuf_snoop_tb: PASS %0d cycles, tracked line %0d hits, %0d misses, %0d snoops",
             run_cycles, tracked_hits, tracked_misses, tracked_snoops);
    $finish;
  end

  initial begin
    #(10 * Watchdog);
    $fatal(1, "pbuf_snoop_tb: watchdog after %0d cycles", Watchdog);
  end

endmodule
