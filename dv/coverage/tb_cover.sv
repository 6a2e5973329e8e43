// ============================================================================
// tb_cover.sv : Cover points of the top-level corner cases
// ============================================================================

module tb_cover
  import dpf_pkg::*;
#(
  parameter int unsigned NumCores  = 4,
  parameter int unsigned PbufLines = 16
) (
  input logic                          clk_i,
  input logic                          rst_ni,
  input lookup_req_t [   NumCores-1:0] lookup_req_i,
  input logic        [   NumCores-1:0] lookup_ready_i,
  input snoop_req_t                    snoop_req_i,
  input logic                          snoop_ready_i,
  input llc_req_t    [NumLlcPorts-1:0] llc_req_i,
  input llc_rsp_t    [NumLlcPorts-1:0] llc_rsp_i,
  input axi_req_t                      axi_req_i,
  input axi_rsp_t                      axi_rsp_i,
  input apb_req_t                      apb_req_i,
  input apb_rsp_t                      apb_rsp_i
);

  localparam logic [15:0] MaintCmdAddr = 16'h030;
  localparam int unsigned NearFull = 120;

  typedef struct packed {
    core_id_t   core;
    line_addr_t addr;
  } owner_t;

  // Core and line of every prefetch in flight, by in-flight index
  owner_t      owner                [inflight_idx_t];
  bit          fill_cycle           [   NumLlcPorts];
  owner_t      fill_owner           [   NumLlcPorts];
  bit          fill_last            [   NumLlcPorts];
  owner_t      fill_last_owner      [   NumLlcPorts];
  int unsigned writes_out;
  int unsigned reads_out;
  bit          rst_seen;

  // Per-cycle events
  bit          snoop_in_fill_cycle;
  bit          snoop_after_fill;
  bit          lookup_in_fill_cycle;
  bit          lookup_with_snoop;
  bit          two_fills_one_core;
  bit          poisoned_fill;
  bit          two_issues;
  bit          inflight_near_full;
  bit          write_error;
  bit          read_error;
  bit          flush_with_fills;
  bit          invall_with_fills;
  bit          reset_writes_out;
  bit          reset_reads_out;

  function automatic bit snoop_covers(owner_t who);
    return snoop_req_i.valid && snoop_ready_i && snoop_req_i.addr == who.addr &&
        snoop_req_i.core_mask[who.core];
  endfunction

  always @(posedge clk_i) begin
    bit         maint_write;
    logic [2:0] op;

    // Fills of this cycle, then snoops and lookups against them
    for (int p = 0; p < NumLlcPorts; p++) begin
      fill_cycle[p] = rst_ni && llc_rsp_i[p].valid === 1'b1 && owner.exists(llc_rsp_i[p].id);
      if (fill_cycle[p]) fill_owner[p] = owner[llc_rsp_i[p].id];
    end
    snoop_in_fill_cycle  = 1'b0;
    snoop_after_fill     = 1'b0;
    lookup_in_fill_cycle = 1'b0;
    for (int p = 0; p < NumLlcPorts; p++) begin
      if (fill_cycle[p] && snoop_covers(fill_owner[p])) snoop_in_fill_cycle = 1'b1;
      if (fill_last[p] && snoop_covers(fill_last_owner[p])) snoop_after_fill = 1'b1;
      for (int c = 0; c < NumCores; c++) begin
        if (fill_cycle[p] && int'(fill_owner[p].core) == c && lookup_req_i[c].valid &&
            lookup_ready_i[c] && lookup_req_i[c].addr == fill_owner[p].addr)
          lookup_in_fill_cycle = 1'b1;
      end
    end
    lookup_with_snoop = 1'b0;
    for (int c = 0; c < NumCores; c++) begin
      if (rst_ni && lookup_req_i[c].valid && lookup_ready_i[c] && snoop_req_i.valid &&
          snoop_ready_i && snoop_req_i.core_mask[c] && snoop_req_i.addr == lookup_req_i[c].addr)
        lookup_with_snoop = 1'b1;
    end
    two_fills_one_core = fill_cycle[0] && fill_cycle[1] && fill_owner[0].core == fill_owner[1].core;
    poisoned_fill = fill_cycle[0] && llc_rsp_i[0].poison || fill_cycle[1] && llc_rsp_i[1].poison;
    two_issues = rst_ni && llc_req_i[0].valid === 1'b1 && llc_req_i[1].valid === 1'b1;
    inflight_near_full = owner.size() >= NearFull;

    // Metadata responses with errors
    write_error = rst_ni && axi_rsp_i.b_valid && axi_req_i.b_ready && axi_rsp_i.b.resp[1];
    read_error = rst_ni && axi_rsp_i.r_valid && axi_req_i.r_ready && axi_rsp_i.r.resp[1];

    // Maintenance commands taken while prefetches are in flight
    maint_write = rst_ni && apb_req_i.psel && apb_req_i.penable && apb_req_i.pwrite &&
        apb_rsp_i.pready && apb_req_i.paddr[15:0] == MaintCmdAddr;
    op = apb_req_i.pwdata[2:0];
    flush_with_fills = maint_write && op >= 3'd2 && op <= 3'd4 && owner.size() != 0;
    invall_with_fills = maint_write && op == 3'd1 && owner.size() != 0;

    // Reset with metadata transactions outstanding
    reset_writes_out = !rst_ni && !rst_seen && writes_out != 0;
    reset_reads_out = !rst_ni && !rst_seen && reads_out != 0;
    rst_seen = !rst_ni;

    // Bookkeeping for the next cycle
    for (int p = 0; p < NumLlcPorts; p++) begin
      fill_last[p]       = fill_cycle[p];
      fill_last_owner[p] = fill_owner[p];
      if (fill_cycle[p]) owner.delete(llc_rsp_i[p].id);
    end
    if (!rst_ni) begin
      owner.delete();
      writes_out = 0;
      reads_out  = 0;
    end else begin
      for (int p = 0; p < NumLlcPorts; p++) begin
        if (llc_req_i[p].valid === 1'b1)
          owner[llc_req_i[p].id] = '{core: llc_req_i[p].core, addr: llc_req_i[p].addr};
      end
      if (axi_req_i.aw_valid && axi_rsp_i.aw_ready) writes_out++;
      if (axi_rsp_i.b_valid && axi_req_i.b_ready && writes_out != 0) writes_out--;
      if (axi_req_i.ar_valid && axi_rsp_i.ar_ready) reads_out++;
      if (axi_rsp_i.r_valid && axi_req_i.r_ready && axi_rsp_i.r.last && reads_out != 0) reads_out--;
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  cover property (@(posedge clk_i) snoop_in_fill_cycle);
  cover property (@(posedge clk_i) snoop_after_fill);
  cover property (@(posedge clk_i) lookup_in_fill_cycle);
  cover property (@(posedge clk_i) lookup_with_snoop);
  cover property (@(posedge clk_i) two_fills_one_core);
  cover property (@(posedge clk_i) poisoned_fill);
  cover property (@(posedge clk_i) two_issues);
  // Every prefetch in flight holds a buffer line of its core, so a build whose buffers hold fewer
  // lines than the figure cannot reach it and leaves the point out.
  if (NumCores * PbufLines >= NearFull) begin : g_near_full
    cover property (@(posedge clk_i) inflight_near_full);
  end
  cover property (@(posedge clk_i) write_error);
  cover property (@(posedge clk_i) read_error);
  cover property (@(posedge clk_i) flush_with_fills);
  cover property (@(posedge clk_i) invall_with_fills);
  cover property (@(posedge clk_i) reset_writes_out);
  cover property (@(posedge clk_i) reset_reads_out);

endmodule

bind tb_top tb_cover #(
  .NumCores (NumCores),
  .PbufLines(Cfg.PbufLines)
) u_cover (
  .clk_i         (clk),
  .rst_ni        (rst_ni),
  .lookup_req_i  (lookup_req),
  .lookup_ready_i(lookup_ready),
  .snoop_req_i   (snoop_req),
  .snoop_ready_i (snoop_ready),
  .llc_req_i     (llc_req),
  .llc_rsp_i     (llc_rsp),
  .axi_req_i     (axi_req),
  .axi_rsp_i     (axi_rsp),
  .apb_req_i     (apb_req),
  .apb_rsp_i     (apb_rsp)
);
