// ============================================================================
// tb_idx_model_pkg.sv : Reference model of the on-chip index sets
// ============================================================================

package tb_idx_model_pkg;
  import dpf_pkg::*;

  // Active flush as seen by the model
  typedef struct {
    bit    active;
    bit    use_asid;
    bit    use_vmid;
    asid_t asid;
    vmid_t vmid;
  } flush_state_t;

  // Sets as recency lists, front is most recently used
  class idx_model #(
    parameter int unsigned Sets = 1024
  );
    idx_entry_t   set_q  [Sets] [$];
    idx_entry_t   victims[   $];
    flush_state_t flush;

    function new();
      clear_all();
      flush.active = 0;
    endfunction

    static function int unsigned set_of(line_addr_t addr);
      hash_t h;
      h = line_hash(addr);
      return int'(h) % Sets;
    endfunction

    function bit flush_match(asid_t asid, vmid_t vmid);
      if (!flush.active || !(flush.use_asid || flush.use_vmid)) return 0;
      if (flush.use_asid && asid != flush.asid) return 0;
      if (flush.use_vmid && vmid != flush.vmid) return 0;
      return 1;
    endfunction

    function void clear_all();
      for (int s = 0; s < Sets; s++) set_q[s].delete();
    endfunction

    function int find(int unsigned set, line_addr_t addr, vmid_t vmid);
      foreach (set_q[set][i]) begin
        if (set_q[set][i].addr == addr && set_q[set][i].vmid == vmid) return i;
      end
      return -1;
    endfunction

    // Lookup without the recency change
    function bit lookup(line_addr_t addr, vmid_t vmid, output idx_entry_t entry);
      int unsigned set;
      int          way;
      set   = set_of(addr);
      way   = find(set, addr, vmid);
      entry = '0;
      if (way < 0) return 0;
      if (flush_match(set_q[set][way].asid, set_q[set][way].vmid)) return 0;
      entry = set_q[set][way];
      return 1;
    endfunction

    function void touch(line_addr_t addr, vmid_t vmid);
      int unsigned set;
      int          way;
      idx_entry_t  entry;
      set = set_of(addr);
      way = find(set, addr, vmid);
      if (way < 0) return;
      entry = set_q[set][way];
      set_q[set].delete(way);
      set_q[set].push_front(entry);
    endfunction

    // Place a new entry, the LRU entry leaves a full set
    function void insert(idx_entry_t entry);
      int unsigned set;
      idx_entry_t  old;
      set = set_of(entry.addr);
      if (set_q[set].size() == IndexWays) begin
        old = set_q[set].pop_back();
        if (old.dirty) victims.push_back(old);
      end
      set_q[set].push_front(entry);
    endfunction

    function void update(upd_cand_t cand);
      idx_entry_t  entry;
      int unsigned set;
      int          way;
      if (flush_match(cand.asid, cand.vmid)) return;
      entry.valid      = 1;
      entry.dirty      = 1;
      entry.addr       = cand.addr;
      entry.asid       = cand.asid;
      entry.vmid       = cand.vmid;
      entry.ptr        = cand.ptr;
      entry.succ_count = cand.succ_count;
      entry.succ0      = cand.succ0;
      entry.succ1      = cand.succ1;
      set              = set_of(cand.addr);
      way              = find(set, cand.addr, cand.vmid);
      if (way >= 0) begin
        set_q[set].delete(way);
        set_q[set].push_front(entry);
      end else begin
        insert(entry);
      end
    endfunction

    // Returns 1 when the install is written and starts a stream
    function bit install(idx_entry_t entry);
      int unsigned set;
      entry.valid = 1;
      entry.dirty = 0;
      if (flush_match(entry.asid, entry.vmid)) return 0;
      set = set_of(entry.addr);
      if (find(set, entry.addr, entry.vmid) >= 0) return 0;
      insert(entry);
      return 1;
    endfunction

    function void flush_walk();
      for (int s = 0; s < Sets; s++) begin
        for (int i = set_q[s].size() - 1; i >= 0; i--) begin
          if (flush_match(set_q[s][i].asid, set_q[s][i].vmid)) set_q[s].delete(i);
        end
      end
    endfunction

    function int unsigned occupancy(int unsigned set);
      return set_q[set].size();
    endfunction
  endclass

endpackage
