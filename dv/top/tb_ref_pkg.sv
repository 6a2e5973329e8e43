// ============================================================================
// tb_ref_pkg.sv : Transaction-level reference model of the block
// ============================================================================

package tb_ref_pkg;
  import dpf_pkg::*;
  import tb_pkg::*;

  typedef logic [CoreIdWidth+LineAddrWidth-1:0] key_t;

  function automatic key_t make_key(int core, line_addr_t addr);
    return {core_id_t'(core), addr};
  endfunction

  // ==========================================================================
  // Buffer model, the lookup rule of the prefetch buffer section
  // ==========================================================================

  typedef struct {
    int unsigned     core;
    line_addr_t      addr;
    int unsigned     port;
    longint unsigned req_cycle;
    bit              alive;
  } flight_t;

  typedef struct {
    longint unsigned fill_cycle;
    int unsigned     port;
    bit              maybe_evicted;
  } held_t;

  flight_t         flights[inflight_idx_t];
  int unsigned     key_flights[key_t];
  held_t           held[key_t];
  longint unsigned last_lookup[key_t];
  bit              last_lookup_miss[key_t];
  int unsigned     bank_flights[MaxCores][NumLlcPorts];
  longint unsigned bank_frees[MaxCores][NumLlcPorts][$];

  function automatic void free_held(key_t key);
    if (held.exists(key)) begin
      bank_frees[int'(key[LineAddrWidth+:CoreIdWidth])][held[key].port].push_back(cycle);
      held.delete(key);
    end
  endfunction

  // Fills in flight of this key no longer install
  function automatic void kill_flights(key_t key);
    if (!key_flights.exists(key)) return;
    foreach (flights[id]) begin
      if (make_key(flights[id].core, flights[id].addr) == key) flights[id].alive = 1'b0;
    end
  endfunction

  // ==========================================================================
  // Recording model
  // ==========================================================================

  typedef struct {
    logic [31:0]                   tag;
    line_addr_t [SlotsPerLine-1:0] slot;
  } ring_line_t;

  seq_t        cur_seq[MaxCores];
  int unsigned cur_slot[MaxCores];
  line_addr_t  open_line[MaxCores][SlotsPerLine];
  seq_t        first_valid_seq[MaxCores];
  int unsigned hint_depth[MaxCores];
  line_addr_t  last_four[MaxCores][$];
  line_addr_t  prev_record[MaxCores];
  bit          prev_valid[MaxCores];
  longint unsigned model_records[MaxCores];
  longint unsigned model_gated[MaxCores];
  longint unsigned model_dups[MaxCores];
  bit          ring_check_off[MaxCores];

  // Expected ring contents, by byte address of the line
  ring_line_t  ring_expect[phys_addr_t];

  // Every line recorded since the last invalidate-all
  bit          vouched[line_addr_t];
  // Record pairs {a, b}: b was recorded right after a by one core
  bit          succ_pair[logic [2*LineAddrWidth-1:0]];
  // Last record of a line, for the recurrence oracle
  typedef struct {
    int unsigned core;
    seq_t        seq;
  } last_rec_t;
  last_rec_t   last_rec[line_addr_t];

  function automatic seq_t ring_lines(int core);
    return seq_t'(1) << sh_ring_log2[core];
  endfunction

  function automatic phys_addr_t ring_addr(int core, seq_t seq);
    return sh_ring_base[core] + phys_addr_t'((seq & (ring_lines(core) - 1)) * 64);
  endfunction

  function automatic bit in_window(int core, seq_t seq);
    seq_t cur = cur_seq[core];
    if (seq > cur) return 1'b0;
    if (seq < first_valid_seq[core]) return 1'b0;
    if (cur >= ring_lines(core) && seq <= cur - ring_lines(core)) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit recording_on(int core);
    if (!sh_init_done || !sh_enable || !sh_rec_enable[core] || sh_drained[core]) return 1'b0;
    if (sh_mode[core] == 2'd1) return 1'b1;
    if (sh_mode[core] == 2'd2 && hint_depth[core] > 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void close_line(int core, int unsigned filled);
    ring_line_t line;
    line.tag = cur_seq[core][31:0];
    for (int k = 0; k < SlotsPerLine; k++) begin
      line.slot[k] = (k < filled) ? open_line[core][k] : EmptySlot;
    end
    ring_expect[ring_addr(core, cur_seq[core])] = line;
    cur_seq[core]++;
    cur_slot[core] = 0;
  endfunction

  function automatic void model_retire(int core, line_addr_t addr);
    bit dup = 1'b0;
    stat_retires++;
    if (!sh_init_done || !sh_enable || !sh_rec_enable[core] || sh_drained[core]) return;
    if (sh_mode[core] == 2'd0) return;
    if (sh_mode[core] == 2'd2 && hint_depth[core] == 0) begin
      model_gated[core]++;
      return;
    end
    foreach (last_four[core][i]) if (last_four[core][i] == addr) dup = 1'b1;
    if (dup) begin
      model_dups[core]++;
      return;
    end
    last_four[core].push_back(addr);
    if (last_four[core].size() > 4) void'(last_four[core].pop_front());
    model_records[core]++;
    stat_records++;

    // Placement in the open line
    open_line[core][cur_slot[core]] = addr;
    begin
      last_rec_t entry;
      entry.core = core;
      entry.seq  = cur_seq[core];
      last_rec[addr] = entry;
    end
    vouched[addr] = 1'b1;
    if (prev_valid[core]) succ_pair[{prev_record[core], addr}] = 1'b1;
    prev_record[core] = addr;
    prev_valid[core]  = 1'b1;
    cur_slot[core]++;
    if (cur_slot[core] == SlotsPerLine) close_line(core, SlotsPerLine);
  endfunction

  function automatic void model_hint(int core, bit is_end);
    if (!is_end && hint_depth[core] < 255) hint_depth[core]++;
    if (is_end && hint_depth[core] > 0) hint_depth[core]--;
  endfunction

  // Oracle: a miss on a line still in some core's history window
  function automatic bit recurring(line_addr_t addr);
    if (!last_rec.exists(addr)) return 1'b0;
    return in_window(last_rec[addr].core, last_rec[addr].seq);
  endfunction

  // ==========================================================================
  // Maintenance and reset hooks
  // ==========================================================================

  function automatic void model_reset();
    flights.delete();
    key_flights.delete();
    held.delete();
    last_lookup.delete();
    last_lookup_miss.delete();
    ring_expect.delete();
    for (int c = 0; c < MaxCores; c++) begin
      for (int p = 0; p < NumLlcPorts; p++) begin
        bank_flights[c][p] = 0;
        bank_frees[c][p].delete();
      end
      model_records[c]   = 0;
      model_dups[c]      = 0;
      model_gated[c]     = 0;
      cur_seq[c]         = '0;
      cur_slot[c]        = 0;
      first_valid_seq[c] = '0;
      hint_depth[c]      = 0;
      last_four[c].delete();
      prev_valid[c]      = 1'b0;
      sh_drained[c]      = 1'b0;
      sh_rec_enable[c]   = 1'b0;
      sh_pf_enable[c]    = 1'b0;
      sh_mode[c]         = 2'd0;
      sh_ring_log2[c]    = 10;
      sh_ring_base[c]    = '0;
    end
    sh_enable     = 1'b0;
    sh_init_done  = 1'b0;
    sh_table_base = '0;
    sh_table_log2 = 0;
  endfunction

  // Invalidate-all started: fills in flight are discarded, open lines dropped
  function automatic void model_inv_all_start();
    foreach (flights[id]) flights[id].alive = 1'b0;
    for (int c = 0; c < MaxCores; c++) cur_slot[c] = 0;
    vouched.delete();
  endfunction

  function automatic void model_inv_all_done();
    held.delete();
    sh_init_done = 1'b1;
  endfunction

  function automatic void model_drain(int core);
    if (cur_slot[core] != 0) close_line(core, cur_slot[core]);
    sh_drained[core] = 1'b1;
  endfunction

  function automatic void model_ring_written(int core);
    first_valid_seq[core] = cur_seq[core];
    sh_drained[core]      = 1'b0;
  endfunction

endpackage
