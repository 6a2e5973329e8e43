// ============================================================================
// dpf_idx_array.sv : One index array with its access pipeline
// ============================================================================

module dpf_idx_array
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg         = DefaultCfg,
  parameter  int unsigned VictimDepth = 4,
  parameter  int unsigned HoldCycles  = IndexHoldCycles,
  localparam int unsigned Rows        = index_rows(Cfg),
  localparam int unsigned RowWidth    = (Rows > 1) ? $clog2(Rows) : 1
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          flush_active_i,
  input  logic                          flush_use_asid_i,
  input  logic                          flush_use_vmid_i,
  input  asid_t                         flush_asid_i,
  input  vmid_t                         flush_vmid_i,
  input  logic                          trig_valid_i,
  input  logic                          trig_lane_i,
  input  logic          [ RowWidth-1:0] trig_row_i,
  input  line_addr_t                    trig_addr_i,
  input  vmid_t                         trig_vmid_i,
  input  logic          [TrigLanes-1:0] lane_admit_i,
  output logic                          trig_hold_o,
  output logic                          trig_hit_o,
  output idx_entry_t                    trig_entry_o,
  input  logic                          install_valid_i,
  input  logic                          install_kill_i,
  input  core_id_t                      install_core_i,
  input  logic          [ RowWidth-1:0] install_row_i,
  input  idx_entry_t                    install_entry_i,
  output logic                          install_take_o,
  output stream_start_t                 start_o,
  input  logic                          upd_valid_i,
  input  logic                          upd_pair_i,
  input  upd_cand_t                     upd_first_i,
  input  upd_cand_t                     upd_second_i,
  input  logic          [ RowWidth-1:0] upd_row_i,
  output logic                          upd_take_o,
  input  logic                          walk_start_i,
  input  logic                          walk_inv_i,
  output logic                          walk_busy_o,
  output logic                          victim_valid_o,
  output idx_entry_t                    victim_o,
  input  logic                          victim_pop_i
);

  // ==========================================================================
  // Types
  // ==========================================================================

  localparam int unsigned EntryWidth = $bits(idx_entry_t);
  localparam int unsigned DataWidth = IndexWays * EntryWidth;
  localparam int unsigned PendDepth = 2;
  localparam int unsigned VictCntWidth = $clog2(VictimDepth + 1);
  localparam int unsigned VictPtrWidth = $clog2(VictimDepth);
  localparam int unsigned HoldCntWidth = $clog2(HoldCycles + 1);

  typedef logic [RowWidth-1:0] row_t;
  typedef idx_entry_t [IndexWays-1:0] row_data_t;
  typedef logic [IndexWays-1:0][LruAgeWidth-1:0] ages_t;
  typedef logic [VictCntWidth-1:0] vict_cnt_t;

  typedef enum logic [2:0] {
    OpNone    = 3'd0,
    OpTrig    = 3'd1,
    OpInstall = 3'd2,
    OpUpdate  = 3'd3,
    OpWalk    = 3'd4
  } op_kind_e;

  // Operation in the compute stage
  typedef struct packed {
    op_kind_e   kind;
    logic       lane;
    row_t       row;
    line_addr_t addr;
    vmid_t      vmid;
    core_id_t   core;
    idx_entry_t entry;
    logic       kill;
    logic       pair;
    idx_entry_t first;
    idx_entry_t second;
    logic       inv;
  } op_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic idx_entry_t update_entry(line_addr_t addr, asid_t asid, vmid_t vmid,
                                              hist_ptr_t ptr, logic [SuccCountWidth-1:0] succ_count,
                                              line_addr_t succ0, line_addr_t succ1);
    idx_entry_t entry;
    entry.valid      = 1'b1;
    entry.dirty      = 1'b1;
    entry.addr       = addr;
    entry.asid       = asid;
    entry.vmid       = vmid;
    entry.ptr        = ptr;
    entry.succ_count = succ_count;
    entry.succ0      = succ0;
    entry.succ1      = succ1;
    return entry;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  op_kind_e                      op_kind_q;
  op_t                           op_data_q;
  op_t                           op_q;
  logic       [        Rows-1:0] init_q;
  logic       [   PendDepth-1:0] pend_valid_q;
  row_t       [   PendDepth-1:0] pend_row_q;
  logic                          walk_active_q;
  logic                          walk_inv_q;
  row_t                          walk_row_q;
  idx_entry_t [ VictimDepth-1:0] vict_q;
  vict_cnt_t                     vict_count_q;
  logic       [VictPtrWidth-1:0] vict_rd_q;
  logic       [VictPtrWidth-1:0] vict_wr_q;

  // ==========================================================================
  // Slot arbitration
  // ==========================================================================

  logic                          use_trig;
  logic                          use_write;
  logic                          use_walk;
  logic                          use_install;
  logic                          use_update;
  logic                          want_update;
  logic                          walk_turn_q;
  logic                          slot_free;
  logic                          victim_room;
  vict_cnt_t                     victim_need;
  op_t                           op_d;
  logic                          ram_req;
  logic                          ram_we;
  row_t                          ram_addr;
  logic       [   DataWidth-1:0] ram_wdata;
  row_data_t                     pend_data;
  logic       [   DataWidth-1:0] ram_rdata;

  // A placement in the compute stage may still add victims
  always_comb begin
    victim_need = '0;
    if (op_q.kind == OpUpdate) begin
      victim_need = op_q.pair ? vict_cnt_t'(2) : vict_cnt_t'(1);
    end else if (op_q.kind == OpInstall) begin
      victim_need = vict_cnt_t'(1);
    end
  end

  assign victim_room = (32'(vict_count_q) + 32'(victim_need) + 2) <= VictimDepth;

  // Triggers first, then the pending write, installs, then the walker and
  // updates in turn, so a walk neither stalls the update queues nor starves
  assign use_trig = trig_valid_i;
  assign use_write = !use_trig && pend_valid_q[0];
  assign slot_free = !use_trig && !pend_valid_q[0];
  assign use_install = slot_free && install_valid_i && victim_room;
  assign want_update = !install_valid_i && upd_valid_i && victim_room;
  assign use_walk = slot_free && !use_install && walk_active_q && (!want_update || walk_turn_q);
  assign use_update = slot_free && want_update && (!walk_active_q || !walk_turn_q);

  assign install_take_o = use_install;
  assign upd_take_o = use_update;

  // Waiting accesses bound. After HoldCycles cycles in a row in which a
  // trigger took the array while another access waited, the array refuses
  // triggers for one cycle, so a steady trigger stream cannot starve writes,
  // installs, updates or the walker.
  logic                    access_waiting;
  logic [HoldCntWidth-1:0] starve_q;
  logic                    hold_q;

  assign access_waiting = pend_valid_q[0] || install_valid_i || upd_valid_i || walk_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starve_q <= '0;
      hold_q   <= 1'b0;
    end else begin
      hold_q <= 1'b0;
      if (use_trig && access_waiting) begin
        starve_q <= starve_q + 1'b1;
        if (32'(starve_q) == HoldCycles - 1) begin
          starve_q <= '0;
          hold_q   <= 1'b1;
        end
      end else begin
        starve_q <= '0;
      end
    end
  end

  assign trig_hold_o = hold_q;

  assign ram_req     = use_trig || use_write || use_walk || use_install || use_update;
  assign ram_we      = use_write;
  assign ram_wdata   = pend_data;

  always_comb begin
    ram_addr = pend_row_q[0];
    if (use_trig) begin
      ram_addr = trig_row_i;
    end else if (use_install) begin
      ram_addr = install_row_i;
    end else if (use_walk) begin
      ram_addr = walk_row_q;
    end else if (use_update) begin
      ram_addr = upd_row_i;
    end
  end

  always_comb begin
    op_d.kind = OpNone;
    op_d.lane = trig_lane_i;
    op_d.addr = trig_addr_i;
    op_d.vmid = trig_vmid_i;
    op_d.core = install_core_i;
    op_d.entry = install_entry_i;
    op_d.kill = install_kill_i;
    op_d.pair = upd_pair_i;
    op_d.first = update_entry(
      upd_first_i.addr,
      upd_first_i.asid,
      upd_first_i.vmid,
      upd_first_i.ptr,
      upd_first_i.succ_count,
      upd_first_i.succ0,
      upd_first_i.succ1
    );
    op_d.second = update_entry(
      upd_second_i.addr,
      upd_second_i.asid,
      upd_second_i.vmid,
      upd_second_i.ptr,
      upd_second_i.succ_count,
      upd_second_i.succ0,
      upd_second_i.succ1
    );

    // One address from two cores: the higher core is applied last
    if (upd_pair_i && upd_first_i.addr == upd_second_i.addr &&
        upd_first_i.vmid == upd_second_i.vmid && upd_second_i.core < upd_first_i.core) begin
      op_d.first = op_d.second;
      op_d.second = update_entry(
        upd_first_i.addr,
        upd_first_i.asid,
        upd_first_i.vmid,
        upd_first_i.ptr,
        upd_first_i.succ_count,
        upd_first_i.succ0,
        upd_first_i.succ1
      );
    end
    op_d.inv = walk_inv_q;
    op_d.row = ram_addr;
    if (use_trig) begin
      op_d.kind = OpTrig;
    end else if (use_install) begin
      op_d.kind = OpInstall;
    end else if (use_walk) begin
      op_d.kind = OpWalk;
    end else if (use_update) begin
      op_d.kind = OpUpdate;
    end
  end

  // ==========================================================================
  // Array
  // ==========================================================================

  dpf_ram_1rw #(
    .Depth(Rows),
    .Width(DataWidth)
  ) u_ram (
    .clk_i  (clk_i),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata),
    .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // Compute stage
  // ==========================================================================

  row_data_t                  row_data;
  ages_t                      row_ages;
  row_data_t                  next_data;
  ages_t                      next_ages;
  logic                       write_row;
  logic                       write_ages;
  logic       [          1:0] victim_push;
  idx_entry_t [          1:0] victim_entry;

  // Newest pending write of the row replaces the array data
  logic       [PendDepth-1:0] pend_hit;
  logic       [PendDepth-1:0] pend_use;
  logic       [     Rows-1:0] row_one;
  logic                       row_init;
  logic                       ram_use;

  // The row is decoded once, and the ages and init flops are read and
  // written through the decode, so no row-indexed shifter is built.
  always_comb begin
    for (int unsigned r = 0; r < Rows; r++) begin
      row_one[r] = (op_q.row == row_t'(r));
    end
  end

  always_comb begin
    row_init = ((row_one & init_q) != '0);
    for (int unsigned p = 0; p < PendDepth; p++) begin
      pend_hit[p] = pend_valid_q[p] && (pend_row_q[p] == op_q.row);
    end
    for (int unsigned p = 0; p < PendDepth; p++) begin
      pend_use[p] = row_init && pend_hit[p] && ((pend_hit >> (p + 1)) == '0);
    end
    ram_use = row_init && (pend_hit == '0);
  end

  // Valid bits of the update candidates are implied by the queue
  logic unused_fields;
  assign unused_fields = ^{upd_first_i.valid, upd_second_i.valid};

  dpf_idx_place u_place (
    .flush_active_i  (flush_active_i),
    .flush_use_asid_i(flush_use_asid_i),
    .flush_use_vmid_i(flush_use_vmid_i),
    .flush_asid_i    (flush_asid_i),
    .flush_vmid_i    (flush_vmid_i),
    .row_data_i      (row_data),
    .row_ages_i      (row_ages),
    .op_trig_i       (op_q.kind == OpTrig),
    .op_install_i    (op_q.kind == OpInstall),
    .op_update_i     (op_q.kind == OpUpdate),
    .op_walk_i       (op_q.kind == OpWalk),
    .trig_lane_i     (op_q.lane),
    .lane_admit_i    (lane_admit_i),
    .trig_addr_i     (op_q.addr),
    .trig_vmid_i     (op_q.vmid),
    .install_core_i  (op_q.core),
    .install_entry_i (op_q.entry),
    .install_kill_i  (op_q.kill),
    .pair_i          (op_q.pair),
    .first_i         (op_q.first),
    .second_i        (op_q.second),
    .walk_inv_i      (op_q.inv),
    .trig_hit_o      (trig_hit_o),
    .trig_entry_o    (trig_entry_o),
    .next_data_o     (next_data),
    .next_ages_o     (next_ages),
    .write_row_o     (write_row),
    .write_ages_o    (write_ages),
    .victim_push_o   (victim_push),
    .victim_entry_o  (victim_entry),
    .start_o         (start_o)
  );

  // ==========================================================================
  // Pipeline state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_kind_q <= OpNone;
    end else begin
      op_kind_q <= op_d.kind;
    end
  end

  always_ff @(posedge clk_i) begin
    op_data_q <= op_d;
  end

  always_comb begin
    op_q      = op_data_q;
    op_q.kind = op_kind_q;
  end

  // Row initialization
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_q <= '0;
    end else begin
      for (int unsigned r = 0; r < Rows; r++) begin
        if (write_row && row_one[r]) begin
          init_q[r] <= 1'b1;
        end
      end
    end
  end

  // Pending writes, oldest in entry 0
  logic [PendDepth-1:0] pend_valid_shift;
  logic                 pend_push_slot;

  always_comb begin
    pend_valid_shift = use_write ? (pend_valid_q >> 1) : pend_valid_q;
    pend_push_slot   = pend_valid_shift[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
    end else begin
      pend_valid_q <= pend_valid_shift;
      if (write_row) begin
        pend_valid_q[pend_push_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (use_write) begin
      pend_row_q[0] <= pend_row_q[1];
    end
    if (write_row) begin
      pend_row_q[pend_push_slot] <= op_q.row;
    end
  end

  // Pending rows, ages and the row as read are mapped apart, with their
  // selects as plain inputs
  logic [PendDepth-1:0] pend_load;

  always_comb begin
    for (int unsigned p = 0; p < PendDepth; p++) begin
      pend_load[p] = write_row && (pend_push_slot == 1'(p));
    end
  end

  dpf_idx_array_data #(
    .Cfg      (Cfg),
    .PendDepth(PendDepth)
  ) u_data (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .row_one_i   (row_one),
    .ages_write_i(write_ages),
    .next_ages_i (next_ages),
    .row_ages_o  (row_ages),
    .next_data_i (next_data),
    .pend_load_i (pend_load),
    .pend_shift_i(use_write),
    .pend_data_o (pend_data),
    .ram_data_i  (row_data_t'(ram_rdata)),
    .ram_use_i   (ram_use),
    .pend_use_i  (pend_use),
    .row_data_o  (row_data)
  );

  // ==========================================================================
  // Walker
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_turn_q <= 1'b1;
    end else if (use_walk) begin
      walk_turn_q <= 1'b0;
    end else if (use_update) begin
      walk_turn_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_inv_q    <= 1'b0;
      walk_row_q    <= '0;
    end else if (walk_start_i) begin
      walk_active_q <= 1'b1;
      walk_inv_q    <= walk_inv_i;
      walk_row_q    <= '0;
    end else if (use_walk) begin
      walk_row_q <= walk_row_q + 1'b1;
      if (32'(walk_row_q) == Rows - 1) begin
        walk_active_q <= 1'b0;
      end
    end
  end

  assign walk_busy_o = walk_active_q || (op_q.kind == OpWalk);

  // ==========================================================================
  // Victim buffer
  // ==========================================================================

  logic [1:0] victim_count_push;
  logic       victim_pop;

  assign victim_pop        = victim_pop_i && (vict_count_q != '0);
  assign victim_count_push = 2'(victim_push[0]) + 2'(victim_push[1]);
  assign victim_valid_o    = (vict_count_q != '0);
  assign victim_o          = vict_q[vict_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vict_count_q <= '0;
      vict_rd_q    <= '0;
      vict_wr_q    <= '0;
    end else begin
      vict_count_q <= vict_count_q + vict_cnt_t'(victim_count_push) - vict_cnt_t'(victim_pop);
      vict_wr_q    <= vict_wr_q + VictPtrWidth'(victim_count_push);
      if (victim_pop) begin
        vict_rd_q <= vict_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (victim_push[0]) begin
      vict_q[vict_wr_q] <= victim_entry[0];
    end
    if (victim_push[1]) begin
      vict_q[vict_wr_q+VictPtrWidth'(victim_push[0])] <= victim_entry[1];
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  a_pend_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_row |-> !pend_valid_shift[PendDepth-1])
  else $error("dpf_idx_array: pending write buffer overflow");

  a_victim_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(vict_count_q) + 32'(victim_count_push) <= VictimDepth)
  else $error("dpf_idx_array: victim buffer overflow");

  a_pend_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pend_valid_q[1] |-> pend_valid_q[0])
  else $error("dpf_idx_array: pending write order broken");

  a_ages_perm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_ages |-> ages_permutation(
      next_ages
  ))
  else $error("dpf_idx_array: LRU ages are not a permutation");

  a_hold_no_trig :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_q |-> !trig_valid_i)
  else $error("dpf_idx_array: trigger on a held array");

  a_waiting_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (use_trig && access_waiting) [* HoldCycles] |=> !use_trig)
  else $error("dpf_idx_array: waiting access starved by triggers");

  a_no_read_on_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    use_write |-> !(use_walk || use_install || use_update))
  else $error("dpf_idx_array: two accesses in one cycle");

  function automatic logic ages_permutation(ages_t ages);
    logic [IndexWays-1:0] seen;
    seen = '0;
    for (int unsigned w = 0; w < IndexWays; w++) begin
      seen[ages[w]] = 1'b1;
    end
    return seen == '1;
  endfunction
`endif

  // verilog_format: on
endmodule
