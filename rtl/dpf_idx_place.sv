// ============================================================================
// dpf_idx_place.sv : Index row compare and placement stage
// ============================================================================

module dpf_idx_place
  import dpf_pkg::*;
(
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

  function automatic way_vec_t lowest(way_vec_t ways);
    return ways & ~(ways - 1'b1);
  endfunction

  // One-hot age select
  function automatic logic [LruAgeWidth-1:0] age_of(ages_t ages, way_vec_t one);
    logic [LruAgeWidth-1:0] age;
    age = '0;
    for (int unsigned w = 0; w < IndexWays; w++) begin
      age = age | (one[w] ? ages[w] : '0);
    end
    return age;
  endfunction

  // Ages stay a permutation: 0 is most recent, IndexWays-1 is the LRU way
  function automatic ages_t ages_touch(ages_t ages, way_vec_t one);
    ages_t                   next;
    logic  [LruAgeWidth-1:0] age;
    age = age_of(ages, one);
    for (int unsigned w = 0; w < IndexWays; w++) begin
      next[w] = one[w] ? '0 : (ages[w] < age) ? ages[w] + 1'b1 : ages[w];
    end
    return next;
  endfunction

  function automatic way_vec_t ages_equal(ages_t ages, logic [LruAgeWidth-1:0] age);
    way_vec_t ways;
    for (int unsigned w = 0; w < IndexWays; w++) begin
      ways[w] = (ages[w] == age);
    end
    return ways;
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

  way_vec_t trig_one;
  logic     trig_hit;

  assign trig_one   = lowest(trig_match);
  assign trig_hit   = (trig_match != '0);
  assign trig_hit_o = op_trig_i && trig_hit;

  // ==========================================================================
  // Placements
  // ==========================================================================

  // Ways are one-hot throughout. Each placement takes the matching way, else
  // the lowest invalid way, else the LRU way. The second placement sees the
  // row after the first, which differs only in the first way, so every
  // candidate of the second is formed beside the first from the row as read
  // and the first way only selects among them.
  way_vec_t first_low;
  way_vec_t free_low;
  way_vec_t free_next;
  way_vec_t lru_way;
  way_vec_t lru_next;
  way_vec_t first_one;
  way_vec_t first_put;
  logic     first_present;
  ages_t    first_ages;
  way_vec_t second_low;
  way_vec_t second_next;
  way_vec_t between_low;
  way_vec_t between_free;
  way_vec_t between_lru;
  logic     between_present;
  logic     between_full;
  way_vec_t second_one;
  logic     second_present;
  ages_t    between_ages;
  ages_t    second_ages;
  logic     second_on_first;

  always_comb begin
    first_low     = lowest(first_equal);
    free_low      = lowest(~live);
    free_next     = lowest(~live & ~free_low);
    lru_way       = ages_equal(row_ages_i, LruAgeWidth'(IndexWays - 1));
    lru_next      = ages_equal(row_ages_i, LruAgeWidth'(IndexWays - 2));
    second_low    = lowest(second_equal);
    second_next   = lowest(second_equal & ~second_low);

    first_present = (first_equal != '0);
    if (first_present) begin
      first_one = first_low;
    end else if (live != '1) begin
      first_one = free_low;
    end else begin
      first_one = lru_way;
    end
    first_put  = first_drop ? '0 : first_one;
    first_ages = ages_touch(row_ages_i, first_one);

    // The row between the placements
    if (same_entry) begin
      between_low = (first_put != '0) ? first_put : second_low;
    end else begin
      between_low = ((first_put & second_low) != '0) ? second_next : second_low;
    end
    between_present = (between_low != '0);
    between_free    = ((first_put & free_low) != '0) ? free_next : free_low;
    between_full    = ((live | first_put) == '1);
    between_lru     = ((first_put & lru_way) != '0) ? lru_next : lru_way;
    between_ages    = first_drop ? row_ages_i : first_ages;

    if (between_present) begin
      second_one = between_low;
    end else if (!between_full) begin
      second_one = between_free;
    end else begin
      second_one = between_lru;
    end
    second_present  = between_present;
    second_ages     = ages_touch(between_ages, second_one);
    second_on_first = ((first_put & second_one) != '0);
  end

  // ==========================================================================
  // Next row
  // ==========================================================================

  // Every way of the next row is an AND-OR of the way as read and the two
  // placed entries, so no operation adds a multiplexer level per way.
  logic     place_install;
  logic     place_first;
  logic     place_second;
  logic     walk_clear;
  way_vec_t put_first;
  way_vec_t put_second;
  way_vec_t keep;
  way_vec_t clear;

  assign place_install = op_install_i && !install_skip && !first_present;
  assign place_first   = place_install || (op_update_i && !first_drop);
  assign place_second  = op_update_i && !second_drop;
  assign walk_clear    = op_walk_i && walk_inv_i;

  always_comb begin
    for (int unsigned w = 0; w < IndexWays; w++) begin
      put_second[w] = place_second && second_one[w];
      put_first[w] = place_first && first_one[w] && !put_second[w];
      keep[w] = !put_first[w] && !put_second[w] && !walk_clear;
      clear[w] = op_walk_i && !walk_inv_i && flush_match(row_data_i[w].asid, row_data_i[w].vmid);
    end
  end

  // ==========================================================================
  // Hit entry and victims
  // ==========================================================================

  // A trigger places nothing, so the hit entry and the first victim share
  // one way select.
  logic       unused_present;
  way_vec_t   first_dirty;
  way_vec_t   between_dirty;
  way_vec_t   read_one;
  idx_entry_t read_entry;

  assign read_one       = op_trig_i ? trig_one : first_one;
  assign trig_entry_o   = read_entry;
  assign unused_present = second_present;

  always_comb begin
    for (int unsigned w = 0; w < IndexWays; w++) begin
      first_dirty[w]   = live[w] && row_data_i[w].dirty;
      between_dirty[w] = first_put[w] ? first_entry.dirty : first_dirty[w];
    end
  end

  // The wide selects are mapped apart, with the way selects as plain inputs
  dpf_idx_place_row u_row (
    .row_data_i       (row_data_i),
    .first_i          (first_entry),
    .second_i         (second_i),
    .keep_i           (keep),
    .put_first_i      (put_first),
    .put_second_i     (put_second),
    .clear_i          (clear),
    .read_one_i       (read_one),
    .second_one_i     (second_one),
    .second_on_first_i(second_on_first),
    .next_data_o      (next_data_o),
    .read_entry_o     (read_entry),
    .second_victim_o  (victim_entry_o[1])
  );

  assign victim_entry_o[0] = read_entry;

  // ==========================================================================
  // Ages, writes and starts
  // ==========================================================================

  always_comb begin
    next_ages_o   = row_ages_i;
    write_row_o   = 1'b0;
    write_ages_o  = 1'b0;
    victim_push_o = '0;
    start_o       = '0;

    if (op_trig_i) begin
      if (trig_hit && lane_admit_i[trig_lane_i]) begin
        next_ages_o  = ages_touch(row_ages_i, trig_one);
        write_ages_o = 1'b1;
      end
    end else if (op_install_i) begin
      write_row_o = 1'b1;
      if (place_install) begin
        next_ages_o      = first_ages;
        write_ages_o     = 1'b1;
        victim_push_o[0] = ((first_one & first_dirty) != '0);
        start_o.valid    = 1'b1;
        start_o.core     = install_core_i;
        start_o.entry    = install_entry_i;
      end
    end else if (op_update_i) begin
      write_row_o  = 1'b1;
      write_ages_o = 1'b1;
      if (!first_drop) begin
        next_ages_o      = first_ages;
        victim_push_o[0] = !first_present && ((first_one & first_dirty) != '0);
      end
      if (!second_drop) begin
        next_ages_o      = second_ages;
        victim_push_o[1] = !second_present && ((second_one & between_dirty) != '0);
      end
    end else if (op_walk_i) begin
      write_row_o = 1'b1;
      if (walk_inv_i) begin
        next_ages_o  = ages_cleared();
        write_ages_o = 1'b1;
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
    a_first_onehot :
    assert (!(op_install_i || op_update_i) || $onehot(first_one))
    else $error("dpf_idx_place: first placement way not one-hot");
    a_second_onehot :
    assert (!op_update_i || $onehot(second_one))
    else $error("dpf_idx_place: second placement way not one-hot");
  end
`endif

  // verilog_format: on
endmodule
