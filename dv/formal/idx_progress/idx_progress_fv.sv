// ============================================================================
// idx_progress_fv.sv : Index array waiting access bound harness
// ============================================================================

module idx_progress_fv
  import dpf_pkg::*;
#(
  parameter int unsigned Bound = IndexHoldCycles + 1
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic                       flush_active_i,
  input logic                       flush_use_asid_i,
  input logic                       flush_use_vmid_i,
  input asid_t                      flush_asid_i,
  input vmid_t                      flush_vmid_i,
  input logic                       trig_lane_i,
  input logic                       trig_row_i,
  input line_addr_t                 trig_addr_i,
  input vmid_t                      trig_vmid_i,
  input logic       [TrigLanes-1:0] lane_admit_i,
  input logic                       install_valid_i,
  input logic                       install_kill_i,
  input core_id_t                   install_core_i,
  input logic                       install_row_i,
  input idx_entry_t                 install_entry_i,
  input logic                       upd_valid_i,
  input logic                       upd_pair_i,
  input upd_cand_t                  upd_first_i,
  input upd_cand_t                  upd_second_i,
  input logic                       upd_row_i,
  input logic                       walk_start_i,
  input logic                       walk_inv_i
);

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // 128 entries give two rows per array
  function automatic dpf_cfg_t harness_cfg();
    dpf_cfg_t cfg = SmallCfg;
    cfg.IndexEntries = 128;
    return cfg;
  endfunction

  localparam dpf_cfg_t Cfg = harness_cfg();

  localparam int unsigned CountWidth = $clog2(Bound + 1);

  // ==========================================================================
  // Array under test
  // ==========================================================================

  // A trigger is presented in every cycle the array is not held, and the
  // victim buffer is drained in every cycle.
  logic          trig_hold;
  logic          trig_hit;
  idx_entry_t    trig_entry;
  logic          install_take;
  stream_start_t start;
  logic          upd_take;
  logic          walk_busy;
  logic          victim_valid;
  idx_entry_t    victim;

  dpf_idx_array #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .flush_active_i  (flush_active_i),
    .flush_use_asid_i(flush_use_asid_i),
    .flush_use_vmid_i(flush_use_vmid_i),
    .flush_asid_i    (flush_asid_i),
    .flush_vmid_i    (flush_vmid_i),
    .trig_valid_i    (!trig_hold),
    .trig_lane_i     (trig_lane_i),
    .trig_row_i      (trig_row_i),
    .trig_addr_i     (trig_addr_i),
    .trig_vmid_i     (trig_vmid_i),
    .lane_admit_i    (lane_admit_i),
    .trig_hold_o     (trig_hold),
    .trig_hit_o      (trig_hit),
    .trig_entry_o    (trig_entry),
    .install_valid_i (install_valid_i),
    .install_kill_i  (install_kill_i),
    .install_core_i  (install_core_i),
    .install_row_i   (install_row_i),
    .install_entry_i (install_entry_i),
    .install_take_o  (install_take),
    .start_o         (start),
    .upd_valid_i     (upd_valid_i),
    .upd_pair_i      (upd_pair_i),
    .upd_first_i     (upd_first_i),
    .upd_second_i    (upd_second_i),
    .upd_row_i       (upd_row_i),
    .upd_take_o      (upd_take),
    .walk_start_i    (walk_start_i),
    .walk_inv_i      (walk_inv_i),
    .walk_busy_o     (walk_busy),
    .victim_valid_o  (victim_valid),
    .victim_o        (victim),
    .victim_pop_i    (victim_valid)
  );

  // ==========================================================================
  // Waiting counter
  // ==========================================================================

  // Cycles in a row in which an access waited and none was served
  logic                  waiting;
  logic                  served;
  logic [CountWidth-1:0] wait_count_q;

  assign waiting = u_dut.pend_valid_q[0] || install_valid_i || upd_valid_i || u_dut.walk_active_q;
  assign served  = u_dut.use_write || install_take || upd_take || u_dut.use_walk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_count_q <= '0;
    end else if (waiting && !served) begin
      wait_count_q <= wait_count_q + 1'b1;
    end else begin
      wait_count_q <= '0;
    end
  end

`ifdef FORMAL
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Requests stay until taken, and a walk starts only on an idle array
  always_comb begin
    assume (rst_ni == started_q);
    if (walk_start_i) begin
      assume (!walk_busy);
    end
  end

  always_ff @(posedge clk_i) begin
    if (started_q && rst_ni) begin
      if ($past(install_valid_i && !install_take)) begin
        assume (install_valid_i);
      end
      if ($past(upd_valid_i && !upd_take)) begin
        assume (upd_valid_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_waiting_served : assert (32'(wait_count_q) < Bound);
    end
  end
`else
  a_waiting_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_count_q) < Bound)
  else $error("idx_progress_fv: waiting access not served within %0d cycles", Bound);
`endif

endmodule
