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

  // How an issued prefetch ended, and what the trace says about its line. Every LLC request
  // ends in exactly one kind. Dropped is a fill or line discarded by invalidate-all or reset,
  // and held is a line found still in its buffer after the trace has drained.
  typedef enum int {
    EndUsed,
    EndLate,
    EndEvicted,
    EndSnooped,
    EndPoisoned,
    EndDropped,
    EndHeld,
    EndKinds
  } end_kind_e;

  typedef enum int {
    NoteDemanded,
    NoteOverrun,
    NoteDuplicate,
    NoteBehind,
    NoteOffPath,
    NoteKinds
  } issue_note_e;

  // Origin of a prefetch: the kind of demand miss it is attributed to, and its position after
  // that miss in a recorded history (1st, 2nd, 3rd-4th, 5th-8th, later)
  typedef enum int {
    TrigFirst,
    TrigLater,
    TrigOther,
    TrigNone,
    TrigKinds
  } trig_kind_e;

  localparam int unsigned PosBuckets = 5;
  localparam int unsigned SrcKinds = TrigKinds * PosBuckets;
  // Farthest position searched, past the stream queue and its read-ahead
  localparam int unsigned OriginReach = 64;

  typedef struct {
    int unsigned     core;
    line_addr_t      addr;
    int unsigned     port;
    longint unsigned req_cycle;
    bit              alive;
    issue_note_e     note;
    int unsigned     src;
  } flight_t;

  typedef struct {
    longint unsigned fill_cycle;
    int unsigned     port;
    bit              maybe_evicted;
    issue_note_e     note;
    int unsigned     src;
  } held_t;

  flight_t flights[inflight_idx_t];
  int unsigned key_flights[key_t];
  int unsigned line_flights[line_addr_t];
  held_t held[key_t];
  longint unsigned last_lookup[key_t];
  bit last_lookup_miss[key_t];
  int unsigned bank_flights[MaxCores][NumLlcPorts];
  longint unsigned bank_frees[MaxCores][NumLlcPorts][$];
  int unsigned bank_held[MaxCores][NumLlcPorts];
  int unsigned line_held[line_addr_t];
  // Last allocation that could have evicted a valid line of the bank
  longint unsigned bank_full_at[MaxCores][NumLlcPorts];

  // Outcome of every issued prefetch, and the per-core counts the counters are checked against
  longint unsigned pf_end[EndKinds][NoteKinds];
  longint unsigned pf_src[EndKinds][SrcKinds];
  longint unsigned tb_late[MaxCores];
  longint unsigned tb_snooped[MaxCores];
  longint unsigned tb_poisoned[MaxCores];
  longint unsigned tb_poison_dead[MaxCores];

  function automatic int key_core(key_t key);
    return int'(key[LineAddrWidth+:CoreIdWidth]);
  endfunction

  function automatic void count_end(int core, end_kind_e kind, issue_note_e note, int unsigned src);
    pf_end[kind][note]++;
    pf_src[kind][src]++;
    if (kind == EndLate) tb_late[core]++;
    if (kind == EndSnooped) tb_snooped[core]++;
    if (kind == EndPoisoned) tb_poisoned[core]++;
  endfunction

  function automatic void free_held(key_t key, end_kind_e kind);
    if (held.exists(key)) begin
      bank_frees[key_core(key)][held[key].port].push_back(cycle);
      bank_held[key_core(key)][held[key].port]--;
      line_held[key[LineAddrWidth-1:0]]--;
      if (line_held[key[LineAddrWidth-1:0]] == 0) line_held.delete(key[LineAddrWidth-1:0]);
      count_end(key_core(key), kind, held[key].note, held[key].src);
      held.delete(key);
    end
  endfunction

  // Fills in flight of this key no longer install
  function automatic void kill_flights(key_t key, end_kind_e kind);
    if (!key_flights.exists(key)) return;
    foreach (flights[id]) begin
      if (flights[id].alive && make_key(flights[id].core, flights[id].addr) == key) begin
        flights[id].alive = 1'b0;
        count_end(flights[id].core, kind, flights[id].note, flights[id].src);
      end
    end
  endfunction

  // ==========================================================================
  // Recording model
  // ==========================================================================

  typedef struct {
    logic [31:0]                   tag;
    line_addr_t [SlotsPerLine-1:0] slot;
  } ring_line_t;

  typedef struct {
    line_addr_t addr;
    asid_t      asid;
    vmid_t      vmid;
    bit         maybe_dropped;
    bit         mark_after;
  } rec_t;

  seq_t cur_seq[MaxCores];
  int unsigned cur_slot[MaxCores];
  line_addr_t open_line[MaxCores][SlotsPerLine];
  seq_t first_valid_seq[MaxCores];
  int unsigned hint_depth[MaxCores];
  rec_t last_four[MaxCores][$];

  // Recent placements of each core, so that an invalidate-all can put back the records it keeps
  typedef struct {
    longint unsigned cycle;
    line_addr_t      addr;
    seq_t            seq;
    seq_t            marked_seq;
  } placed_t;

  localparam int unsigned PlacedKept = 8;
  placed_t recent_placed[MaxCores][$];
  // Records of each core placed since an invalidate-all cleared its last two, up to 2
  int unsigned fresh_records[MaxCores];
  bit inv_running;
  longint unsigned model_records[MaxCores];
  longint unsigned model_gated[MaxCores];
  longint unsigned model_dups[MaxCores];
  bit ring_check_off[MaxCores];

  // Region ends in hinted mode. A mark may be dropped, which only the global MARKS_DROPPED
  // counter shows, so the history is predicted twice: without marks (cur_seq, open_line,
  // ring_expect) and with every mark written (the marked_ copies). The ring check decides per
  // core from the counter and the marks it finds in the ring.
  longint unsigned model_marks[MaxCores];
  longint unsigned region_records[MaxCores];
  seq_t marked_seq[MaxCores];
  int unsigned marked_slot[MaxCores];
  line_addr_t marked_line[MaxCores][SlotsPerLine];
  ring_line_t ring_expect_marked[phys_addr_t];

  // Record FIFO bound, drained at a fair share of four records per cycle
  localparam int unsigned RecFifoDepth = 8;
  localparam real FifoMargin = 2.0;
  real fifo_high[MaxCores];
  longint unsigned maybe_drops[MaxCores];
  longint unsigned model_eligible[MaxCores];
  bit dup_unsure[MaxCores];
  longint unsigned model_hist_lines;
  // A history write backlog this large may stall the combiner, set from the write queue size
  int unsigned stall_lines = 56;

  // Expected ring contents, by byte address of the line
  ring_line_t ring_expect[phys_addr_t];

  // Every line recorded since the last invalidate-all
  bit vouched[line_addr_t];
  // Record pairs {a, b}: b was recorded right after a by one core
  bit succ_pair[logic [2*LineAddrWidth-1:0]];
  // Pairs with no region end between them, and lines that a region-end mark may follow
  bit plain_pair[logic [2*LineAddrWidth-1:0]];
  bit mark_follows[line_addr_t];
  // Last record of a line, for the recurrence oracle
  typedef struct {
    int unsigned core;
    seq_t        seq;
  } last_rec_t;
  last_rec_t last_rec[line_addr_t];
  // Position of every record in its core's history, and the last few positions of each line
  localparam int unsigned PlacesKept = 4;
  longint unsigned rec_count[MaxCores];
  longint unsigned rec_place[line_addr_t][$];

  // ==========================================================================
  // Index model: what the on-chip index holds, where the model can know it
  // ==========================================================================

  typedef struct {
    asid_t           asid;
    vmid_t           vmid;
    line_addr_t      succ0;
    longint unsigned formed;
    bit              sure;
  } idx_model_t;

  typedef enum int {
    IdxAbsent,
    IdxMaybe,
    IdxResident
  } idx_state_e;

  // Updates reach the array well within this many cycles of their record
  localparam longint unsigned IdxSettle = 200;

  idx_model_t idx_model[line_addr_t];
  int unsigned idx_set_fill[int unsigned];
  int unsigned idx_sets = 1024;
  bit idx_flushed;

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

  function automatic bit write_backlog();
    return model_hist_lines >= hist_lines_acked + stall_lines;
  endfunction

  // One cycle of record FIFO drain
  function automatic void fifo_drain(int num_cores);
    int unsigned busy = 0;
    real         share;
    for (int c = 0; c < num_cores; c++) if (fifo_high[c] > 0.0) busy++;
    share = (busy <= UpdLanes) ? 1.0 : real'(UpdLanes) / real'(busy);
    for (int c = 0; c < num_cores; c++)
    fifo_high[c] = (fifo_high[c] > share) ? fifo_high[c] - share : 0.0;
  endfunction

  function automatic void idx_update(rec_t entry, line_addr_t succ0, bit unsure);
    int unsigned set = int'(line_hash(entry.addr)) % idx_sets;
    idx_model_t  next;
    next.asid   = entry.asid;
    next.vmid   = entry.vmid;
    next.succ0  = succ0;
    next.formed = cycle;
    next.sure   = !unsure && sh_pin_sample && sh_sample_exp == 0 && !inv_running;
    if (idx_model.exists(entry.addr)) begin
      // Two close updates of different cores may land in either order
      if (idx_model[entry.addr].formed + IdxSettle > cycle && idx_model[entry.addr].succ0 != succ0)
        next.sure = 1'b0;
    end else begin
      if (!idx_set_fill.exists(set)) idx_set_fill[set] = 0;
      idx_set_fill[set]++;
    end
    idx_model[entry.addr] = next;
  endfunction

  // Index state of a trigger, and its first successor when resident
  function automatic idx_state_e idx_lookup(line_addr_t addr, vmid_t vmid,
                                            output line_addr_t succ0);
    idx_model_t entry;
    succ0 = '0;
    if (!idx_model.exists(addr)) return IdxAbsent;
    entry = idx_model[addr];
    succ0 = entry.succ0;
    if (entry.sure && entry.vmid == vmid && !idx_flushed && entry.formed + IdxSettle <= cycle &&
        idx_set_fill[int'(line_hash(
            addr
        ))%idx_sets] <= IndexWays)
      return IdxResident;
    if (entry.sure && entry.vmid != vmid && !idx_flushed) return IdxAbsent;
    return IdxMaybe;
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
    model_hist_lines++;
  endfunction

  function automatic void close_marked_line(int core, int unsigned filled);
    ring_line_t line;
    line.tag = marked_seq[core][31:0];
    for (int k = 0; k < SlotsPerLine; k++) begin
      line.slot[k] = (k < filled) ? marked_line[core][k] : EmptySlot;
    end
    ring_expect_marked[ring_addr(core, marked_seq[core])] = line;
    marked_seq[core]++;
    marked_slot[core] = 0;
  endfunction

  function automatic void place_marked(int core, line_addr_t value);
    marked_line[core][marked_slot[core]] = value;
    marked_slot[core]++;
    if (marked_slot[core] == SlotsPerLine) close_marked_line(core, SlotsPerLine);
  endfunction

  function automatic void model_retire(int core, line_addr_t addr, asid_t asid, vmid_t vmid);
    rec_t record;
    bit   dup = 1'b0;
    stat_retires++;
    if (addr == EmptySlot || addr == MarkSlot) return;
    if (!sh_init_done || !sh_enable || !sh_rec_enable[core] || sh_drained[core]) return;
    if (sh_mode[core] == 2'd0) return;
    if (sh_mode[core] == 2'd2 && hint_depth[core] == 0) begin
      model_gated[core]++;
      return;
    end
    model_eligible[core]++;

    // A match on a record that may have been dropped is a duplicate only if that record was kept
    foreach (last_four[core][i]) begin
      if (last_four[core][i].addr == addr) begin
        dup = 1'b1;
        if (last_four[core][i].maybe_dropped) dup_unsure[core] = 1'b1;
      end
    end
    if (dup) begin
      model_dups[core]++;
      return;
    end

    // Record FIFO
    record.addr          = addr;
    record.asid          = asid;
    record.vmid          = vmid;
    record.mark_after    = 1'b0;
    record.maybe_dropped = fifo_high[core] + FifoMargin >= real'(RecFifoDepth) || write_backlog();
    if (record.maybe_dropped) maybe_drops[core]++;
    fifo_high[core] += 1.0;
    if (fifo_high[core] > real'(RecFifoDepth)) fifo_high[core] = real'(RecFifoDepth);
    model_records[core]++;
    if (sh_mode[core] == 2'd2) region_records[core]++;
    stat_records++;

    // Successor pairs, across every record before this one that may have been dropped
    begin
      bit crossed = 1'b0;
      for (int i = last_four[core].size() - 1; i >= 0; i--) begin
        if (last_four[core][i].mark_after) crossed = 1'b1;
        succ_pair[{last_four[core][i].addr, addr}] = 1'b1;
        if (!crossed) plain_pair[{last_four[core][i].addr, addr}] = 1'b1;
        if (!last_four[core][i].maybe_dropped) break;
      end
    end

    // Update candidate for the record two back. A mark between it and its first successor
    // leaves that successor out when the mark was written, so the entry is not predicted.
    // Records from before an invalidate-all form no update with later ones.
    if (last_four[core].size() >= 2 && fresh_records[core] >= 2) begin
      rec_t older;
      rec_t middle;
      older  = last_four[core][last_four[core].size()-2];
      middle = last_four[core][last_four[core].size()-1];
      idx_update(older, middle.addr,
                 older.maybe_dropped || middle.maybe_dropped ||
                 record.maybe_dropped || maybe_drops[core] != 0 || older.mark_after);
    end
    last_four[core].push_back(record);
    if (last_four[core].size() > 4) void'(last_four[core].pop_front());
    if (fresh_records[core] < 2) fresh_records[core]++;

    // Placement in the open line
    begin
      placed_t placed;
      placed.cycle      = cycle;
      placed.addr       = addr;
      placed.seq        = cur_seq[core];
      placed.marked_seq = marked_seq[core];
      recent_placed[core].push_back(placed);
      if (recent_placed[core].size() > PlacedKept) void'(recent_placed[core].pop_front());
    end
    open_line[core][cur_slot[core]] = addr;
    begin
      last_rec_t entry;
      entry.core     = core;
      entry.seq      = cur_seq[core];
      last_rec[addr] = entry;
    end
    vouched[addr] = 1'b1;
    rec_count[core]++;
    rec_place[addr].push_back(rec_count[core] * MaxCores + longint'(core));
    if (rec_place[addr].size() > PlacesKept) void'(rec_place[addr].pop_front());
    cur_slot[core]++;
    if (cur_slot[core] == SlotsPerLine) close_line(core, SlotsPerLine);
    place_marked(core, addr);
  endfunction

  // A hint takes effect after the retires of its cycle. The end that returns the depth to zero
  // after a record writes a region-end mark, which is no record.
  function automatic void model_hint(int core, bit is_end);
    if (!is_end && hint_depth[core] == 0) region_records[core] = 0;
    if (!is_end && hint_depth[core] < 255) hint_depth[core]++;
    if (is_end && hint_depth[core] > 0) begin
      hint_depth[core]--;
      if (hint_depth[core] == 0 && region_records[core] != 0 && sh_mode[core] == 2'd2 &&
          sh_init_done && sh_enable && sh_rec_enable[core] && !sh_drained[core]) begin
        model_marks[core]++;
        for (int i = last_four[core].size() - 1; i >= 0; i--) begin
          last_four[core][i].mark_after = 1'b1;
          mark_follows[last_four[core][i].addr] = 1'b1;
          if (!last_four[core][i].maybe_dropped) break;
        end
        place_marked(core, MarkSlot);
      end
      if (hint_depth[core] == 0) region_records[core] = 0;
    end
  endfunction

  // Oracle: a miss on a line still in some core's history window
  function automatic bit recurring(line_addr_t addr);
    if (!last_rec.exists(addr)) return 1'b0;
    return in_window(last_rec[addr].core, last_rec[addr].seq);
  endfunction

  // Records from line from to line to in one core's history, 0 when no recent history holds
  // them in that order within OriginReach
  function automatic int unsigned history_distance(line_addr_t from, line_addr_t to);
    int unsigned best = 0;
    if (!rec_place.exists(from) || !rec_place.exists(to)) return 0;
    foreach (rec_place[from][i]) begin
      foreach (rec_place[to][j]) begin
        longint unsigned a = rec_place[from][i];
        longint unsigned b = rec_place[to][j];
        if (a % MaxCores == b % MaxCores && b > a && (b - a) / MaxCores <= OriginReach) begin
          if (best == 0 || int'((b - a) / MaxCores) < best) best = int'((b - a) / MaxCores);
        end
      end
    end
    return best;
  endfunction

  function automatic int unsigned origin_code(trig_kind_e kind, int unsigned position);
    int unsigned bucket;
    if (position <= 2) bucket = (position == 0) ? 0 : position - 1;
    else if (position <= 4) bucket = 2;
    else if (position <= 8) bucket = 3;
    else bucket = 4;
    return int'(kind) * PosBuckets + bucket;
  endfunction

  // ==========================================================================
  // Stream reach: lines a stream of a core may hold, seen from the ports
  // ==========================================================================

  // An address stays matchable from the moment its stream holds it until its request is valid or
  // dropped, taken and skipped addresses included, and a lookup on it is a late match, not a
  // trigger. Takes, drops and skips are not visible at the ports, so every line that a recorded
  // history places within StreamReach records after one of the core's last StreamLookups lookups
  // may be held. Each stream started by an index hit matches lookups handshaked from StartMatch
  // cycles after its trigger on.
  localparam int unsigned StreamLookups = 8;
  localparam int unsigned StreamReach = OriginReach;
  localparam longint unsigned StartMatch = 4;
  // The first history line is back, or its stream killed, within the read latency bound of 80
  // cycles plus the request path of about 16. The margin covers the second figure.
  localparam longint unsigned FirstLineWait = 128;

  typedef struct {
    line_addr_t      addr;
    longint unsigned cycle;
    bit              start;
  } stream_lookup_t;

  typedef struct {
    line_addr_t      addr;
    longint unsigned cycle;
    bit              confirmed;
  } stream_start_t;

  stream_lookup_t stream_lookups[MaxCores][$];
  stream_start_t stream_starts[MaxCores][$];

  function automatic bit stream_reaches(line_addr_t from, line_addr_t to);
    int unsigned distance = history_distance(from, to);
    return distance != 0 && distance <= StreamReach;
  endfunction

  // A lookup of line addr by core c, handshaked in cycle now, may be a late match
  function automatic bit stream_may_hold(int core, line_addr_t addr, longint unsigned now);
    foreach (stream_lookups[core][i]) begin
      if (stream_lookups[core][i].start && stream_lookups[core][i].cycle + StartMatch > now)
        continue;
      if (stream_reaches(stream_lookups[core][i].addr, addr)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A confirmed stream of the core may still wait for its first history line, so a further
  // index hit may be refused
  function automatic bit stream_start_blocked(int core, longint unsigned now);
    while (stream_starts[core].size() != 0 && stream_starts[core][0].cycle + FirstLineWait < now)
    void'(stream_starts[core].pop_front());
    foreach (stream_starts[core][i]) if (stream_starts[core][i].confirmed) return 1'b1;
    return 1'b0;
  endfunction

  // Every lookup of the core confirms the recent starts whose history reaches its line
  function automatic void stream_note_lookup(int core, line_addr_t addr, longint unsigned now,
                                             bit start);
    stream_lookup_t entry;
    foreach (stream_starts[core][i]) begin
      if (stream_starts[core][i].cycle + StartMatch <= now &&
          (stream_starts[core][i].addr == addr || stream_reaches(stream_starts[core][i].addr, addr)))
        stream_starts[core][i].confirmed = 1'b1;
    end
    if (start) begin
      stream_start_t begun;
      begun.addr      = addr;
      begun.cycle     = now;
      begun.confirmed = 1'b0;
      stream_starts[core].push_back(begun);
    end
    entry.addr  = addr;
    entry.cycle = now;
    entry.start = start;
    stream_lookups[core].push_back(entry);
    if (stream_lookups[core].size() > StreamLookups) void'(stream_lookups[core].pop_front());
  endfunction

  function automatic void stream_clear();
    for (int c = 0; c < MaxCores; c++) begin
      stream_lookups[c].delete();
      stream_starts[c].delete();
    end
  endfunction

  // ==========================================================================
  // Maintenance and reset hooks
  // ==========================================================================

  function automatic void model_reset();
    foreach (flights[id]) begin
      if (flights[id].alive) begin
        pf_end[EndDropped][flights[id].note]++;
        pf_src[EndDropped][flights[id].src]++;
      end
    end
    foreach (held[key]) begin
      pf_end[EndDropped][held[key].note]++;
      pf_src[EndDropped][held[key].src]++;
    end
    flights.delete();
    key_flights.delete();
    line_flights.delete();
    line_held.delete();
    held.delete();
    last_lookup.delete();
    last_lookup_miss.delete();
    ring_expect.delete();
    ring_expect_marked.delete();
    for (int c = 0; c < MaxCores; c++) begin
      for (int p = 0; p < NumLlcPorts; p++) begin
        bank_flights[c][p] = 0;
        bank_held[c][p]    = 0;
        bank_full_at[c][p] = 0;
        bank_frees[c][p].delete();
      end
      tb_late[c]         = 0;
      tb_snooped[c]      = 0;
      tb_poisoned[c]     = 0;
      tb_poison_dead[c]  = 0;
      model_records[c]   = 0;
      model_dups[c]      = 0;
      model_gated[c]     = 0;
      model_marks[c]     = 0;
      region_records[c]  = 0;
      marked_seq[c]      = '0;
      marked_slot[c]     = 0;
      cur_seq[c]         = '0;
      cur_slot[c]        = 0;
      first_valid_seq[c] = '0;
      hint_depth[c]      = 0;
      last_four[c].delete();
      recent_placed[c].delete();
      fresh_records[c]  = 2;
      fifo_high[c]      = 0.0;
      maybe_drops[c]    = 0;
      model_eligible[c] = 0;
      dup_unsure[c]     = 1'b0;
      sh_drained[c]     = 1'b0;
      sh_rec_enable[c]  = 1'b0;
      sh_pf_enable[c]   = 1'b0;
      sh_mode[c]        = 2'd0;
      sh_ring_log2[c]   = 10;
      sh_ring_base[c]   = '0;
    end
    model_hist_lines = 0;
    inv_running      = 1'b0;
    stream_clear();
    idx_model.delete();
    idx_set_fill.delete();
    idx_flushed   = 1'b0;
    sh_enable     = 1'b0;
    sh_init_done  = 1'b0;
    sh_pin_sample = 1'b1;
    sh_sample_exp = 2;
    sh_maint_busy = 1'b0;
    sh_table_base = '0;
    sh_table_log2 = 0;
  endfunction

  // Fills in flight are discarded
  function automatic void drop_flights();
    foreach (flights[id]) begin
      if (flights[id].alive) begin
        pf_end[EndDropped][flights[id].note]++;
        pf_src[EndDropped][flights[id].src]++;
      end
      flights[id].alive = 1'b0;
    end
  endfunction

  function automatic void drop_held();
    foreach (held[key]) begin
      pf_end[EndDropped][held[key].note]++;
      pf_src[EndDropped][held[key].src]++;
    end
    held.delete();
    line_held.delete();
    for (int c = 0; c < MaxCores; c++) begin
      for (int p = 0; p < NumLlcPorts; p++) bank_held[c][p] = 0;
    end
  endfunction

  // Invalidate-all whose MAINT_CMD write completed in cycle write_cycle, applied after the
  // events of that cycle. Buffer lines and fills end, and the open lines are discarded with the
  // records handshaked up to write_cycle-2. The records of write_cycle-1 and write_cycle, which
  // the model has already placed, are taken back and placed again from slot 0 under the kept
  // sequence number. Lines they completed are taken out of the expected ring, which assumes
  // that the ring has not wrapped over them. The last two records of every core are cleared
  // with the open line, so only the taken-back records can pair with later ones in an update.
  // Updates formed until the command is seen done may meet the on-chip clear.
  function automatic void model_inv_all_start(longint unsigned write_cycle);
    drop_flights();
    drop_held();
    inv_running = 1'b1;
    for (int c = 0; c < MaxCores; c++) begin
      placed_t kept[$];
      foreach (recent_placed[c][i]) begin
        if (recent_placed[c][i].cycle + 1 >= write_cycle) kept.push_back(recent_placed[c][i]);
      end
      fresh_records[c] = (kept.size() < 2) ? kept.size() : 2;
      if (kept.size() != 0) begin
        while (cur_seq[c] > kept[0].seq) begin
          cur_seq[c]--;
          ring_expect.delete(ring_addr(c, cur_seq[c]));
          model_hist_lines--;
        end
        while (marked_seq[c] > kept[0].marked_seq) begin
          marked_seq[c]--;
          ring_expect_marked.delete(ring_addr(c, marked_seq[c]));
        end
      end
      cur_slot[c]    = 0;
      marked_slot[c] = 0;
      recent_placed[c].delete();
      foreach (kept[i]) begin
        placed_t placed;
        placed            = kept[i];
        placed.seq        = cur_seq[c];
        placed.marked_seq = marked_seq[c];
        recent_placed[c].push_back(placed);
        open_line[c][cur_slot[c]] = kept[i].addr;
        if (last_rec.exists(kept[i].addr) && last_rec[kept[i].addr].core == c)
          last_rec[kept[i].addr].seq = cur_seq[c];
        cur_slot[c]++;
        if (cur_slot[c] == SlotsPerLine) close_line(c, SlotsPerLine);
        place_marked(c, kept[i].addr);
      end
    end
    stream_clear();
    plain_pair.delete();
    mark_follows.delete();
    idx_model.delete();
    idx_set_fill.delete();
    idx_flushed = 1'b0;
  endfunction

  // One cycle later: the line of an LLC request valid in write_cycle+1 turns pending-drop, and
  // the history vouches only for the records kept and placed since
  function automatic void model_inv_all_next();
    drop_flights();
    vouched.delete();
    for (int c = 0; c < MaxCores; c++) begin
      foreach (recent_placed[c][i]) vouched[recent_placed[c][i].addr] = 1'b1;
    end
  endfunction

  // A flush clears matching entries, and the in-memory table may bring them back
  function automatic void model_flush_start();
    idx_flushed = 1'b1;
  endfunction

  function automatic void model_inv_all_done();
    drop_held();
    inv_running  = 1'b0;
    sh_init_done = 1'b1;
  endfunction

  function automatic void model_drain(int core);
    if (cur_slot[core] != 0) close_line(core, cur_slot[core]);
    if (marked_slot[core] != 0) close_marked_line(core, marked_slot[core]);
    sh_drained[core] = 1'b1;
  endfunction

  // Lines written before a ring-register write or a re-enable are stale. A drained core stays
  // drained until a CORE_CTRL write with rec_enable set.
  function automatic void model_ring_written(int core);
    first_valid_seq[core] = cur_seq[core];
  endfunction

  function automatic void model_drain_release(int core);
    sh_drained[core] = 1'b0;
  endfunction

endpackage
