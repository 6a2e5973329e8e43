// ============================================================================
// dpf_idx_place.sv : Index row compare and placement stage
// ============================================================================

module dpf_idx_place
  import dpf_pkg::*;
#(
  localparam int unsigned WayWidth = $clog2(IndexWays)
) (
  input  logic                                           flush_active_i,
  input  logic                                           flush_use_asid_i,
  input  logic                                           flush_use_vmid_i,
  input  asid_t                                          flush_asid_i,
  input  vmid_t                                          flush_vmid_i,
  input  idx_entry_t    [IndexWays-1:0]                  row_data_i,
  input  logic          [IndexWays-1:0][LruAgeWidth-1:0] row_ages_i,
  input  logic                                           op_trig_i,
  input  logic                                           op_install_i,
  input  logic                                           op_update_i,
  input  logic                                           op_walk_i,
  input  logic                                           trig_lane_i,
  input  logic          [TrigLanes-1:0]                  lane_admit_i,
  input  line_addr_t                                     trig_addr_i,
  input  vmid_t                                          trig_vmid_i,
  input  core_id_t                                       install_core_i,
  input  idx_entry_t                                     install_entry_i,
  input  logic                                           install_kill_i,
  input  logic                                           pair_i,
  input  idx_entry_t                                     first_i,
  input  idx_entry_t                                     second_i,
  input  logic                                           walk_inv_i,
  output logic                                           trig_hit_o,
  output idx_entry_t                                     trig_entry_o,
  output idx_entry_t    [IndexWays-1:0]                  next_data_o,
  output logic          [IndexWays-1:0][LruAgeWidth-1:0] next_ages_o,
  output logic                                           write_row_o,
  output logic                                           write_ages_o,
  output logic          [          1:0]                  victim_push_o,
  output idx_entry_t    [          1:0]                  victim_entry_o,
  output stream_start_t                                  start_o
);

  // ==========================================================================
  // Types and helpers
  // ==========================================================================

  typedef logic [WayWidth-1:0] way_t;
  typedef idx_entry_t [IndexWays-1:0] row_data_t;
  typedef logic [IndexWays-1:0][LruAgeWidth-1:0] ages_t;
  typedef logic [IndexWays-1:0] way_vec_t;

  function automatic logic flush_match(asid_t asid, vmid_t vmid);
    return flush_active_i && (flush_use_asid_i || flush_use_vmid_i) &&
           (!flush_use_asid_i || asid == flush_asid_i) &&
           (!flush_use_vmid_i || vmid == flush_vmid_i);
  endfunction

  function automatic ages_t ages_cleared();
    ages_t ages;
    for (int unsigned w = 0; w < IndexWays; w++) begin
      ages[w] = LruAgeWidth'(w);
    end
    return ages;
  endfunction

  // Ages stay a permutation: 0 is most recent, IndexWays-1 is the LRU way
  function automatic ages_t ages_touch(ages_t ages, way_t way);
    ages_t next;
    for (int unsigned w = 0; w < IndexWays; w++) begin
      next[w] = (ages[w] < ages[way]) ? ages[w] + 1'b1 : ages[w];
    end
    next[way] = '0;
    return next;
  endfunction

  // Matching way, else the lowest invalid way, else the LRU way
  function automatic way_t pick_way(way_vec_t match, way_vec_t live, ages_t ages);
    way_t way;
    way = '0;
    for (int w = IndexWays - 1; w >= 0; w--) begin
      if (match != '0) begin
        if (match[w]) begin
          way = way_t'(w);
        end
      end else if (live != '1) begin
        if (!live[w]) begin
          way = way_t'(w);
        end
      end else if (ages[w] == LruAgeWidth'(IndexWays - 1)) begin
        way = way_t'(w);
      end
    end
    return way;
  endfunction

  // ==========================================================================
  // Compares on the row as read
  // ==========================================================================

  // The entries of the operation are compared with every way in parallel. An
  // entry that the active flush matches counts as invalid, because the walker
  // may not have reached its row yet.
  way_vec_t   live;
  way_vec_t   trig_match;
  way_vec_t   first_equal;
  way_vec_t   second_equal;
  idx_entry_t first_entry;
  logic       first_drop;
  logic       second_drop;
  logic       install_skip;
  logic       same_entry;

  assign first_entry  = op_install_i ? install_entry_i : first_i;
  assign first_drop   = !op_install_i && flush_match(first_i.asid, first_i.vmid);
  assign second_drop  = !pair_i || flush_match(second_i.asid, second_i.vmid);
  assign install_skip = install_kill_i || flush_match(install_entry_i.asid, install_entry_i.vmid);
  assign same_entry   = (first_i.addr == second_i.addr) && (first_i.vmid == second_i.vmid);

  always_comb begin
    for (int unsigned w = 0; w < IndexWays; w++) begin
      live[w] = row_data_i[w].valid && !flush_match(row_data_i[w].asid, row_data_i[w].vmid);
      trig_match[w]   = live[w] && row_data_i[w].addr == trig_addr_i &&
                        row_data_i[w].vmid == trig_vmid_i;
      first_equal[w]  = live[w] && row_data_i[w].addr == first_entry.addr &&
                        row_data_i[w].vmid == first_entry.vmid;
      second_equal[w] = live[w] && row_data_i[w].addr == second_i.addr &&
                        row_data_i[w].vmid == second_i.vmid;
    end
  end

  // ==========================================================================
  // Trigger hit
  // ==========================================================================

  way_t trig_way;
  logic trig_hit;

  always_comb begin
    trig_way = '0;
    for (int w = IndexWays - 1; w >= 0; w--) begin
      if (trig_match[w]) begin
        trig_way = way_t'(w);
      end
    end
    trig_hit = (trig_match != '0);
  end

  assign trig_hit_o   = op_trig_i && trig_hit;
  assign trig_entry_o = trig_hit ? row_data_i[trig_way] : '0;

  // ==========================================================================
  // Placements
  // ==========================================================================

  // The second placement sees the row after the first. Only the first way
  // differs, so its compares are patched rather than redone, which keeps the
  // two placements side by side after the RAM output.
  way_t     first_way;
  logic     first_present;
  ages_t    first_ages;
  way_vec_t first_one;
  way_vec_t between_live;
  way_vec_t between_equal;
  ages_t    between_ages;
  way_t     second_way;
  logic     second_present;
  ages_t    second_ages;
  logic     second_on_first;

  always_comb begin
    first_way     = pick_way(first_equal, live, row_ages_i);
    first_present = (first_equal != '0);
    first_ages    = ages_touch(row_ages_i, first_way);
    first_one     = '0;
    if (!first_drop) begin
      first_one[first_way] = 1'b1;
    end

    between_live    = live | first_one;
    between_equal   = (second_equal & ~first_one) | (same_entry ? first_one : '0);
    between_ages    = first_drop ? row_ages_i : first_ages;

    second_way      = pick_way(between_equal, between_live, between_ages);
    second_present  = (between_equal != '0);
    second_ages     = ages_touch(between_ages, second_way);
    second_on_first = first_one[second_way];
  end

  // ==========================================================================
  // Next row, ages and victims
  // ==========================================================================

  logic unused_present;
  assign unused_present = second_present;

  always_comb begin
    next_data_o       = row_data_i;
    next_ages_o       = row_ages_i;
    write_row_o       = 1'b0;
    write_ages_o      = 1'b0;
    victim_push_o     = '0;
    victim_entry_o[0] = row_data_i[first_way];
    victim_entry_o[1] = second_on_first ? first_entry : row_data_i[second_way];
    start_o           = '0;

    if (op_trig_i) begin
      if (trig_hit && lane_admit_i[trig_lane_i]) begin
        next_ages_o  = ages_touch(row_ages_i, trig_way);
        write_ages_o = 1'b1;
      end
    end else if (op_install_i) begin
      write_row_o = 1'b1;
      if (!install_skip && !first_present) begin
        next_data_o[first_way] = install_entry_i;
        next_ages_o            = first_ages;
        write_ages_o           = 1'b1;
        victim_push_o[0]       = live[first_way] && row_data_i[first_way].dirty;
        start_o.valid          = 1'b1;
        start_o.core           = install_core_i;
        start_o.entry          = install_entry_i;
      end
    end else if (op_update_i) begin
      write_row_o  = 1'b1;
      write_ages_o = 1'b1;
      if (!first_drop) begin
        next_data_o[first_way] = first_i;
        next_ages_o            = first_ages;
        victim_push_o[0]       = !first_present && live[first_way] && row_data_i[first_way].dirty;
      end
      if (!second_drop) begin
        next_data_o[second_way] = second_i;
        next_ages_o = second_ages;
        victim_push_o[1]        = !second_present && between_live[second_way] &&
                                  (second_on_first ? first_entry.dirty :
                                                     row_data_i[second_way].dirty);
      end
    end else if (op_walk_i) begin
      write_row_o = 1'b1;
      if (walk_inv_i) begin
        next_data_o  = '0;
        next_ages_o  = ages_cleared();
        write_ages_o = 1'b1;
      end else begin
        for (int unsigned w = 0; w < IndexWays; w++) begin
          if (flush_match(row_data_i[w].asid, row_data_i[w].vmid)) begin
            next_data_o[w].valid = 1'b0;
            next_data_o[w].dirty = 1'b0;
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  always_comb begin
    a_one_op :
    assert ($onehot0({op_trig_i, op_install_i, op_update_i, op_walk_i}))
    else $error("dpf_idx_place: two operations in one stage");
    a_trig_single :
    assert (!op_trig_i || $onehot0(trig_match))
    else $error("dpf_idx_place: address held in two ways");
  end
`endif

  // verilog_format: on
endmodule
