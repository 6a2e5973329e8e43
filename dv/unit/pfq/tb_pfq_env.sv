// ============================================================================
// tb_pfq_env.sv : Buffer and LLC models, reference model, pfq tests
// ============================================================================

module tb_pfq_env
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg     = DefaultCfg,
  parameter string    EnvName = "default"
) ();

  localparam int NumCores = Cfg.NumCores;
  localparam int BankLines = Cfg.PbufLines / 2;
  localparam int Entries = Cfg.InflightMax;
  localparam int Credits = Cfg.LlcCredits;
  localparam int FltSets = Cfg.FilterSets;
  localparam int FltWays = Cfg.FilterWays;
  localparam int FltSetBits = $clog2(Cfg.FilterSets);
  localparam int FltFold = FltSetBits + Cfg.FilterTagWidth;
  localparam int ClockPeriod = 10;

  // Arbiter resource rules
  localparam int InflightSpare = 4;
  localparam int LineSpare = 1;
  localparam int CreditSpare = 1;
  localparam int MatchFold = 16;

  // Drop reasons, first match counted
  localparam int FiltInflight = 0;
  localparam int FiltHeld = 1;
  localparam int FiltRecent = 2;
  localparam int FiltDemand = 3;
  localparam int FiltReasons = 4;

  // Model line states
  localparam int LineInvalid = 0;
  localparam int LinePending = 1;
  localparam int LineValid = 2;
  localparam int LineBlocked = 3;
  localparam int LinePendingDrop = 4;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  bit                                                      active;
  logic                                                    clk;
  logic                                                    rst_ni;

  maint_t                                                  maint;
  head_cand_t      [       TrigLanes-1:0]                  head;
  pf_cand_t        [        NumCores-1:0]                  cand;
  logic            [        NumCores-1:0]                  cand_ready;
  logic            [        NumCores-1:0]                  cand_turn;
  pf_event_t       [        NumCores-1:0]                  cand_drop;
  pf_event_t       [       TrigLanes-1:0]                  head_drop;
  rsv_req_t        [       TrigLanes-1:0]                  rsv_req;
  logic            [       TrigLanes-1:0]                  rsv_gnt;
  lookup_req_t     [        NumCores-1:0]                  lookup_req;
  logic                                                    port_ready;
  pbuf_lookup_t    [        NumCores-1:0]                  lookup;
  line_addr_t      [        NumCores-1:0][ PbufProbes-1:0] probe_addr;
  logic            [        NumCores-1:0][ PbufProbes-1:0] probe_hit;
  pbuf_idx_t       [        NumCores-1:0][NumLlcPorts-1:0] pbuf_free;
  pbuf_alloc_t     [        NumCores-1:0][NumLlcPorts-1:0] alloc;
  pbuf_idx_t       [        NumCores-1:0][NumLlcPorts-1:0] alloc_line;
  pbuf_fill_t      [        NumCores-1:0][NumLlcPorts-1:0] fill;
  pfq_fill_t       [        NumCores-1:0][NumLlcPorts-1:0] fill_ctrl;
  line_data_t      [     NumLlcPorts-1:0]                  fill_data;
  stream_realloc_t [StreamAllocLanes-1:0]                  realloc;
  logic            [  Cfg.NumStreams-1:0]                  stream_kill;
  llc_req_t        [     NumLlcPorts-1:0]                  llc_req;
  llc_rsp_t        [     NumLlcPorts-1:0]                  llc_rsp;
  pfq_core_cnt_t   [        NumCores-1:0]                  cnt;
  err_cnt_t                                                err_cnt;

  dpf_pfq #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_ni),
    .maint_i     (maint),
    .head_i      (head),
    .cand_i      (cand),
    .cand_ready_o(cand_ready),
    .cand_turn_o (cand_turn),
    .cand_drop_o (cand_drop),
    .head_drop_o (head_drop),
    .rsv_req_i   (rsv_req),
    .rsv_gnt_o   (rsv_gnt),
    .lookup_req_i(lookup_req),
    .port_ready_i(port_ready),
    .lookup_i    (lookup),
    .probe_addr_o(probe_addr),
    .probe_hit_i (probe_hit),
    .pbuf_free_i (pbuf_free),
    .alloc_o     (alloc),
    .alloc_line_i(alloc_line),
    .fill_o      (fill_ctrl),
    .fill_data_o (fill_data),
    .realloc_i   (realloc),
    .kill_i      (stream_kill),
    .llc_req_o   (llc_req),
    .llc_rsp_i   (llc_rsp),
    .cnt_o       (cnt),
    .err_cnt_o   (err_cnt)
  );

  // Fill data per port
  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      for (int p = 0; p < NumLlcPorts; p++) begin
        fill[c][p] = '{
            valid: fill_ctrl[c][p].valid,
            line: fill_ctrl[c][p].line,
            inflight: fill_ctrl[c][p].inflight,
            poison: fill_ctrl[c][p].poison,
            data: fill_data[p]
        };
      end
    end
  end

  initial begin
    string cfg_name;
    if (!$value$plusargs("CFG=%s", cfg_name)) begin
      cfg_name = "default";
    end
    active = (cfg_name == EnvName);
    clk    = 1'b0;
    rst_ni = 1'b0;
    if (active) begin
      forever #(ClockPeriod / 2) clk = ~clk;
    end
  end

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  int cyc;
  bit debug;
  int errors;
  int max_cycles;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR %s cycle %0d: %s", EnvName, cyc, msg);
    if (errors >= 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // Cycle watchdog
  always @(posedge clk) begin
    if (active && cyc > max_cycles) begin
      $fatal(1, "watchdog: %0d cycles exceeded", max_cycles);
    end
  end

  typedef struct {
    int         cyc;
    int         port;
    int         core;
    line_addr_t addr;
    int         id;
    bit         head;
  } issue_log_t;

  typedef struct {
    int cyc;
    bit head;
    int who;
    int stream;
    int gen;
  } drop_log_t;

  issue_log_t issue_log         [       $];
  drop_log_t  drop_log          [       $];
  int         n_grant;
  int         n_refuse;
  int         n_refuse_inflight;
  int         n_refuse_credit;
  int         n_refuse_bank;
  int         n_late_meet;
  int         n_fill;
  int         n_stray;
  int         n_issued_core     [NumCores];
  int         n_cand_drop;
  int         n_head_drop;
  int         n_filt            [NumCores] [FiltReasons];

  // ==========================================================================
  // Buffer model
  // ==========================================================================

  int         pb_state          [NumCores] [2*BankLines];
  line_addr_t pb_addr           [NumCores] [2*BankLines];
  int         pb_id             [NumCores] [2*BankLines];
  int         pb_age            [NumCores] [2*BankLines];
  int         pb_free           [NumCores] [          2];
  int         pb_pick           [NumCores] [          2];

  function automatic bit pb_probe(int core, line_addr_t addr);
    for (int i = 0; i < 2 * BankLines; i++) begin
      if (pb_state[core][i] inside {LinePending, LineValid, LinePendingDrop} && pb_addr[core][i] == addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Invalid, else oldest valid line
  function automatic int pb_choose(int core, int bank);
    int best;
    best = -1;
    for (int i = bank * BankLines; i < (bank + 1) * BankLines; i++) begin
      if (pb_state[core][i] == LineInvalid) begin
        return i;
      end
    end
    for (int i = bank * BankLines; i < (bank + 1) * BankLines; i++) begin
      if (pb_state[core][i] == LineValid && (best < 0 || pb_age[core][i] < pb_age[core][best])) begin
        best = i;
      end
    end
    return best;
  endfunction

  function automatic bit pb_has_invalid(int core, int bank);
    for (int i = bank * BankLines; i < (bank + 1) * BankLines; i++) begin
      if (pb_state[core][i] == LineInvalid) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void pb_count();
    for (int c = 0; c < NumCores; c++) begin
      for (int b = 0; b < 2; b++) begin
        pb_free[c][b] = 0;
        for (int i = b * BankLines; i < (b + 1) * BankLines; i++) begin
          if (pb_state[c][i] inside {LineInvalid, LineValid}) begin
            pb_free[c][b]++;
          end
        end
      end
    end
  endfunction

  function automatic void pb_reset();
    for (int c = 0; c < NumCores; c++) begin
      for (int i = 0; i < 2 * BankLines; i++) begin
        pb_state[c][i] = LineInvalid;
        pb_addr[c][i]  = '0;
        pb_id[c][i]    = -1;
        pb_age[c][i]   = 0;
      end
    end
    pb_count();
  endfunction

  // Lines taken to narrow banks
  function automatic void pb_block(int core, int bank, int keep_free);
    int free_now;
    free_now = 0;
    for (int i = bank * BankLines; i < (bank + 1) * BankLines; i++) begin
      if (pb_state[core][i] inside {LineInvalid, LineValid}) begin
        free_now++;
        if (free_now > keep_free) begin
          pb_state[core][i] = LineBlocked;
        end
      end
    end
  endfunction

  function automatic void pb_unblock(int core, int bank);
    for (int i = bank * BankLines; i < (bank + 1) * BankLines; i++) begin
      if (pb_state[core][i] == LineBlocked) begin
        pb_state[core][i] = LineInvalid;
      end
    end
  endfunction

  function automatic void pb_preload(int core, int bank, line_addr_t addr);
    int line;
    line                 = pb_choose(core, bank);
    pb_state[core][line] = LineValid;
    pb_addr[core][line]  = addr;
    pb_age[core][line]   = cyc;
  endfunction

  // ==========================================================================
  // LLC model
  // ==========================================================================

  typedef struct {
    int         id;
    line_addr_t addr;
    int         due;
  } llc_entry_t;

  llc_entry_t llc_queue        [2] [$];
  int         llc_lat_min;
  int         llc_lat_max;
  bit         llc_hold         [2];
  bit         llc_credit_apart;
  bit         llc_credit_early;
  bit         llc_credit_hold  [2];
  int         llc_credit_period[2];
  int         llc_credit_owed  [2];
  int         llc_poison_pct;
  int         llc_outstanding  [2];
  int         stray_id         [2];

  function automatic line_data_t line_data(line_addr_t addr, int id);
    line_data_t data;
    for (int w = 0; w < LineWidth / 64; w++) begin
      data[w*64+:64] = {addr[31:0] ^ 32'(w * 32'h9e37_79b9), 8'(id), addr[39:32], 16'(w)};
    end
    return data;
  endfunction

  // ==========================================================================
  // Reference model state
  // ==========================================================================

  int         m_credit      [       2];
  int         m_rsv_lane    [       2];
  int         m_rsv_bank    [NumCores] [          2];
  bit         m_if_valid    [ Entries];
  bit         m_if_sent     [ Entries];
  int         m_if_port     [ Entries];
  int         m_if_core     [ Entries];
  int         m_if_line     [ Entries];
  line_addr_t m_if_addr     [ Entries];
  bit         m_flt_valid   [ FltSets] [    FltWays];
  int         m_flt_tag     [ FltSets] [    FltWays];
  int         m_flt_next    [ FltSets];
  bit         m_main_valid  [NumCores];
  pf_cand_t   m_main        [NumCores];
  int         m_main_take   [NumCores];
  bit         m_skid_valid  [NumCores];
  pf_cand_t   m_skid        [NumCores];
  int         m_skid_take   [NumCores];
  bit         m_ready       [NumCores];
  bit         m_main_new    [NumCores];
  bit         m_turn        [NumCores];
  bit         m_slot_valid  [       2];
  pf_cand_t   m_slot        [       2];
  int         m_slot_core   [       2];
  int         m_slot_take   [       2];
  int         m_rr_next;
  int         m_alone_next  [       2];
  bit         m_sel_alone;
  int         m_sel_port;
  int         m_sel_first;
  int         m_sel_win     [       2];
  bit         m_sel_take    [       2];
  int         m_next_port   [NumCores];
  bit         m_miss_valid  [NumCores];
  line_addr_t m_miss_addr   [NumCores];
  bit         m_iss_valid   [       2];
  line_addr_t m_iss_addr    [       2];
  int         m_iss_core    [       2];
  int         m_iss_id      [       2];
  int         m_iss_stream  [       2];
  int         m_iss_gen     [       2];
  bit         m_iss_head    [       2];
  bit         m_cdrop_valid [NumCores];
  int         m_cdrop_stream[NumCores];
  int         m_filt        [NumCores] [FiltReasons];
  int         m_cdrop_gen   [NumCores];
  bit         m_hdrop_valid [       2];
  int         m_hdrop_stream[       2];
  int         m_hdrop_gen   [       2];
  bit         m_fill_valid  [       2];
  int         m_fill_core   [       2];
  int         m_fill_line   [       2];
  int         m_fill_id     [       2];
  bit         m_fill_poison [       2];
  line_addr_t m_fill_addr   [       2];
  int         m_stray;
  bit         m_gnt         [       2];

  // Missed lookups by handshake cycle, kept while a candidate of the core
  // taken no later than the lookup still waits
  typedef struct {
    int         cyc;
    line_addr_t addr;
  } miss_rec_t;

  miss_rec_t m_miss_log[NumCores][$];

  function automatic int m_free_count();
    int n;
    n = 0;
    for (int e = 0; e < Entries; e++) begin
      n += m_if_valid[e] ? 0 : 1;
    end
    return n;
  endfunction

  function automatic int m_held();
    return m_rsv_lane[0] + m_rsv_lane[1];
  endfunction

  function automatic int m_issuing(int core, int port);
    return (m_iss_valid[port] && m_iss_core[port] == core) ? 1 : 0;
  endfunction

  // A selected ordinary candidate in its port slot owns a credit, an entry and
  // a line of its bank until it is issued or dropped.
  function automatic int m_slots();
    return (m_slot_valid[0] ? 1 : 0) + (m_slot_valid[1] ? 1 : 0);
  endfunction

  function automatic int m_slot_here(int core, int port);
    return (m_slot_valid[port] && m_slot_core[port] == core) ? 1 : 0;
  endfunction

  // Filter index fold
  function automatic int m_flt_fold(int core, line_addr_t addr);
    int fold;
    fold = 0;
    for (int i = 0; i < LineAddrWidth; i++) begin
      if (addr[i]) begin
        fold ^= (1 << (i % FltFold));
      end
    end
    return fold ^ (core << (FltFold - CoreIdWidth));
  endfunction

  function automatic bit m_flt_hit(int core, line_addr_t addr);
    int fold;
    int set;
    int tag;
    fold = m_flt_fold(core, addr);
    set  = fold % FltSets;
    tag  = fold / FltSets;
    for (int w = 0; w < FltWays; w++) begin
      if (m_flt_valid[set][w] && m_flt_tag[set][w] == tag) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int m_match_key(line_addr_t addr);
    int key;
    key = 0;
    for (int i = 0; i < LineAddrWidth; i++) begin
      if (addr[i]) begin
        key ^= (1 << (i % MatchFold));
      end
    end
    return key;
  endfunction

  function automatic bit m_inflight_hit(line_addr_t addr);
    for (int e = 0; e < Entries; e++) begin
      if (m_if_valid[e] && m_match_key(m_if_addr[e]) == m_match_key(addr)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Lookups handshaked in this cycle and the one before, any result, and
  // demand misses of two cycles before
  function automatic bit m_demand(int core, line_addr_t addr);
    return (lookup_req[core].valid && port_ready && lookup_req[core].addr == addr) ||
           (lookup[core].valid && lookup[core].addr == addr) ||
           (m_miss_valid[core] && m_miss_addr[core] == addr);
  endfunction

  // A missed lookup of the line handshaked from the candidate's take on. Only
  // lookups up to two cycles before this one are in the log, because the
  // log is written at the end of each step with the lookup of the step before.
  function automatic bit m_wait_miss(int core, int take, line_addr_t addr);
    foreach (m_miss_log[core][i]) begin
      if (m_miss_log[core][i].cyc >= take && m_miss_log[core][i].addr == addr) return 1;
    end
    return 0;
  endfunction

  // Oldest take among the core's waiting candidates
  function automatic int m_oldest_take(int core);
    int oldest;
    oldest = cyc + 1;
    if (m_main_valid[core] && m_main_take[core] < oldest) oldest = m_main_take[core];
    if (m_skid_valid[core] && m_skid_take[core] < oldest) oldest = m_skid_take[core];
    for (int p = 0; p < 2; p++) begin
      if (m_slot_valid[p] && m_slot_core[p] == core && m_slot_take[p] < oldest) begin
        oldest = m_slot_take[p];
      end
    end
    return oldest;
  endfunction

  // Stream withdrawn this cycle
  function automatic bit m_realloc(stream_id_t stream);
    for (int k = 0; k < StreamAllocLanes; k++) begin
      if (realloc[k].valid && realloc[k].stream == stream) return 1;
    end
    if (int'(stream) < Cfg.NumStreams && stream_kill[stream]) return 1;
    return 0;
  endfunction

  function automatic void m_reset();
    for (int p = 0; p < 2; p++) begin
      m_credit[p]      = Credits;
      m_rsv_lane[p]    = 0;
      m_iss_valid[p]   = 0;
      m_hdrop_valid[p] = 0;
      m_fill_valid[p]  = 0;
      m_slot_valid[p]  = 0;
    end
    for (int c = 0; c < NumCores; c++) begin
      m_rsv_bank[c][0] = 0;
      m_rsv_bank[c][1] = 0;
      m_main_valid[c]  = 0;
      m_skid_valid[c]  = 0;
      m_ready[c]       = 0;
      m_main_new[c]    = 0;
      m_turn[c]        = 0;
      m_miss_valid[c]  = 0;
      m_cdrop_valid[c] = 0;
      m_miss_log[c].delete();
      for (int r = 0; r < FiltReasons; r++) m_filt[c][r] = 0;
    end
    for (int e = 0; e < Entries; e++) begin
      m_if_valid[e] = 0;
      m_if_sent[e]  = 0;
    end
    for (int s = 0; s < FltSets; s++) begin
      m_flt_next[s] = 0;
      for (int w = 0; w < FltWays; w++) begin
        m_flt_valid[s][w] = 0;
      end
    end
    for (int c = 0; c < NumCores; c++) m_next_port[c] = 0;
    m_rr_next    = 0;
    m_alone_next = '{0, 0};
    m_stray      = 0;
  endfunction

  // Reservation grants, lane 0 first
  function automatic void m_grants();
    int taken;
    taken = 0;
    for (int l = 0; l < 2; l++) begin
      int core;
      bit room_inflight;
      bit room_credit;
      bit room_bank;
      core = int'(rsv_req[l].core);
      room_inflight = m_free_count() > m_held() + m_slots() + taken;
      room_credit = m_credit[l] > m_rsv_lane[l] + (m_slot_valid[l] ? 1 : 0);
      room_bank = core < NumCores &&
          pb_free[core][l] > m_rsv_bank[core][l] + m_issuing(core, l) + m_slot_here(core, l);
      m_gnt[l] = rsv_req[l].valid && room_inflight && room_credit && room_bank;
      taken += m_gnt[l] ? 1 : 0;
      if (rsv_req[l].valid && !m_gnt[l]) begin
        if (!room_inflight) n_refuse_inflight++;
        if (!room_credit) n_refuse_credit++;
        if (!room_bank) n_refuse_bank++;
      end
    end
  endfunction

  // First requesting core of the shared order at or after a place in it
  function automatic int m_rr_pick(bit req[NumCores], int from);
    for (int k = 0; k < NumCores; k++) begin
      int c;
      c = (from + k) % NumCores;
      if (req[c]) begin
        return c;
      end
    end
    return -1;
  endfunction

  function automatic int m_filt_reason(bit inflight, bit held, bit recent);
    if (inflight) return FiltInflight;
    if (held) return FiltHeld;
    if (recent) return FiltRecent;
    return FiltDemand;
  endfunction

  function automatic void m_step();
    int         filt_next      [NumCores] [FiltReasons];
    bit         head_issue     [       2];
    bit         head_drop      [       2];
    bit         head_select    [       2];
    bit         slot_kill      [       2];
    bit         slot_hold      [       2];
    bit         slot_drop      [       2];
    bit         slot_select    [       2];
    bit         port_open      [       2];
    bit         slot_busy      [       2];
    bit         core_busy      [NumCores];
    bit         one_ok;
    bit         two_ok;
    bit         req            [NumCores];
    bit         usable         [       2] [   NumCores];
    int         prefer         [NumCores];
    int         first;
    int         first_port;
    int         second;
    int         gap;
    bit         port_closed    [       2];
    bit         alone;
    int         alone_port;
    bit         open_any       [NumCores];
    int         win            [       2];
    bit         take           [       2];
    bit         iss_valid      [       2];
    line_addr_t iss_addr       [       2];
    int         iss_core       [       2];
    int         iss_stream     [       2];
    int         iss_gen        [       2];
    bit         iss_head       [       2];
    int         free_low;
    int         free_high;
    int         free_now;
    int         held;
    bit         leave          [NumCores];
    bit         selected       [NumCores];
    bit         rsp_hit        [       2];
    bit         next_slot_valid[       2];
    pf_cand_t   next_slot      [       2];
    int         next_slot_core [       2];
    int         next_slot_take [       2];

    free_now = m_free_count();
    held     = m_held();
    for (int c = 0; c < NumCores; c++) begin
      for (int r = 0; r < FiltReasons; r++) filt_next[c][r] = 0;
    end

    // Heads
    for (int l = 0; l < 2; l++) begin
      int core;
      core = int'(head[l].core);
      head_issue[l] = head[l].valid && head[l].issue;
      head_drop[l] = head_issue[l] &&
          (m_flt_hit(core, head[l].addr) || m_inflight_hit(head[l].addr) ||
           pb_probe(core, head[l].addr) || m_demand(core, head[l].addr) ||
           (l == 1 && head_select[0] && head[0].addr == head[1].addr));
      head_select[l] = head_issue[l] && !head_drop[l];
      if (head_drop[l]) begin
        filt_next[core][m_filt_reason(
            m_inflight_hit(
                head[l].addr
            )||(l==1&&head_select[0]&&head[0].addr==head[1].addr),
            pb_probe(
                core, head[l].addr
            ),
            m_flt_hit(
                core, head[l].addr)
        )]++;
      end
      if (debug && head[l].valid) begin
        $display(
            "[%0d] head %0d core %0d issue %0b addr %h: filter %0b inflight %0b probe %0b demand %0b drop %0b",
            cyc, l, core, head[l].issue, head[l].addr, m_flt_hit(core, head[l].addr),
            m_inflight_hit(head[l].addr), pb_probe(core, head[l].addr), m_demand(core, head[l].addr
            ), head_drop[l]);
      end
    end

    // Slots wait behind every standing head, issued or not
    for (int p = 0; p < 2; p++) begin
      int core;
      core = m_slot_core[p];
      slot_kill[p] = m_slot_valid[p] && m_realloc(m_slot[p].stream);
      slot_hold[p]   = m_slot_valid[p] && !slot_kill[p] &&
                       (head[p].valid || (head[0].valid && int'(head[0].core) == core) ||
                        (head[1].valid && int'(head[1].core) == core));
      slot_drop[p] = 0;
      slot_select[p] = 0;
      if (m_slot_valid[p] && !slot_kill[p] && !slot_hold[p]) begin
        line_addr_t addr;
        addr = m_slot[p].addr;
        if (head[1-p].valid && !head[1-p].issue) n_late_meet++;
        slot_drop[p] = m_flt_hit(core, addr) || m_inflight_hit(addr) || pb_probe(core, addr) ||
            m_demand(core, addr) || m_wait_miss(core, m_slot_take[p], addr) ||
            (head_select[0] && head[0].addr == addr) || (head_select[1] && head[1].addr == addr) ||
            (p == 1 && slot_select[0] && m_slot[0].addr == addr);
        slot_select[p] = !slot_drop[p];
        if (slot_drop[p]) begin
          filt_next[core][m_filt_reason(
              m_inflight_hit(
                  addr
              )||(head_select[0]&&head[0].addr==addr)||(head_select[1]&&head[1].addr==addr)||
                  (p==1&&slot_select[0]&&m_slot[0].addr==addr),
              pb_probe(
                  core, addr
              ),
              m_flt_hit(
                  core, addr)
          )]++;
        end
        if (debug) begin
          $display(
              "[%0d] slot %0d core %0d addr %h: filter %0b inflight %0b probe %0b demand %0b drop %0b",
              cyc, p, core, addr, m_flt_hit(core, addr), m_inflight_hit(addr), pb_probe(core, addr
              ), m_demand(core, addr), slot_drop[p]);
        end
      end
    end

    // Ordinary winners into slots
    for (int p = 0; p < 2; p++) begin
      port_open[p] = m_credit[p] >= m_rsv_lane[p] + (m_slot_valid[p] ? 1 : 0) + CreditSpare + 1;
    end
    one_ok = free_now >= held + m_slots() + InflightSpare + 1;
    two_ok = free_now >= held + m_slots() + InflightSpare + 2;

    // A slot that a reserved head holds, issued or not, keeps its port and
    // its core out of the selection
    for (int c = 0; c < NumCores; c++) core_busy[c] = 0;
    for (int p = 0; p < 2; p++) begin
      slot_busy[p] = m_slot_valid[p] &&
          (head[p].valid || (head[0].valid && int'(head[0].core) == m_slot_core[p]) ||
           (head[1].valid && int'(head[1].core) == m_slot_core[p]));
      if (slot_busy[p]) core_busy[m_slot_core[p]] = 1;
    end

    // Port choice: the port of the only bank with an invalid line, else the
    // port other than the core's last one. The first open core of the shared
    // order takes the port it prefers, and the other port takes the next
    // core of the order open to it.
    for (int c = 0; c < NumCores; c++) begin
      bit free[2];
      for (int p = 0; p < 2; p++) begin
        free[p] = pb_has_invalid(c, p);
        usable[p][c] = port_open[p] && !slot_busy[p] && !core_busy[c] && one_ok &&
            m_main_valid[c] && pb_free[c][p] >= LineSpare + 1 + m_rsv_bank[c][p] + m_issuing(c, p) +
            m_slot_here(c, p);
      end
      if (usable[0][c] && usable[1][c]) begin
        if (free[0] != free[1]) prefer[c] = free[1] ? 1 : 0;
        else prefer[c] = m_next_port[c];
      end else begin
        prefer[c] = usable[1][c] ? 1 : 0;
      end
      open_any[c] = usable[0][c] || usable[1][c];
    end
    // A port without two credits or with a held slot is closed to every
    // core. The other port then selects alone from its own order.
    for (int p = 0; p < 2; p++) port_closed[p] = !port_open[p] || slot_busy[p];
    alone      = port_closed[0] || port_closed[1];
    alone_port = port_closed[0] ? 1 : 0;
    first      = m_rr_pick(open_any, alone ? m_alone_next[alone_port] : m_rr_next);
    second = -1;
    gap    = -1;
    win    = '{-1, -1};
    if (first >= 0) begin
      first_port = prefer[first];
      for (int c = 0; c < NumCores; c++) req[c] = usable[1-first_port][c] && c != first;
      second = m_rr_pick(req, first + 1);
      for (int c = 0; c < NumCores; c++) req[c] = open_any[c] && c != first;
      gap               = m_rr_pick(req, first + 1);
      win[first_port]   = first;
      win[1-first_port] = (second >= 0 && two_ok) ? second : -1;
    end
    // A withdrawn winner stays behind
    for (int p = 0; p < 2; p++) begin
      take[p] = win[p] >= 0 && !m_realloc(m_main[win[p]].stream);
    end
    if (debug) begin
      $display("[%0d] credits %0d %0d held %0d %0d free %0d gnt %0b%0b win %0d %0d take %0b%0b",
               cyc, m_credit[0], m_credit[1], m_rsv_lane[0], m_rsv_lane[1], free_now, m_gnt[1],
               m_gnt[0], win[0], win[1], take[0], take[1]);
    end

    // Entries for this cycle's selections
    free_low  = -1;
    free_high = -1;
    for (int e = 0; e < Entries; e++) begin
      if (!m_if_valid[e]) begin
        if (free_low < 0) free_low = e;
        free_high = e;
      end
    end
    for (int p = 0; p < 2; p++) begin
      iss_valid[p] = head_select[p] || slot_select[p];
      iss_head[p]  = head_select[p];
      if (head_select[p]) begin
        iss_addr[p]   = head[p].addr;
        iss_core[p]   = int'(head[p].core);
        iss_stream[p] = int'(head[p].stream);
        iss_gen[p]    = int'(head[p].gen);
      end else if (slot_select[p]) begin
        iss_addr[p]   = m_slot[p].addr;
        iss_core[p]   = m_slot_core[p];
        iss_stream[p] = int'(m_slot[p].stream);
        iss_gen[p]    = int'(m_slot[p].gen);
      end
    end

    // Responses before allocations. An id is outstanding from the cycle
    // after its request, and only on the port of its request.
    for (int p = 0; p < 2; p++) begin
      int id;
      id = int'(llc_rsp[p].id);
      rsp_hit[p] = llc_rsp[p].valid && id < Entries && m_if_valid[id] && m_if_sent[id] &&
                   m_if_port[id] == p;
    end
    m_stray = 0;
    for (int p = 0; p < 2; p++) begin
      int id;
      id              = int'(llc_rsp[p].id);
      m_fill_valid[p] = rsp_hit[p];
      if (rsp_hit[p]) begin
        m_fill_core[p]   = m_if_core[id];
        m_fill_line[p]   = m_if_line[id];
        m_fill_id[p]     = id;
        m_fill_poison[p] = llc_rsp[p].poison;
        m_fill_addr[p]   = m_if_addr[id];
      end else if (llc_rsp[p].valid) begin
        m_stray++;
      end
    end

    // Buffer lines and ports of requests
    for (int p = 0; p < 2; p++) begin
      if (m_iss_valid[p]) begin
        m_if_line[m_iss_id[p]] = int'(alloc_line[m_iss_core[p]][p]);
        m_if_sent[m_iss_id[p]] = 1;
        m_if_port[m_iss_id[p]] = p;
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (rsp_hit[p]) begin
        m_if_valid[int'(llc_rsp[p].id)] = 0;
        m_if_sent[int'(llc_rsp[p].id)]  = 0;
      end
    end

    // Filter clear beats inserts
    if (maint.inv_all) begin
      for (int s = 0; s < FltSets; s++) begin
        for (int w = 0; w < FltWays; w++) begin
          m_flt_valid[s][w] = 0;
        end
      end
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (m_iss_valid[p]) begin
          int fold;
          int set;
          fold                              = m_flt_fold(m_iss_core[p], m_iss_addr[p]);
          set                               = fold % FltSets;
          m_flt_valid[set][m_flt_next[set]] = 1;
          m_flt_tag[set][m_flt_next[set]]   = fold / FltSets;
          m_flt_next[set]                   = (m_flt_next[set] + 1) % FltWays;
        end
      end
    end

    // Credits and reservations
    for (int p = 0; p < 2; p++) begin
      m_credit[p] = m_credit[p] - (iss_valid[p] ? 1 : 0) + (llc_rsp[p].credit ? 1 : 0);
    end
    for (int l = 0; l < 2; l++) begin
      if (m_gnt[l]) begin
        m_rsv_lane[l]++;
        m_rsv_bank[int'(rsv_req[l].core)][l]++;
      end
      if (head[l].valid) begin
        m_rsv_lane[l]--;
        m_rsv_bank[int'(head[l].core)][l]--;
      end
    end

    // Drop events, one slot per core
    m_filt = filt_next;
    for (int c = 0; c < NumCores; c++) begin
      m_cdrop_valid[c] = 0;
      leave[c]         = m_main_valid[c] && m_realloc(m_main[c].stream);
      selected[c]      = 0;
    end
    for (int p = 0; p < 2; p++) begin
      if (slot_drop[p]) begin
        m_cdrop_valid[m_slot_core[p]]  = 1;
        m_cdrop_stream[m_slot_core[p]] = int'(m_slot[p].stream);
        m_cdrop_gen[m_slot_core[p]]    = int'(m_slot[p].gen);
      end
      if (take[p]) begin
        leave[win[p]]    = 1;
        selected[win[p]] = 1;
      end
    end
    for (int l = 0; l < 2; l++) begin
      m_hdrop_valid[l]  = head_drop[l];
      m_hdrop_stream[l] = int'(head[l].stream);
      m_hdrop_gen[l]    = int'(head[l].gen);
    end

    // Requests and in-flight allocation
    for (int p = 0; p < 2; p++) begin
      m_iss_valid[p] = iss_valid[p];
      if (iss_valid[p]) begin
        int id;
        id              = (p == 0) ? free_low : free_high;
        m_iss_addr[p]   = iss_addr[p];
        m_iss_core[p]   = iss_core[p];
        m_iss_id[p]     = id;
        m_iss_stream[p] = iss_stream[p];
        m_iss_gen[p]    = iss_gen[p];
        m_iss_head[p]   = iss_head[p];
        m_if_valid[id]  = 1;
        m_if_sent[id]   = 0;
        m_if_core[id]   = iss_core[p];
        m_if_addr[id]   = iss_addr[p];
      end
    end

    // Slots
    for (int p = 0; p < 2; p++) begin
      next_slot_valid[p] = take[p] || (m_slot_valid[p] && slot_hold[p]);
      next_slot[p]       = take[p] ? m_main[win[p]] : m_slot[p];
      next_slot_core[p]  = take[p] ? win[p] : m_slot_core[p];
      next_slot_take[p]  = take[p] ? m_main_take[win[p]] : m_slot_take[p];
    end
    m_slot_valid = next_slot_valid;
    m_slot       = next_slot;
    m_slot_core  = next_slot_core;
    m_slot_take  = next_slot_take;

    // Input stage
    for (int c = 0; c < NumCores; c++) begin
      bit accept;
      bit keep;
      accept = cand[c].valid && m_ready[c] && !m_realloc(cand[c].stream);
      keep   = m_skid_valid[c] && !m_realloc(m_skid[c].stream);
      // Turn mode: the oldest candidate waits a second cycle, until one is
      // selected in its first cycle
      if (selected[c]) m_turn[c] = m_turn[c] && !m_main_new[c];
      else if (m_main_valid[c] && !leave[c]) m_turn[c] = m_turn[c] || !m_main_new[c];
      m_main_new[c] = (!m_main_valid[c] || leave[c]) && (keep || accept);
      if (!m_main_valid[c] || leave[c]) begin
        if (keep) begin
          m_main[c]       = m_skid[c];
          m_main_take[c]  = m_skid_take[c];
          m_main_valid[c] = 1;
        end else begin
          m_main[c]       = cand[c];
          m_main_take[c]  = cyc;
          m_main_valid[c] = accept;
        end
        m_skid_valid[c] = 0;
      end else begin
        if (accept) begin
          m_skid[c]      = cand[c];
          m_skid_take[c] = cyc;
        end
        m_skid_valid[c] = keep || accept;
      end
      m_ready[c] = !m_skid_valid[c] && !(m_main_valid[c] && m_turn[c]);
    end

    // The order moves past the later pick that enters its slot, but stops at
    // an open core that the later pick passed over, or at a withdrawn first
    // pick. A port alone moves its own order only.
    if (alone) begin
      if (take[alone_port]) m_alone_next[alone_port] = (first + 1) % NumCores;
    end else if (first >= 0 && !take[first_port]) begin
      m_rr_next = first;
    end else if (first >= 0 && take[1-first_port]) begin
      m_rr_next = (gap == second) ? (second + 1) % NumCores : gap;
    end else if (first >= 0 && take[first_port]) begin
      m_rr_next = (first + 1) % NumCores;
    end
    for (int p = 0; p < 2; p++) begin
      if (take[p]) m_next_port[win[p]] = 1 - p;
    end
    m_sel_alone = alone;
    m_sel_port  = alone ? alone_port : first_port;
    m_sel_first = first;
    m_sel_win   = win;
    m_sel_take  = take;

    for (int c = 0; c < NumCores; c++) begin
      int oldest;
      m_miss_valid[c] = lookup[c].valid && !lookup[c].hit;
      m_miss_addr[c]  = lookup[c].addr;
      if (m_miss_valid[c]) begin
        m_miss_log[c].push_back('{cyc: cyc - 1, addr: lookup[c].addr});
      end
      oldest = m_oldest_take(c);
      while (m_miss_log[c].size() != 0 && m_miss_log[c][0].cyc < oldest) begin
        void'(m_miss_log[c].pop_front());
      end
    end
  endfunction

  // ==========================================================================
  // Comparison against the model
  // ==========================================================================

  function automatic void check_registered();
    for (int p = 0; p < 2; p++) begin
      if (llc_req[p].valid !== m_iss_valid[p]) begin
        fail($sformatf("llc_req[%0d].valid %0b, model %0b", p, llc_req[p].valid, m_iss_valid[p]));
      end else if (m_iss_valid[p] && (llc_req[p].addr !== m_iss_addr[p] ||
                   int'(llc_req[p].core) != m_iss_core[p] || int'(llc_req[p].id) != m_iss_id[p])) begin
        fail($sformatf(
             "llc_req[%0d] addr %h core %0d id %0d, model %h %0d %0d",
             p,
             llc_req[p].addr,
             llc_req[p].core,
             llc_req[p].id,
             m_iss_addr[p],
             m_iss_core[p],
             m_iss_id[p]
             ));
      end
    end
    for (int c = 0; c < NumCores; c++) begin
      int issued;
      int on_port;
      on_port = 0;
      for (int p = 0; p < 2; p++) begin
        if (llc_req[p].valid === 1'b1 && int'(llc_req[p].core) == c) on_port++;
      end
      if (int'(cnt[c].issued) != on_port) begin
        fail($sformatf(
             "cnt[%0d].issued %0d, %0d requests of the core on llc_req", c, cnt[c].issued, on_port
             ));
      end
      issued = m_issuing(c, 0) + m_issuing(c, 1);
      if (int'(cnt[c].issued) != issued) begin
        fail($sformatf("cnt[%0d].issued %0d, model %0d", c, cnt[c].issued, issued));
      end
      if (cand_ready[c] !== m_ready[c]) begin
        fail($sformatf("cand_ready[%0d] %0b, model %0b", c, cand_ready[c], m_ready[c]));
      end
      if (cand_turn[c] !== m_turn[c]) begin
        fail($sformatf("cand_turn[%0d] %0b, model %0b", c, cand_turn[c], m_turn[c]));
      end
      if (cand_drop[c].valid !== m_cdrop_valid[c]) begin
        fail($sformatf(
             "cand_drop[%0d].valid %0b, model %0b", c, cand_drop[c].valid, m_cdrop_valid[c]));
      end else if (m_cdrop_valid[c] && (cand_drop[c].kind != EvDropped ||
                   int'(cand_drop[c].stream) != m_cdrop_stream[c] ||
                   int'(cand_drop[c].gen) != m_cdrop_gen[c])) begin
        fail($sformatf("cand_drop[%0d] fields differ from the model", c));
      end
      for (int p = 0; p < 2; p++) begin
        bit exp_valid;
        exp_valid = m_iss_valid[p] && m_iss_core[p] == c;
        if (alloc[c][p].valid !== exp_valid) begin
          fail($sformatf("alloc[%0d][%0d].valid %0b, model %0b", c, p, alloc[c][p].valid, exp_valid
               ));
        end else if (exp_valid && (alloc[c][p].addr !== m_iss_addr[p] ||
                     int'(alloc[c][p].inflight) != m_iss_id[p] ||
                     int'(alloc[c][p].stream) != m_iss_stream[p] ||
                     int'(alloc[c][p].gen) != m_iss_gen[p])) begin
          fail($sformatf("alloc[%0d][%0d] fields differ from the model", c, p));
        end
        if (fill[c][p].valid !== (m_fill_valid[p] && m_fill_core[p] == c)) begin
          fail($sformatf("fill[%0d][%0d].valid %0b differs from the model", c, p, fill[c][p].valid
               ));
        end else if (fill[c][p].valid && (int'(fill[c][p].line) != m_fill_line[p] ||
                     int'(fill[c][p].inflight) != m_fill_id[p] ||
                     fill[c][p].poison !== m_fill_poison[p] ||
                     fill[c][p].data !== line_data(
                m_fill_addr[p], m_fill_id[p]
            ))) begin
          fail($sformatf(
               "fill[%0d][%0d] line %0d id %0d, model line %0d id %0d (or data)",
               c,
               p,
               fill[c][p].line,
               fill[c][p].inflight,
               m_fill_line[p],
               m_fill_id[p]
               ));
        end
      end
    end
    for (int l = 0; l < 2; l++) begin
      if (head_drop[l].valid !== m_hdrop_valid[l]) begin
        fail($sformatf(
             "head_drop[%0d].valid %0b, model %0b", l, head_drop[l].valid, m_hdrop_valid[l]));
      end else if (m_hdrop_valid[l] && (head_drop[l].kind != EvDropped ||
                   int'(head_drop[l].stream) != m_hdrop_stream[l] ||
                   int'(head_drop[l].gen) != m_hdrop_gen[l])) begin
        fail($sformatf("head_drop[%0d] fields differ from the model", l));
      end
    end
    if (int'(err_cnt.stray) != m_stray) begin
      fail($sformatf("err_cnt.stray %0d, model %0d", err_cnt.stray, m_stray));
    end
    for (int c = 0; c < NumCores; c++) begin
      if (int'(cnt[c].filt_inflight) != m_filt[c][FiltInflight] ||
          int'(cnt[c].filt_held) != m_filt[c][FiltHeld] ||
          int'(cnt[c].filt_recent) != m_filt[c][FiltRecent] ||
          int'(cnt[c].filt_demand) != m_filt[c][FiltDemand]) begin
        fail($sformatf(
             "cnt[%0d] filter counts %0d %0d %0d %0d, model %0d %0d %0d %0d",
             c,
             cnt[c].filt_inflight,
             cnt[c].filt_held,
             cnt[c].filt_recent,
             cnt[c].filt_demand,
             m_filt[c][FiltInflight],
             m_filt[c][FiltHeld],
             m_filt[c][FiltRecent],
             m_filt[c][FiltDemand]
             ));
      end
    end
  endfunction

  function automatic void check_comb();
    for (int l = 0; l < 2; l++) begin
      if (rsv_gnt[l] !== m_gnt[l]) begin
        fail($sformatf(
             "rsv_gnt[%0d] %0b, model %0b (core %0d)", l, rsv_gnt[l], m_gnt[l], rsv_req[l].core));
      end
      if (head[l].valid && head[l].issue && probe_addr[head[l].core][l] !== head[l].addr) begin
        fail($sformatf("probe lane %0d does not carry the head address", l));
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (m_slot_valid[p] && probe_addr[m_slot_core[p]][PbufProbes-1] !== m_slot[p].addr) begin
        fail($sformatf("probe lane 2 of core %0d does not carry its slot candidate", m_slot_core[p]
             ));
      end
    end
  endfunction

  // ==========================================================================
  // Stimulus state
  // ==========================================================================

  typedef struct {
    int         core;
    bit         issue;
    line_addr_t addr;
    int         stream;
    int         gen;
  } trig_t;

  typedef struct {
    line_addr_t addr;
    bit         hit;
  } look_t;

  trig_t      trig_queue      [       2] [$];
  trig_t      head_pipe       [       2] [4];
  bit         head_pipe_valid [       2] [4];
  pf_cand_t   cand_queue      [NumCores] [$];
  look_t      look_queue      [NumCores] [$];
  bit         inv_all_now;
  int         realloc_now;
  int         kill_now;
  bit         look_reg_valid  [NumCores];
  look_t      look_reg        [NumCores];
  bit         cand_taken      [NumCores];
  bit         iss_head_now    [       2];
  int         stray_now       [       2];

  // Random traffic knobs
  int         rnd_trig_pct;
  int         rnd_issue_pct;
  int         rnd_cand_pct;
  int         rnd_look_pct;
  int         rnd_hit_pct;
  int         rnd_inv_pct;
  int         rnd_realloc_pct;
  int         rnd_stall_pct;
  int         rnd_cores;
  int         pool_size;
  line_addr_t pool_base;

  function automatic line_addr_t pool_addr();
    return pool_base + line_addr_t'($urandom_range(pool_size - 1));
  endfunction

  function automatic void knobs_idle();
    rnd_trig_pct     = 0;
    rnd_issue_pct    = 90;
    rnd_cand_pct     = 0;
    rnd_look_pct     = 0;
    rnd_hit_pct      = 30;
    rnd_inv_pct      = 0;
    rnd_realloc_pct  = 0;
    rnd_stall_pct    = 0;
    rnd_cores        = NumCores;
    pool_size        = 64;
    pool_base        = 40'h12_3456_0000;
    llc_lat_min      = 4;
    llc_lat_max      = 12;
    llc_hold         = '{0, 0};
    llc_credit_apart = 0;
    llc_credit_early = 0;
    llc_credit_hold  = '{0, 0};
    llc_credit_period = '{0, 0};
    llc_poison_pct   = 0;
  endfunction

  // ==========================================================================
  // Cycle
  // ==========================================================================

  // Inputs from queues and knobs
  task automatic drive_inputs();
    maint         = '0;
    maint.inv_all = inv_all_now || ($urandom_range(999) < rnd_inv_pct);
    inv_all_now   = 0;
    realloc       = '0;
    for (int r = 0; r < StreamAllocLanes; r++) begin
      if ($urandom_range(99) < rnd_realloc_pct) begin
        realloc[r] = '{valid: 1'b1, stream: stream_id_t'($urandom)};
      end
    end
    if (realloc_now >= 0) begin
      realloc[StreamAllocLanes-1] = '{valid: 1'b1, stream: stream_id_t'(realloc_now)};
      realloc_now                 = -1;
    end
    stream_kill = '0;
    for (int s = 0; s < Cfg.NumStreams; s++) begin
      if ($urandom_range(9999) < rnd_realloc_pct) begin
        stream_kill[s] = 1'b1;
      end
    end
    if (kill_now >= 0) begin
      stream_kill[kill_now] = 1'b1;
      kill_now              = -1;
    end

    // Triggers and heads
    for (int l = 0; l < 2; l++) begin
      int slot;
      slot = cyc % 4;
      if (trig_queue[l].size() == 0 && $urandom_range(99) < rnd_trig_pct) begin
        trig_queue[l].push_back('{core: $urandom_range(rnd_cores - 1),
                                issue: $urandom_range(99) < rnd_issue_pct, addr: pool_addr(),
                                stream: $urandom_range(63), gen: $urandom_range(3)});
      end
      rsv_req[l] = '0;
      if (trig_queue[l].size() != 0) begin
        rsv_req[l] = '{valid: 1'b1, core: core_id_t'(trig_queue[l][0].core), port: 1'(l)};
      end
      head[l] = '0;
      if (head_pipe_valid[l][slot]) begin
        trig_t t;
        t = head_pipe[l][slot];
        head[l] = '{
            valid: 1'b1,
            issue: t.issue,
            core: core_id_t'(t.core),
            port: 1'(l),
            addr: t.addr,
            stream: stream_id_t'(t.stream),
            gen: gen_t'(t.gen)
        };
        head_pipe_valid[l][slot] = 0;
      end
    end

    // Ordinary candidates, held until accepted
    for (int c = 0; c < NumCores; c++) begin
      if (cand_taken[c]) begin
        cand[c]       = '0;
        cand_taken[c] = 0;
      end
      if (!cand[c].valid) begin
        if (cand_queue[c].size() == 0 && c < rnd_cores && $urandom_range(99) < rnd_cand_pct) begin
          cand_queue[c].push_back('{valid: 1'b1, addr: pool_addr(),
                                  stream: stream_id_t'($urandom), gen: gen_t'($urandom)});
        end
        if (cand_queue[c].size() != 0) begin
          cand[c] = cand_queue[c].pop_front();
        end
      end
    end

    // Demand lookups
    port_ready = $urandom_range(99) >= rnd_stall_pct;
    for (int c = 0; c < NumCores; c++) begin
      lookup[c] = '0;
      if (look_reg_valid[c]) begin
        bit valid_line;
        valid_line = 0;
        for (int i = 0; i < 2 * BankLines; i++) begin
          if (pb_state[c][i] == LineValid && pb_addr[c][i] == look_reg[c].addr) begin
            valid_line = 1;
          end
        end

        // Wanted hit on valid line only
        lookup[c] = '{
            valid: 1'b1,
            addr: look_reg[c].addr,
            asid: '0,
            vmid: '0,
            hit: look_reg[c].hit && valid_line,
            pending: 1'b0,
            bank_free: '0
        };
        look_reg_valid[c] = 0;
      end
      for (int b = 0; b < 2; b++) lookup[c].bank_free[b] = pb_has_invalid(c, b);
      lookup_req[c] = '0;
      if (look_queue[c].size() == 0 && c < rnd_cores && $urandom_range(99) < rnd_look_pct) begin
        look_queue[c].push_back('{addr: pool_addr(), hit: $urandom_range(99) < rnd_hit_pct});
      end
      if (look_queue[c].size() != 0) begin
        lookup_req[c] = '{valid: 1'b1, addr: look_queue[c][0].addr, asid: '0, vmid: '0};
        if (port_ready) begin
          look_reg[c]       = look_queue[c].pop_front();
          look_reg_valid[c] = 1;
        end
      end
    end

    // Registered buffer free counts
    for (int c = 0; c < NumCores; c++) begin
      for (int b = 0; b < 2; b++) begin
        pbuf_free[c][b] = pbuf_idx_t'(pb_free[c][b]);
      end
    end

    // LLC responses
    for (int p = 0; p < 2; p++) begin
      llc_rsp[p] = '0;
      if (!llc_hold[p]) begin
        for (int i = 0; i < llc_queue[p].size(); i++) begin
          if (llc_queue[p][i].due <= cyc) begin
            llc_entry_t e;
            e = llc_queue[p][i];
            llc_queue[p].delete(i);
            llc_rsp[p].valid  = 1'b1;
            llc_rsp[p].id     = inflight_idx_t'(e.id);
            llc_rsp[p].poison = $urandom_range(99) < llc_poison_pct;
            llc_rsp[p].data   = line_data(e.addr, e.id);
            if (llc_credit_early) begin
              // Credit already returned
            end else if (llc_credit_apart) begin
              llc_credit_owed[p]++;
            end else begin
              llc_rsp[p].credit = 1'b1;
            end
            llc_outstanding[p]--;
            break;
          end
        end
      end
      if (!llc_rsp[p].valid && stray_now[p] >= 0) begin
        llc_rsp[p].valid = 1'b1;
        llc_rsp[p].id    = inflight_idx_t'(stray_now[p]);
        llc_rsp[p].data  = line_data('0, stray_now[p]);
        stray_now[p]     = -1;
      end
      if (!llc_credit_hold[p] && llc_credit_owed[p] > 0 &&
          (llc_credit_period[p] > 0 ? cyc % llc_credit_period[p] == 0 : $urandom_range(1) == 1)) begin
        llc_rsp[p].credit = 1'b1;
        llc_credit_owed[p]--;
      end
    end
  endtask

  // Buffer answers
  function automatic void pb_answer();
    for (int c = 0; c < NumCores; c++) begin
      for (int l = 0; l < PbufProbes; l++) begin
        probe_hit[c][l] = pb_probe(c, probe_addr[c][l]);
      end
      for (int b = 0; b < 2; b++) begin
        pb_pick[c][b]    = -1;
        alloc_line[c][b] = '0;
        if (alloc[c][b].valid === 1'b1) begin
          pb_pick[c][b] = pb_choose(c, b);
          if (pb_pick[c][b] < 0) begin
            fail($sformatf("allocation in core %0d bank %0d without a non-pending line", c, b));
          end else begin
            alloc_line[c][b] = pbuf_idx_t'(pb_pick[c][b]);
          end
        end
      end
    end
  endfunction

  // End-of-cycle updates
  function automatic void env_update();
    // Lookup hits use lines
    for (int c = 0; c < NumCores; c++) begin
      if (lookup[c].valid && lookup[c].hit) begin
        for (int i = 0; i < 2 * BankLines; i++) begin
          if (pb_state[c][i] == LineValid && pb_addr[c][i] == lookup[c].addr) begin
            pb_state[c][i] = LineInvalid;
          end
        end
      end
    end

    // Fills before allocations
    for (int c = 0; c < NumCores; c++) begin
      for (int b = 0; b < 2; b++) begin
        if (fill[c][b].valid === 1'b1) begin
          int line;
          line = int'(fill[c][b].line);
          n_fill++;
          if (line / BankLines != b) begin
            fail($sformatf("fill of core %0d port %0d names line %0d of the other bank", c, b, line
                 ));
          end else if (pb_state[c][line] == LinePendingDrop) begin
            pb_state[c][line] = LineInvalid;
          end else if (pb_state[c][line] != LinePending || pb_id[c][line] != int'(fill[c][b].inflight)) begin
            fail($sformatf(
                 "fill of core %0d line %0d id %0d finds no pending line",
                 c,
                 line,
                 fill[c][b].inflight
                 ));
          end else begin
            pb_state[c][line] = fill[c][b].poison ? LineInvalid : LineValid;
            pb_age[c][line]   = cyc;
          end
        end
      end
    end

    for (int c = 0; c < NumCores; c++) begin
      for (int b = 0; b < 2; b++) begin
        if (alloc[c][b].valid === 1'b1 && pb_pick[c][b] >= 0) begin
          pb_state[c][pb_pick[c][b]] = LinePending;
          pb_addr[c][pb_pick[c][b]]  = alloc[c][b].addr;
          pb_id[c][pb_pick[c][b]]    = int'(alloc[c][b].inflight);
          pb_age[c][pb_pick[c][b]]   = cyc;
        end
      end
    end

    if (maint.inv_all) begin
      for (int c = 0; c < NumCores; c++) begin
        for (int i = 0; i < 2 * BankLines; i++) begin
          if (pb_state[c][i] == LineValid) pb_state[c][i] = LineInvalid;
          if (pb_state[c][i] == LinePending) pb_state[c][i] = LinePendingDrop;
        end
      end
    end
    pb_count();

    // LLC takes the requests
    for (int p = 0; p < 2; p++) begin
      if (llc_req[p].valid === 1'b1) begin
        llc_queue[p].push_back('{id: int'(llc_req[p].id), addr: llc_req[p].addr,
                               due: cyc + $urandom_range(llc_lat_max, llc_lat_min)});
        llc_outstanding[p]++;
        if (llc_credit_early) begin
          llc_credit_owed[p]++;
        end else if (llc_outstanding[p] > Credits) begin
          fail($sformatf(
               "port %0d has %0d requests outstanding, above its credits", p, llc_outstanding[p]));
        end
        issue_log.push_back('{cyc: cyc, port: p, core: int'(llc_req[p].core),
                            addr: llc_req[p].addr, id: int'(llc_req[p].id), head: iss_head_now[p]
                            });
        n_issued_core[int'(llc_req[p].core)]++;
      end
    end

    // Drops
    for (int c = 0; c < NumCores; c++) begin
      if (cand_drop[c].valid === 1'b1) begin
        drop_log.push_back('{cyc: cyc, head: 0, who: c, stream: int'(cand_drop[c].stream),
                           gen: int'(cand_drop[c].gen)});
        n_cand_drop++;
      end
    end
    for (int l = 0; l < 2; l++) begin
      if (head_drop[l].valid === 1'b1) begin
        drop_log.push_back('{cyc: cyc, head: 1, who: l, stream: int'(head_drop[l].stream),
                           gen: int'(head_drop[l].gen)});
        n_head_drop++;
      end
    end
    n_stray += int'(err_cnt.stray);
    for (int c = 0; c < NumCores; c++) begin
      n_filt[c][FiltInflight] += int'(cnt[c].filt_inflight);
      n_filt[c][FiltHeld] += int'(cnt[c].filt_held);
      n_filt[c][FiltRecent] += int'(cnt[c].filt_recent);
      n_filt[c][FiltDemand] += int'(cnt[c].filt_demand);
    end
  endfunction

  task automatic cycle_body();
    check_registered();
    drive_inputs();
    #1;
    pb_answer();
    #1;
    m_grants();
    check_comb();

    // Granted triggers become heads
    for (int l = 0; l < 2; l++) begin
      if (rsv_req[l].valid) begin
        if (rsv_gnt[l]) begin
          head_pipe[l][(cyc+2)%4]       = trig_queue[l][0];
          head_pipe_valid[l][(cyc+2)%4] = 1;
          n_grant++;
        end else begin
          n_refuse++;
        end
        void'(trig_queue[l].pop_front());
      end
    end

    // The model sees the buffer as the DUT did, before this cycle's updates.
    iss_head_now = m_iss_head;
    m_step();
    env_update();
    for (int c = 0; c < NumCores; c++) begin
      cand_taken[c] = cand[c].valid && cand_ready[c];
    end
    cyc++;
  endtask

  // One process runs every cycle, so that the cycle body is built once.
  event cycle_done;
  bit   reset_pending;
  bit   reset_offer;

  initial begin
    reset_pending = 1;
    #1;
    if (active) begin
      forever begin
        @(negedge clk);
        if (reset_pending) begin
          rst_ni = 1'b0;
          env_clear();
          repeat (3) @(negedge clk);
          if (reset_offer) begin
            for (int c = 0; c < NumCores; c++) offer(c, 40'hE000 + line_addr_t'(c), c);
          end
          rst_ni = 1'b1;

          // Release cycle takes nothing
          if (cand_ready !== '0) fail("candidate ready in the cycle reset is released");
          reset_pending = 0;
        end
        cycle_body();
        ->cycle_done;
      end
    end
  end

  task automatic run(int n);
    repeat (n) @(cycle_done);
  endtask

  // Drain queues and responses
  task automatic settle();
    int guard;
    guard = 0;
    while (guard < 2000) begin
      bit busy;
      busy = 0;
      for (int l = 0; l < 2; l++) begin
        busy |= trig_queue[l].size() != 0;
        for (int s = 0; s < 4; s++) busy |= head_pipe_valid[l][s];
        busy |= llc_queue[l].size() != 0 || m_iss_valid[l] || m_fill_valid[l] || m_slot_valid[l] ||
                (llc_credit_owed[l] != 0 && !llc_credit_hold[l]);
      end
      for (int c = 0; c < NumCores; c++) begin
        busy |= cand_queue[c].size() != 0 || (cand[c].valid && !cand_taken[c]) || m_main_valid[c] ||
                m_skid_valid[c];
      end
      if (!busy) break;
      run(1);
      guard++;
    end
    run(4);
  endtask

  task automatic do_reset(bit offer_at_release = 0);
    reset_offer   = offer_at_release;
    reset_pending = 1;
    @(cycle_done);
  endtask

  function automatic void env_clear();
    maint       = '0;
    head        = '0;
    cand        = '0;
    rsv_req     = '0;
    lookup      = '0;
    lookup_req  = '0;
    port_ready  = 1'b0;
    probe_hit   = '0;
    alloc_line  = '0;
    realloc     = '0;
    stream_kill = '0;
    llc_rsp     = '0;
    pb_reset();
    m_reset();
    for (int l = 0; l < 2; l++) begin
      trig_queue[l].delete();
      llc_queue[l].delete();
      llc_outstanding[l] = 0;
      llc_credit_owed[l] = 0;
      stray_now[l]       = -1;
      for (int s = 0; s < 4; s++) head_pipe_valid[l][s] = 0;
    end
    for (int c = 0; c < NumCores; c++) begin
      cand_queue[c].delete();
      look_queue[c].delete();
      look_reg_valid[c] = 0;
      cand_taken[c]     = 0;
      for (int b = 0; b < 2; b++) pbuf_free[c][b] = pbuf_idx_t'(pb_free[c][b]);
    end
    m_iss_head  = '{0, 0};
    inv_all_now = 0;
    realloc_now = -1;
    kill_now    = -1;
  endfunction

  // ==========================================================================
  // Directed helpers
  // ==========================================================================

  function automatic void trig(int lane, int core, bit issue, line_addr_t addr, int stream,
                               int gen = 0);
    trig_queue[lane].push_back('{core: core, issue: issue, addr: addr, stream: stream, gen: gen
                               });
  endfunction

  function automatic void offer(int core, line_addr_t addr, int stream, int gen = 0);
    cand_queue[core].push_back('{valid: 1'b1, addr: addr, stream: stream_id_t'(stream),
                               gen: gen_t'(gen)});
  endfunction

  function automatic int count_issued(int core, line_addr_t addr, int from_cyc = 0);
    int n;
    n = 0;
    foreach (issue_log[i]) begin
      if (issue_log[i].core == core && issue_log[i].addr == addr && issue_log[i].cyc >= from_cyc)
        n++;
    end
    return n;
  endfunction

  // Filter counts since mark
  int filt_mark[NumCores][FiltReasons];

  function automatic void mark_filt();
    filt_mark = n_filt;
  endfunction

  function automatic bit filt_moved(int core, int reason, int count);
    for (int r = 0; r < FiltReasons; r++) begin
      if (n_filt[core][r] - filt_mark[core][r] != ((r == reason) ? count : 0)) return 0;
    end
    return 1;
  endfunction

  function automatic int count_dropped(bit is_head, int who, int stream, int from_cyc = 0);
    int n;
    n = 0;
    foreach (drop_log[i]) begin
      if (drop_log[i].head == is_head && drop_log[i].who == who && drop_log[i].stream == stream &&
          drop_log[i].cyc >= from_cyc)
        n++;
    end
    return n;
  endfunction

  function automatic int issue_cycle(int core, line_addr_t addr, int from_cyc);
    foreach (issue_log[i]) begin
      if (issue_log[i].core == core && issue_log[i].addr == addr && issue_log[i].cyc >= from_cyc) begin
        return issue_log[i].cyc;
      end
    end
    return -1;
  endfunction

  function automatic void expect_true(bit cond, string what);
    if (!cond) begin
      fail($sformatf("expected: %s", what));
    end
  endfunction

  // Fill one line
  task automatic prefill(int core, line_addr_t addr, int stream);
    offer(core, addr, stream);
    settle();
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Resource grants and refusals
  task automatic test_rsv_grant();
    int start;
    int core;
    core = 3 % NumCores;

    // One free line in bank
    pb_block(core, 0, 1);
    pb_count();
    run(1);
    trig(0, core, 0, 40'h100, 1);
    run(1);
    expect_true(n_grant == 1 && n_refuse == 0, "grant with one free line in the bank");
    trig(0, core, 0, 40'h101, 2);
    run(1);
    expect_true(n_refuse == 1 && n_refuse_bank == 1, "refusal when the only line is reserved");
    run(2);
    trig(0, core, 0, 40'h102, 3);
    run(1);
    expect_true(n_grant == 2, "grant after the reservation returned");
    run(3);

    // Reserved head takes line
    trig(0, core, 1, 40'h200, 4);
    run(3);
    trig(0, core, 1, 40'h201, 5);
    run(1);
    expect_true(n_refuse == 2 && n_refuse_bank == 2, "refusal while the head is being requested");
    settle();
    pb_unblock(core, 0);
    pb_count();
    run(2);

    // Credits exhausted
    llc_credit_apart = 1;
    llc_credit_hold  = '{1, 1};
    for (int i = 0; i < 200; i++) begin
      offer(i % NumCores, 40'h1000 + line_addr_t'(i), 8);
    end
    run(260);
    expect_true(m_credit[0] == CreditSpare && m_credit[1] == CreditSpare,
                "ordinaries leave one credit per port");
    start = n_refuse_credit;
    trig(0, 0, 1, 40'h3000, 9);
    trig(1, 1, 1, 40'h3001, 10);
    run(1);
    expect_true(n_refuse_credit == start, "last credit granted to a reservation");
    trig(0, 2 % NumCores, 1, 40'h3002, 11);
    run(1);
    expect_true(n_refuse_credit == start + 1, "refusal without a credit");
    run(4);
    expect_true(m_credit[0] == 0 && m_credit[1] == 0, "heads used the last credits");
    llc_credit_hold = '{0, 0};
    settle();
    llc_credit_apart = 0;
    settle();
    expect_true(m_credit[0] == Credits && m_credit[1] == Credits, "every credit returned");

    // In-flight table full
    llc_hold = '{1, 1};
    for (int i = 0; i < 200; i++) begin
      offer(i % NumCores, 40'h8000 + line_addr_t'(i), 12);
    end
    run(260);
    expect_true(m_free_count() == InflightSpare, "ordinaries leave four free entries");
    start = n_refuse_inflight;
    for (int i = 0; i < 2; i++) begin
      trig(0, 0, 1, 40'h9000 + line_addr_t'(2 * i), 13);
      trig(1, 1, 1, 40'h9001 + line_addr_t'(2 * i), 14);
    end
    run(2);
    expect_true(n_refuse_inflight == start, "four reservations fit the spare entries");
    trig(0, 0, 1, 40'h9100, 15);
    run(1);
    expect_true(n_refuse_inflight == start + 1, "refusal with every entry reserved");
    run(4);
    expect_true(m_free_count() == 0, "heads took the last entries");
    for (int c = 0; c < NumCores; c++) cand_queue[c].delete();
    llc_hold = '{0, 0};
    settle();
    expect_true(m_free_count() == Entries, "every entry freed");

    // The table limit on lane 1 counts the grant of lane 0 in the same cycle.
    // Credits come back when the LLC takes a request, so only the table limits.
    llc_credit_early = 1;
    llc_hold         = '{1, 1};
    for (int i = 0; i < 200; i++) begin
      offer(i % NumCores, 40'hF000 + line_addr_t'(i), 16);
    end
    run(260);
    expect_true(m_free_count() == InflightSpare, "ordinaries leave four free entries");
    for (int c = 0; c < NumCores; c++) cand_queue[c].delete();
    start = n_grant;
    trig(0, 0, 1, 40'hF800, 17);
    trig(1, 1, 1, 40'hF801, 18);
    run(1);
    trig(0, 2 % NumCores, 1, 40'hF802, 19);
    run(1);
    expect_true(n_grant == start + 3 && m_held() == 3, "three reservations held");
    trig(0, 3 % NumCores, 1, 40'hF803, 20);
    trig(1, 4 % NumCores, 1, 40'hF804, 21);
    run(1);
    expect_true(n_grant == start + 4 && rsv_gnt == 2'b01,
                "lane 1 refused after lane 0 took the last entry");
    run(4);
    expect_true(m_free_count() == 0, "heads took the last entries");
    llc_hold = '{0, 0};
    settle();
    llc_credit_early = 0;
    settle();
    expect_true(m_free_count() == Entries && m_credit[0] == Credits && m_credit[1] == Credits,
                "every entry and credit back");
  endtask

  // Head ahead of ordinaries
  task automatic test_head_latency();
    int head_cyc;
    rnd_cand_pct = 100;
    run(20);
    for (int n = 0; n < 40; n++) begin
      int lane;
      int grants;
      lane   = n % 2;
      grants = n_grant;
      trig(lane, n % NumCores, 1, 40'h7700_0000 + line_addr_t'(n), 20 + n % 8);
      run(1);
      expect_true(n_grant == grants + 1, "reservation granted");
      head_cyc = cyc + 1;
      run(3);

      // Head request one cycle later
      begin
        bit found;
        found = 0;
        foreach (issue_log[i]) begin
          if (issue_log[i].addr == 40'h7700_0000 + line_addr_t'(n) && issue_log[i].port == lane &&
              issue_log[i].cyc == head_cyc + 1)
            found = 1;
        end
        expect_true(found, $sformatf(
                    "head %0d requested on port %0d one cycle after head_i", n, lane));
      end
    end
    rnd_cand_pct = 0;
    settle();
  endtask

  // Equal issue shares
  task automatic test_rr_fair();
    int start;
    int total;
    int mean;
    for (int c = 0; c < NumCores; c++) n_issued_core[c] = 0;
    pool_size    = 1 << 20;
    rnd_cand_pct = 100;
    llc_lat_min  = 10;
    llc_lat_max  = 30;
    run(50);
    for (int c = 0; c < NumCores; c++) n_issued_core[c] = 0;
    start = cyc;
    run(2000);
    total = 0;
    for (int c = 0; c < NumCores; c++) total += n_issued_core[c];
    mean = total / NumCores;
    for (int c = 0; c < NumCores; c++) begin
      expect_true(n_issued_core[c] >= mean - 2 && n_issued_core[c] <= mean + 2, $sformatf(
                  "core %0d issued %0d, mean %0d", c, n_issued_core[c], mean));
    end
    $display("rr_fair: %0d issues in %0d cycles, %0d drops", total, cyc - start, n_cand_drop);
    expect_true(total >= (cyc - start) * 19 / 10, "two issues per cycle sustained");
    rnd_cand_pct = 0;
    settle();
  endtask

  // One issue per port and core
  task automatic test_port_core();
    int c1;
    c1 = 1 % NumCores;
    trig(0, 0, 1, 40'h5000, 30);
    trig(1, 0, 1, 40'h5001, 31);
    run(1);
    expect_true(rsv_gnt == 2'b11, "two reservations of one core");
    run(3);
    expect_true(count_issued(0, 40'h5000) == 1 && count_issued(0, 40'h5001) == 1,
                "two heads of one core issued in one cycle");
    settle();

    // Head blocks own core only
    trig(0, 0, 1, 40'h5100, 32);
    run(1);
    offer(0, 40'h5101, 33);
    offer(c1, 40'h5102, 34);
    run(4);
    foreach (issue_log[i]) begin
      if (issue_log[i].addr == 40'h5101) begin
        expect_true(issue_log[i].cyc > cyc - 2, "ordinary of the head's core waits a cycle");
      end
    end
    settle();
    expect_true(count_issued(0, 40'h5101) == 1 && count_issued(c1, 40'h5102) == 1,
                "ordinaries issued after the head");

    // Same-core ordinaries serialized
    offer(2 % NumCores, 40'h5200, 35);
    offer(2 % NumCores, 40'h5201, 36);
    settle();
    begin
      int first;
      int second;
      first  = -1;
      second = -1;
      foreach (issue_log[i]) begin
        if (issue_log[i].addr == 40'h5200) first = issue_log[i].cyc;
        if (issue_log[i].addr == 40'h5201) second = issue_log[i].cyc;
      end
      expect_true(first >= 0 && second > first, "one issue per core per cycle");
    end

    // Ordinary behind head waits
    settle();
    begin
      int t;
      t = cyc;
      trig(0, 0, 1, 40'h5300, 37);
      offer(c1, 40'h5301, 38);
      settle();
      expect_true(issue_cycle(0, 40'h5300, t) == t + 3, "head requested in g+3");
      expect_true(issue_cycle(c1, 40'h5301, t) == t + 4, "ordinary waits behind the head");
    end
  endtask

  // Drop rules one by one
  task automatic test_drops();
    int c0;
    int c1;
    int c2;
    int t;
    c0 = 0;
    c1 = 1 % NumCores;
    c2 = 2 % NumCores;

    // Filter hit
    prefill(c0, 40'hA000, 40);
    look_queue[c0].push_back('{addr: 40'hA000, hit: 1'b1});
    rnd_hit_pct = 100;
    run(2);
    expect_true(!pb_probe(c0, 40'hA000), "line used");
    t = cyc;
    mark_filt();
    offer(c0, 40'hA000, 41);
    settle();
    expect_true(count_dropped(0, c0, 41, t) == 1 && count_issued(c0, 40'hA000, t) == 0,
                "filter drops a recently issued line");
    expect_true(filt_moved(c0, FiltRecent, 1), "filter drop counted as recent");

    // Other core in flight
    llc_hold = '{1, 1};
    offer(c1, 40'hA101, 42);
    run(4);
    t = cyc;
    mark_filt();
    offer(c2, 40'hA101, 43);
    run(6);
    expect_true(count_dropped(0, c2, 43, t) == 1, "in-flight line of another core dropped");
    expect_true(filt_moved(c2, FiltInflight, 1), "in-flight drop counted as in flight");
    llc_hold = '{0, 0};
    settle();

    // Owner buffer holds the line
    pb_preload(c2, 1, 40'hA202);
    pb_count();
    t = cyc;
    mark_filt();
    offer(c2, 40'hA202, 44);
    settle();
    expect_true(count_dropped(0, c2, 44, t) == 1 && count_issued(c2, 40'hA202, t) == 0,
                "line in the owner's buffer dropped");
    expect_true(filt_moved(c2, FiltHeld, 1), "buffer drop counted as held");

    // Held and recent, counted held
    prefill(c0, 40'hAB0B, 58);
    expect_true(pb_probe(c0, 40'hAB0B), "prefetched line held");
    mark_filt();
    offer(c0, 40'hAB0B, 59);
    settle();
    expect_true(filt_moved(c0, FiltHeld, 1), "held and recent drop counted once as held");
    t = cyc;
    offer(c1, 40'hA202, 45);
    settle();
    expect_true(count_issued(c1, 40'hA202, t) == 1, "line in another core's buffer issued");

    // Head and ordinary, one line
    t = cyc;
    mark_filt();
    trig(0, c0, 1, 40'hA303, 46);
    run(1);
    offer(c1, 40'hA303, 47);
    run(8);
    expect_true(count_issued(c0, 40'hA303, t) == 1 && count_dropped(0, c1, 47, t) == 1,
                "ordinary equal to the head dropped");
    expect_true(filt_moved(c1, FiltInflight, 1), "drop equal to the head counted as in flight");

    // Two ordinaries, one line
    t = cyc;
    offer(c1, 40'hA404, 48);
    offer(c2, 40'hA404, 49);
    settle();
    expect_true(count_issued(c1, 40'hA404, t) + count_issued(c2, 40'hA404, t) == 1 && count_dropped(
                0, c1, 48, t) + count_dropped(0, c2, 49, t) == 1,
                "second of two equal ordinaries dropped");

    // Two heads, lane 1 dropped
    t = cyc;
    trig(0, c0, 1, 40'hA505, 50);
    trig(1, c1, 1, 40'hA505, 51);
    settle();
    expect_true(count_issued(c0, 40'hA505, t) == 1 && count_dropped(1, 1, 51, t) == 1,
                "second head on one line dropped");

    // Same-cycle demand miss
    t = cyc;
    mark_filt();
    offer(c1, 40'hA606, 52);
    run(1);
    look_queue[c1].push_back('{addr: 40'hA606, hit: 1'b0});
    settle();
    expect_true(count_dropped(0, c1, 52, t) == 1 && count_issued(c1, 40'hA606, t) == 0,
                "demand miss of the same cycle drops");
    expect_true(filt_moved(c1, FiltDemand, 1), "demand drop counted as demand");

    // Demand miss one cycle before
    t = cyc;
    look_queue[c1].push_back('{addr: 40'hA707, hit: 1'b0});
    offer(c1, 40'hA707, 53);
    settle();
    expect_true(count_dropped(0, c1, 53, t) == 1 && count_issued(c1, 40'hA707, t) == 0,
                "demand miss of the previous cycle drops");

    // Demand miss four cycles before
    t = cyc;
    look_queue[c1].push_back('{addr: 40'hA808, hit: 1'b0});
    run(2);
    offer(c1, 40'hA808, 54);
    settle();
    expect_true(count_issued(c1, 40'hA808, t) == 1, "older demand miss does not drop");

    // Other core's demand miss
    t = cyc;
    offer(c1, 40'hA909, 55);
    run(1);
    look_queue[c2].push_back('{addr: 40'hA909, hit: 1'b0});
    settle();
    expect_true(count_issued(c1, 40'hA909, t) == 1, "demand miss of another core does not drop");

    // Filtered head returns reservation
    t = cyc;
    mark_filt();
    trig(0, c0, 1, 40'hA000, 56);
    settle();
    expect_true(count_dropped(1, 0, 56, t) == 1 && m_rsv_lane[0] == 0,
                "head dropped by the filter");
    expect_true(filt_moved(c0, FiltRecent, 1), "head filter drop counted as recent");

    // Head dropped by demand
    t = cyc;
    mark_filt();
    trig(1, c2, 1, 40'hAA0A, 57);
    run(2);
    look_queue[c2].push_back('{addr: 40'hAA0A, hit: 1'b0});
    settle();
    expect_true(count_dropped(1, 1, 57, t) == 1, "head dropped by a demand miss");
    expect_true(filt_moved(c2, FiltDemand, 1), "head demand drop counted as demand");

    // Invalidate-all clears the filter
    inv_all_now = 1;
    run(1);
    t = cyc;
    offer(c0, 40'hA000, 58);
    settle();
    expect_true(count_issued(c0, 40'hA000, t) == 1, "filter cleared by invalidate-all");
  endtask

  // Lookup handshakes at fixed offsets before the request cycle r: r-1 and
  // r-2 drop, r-3 follows the kept miss check, r-4 issues
  task automatic test_demand_offsets();
    int         c1;
    int         t;
    int         r;
    int         stream;
    line_addr_t addr;
    c1 = 1 % NumCores;

    // Ordinary candidates: offered in t, picked in t+1, judged in its slot
    // in t+2, requested in t+3
    for (int k = 1; k <= 4; k++) begin
      settle();
      addr   = 40'hC000 + line_addr_t'(k);
      stream = 10 + k;
      if (k >= 3) begin
        look_queue[c1].push_back('{addr: addr, hit: 1'b0});
        run(k - 3);
        t = cyc;
        r = t + 3;
        offer(c1, addr, stream);
      end else begin
        t = cyc;
        r = t + 3;
        offer(c1, addr, stream);
        run(3 - k);
        look_queue[c1].push_back('{addr: addr, hit: 1'b0});
      end
      settle();
      $display("ordinary, lookup at r-%0d: issued %0d in %0d, dropped %0d", k, count_issued(
               c1, addr, t), issue_cycle(c1, addr, t), count_dropped(0, c1, stream, t));
      if (k <= 2) begin
        expect_true(count_issued(c1, addr, t) == 0 && count_dropped(0, c1, stream, t) == 1,
                    $sformatf("ordinary dropped by a lookup at r-%0d", k));
      end else if (k == 4) begin
        expect_true(issue_cycle(c1, addr, t) == r, "ordinary requested in r after a lookup at r-4");
      end else begin
        expect_true(count_issued(c1, addr, t) + count_dropped(0, c1, stream, t) == 1,
                    "ordinary either issued or dropped after a lookup at r-3");
      end
    end

    // Request cycle without lookup
    settle();
    t = cyc;
    offer(c1, 40'hC010, 20);
    settle();
    expect_true(issue_cycle(c1, 40'hC010, t) == t + 3,
                "ordinary requested three cycles after the offer");

    // Stalled lookup is no handshake
    settle();
    t = cyc;
    offer(c1, 40'hC011, 21);
    run(2);
    look_queue[c1].push_back('{addr: 40'hC011, hit: 1'b0});
    rnd_stall_pct = 100;
    run(1);
    rnd_stall_pct = 0;
    settle();
    expect_true(issue_cycle(c1, 40'hC011, t) == t + 3, "lookup without port_ready does not drop");

    // Heads: reserved in g, presented in g+2, requested in g+3
    for (int k = 1; k <= 4; k++) begin
      settle();
      addr   = 40'hC100 + line_addr_t'(k);
      stream = 30 + k;
      t      = cyc;
      r      = t + 3;
      if (k == 4) begin
        look_queue[c1].push_back('{addr: addr, hit: 1'b0});
        run(1);
        t = cyc;
        r = t + 3;
        trig(1, c1, 1, addr, stream);
      end else begin
        trig(1, c1, 1, addr, stream);
        run(r - k - t);
        look_queue[c1].push_back('{addr: addr, hit: 1'b0});
      end
      settle();
      $display("head, lookup at r-%0d: issued %0d in %0d, dropped %0d", k, count_issued(c1, addr, t
               ), issue_cycle(c1, addr, t), count_dropped(1, 1, stream, t));
      if (k <= 2) begin
        expect_true(count_issued(c1, addr, t) == 0 && count_dropped(1, 1, stream, t) == 1,
                    $sformatf("head dropped by a lookup at r-%0d", k));
      end else if (k == 4) begin
        expect_true(issue_cycle(c1, addr, t) == r, "head requested in r after a lookup at r-4");
      end else begin
        expect_true(count_issued(c1, addr, t) + count_dropped(1, 1, stream, t) == 1,
                    "head either issued or dropped after a lookup at r-3");
      end
    end
  endtask

  // Withdraw stream next cycle
  function automatic void withdraw(bit kill, int stream);
    if (kill) kill_now = stream;
    else realloc_now = stream;
  endfunction

  // Withdrawn candidates leave silently
  task automatic check_withdraw(bit kill, line_addr_t base);
    string what;
    int    c0;
    int    c1;
    int    t;
    what = kill ? "kill" : "reallocation";
    c0   = 0;
    c1   = 1 % NumCores;

    // Waiting main and skid
    pb_block(c0, 0, 0);
    pb_block(c0, 1, 0);
    pb_count();
    t = cyc;
    offer(c0, base, 5, 1);
    offer(c0, base + 1, 5, 1);
    run(4);
    expect_true(m_main_valid[c0] && m_skid_valid[c0], {what, ": two candidates wait"});
    withdraw(kill, 5);
    run(1);
    expect_true(!m_main_valid[c0] && !m_skid_valid[c0], {what, ": waiting candidates removed"});
    pb_unblock(c0, 0);
    pb_unblock(c0, 1);
    pb_count();
    settle();
    expect_true(count_issued(c0, base, t) == 0 && count_issued(c0, base + 1, t
                ) == 0 && count_dropped(0, c0, 5, t) == 0, {
                what, ": old candidates neither issued nor dropped"});

    // Only named stream leaves
    pb_block(c0, 0, 0);
    pb_block(c0, 1, 0);
    pb_count();
    t = cyc;
    offer(c0, base + 'h100, 6);
    offer(c0, base + 'h101, 7);
    run(4);
    withdraw(kill, 6);
    run(1);
    pb_unblock(c0, 0);
    pb_unblock(c0, 1);
    pb_count();
    settle();
    expect_true(count_issued(c0, base + 'h100, t) == 0 && count_dropped(0, c0, 6, t
                ) == 0 && count_issued(c0, base + 'h101, t) == 1, {what, ": other stream kept"});

    // Handshake in withdrawal cycle
    settle();
    t = cyc;
    offer(c1, base + 'h200, 8);
    withdraw(kill, 8);
    run(1);
    expect_true(cand_taken[c1], {what, ": candidate handshaked in the same cycle"});
    settle();
    expect_true(count_issued(c1, base + 'h200, t) == 0 && count_dropped(0, c1, 8, t) == 0, {
                what, ": candidate handshaked in the same cycle dropped silently"});

    // Withdrawn in port slot
    settle();
    t = cyc;
    offer(c1, base + 'h250, 12);
    run(2);
    withdraw(kill, 12);
    settle();
    expect_true(count_issued(c1, base + 'h250, t) == 0 && count_dropped(0, c1, 12, t) == 0, {
                what, ": candidate withdrawn in its slot leaves silently"});
  endtask

  // A head of the reallocation cycle belongs to the new context.
  task automatic test_realloc();
    int c1;
    int t;
    c1 = 1 % NumCores;
    check_withdraw(0, 40'hD000);

    // Head of new context
    settle();
    t = cyc;
    trig(0, c1, 1, 40'hD300, 9, 2);
    run(2);
    realloc_now = 9;
    settle();
    expect_true(count_issued(c1, 40'hD300, t) == 1, "head of the new context issued");

    // Candidate of new context
    t = cyc;
    offer(c1, 40'hD400, 9, 3);
    settle();
    expect_true(count_issued(c1, 40'hD400, t) == 1, "candidate of the new context issued");
  endtask

  // Kill withdraws candidates
  task automatic test_kill();
    check_withdraw(1, 40'hC000);
  endtask

  // A request stays in the in-flight table across an invalidate-all until its
  // response arrives, so the line is not requested again meanwhile.
  task automatic test_p21_inv_all_inflight();
    int c0;
    int c1;
    int t;
    c0          = 0;
    c1          = 1 % NumCores;
    llc_lat_min = 60;
    llc_lat_max = 60;
    t           = cyc;
    offer(c0, 40'hF000, 3);
    run(5);
    expect_true(issue_cycle(c0, 40'hF000, t) == t + 3,
                "first request three cycles after the offer");
    inv_all_now = 1;
    run(2);
    mark_filt();
    t = cyc;
    offer(c1, 40'hF000, 7);
    offer(c0, 40'hF000, 4);
    run(20);
    expect_true(count_issued(c1, 40'hF000, t) == 0 && count_issued(c0, 40'hF000, t) == 0,
                "line requested again while its request is at the LLC");
    expect_true(filt_moved(c1, FiltInflight, 1) && filt_moved(c0, FiltInflight, 1),
                "candidates behind an invalidate-all not dropped as in flight");
    settle();
    t = cyc;
    offer(c1, 40'hF000, 7);
    settle();
    expect_true(count_issued(c1, 40'hF000, t) == 1, "line not requested after the response");
  endtask

  // A head and an ordinary candidate for one line judged in one cycle: the head
  // is requested and the ordinary one is dropped as in flight. An ordinary
  // candidate without a buffer line waits and is not dropped.
  task automatic test_p17_head_first();
    int c0;
    int c1;
    int t;
    c0 = 0;
    c1 = 1 % NumCores;
    for (int lane = 0; lane < 2; lane++) begin
      for (int same_core = 0; same_core < 2; same_core++) begin
        int         oc;
        line_addr_t addr;
        oc   = same_core ? c0 : c1;
        addr = 40'hF100 + line_addr_t'(2 * lane + same_core);
        settle();
        mark_filt();
        t = cyc;
        trig(lane, c0, 1, addr, 20 + lane);
        offer(oc, addr, 24);
        settle();
        expect_true(issue_cycle(c0, addr, t) == t + 3, $sformatf(
                    "head on lane %0d not requested in g+3", lane));
        expect_true(count_issued(c0, addr, t) + ((oc == c0) ? 0 : count_issued(oc, addr, t)) == 1,
                    $sformatf("line requested twice, head lane %0d", lane));
        expect_true(count_dropped(0, oc, 24, t) == 1 && count_dropped(1, lane, 20 + lane, t) == 0,
                    $sformatf("ordinary candidate not the one dropped, head lane %0d", lane));
        expect_true(filt_moved(oc, FiltInflight, 1), $sformatf(
                    "ordinary loser not counted as in flight, head lane %0d", lane));
      end
    end

    // No line, wait without drop
    settle();
    pb_block(c1, 0, 0);
    pb_block(c1, 1, 0);
    pb_count();
    t = cyc;
    offer(c1, 40'hF200, 25);
    run(30);
    expect_true(count_issued(c1, 40'hF200, t) == 0 && count_dropped(0, c1, 25, t) == 0,
                "candidate without a buffer line issued or dropped");
    pb_unblock(c1, 0);
    pb_unblock(c1, 1);
    pb_count();
    settle();
    expect_true(count_issued(c1, 40'hF200, t) == 1, "waiting candidate not issued");
  endtask

  // A candidate of a stream killed or reallocated in cycle n is requested in
  // cycle n or earlier, or not at all and without an event.
  task automatic test_p14_withdraw();
    int c1;
    c1 = 1 % NumCores;
    for (int kind = 0; kind < 2; kind++) begin
      for (int k = 0; k <= 5; k++) begin
        int         t;
        int         r;
        int         stream;
        line_addr_t addr;
        stream = 30 + k;
        addr   = 40'hF300 + line_addr_t'(16 * kind + k);
        settle();
        t = cyc;
        offer(c1, addr, stream);
        run(k);
        if (kind == 0) realloc_now = stream;
        else kill_now = stream;
        settle();
        r = issue_cycle(c1, addr, t);
        expect_true(
            (r < 0 && count_dropped(0, c1, stream, t) == 0) || (r >= 0 && r <= t + k), $sformatf(
            "%s in cycle o+%0d: request in %0d, o = %0d", kind ? "kill" : "reallocation", k, r, t));
        if (k <= 2) expect_true(r < 0, $sformatf("requested after a withdrawal in o+%0d", k));
      end
    end
  endtask

  // A lookup of the line handshaked while the taken candidate waits for a
  // buffer line stops its request.
  task automatic test_p13_wait_lookup();
    int c1;
    int t;
    c1 = 1 % NumCores;
    settle();
    pb_block(c1, 0, 0);
    pb_block(c1, 1, 0);
    pb_count();
    mark_filt();
    t = cyc;
    offer(c1, 40'hF400, 40);
    run(6);
    look_queue[c1].push_back('{addr: 40'hF400, hit: 1'b0});
    run(8);
    pb_unblock(c1, 0);
    pb_unblock(c1, 1);
    pb_count();
    settle();
    expect_true(count_issued(c1, 40'hF400, t) == 0, "line requested after its core missed on it");
    expect_true(count_dropped(0, c1, 40, t) == 1 && filt_moved(c1, FiltDemand, 1),
                "candidate not dropped under the demand rule");
  endtask

  // Filter keyed by core and line
  task automatic test_r10();
    int t;
    int c1;
    c1          = 1 % NumCores;
    rnd_hit_pct = 100;

    // Two lines used, offered again
    t           = cyc;
    trig(0, 0, 1, 40'hB000, 60);
    trig(1, 0, 1, 40'hB001, 61);
    settle();
    begin
      int cx;
      int cy;
      cx = -1;
      cy = -2;
      foreach (issue_log[i]) begin
        if (issue_log[i].addr == 40'hB000 && issue_log[i].cyc >= t) cx = issue_log[i].cyc;
        if (issue_log[i].addr == 40'hB001 && issue_log[i].cyc >= t) cy = issue_log[i].cyc;
      end
      expect_true(cx == cy, "X and Y issued in one cycle");
    end
    look_queue[0].push_back('{addr: 40'hB000, hit: 1'b1});
    look_queue[0].push_back('{addr: 40'hB001, hit: 1'b1});
    run(3);
    expect_true(!pb_probe(0, 40'hB000) && !pb_probe(0, 40'hB001), "X and Y used");
    t = cyc;
    offer(0, 40'hB000, 62);
    offer(0, 40'hB001, 63);
    settle();
    expect_true(count_dropped(0, 0, 62, t) == 1 && count_dropped(0, 0, 63, t) == 1,
                "X and Y both dropped on the second offer");

    // Other core not dropped
    t = cyc;
    offer(c1, 40'hB000, 62);
    offer(c1, 40'hB001, 63);
    settle();
    expect_true(count_issued(c1, 40'hB000, t) == 1 && count_issued(c1, 40'hB001, t) == 1,
                "second core issues the lines the first core used");

    // Two cores, shared leaves
    issue_log.delete();
    for (int gap_idx = 0; gap_idx < 3; gap_idx++) begin
      int         gap;
      int         first_core;
      int         second_core;
      line_addr_t base;
      int         n0;
      int         n1;
      gap         = 100 << gap_idx;
      first_core  = (2 * gap_idx) % NumCores;
      second_core = (2 * gap_idx + 1) % NumCores;
      base        = 40'hC0_0000 + line_addr_t'(gap_idx) * 40'h1_0000;
      t           = cyc;
      for (int k = 0; k < 40; k++) begin
        offer(first_core, base + line_addr_t'(k * 7), k);
      end
      run(30);
      for (int k = 0; k < 40; k++) begin
        look_queue[first_core].push_back('{addr: base + line_addr_t'(k * 7), hit: 1'b1});
        run(1);
      end
      run(gap - 70);
      for (int k = 0; k < 40; k++) begin
        offer(second_core, base + line_addr_t'(k * 7), k);
      end
      settle();
      n0 = 0;
      n1 = 0;
      for (int k = 0; k < 40; k++) begin
        n0 += count_issued(first_core, base + line_addr_t'(k * 7), t);
        n1 += count_issued(second_core, base + line_addr_t'(k * 7), t);
      end
      $display("r10: gap %0d, first core issued %0d, second core issued %0d", gap, n0, n1);
      expect_true(n0 == 40 && n1 == 40, $sformatf("equal coverage at gap %0d", gap));
    end
  endtask

  // Full table released
  task automatic test_inflight_full();
    llc_hold     = '{1, 1};
    pool_size    = 1 << 20;
    rnd_cand_pct = 100;
    run(200);
    expect_true(m_free_count() == InflightSpare, "ordinary issue stops at four free entries");
    expect_true(llc_outstanding[0] + llc_outstanding[1] == Entries - InflightSpare,
                "outstanding requests match the table");
    rnd_trig_pct  = 50;
    rnd_issue_pct = 100;
    run(40);
    expect_true(m_free_count() == 0, "reservations use the spare entries");
    expect_true(n_refuse_inflight > 0, "triggers refused on a full table");
    rnd_trig_pct = 0;
    llc_hold     = '{0, 0};
    run(400);
    rnd_cand_pct = 0;
    settle();
    expect_true(m_free_count() == Entries, "table empty after the responses");
  endtask

  // Heads without their issue bit on lane 1 beside ordinary candidates. A
  // slot on port 0 is checked by its own rules, and a slot on port 1 waits
  // while the heads stand.
  task automatic test_late_issue();
    int c0;
    int c1;
    int c2;
    int c3;
    int t;
    int meets;
    int last_head;
    c0        = 0;
    c1        = 1 % NumCores;
    c2        = 2 % NumCores;
    c3        = 3 % NumCores;
    last_head = -1;

    // One line held in flight
    llc_hold = '{1, 1};
    offer(c1, 40'hB000, 30);
    run(4);
    t     = cyc;
    meets = n_late_meet;
    mark_filt();

    // Heads on lane 1, none issuing, beside candidates of fresh cores
    for (int i = 0; i < 12; i++) begin
      trig(1, c0, 0, 40'hB111, 32);
    end
    offer(c2, 40'hB000, 33);
    offer(c2, 40'hB202, 34);
    run(2);
    offer(c3, 40'hB111, 35);
    for (int i = 0; i < 24; i++) begin
      if (head[1].valid) last_head = cyc - 1;
      run(1);
    end
    expect_true(last_head > t, "heads on lane 1 driven");
    expect_true(n_late_meet >= meets + 2, "port 0 slot checked beside a head without its issue bit");
    expect_true(count_dropped(0, c2, 33, t) == 1 && count_issued(c2, 40'hB000, t) == 0,
                "slot line in flight dropped beside a head without its issue bit");
    expect_true(filt_moved(c2, FiltInflight, 1), "slot drop counted as in flight");
    expect_true(count_issued(c3, 40'hB111, t) == 1 && issue_cycle(c3, 40'hB111, t) < last_head,
                "slot line equal to a head without its issue bit issued beside it");
    expect_true(issue_cycle(c2, 40'hB202, t) == last_head + 2,
                "port 1 slot checked in the cycle after the last head");
    expect_true(count_dropped(1, 1, 32, t) == 0 && count_issued(c0, 40'hB111, t) == 0,
                "head without its issue bit dropped or requested");
    llc_hold = '{0, 0};
    settle();
  endtask

  // Late separate credits
  task automatic test_credit_return();
    int issued_before;
    llc_credit_apart = 1;
    llc_credit_hold  = '{1, 1};
    llc_lat_min      = 1;
    llc_lat_max      = 3;
    pool_size        = 1 << 20;
    rnd_cand_pct     = 100;
    run(200);
    expect_true(m_credit[0] == CreditSpare && m_credit[1] == CreditSpare,
                "ordinary issue stops at the spare credit");
    issued_before = issue_log.size();
    run(50);
    expect_true(issue_log.size() == issued_before, "no issue without credits");
    llc_credit_hold = '{0, 0};
    run(200);
    expect_true(issue_log.size() > issued_before + 100, "issue resumes with returned credits");
    rnd_cand_pct = 0;
    settle();
    llc_credit_apart = 0;
    settle();
    expect_true(m_credit[0] == Credits && m_credit[1] == Credits, "all credits back");
  endtask

  // Responses naming no valid entry
  task automatic test_stray();
    int start;
    start     = n_stray;
    stray_now = '{5, 77};
    run(3);
    expect_true(n_stray == start + 2, "two stray responses counted");
    expect_true(n_fill == 0, "no fill from a stray response");

    // Same ID on both ports
    llc_hold = '{1, 1};
    offer(0, 40'hD000, 1);
    run(5);
    llc_hold            = '{0, 1};
    stray_now[1]        = llc_queue[0][0].id;
    llc_queue[0][0].due = 0;
    run(3);
    expect_true(n_stray == start + 3 && n_fill == 1, "duplicate id on the second port is stray");
    llc_hold = '{0, 0};
    settle();
    expect_true(m_free_count() == Entries, "stray responses free nothing");
  endtask

  // A response with the id of a request in the request's own cycle, on
  // either port, and one on the other port while the id is outstanding, are
  // stray. The id stays allocated until its response on its own port.
  task automatic test_stray_request_cycle();
    int c0;
    int c1;
    c0          = 0;
    c1          = 1;
    llc_lat_min = 40;
    llc_lat_max = 60;
    for (int k = 0; k < 3; k++) begin
      line_addr_t addr;
      int         strays;
      int         fills;
      int         port;
      int         id;
      int         guard;
      int         t;
      string      what;
      bit         installed;
      addr   = 40'hC000 + line_addr_t'(k * 16);
      what   = (k == 0) ? "same port in the request cycle" :
               (k == 1) ? "other port in the request cycle" : "other port while outstanding";
      strays = n_stray;
      fills  = n_fill;
      t      = cyc;

      // Request of core c0, id known the cycle before it is valid
      offer(c0, addr, 40 + k);
      guard = 0;
      while (!m_iss_valid[0] && !m_iss_valid[1] && guard < 20) begin
        run(1);
        guard++;
      end
      expect_true(m_iss_valid[0] || m_iss_valid[1], $sformatf("%s: request made", what));
      port = m_iss_valid[0] ? 0 : 1;
      id   = m_iss_id[port];
      if (k == 2) begin
        run(10);
      end
      stray_now[(k == 0) ? port : 1 - port] = id;
      run(4);
      expect_true(n_stray == strays + 1, $sformatf("%s: response counted stray", what));
      expect_true(n_fill == fills, $sformatf("%s: nothing installed", what));
      expect_true(32'(u_dut.inflight_free) == Entries - 1,
                  $sformatf("%s: id %0d stays allocated", what, id));

      // Line still in flight for another core
      mark_filt();
      offer(c1, addr, 50 + k);
      run(8);
      expect_true(count_issued(c1, addr, t) == 0 && count_dropped(0, c1, 50 + k, t) == 1,
                  $sformatf("%s: line of id %0d dropped for another core", what, id));
      expect_true(filt_moved(c1, FiltInflight, 1), $sformatf("%s: drop counted in flight", what));
      expect_true(32'(u_dut.inflight_free) == Entries - 1,
                  $sformatf("%s: id %0d allocated until its response", what, id));

      // Real response on the request's port
      settle();
      installed = 0;
      for (int i = port * BankLines; i < (port + 1) * BankLines; i++) begin
        installed |= pb_state[c0][i] == LineValid && pb_addr[c0][i] == addr;
      end
      expect_true(n_fill == fills + 1 && installed,
                  $sformatf("%s: real response installed in bank %0d", what, port));
      expect_true(n_stray == strays + 1, $sformatf("%s: real response not stray", what));
      expect_true(count_issued(c0, addr, t) == 1, $sformatf("%s: one request", what));
      expect_true(32'(u_dut.inflight_free) == Entries,
                  $sformatf("%s: id %0d freed by its response", what, id));
    end
  endtask

  // Fills reach owner's bank
  task automatic test_fill_routing();
    pool_size      = 4096;
    rnd_cand_pct   = 60;
    rnd_trig_pct   = 30;
    rnd_look_pct   = 20;
    rnd_hit_pct    = 50;
    llc_poison_pct = 10;
    llc_lat_min    = 2;
    llc_lat_max    = 40;
    run(3000);
    rnd_cand_pct = 0;
    rnd_trig_pct = 0;
    rnd_look_pct = 0;
    settle();
    $display("fill_routing: %0d fills", n_fill);
    expect_true(n_fill > 1000, "fills seen on every run");
  endtask

  // Port choice written from the rule alone: the bank with the only invalid
  // line, else the port after the core's last selection, port 0 first
  int bank_next[NumCores];

  function automatic int rule_port(int core, bit free0, bit free1);
    int port;
    port            = (free0 != free1) ? (free1 ? 1 : 0) : bank_next[core];
    bank_next[core] = 1 - port;
    return port;
  endfunction

  // Empty buffers, then the listed banks filled with valid lines
  function automatic void bank_setup(int core, bit fill0, bit fill1, line_addr_t base);
    pb_reset();
    for (int i = 0; i < BankLines; i++) begin
      if (fill0) pb_preload(core, 0, base + line_addr_t'(i));
      if (fill1) pb_preload(core, 1, base + line_addr_t'(BankLines + i));
    end
    pb_count();
  endfunction

  // One core alone offers a burst, and its requests must follow the rule in
  // order, one per cycle. Nothing frees a line during the burst, so a bank
  // that still has an invalid line at the end had one throughout.
  task automatic bank_burst(int core, int count, line_addr_t base, string what);
    bit free[2];
    int start;
    int first_cyc;
    int last_cyc;
    int seen;
    for (int b = 0; b < 2; b++) free[b] = pb_has_invalid(core, b);
    run(2);
    start = cyc;
    for (int i = 0; i < count; i++) offer(core, base + line_addr_t'(i), 4 + i % 4);
    settle();
    for (int b = 0; b < 2; b++) begin
      expect_true(pb_has_invalid(core, b) == free[b],
                  $sformatf("%s: bank %0d kept its invalid-line state", what, b));
    end
    seen      = 0;
    first_cyc = -1;
    last_cyc  = -1;
    foreach (issue_log[i]) begin
      if (issue_log[i].cyc >= start && issue_log[i].core == core && !issue_log[i].head) begin
        int port;
        port = rule_port(core, free[0], free[1]);
        expect_true(issue_log[i].addr == base + line_addr_t'(seen),
                    $sformatf("%s: request %0d in offer order", what, seen));
        expect_true(issue_log[i].port == port, $sformatf(
                    "%s: request %0d on port %0d, rule gives %0d", what, seen,
                    issue_log[i].port, port));
        if (first_cyc < 0) first_cyc = issue_log[i].cyc;
        last_cyc = issue_log[i].cyc;
        seen++;
      end
    end
    expect_true(seen == count, $sformatf("%s: %0d of %0d requested", what, seen, count));
    expect_true(last_cyc - first_cyc == count - 1, $sformatf(
                "%s: one request per cycle (%0d cycles)", what, last_cyc - first_cyc + 1));
  endtask

  task automatic test_bank_choice();
    int         core;
    int         a;
    int         b;
    int         start;
    int         port_of[NumCores];
    int         cyc_of [NumCores];
    line_addr_t base;
    core = 1 % NumCores;
    a    = (core + 1) % NumCores;
    b    = (core + 2) % NumCores;
    for (int c = 0; c < NumCores; c++) bank_next[c] = 0;

    // Both banks with invalid lines, then neither
    bank_setup(core, 0, 0, 40'h6_0000);
    bank_burst(core, BankLines, 40'h6_1000, "both banks free");
    bank_setup(core, 1, 1, 40'h6_2000);
    bank_burst(core, BankLines / 2 + 1, 40'h6_3000, "both banks full");

    // One bank with invalid lines
    bank_setup(core, 1, 0, 40'h6_4000);
    bank_burst(core, BankLines / 2, 40'h6_5000, "bank 1 free");
    bank_setup(core, 0, 1, 40'h6_6000);
    bank_burst(core, BankLines / 2, 40'h6_7000, "bank 0 free");

    // Two cores that prefer port 0 in one cycle. The order last passed the
    // lone core, so it starts at the next core, a, which takes port 0. Port 1
    // takes the next core open to it, b.
    pb_reset();
    for (int i = 0; i < BankLines; i++) begin
      pb_preload(a, 1, 40'h6_8000 + line_addr_t'(i));
      pb_preload(b, 1, 40'h6_8100 + line_addr_t'(i));
    end
    pb_count();
    run(2);
    start = cyc;
    offer(a, 40'h6_9000, 8);
    offer(b, 40'h6_9001, 9);
    settle();
    foreach (port_of[c]) port_of[c] = -1;
    foreach (issue_log[i]) begin
      if (issue_log[i].cyc >= start) begin
        port_of[issue_log[i].core] = issue_log[i].port;
        cyc_of[issue_log[i].core]  = issue_log[i].cyc;
      end
    end
    expect_true(port_of[a] == 0, $sformatf("first core of the order on port 0 (%0d)", port_of[a]));
    expect_true(port_of[b] == 1, $sformatf("second core on port 1 (%0d)", port_of[b]));
    expect_true(port_of[a] >= 0 && port_of[b] >= 0 && cyc_of[a] == cyc_of[b],
                "both requested in one cycle");
    pb_reset();
    pb_count();
  endtask

  // Every core offers in every cycle and every bank is full of valid lines,
  // so each candidate prefers the port after its core's last one. One order
  // over both ports then selects each core once in every NumCores/2 cycles.
  // Separate orders per port fall into step, and a core is selected on both
  // ports a few cycles apart and then on neither for most of a turn. Each
  // selection ends in a request or a drop two cycles later, so the spacing
  // of those events per core is the spacing of its selections.
  task automatic test_shared_order();
    int turn;
    int start;
    int window;
    int times[NumCores][$];
    turn   = NumCores / 2;
    window = 50 * turn;
    pb_reset();
    for (int c = 0; c < NumCores; c++) begin
      for (int i = 0; i < 2 * BankLines; i++) begin
        pb_preload(c, i / BankLines, 40'hB1_0000 + line_addr_t'(c * 256 + i));
      end
    end
    pb_count();
    pool_size    = 1 << 20;
    rnd_cand_pct = 100;
    llc_lat_min  = 4;
    llc_lat_max  = 8;
    run(100);
    start = cyc;
    run(window);
    rnd_cand_pct = 0;
    settle();

    foreach (issue_log[i]) begin
      if (!issue_log[i].head && issue_log[i].cyc >= start && issue_log[i].cyc < start + window) begin
        times[issue_log[i].core].push_back(issue_log[i].cyc);
      end
    end
    foreach (drop_log[i]) begin
      if (!drop_log[i].head && drop_log[i].cyc >= start && drop_log[i].cyc < start + window) begin
        times[drop_log[i].who].push_back(drop_log[i].cyc);
      end
    end
    for (int c = 0; c < NumCores; c++) begin
      int apart;
      int shortest;
      int longest;
      times[c].sort();
      apart    = 0;
      shortest = window;
      longest  = 0;
      for (int i = 1; i < times[c].size(); i++) begin
        int spacing;
        spacing  = times[c][i] - times[c][i-1];
        apart += (spacing != turn) ? 1 : 0;
        shortest = (spacing < shortest) ? spacing : shortest;
        longest  = (spacing > longest) ? spacing : longest;
      end
      expect_true(times[c].size() >= window / turn - 1, $sformatf(
                  "core %0d selected %0d times in %0d cycles", c, times[c].size(), window));
      expect_true(apart == 0, $sformatf(
                  "core %0d: %0d of %0d selections not %0d cycles after the one before (%0d to %0d)",
                  c, apart, times[c].size() - 1, turn, shortest, longest));
    end
    pb_reset();
    pb_count();
  endtask

  // Mixed random traffic
  task automatic test_random();
    int n;
    if (!$value$plusargs("CYCLES=%d", n)) n = 5000;
    pool_size        = 200;
    rnd_cand_pct     = 70;
    rnd_trig_pct     = 40;
    rnd_issue_pct    = 80;
    rnd_look_pct     = 30;
    rnd_hit_pct      = 60;
    rnd_inv_pct      = 2;
    rnd_realloc_pct  = 5;
    rnd_stall_pct    = 3;
    llc_poison_pct   = 5;
    llc_lat_min      = 2;
    llc_lat_max      = 60;
    llc_credit_apart = $urandom_range(1);
    for (int i = 0; i < n; i += 500) begin
      // Held responses, narrow banks
      llc_hold = '{$urandom_range(3) == 0, $urandom_range(3) == 0};
      run(250);
      llc_hold = '{0, 0};
      run(250);
    end
    rnd_cand_pct = 0;
    rnd_trig_pct = 0;
    rnd_look_pct = 0;
    rnd_inv_pct  = 0;
    settle();
    llc_credit_apart = 0;
    settle();
    $display("random: %0d issues, %0d drops, %0d grants, %0d refusals", issue_log.size(),
             n_cand_drop + n_head_drop, n_grant, n_refuse);
    expect_true(m_free_count() == Entries && m_credit[0] == Credits && m_credit[1] == Credits,
                "all resources back after the run");
  endtask

  // Reset in mid-traffic
  task automatic test_reset();
    pool_size    = 1 << 20;
    rnd_cand_pct = 80;
    rnd_trig_pct = 40;
    run(300);
    rnd_cand_pct = 0;
    rnd_trig_pct = 0;
    do_reset(1);
    issue_log.delete();
    settle();
    for (int c = 0; c < NumCores; c++) begin
      expect_true(count_issued(c, 40'hE000 + line_addr_t'(c)) == 1, "issue after reset");
    end
    expect_true(m_free_count() == Entries, "table empty after reset traffic");
  endtask

  // ==========================================================================
  // Port choice with held slots and one spare entry
  // ==========================================================================

  function automatic int issue_port(int core, line_addr_t addr, int from_cyc);
    foreach (issue_log[i]) begin
      if (issue_log[i].core == core && issue_log[i].addr == addr && issue_log[i].cyc >= from_cyc) begin
        return issue_log[i].port;
      end
    end
    return -1;
  endfunction

  function automatic void expect_request(int core, line_addr_t addr, int from_cyc, int at_cyc,
                                         int port, string what);
    int got_cyc;
    int got_port;
    got_cyc  = issue_cycle(core, addr, from_cyc);
    got_port = issue_port(core, addr, from_cyc);
    expect_true(got_cyc == at_cyc && got_port == port, $sformatf(
                "%s: core %0d line %h requested in cycle %0d on port %0d, wanted %0d on port %0d",
                what, core, addr, got_cyc, got_port, at_cyc, port));
  endfunction

  // Responses of one port let through one per cycle
  task automatic release_responses(int port, int count);
    llc_hold[port] = 0;
    run(count);
    llc_hold[port] = 1;
    run(2);
  endtask

  // Core a's candidate waits in port 0's slot while first successors hold
  // it. Port 0 and core a sit out, and cores b and c, which would prefer
  // port 0, are selected for port 1 in the first cycles of the hold. Core
  // a's next candidate goes to port 1 once the hold ends, because its last
  // selection that entered a slot was on port 0. In the second part the
  // heads are core a's own on port 1, so core b's candidate also waits one
  // cycle in port 1's slot behind the second head.
  task automatic test_x7_held_slot();
    int         a;
    int         b;
    int         c;
    int         h;
    int         t;
    line_addr_t base;
    h    = 0;
    a    = 1 % NumCores;
    b    = 2 % NumCores;
    c    = 3 % NumCores;
    base = 40'hA7_0000;

    // Held by heads of another core on port 0, cycles t+2 to t+5
    run(2);
    t = cyc;
    offer(a, base + 'h0, 40);
    offer(a, base + 'h1, 41);
    for (int i = 0; i < 4; i++) trig(0, h, 1, base + 'h10 + line_addr_t'(i), 50 + i);
    run(1);
    offer(b, base + 'h2, 42);
    offer(c, base + 'h3, 43);
    settle();
    for (int i = 0; i < 4; i++) begin
      expect_request(h, base + 'h10 + line_addr_t'(i), t, t + 3 + i, 0, "head on port 0");
    end
    expect_request(b, base + 'h2, t, t + 4, 1, "port 1 not idle while port 0 is held");
    expect_request(c, base + 'h3, t, t + 5, 1, "second core of port 1 during the hold");
    expect_request(a, base + 'h0, t, t + 7, 0, "held candidate after the last head");
    expect_request(a, base + 'h1, t, t + 8, 1, "next candidate of the held core");

    // Held by heads of its own core on port 1
    do_reset();
    run(2);
    t = cyc;
    offer(a, base + 'h20, 44);
    offer(a, base + 'h21, 45);
    trig(1, a, 1, base + 'h30, 54);
    trig(1, a, 1, base + 'h31, 55);
    run(1);
    offer(b, base + 'h22, 46);
    settle();
    expect_request(a, base + 'h30, t, t + 3, 1, "own head on port 1");
    expect_request(a, base + 'h31, t, t + 4, 1, "second own head on port 1");
    expect_request(b, base + 'h22, t, t + 5, 1, "other core on port 1 while core a is held");
    expect_request(a, base + 'h20, t, t + 5, 0, "candidate held by heads of its core");
    expect_request(a, base + 'h21, t, t + 6, 1, "next candidate after the hold");
  endtask

  // The in-flight table is brought to five free entries, so that it is open
  // to one candidate only, by held responses to fill cores from NumCores/2
  // up. Credits come back ahead of the responses, so that both ports stay
  // open however the fill requests split between them. A single selection
  // then takes the entry on either port, and when both ports select, the
  // first selection of the order stands, here on port 0.
  task automatic test_x8_one_entry();
    int         lone;
    int         b;
    int         d;
    int         a;
    int         h;
    int         e;
    int         fill_from;
    int         t;
    line_addr_t base;
    lone      = 1;
    b         = 2;
    d         = 3;
    a         = 4;
    h         = 5;
    e         = 6;
    fill_from = NumCores / 2;
    base      = 40'hA8_0000;
    if (NumCores < 16) begin
      fail("x8_one_entry needs 16 cores to fill the in-flight table");
      return;
    end

    llc_hold         = '{1, 1};
    llc_credit_early = 1;
    for (int i = 0; i < Entries - InflightSpare - 1; i++) begin
      offer(fill_from + i % (NumCores - fill_from), base + line_addr_t'(i), 8);
    end
    run(150);
    expect_true(llc_outstanding[0] + llc_outstanding[1] == Entries - InflightSpare - 1,
                "table filled to five free entries");

    // Lone core, last selected on port 0 for a line in flight
    t = cyc;
    offer(lone, base, 10);
    run(6);
    expect_true(count_dropped(0, lone, 10, t) == 1, "lone core's first candidate dropped");
    t = cyc;
    offer(lone, base + 'h1000, 11);
    run(6);
    expect_request(lone, base + 'h1000, t, t + 3, 1, "lone core with one entry to spare");

    // Port 0 held with five entries to spare beside its slot and reservation
    release_responses(0, 3);
    expect_true(llc_outstanding[0] + llc_outstanding[1] == Entries - InflightSpare - 3,
                "table at seven free entries");
    for (int i = 0; i < BankLines; i++) begin
      pb_preload(b, 1, base + 'h2000 + line_addr_t'(i));
      pb_preload(d, 0, base + 'h2100 + line_addr_t'(i));
    end
    pb_count();
    run(2);
    t = cyc;
    offer(a, base + 'h1001, 12);
    trig(0, h, 1, base + 'h1002, 13);
    run(1);
    offer(b, base + 'h1003, 14);
    offer(d, base + 'h1004, 15);
    run(10);
    expect_request(h, base + 'h1002, t, t + 3, 0, "head on port 0");
    expect_request(a, base + 'h1001, t, t + 4, 0, "held candidate");
    expect_request(b, base + 'h1003, t, t + 4, 1, "single selection beside a held port 0");
    expect_true(issue_cycle(d, base + 'h1004, t) < 0, "second core waits for an entry");

    // Both ports select with one entry to spare. Port 1 selected b alone
    // while port 0 was held, so the shared order still stands past a, and e
    // is the first selection. It takes port 0, its core's first, and d,
    // which prefers port 1, waits.
    offer(e, base + 'h1005, 16);
    run(4);
    expect_true(issue_cycle(e, base + 'h1005, t) < 0, "new core waits for an entry");
    t = cyc;
    release_responses(0, 1);
    run(10);
    expect_true(issue_port(e, base + 'h1005, t) == 0, "first selection stands on port 0");
    expect_true(issue_cycle(d, base + 'h1004, t) < 0, "second selection waits");
    llc_hold = '{0, 0};
    settle();
    expect_true(issue_port(d, base + 'h1004, t) == 1, "waiting core requested on port 1");
    llc_credit_early = 0;
  endtask

  // Cores a, b and c prefer port 0, core b because its bank 1 has one line
  // that is not pending. Port 0 selects a. Port 1 selects by rule 5 the
  // first core open to it, c, and b waits for port 0.
  task automatic test_x10_rule5_open();
    int         a;
    int         b;
    int         c;
    int         t;
    line_addr_t base;
    a    = 1 % NumCores;
    b    = 2 % NumCores;
    c    = 3 % NumCores;
    base = 40'hAA_0000;
    pb_block(b, 1, 1);
    pb_count();
    run(2);
    t = cyc;
    offer(a, base + 'h0, 60);
    offer(b, base + 'h1, 61);
    offer(c, base + 'h2, 62);
    settle();
    expect_request(a, base + 'h0, t, t + 3, 0, "first core of port 0's order");
    expect_request(c, base + 'h2, t, t + 3, 1, "rule 5 takes the core open to port 1");
    expect_request(b, base + 'h1, t, t + 4, 0, "core closed to port 1 waits for port 0");
    pb_unblock(b, 1);
    pb_count();
  endtask

  // Cores a and c are open to port 0 only and core b to port 1 only, in the
  // order a, c, b. Cores a and b offer a long burst and c one candidate. The
  // second selection, b, passes over c in the first cycle, and c must still
  // be selected within NumCores-1 cycles of other selections, while a and b
  // are still waiting.
  task automatic test_one_port_turn();
    int         a;
    int         b;
    int         c;
    int         t;
    int         burst;
    int         at;
    line_addr_t base;
    a     = 1;
    c     = 2;
    b     = 3;
    burst = 2 * NumCores;
    base  = 40'hAB_0000;
    if (NumCores < 4) begin
      fail("one_port_turn needs four cores");
      return;
    end
    llc_lat_min = 4;
    llc_lat_max = 6;
    pb_block(a, 1, 1);
    pb_block(c, 1, 1);
    pb_block(b, 0, 1);
    pb_count();
    run(2);
    t = cyc;
    for (int i = 0; i < burst; i++) begin
      offer(a, base + line_addr_t'(i), 70);
      offer(b, base + 'h100 + line_addr_t'(i), 71);
    end
    offer(c, base + 'h200, 72);
    settle();
    at = issue_cycle(c, base + 'h200, t);
    expect_true(at >= 0 && at <= t + 1 + NumCores + 2, $sformatf(
                "core open to one port requested in cycle %0d, offered in %0d", at, t));
    expect_true(issue_port(c, base + 'h200, t) == 0, "core c on port 0");
    expect_true(issue_cycle(a, base + line_addr_t'(burst - 1), t) > at &&
                issue_cycle(b, base + 'h100 + line_addr_t'(burst - 1), t) > at,
                "cores a and b still waiting when c is requested");
    pb_unblock(a, 1);
    pb_unblock(c, 1);
    pb_unblock(b, 0);
    pb_count();
  endtask

  // Cores a, b and c offer without pause and are open to both ports while
  // port 1 has credits. Core x is open to port 1 only, because its bank 0
  // keeps one line that is not pending. Port 1 gets one credit back in every
  // other cycle, so it is closed to every core in some cycles. Core x must be
  // selected within NumCores-1 cycles of each kind that the bound of the
  // port choice counts: both ports open with another core's first selection
  // entering its slot, and port 1 selecting alone.
  task automatic test_p2_one_port_alone();
    int         a;
    int         b;
    int         c;
    int         x;
    int         burst;
    int         shared_count;
    int         alone_count;
    int         shared_most;
    int         alone_most;
    int         start;
    int         closed_cycles;
    int         x_issued;
    line_addr_t base;
    a     = 0;
    b     = 1;
    c     = 2;
    x     = 3;
    burst = 400;
    base  = 40'hAD_0000;
    if (NumCores < 4) begin
      fail("p2_one_port_alone needs four cores");
      return;
    end
    llc_lat_min       = 3;
    llc_lat_max       = 5;
    llc_credit_apart  = 1;
    llc_credit_period = '{1, 2};
    pb_block(x, 0, 1);
    pb_count();
    for (int i = 0; i < burst; i++) begin
      offer(a, base + line_addr_t'(i), 80);
      offer(b, base + 'h1000 + line_addr_t'(i), 81);
      offer(c, base + 'h2000 + line_addr_t'(i), 82);
      offer(x, base + 'h3000 + line_addr_t'(i), 83);
    end

    // Port 1's credits drain to the spare one before the count starts
    run(200);
    start         = cyc;
    shared_count  = 0;
    alone_count   = 0;
    shared_most   = 0;
    alone_most    = 0;
    closed_cycles = 0;
    for (int k = 0; k < 600; k++) begin
      run(1);
      closed_cycles += (m_sel_alone && m_sel_port == 0) ? 1 : 0;
      if ((m_sel_take[0] && m_sel_win[0] == x) || (m_sel_take[1] && m_sel_win[1] == x)) begin
        shared_count = 0;
        alone_count  = 0;
      end else if (m_main_valid[x]) begin
        if (!m_sel_alone && m_sel_first >= 0 && m_sel_take[m_sel_port]) shared_count++;
        if (m_sel_alone && m_sel_port == 1 && m_sel_take[1]) alone_count++;
      end
      shared_most = (shared_count > shared_most) ? shared_count : shared_most;
      alone_most  = (alone_count > alone_most) ? alone_count : alone_most;
    end
    x_issued = 0;
    foreach (issue_log[i]) x_issued += (issue_log[i].core == x && issue_log[i].cyc >= start) ? 1 : 0;
    $display("p2_one_port_alone: port 1 closed in %0d of 600 cycles, core x requested %0d times",
             closed_cycles, x_issued);
    $display("p2_one_port_alone: longest wait of core x %0d shared and %0d alone cycles",
             shared_most, alone_most);
    expect_true(closed_cycles > 100, $sformatf("port 1 closed to every core in %0d cycles of 600",
                                               closed_cycles));
    expect_true(x_issued >= 600 / (4 * NumCores), $sformatf(
                "core x requested %0d times in 600 cycles", x_issued));
    expect_true(shared_most <= NumCores - 1, $sformatf(
                "core x waited %0d cycles of other first selections", shared_most));
    expect_true(alone_most <= NumCores - 1, $sformatf(
                "core x waited %0d cycles of port 1 alone", alone_most));
    llc_credit_period = '{0, 0};
    settle();
    llc_credit_apart = 0;
    settle();
    pb_unblock(x, 0);
    pb_count();
  endtask

  // Core f is first in the order with candidates X and Y, and every other
  // core waits. X is selected on port 0 and withdrawn in that cycle, while
  // core f+1 enters port 1's slot. The order then starts at f, so Y is
  // selected in the cycle after it enters the input register and requested
  // two cycles later.
  task automatic test_p3_first_withdrawn();
    int         f;
    int         t;
    line_addr_t base;
    f    = 0;
    base = 40'hAE_0000;
    do_reset();
    run(2);
    t = cyc;
    offer(f, base, 90);
    offer(f, base + 'h1, 91);
    for (int k = 1; k < NumCores; k++) begin
      offer(k, base + 'h100 + line_addr_t'(k), 92 + k);
    end
    run(1);
    kill_now = 90;
    settle();
    expect_true(count_issued(f, base, t) == 0, "withdrawn candidate requested");
    expect_request(1 % NumCores, base + 'h101, t, t + 3, 1, "second selection on port 1");
    expect_request(f, base + 'h1, t, t + 4, 0, "next candidate of the withdrawn core");
  endtask

  // ==========================================================================
  // First successors and slot holds
  // ==========================================================================

  // A refused head still holds the slot of its port and the slots of its
  // core in its check cycle h. A candidate taken in o = h-2 and checked in
  // port 0's slot in h is then requested in o+4, one cycle after o+3.
  task automatic test_x14_refused_head();
    int c0;
    int c1;
    c0 = 0;
    c1 = 1 % NumCores;

    // Trigger lane, core of the refused head, whether the slot is held
    for (int k = 0; k < 4; k++) begin
      int         lane;
      int         head_core;
      bit         held;
      int         t;
      int         grants;
      bit         in_slot;
      line_addr_t addr;
      lane      = (k == 0) ? 0 : 1;
      head_core = (k == 2) ? c1 : c0;
      held      = (k == 0 || k == 2);
      addr      = 40'hC400 + line_addr_t'(k);
      settle();

      // Candidate of c1 on port 0, its first selection since reset
      do_reset();
      t      = cyc;
      grants = n_grant;
      mark_filt();
      if (k != 3) trig(lane, head_core, 0, 40'hC4F0 + line_addr_t'(k), 40 + k);
      offer(c1, addr, 44 + k);
      run(1);
      expect_true(k == 3 || n_grant == grants + 1, "reservation of the refused head granted");

      // Check cycle h = t+2, then h+1
      run(2);
      in_slot = u_dut.slot_valid[0] && int'(u_dut.slot_core[0]) == c1 &&
                u_dut.slot[0].addr == addr;
      expect_true(in_slot, $sformatf("case %0d: candidate not in port 0's slot in cycle h", k));
      expect_true(k == 3 || head[lane].valid, "head standing in cycle h");
      run(1);
      expect_true(llc_req[0].valid !== 1'b1 || !held,
                  $sformatf("case %0d: port 0 requested in h+1 beside a refused head", k));
      settle();
      expect_true(issue_cycle(c1, addr, t) == t + (held ? 4 : 3), $sformatf(
                  "case %0d: request in %0d, o = %0d, expected o+%0d", k,
                  issue_cycle(c1, addr, t), t, held ? 4 : 3));
      expect_true(count_dropped(1, lane, 40 + k, t) == 0 &&
                  count_issued(head_core, 40'hC4F0 + line_addr_t'(k), t) == 0,
                  "refused head requested or dropped");
      expect_true(filt_moved(c1, FiltInflight, 0) && filt_moved(head_core, FiltInflight, 0),
                  "drop counted beside a refused head");
    end
    expect_true(u_dut.u_rsv.rsv_total_q == '0, "reservations of refused heads returned");
  endtask

  // Two heads of one line in one cycle, lane 0 of core c0 and lane 1 of c1.
  // Lane 0 sends nothing, because c0's buffer holds the line, its filter
  // holds {c0, line} or its allocation is refused. Lane 1 is requested in
  // the cycle after the heads.
  task automatic test_x9_lane_one_alone();
    int c0;
    int c1;
    c0 = 0;
    c1 = 1 % NumCores;
    for (int k = 0; k < 4; k++) begin
      line_addr_t addr;
      int         t;
      int         h;
      addr = 40'hC900 + line_addr_t'(k);
      settle();

      // Buffer line of c0
      if (k == 0) begin
        pb_preload(c0, 0, addr);
        pb_count();
      end

      // Filter entry of c0 without a buffer line, the fill poisoned
      if (k == 1) begin
        llc_poison_pct = 100;
        prefill(c0, addr, 50);
        llc_poison_pct = 0;
        expect_true(!pb_probe(c0, addr) && count_issued(c0, addr) == 1,
                    "filter entry of c0 without a buffer line");
      end
      settle();
      t = cyc;
      h = t + 2;
      mark_filt();
      trig(0, c0, k != 2, addr, 51);
      trig(1, c1, 1, addr, 52);
      settle();

      // Lane 0 requested as the control, lane 1 dropped as equal
      if (k == 3) begin
        expect_true(issue_cycle(c0, addr, t) == h + 1 && count_issued(c1, addr, t) == 0,
                    "lane 0 requested, lane 1 requested as well");
        expect_true(count_dropped(1, 1, 52, t) == 1 && filt_moved(c1, FiltInflight, 1),
                    "lane 1 equal to a requested lane 0 not dropped as in flight");
        continue;
      end
      expect_true(count_issued(c0, addr, t) == 0, $sformatf("case %0d: lane 0 requested", k));
      expect_true(issue_cycle(c1, addr, t) == h + 1, $sformatf(
                  "case %0d: lane 1 request in %0d, heads in %0d", k, issue_cycle(c1, addr, t), h));
      expect_true(count_dropped(1, 1, 52, t) == 0 && filt_moved(c1, FiltInflight, 0),
                  $sformatf("case %0d: lane 1 dropped", k));
      case (k)
        0: expect_true(count_dropped(1, 0, 51, t) == 1 && filt_moved(c0, FiltHeld, 1),
                       "lane 0 not dropped as held");
        1: expect_true(count_dropped(1, 0, 51, t) == 1 && filt_moved(c0, FiltRecent, 1),
                       "lane 0 not dropped as recent");
        default: expect_true(count_dropped(1, 0, 51, t) == 0 && filt_moved(c0, FiltInflight, 0),
                             "refused lane 0 dropped");
      endcase
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  bit passed;

  // Printed after the simulator's own finish line, so that it is the last line.
  final begin
    if (passed) $display("TEST PASSED");
  end

  initial begin
    string test;
    int    seed;
    #1;
    if (active) begin
      if (!$value$plusargs("TEST=%s", test)) test = "random";
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      debug = $test$plusargs("DEBUG");
      void'($urandom(seed));
      max_cycles = 200000;
      knobs_idle();
      do_reset();
      case (test)
        "rsv_grant":            test_rsv_grant();
        "head_latency":         test_head_latency();
        "rr_fair":              test_rr_fair();
        "shared_order":         test_shared_order();
        "bank_choice":          test_bank_choice();
        "port_core":            test_port_core();
        "drops":                test_drops();
        "r10":                  test_r10();
        "demand_offsets":       test_demand_offsets();
        "realloc":              test_realloc();
        "kill":                 test_kill();
        "p13_wait_lookup":      test_p13_wait_lookup();
        "p14_withdraw":         test_p14_withdraw();
        "p17_head_first":       test_p17_head_first();
        "p21_inv_all_inflight": test_p21_inv_all_inflight();
        "x9_lane_one_alone":    test_x9_lane_one_alone();
        "x14_refused_head":     test_x14_refused_head();
        "inflight_full":        test_inflight_full();
        "late_issue":           test_late_issue();
        "credit_return":        test_credit_return();
        "stray":                test_stray();
        "stray_request_cycle":  test_stray_request_cycle();
        "fill_routing":         test_fill_routing();
        "random":               test_random();
        "random_small":         test_random();
        "bank_choice_small":    test_bank_choice();
        "reset":                test_reset();
        "x7_held_slot":         test_x7_held_slot();
        "x7_held_slot_small":   test_x7_held_slot();
        "x8_one_entry":         test_x8_one_entry();
        "x10_rule5_open":       test_x10_rule5_open();
        "one_port_turn":        test_one_port_turn();
        "p2_one_port_alone":    test_p2_one_port_alone();
        "p3_first_withdrawn":   test_p3_first_withdrawn();
        "x10_rule5_open_small": test_x10_rule5_open();
        default:                fail($sformatf("unknown test %s", test));
      endcase
      settle();
      if (errors != 0) begin
        $fatal(1, "%0d errors", errors);
      end
      $display("%s: %0d cycles, %0d issues, %0d fills, %0d drops", test, cyc, issue_log.size(),
               n_fill, n_cand_drop + n_head_drop);
      passed = 1;
      $finish;
    end
  end

endmodule
