// ============================================================================
// dpf_ifl_wb.sv : Bucket buffer, bucket write-back and install
// ============================================================================

module dpf_ifl_wb
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg        = DefaultCfg,
  localparam int unsigned NumEntries = Cfg.IflEntries,
  localparam int unsigned EntryW     = $clog2(NumEntries),
  localparam int unsigned Beats      = AxiBucketBeats,
  localparam int unsigned BeatW      = $clog2(Beats),
  localparam int unsigned BufAddrW   = $clog2(NumEntries * Beats)
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  maint_t                      maint_i,
  input  logic                        buf_we_i,
  input  logic         [BufAddrW-1:0] buf_waddr_i,
  input  axi_data_t                   buf_wdata_i,
  input  logic                        wr_pending_i,
  input  logic         [  EntryW-1:0] wr_pick_i,
  input  ifl_op_e                     wr_op_i,
  input  mif_req_t                    wr_req_i,
  input  idx_entry_t                  wr_payload_i,
  input  logic         [   BeatW-1:0] wr_target_i,
  input  logic         [   Beats-1:0] wr_clear_i,
  output logic                        wr_start_o,
  output logic                        wr_req_valid_o,
  output mif_req_t                    wr_req_o,
  input  logic                        wr_req_ready_i,
  output logic                        wdata_valid_o,
  output mif_wdata_t                  wdata_o,
  input  logic                        wdata_ready_i,
  input  logic                        inst_pending_i,
  input  logic         [  EntryW-1:0] inst_pick_i,
  input  logic         [   BeatW-1:0] inst_target_i,
  input  core_id_t                    inst_core_i,
  input  logic                        inst_kill_i,
  output logic                        inst_read_o,
  output idx_install_t                install_o,
  input  logic                        install_ready_i
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned StageDepth = 3;
  localparam int unsigned StageCountW = $clog2(StageDepth + 1);

  localparam logic [LruAgeWidth-1:0] AgeMax = '1;

  typedef logic [EntryW-1:0] entry_idx_t;
  typedef logic [BeatW-1:0] beat_t;

  function automatic idx_mem_entry_t age_one(idx_mem_entry_t mem);
    idx_mem_entry_t aged;
    aged = mem;
    if (mem.valid && (mem.age != AgeMax)) begin
      aged.age = mem.age + 1'b1;
    end
    return aged;
  endfunction

  // ==========================================================================
  // Bucket buffer
  // ==========================================================================

  logic                     buf_re;
  logic      [BufAddrW-1:0] buf_raddr;
  axi_data_t                buf_rdata;

  dpf_ram_1r1w #(
    .Depth(NumEntries * Beats),
    .Width(AxiDataWidth)
  ) u_bucket_buffer (
    .clk_i  (clk_i),
    .re_i   (buf_re),
    .raddr_i(buf_raddr),
    .rdata_o(buf_rdata),
    .we_i   (buf_we_i),
    .waddr_i(buf_waddr_i),
    .wdata_i(buf_wdata_i)
  );

  // ==========================================================================
  // Write-back stager
  // ==========================================================================

  logic                         stg_active_q;
  entry_idx_t                   stg_entry_q;
  ifl_op_e                      stg_op_q;
  idx_entry_t                   stg_payload_q;
  beat_t                        stg_target_q;
  logic       [      Beats-1:0] stg_clear_q;
  logic       [        BeatW:0] stg_next_q;
  logic                         stg_sent_q;
  mif_req_t                     stg_req_q;
  logic                         stg_start;
  logic                         stg_read;
  logic                         stg_accept;
  logic                         stg_done;
  logic                         pipe_valid_q;
  beat_t                        pipe_beat_q;
  mif_wdata_t                   pipe_data;
  logic       [StageCountW-1:0] stage_count;
  logic                         stage_in_ready_unused;

  assign stg_start = !stg_active_q && wr_pending_i;
  assign stg_read   = stg_active_q && !stg_next_q[BeatW]
                   && (32'(stage_count) + 32'(pipe_valid_q) < StageDepth);
  assign stg_accept = stg_active_q && !stg_sent_q && wr_req_valid_o && wr_req_ready_i;
  assign stg_done = stg_active_q && stg_next_q[BeatW] && (stg_sent_q || stg_accept);

  // Request raised once two beats are staged, so W never waits on the buffer
  assign wr_req_valid_o = stg_active_q && !stg_sent_q && (stg_next_q >= (BeatW + 1)'(2));
  assign wr_req_o = stg_req_q;
  assign wr_start_o = stg_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_active_q <= 1'b0;
      stg_next_q   <= '0;
      stg_sent_q   <= 1'b0;
      pipe_valid_q <= 1'b0;
      pipe_beat_q  <= '0;
    end else begin
      if (stg_start) begin
        stg_active_q <= 1'b1;
        stg_next_q   <= '0;
        stg_sent_q   <= 1'b0;
      end else begin
        if (stg_read) begin
          stg_next_q <= stg_next_q + 1'b1;
        end
        if (stg_accept) begin
          stg_sent_q <= 1'b1;
        end
        if (stg_done) begin
          stg_active_q <= 1'b0;
        end
      end
      pipe_valid_q <= stg_read;
      if (stg_read) begin
        pipe_beat_q <= beat_t'(stg_next_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stg_start) begin
      stg_entry_q   <= wr_pick_i;
      stg_op_q      <= wr_op_i;
      stg_req_q     <= wr_req_i;
      stg_payload_q <= wr_payload_i;
      stg_target_q  <= wr_target_i;
      stg_clear_q   <= wr_clear_i;
    end
  end

  // Merge of one beat
  idx_mem_entry_t merge_mem;
  logic           merge_dirty_unused;

  assign merge_dirty_unused = stg_payload_q.dirty;

  always_comb begin
    merge_mem            = '0;
    merge_mem.valid      = stg_payload_q.valid;
    merge_mem.addr       = stg_payload_q.addr;
    merge_mem.asid       = stg_payload_q.asid;
    merge_mem.vmid       = stg_payload_q.vmid;
    merge_mem.ptr        = stg_payload_q.ptr;
    merge_mem.succ_count = stg_payload_q.succ_count;
    merge_mem.succ0      = stg_payload_q.succ0;
    merge_mem.succ1      = stg_payload_q.succ1;
  end

  always_comb begin
    pipe_data.last = (pipe_beat_q == beat_t'(Beats - 1));
    unique case (stg_op_q)
      IflOpZero: pipe_data.data = '0;
      IflOpScan: pipe_data.data = stg_clear_q[pipe_beat_q] ? '0 : buf_rdata;
      default: begin
        if (pipe_beat_q == stg_target_q) begin
          pipe_data.data = AxiDataWidth'(merge_mem);
        end else begin
          pipe_data.data = AxiDataWidth'(age_one(idx_mem_entry_t'(buf_rdata)));
        end
      end
    endcase
  end

  dpf_fifo #(
    .T    (mif_wdata_t),
    .Depth(StageDepth)
  ) u_stage (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (pipe_valid_q),
    .in_ready_o (stage_in_ready_unused),
    .in_data_i  (pipe_data),
    .out_valid_o(wdata_valid_o),
    .out_ready_i(wdata_ready_i),
    .out_data_o (wdata_o),
    .count_o    (stage_count)
  );

  // ==========================================================================
  // Install
  // ==========================================================================

  logic                                        inst_read;
  logic                                        inst_pipe_q;
  logic                                        inst_pipe_kill_q;
  core_id_t                                    inst_pipe_core_q;
  logic                                        inst_valid_q;
  core_id_t                                    inst_core_q;
  idx_entry_t                                  inst_entry_q;
  idx_mem_entry_t                              inst_mem;
  logic           [$bits(idx_mem_entry_t)-1:0] inst_mem_unused;
  idx_entry_t                                  inst_entry;
  logic                                        inst_flushed;
  logic                                        unused_maint;

  assign unused_maint    = ^{maint_i.drain, maint_i.ring_reset};

  // The buffer read port goes to the write-back stager first
  assign inst_read       = inst_pending_i && !stg_read && !inst_pipe_q && !inst_valid_q;
  assign inst_mem        = idx_mem_entry_t'(buf_rdata);
  assign inst_mem_unused = inst_mem;
  assign inst_read_o     = inst_read;

  // Installed clean
  always_comb begin
    inst_entry            = '0;
    inst_entry.valid      = 1'b1;
    inst_entry.addr       = inst_mem.addr;
    inst_entry.asid       = inst_mem.asid;
    inst_entry.vmid       = inst_mem.vmid;
    inst_entry.ptr        = inst_mem.ptr;
    inst_entry.succ_count = inst_mem.succ_count;
    inst_entry.succ0      = inst_mem.succ0;
    inst_entry.succ1      = inst_mem.succ1;
  end

  assign inst_flushed = (maint_i.flush || maint_i.flush_start)
                     && (maint_i.flush_use_asid || maint_i.flush_use_vmid)
                     && (!maint_i.flush_use_asid || (inst_entry.asid == maint_i.flush_asid))
                     && (!maint_i.flush_use_vmid || (inst_entry.vmid == maint_i.flush_vmid));

  assign buf_re = stg_read || inst_read;
  assign buf_raddr = stg_read ? {stg_entry_q, beat_t'(stg_next_q)} : {inst_pick_i, inst_target_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inst_pipe_q      <= 1'b0;
      inst_pipe_kill_q <= 1'b0;
      inst_pipe_core_q <= '0;
      inst_valid_q     <= 1'b0;
    end else begin
      inst_pipe_q <= inst_read;
      if (inst_read) begin
        inst_pipe_kill_q <= inst_kill_i || maint_i.inv_all;
        inst_pipe_core_q <= inst_core_i;
      end
      if (inst_pipe_q && !inst_pipe_kill_q && !maint_i.inv_all && !inst_flushed) begin
        inst_valid_q <= 1'b1;
      end else if (install_ready_i) begin
        inst_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (inst_pipe_q) begin
      inst_core_q  <= inst_pipe_core_q;
      inst_entry_q <= inst_entry;
    end
  end

  assign install_o = '{valid: inst_valid_q, core: inst_core_q, entry: inst_entry_q};

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  a_wr_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(wr_req_o))
  else $error("dpf_ifl_wb: write request changed before ready");
  a_install_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    install_o.valid && !install_ready_i |=> install_o.valid && $stable(install_o))
  else $error("dpf_ifl_wb: install changed before ready");
  a_stage_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pipe_valid_q |-> 32'(stage_count) < StageDepth)
  else $error("dpf_ifl_wb: staging buffer overflow");
  a_buffer_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(stg_read && inst_read))
  else $error("dpf_ifl_wb: two reads of the bucket buffer in one cycle");
`endif

  // verilog_format: on
endmodule
