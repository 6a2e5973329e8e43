// ============================================================================
// tb_pkg.sv : Top-level testbench shared state and models
// ============================================================================

package tb_pkg;
  import dpf_pkg::*;

  // ==========================================================================
  // Run control
  // ==========================================================================

  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned max_errors = 20;
  string test_name = "";

  function automatic void tb_error(string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
    if (errors >= max_errors) begin
      $display("[%0d] too many errors, stopping", cycle);
      $fatal(1, "TEST FAILED");
    end
  endfunction

  function automatic void tb_info(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  // Seeded generator, one stream per user
  function automatic int unsigned rand_range(int unsigned lo, int unsigned hi);
    if (hi <= lo) return lo;
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // ==========================================================================
  // Data memory of the home node
  // ==========================================================================

  line_data_t data_mem[line_addr_t];

  function automatic line_data_t data_init(line_addr_t addr);
    line_data_t value;
    for (int word = 0; word < 16; word++) begin
      value[word*32+:32] = addr[31:0] ^ {addr[39:32], 24'h0} ^ (32'h9E37_79B9 * (word + 1));
    end
    return value;
  endfunction

  function automatic line_data_t data_read(line_addr_t addr);
    if (data_mem.exists(addr)) return data_mem[addr];
    return data_init(addr);
  endfunction

  function automatic void data_write(line_addr_t addr, line_data_t value);
    data_mem[addr] = value;
  endfunction

  function automatic line_data_t data_random();
    line_data_t value;
    for (int word = 0; word < 16; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  // ==========================================================================
  // AXI memory image, one entry per 32-byte beat
  // ==========================================================================

  typedef logic [PhysAddrWidth-6:0] beat_addr_t;

  axi_data_t axi_mem[beat_addr_t];
  int unsigned axi_fill_seed = 32'h5eed_0001;

  function automatic axi_data_t axi_init(beat_addr_t beat);
    axi_data_t value;
    for (int word = 0; word < 8; word++) begin
      value[word*32+:32] = (beat[31:0] * 32'h85EB_CA6B) ^ (axi_fill_seed + word * 32'h27D4_EB2F);
    end
    return value;
  endfunction

  function automatic axi_data_t axi_read_beat(beat_addr_t beat);
    if (axi_mem.exists(beat)) return axi_mem[beat];
    return axi_init(beat);
  endfunction

  function automatic void axi_write_beat(beat_addr_t beat, axi_data_t data, axi_strb_t strb);
    axi_data_t value = axi_read_beat(beat);
    for (int b = 0; b < AxiStrbWidth; b++) if (strb[b]) value[b*8+:8] = data[b*8+:8];
    axi_mem[beat] = value;
  endfunction

  function automatic logic [511:0] axi_read_line(phys_addr_t addr);
    beat_addr_t beat = beat_addr_t'(addr >> 5);
    return {axi_read_beat(beat + 1), axi_read_beat(beat)};
  endfunction

  // Error injection, an address range answered with a fixed response
  typedef struct {
    phys_addr_t lo;
    phys_addr_t hi;
    logic [1:0] resp;
    bit         on_read;
    bit         on_write;
  } err_range_t;

  err_range_t err_ranges[$];
  int unsigned axi_err_next_reads = 0;  // next N reads fail with SLVERR
  int unsigned axi_err_next_writes = 0;  // next N writes fail with SLVERR

  function automatic logic [1:0] axi_error_for(phys_addr_t addr, int unsigned beats, bit is_write);
    phys_addr_t last = addr + phys_addr_t'(beats * 32 - 1);
    foreach (err_ranges[i]) begin
      if ((is_write ? err_ranges[i].on_write : err_ranges[i].on_read) &&
          !(last < err_ranges[i].lo || addr > err_ranges[i].hi))
        return err_ranges[i].resp;
    end
    if (is_write && axi_err_next_writes > 0) begin
      axi_err_next_writes--;
      return AxiRespSlvErr;
    end
    if (!is_write && axi_err_next_reads > 0) begin
      axi_err_next_reads--;
      return AxiRespSlvErr;
    end
    return AxiRespOkay;
  endfunction

  // ==========================================================================
  // Peer knobs, set by tests
  // ==========================================================================

  // AXI memory
  int unsigned axi_aw_ready_pct = 70;
  int unsigned axi_w_ready_pct = 70;
  int unsigned axi_ar_ready_pct = 70;
  int unsigned axi_b_lat_min = 4;
  int unsigned axi_b_lat_max = 40;
  int unsigned axi_r_lat_min = 4;
  int unsigned axi_r_lat_max = 40;
  int unsigned axi_r_gap_pct = 20;  // idle cycles between R beats

  // LLC, with the credits each port has spent and not regained
  int unsigned llc_spent[NumLlcPorts];
  int unsigned llc_lat_min = 40;
  int unsigned llc_lat_max = 60;
  // Cycles between serving a read and landing its response
  int unsigned llc_serve_lead_min = 0;
  int unsigned llc_serve_lead_max = 3;
  int unsigned llc_credit_pct = 100;  // chance an owed credit returns this cycle
  // A nonzero maximum owes each credit this many cycles after its request, not when it is served
  int unsigned llc_credit_lag_min = 0;
  int unsigned llc_credit_lag_max = 0;
  int unsigned llc_poison_pct = 0;

  // Core demand path, a buffer miss fetches the line itself
  int unsigned demand_lat_min = 40;
  int unsigned demand_lat_max = 60;

  // ==========================================================================
  // Home node operations
  // ==========================================================================

  typedef struct {
    line_addr_t addr;
    core_mask_t mask;
    bit         is_write;
    line_data_t value;
  } snoop_op_t;

  snoop_op_t snoop_q[$];
  // Every core whose buffer may hold a line, set by each LLC request
  core_mask_t sharers[line_addr_t];
  // Lines between snoop handshake and write applied
  int unsigned write_pending[line_addr_t];

  // Ownership request by an agent or a core: snoop, then the write
  function automatic void home_write(line_addr_t addr, line_data_t value, core_mask_t extra);
    snoop_op_t op;
    op.addr     = addr;
    op.mask     = extra | (sharers.exists(addr) ? sharers[addr] : '0);
    op.is_write = 1'b1;
    op.value    = value;
    snoop_q.push_back(op);
  endfunction

  function automatic void home_snoop(line_addr_t addr, core_mask_t mask);
    snoop_op_t op;
    op.addr     = addr;
    op.mask     = mask;
    op.is_write = 1'b0;
    op.value    = '0;
    snoop_q.push_back(op);
  endfunction

  // ==========================================================================
  // Core operations
  // ==========================================================================

  typedef enum int {
    OpAccess,      // L1 miss: lookup, then demand fetch on a buffer miss, then retire
    OpRetire,      // retire only
    OpLookup,      // lookup only, no retire
    OpHintBegin,
    OpHintEnd,
    OpIdle,
    OpStore,       // ownership request and write of the line
    OpAccessFast,  // lookup and retire in one cycle, no wait for the answer
    OpL1Hit        // load that hits the core's L1, nothing at the ports
  } core_op_e;

  typedef struct {
    core_op_e        kind;
    line_addr_t      addr;
    asid_t           asid;
    vmid_t           vmid;
    bit              dep;    // waits for the previous access data
    int unsigned     count;
    int unsigned     piece;
    longint unsigned seq;
  } core_op_t;

  core_op_t core_q[MaxCores][$];
  int unsigned core_busy[MaxCores];

  // ==========================================================================
  // Trace records for the unused-prefetch breakdown
  // ==========================================================================

  typedef logic [CoreIdWidth+LineAddrWidth-1:0] line_key_t;

  // One generated walk, with the index range of its lines within its structure
  typedef struct {
    int unsigned family;
    int unsigned major;
    int unsigned first;
    int unsigned last;
  } piece_t;

  typedef struct {
    int unsigned family;
    int unsigned major;
    int unsigned minor;
  } origin_t;

  piece_t pieces[int unsigned];
  origin_t origin[line_addr_t];
  int unsigned cur_piece;
  int unsigned core_piece[MaxCores];
  int unsigned core_prev_piece[MaxCores];
  longint unsigned push_seq[MaxCores];
  longint unsigned pop_seq[MaxCores];
  // Queue positions of every future access of a core to a line
  longint unsigned future_at[line_key_t][$];

  function automatic void new_piece(int unsigned family, int unsigned major, int unsigned first,
                                    int unsigned last);
    piece_t piece;
    piece.family = family;
    piece.major  = major;
    piece.first  = first;
    piece.last   = last;
    cur_piece++;
    pieces[cur_piece] = piece;
  endfunction

  function automatic void push_op(int core, core_op_e kind, line_addr_t addr, asid_t asid,
                                  vmid_t vmid, bit dep, int unsigned count);
    core_op_t op;
    op.kind  = kind;
    op.addr  = addr;
    op.asid  = asid;
    op.vmid  = vmid;
    op.dep   = dep;
    op.count = count;
    op.piece = cur_piece;
    op.seq   = 0;
    if (kind == OpAccess || kind == OpLookup || kind == OpAccessFast) begin
      push_seq[core]++;
      op.seq = push_seq[core];
      future_at[{core_id_t'(core), addr}].push_back(op.seq);
    end
    core_q[core].push_back(op);
  endfunction

  // The core takes an access from its queue
  function automatic void pop_access(int core, core_op_t op);
    line_key_t key = {core_id_t'(core), op.addr};
    pop_seq[core] = op.seq;
    while (future_at.exists(
        key
    ) && future_at[key].size() != 0 && future_at[key][0] <= op.seq)
    void'(future_at[key].pop_front());
    if (future_at.exists(key) && future_at[key].size() == 0) future_at.delete(key);
    if (op.piece != core_piece[core]) begin
      core_prev_piece[core] = core_piece[core];
      core_piece[core]      = op.piece;
    end
  endfunction

  // Cycles after a reset release, numbered from cycle 0, which ends with the first edge that
  // samples rst_ni high (interface specification, section 7)
  localparam int unsigned FirstAcceptCycle = 3;
  localparam int unsigned FirstApbSetupCycle = 2;
  localparam int unsigned FirstApbCycle = 4;

  // Accesses of a core within this many positions count as its next demand misses
  localparam int unsigned DemandHorizon = 32;

  function automatic bit demanded_soon(int core, line_addr_t addr);
    line_key_t key = {core_id_t'(core), addr};
    if (!future_at.exists(key)) return 1'b0;
    foreach (future_at[key][i]) begin
      if (future_at[key][i] > pop_seq[core])
        return future_at[key][i] <= pop_seq[core] + DemandHorizon;
    end
    return 1'b0;
  endfunction

  function automatic bit overrun_of(int unsigned piece_id, line_addr_t addr);
    if (!pieces.exists(piece_id) || !origin.exists(addr)) return 1'b0;
    return origin[addr].family == pieces[piece_id].family &&
           origin[addr].major == pieces[piece_id].major && origin[addr].minor > pieces[piece_id].last;
  endfunction

  function automatic bit cores_idle(int num_cores);
    for (int c = 0; c < num_cores; c++) begin
      if (core_q[c].size() != 0 || core_busy[c] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [15:0] RegId = 16'h000;
  localparam logic [15:0] RegBuild = 16'h004;
  localparam logic [15:0] RegCtrl = 16'h008;
  localparam logic [15:0] RegTableBaseLo = 16'h010;
  localparam logic [15:0] RegTableBaseHi = 16'h014;
  localparam logic [15:0] RegTableSize = 16'h018;
  localparam logic [15:0] RegThrottle = 16'h020;
  localparam logic [15:0] RegThrLimits = 16'h024;
  localparam logic [15:0] RegMaintCmd = 16'h030;
  localparam logic [15:0] RegMaintArg = 16'h034;
  localparam logic [15:0] RegMaintStatus = 16'h038;
  localparam logic [15:0] RegErrStatus = 16'h040;
  localparam logic [15:0] RegErrAddrLo = 16'h044;
  localparam logic [15:0] RegErrAddrHi = 16'h048;
  localparam logic [15:0] RegIrqEnable = 16'h050;
  localparam logic [15:0] RegIrqStatus = 16'h054;
  localparam logic [15:0] RegUpdSampled = 16'h100;
  localparam logic [15:0] RegUpdDropped = 16'h104;
  localparam logic [15:0] RegMerges = 16'h108;
  localparam logic [15:0] RegFills = 16'h10C;
  localparam logic [15:0] RegFillsDropped = 16'h110;
  localparam logic [15:0] RegVictimsWr = 16'h114;
  localparam logic [15:0] RegVictimsDrop = 16'h118;
  localparam logic [15:0] RegStrayOrError = 16'h11C;
  localparam logic [15:0] RegMarksDropped = 16'h120;
  localparam int unsigned GlobalCounters = 9;

  localparam logic [15:0] CoreBase = 16'h1000;
  localparam logic [15:0] CoreStride = 16'h0100;
  localparam logic [15:0] CoreCtrl = 16'h00;
  localparam logic [15:0] CoreRingBaseLo = 16'h04;
  localparam logic [15:0] CoreRingBaseHi = 16'h08;
  localparam logic [15:0] CoreRingSize = 16'h0C;
  localparam logic [15:0] CoreStatus = 16'h10;
  localparam logic [15:0] CntRecords = 16'h40;
  localparam logic [15:0] CntRecDropped = 16'h44;
  localparam logic [15:0] CntDuplicates = 16'h48;
  localparam logic [15:0] CntGated = 16'h4C;
  localparam logic [15:0] CntTriggers = 16'h50;
  localparam logic [15:0] CntRefused = 16'h54;
  localparam logic [15:0] CntIndexHits = 16'h58;
  localparam logic [15:0] CntIssued = 16'h5C;
  localparam logic [15:0] CntUsed = 16'h60;
  localparam logic [15:0] CntLate = 16'h64;
  localparam logic [15:0] CntEvicted = 16'h68;
  localparam logic [15:0] CntSnooped = 16'h6C;
  localparam logic [15:0] CntPoisoned = 16'h70;
  localparam logic [15:0] CntStarted = 16'h74;
  localparam logic [15:0] CntKilled = 16'h78;
  localparam logic [15:0] CntFiltInflight = 16'h7C;
  localparam logic [15:0] CntFiltHeld = 16'h80;
  localparam logic [15:0] CntFiltRecent = 16'h84;
  localparam logic [15:0] CntFiltDemand = 16'h88;
  localparam logic [15:0] CntHistStarved = 16'h8C;

  localparam int unsigned CoreCounters = 20;

  function automatic logic [15:0] core_reg(int core, logic [15:0] offset);
    return CoreBase + CoreStride * 16'(core) + offset;
  endfunction

  localparam logic [31:0] IdValue = 32'h4450_4631;

  // Maintenance operations and status bits
  localparam int unsigned OpInvAll = 1;
  localparam int unsigned OpFlushAsid = 2;
  localparam int unsigned OpFlushVmid = 3;
  localparam int unsigned OpFlushBoth = 4;
  localparam int unsigned OpDrain = 5;
  localparam int unsigned StBusy = 0;
  localparam int unsigned StDone = 1;
  localparam int unsigned StRejected = 2;
  localparam int unsigned StInitDone = 3;

  // ==========================================================================
  // Register shadow seen by the reference model
  // ==========================================================================

  bit sh_enable;
  bit sh_init_done;
  bit sh_pin_sample;
  int unsigned sh_sample_exp;
  bit sh_maint_busy;
  logic [1:0] sh_mode[MaxCores];
  bit sh_pf_enable[MaxCores];
  bit sh_rec_enable[MaxCores];
  bit sh_drained[MaxCores];
  phys_addr_t sh_ring_base[MaxCores];
  int unsigned sh_ring_log2[MaxCores];
  phys_addr_t sh_table_base;
  int unsigned sh_table_log2;

  // ==========================================================================
  // Statistics
  // ==========================================================================

  longint unsigned stat_lookups;
  longint unsigned stat_hits;
  longint unsigned stat_issued;
  longint unsigned stat_recurring;
  longint unsigned stat_recurring_hits;
  longint unsigned stat_snoops;
  longint unsigned stat_poisoned;
  longint unsigned stat_retires;
  longint unsigned stat_records;
  int unsigned lat_max;
  longint unsigned lat_count;
  int unsigned lat_hist[32];

  // Metadata traffic seen by the AXI memory
  longint unsigned hist_lines_acked;
  longint unsigned table_writes_ok;
  longint unsigned table_reads;
  longint unsigned table_writes_maint;
  longint unsigned axi_error_txns;
  longint unsigned llc_strays;

endpackage
