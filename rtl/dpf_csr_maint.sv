// ============================================================================
// dpf_csr_maint.sv : Maintenance commands, error log and interrupt
// ============================================================================

module dpf_csr_maint
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg       = DefaultCfg,
  localparam int unsigned NumCores  = Cfg.NumCores,
  localparam int unsigned IrqCauses = 2
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       cmd_write_i,
  input  maint_op_e                  cmd_op_i,
  input  core_id_t                   cmd_core_i,
  input  logic       [         31:0] arg_i,
  input  logic                       status_write_i,
  input  logic       [         31:0] status_w1c_i,
  input  logic                       err_status_write_i,
  input  logic       [         31:0] err_status_w1c_i,
  input  logic                       irq_status_write_i,
  input  logic       [IrqCauses-1:0] irq_status_w1c_i,
  input  logic       [IrqCauses-1:0] irq_enable_i,
  input  logic       [ NumCores-1:0] rec_enable_set_i,
  input  logic                       idx_walk_done_i,
  input  logic                       ifl_walk_done_i,
  input  logic                       ifl_walk_failed_i,
  input  logic       [ NumCores-1:0] drain_done_i,
  input  logic       [ NumCores-1:0] hist_busy_i,
  input  mif_err_t                   err_i,
  output maint_t                     maint_o,
  output logic                       busy_o,
  output logic                       done_o,
  output logic                       rejected_o,
  output logic                       init_done_o,
  output logic                       walk_failed_o,
  output logic       [ NumCores-1:0] drain_o,
  output logic       [ NumCores-1:0] drained_o,
  output logic                       inv_all_running_o,
  output logic                       err_valid_o,
  output logic                       err_overflow_o,
  output err_kind_e                  err_kind_o,
  output err_src_e                   err_src_o,
  output core_id_t                   err_core_o,
  output phys_addr_t                 err_addr_o,
  output logic       [IrqCauses-1:0] irq_status_o,
  output logic                       irq_o
);

  localparam int unsigned CoreSelWidth = (NumCores > 1) ? $clog2(NumCores) : 1;

  // Interrupt causes
  localparam int unsigned IrqError = 0;
  localparam int unsigned IrqMaintDone = 1;

  // MAINT_STATUS and ERR_STATUS bits
  localparam int unsigned StatusDone = 1;
  localparam int unsigned StatusRejected = 2;
  localparam int unsigned ErrValidBit = 0;
  localparam int unsigned ErrOverflowBit = 1;

  typedef enum logic [1:0] {
    MaintIdle,
    MaintInvAllRun,
    MaintFlushRun,
    MaintDrainRun
  } maint_state_e;

  // ==========================================================================
  // Command state
  // ==========================================================================

  maint_state_e                    state_q;
  logic                            done_q;
  logic                            rejected_q;
  logic                            init_done_q;
  logic                            walk_failed_q;
  logic                            idx_seen_q;
  logic                            ifl_seen_q;
  logic                            ifl_failed_q;
  logic         [CoreSelWidth-1:0] drain_core_q;
  logic                            inv_all_q;
  logic                            flush_start_q;
  logic                            flush_use_asid_q;
  logic                            flush_use_vmid_q;
  asid_t                           flush_asid_q;
  vmid_t                           flush_vmid_q;
  logic         [    NumCores-1:0] drain_q;
  logic         [    NumCores-1:0] drained_q;

  logic                            cmd_valid;
  logic                            cmd_start;
  logic                            cmd_reject;
  logic                            busy;
  logic                            idx_seen;
  logic                            ifl_seen;
  logic                            ifl_failed;
  logic                            finish;
  logic         [    NumCores-1:0] drain_release;

  assign busy = (state_q != MaintIdle);

  always_comb begin
    unique case (cmd_op_i)
      MaintInvAll, MaintFlushAsid, MaintFlushVmid, MaintFlushBoth: cmd_valid = 1'b1;
      MaintDrain: cmd_valid = 32'(cmd_core_i) < NumCores;
      default: cmd_valid = 1'b0;
    endcase
  end

  assign cmd_start  = cmd_write_i && cmd_valid && !busy;
  assign cmd_reject = cmd_write_i && !cmd_start;

  // Walk-done pulses count from the cycle after the start, in either order
  assign idx_seen   = idx_seen_q || idx_walk_done_i;
  assign ifl_seen   = ifl_seen_q || ifl_walk_done_i;
  assign ifl_failed = ifl_failed_q || (ifl_walk_done_i && ifl_walk_failed_i);

  always_comb begin
    unique case (state_q)
      MaintInvAllRun, MaintFlushRun: finish = idx_seen && ifl_seen;
      MaintDrainRun: finish = drain_done_i[drain_core_q] && !hist_busy_i[drain_core_q];
      default: finish = 1'b0;
    endcase
  end

  // Drain release needs a completed drain, so a running drain never loses its level
  assign drain_release = rec_enable_set_i & drained_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q          <= MaintIdle;
      done_q           <= 1'b0;
      rejected_q       <= 1'b0;
      init_done_q      <= 1'b0;
      walk_failed_q    <= 1'b0;
      idx_seen_q       <= 1'b0;
      ifl_seen_q       <= 1'b0;
      ifl_failed_q     <= 1'b0;
      drain_core_q     <= '0;
      inv_all_q        <= 1'b0;
      flush_start_q    <= 1'b0;
      flush_use_asid_q <= 1'b0;
      flush_use_vmid_q <= 1'b0;
      flush_asid_q     <= '0;
      flush_vmid_q     <= '0;
      drain_q          <= '0;
      drained_q        <= '0;
    end else begin
      inv_all_q     <= 1'b0;
      flush_start_q <= 1'b0;

      // Command start
      if (cmd_start) begin
        idx_seen_q    <= 1'b0;
        ifl_seen_q    <= 1'b0;
        ifl_failed_q  <= 1'b0;
        walk_failed_q <= 1'b0;
        unique case (cmd_op_i)
          MaintInvAll: begin
            state_q   <= MaintInvAllRun;
            inv_all_q <= 1'b1;
          end
          MaintDrain: begin
            state_q                               <= MaintDrainRun;
            drain_core_q                          <= cmd_core_i[CoreSelWidth-1:0];
            drain_q[cmd_core_i[CoreSelWidth-1:0]] <= 1'b1;
          end
          default: begin
            state_q          <= MaintFlushRun;
            flush_start_q    <= 1'b1;
            flush_use_asid_q <= cmd_op_i == MaintFlushAsid || cmd_op_i == MaintFlushBoth;
            flush_use_vmid_q <= cmd_op_i == MaintFlushVmid || cmd_op_i == MaintFlushBoth;
            flush_asid_q     <= arg_i[15:0];
            flush_vmid_q     <= arg_i[31:16];
          end
        endcase
      end else if (busy) begin
        idx_seen_q   <= idx_seen;
        ifl_seen_q   <= ifl_seen;
        ifl_failed_q <= ifl_failed;
        if (finish) begin
          state_q <= MaintIdle;
          if (state_q == MaintInvAllRun) begin
            init_done_q <= 1'b1;
          end
          if (state_q == MaintDrainRun) begin
            drained_q[drain_core_q] <= 1'b1;
          end
          if (state_q != MaintDrainRun) begin
            walk_failed_q <= ifl_failed;
          end
        end
      end

      // Drain release
      for (int c = 0; c < NumCores; c++) begin
        if (drain_release[c]) begin
          drain_q[c]   <= 1'b0;
          drained_q[c] <= 1'b0;
        end
      end

      // Status, set wins over clear
      if (busy && finish) begin
        done_q <= 1'b1;
      end else if (status_write_i && status_w1c_i[StatusDone]) begin
        done_q <= 1'b0;
      end
      if (cmd_reject) begin
        rejected_q <= 1'b1;
      end else if (status_write_i && status_w1c_i[StatusRejected]) begin
        rejected_q <= 1'b0;
      end
    end
  end

  always_comb begin
    maint_o                          = '0;
    maint_o.inv_all                  = inv_all_q;
    maint_o.flush_start              = flush_start_q;
    maint_o.flush                    = state_q == MaintFlushRun;
    maint_o.flush_use_asid           = flush_use_asid_q;
    maint_o.flush_use_vmid           = flush_use_vmid_q;
    maint_o.flush_asid               = flush_asid_q;
    maint_o.flush_vmid               = flush_vmid_q;
    maint_o.drain[NumCores-1:0]      = drain_q;
    maint_o.ring_reset[NumCores-1:0] = '0;
  end

  assign busy_o            = busy;
  assign done_o            = done_q;
  assign rejected_o        = rejected_q;
  assign init_done_o       = init_done_q;
  assign walk_failed_o     = walk_failed_q;
  assign drain_o           = drain_q;
  assign drained_o         = drained_q;
  assign inv_all_running_o = (state_q == MaintInvAllRun);

  // ==========================================================================
  // Error log and interrupt
  // ==========================================================================

  logic                       err_valid_q;
  logic                       err_overflow_q;
  err_kind_e                  err_kind_q;
  err_src_e                   err_src_q;
  core_id_t                   err_core_q;
  phys_addr_t                 err_addr_q;
  logic       [IrqCauses-1:0] irq_status_q;
  logic                       irq_q;
  logic                       err_valid_kept;

  // A clear in the same cycle as a new error takes effect first, so that error is logged
  assign err_valid_kept = err_valid_q && !(err_status_write_i && err_status_w1c_i[ErrValidBit]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q    <= 1'b0;
      err_overflow_q <= 1'b0;
      err_kind_q     <= ErrHistReadSlv;
      err_src_q      <= ErrSrcHistory;
      err_core_q     <= '0;
      err_addr_q     <= '0;
      irq_status_q   <= '0;
      irq_q          <= 1'b0;
    end else begin
      err_valid_q <= err_valid_kept;
      if (err_status_write_i && err_status_w1c_i[ErrOverflowBit]) begin
        err_overflow_q <= 1'b0;
      end
      if (err_i.valid) begin
        if (err_valid_kept) begin
          err_overflow_q <= 1'b1;
        end else begin
          err_valid_q <= 1'b1;
          err_kind_q  <= err_i.kind;
          err_src_q   <= err_i.src;
          err_core_q  <= err_i.core;
          err_addr_q  <= err_i.addr;
        end
      end

      for (int i = 0; i < IrqCauses; i++) begin
        if (irq_status_write_i && irq_status_w1c_i[i]) begin
          irq_status_q[i] <= 1'b0;
        end
      end
      if (err_i.valid) begin
        irq_status_q[IrqError] <= 1'b1;
      end
      if (busy && finish) begin
        irq_status_q[IrqMaintDone] <= 1'b1;
      end

      irq_q <= |(irq_status_q & irq_enable_i);
    end
  end

  assign err_valid_o    = err_valid_q;
  assign err_overflow_o = err_overflow_q;
  assign err_kind_o     = err_kind_q;
  assign err_src_o      = err_src_q;
  assign err_core_o     = err_core_q;
  assign err_addr_o     = err_addr_q;
  assign irq_status_o   = irq_status_q;
  assign irq_o          = irq_q;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  a_inv_all_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_all_q |=> !inv_all_q)
  else $error("dpf_csr_maint: invalidate-all pulse longer than one cycle");

  a_flush_start_in_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_start_q |-> state_q == MaintFlushRun)
  else $error("dpf_csr_maint: flush start outside a flush");

  a_drain_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == MaintDrainRun |-> drain_q[drain_core_q])
  else $error("dpf_csr_maint: running drain without its level");

  a_drained_has_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (drained_q & ~drain_q) == '0)
  else $error("dpf_csr_maint: drained core without drain level");

  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    irq_o == $past(|(irq_status_q & irq_enable_i)))
  else $error("dpf_csr_maint: interrupt does not follow status and enable");
`endif

  // verilog_format: on
endmodule
