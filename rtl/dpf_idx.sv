// ============================================================================
// dpf_idx.sv : Index cache
// ============================================================================

module dpf_idx
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg = DefaultCfg
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  csr_cfg_t                         cfg_i,
  input  maint_t                           maint_i,
  input  logic          [Cfg.NumCores-1:0] rec_active_i,
  input  logic          [Cfg.NumCores-1:0] pf_active_i,
  input  sample_exp_t   [Cfg.NumCores-1:0] sample_exp_i,
  input  upd_cand_t     [    UpdLanes-1:0] upd_i,
  input  pbuf_lookup_t  [Cfg.NumCores-1:0] lookup_i,
  input  trig_req_t     [Cfg.NumCores-1:0] trig_i,
  output rsv_req_t      [   TrigLanes-1:0] rsv_req_o,
  input  logic          [   TrigLanes-1:0] rsv_gnt_i,
  output trig_rsp_t     [   TrigLanes-1:0] trig_rsp_o,
  output fill_req_t     [   TrigLanes-1:0] fill_req_o,
  input  idx_install_t                     install_i,
  output logic                             install_ready_o,
  output stream_start_t                    start_o,
  output idx_victim_t                      victim_o,
  output logic                             walk_done_o,
  output idx_core_cnt_t [Cfg.NumCores-1:0] core_cnt_o,
  output idx_cnt_t                         cnt_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned Spc = streams_per_core(Cfg);
  localparam int unsigned CoreSel = (NumCores > 1) ? $clog2(NumCores) : 1;
  localparam int unsigned SetWidth = index_set_width(Cfg);
  localparam int unsigned Rows = index_rows(Cfg);
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned NumArrays = IndexBanks * 2;
  localparam int unsigned ArrayWidth = $clog2(NumArrays);
  localparam int unsigned BankWidth = $clog2(IndexBanks);
  localparam int unsigned LfsrWidth = 16;
  localparam int unsigned LfsrSteps = 8;
  localparam int unsigned MergeWidth = 6;

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [LfsrWidth-1:0] lfsr_t;
  typedef logic [ArrayWidth-1:0] array_t;

  // Active flush and its match
  typedef struct packed {
    logic  active;
    logic  use_asid;
    logic  use_vmid;
    asid_t asid;
    vmid_t vmid;
  } idx_flush_t;

  // Cycle-3 view of one trigger lane
  typedef struct packed {
    core_id_t  core;
    trig_req_t trig;
    array_t    array;
  } lane_t;

  function automatic logic flush_match(idx_flush_t flush, asid_t asid, vmid_t vmid);
    return flush.active && (flush.use_asid || flush.use_vmid) &&
           (!flush.use_asid || asid == flush.asid) &&
           (!flush.use_vmid || vmid == flush.vmid);
  endfunction

  function automatic set_t set_of(line_addr_t addr);
    return set_t'(line_hash(addr));
  endfunction

  function automatic row_t row_of(set_t set);
    return row_t'(set >> ArrayWidth);
  endfunction

  // x^16 + x^14 + x^13 + x^11 + 1, several steps per cycle
  function automatic lfsr_t lfsr_next(lfsr_t state);
    lfsr_t next;
    next = state;
    for (int unsigned s = 0; s < LfsrSteps; s++) begin
      next = {next[LfsrWidth-2:0], next[15] ^ next[13] ^ next[12] ^ next[10]};
    end
    return next;
  endfunction

  function automatic lfsr_t lfsr_seed(int unsigned core);
    return lfsr_t'(32'hACE1 + core * 32'h0101);
  endfunction

  idx_flush_t flush;

  assign flush.active   = maint_i.flush;
  assign flush.use_asid = maint_i.flush_use_asid;
  assign flush.use_vmid = maint_i.flush_use_vmid;
  assign flush.asid     = maint_i.flush_asid;
  assign flush.vmid     = maint_i.flush_vmid;

  // Register fields and core maintenance are not used by the index cache
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i, maint_i.drain, maint_i.ring_reset};

  // ==========================================================================
  // Trigger admission (cycle 2)
  // ==========================================================================

  logic      [TrigLanes-1:0]               lane_admit;
  trig_req_t [TrigLanes-1:0]               lane_trig;
  core_id_t  [TrigLanes-1:0]               lane_core;
  logic      [TrigLanes-1:0][SetWidth-1:0] lane_set;
  logic      [ NumCores-1:0][         1:0] refused;
  logic      [NumArrays-1:0]               arr_hold;
  logic      [NumArrays-1:0]               arr_read;
  logic      [NumArrays-1:0]               arr_lane;
  row_t      [NumArrays-1:0]               arr_row;

  dpf_idx_admit #(
    .Cfg(Cfg)
  ) u_admit (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .lookup_i    (lookup_i),
    .trig_i      (trig_i),
    .pf_active_i (pf_active_i),
    .array_hold_i(arr_hold),
    .rsv_req_o   (rsv_req_o),
    .rsv_gnt_i   (rsv_gnt_i),
    .lane_admit_o(lane_admit),
    .lane_trig_o (lane_trig),
    .lane_core_o (lane_core),
    .lane_set_o  (lane_set),
    .array_read_o(arr_read),
    .array_lane_o(arr_lane),
    .array_row_o (arr_row),
    .refused_o   (refused)
  );

  lane_t [TrigLanes-1:0] lane_q;
  logic  [TrigLanes-1:0] lane_admit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_admit_q <= '0;
    end else begin
      lane_admit_q <= lane_admit;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      lane_q[l].core  <= lane_core[l];
      lane_q[l].trig  <= lane_trig[l];
      lane_q[l].array <= array_t'(lane_set[l]);
    end
  end

  // ==========================================================================
  // Walker control
  // ==========================================================================

  logic                 walk_run_q;
  logic                 walk_inv_q;
  logic                 walk_start;
  logic                 walk_inv;
  logic [NumArrays-1:0] walk_busy;
  logic                 inv_busy;

  // A flush request during an invalidate-all walk adds nothing to it
  assign walk_inv   = maint_i.inv_all;
  assign walk_start = maint_i.inv_all || (maint_i.flush_start && !(walk_run_q && walk_inv_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_run_q  <= 1'b0;
      walk_inv_q  <= 1'b0;
      walk_done_o <= 1'b0;
    end else begin
      walk_done_o <= 1'b0;
      if (walk_start) begin
        walk_run_q <= 1'b1;
        walk_inv_q <= walk_inv;
      end else if (walk_run_q && walk_busy == '0) begin
        walk_run_q  <= 1'b0;
        walk_done_o <= 1'b1;
      end
    end
  end

  // From the pulse until the walk has ended, the update queues are emptied
  // and take nothing. An update queued or arriving then could otherwise be
  // written after the walk has cleared its row and outlive the command.
  assign inv_busy = maint_i.inv_all || (walk_run_q && walk_inv_q);

  // ==========================================================================
  // Update sampling and bank queues
  // ==========================================================================

  lfsr_t [NumCores-1:0] lfsr_q;
  logic  [UpdLanes-1:0] sampled;
  logic  [UpdLanes-1:0] dropped;
  set_t  [UpdLanes-1:0] upd_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        lfsr_q[c] <= lfsr_seed(c);
      end
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        lfsr_q[c] <= lfsr_next(lfsr_q[c]);
      end
    end
  end

  // Flush-matching candidates are discarded before sampling
  always_comb begin
    for (int unsigned k = 0; k < UpdLanes; k++) begin
      logic [SampleExpWidth+3:0] mask;
      logic                      known_core;
      known_core = 32'(upd_i[k].core) < NumCores;
      mask       = '0;
      if (known_core) begin
        mask = ~({(SampleExpWidth + 4) {1'b1}} << sample_exp_i[CoreSel'(upd_i[k].core)]);
      end
      upd_set[k] = set_of(upd_i[k].addr);
      sampled[k] = upd_i[k].valid && known_core && !flush_match(flush, upd_i[k].asid, upd_i[k].vmid)
          && ((lfsr_q[CoreSel'(upd_i[k].core)][SampleExpWidth+3:0] & mask) == '0);
    end
  end

  logic      [IndexBanks-1:0][UpdLanes-1:0] bank_drop;
  logic      [ NumArrays-1:0]               q_valid;
  logic      [ NumArrays-1:0]               q_pair;
  upd_cand_t [ NumArrays-1:0]               q_first;
  upd_cand_t [ NumArrays-1:0]               q_second;
  row_t      [ NumArrays-1:0]               q_row;
  logic      [ NumArrays-1:0]               q_take;

  for (genvar b = 0; b < IndexBanks; b++) begin : g_bank
    logic      [UpdLanes-1:0] push;
    logic      [UpdLanes-1:0] push_parity;
    row_t      [UpdLanes-1:0] push_row;
    logic      [         1:0] pop_valid;
    logic      [         1:0] pop_pair;
    upd_cand_t [         1:0] pop_first;
    upd_cand_t [         1:0] pop_second;
    row_t      [         1:0] pop_row;

    always_comb begin
      for (int unsigned k = 0; k < UpdLanes; k++) begin
        push[k]        = sampled[k] && (upd_set[k][BankWidth-1:0] == BankWidth'(b));
        push_parity[k] = upd_set[k][BankWidth];
        push_row[k]    = row_of(upd_set[k]);
      end
    end

    dpf_idx_updq #(
      .Cfg(Cfg)
    ) u_updq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (inv_busy),
      .push_i       (push),
      .push_cand_i  (upd_i),
      .push_parity_i(push_parity),
      .push_row_i   (push_row),
      .push_drop_o  (bank_drop[b]),
      .pop_valid_o  (pop_valid),
      .pop_pair_o   (pop_pair),
      .pop_first_o  (pop_first),
      .pop_second_o (pop_second),
      .pop_row_o    (pop_row),
      .pop_take_i   ({q_take[b+IndexBanks], q_take[b]})
    );

    for (genvar p = 0; p < 2; p++) begin : g_parity
      assign q_valid[b+p*IndexBanks]  = pop_valid[p];
      assign q_pair[b+p*IndexBanks]   = pop_pair[p];
      assign q_first[b+p*IndexBanks]  = pop_first[p];
      assign q_second[b+p*IndexBanks] = pop_second[p];
      assign q_row[b+p*IndexBanks]    = pop_row[p];
    end
  end

  always_comb begin
    dropped = '0;
    for (int unsigned b = 0; b < IndexBanks; b++) begin
      dropped = dropped | bank_drop[b];
    end
  end

  // ==========================================================================
  // Install holding register
  // ==========================================================================

  logic                       install_valid_q;
  logic                       install_kill_q;
  logic                       install_kill;
  core_id_t                   install_core_q;
  idx_entry_t                 install_entry_q;
  set_t                       install_set;
  logic                       install_take;
  logic       [NumArrays-1:0] install_take_array;

  assign install_ready_o = !install_valid_q;
  assign install_set = set_of(install_entry_q.addr);
  assign install_take = install_take_array != '0;

  // A held install that meets a matching flush or an invalidate-all is skipped,
  // even when the flush has ended by the time the install reaches its array.
  assign install_kill = install_kill_q || inv_busy || flush_match(
      flush, install_entry_q.asid, install_entry_q.vmid
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_valid_q <= 1'b0;
      install_kill_q  <= 1'b0;
    end else if (install_i.valid && install_ready_o) begin
      install_valid_q <= 1'b1;
      install_kill_q  <= inv_busy || flush_match(flush, install_i.entry.asid, install_i.entry.vmid);
    end else if (install_take) begin
      install_valid_q <= 1'b0;
      install_kill_q  <= 1'b0;
    end else if (install_valid_q) begin
      install_kill_q <= install_kill;
    end
  end

  always_ff @(posedge clk_i) begin
    if (install_i.valid && install_ready_o) begin
      install_core_q        <= install_i.core;
      install_entry_q       <= install_i.entry;
      install_entry_q.valid <= 1'b1;
      install_entry_q.dirty <= 1'b0;
    end
  end

  // ==========================================================================
  // Arrays
  // ==========================================================================

  logic          [NumArrays-1:0] arr_hit;
  idx_entry_t    [NumArrays-1:0] arr_entry;
  stream_start_t [NumArrays-1:0] arr_start;
  logic          [NumArrays-1:0] arr_victim_valid;
  idx_entry_t    [NumArrays-1:0] arr_victim;
  logic          [NumArrays-1:0] arr_victim_pop;

  for (genvar a = 0; a < NumArrays; a++) begin : g_array
    line_addr_t trig_addr;
    vmid_t      trig_vmid;

    assign trig_addr = arr_lane[a] ? lane_trig[1].addr : lane_trig[0].addr;
    assign trig_vmid = arr_lane[a] ? lane_trig[1].vmid : lane_trig[0].vmid;

    dpf_idx_array #(
      .Cfg(Cfg)
    ) u_array (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_active_i  (flush.active),
      .flush_use_asid_i(flush.use_asid),
      .flush_use_vmid_i(flush.use_vmid),
      .flush_asid_i    (flush.asid),
      .flush_vmid_i    (flush.vmid),
      .trig_valid_i    (arr_read[a]),
      .trig_lane_i     (arr_lane[a]),
      .trig_row_i      (arr_row[a]),
      .trig_addr_i     (trig_addr),
      .trig_vmid_i     (trig_vmid),
      .lane_admit_i    (lane_admit_q),
      .trig_hold_o     (arr_hold[a]),
      .trig_hit_o      (arr_hit[a]),
      .trig_entry_o    (arr_entry[a]),
      .install_valid_i (install_valid_q && array_t'(install_set) == array_t'(a)),
      .install_kill_i  (install_kill),
      .install_core_i  (install_core_q),
      .install_row_i   (row_of(install_set)),
      .install_entry_i (install_entry_q),
      .install_take_o  (install_take_array[a]),
      .start_o         (arr_start[a]),
      .upd_valid_i     (q_valid[a]),
      .upd_pair_i      (q_pair[a]),
      .upd_first_i     (q_first[a]),
      .upd_second_i    (q_second[a]),
      .upd_row_i       (q_row[a]),
      .upd_take_o      (q_take[a]),
      .walk_start_i    (walk_start),
      .walk_inv_i      (walk_inv),
      .walk_busy_o     (walk_busy[a]),
      .victim_valid_o  (arr_victim_valid[a]),
      .victim_o        (arr_victim[a]),
      .victim_pop_i    (arr_victim_pop[a])
    );
  end

  // ==========================================================================
  // Trigger responses and fill requests (end of cycle 3)
  // ==========================================================================

  logic [TrigLanes-1:0] lane_hit;

  always_comb begin
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      lane_hit[l] = lane_admit_q[l] && arr_hit[lane_q[l].array];
    end
  end

  logic       [TrigLanes-1:0] rsp_valid_q;
  logic       [TrigLanes-1:0] fill_valid_q;
  logic       [TrigLanes-1:0] rsp_hit_q;
  lane_t      [TrigLanes-1:0] rsp_lane_q;
  idx_entry_t [TrigLanes-1:0] rsp_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q  <= '0;
      fill_valid_q <= '0;
    end else begin
      for (int unsigned l = 0; l < TrigLanes; l++) begin
        rsp_valid_q[l] <= lane_admit_q[l];
        fill_valid_q[l] <= lane_admit_q[l] && !lane_hit[l] &&
                           rec_active_i[CoreSel'(lane_q[l].core)];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      rsp_hit_q[l]   <= lane_hit[l];
      rsp_lane_q[l]  <= lane_q[l];
      rsp_entry_q[l] <= arr_entry[lane_q[l].array];
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      trig_rsp_o[l].valid = rsp_valid_q[l];
      trig_rsp_o[l].hit   = rsp_hit_q[l];
      trig_rsp_o[l].core  = rsp_lane_q[l].core;
      trig_rsp_o[l].port  = 1'(l);
      trig_rsp_o[l].entry = rsp_entry_q[l];
      fill_req_o[l].valid = fill_valid_q[l];
      fill_req_o[l].core  = rsp_lane_q[l].core;
      fill_req_o[l].addr  = rsp_lane_q[l].trig.addr;
      fill_req_o[l].asid  = rsp_lane_q[l].trig.asid;
      fill_req_o[l].vmid  = rsp_lane_q[l].trig.vmid;
    end
  end

  // ==========================================================================
  // Stream starts and victims
  // ==========================================================================

  stream_start_t                  start_any;
  logic          [ NumArrays-1:0] victim_gnt;
  logic          [ArrayWidth-1:0] victim_idx;
  logic                           victim_any;

  // Installs are taken one at a time, so at most one array starts a stream
  logic          [ NumArrays-1:0] start_valid;
  idx_entry_t                     victim_any_entry;

  always_comb begin
    start_any        = '0;
    victim_any_entry = '0;
    for (int unsigned a = 0; a < NumArrays; a++) begin
      start_valid[a]   = arr_start[a].valid;
      start_any        = start_any | (arr_start[a].valid ? arr_start[a] : '0);
      victim_any_entry = victim_any_entry | (victim_gnt[a] ? arr_victim[a] : '0);
    end
  end

  dpf_rr_arb #(
    .N(NumArrays)
  ) u_victim_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (arr_victim_valid),
    .advance_i(1'b1),
    .gnt_o    (victim_gnt),
    .gnt_idx_o(victim_idx),
    .valid_o  (victim_any)
  );

  // The grant vector selects the victim, so its index is not used
  logic unused_victim_idx;

  assign unused_victim_idx = ^victim_idx;
  assign arr_victim_pop    = victim_gnt;

  // With one stream context per core, the stream engine has no context for a
  // start that meets an index hit of its core, so the start is dropped here
  // and counted in the core's REFUSED.
  logic                start_clash;
  logic [NumCores-1:0] start_refused;

  always_comb begin
    start_clash = 1'b0;
    for (int unsigned l = 0; l < TrigLanes; l++) begin
      if (lane_hit[l] && lane_q[l].core == start_any.core) begin
        start_clash = 1'b1;
      end
    end
    start_refused = '0;
    if (Spc < 2 && start_any.valid && start_clash) begin
      start_refused[CoreSel'(start_any.core)] = 1'b1;
    end
  end

  logic       start_valid_q;
  logic       victim_valid_q;
  core_id_t   start_core_q;
  idx_entry_t start_entry_q;
  idx_entry_t victim_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_valid_q  <= 1'b0;
      victim_valid_q <= 1'b0;
    end else begin
      start_valid_q  <= start_any.valid && start_refused == '0;
      victim_valid_q <= victim_any;
    end
  end

  always_ff @(posedge clk_i) begin
    start_core_q   <= start_any.core;
    start_entry_q  <= start_any.entry;
    victim_entry_q <= victim_any_entry;
  end

  always_comb begin
    start_o.valid  = start_valid_q;
    start_o.core   = start_core_q;
    start_o.entry  = start_entry_q;
    victim_o.valid = victim_valid_q;
    victim_o.entry = victim_entry_q;
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [  NumCores-1:0][1:0] core_hits;
  logic [MergeWidth-1:0]      merge_backlog_q;
  logic [MergeWidth-1:0]      merge_total;
  logic [           1:0]      merge_out;

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      core_hits[c] = '0;
      for (int unsigned l = 0; l < TrigLanes; l++) begin
        if (lane_hit[l] && lane_q[l].core == core_id_t'(c)) begin
          core_hits[c] = core_hits[c] + 2'd1;
        end
      end
    end
  end

  // Up to one merge per array per cycle, reported at most three a cycle
  always_comb begin
    merge_total = merge_backlog_q;
    for (int unsigned a = 0; a < NumArrays; a++) begin
      merge_total = merge_total + MergeWidth'(q_take[a] && q_pair[a]);
    end
    merge_out = (merge_total > MergeWidth'(3)) ? 2'd3 : merge_total[1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_backlog_q <= '0;
      cnt_o           <= '0;
      core_cnt_o      <= '0;
    end else begin
      merge_backlog_q   <= merge_total - MergeWidth'(merge_out);
      cnt_o.upd_sampled <= 3'($countones(sampled));
      cnt_o.upd_dropped <= 3'($countones(dropped));
      cnt_o.merges      <= merge_out;
      for (int unsigned c = 0; c < NumCores; c++) begin
        core_cnt_o[c].refused <= refused[c] + 2'(start_refused[c]);
        core_cnt_o[c].hits    <= core_hits[c];
      end
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  a_install_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (install_valid_q && !install_take) |=> install_valid_q && $stable(install_entry_q))
  else $error("dpf_idx: install lost before it was taken");

  a_merge_backlog :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    merge_total < MergeWidth'((1 << MergeWidth) - NumArrays))
  else $error("dpf_idx: merge counter backlog overflow");

  a_rsp_admitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_req_o[0].valid |-> trig_rsp_o[0].valid && !trig_rsp_o[0].hit)
  else $error("dpf_idx: fill request without a missing trigger");

  a_one_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(install_take_array))
  else $error("dpf_idx: install taken by two arrays");

  a_one_array_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(start_valid))
  else $error("dpf_idx: two arrays started a stream in one cycle");

  // Trigger admission refuses at most two triggers of a core in a cycle
  for (genvar c = 0; c < NumCores; c++) begin : g_refused_sum
    a_refused_sum :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_refused[c] |-> refused[c] < 2'd3)
    else $error("dpf_idx: refused count of core %0d overflows", c);
  end

  if (Spc < 2) begin : g_single_context
    for (genvar l = 0; l < TrigLanes; l++) begin : g_start_alone
      a_start_alone :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        start_o.valid |-> !(trig_rsp_o[l].valid && trig_rsp_o[l].hit &&
                            trig_rsp_o[l].core == start_o.core))
      else $error("dpf_idx: start sent beside an index hit of its single-context core");
    end
  end

  a_walk_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_done_o |-> !walk_run_q)
  else $error("dpf_idx: walk done while running");
`endif

  // verilog_format: on
endmodule
