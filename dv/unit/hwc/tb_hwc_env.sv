// ============================================================================
// tb_hwc_env.sv : Write combiner environment, models and tests
// ============================================================================

module tb_hwc_env
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg     = SmallCfg,
  parameter string    EnvName = "cores4"
) (
  input  logic enable_i,
  output logic done_o
);

  // ==========================================================================
  // Parameters and signals
  // ==========================================================================

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned FifoDepth = Cfg.RecFifoDepth;

  // The combiner keeps four read tags more than the manager's history read IDs.
  localparam int unsigned ReadTags = Cfg.AxiReadIds - Cfg.AxiIndexReadIds + 4;
  localparam int unsigned WriteTags = 14;
  localparam longint unsigned SeqMask = (64'd1 << SeqWidth) - 1;

  typedef longint unsigned u64;

  logic                       clk;

  // Reset falls at time 0, so that the asynchronous reset reaches every flop
  // before the first edge. A reset that starts low has no falling edge, and
  // the simulator would reset the flops only at that edge.
  logic                       rst_n = 1'b1;
  csr_cfg_t                   cfg;
  maint_t                     maint;
  logic        [NumCores-1:0] rec_valid;
  rec_entry_t  [NumCores-1:0] rec;
  logic        [NumCores-1:0] rec_ready;
  logic        [NumCores-1:0] rec_idle;
  logic        [NumCores-1:0] rec_mark;
  hwc_cnt_t                   hwc_cnt;
  upd_cand_t   [UpdLanes-1:0] upd;
  hist_req_t                  hist_req;
  logic                       hist_req_ready;
  hist_rsp_t                  hist_rsp;
  logic                       wr_req_valid;
  mif_req_t                   wr_req;
  logic                       wr_req_ready;
  logic                       wdata_valid;
  mif_wdata_t                 wdata;
  logic                       wdata_ready;
  logic                       wrsp_valid;
  mif_wrsp_t                  wrsp;
  logic                       rd_req_valid;
  mif_req_t                   rd_req;
  logic                       rd_req_ready;
  logic                       rdata_valid;
  mif_rdata_t                 rdata;
  logic        [NumCores-1:0] drain_done;
  logic        [NumCores-1:0] ring_hold;
  logic        [NumCores-1:0] hist_busy;

  string                      test_name;
  int unsigned                seed;
  int unsigned                errors;
  u64                         now;
  bit                         passed;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  dpf_hwc #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .maint_i         (maint),
    .rec_valid_i     (rec_valid),
    .rec_i           (rec),
    .rec_ready_o     (rec_ready),
    .rec_idle_i      (rec_idle),
    .rec_mark_i      (rec_mark),
    .upd_o           (upd),
    .hist_req_i      (hist_req),
    .hist_req_ready_o(hist_req_ready),
    .hist_rsp_o      (hist_rsp),
    .wr_req_valid_o  (wr_req_valid),
    .wr_req_o        (wr_req),
    .wr_req_ready_i  (wr_req_ready),
    .wdata_valid_o   (wdata_valid),
    .wdata_o         (wdata),
    .wdata_ready_i   (wdata_ready),
    .wrsp_valid_i    (wrsp_valid),
    .wrsp_i          (wrsp),
    .rd_req_valid_o  (rd_req_valid),
    .rd_req_o        (rd_req),
    .rd_req_ready_i  (rd_req_ready),
    .rdata_valid_i   (rdata_valid),
    .rdata_i         (rdata),
    .drain_done_o    (drain_done),
    .ring_hold_i     (ring_hold),
    .hist_busy_o     (hist_busy),
    .cnt_o           (hwc_cnt)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ==========================================================================
  // Knobs set by the tests
  // ==========================================================================

  int unsigned rec_rate[NumCores];  // percent chance of a new record per cycle
  int unsigned aw_ready_pct;
  int unsigned w_ready_pct;
  int unsigned ar_ready_pct;
  int unsigned b_lat_min;
  int unsigned b_lat_max;
  int unsigned r_lat_min;
  int unsigned r_lat_max;
  int unsigned r_ids;  // read slave IDs, 0 for no limit
  bit b_hold;  // withhold every B response
  bit r_hold;  // withhold every read beat
  bit b_err_next;  // next B response carries an error
  bit b_drop_next;  // next burst is lost although B is okay
  bit r_err_next;  // next served read carries an error
  bit allow_tag_mismatch;
  bit rec_stop;
  int unsigned addr_span;
  int unsigned mark_every;  // every n-th record of a core carries a mark, 0 none
  int unsigned mark_direct_pct;  // chance of a direct mark on an idle core

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic void fail(input string msg);
    errors++;
    $display("ERROR %s cycle %0d: %s", EnvName, now, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic u64 ring_lines(int unsigned c);
    return u64'(1) << cfg.ring_log2[c];
  endfunction

  function automatic phys_addr_t model_ring_addr(int unsigned c, u64 seq);
    return phys_addr_t'({cfg.ring_base[c], 12'h000}) + phys_addr_t'((seq % ring_lines(c)) * 64);
  endfunction

  function automatic u64 key_of(int unsigned c, u64 seq);
    return (u64'(c) << 48) | (seq & SeqMask);
  endfunction

  // ==========================================================================
  // Record FIFOs per core
  // ==========================================================================

  rec_entry_t  src_q      [NumCores] [$];
  int unsigned src_drops;
  int unsigned src_made;
  u64          src_counter[NumCores];

  function automatic void update_rec_outputs();
    for (int c = 0; c < NumCores; c++) begin
      rec_valid[c] = (src_q[c].size() != 0);
      rec[c]       = (src_q[c].size() != 0) ? src_q[c][0] : '0;
      rec_idle[c]  = (src_q[c].size() == 0);
    end
  endfunction

  function automatic rec_entry_t make_record(int unsigned c);
    rec_entry_t r;
    src_counter[c]++;
    r.addr = line_addr_t'((u64'(c + 1) << 32) ^ (src_counter[c] * 64'h9e3779b1)
                          ^ u64'($urandom_range(0, addr_span)));
    r.asid = asid_t'($urandom);
    r.vmid = vmid_t'($urandom);
    r.mark = (mark_every != 0) && ((src_counter[c] % u64'(mark_every)) == 0);
    return r;
  endfunction

  // Directed push of one record
  task automatic push_record(int unsigned c);
    if (src_q[c].size() < FifoDepth) begin
      src_q[c].push_back(make_record(c));
      update_rec_outputs();
    end else begin
      fail("directed record found the FIFO full");
    end
  endtask

  // ==========================================================================
  // Line model
  // ==========================================================================

  u64          m_seq        [   NumCores];
  int unsigned m_count      [   NumCores];
  line_addr_t  m_slot       [   NumCores]                                 [SlotsPerLine];
  int unsigned m_past_n     [   NumCores];
  rec_entry_t  m_past_rec   [   NumCores]                                 [           2];
  hist_ptr_t   m_past_ptr   [   NumCores]                                 [           2];
  u64          m_first_valid[   NumCores];
  bit          m_failed     [   NumCores];
  line_data_t  m_line       [        u64];  // closed lines by {core, seq}
  u64          m_pending    [phys_addr_t]                                 [           $];
  int unsigned m_closed;
  int unsigned m_written;
  upd_cand_t   exp_upd      [          $];
  int unsigned upd_seen;
  int unsigned upd_by_count [3];
  bit          m_past_marked[   NumCores]                                 [           2];
  u64          m_records;

  // Marks: pending per core, written, dropped by the rules, and counted by
  // the design. A mark is written in the cycle the design places it; every
  // rule around it is checked here.
  bit          e_pend       [   NumCores];
  int unsigned e_eligible   [   NumCores];
  u64          e_written;
  u64          e_dropped;
  u64          e_counted;

  function automatic line_data_t line_of(int unsigned c, u64 seq, int unsigned filled,
                                         line_addr_t last);
    hist_line_t l;
    l.tag = seq[31:0];
    for (int k = 0; k < SlotsPerLine; k++) begin
      l.slot[k] = (k < filled) ? m_slot[c][k] : EmptySlot;
    end
    if (filled == SlotsPerLine) l.slot[SlotsPerLine-1] = last;
    return line_data_t'(l);
  endfunction

  function automatic void model_close(int unsigned c, line_data_t data);
    u64 key;
    key         = key_of(c, m_seq[c]);
    m_line[key] = data;
    m_pending[model_ring_addr(c, m_seq[c])].push_back(key);
    m_closed++;
    m_seq[c]   = (m_seq[c] + 1) & SeqMask;
    m_count[c] = 0;
  endfunction

  function automatic void model_place(int unsigned c, rec_entry_t r);
    hist_ptr_t ptr;
    upd_cand_t u;
    ptr.core = core_id_t'(c);
    ptr.seq  = seq_t'(m_seq[c]);
    ptr.slot = slot_t'(m_count[c]);
    if (m_past_n[c] == 2) begin
      u.valid = 1'b1;
      u.core  = core_id_t'(c);
      u.addr  = m_past_rec[c][1].addr;
      u.asid  = m_past_rec[c][1].asid;
      u.vmid  = m_past_rec[c][1].vmid;
      u.ptr   = m_past_ptr[c][1];
      u.succ0 = m_past_rec[c][0].addr;
      u.succ1 = r.addr;
      u.succ_count = 2;
      if (m_past_marked[c][1]) begin
        u.succ_count = 0;
        u.succ0      = '0;
        u.succ1      = '0;
      end else if (m_past_marked[c][0]) begin
        u.succ_count = 1;
        u.succ1      = '0;
      end
      exp_upd.push_back(u);
    end
    m_records++;
    m_past_rec[c][1]    = m_past_rec[c][0];
    m_past_ptr[c][1]    = m_past_ptr[c][0];
    m_past_marked[c][1] = m_past_marked[c][0];
    m_past_rec[c][0]    = r;
    m_past_ptr[c][0]    = ptr;
    m_past_marked[c][0] = 1'b0;
    if (m_past_n[c] < 2) m_past_n[c]++;
    if (m_count[c] == SlotsPerLine - 1) begin
      model_close(c, line_of(c, m_seq[c], SlotsPerLine, r.addr));
    end else begin
      m_slot[c][m_count[c]] = r.addr;
      m_count[c]++;
    end
  endfunction

  // A mark takes the next slot like a record and closes the line at slot 11
  function automatic void model_mark(int unsigned c);
    if (m_count[c] == SlotsPerLine - 1) begin
      model_close(c, line_of(c, m_seq[c], SlotsPerLine, MarkSlot));
    end else begin
      m_slot[c][m_count[c]] = MarkSlot;
      m_count[c]++;
    end
    m_past_marked[c][0] = 1'b1;
    e_written++;
  endfunction

  // A drain closes a partial line with empty slots and forgets the last two
  // records.
  function automatic void model_drain_close(int unsigned c);
    if (m_count[c] != 0) begin
      model_close(c, line_of(c, m_seq[c], m_count[c], '0));
      m_past_n[c]         = 0;
      m_past_marked[c][0] = 1'b0;
      m_past_marked[c][1] = 1'b0;
    end
  endfunction

  function automatic void model_inv_all();
    for (int c = 0; c < NumCores; c++) begin
      m_count[c]          = 0;
      m_past_n[c]         = 0;
      m_past_marked[c][0] = 1'b0;
      m_past_marked[c][1] = 1'b0;
    end
  endfunction

  function automatic bit pending_of_core(int unsigned c);
    foreach (m_pending[a]) begin
      foreach (m_pending[a][i]) begin
        if ((m_pending[a][i] >> 48) == u64'(c)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Write slave and memory
  // ==========================================================================

  typedef struct {
    mif_req_t    req;
    int unsigned beats;
    axi_data_t   data[8];
    u64          due;
    bit          err;
    bit          lost;
  } wburst_t;

  line_data_t  mem             [phys_addr_t];
  wburst_t     w_order         [          $];
  wburst_t     b_wait          [          $];
  bit          wtag_busy       [  WriteTags];
  int unsigned bursts_by_lines [          5];
  int unsigned w_owed_beats;
  int unsigned lines_requested;
  bit          watch_on;
  int unsigned watch_core;
  phys_addr_t  watch_addr;
  u64          watch_aw;
  int unsigned wr_errors_sent;

  function automatic void check_written_line(phys_addr_t a, line_data_t d);
    int found;
    found = -1;
    if (!m_pending.exists(a)) begin
      fail($sformatf("line written at %h with no closed line there", a));
      return;
    end
    foreach (m_pending[a][i]) begin
      if ((found < 0) && (m_line[m_pending[a][i]] == d)) found = i;
    end
    if (found < 0) begin
      fail($sformatf(
           "line written at %h does not match a closed line (tag %h)", a, d[LineWidth-1-:TagWidth]
           ));
    end else begin
      m_pending[a].delete(found);
      if (m_pending[a].size() == 0) m_pending.delete(a);
      m_written++;
    end
  endfunction

  function automatic void accept_write(mif_req_t r);
    wburst_t     b;
    int unsigned beats;
    beats = int'(r.len) + 1;
    if (r.addr[5:0] != 0) fail($sformatf("write address %h not line aligned", r.addr));
    if (!(beats inside {2, 4, 6, 8})) fail($sformatf("write of %0d beats", beats));
    if ((r.addr >> 12) != ((r.addr + phys_addr_t'(beats * 32) - 1) >> 12)) begin
      fail($sformatf("write at %h of %0d beats crosses 4 KB", r.addr, beats));
    end
    if (((r.addr >> 6) & 3) + phys_addr_t'(beats / 2) > 4) begin
      fail($sformatf("write at %h of %0d beats leaves its aligned group", r.addr, beats));
    end
    if (int'(r.tag) >= WriteTags) fail($sformatf("write tag %0d", r.tag));
    else if (wtag_busy[r.tag]) fail($sformatf("write tag %0d reused while outstanding", r.tag));
    else wtag_busy[r.tag] = 1'b1;
    b.req   = r;
    b.beats = 0;
    b.err   = 1'b0;
    w_order.push_back(b);
    lines_requested += beats / 2;
    if (watch_on && (int'(r.core) == watch_core) && (watch_addr >= r.addr)
        && (watch_addr < r.addr + phys_addr_t'(beats * 32))) begin
      watch_on = 1'b0;
      watch_aw = now;
    end
    w_owed_beats += beats;
    if (beats / 2 <= 4) bursts_by_lines[beats/2]++;
  endfunction

  function automatic void accept_beat(mif_wdata_t w);
    int unsigned total;
    if (w_order.size() == 0) begin
      fail("W beat with no accepted write");
      return;
    end
    total                             = int'(w_order[0].req.len) + 1;
    w_order[0].data[w_order[0].beats] = w.data;
    w_order[0].beats++;
    w_owed_beats--;
    if (w.last != (w_order[0].beats == total)) fail("W last flag misplaced");
    if (w_order[0].beats == total) begin
      wburst_t b;
      b           = w_order.pop_front();
      b.due       = now + u64'($urandom_range(b_lat_min, b_lat_max));
      b.lost      = b_drop_next;
      b_drop_next = 1'b0;
      if (b_err_next) begin
        b.err      = 1'b1;
        b_err_next = 1'b0;
      end
      b_wait.push_back(b);
    end
  endfunction

  // Lines committed at B
  function automatic void commit_burst(wburst_t b);
    for (int l = 0; l < (int'(b.req.len) + 1) / 2; l++) begin
      phys_addr_t a;
      line_data_t d;
      a = b.req.addr + phys_addr_t'(l * 64);
      d = {b.data[2*l+1], b.data[2*l]};
      check_written_line(a, d);
      if (!b.err && !b.lost) mem[a] = d;
    end
    if (b.err) begin
      m_failed[b.req.core] = 1'b1;
      wr_errors_sent++;
    end
    wtag_busy[b.req.tag] = 1'b0;
  endfunction

  // ==========================================================================
  // Read channel slave
  // ==========================================================================

  typedef struct {
    mif_req_t    req;
    u64          due;
    int unsigned beat;
    line_data_t  data;
    bit          err;
    bit          torn;
  } rread_t;

  rread_t      r_out             [       $];
  bit          rtag_busy         [ReadTags];
  int unsigned rd_reqs;
  int unsigned busy_cycles;
  int unsigned queue_full_cycles;
  int unsigned r_max_out;

  // Torn read hook. The first beat is taken from memory as it is when the beat
  // is sent, and the last beat from the copy taken at acceptance.
  bit          torn_next;

  function automatic void accept_read(mif_req_t r);
    rread_t x;
    rd_reqs++;
    if (r.addr[5:0] != 0) fail($sformatf("read address %h not line aligned", r.addr));
    if (r.len != 8'd1) fail($sformatf("read of len %0d", r.len));
    if (int'(r.tag) >= ReadTags) fail($sformatf("read tag %0d", r.tag));
    else if (rtag_busy[r.tag]) fail($sformatf("read tag %0d reused while outstanding", r.tag));
    else rtag_busy[r.tag] = 1'b1;
    x.req      = r;
    x.due      = now + u64'($urandom_range(r_lat_min, r_lat_max));
    x.beat     = 0;
    x.data     = mem.exists(r.addr) ? mem[r.addr] : {LineWidth{1'b1}};
    x.err      = r_err_next;
    x.torn     = torn_next;
    r_err_next = 1'b0;
    torn_next  = 1'b0;
    r_out.push_back(x);
    if (r_out.size() > r_max_out) r_max_out = r_out.size();
  endfunction

  // ==========================================================================
  // History read driver and checker
  // ==========================================================================

  typedef struct {
    int unsigned core;
    u64          seq;
    hist_slot_t  slot;
    bit          hold_accept;
    bit          hold_seen;
    u64          cur_accept;
    int unsigned count_accept;
    u64          fv_accept;
    bit          failed_accept;
    u64          rd_reqs_accept;
    int unsigned serial;
  } hreq_t;

  typedef struct {
    bit           done;
    hist_status_e status;
    logic         from_mem;
    logic [3:0]   filled;
    hist_line_t   line;
    u64           cycle;
  } hrsp_t;

  hreq_t       h_todo             [         $];
  hreq_t       h_out              [MaxStreams];
  bit          h_busy             [MaxStreams];
  gen_t        h_gen              [MaxStreams];
  hrsp_t       h_log              [int unsigned];
  int unsigned h_serial;
  int unsigned h_outstanding;
  int unsigned h_stale;
  int unsigned h_mem;
  int unsigned h_open;
  int unsigned h_queue;
  int unsigned h_error;
  int unsigned h_unwritten;
  bit          expect_read_errors;
  int          h_stream_pick;

  function automatic int unsigned issue_read(int unsigned c, u64 seq);
    hreq_t r;
    r.core   = c;
    r.seq    = seq & SeqMask;
    r.slot   = hist_slot_t'($urandom);
    r.serial = h_serial++;
    h_todo.push_back(r);
    return r.serial;
  endfunction

  // The answer is judged against the model at acceptance and at the answer,
  // because the lookup happens in between and the line count only grows. A
  // failed ring or a held ring answers stale. A seq beyond the current line
  // is not yet written, and only the lower window bound makes a seq stale.
  function automatic void check_response(hreq_t r, hist_rsp_t p);
    u64         cur_r;
    u64         lines;
    bit         blocked_possible;
    bit         blocked_required;
    bit         stale_possible;
    bit         stale_required;
    bit         unwritten_possible;
    bit         unwritten_required;
    u64         key;
    hist_line_t line;
    hrsp_t      log;
    cur_r = m_seq[r.core];
    lines = ring_lines(r.core);
    key = key_of(r.core, r.seq);
    blocked_possible = m_failed[r.core] || r.failed_accept || r.hold_seen;
    blocked_required = (r.failed_accept && m_failed[r.core])
                    || (r.hold_accept && ring_hold[r.core]);
    stale_possible = blocked_possible
                  || ((r.seq <= cur_r) && (cur_r - r.seq >= lines))
                  || (r.seq < m_first_valid[r.core]);
    stale_required = blocked_required
                  || ((r.seq <= r.cur_accept) && (r.cur_accept - r.seq >= lines))
                  || ((r.seq < r.fv_accept) && (r.seq < m_first_valid[r.core]));
    unwritten_possible = (r.seq > r.cur_accept) && !blocked_required;
    unwritten_required = (r.seq > cur_r) && !blocked_possible;
    if ((p.slot != r.slot) || (u64'(p.seq) != r.seq)) begin
      fail($sformatf(
           "answer token slot %0d seq %0h, request slot %0d seq %0h", p.slot, p.seq, r.slot, r.seq
           ));
    end
    line            = hist_line_t'(p.line);
    log.done        = 1'b1;
    log.status      = p.status;
    log.from_mem    = p.from_mem;
    log.filled      = p.filled;
    log.line        = line;
    log.cycle       = now;
    h_log[r.serial] = log;
    case (p.status)
      HistStale: begin
        h_stale++;
        if (!stale_possible) begin
          fail($sformatf(
               "core %0d seq %0h answered stale inside the window (cur %0h)", r.core, r.seq, cur_r
               ));
        end
        if (unwritten_required) begin
          fail($sformatf("core %0d seq %0h beyond current %0h answered stale", r.core, r.seq, cur_r
               ));
        end
      end
      HistUnwritten: begin
        h_unwritten++;
        if (!unwritten_possible) begin
          fail($sformatf(
               "core %0d seq %0h answered not yet written (cur %0h at acceptance)",
               r.core,
               r.seq,
               r.cur_accept
               ));
        end
        if (p.from_mem) fail("not-yet-written answer from memory");
      end
      HistError: begin
        h_error++;
        if (!expect_read_errors) fail("history read answered with error");
        if (!p.from_mem) fail("error answer not from memory");
      end
      HistOk: begin
        if (unwritten_required) begin
          fail($sformatf("core %0d seq %0h beyond current %0h answered ok", r.core, r.seq, cur_r));
        end else if (stale_required) begin
          fail($sformatf(
               "core %0d seq %0h answered ok outside the window (cur %0h accept %0h)",
               r.core,
               r.seq,
               cur_r,
               r.cur_accept
               ));
        end else if (line.tag != r.seq[31:0] && !p.from_mem) begin
          fail($sformatf("local answer for seq %0h has tag %0h", r.seq, line.tag));
        end else if (p.from_mem) begin
          h_mem++;
          if (p.filled != 4'd12) fail("memory answer with filled below 12");
          if (line.tag == r.seq[31:0]) begin
            if (!m_line.exists(key)) fail($sformatf("memory answer for unclosed seq %0h", r.seq));
            else if (m_line[key] != p.line) begin
              fail($sformatf("memory answer for seq %0h differs from the closed line", r.seq));
            end
          end else if (!allow_tag_mismatch) begin
            fail($sformatf("memory answer for seq %0h carries tag %0h", r.seq, line.tag));
          end
        end else if (p.filled == 4'd12) begin
          h_queue++;
          if (!m_line.exists(key)) fail($sformatf("full local answer for unclosed seq %0h", r.seq));
          else if (m_line[key] != p.line) begin
            fail($sformatf("queued answer for seq %0h differs from the closed line", r.seq));
          end
        end else begin
          h_open++;
          if (p.filled > 4'd11) fail($sformatf("open line filled %0d", p.filled));
          if ((r.seq == r.cur_accept) && (int'(p.filled) < r.count_accept)) begin
            fail($sformatf(
                 "open line answer filled %0d below %0d at acceptance", p.filled, r.count_accept));
          end
          for (int k = 0; k < SlotsPerLine; k++) begin
            line_addr_t want;
            if (k >= int'(p.filled)) want = EmptySlot;
            else if (m_line.exists(key)) want = m_line[key][40*k+:40];
            else if (r.seq == cur_r && k < int'(m_count[r.core])) want = m_slot[r.core][k];
            else want = '0;
            if (line.slot[k] != want) begin
              fail($sformatf(
                   "open line seq %0h slot %0d is %h, expected %h", r.seq, k, line.slot[k], want));
            end
          end
        end
      end
      default: fail("undefined status");
    endcase
  endfunction

  // ==========================================================================
  // Clocked sampling of every interface
  // ==========================================================================

  int unsigned h_drive_stream;
  logic        hist_req_ready_seen;
  bit          w_expect_valid;
  u64          b_lookup_same_cycle;

  // Queue intake. The queue must take a line whenever it holds fewer lines
  // than its depth. A line released by a B response is counted as held until
  // the cycle after the response, because its entry is chosen a cycle ahead.
  bit          intake_on;
  u64          intake_taken;
  u64          intake_freed;
  u64          intake_freed_late;
  u64          intake_refused;
  u64          intake_full;
  u64          intake_peak;

  always @(posedge clk) begin
    int unsigned placed;
    int unsigned marks;
    upd_cand_t   seen   [$];
    if (enable_i) begin
      now++;
      if (!rst_n) begin
        // nothing is sampled in reset
      end else begin
        // Last cycle's update candidates
        seen.delete();
        for (int l = 0; l < UpdLanes; l++) begin
          if (upd[l].valid) seen.push_back(upd[l]);
        end
        if (seen.size() != exp_upd.size()) begin
          fail($sformatf("%0d update candidates, expected %0d", seen.size(), exp_upd.size()));
        end else begin
          foreach (exp_upd[i]) begin
            int hit;
            hit = -1;
            foreach (seen[j]) if (seen[j] == exp_upd[i]) hit = j;
            if (hit < 0) begin
              fail($sformatf(
                   "update candidate of core %0d for %h missing", exp_upd[i].core, exp_upd[i].addr
                   ));
            end
          end
        end
        upd_seen += seen.size();
        foreach (seen[j]) if (seen[j].succ_count <= 2) upd_by_count[seen[j].succ_count]++;
        exp_upd.delete();
        e_counted += u64'(hwc_cnt.marks_dropped);

        // Maintenance of this cycle
        if (maint.inv_all) model_inv_all();
        for (int c = 0; c < NumCores; c++) begin
          if (maint.ring_reset[c]) begin
            m_first_valid[c] = m_seq[c];
            m_failed[c]      = 1'b0;
          end
        end

        // Marks written this cycle, and pending marks dropped
        marks = 0;
        for (int c = 0; c < NumCores; c++) begin
          bit grant;
          bit kill;
          grant = rec_valid[c] && rec_ready[c];
          kill  = maint.inv_all || maint.drain[c];
          if (u_dut.mark_grant[c]) begin
            marks++;
            if (!e_pend[c]) fail($sformatf("mark of core %0d written without a pending mark", c));
            if (grant) fail($sformatf("mark and record of core %0d placed in one cycle", c));
            if (kill) fail($sformatf("mark of core %0d written during maintenance", c));
            if (m_closed - m_written >= u64'(Cfg.WriteQueueLines / 2 + NumCores)) begin
              fail($sformatf("mark of core %0d written with %0d lines queued", c,
                             m_closed - m_written));
            end
            for (int o = 0; o < NumCores; o++) begin
              if (rec_valid[o] && !rec_ready[o] && (m_count[o] != SlotsPerLine - 1)) begin
                fail($sformatf("mark of core %0d took a turn that core %0d's record wanted", c, o));
              end
            end
            model_mark(c);
            e_pend[c] = 1'b0;
          end else if (e_pend[c] && (grant || kill)) begin
            e_dropped++;
            e_pend[c] = 1'b0;
          end
        end

        // A pending mark must not wait long while no record is offered and the
        // queue has room
        begin
          bit quiet;
          quiet = (rec_valid == '0) && (m_closed - m_written + 1 < u64'(Cfg.WriteQueueLines / 2))
               && !maint.inv_all && (maint.drain == '0);
          for (int c = 0; c < NumCores; c++) begin
            if (e_pend[c] && quiet) e_eligible[c]++;
            else if (!e_pend[c]) e_eligible[c] = 0;
            if (e_eligible[c] > NumCores / UpdLanes + 2) begin
              fail($sformatf("pending mark of core %0d not written in a free turn", c));
              e_eligible[c] = 0;
            end
          end
        end

        // Records
        placed = 0;
        for (int c = 0; c < NumCores; c++) begin
          bit set;
          set = rec_mark[c];
          if (rec_ready[c] && !rec_valid[c])
            fail($sformatf("rec_ready of core %0d without valid", c));
          if (rec_valid[c] && rec_ready[c]) begin
            rec_entry_t r;
            r = src_q[c].pop_front();
            model_place(c, r);
            placed++;
            set = set || r.mark;
          end
          if (set) begin
            if (maint.inv_all || maint.drain[c]) e_dropped++;
            else e_pend[c] = 1'b1;
          end
        end
        if (placed > UpdLanes) fail($sformatf("%0d records taken in one cycle", placed));
        if (placed + marks > UpdLanes) begin
          fail($sformatf("%0d records and %0d marks placed in one cycle", placed, marks));
        end

        // Reads in progress per ring
        begin
          logic [NumCores-1:0] busy_expected;
          busy_expected = '0;
          for (int s = 0; s < MaxStreams; s++) begin
            if (h_busy[s] && !(hist_rsp.valid && (int'(hist_rsp.stream) == s))) begin
              busy_expected[h_out[s].core] = 1'b1;
              if (ring_hold[h_out[s].core]) h_out[s].hold_seen = 1'b1;
            end
          end
          if (hist_busy !== busy_expected) begin
            fail($sformatf("hist_busy %b, expected %b", hist_busy, busy_expected));
          end
          if (hist_busy != 0) busy_cycles++;
        end
        if (!u_dut.write_ready) queue_full_cycles++;

        // Queue intake rule
        begin
          u64 held;
          held = intake_taken - intake_freed_late;
          if (intake_on) begin
            if ((held < u64'(Cfg.WriteQueueLines)) && !u_dut.u_wq.write_ready_o) begin
              intake_refused++;
              if (intake_refused <= 5) begin
                fail($sformatf("write queue refused a line while holding %0d of %0d", held,
                               Cfg.WriteQueueLines));
              end
            end
            if (held >= u64'(Cfg.WriteQueueLines)) intake_full++;
            if (held > intake_peak) intake_peak = held;
          end
          if (u_dut.u_wq.write_valid_i && u_dut.u_wq.write_ready_o) intake_taken++;
          if (intake_taken - intake_freed > u64'(Cfg.WriteQueueLines)) begin
            fail($sformatf("write queue holds %0d lines", intake_taken - intake_freed));
          end
          intake_freed_late = intake_freed;
        end

        // History requests
        if (hist_req.valid && hist_req_ready) begin
          hreq_t r;
          r                      = h_todo.pop_front();
          r.hold_accept          = ring_hold[r.core];
          r.hold_seen            = ring_hold[r.core];
          r.cur_accept           = m_seq[r.core];
          r.count_accept         = m_count[r.core];
          r.fv_accept            = m_first_valid[r.core];
          r.failed_accept        = m_failed[r.core];
          r.rd_reqs_accept       = rd_reqs;
          h_out[h_drive_stream]  = r;
          h_busy[h_drive_stream] = 1'b1;
          h_outstanding++;
        end
        if (hist_rsp.valid) begin
          if (!h_busy[hist_rsp.stream] || (h_gen[hist_rsp.stream] != hist_rsp.gen)) begin
            fail($sformatf("response for idle stream %0d", hist_rsp.stream));
          end else begin
            check_response(h_out[hist_rsp.stream], hist_rsp);
            h_busy[hist_rsp.stream] = 1'b0;
            h_gen[hist_rsp.stream]++;
            h_outstanding--;
          end
        end

        // Write channel
        if (w_expect_valid && !wdata_valid) fail("W beat owed but wdata_valid low");
        if (wdata_valid && wdata_ready) accept_beat(wdata);
        if (wr_req_valid && wr_req_ready) accept_write(wr_req);
        w_expect_valid = (w_owed_beats != 0);
        if (wrsp_valid) begin
          int hit;
          hit = -1;
          foreach (b_wait[i]) if ((hit < 0) && (b_wait[i].req.tag == wrsp.tag)) hit = i;
          if (hit >= 0) begin
            intake_freed += u64'((int'(b_wait[hit].req.len) + 1) / 2);
            commit_burst(b_wait[hit]);

            // Lookup in release cycle
            if (u_dut.u_rd.req_q.valid && u_dut.u_rd.lookup_done) begin
              phys_addr_t a;
              a = model_ring_addr(int'(u_dut.u_rd.req_q.core), u64'(u_dut.u_rd.req_q.seq));
              if ((a >= b_wait[hit].req.addr)
                  && (a < b_wait[hit].req.addr + phys_addr_t'((b_wait[hit].req.len + 1) * 32))) begin
                b_lookup_same_cycle++;
              end
            end
            b_wait.delete(hit);
          end
        end

        // Read channel
        if (rd_req_valid && rd_req_ready) accept_read(rd_req);
        if (rdata_valid) begin
          int hit;
          hit = -1;
          foreach (r_out[i]) if ((hit < 0) && (r_out[i].req.tag == rdata.tag)) hit = i;
          if (hit >= 0) begin
            r_out[hit].beat++;
            if (rdata.last) begin
              rtag_busy[rdata.tag] = 1'b0;
              r_out.delete(hit);
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Driving after the clock edge
  // ==========================================================================

  always @(posedge clk) begin
    if (enable_i) begin
      #1;

      // Record generation
      if (rst_n && !rec_stop) begin
        for (int c = 0; c < NumCores; c++) begin
          if ((rec_rate[c] != 0) && ($urandom_range(0, 99) < rec_rate[c])) begin
            src_made++;
            if (src_q[c].size() < FifoDepth) src_q[c].push_back(make_record(c));
            else src_drops++;
          end
        end
      end
      update_rec_outputs();

      // Direct marks on cores with nothing left to carry one
      rec_mark = '0;
      if (rst_n && (mark_direct_pct != 0)) begin
        for (int c = 0; c < NumCores; c++) begin
          if ((src_q[c].size() == 0) && !e_pend[c] && (m_past_n[c] != 0)
              && !m_past_marked[c][0] && ($urandom_range(0, 99) < mark_direct_pct)) begin
            rec_mark[c] = 1'b1;
          end
        end
      end

      // History request
      if (!hist_req.valid || hist_req_ready_seen) begin
        hist_req = '0;
        if (rst_n && (h_todo.size() != 0)) begin
          int s;
          s = -1;
          for (int i = 0; i < MaxStreams; i++) if ((s < 0) && !h_busy[i]) s = i;
          if (s >= 0) begin
            h_drive_stream  = s;
            hist_req.valid  = 1'b1;
            hist_req.core   = core_id_t'(h_todo[0].core);
            hist_req.seq    = seq_t'(h_todo[0].seq);
            hist_req.stream = stream_id_t'(s);
            hist_req.gen    = h_gen[s];
            hist_req.slot   = h_todo[0].slot;
          end
        end
      end

      // Write slave
      wr_req_ready <= ($urandom_range(0, 99) < aw_ready_pct);
      wdata_ready  <= ($urandom_range(0, 99) < w_ready_pct);
      wrsp_valid   <= 1'b0;
      if (!b_hold && (b_wait.size() != 0)) begin
        int due[$];
        due.delete();
        foreach (b_wait[i]) if (b_wait[i].due <= now) due.push_back(i);
        if (due.size() != 0) begin
          int pick;
          pick = due[$urandom_range(0, due.size()-1)];
          wrsp_valid <= 1'b1;
          wrsp.tag   <= b_wait[pick].req.tag;
          wrsp.err   <= b_wait[pick].err;
        end
      end

      // Read slave
      rd_req_ready <= ($urandom_range(
          0, 99
      ) < ar_ready_pct) && ((r_ids == 0) || (r_out.size() < r_ids));
      rdata_valid <= 1'b0;
      if (!r_hold && (r_out.size() != 0)) begin
        int due[$];
        due.delete();
        foreach (r_out[i]) if (r_out[i].due <= now) due.push_back(i);
        if (due.size() != 0) begin
          int         pick;
          line_data_t d;
          pick = due[$urandom_range(0, due.size()-1)];
          d    = r_out[pick].data;
          if (r_out[pick].torn && (r_out[pick].beat == 0)) begin
            d = mem.exists(r_out[pick].req.addr) ? mem[r_out[pick].req.addr] : d;
          end
          rdata_valid <= 1'b1;
          rdata.tag <= r_out[pick].req.tag;
          rdata.data <= (r_out[pick].beat == 0) ? d[AxiDataWidth-1:0] : d[LineWidth-1:AxiDataWidth];
          rdata.last <= (r_out[pick].beat == 1);
          rdata.err <= r_out[pick].err;

          // No beat chosen twice
          r_out[pick].due = now + 1;
        end
      end
    end
  end

  // Last edge's request handshake
  always @(posedge clk) hist_req_ready_seen <= hist_req.valid && hist_req_ready;

  // ==========================================================================
  // Test helpers
  // ==========================================================================

  task automatic step(input int unsigned n);
    repeat (n) @(posedge clk);
    #2;
  endtask

  task automatic wait_until_reads_done(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (((h_todo.size() != 0) || (h_outstanding != 0)) && (waited < limit)) begin
      step(1);
      waited++;
    end
    if (waited >= limit) fail("history reads did not complete");
  endtask

  task automatic wait_sources_empty(input int unsigned limit);
    int unsigned waited;
    bit          empty;
    waited = 0;
    do begin
      empty = 1'b1;
      for (int c = 0; c < NumCores; c++) if (src_q[c].size() != 0) empty = 1'b0;
      if (!empty) step(1);
      waited++;
    end while (!empty && waited < limit);
    if (!empty) fail("record sources did not empty");
  endtask

  // Drain all and wait
  task automatic drain_all(input int unsigned limit);
    int unsigned waited;
    rec_stop = 1'b1;
    wait_sources_empty(limit);
    maint.drain[NumCores-1:0] <= '1;
    step(1);
    for (int c = 0; c < NumCores; c++) model_drain_close(c);
    waited = 0;
    while ((drain_done != '1) && (waited < limit)) begin
      step(1);
      waited++;
      for (int c = 0; c < NumCores; c++) begin
        if (drain_done[c] && pending_of_core(c)) begin
          fail($sformatf("drain done of core %0d with lines unwritten", c));
        end
      end
    end
    if (drain_done != '1) fail($sformatf("drain did not complete, done %b", drain_done));
    step(3);
    if (drain_done != '1) fail("drain done dropped while drain is held");
    maint.drain <= '0;
    step(2);
    if (m_pending.size() != 0)
      fail($sformatf("%0d ring addresses left unwritten", m_pending.size()));
    if (m_written != m_closed)
      fail($sformatf("%0d lines written of %0d closed", m_written, m_closed));
  endtask

  // Record until lines close
  task automatic fill_lines(input int unsigned c, input int unsigned n);
    int unsigned target;
    target = m_closed + n;
    for (int i = 0; i < n * SlotsPerLine; i++) begin
      while (src_q[c].size() >= FifoDepth) step(1);
      push_record(c);
      step(1);
    end
    wait_sources_empty(1000);
    step(2);
  endtask

  task automatic wait_written(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while ((m_written != m_closed || b_wait.size() != 0) && waited < limit) begin
      step(1);
      waited++;
    end
    if (waited >= limit) fail("lines were not written");
  endtask

  task automatic expect_rsp(input int unsigned serial, input hist_status_e status,
                            input logic from_mem, input int filled, input string what);
    if (!h_log.exists(serial)) begin
      fail($sformatf("%s: no response", what));
    end else begin
      if (h_log[serial].status != status) begin
        fail($sformatf(
             "%s: status %s, expected %s", what, h_log[serial].status.name(), status.name()));
      end
      if ((status == HistOk) && (h_log[serial].from_mem != from_mem)) begin
        fail($sformatf("%s: from_mem %b, expected %b", what, h_log[serial].from_mem, from_mem));
      end
      if ((status == HistOk) && (filled >= 0) && (int'(h_log[serial].filled) != filled)) begin
        fail($sformatf("%s: filled %0d, expected %0d", what, h_log[serial].filled, filled));
      end
    end
  endtask

  task automatic default_knobs();
    for (int c = 0; c < NumCores; c++) rec_rate[c] = 0;
    aw_ready_pct       = 100;
    w_ready_pct        = 100;
    ar_ready_pct       = 100;
    b_lat_min          = 5;
    b_lat_max          = 20;
    r_lat_min          = 5;
    r_lat_max          = 30;
    r_ids              = 0;
    b_hold             = 1'b0;
    r_hold             = 1'b0;
    b_err_next         = 1'b0;
    b_drop_next        = 1'b0;
    r_err_next         = 1'b0;
    torn_next          = 1'b0;
    allow_tag_mismatch = 1'b0;
    expect_read_errors = 1'b0;
    rec_stop           = 1'b0;
    addr_span          = 1 << 20;
    mark_every         = 0;
    mark_direct_pct    = 0;
  endtask

  task automatic set_ring_log2(input int unsigned log2);
    for (int c = 0; c < NumCores; c++) begin
      cfg.ring_log2[c] = ring_log2_t'(log2);
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    step(2);
  endtask

  // ==========================================================================
  // Test scripts
  // ==========================================================================

  // Directed tests are lists of steps run by one interpreter, so that every
  // helper is expanded once by the simulator's compiler.
  typedef enum int {
    OpStep,          // a cycles
    OpPush,          // a records on core b
    OpFill,          // a lines on core b
    OpWaitWritten,
    OpRead,          // core a, seq b, expect status c, from_mem d, filled e (-1 any)
    OpIssue,         // issue a read of core a seq b, checked with OpExpectLast
    OpWaitReads,
    OpExpectLast,    // last issued read: status c, from_mem d, filled e
    OpMark,          // remember the memory read count
    OpNoMemory,      // no memory read since the mark
    OpMemoryReads,   // exactly a memory reads since the mark
    OpKnob,          // knob a set to b
    OpRingLog2,      // every ring set to 2^a lines
    OpRingReset,     // pulse ring_reset of core a
    OpDrain,         // drain of core a set to b, model closes on set
    OpExpectDrain,   // drain_done of core a equals b
    OpInvAll,
    OpExpectSeq,     // model seq of core a equals b
    OpExpectBursts,  // bursts of 1..4 lines equal a, b, c, d
    OpExpectFailed,  // model ring of core a marked failed
    OpReset,         // reset with memory kept
    OpDeposit,       // seq counter of core a set to b in the design and the model
    OpPreload,       // memory at ring slot of core a seq b holds an old line
    OpExpectOld,     // last read returned the preloaded line
    OpWaitBurst,     // a burst has all its beats and waits for B
    OpWaitReadOut,   // a memory read is outstanding
    OpSameCycle,     // at least one lookup met the release of its line
    OpRandom,        // a cycles of random traffic
    OpSaturate,      // a cycles at four records per cycle, mean B latency b
    OpDrainStarved,  // drain of core 0 under saturation at mean B latency a
    OpDrainAll,
    OpHold,          // ring_hold of core a set to b
    OpExpectBusy,    // hist_busy of core a equals b
    OpBudget,        // read rate at read latency a with b slave IDs (0 none)
    OpPushTogether,  // a records on core b in one cycle, the c-th (from 1) marked, 0 none
    OpMarkDirect,    // direct mark of core a
    OpExpectMarks,   // a marks written and b dropped since the start
    OpExpectSlot,    // slot a of the last read holds a mark when b is 1, else not
    OpExpectCounts,  // update candidates with 0, 1 and 2 successors equal a, b, c
    OpExpectPending, // a mark of core a is pending when b is 1
    OpRate,          // record rate a percent on cores b to c
    OpIntake,        // a cycles at four records per cycle, AW held b of every b + c, B mean d
    OpInvAllMark,    // invalidate-all with a direct mark of core a in the same cycle
    OpAwAhead         // a cycles at four records per cycle with W held and AW open
  } op_e;

  typedef struct {
    op_e   op;
    u64    a;
    u64    b;
    u64    c;
    u64    d;
    int    e;
    string what;
  } step_t;

  typedef enum int {
    KnobBHold,
    KnobRHold,
    KnobBErr,
    KnobRErr,
    KnobBDrop,
    KnobTorn,
    KnobTagMismatch,
    KnobReadErrors,
    KnobAwReady,
    KnobBLatency,
    KnobMarkEvery,
    KnobMarkDirect
  } knob_e;

  step_t       script      [$];
  u64          mark_reads;
  int unsigned last_serial;
  line_data_t  preloaded;

  function automatic void add(op_e op, u64 a = 0, u64 b = 0, u64 c = 0, u64 d = 0, int e = -1,
                              string what = "");
    step_t x;
    x.op   = op;
    x.a    = a;
    x.b    = b;
    x.c    = c;
    x.d    = d;
    x.e    = e;
    x.what = what;
    script.push_back(x);
  endfunction

  function automatic void read_expect(int unsigned c, u64 seq, hist_status_e status, logic from_mem,
                                      int filled, string what);
    add(OpRead, c, seq, u64'(status), u64'(from_mem), filled, what);
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < NumCores; c++) begin
      m_seq[c]         = 0;
      m_count[c]       = 0;
      m_past_n[c]      = 0;
      m_first_valid[c] = 0;
      m_failed[c]      = 1'b0;
      e_pend[c]        = 1'b0;
      e_eligible[c]    = 0;
      m_past_marked[c][0] = 1'b0;
      m_past_marked[c][1] = 1'b0;
      src_q[c].delete();
    end
    m_line.delete();
    m_pending.delete();
    m_closed  = 0;
    m_written = 0;
    exp_upd.delete();
    w_order.delete();
    b_wait.delete();
    r_out.delete();
    w_owed_beats    = 0;
    lines_requested = 0;
    watch_on        = 1'b0;
    w_expect_valid  = 1'b0;
    for (int t = 0; t < WriteTags; t++) wtag_busy[t] = 1'b0;
    for (int t = 0; t < ReadTags; t++) rtag_busy[t] = 1'b0;
    update_rec_outputs();
  endfunction

  function automatic void set_knob(knob_e knob, u64 value);
    case (knob)
      KnobBHold:       b_hold = value[0];
      KnobRHold:       r_hold = value[0];
      KnobBErr:        b_err_next = value[0];
      KnobRErr:        r_err_next = value[0];
      KnobBDrop:       b_drop_next = value[0];
      KnobTorn:        torn_next = value[0];
      KnobTagMismatch: allow_tag_mismatch = value[0];
      KnobReadErrors:  expect_read_errors = value[0];
      KnobAwReady:     aw_ready_pct = int'(value);
      KnobBLatency: begin
        b_lat_min = int'(value);
        b_lat_max = int'(value);
      end
      KnobMarkEvery:   mark_every = int'(value);
      KnobMarkDirect:  mark_direct_pct = int'(value);
      default:         fail("unknown knob");
    endcase
  endfunction

  task automatic random_reads(input int unsigned pct);
    if ($urandom_range(0, 99) < pct && h_todo.size() < 4) begin
      int unsigned c;
      u64          seq;
      c   = $urandom_range(0, NumCores - 1);
      seq = m_seq[c] + 2 - u64'($urandom_range(0, int'(ring_lines(c)) + 4));
      if (seq <= m_seq[c] + 1) void'(issue_read(c, seq));
    end
  endtask

  task automatic run_random(input u64 cycles);
    for (int c = 0; c < NumCores; c++) rec_rate[c] = $urandom_range(5, 200 / NumCores);
    aw_ready_pct = 60;
    w_ready_pct  = 70;
    ar_ready_pct = 60;
    b_lat_min    = 1;
    b_lat_max    = 100;
    r_lat_min    = 1;
    r_lat_max    = 60;
    for (u64 i = 0; i < cycles; i++) begin
      random_reads(20);
      if ($urandom_range(0, 999) == 0) begin
        maint.ring_reset[$urandom_range(0, NumCores-1)] = 1'b1;
        step(1);
        maint.ring_reset = '0;
      end else begin
        step(1);
      end
    end
    for (int c = 0; c < NumCores; c++) rec_rate[c] = 0;
    wait_until_reads_done(5000);
    if (m_closed < 100) fail("too few lines closed");
  endtask

  // Four records every cycle
  task automatic run_saturation(input u64 cycles, input int unsigned b_mean);
    u64          start;
    u64          records_before;
    u64          written_before;
    u64          dropped_before;
    int unsigned closed_before;
    aw_ready_pct  = 50;
    w_ready_pct   = 85;
    b_lat_min     = b_mean / 2;
    b_lat_max     = b_mean + b_mean / 2;
    start          = now;
    closed_before  = m_closed;
    records_before = m_records;
    written_before = e_written;
    dropped_before = e_dropped;
    for (u64 i = 0; i < cycles; i++) begin
      for (int c = 0; c < NumCores; c++) begin
        rec_rate[c] = ((u64'(c / UpdLanes)) == (i % u64'(NumCores / UpdLanes))) ? 100 : 0;
      end
      random_reads(5);
      step(1);
    end
    for (int c = 0; c < NumCores; c++) rec_rate[c] = 0;
    wait_until_reads_done(5000);
    $display("saturation at mean B latency %0d: %0d lines in %0d cycles, %0d drops", b_mean,
             m_closed - closed_before, now - start, src_drops);
    if (src_drops != 0) fail($sformatf("%0d records dropped at full FIFOs", src_drops));
    if ((m_closed - closed_before) * SlotsPerLine < (cycles * 4 * 95) / 100) begin
      fail("fewer than four records per cycle placed");
    end
    if (mark_every != 0) begin
      $display("regions of %0d records: %0d records, %0d marks written, %0d dropped", mark_every,
               m_records - records_before, e_written - written_before, e_dropped - dropped_before);
      if ((m_records - records_before) < (cycles * 4 * 95) / 100) begin
        fail("fewer than four records per cycle placed beside the marks");
      end
    end
  endtask

  // A drained partial group under write-ID starvation. Cores other than 0
  // keep recording at four records per cycle while B responses take about
  // b_mean cycles, more than 14 IDs of four lines can carry, so complete
  // groups always wait for IDs. Core 0 is drained
  // with a line that does not end its group. Its line may wait for the rest
  // of its group for at most QueueAgeCycles, and is then sent in queue order,
  // after at most the lines queued at that moment. Those bursts pass at the
  // slave's own W rate and B latency, which gives the bound checked here.
  task automatic run_drain_starved(input int unsigned b_mean);
    localparam int unsigned QueueAgeCycles = 192;
    localparam int unsigned CloseSlack = 16;
    localparam int unsigned BurstIds = 14;
    u64          drain_at;
    u64          aged_at;
    u64          bound;
    int unsigned ahead;
    aw_ready_pct = 50;
    w_ready_pct  = 85;
    b_lat_min    = b_mean / 2;
    b_lat_max    = b_mean + b_mean / 2;
    for (int c = 0; c < NumCores; c++) rec_rate[c] = 100 * UpdLanes / NumCores;
    step(3000);

    // Partial line on core 0
    rec_rate[0] = 0;
    while (src_q[0].size() != 0) step(1);
    while ((m_count[0] == 0) || ((m_seq[0] % 4) == 3)) begin
      while (src_q[0].size() != 0) step(1);
      src_q[0].push_back(make_record(0));
      update_rec_outputs();
      step(1);
    end
    while (src_q[0].size() != 0) step(1);
    step(2);
    watch_core = 0;
    watch_addr = model_ring_addr(0, m_seq[0]);
    watch_on   = 1'b1;
    $display("drain_starved: core 0 drains seq %0d with %0d records, group position %0d", m_seq[0],
             m_count[0], m_seq[0] % 4);
    maint.drain[0] = 1'b1;
    step(1);
    model_drain_close(0);
    drain_at = now;

    // Bound after aging
    while (now < drain_at + CloseSlack + QueueAgeCycles) step(1);
    aged_at = now;
    ahead = m_closed - lines_requested;
    bound   = aged_at + u64'(2 * (ahead + 1) * 100 / w_ready_pct)
            + u64'((ahead + BurstIds) / BurstIds) * u64'(b_lat_max + 16);
    while (watch_on && (now < bound + 4000)) step(1);
    if (watch_on) begin
      fail("drained line not requested while the other cores record");
    end else begin
      $display(
          "drain_starved: line requested %0d cycles after the drain, %0d lines queued ahead, bound %0d",
          watch_aw - drain_at, ahead, bound - drain_at);
      if (watch_aw > bound) fail("drained line requested after its bound");
    end
    while (!drain_done[0] && (now < bound + 4000)) step(1);
    if (!drain_done[0]) fail("drain of core 0 did not complete under load");
    maint.drain[0] = 1'b0;
    for (int c = 0; c < NumCores; c++) rec_rate[c] = 0;
    wait_until_reads_done(5000);
  endtask

  // Four records per cycle with the AW channel held off for hold cycles in
  // every hold + open. While it is held, the burst former stops at a full
  // request FIFO, and the later lines of each waiting group join its burst
  // from behind once it forms. The lines presented exceed what the channel
  // carries, so the queue fills. No history read pins a line, so the queue
  // must take a line whenever it holds fewer than its depth.
  task automatic run_intake(input u64 cycles, input int unsigned hold, input int unsigned open,
                            input int unsigned b_mean);
    u64 start;
    w_ready_pct    = 100;
    b_lat_min      = b_mean / 2;
    b_lat_max      = b_mean + b_mean / 2;
    intake_taken   = 0;
    intake_freed   = 0;
    intake_refused = 0;
    intake_full    = 0;
    intake_peak    = 0;
    intake_on      = 1'b1;
    start          = now;
    for (u64 i = 0; i < cycles; i++) begin
      aw_ready_pct = ((i % u64'(hold + open)) < u64'(hold)) ? 0 : 100;
      for (int c = 0; c < NumCores; c++) begin
        rec_rate[c] = ((u64'(c / UpdLanes)) == (i % u64'(NumCores / UpdLanes))) ? 100 : 0;
      end
      step(1);
    end
    for (int c = 0; c < NumCores; c++) rec_rate[c] = 0;
    aw_ready_pct = 100;
    wait_sources_empty(5000);
    wait_written(20000);
    intake_on = 1'b0;
    $display("intake: %0d lines taken in %0d cycles, %0d held at most, %0d cycles full, %0d refused with room",
             intake_taken, now - start, intake_peak, intake_full, intake_refused);
    if (intake_peak != u64'(Cfg.WriteQueueLines)) begin
      fail($sformatf("write queue held %0d lines at most, never its depth", intake_peak));
    end
    if (intake_refused != 0) fail($sformatf("%0d cycles refused with room", intake_refused));
  endtask

  // Bursts offered while earlier ones still owe W beats. The slave takes
  // every AW and no W beat, so each burst formed meanwhile must still be
  // offered and accepted. Only the 14 write tags then limit the bursts that
  // wait, and at least half of them must be taken before W opens.
  task automatic run_aw_ahead(input u64 cycles);
    localparam int unsigned MinAhead = WriteTags / 2;
    int unsigned accepted_before;
    int unsigned accepted;
    aw_ready_pct = 100;
    w_ready_pct = 0;
    accepted_before = bursts_by_lines[1] + bursts_by_lines[2] + bursts_by_lines[3]
                    + bursts_by_lines[4];
    for (u64 i = 0; i < cycles; i++) begin
      for (int c = 0; c < NumCores; c++) begin
        rec_rate[c] = ((u64'(c / UpdLanes)) == (i % u64'(NumCores / UpdLanes))) ? 100 : 0;
      end
      step(1);
    end
    for (int c = 0; c < NumCores; c++) rec_rate[c] = 0;
    accepted = bursts_by_lines[1] + bursts_by_lines[2] + bursts_by_lines[3] + bursts_by_lines[4]
             - accepted_before;
    $display("aw ahead: %0d bursts accepted in %0d cycles with W held, %0d beats owed", accepted,
             cycles, w_owed_beats);
    if (accepted < MinAhead) begin
      fail($sformatf("%0d bursts accepted with W held, fewer than %0d", accepted, MinAhead));
    end
    w_ready_pct = 100;
    wait_sources_empty(5000);
    wait_written(20000);
  endtask

  // History lines are read at one request per cycle from memory, whose
  // answer takes a fixed latency. The rate of memory reads over the steady
  // part must carry one line per 3 cycles.
  task automatic run_budget(input int unsigned latency, input int unsigned ids);
    localparam int unsigned Lines = 40;
    localparam int unsigned Reads = 600;
    localparam int unsigned WindowFirst = 100;
    localparam int unsigned WindowLast = 500;
    u64          first_at;
    u64          last_at;
    int unsigned base;
    int unsigned issued;
    real         rate;
    fill_lines(0, Lines);
    wait_written(20000);
    r_lat_min = latency;
    r_lat_max = latency;
    r_ids     = ids;
    base      = rd_reqs;
    issued    = 0;
    first_at  = 0;
    last_at   = 0;
    while (rd_reqs - base < WindowLast) begin
      while ((issued < Reads) && (h_todo.size() < 4)) begin
        void'(issue_read(0, issued % Lines));
        issued++;
      end
      step(1);
      if ((first_at == 0) && (rd_reqs - base >= WindowFirst)) first_at = now;
      if (rd_reqs - base >= WindowLast) last_at = now;
      if (now > first_at + 100000 && first_at != 0) break;
    end
    wait_until_reads_done(20000);
    if (last_at <= first_at) begin
      fail("read budget window not reached");
    end else begin
      rate = real'(WindowLast - WindowFirst) / real'(last_at - first_at);
      $display("read budget: %0d memory reads in %0d cycles, %.3f lines per cycle at latency %0d%s",
               WindowLast - WindowFirst, last_at - first_at, rate, latency,
               (ids == 0) ? "" : $sformatf(" with %0d slave IDs", ids));
      if ((ids == 0) && (3 * (WindowLast - WindowFirst) < last_at - first_at)) begin
        fail("memory reads below one line per 3 cycles");
      end
    end
    r_ids = 0;
  endtask

  // --------------------------------------------------------------------------
  // Interpreter
  // --------------------------------------------------------------------------

  task automatic run_script();
    foreach (script[i]) begin
      step_t x;
      x = script[i];
      case (x.op)
        OpStep:         step(int'(x.a));
        OpPush: begin
          for (int n = 0; n < int'(x.a); n++) push_record(int'(x.b));
          wait_sources_empty(1000);
          step(2);
        end
        OpFill:         fill_lines(int'(x.b), int'(x.a));
        OpWaitWritten:  wait_written(20000);
        OpRead: begin
          last_serial = issue_read(int'(x.a), x.b);
          wait_until_reads_done(5000);
          expect_rsp(last_serial, hist_status_e'(x.c), x.d[0], x.e, x.what);
        end
        OpIssue:        last_serial = issue_read(int'(x.a), x.b);
        OpWaitReads:    wait_until_reads_done(5000);
        OpExpectLast:   expect_rsp(last_serial, hist_status_e'(x.c), x.d[0], x.e, x.what);
        OpMark:         mark_reads = rd_reqs;
        OpNoMemory: begin
          if (rd_reqs != mark_reads) fail($sformatf("%s: memory was read", x.what));
        end
        OpMemoryReads: begin
          if (rd_reqs - mark_reads != x.a) begin
            fail($sformatf("%s: %0d memory reads, expected %0d", x.what, rd_reqs - mark_reads, x.a
                 ));
          end
          if (hist_req.valid && hist_req_ready) fail($sformatf("%s: request accepted", x.what));
        end
        OpKnob:         set_knob(knob_e'(x.a), x.b);
        OpRingLog2:     set_ring_log2(int'(x.a));
        OpRingReset: begin
          maint.ring_reset[x.a] = 1'b1;
          step(1);
          maint.ring_reset[x.a] = 1'b0;
        end
        OpDrain: begin
          maint.drain[x.a] = x.b[0];
          step(1);
          if (x.b[0]) model_drain_close(int'(x.a));
        end
        OpExpectDrain: begin
          if (drain_done[x.a] != x.b[0])
            fail($sformatf("%s: drain_done %b", x.what, drain_done[x.a]));
        end
        OpInvAll: begin
          maint.inv_all = 1'b1;
          step(1);
          maint.inv_all = 1'b0;
        end
        OpExpectSeq: begin
          if (m_seq[x.a] != x.b) fail($sformatf("%s: seq %0h", x.what, m_seq[x.a]));
        end
        OpExpectBursts: begin
          if (bursts_by_lines[1] != x.a || bursts_by_lines[2] != x.b
              || bursts_by_lines[3] != x.c || bursts_by_lines[4] != x.d) begin
            fail($sformatf(
                 "%s: bursts %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
                 x.what,
                 bursts_by_lines[1],
                 bursts_by_lines[2],
                 bursts_by_lines[3],
                 bursts_by_lines[4],
                 x.a,
                 x.b,
                 x.c,
                 x.d
                 ));
          end
        end
        OpExpectFailed: begin
          if (!m_failed[x.a]) fail($sformatf("%s: ring not failed", x.what));
        end
        OpReset: begin
          rst_n = 1'b0;
          model_reset();
          step(3);
          rst_n = 1'b1;
          step(2);
        end
        OpDeposit: begin
          u_dut.seq_q[x.a] = seq_t'(x.b);
          m_seq[x.a]       = x.b;
          step(1);
        end
        OpPreload: begin
          hist_line_t old;
          old.tag = 32'hdead_0000;
          for (int k = 0; k < SlotsPerLine; k++) old.slot[k] = line_addr_t'(k + 77);
          preloaded                            = line_data_t'(old);
          mem[model_ring_addr(int'(x.a), x.b)] = preloaded;
        end
        OpExpectOld: begin
          if (h_log[last_serial].line != preloaded) fail($sformatf("%s: line differs", x.what));
        end
        OpWaitBurst: begin
          while (b_wait.size() == 0) step(1);
        end
        OpWaitReadOut: begin
          while (r_out.size() == 0) step(1);
        end
        OpSameCycle: begin
          $display("lookups in the cycle of their release: %0d", b_lookup_same_cycle);
          if (b_lookup_same_cycle == 0) fail("no lookup met the release of its line");
          if (h_queue == 0 || h_mem == 0) fail("sweep did not reach both the queue and memory");
        end
        OpRandom:       run_random(x.a);
        OpSaturate:     run_saturation(x.a, int'(x.b));
        OpDrainStarved: run_drain_starved(int'(x.a));
        OpDrainAll:     drain_all(20000);
        OpHold: begin
          ring_hold[x.a] = x.b[0];
          step(1);
        end
        OpExpectBusy: begin
          if (hist_busy[x.a] != x.b[0]) fail($sformatf("%s: hist_busy %b", x.what, hist_busy));
        end
        OpBudget:       run_budget(int'(x.a), int'(x.b));
        OpPushTogether: begin
          for (int n = 0; n < int'(x.a); n++) begin
            rec_entry_t r;
            r      = make_record(int'(x.b));
            r.mark = (u64'(n + 1) == x.c);
            src_q[x.b].push_back(r);
          end
          update_rec_outputs();
          for (int n = 0; (n < 1000) && (src_q[x.b].size() != 0); n++) step(1);
          if (src_q[x.b].size() != 0) fail($sformatf("records of core %0d not taken", x.b));
          step(2);
        end
        OpMarkDirect: begin
          if (src_q[x.a].size() != 0) fail($sformatf("%s: records left", x.what));
          rec_mark[x.a] = 1'b1;
          step(1);
          rec_mark[x.a] = 1'b0;
        end
        OpExpectMarks: begin
          if ((e_written != x.a) || (e_dropped != x.b)) begin
            fail($sformatf("%s: %0d marks written, %0d dropped, expected %0d and %0d", x.what,
                           e_written, e_dropped, x.a, x.b));
          end
        end
        OpExpectSlot: begin
          hist_line_t l;
          l = hist_line_t'(h_log[last_serial].line);
          if ((l.slot[x.a] == MarkSlot) != x.b[0]) begin
            fail($sformatf("%s: slot %0d holds %h", x.what, x.a, l.slot[x.a]));
          end
        end
        OpExpectCounts: begin
          if ((upd_by_count[0] != x.a) || (upd_by_count[1] != x.b) || (upd_by_count[2] != x.c))
          begin
            fail($sformatf("%s: candidates by successor count %0d/%0d/%0d, expected %0d/%0d/%0d",
                           x.what, upd_by_count[0], upd_by_count[1], upd_by_count[2], x.a, x.b,
                           x.c));
          end
        end
        OpRate: begin
          for (int c = int'(x.b); c <= int'(x.c); c++) rec_rate[c] = int'(x.a);
        end
        OpIntake:       run_intake(x.a, int'(x.b), int'(x.c), int'(x.d));
        OpAwAhead:      run_aw_ahead(x.a);
        OpExpectPending: begin
          if (e_pend[x.a] != x.b[0]) fail($sformatf("%s: pending %b", x.what, e_pend[x.a]));
        end
        OpInvAllMark: begin
          if (src_q[x.a].size() != 0) fail($sformatf("%s: records left", x.what));
          maint.inv_all = 1'b1;
          rec_mark[x.a] = 1'b1;
          step(1);
          maint.inv_all = 1'b0;
          rec_mark[x.a] = 1'b0;
        end
        default:        fail("unknown step");
      endcase
    end
  endtask

  // --------------------------------------------------------------------------
  // Scripts
  // --------------------------------------------------------------------------

  function automatic void script_open_line_read();
    add(OpPush, 5, 0);
    add(OpMark);
    read_expect(0, 0, HistOk, 1'b0, 5, "open line with five records");
    read_expect(1, 0, HistOk, 1'b0, 0, "empty open line");
    add(OpPush, 6, 0);
    read_expect(0, 0, HistOk, 1'b0, 11, "open line with eleven records");
    add(OpNoMemory, .what("open line reads"));

    // Reads racing own records
    add(OpRandom, 3000);
    add(OpDrainAll);
  endfunction

  function automatic void script_queue_read();
    add(OpKnob, KnobBHold, 1);
    add(OpFill, 2, 0);
    add(OpStep, 20);
    add(OpMark);
    read_expect(0, 0, HistOk, 1'b0, 12, "line in the write queue");
    read_expect(0, 1, HistOk, 1'b0, 12, "second line in the write queue");
    add(OpNoMemory, .what("queued line reads"));
    add(OpKnob, KnobBHold, 0);
    add(OpWaitWritten);
    read_expect(0, 0, HistOk, 1'b1, 12, "line written to memory");
    add(OpDrainAll);
  endfunction

  // The read is swept against the B response that releases its line, so that
  // one offset puts the queue lookup in the cycle of the release.
  function automatic void script_release_same_cycle();
    add(OpKnob, KnobBLatency, 0);
    for (int round = 0; round < 3; round++) begin
      for (int offset = 0; offset < 8; offset++) begin
        add(OpKnob, KnobBHold, 1);
        add(OpFill, 1, 0);
        add(OpWaitBurst);
        add(OpStep, round);
        add(OpIssue, 0, round * 8 + offset);
        add(OpStep, offset);
        add(OpKnob, KnobBHold, 0);
        add(OpWaitReads);
        add(OpWaitWritten);
      end
    end
    add(OpSameCycle);
    add(OpDrainAll);
  endfunction

  function automatic void script_stale_wrap();
    add(OpRingLog2, 6);
    add(OpFill, 70, 0);
    add(OpWaitWritten);
    add(OpMark);
    read_expect(0, 3, HistStale, 1'b0, -1, "pointer overwritten by the wrap");
    read_expect(0, 6, HistStale, 1'b0, -1, "seq equal to current minus ring lines");
    read_expect(0, 71, HistUnwritten, 1'b0, -1, "seq above current");
    add(OpNoMemory, .what("stale reads"));
    read_expect(0, 7, HistOk, 1'b1, 12, "oldest line in the window");
    read_expect(0, 69, HistOk, 1'b1, 12, "newest written line");
    read_expect(0, 70, HistOk, 1'b0, 0, "current open line");
    add(OpDrainAll);
  endfunction

  function automatic void script_window_tag();
    // Young ring
    add(OpFill, 2, 0);
    add(OpWaitWritten);
    read_expect(0, 0, HistOk, 1'b1, 12, "young ring, seq 0");
    read_expect(0, 3, HistUnwritten, 1'b0, -1, "young ring, seq above current");

    // After a ring reset
    add(OpRingReset, 0);
    add(OpMark);
    read_expect(0, 1, HistStale, 1'b0, -1, "below first valid");
    add(OpNoMemory, .what("read below first valid"));
    read_expect(0, 2, HistOk, 1'b0, 0, "first valid seq is the open line");
    add(OpFill, 1, 0);
    add(OpWaitWritten);
    read_expect(0, 2, HistOk, 1'b1, 12, "line after the ring reset");

    // A lost write leaves an old line, returned with its own tag for the stream
    // to reject.
    add(OpPreload, 1, 0);
    add(OpKnob, KnobBDrop, 1);
    add(OpFill, 1, 1);
    add(OpWaitWritten);
    add(OpKnob, KnobTagMismatch, 1);
    read_expect(1, 0, HistOk, 1'b1, 12, "old line after a lost write");
    add(OpExpectOld, .what("old line after a lost write"));
    add(OpKnob, KnobTagMismatch, 0);
    add(OpDrainAll);
  endfunction

  function automatic void script_bursts();
    // One line, nothing stalled
    add(OpFill, 1, 0);
    add(OpWaitWritten);
    add(OpExpectBursts, 1, 0, 0, 0, .what("single line"));

    // Four-line group stalled
    add(OpKnob, KnobAwReady, 0);
    add(OpFill, 1, 1);
    add(OpFill, 1, 3);
    add(OpFill, 4, 2);
    add(OpKnob, KnobAwReady, 100);
    add(OpWaitWritten);
    add(OpExpectBursts, 3, 0, 0, 1, .what("four-line group"));

    // Three-line group stalled
    add(OpKnob, KnobAwReady, 0);
    add(OpFill, 1, 0);
    add(OpFill, 1, 3);
    add(OpFill, 3, 1);
    add(OpKnob, KnobAwReady, 100);
    add(OpWaitWritten);
    add(OpExpectBursts, 5, 0, 1, 1, .what("three-line burst"));

    // Two-line group stalled
    add(OpKnob, KnobAwReady, 0);
    add(OpFill, 1, 0);
    add(OpFill, 1, 3);
    add(OpFill, 2, 2);
    add(OpKnob, KnobAwReady, 100);
    add(OpWaitWritten);
    add(OpExpectBursts, 7, 1, 1, 1, .what("two-line burst"));

    // Past the group boundary
    add(OpKnob, KnobAwReady, 0);
    add(OpFill, 6, 0);
    add(OpKnob, KnobAwReady, 100);
    add(OpWaitWritten);
    add(OpDrainAll);
  endfunction

  function automatic void script_r9a_reset_failed_write();
    add(OpFill, 3, 0);
    add(OpWaitWritten);
    add(OpStep, 5);

    // Idle reset, memory kept
    add(OpReset);

    // The new seq 0 write fails, and the old seq 0 line has the same tag.
    add(OpKnob, KnobBErr, 1);
    add(OpFill, 1, 0);
    add(OpWaitWritten);
    add(OpExpectFailed, 0, .what("write error"));
    add(OpMark);
    read_expect(0, 0, HistStale, 1'b0, -1, "failed write after reset");
    add(OpNoMemory, .what("read of a failed ring"));
    add(OpFill, 1, 0);
    add(OpWaitWritten);
    read_expect(0, 1, HistStale, 1'b0, -1, "any line of a failed ring");

    // Re-enable at current seq
    add(OpRingReset, 0);
    read_expect(0, 1, HistStale, 1'b0, -1, "below first valid after re-enable");
    add(OpFill, 1, 0);
    add(OpWaitWritten);
    read_expect(0, 2, HistOk, 1'b1, 12, "line written after re-enable");
    add(OpDrainAll);
  endfunction

  // The seq counter is moved by a hierarchical deposit.
  function automatic void script_r9b_seq_wrap();
    add(OpRingLog2, 6);
    add(OpFill, 1, 0);
    add(OpWaitWritten);
    read_expect(0, 0, HistOk, 1'b1, 12, "pointer line before the jump");
    add(OpDeposit, 0, u64'(1) << 32);

    // Line 2^32 has the same tag and ring slot, and a 32-bit window would still
    // take line 0 as one line back.
    add(OpFill, 1, 0);
    add(OpWaitWritten);
    add(OpMark);
    read_expect(0, 0, HistStale, 1'b0, -1, "pointer 2^32 lines back");
    add(OpNoMemory, .what("wrapped pointer"));

    // Again after a full ring
    add(OpFill, 64, 0);
    add(OpWaitWritten);
    add(OpMark);
    read_expect(0, 0, HistStale, 1'b0, -1, "pointer 2^32 lines back, full ring later");
    add(OpNoMemory, .what("wrapped pointer after a full ring"));
    read_expect(0, (u64'(1) << 32) + 64, HistOk, 1'b1, 12, "line in the window after the jump");
    add(OpDrainAll);
  endfunction

  // Line 2 is in the window. Its read is held while lines 65 and 66 close,
  // and line 66 lands on the same ring slot.
  function automatic void script_torn_read();
    add(OpRingLog2, 6);
    add(OpFill, 65, 0);
    add(OpWaitWritten);
    add(OpKnob, KnobRHold, 1);
    add(OpKnob, KnobTorn, 1);
    add(OpIssue, 0, 2);
    add(OpWaitReadOut);
    add(OpFill, 2, 0);
    add(OpWaitWritten);
    add(OpKnob, KnobTagMismatch, 1);
    add(OpKnob, KnobRHold, 0);
    add(OpWaitReads);
    add(OpKnob, KnobTagMismatch, 0);
    add(OpExpectLast, 0, 0, u64'(HistStale), 0, -1, "torn read across the wrap");
    add(OpDrainAll);
  endfunction

  // A mark after a record, a direct mark, a mark dropped by the next record,
  // a mark in slot 11, and the successor counts of the candidates around them
  function automatic void script_mark_place();
    add(OpPushTogether, 3, 0, 3);
    add(OpStep, 4);
    add(OpExpectMarks, 1, 0, .what("mark after a record"));
    add(OpPush, 2, 0);
    read_expect(0, 0, HistOk, 0, 6, "open line with a mark");
    add(OpExpectSlot, 2, 0, .what("record before the mark"));
    add(OpExpectSlot, 3, 1, .what("mark"));
    add(OpExpectSlot, 4, 0, .what("record after the mark"));

    add(OpMarkDirect, 0);
    add(OpStep, 4);
    add(OpExpectMarks, 2, 0, .what("direct mark"));
    read_expect(0, 0, HistOk, 0, 7, "open line with a direct mark");
    add(OpExpectSlot, 6, 1, .what("direct mark"));

    add(OpPushTogether, 2, 0, 1);
    add(OpExpectMarks, 2, 1, .what("mark with the next record behind it"));
    read_expect(0, 0, HistOk, 0, 9, "no mark between two records");
    add(OpExpectSlot, 8, 0, .what("record after a dropped mark"));

    add(OpPushTogether, 2, 0, 2);
    add(OpStep, 4);
    add(OpExpectMarks, 3, 1, .what("mark in slot 11"));
    add(OpExpectSeq, 0, 1, .what("mark in slot 11 closes the line"));
    add(OpWaitWritten);
    read_expect(0, 0, HistOk, 1, 12, "written line ending in a mark");
    add(OpExpectSlot, 11, 1, .what("slot 11"));
    add(OpPush, 1, 0);
    read_expect(0, 1, HistOk, 0, 1, "record after the closing mark");
    add(OpExpectSlot, 0, 0, .what("slot 0 after the closing mark"));

    // Records r0 r1 r2 M r3 r4 M r5 r6 r7 r8 M | r9 give the candidates of
    // r0 (2 successors), r1 (1), r2 (0), r3 (1), r4 (0), r5 (2), r6 (2), r7 (1)
    add(OpExpectCounts, 2, 3, 3, .what("successor counts"));
    add(OpDrainAll);
  endfunction

  // Marks wait while the queue holds half its lines or more, and a record,
  // an invalidate-all or a drain drops a pending mark
  function automatic void script_mark_room();
    add(OpKnob, KnobBHold, 1);
    add(OpFill, Cfg.WriteQueueLines / 2 + 4, 1);
    add(OpPushTogether, 2, 0, 2);
    add(OpStep, 20);
    add(OpExpectPending, 0, 1, .what("queue over half"));
    add(OpExpectMarks, 0, 0, .what("queue over half"));
    add(OpPush, 1, 0);
    add(OpExpectMarks, 0, 1, .what("record after a waiting mark"));
    add(OpExpectPending, 0, 0, .what("record after a waiting mark"));

    add(OpPushTogether, 1, 0, 1);
    add(OpStep, 5);
    add(OpExpectPending, 0, 1, .what("before invalidate-all"));
    add(OpInvAll);
    add(OpExpectMarks, 0, 2, .what("invalidate-all"));

    add(OpPushTogether, 3, 2, 3);
    add(OpStep, 5);
    add(OpExpectPending, 2, 1, .what("before drain"));
    add(OpDrain, 2, 1);
    add(OpStep, 2);
    add(OpExpectMarks, 0, 3, .what("drain"));
    add(OpDrain, 2, 0);

    add(OpPushTogether, 2, 3, 2);
    add(OpStep, 5);
    add(OpExpectPending, 3, 1, .what("before the queue empties"));
    add(OpKnob, KnobBHold, 0);
    add(OpWaitWritten);
    add(OpStep, 10);
    add(OpExpectMarks, 1, 3, .what("after the queue emptied"));
    add(OpExpectPending, 3, 0, .what("after the queue emptied"));
    add(OpDrainAll);
  endfunction

  // Other cores offer records every cycle. Three of them leave a turn free,
  // fifteen take every turn, so the mark waits until its core's next record.
  function automatic void script_mark_turns();
    add(OpRate, 100, 1, NumCores - 1);
    add(OpStep, 20);
    add(OpPushTogether, 2, 0, 2);
    add(OpStep, 30);
    if (NumCores > UpdLanes) begin
      add(OpExpectPending, 0, 1, .what("every turn taken"));
      add(OpExpectMarks, 0, 0, .what("every turn taken"));
      add(OpPushTogether, 1, 0, 0);
      add(OpExpectMarks, 0, 1, .what("next record"));
    end else begin
      add(OpExpectMarks, 1, 0, .what("a turn left free"));
    end
    add(OpRate, 0, 1, NumCores - 1);
    add(OpDrainAll);
  endfunction

  // A mark requested in the cycle of the invalidate-all pulse is dropped
  // with the open line. Records placed after the pulse are kept, and a mark
  // requested after it is written as at any other time.
  function automatic void script_mark_inv_all();
    add(OpPush, 3, 0);
    add(OpInvAllMark, 0, .what("pulse"));
    add(OpStep, 4);
    add(OpExpectMarks, 0, 1, .what("mark in the pulse cycle"));
    add(OpExpectPending, 0, 0, .what("mark in the pulse cycle"));

    add(OpPush, 2, 0);
    add(OpMarkDirect, 0, .what("after the pulse"));
    add(OpStep, 4);
    add(OpExpectMarks, 1, 1, .what("mark after the pulse"));
    read_expect(0, 0, HistOk, 0, 3, "open line after the pulse");
    add(OpExpectSlot, 1, 0, .what("second record after the pulse"));
    add(OpExpectSlot, 2, 1, .what("mark after the pulse"));

    // A mark requested in the cycle after the pulse, with no record since
    add(OpInvAll);
    add(OpMarkDirect, 0, .what("cycle after the pulse"));
    add(OpStep, 4);
    add(OpExpectMarks, 2, 1, .what("mark in the cycle after the pulse"));
    read_expect(0, 0, HistOk, 0, 1, "open line with a mark only");
    add(OpExpectSlot, 0, 1, .what("mark in slot 0"));
    add(OpDrainAll);
  endfunction

  // A drain forgets the last two records of its own core only. Core 0 keeps
  // its mark behind r1 through a drain of core 1, so its next two updates
  // carry one successor and none.
  function automatic void script_mark_drain_other();
    add(OpPushTogether, 2, 0, 2);
    add(OpStep, 4);
    add(OpExpectMarks, 1, 0, .what("mark of core 0"));
    add(OpPush, 3, 1);
    add(OpDrain, 1, 1);
    add(OpStep, 10);
    add(OpDrain, 1, 0);
    add(OpPush, 2, 0);
    add(OpPush, 1, 1);
    add(OpStep, 4);
    add(OpExpectCounts, 1, 1, 1, .what("successor counts after a drain of core 1"));
    add(OpDrainAll);
  endfunction

  function automatic void script_drain_inv();
    // Drain closes partial line
    add(OpPush, 5, 1);
    add(OpKnob, KnobBHold, 1);
    add(OpDrain, 1, 1);
    add(OpStep, 50);
    add(OpExpectDrain, 1, 0, .what("line waits for its B"));
    add(OpKnob, KnobBHold, 0);
    add(OpWaitWritten);
    add(OpStep, 3);
    add(OpExpectDrain, 1, 1, .what("after the write"));
    add(OpStep, 10);
    add(OpExpectDrain, 1, 1, .what("held while drain is high"));
    add(OpDrain, 1, 0);
    add(OpStep, 2);
    add(OpExpectDrain, 1, 0, .what("after drain ends"));
    read_expect(1, 0, HistOk, 1'b1, 12, "drained line from memory");

    // Empty line, nothing written
    add(OpDrain, 2, 1);
    add(OpStep, 5);
    add(OpExpectDrain, 2, 1, .what("idle core"));
    add(OpDrain, 2, 0);

    // Invalidate-all keeps seq
    add(OpPush, 5, 2);
    add(OpInvAll);
    read_expect(2, 0, HistOk, 1'b0, 0, "open line after invalidate-all");
    add(OpFill, 1, 2);
    add(OpWaitWritten);
    add(OpExpectSeq, 2, 1, .what("seq after invalidate-all"));
    read_expect(2, 0, HistOk, 1'b1, 12, "first line after invalidate-all");
    add(OpDrainAll);
  endfunction

  function automatic void script_read_tags();
    add(OpFill, ReadTags + 6, 0);
    add(OpWaitWritten);
    add(OpMark);
    add(OpKnob, KnobRHold, 1);
    for (int i = 0; i < ReadTags + 6; i++) add(OpIssue, 0, i);
    add(OpStep, 200);
    add(OpMemoryReads, ReadTags, .what("reads held at the tag limit"));
    add(OpKnob, KnobRHold, 0);
    add(OpWaitReads);
    add(OpMemoryReads, ReadTags + 6, .what("every read went to memory"));

    // A read that fails
    add(OpKnob, KnobReadErrors, 1);
    add(OpKnob, KnobRErr, 1);
    read_expect(0, 5, HistError, 1'b1, -1, "read with an error response");
    add(OpDrainAll);
  endfunction

  // A stream head in the open line reads the open line and the lines after
  // it: the open line is partial, the later ones are not yet written, and
  // none of them reads memory. Once the line closes the next one is open.
  function automatic void script_unwritten_ahead();
    add(OpFill, 3, 0);
    add(OpPush, 4, 0);
    add(OpMark);
    read_expect(0, 3, HistOk, 1'b0, 4, "open line");
    read_expect(0, 4, HistUnwritten, 1'b0, -1, "line after the open line");
    read_expect(0, 5, HistUnwritten, 1'b0, -1, "two lines after the open line");
    read_expect(0, u64'(1) << 40, HistUnwritten, 1'b0, -1, "far beyond the open line");
    read_expect(1, 1, HistUnwritten, 1'b0, -1, "line after an empty open line");
    add(OpNoMemory, .what("reads at and beyond the open line"));
    add(OpPush, 8, 0);
    read_expect(0, 4, HistOk, 1'b0, 0, "next line once open");
    add(OpWaitWritten);
    read_expect(0, 3, HistOk, 1'b1, 12, "line closed after the reads");
    read_expect(0, 2, HistOk, 1'b1, 12, "line before it");

    // Failed ring answers stale
    add(OpKnob, KnobBErr, 1);
    add(OpFill, 1, 2);
    add(OpWaitWritten);
    add(OpExpectFailed, 2, .what("write error"));
    read_expect(2, 3, HistStale, 1'b0, -1, "beyond the open line of a failed ring");
    add(OpRingReset, 2);
    read_expect(2, 3, HistUnwritten, 1'b0, -1, "beyond the open line after re-enable");
    add(OpDrainAll);
  endfunction

  // Held ring answers stale
  function automatic void script_busy_hold();
    add(OpFill, 4, 1);
    add(OpWaitWritten);
    add(OpExpectBusy, 1, 0, .what("idle"));
    add(OpKnob, KnobRHold, 1);
    add(OpIssue, 1, 0);
    add(OpIssue, 1, 1);
    add(OpWaitReadOut);
    add(OpStep, 20);
    add(OpExpectBusy, 1, 1, .what("memory reads outstanding"));
    add(OpExpectBusy, 0, 0, .what("other ring"));

    // Later reads of a held ring are stale without memory, and the reads
    // already outstanding still complete.
    add(OpHold, 1, 1);
    add(OpMark);
    add(OpIssue, 1, 2);
    add(OpStep, 20);
    add(OpMemoryReads, 0, .what("read of a held ring"));
    add(OpKnob, KnobRHold, 0);
    add(OpWaitReads);
    add(OpExpectBusy, 1, 0, .what("after the outstanding reads"));
    read_expect(1, 3, HistStale, 1'b0, -1, "queued line of a held ring");
    read_expect(1, 4, HistStale, 1'b0, -1, "open line of a held ring");
    read_expect(1, 9, HistStale, 1'b0, -1, "beyond the open line of a held ring");
    read_expect(0, 0, HistOk, 1'b0, 0, "other ring while held");
    add(OpNoMemory, .what("reads of a held ring"));
    add(OpHold, 1, 0);
    read_expect(1, 3, HistOk, 1'b1, 12, "after the hold");

    // Busy every cycle
    add(OpRandom, 3000);
    add(OpDrainAll);
  endfunction

  task automatic run_test(input string full_name);
    string name;
    string suffix;

    // Suffixes name the sixteen-core and deep-queue variants of a test, for
    // separate logs.
    name = full_name;
    if ((name.len() > 4) && (name.substr(name.len() - 4, name.len() - 1) == "_c16")) begin
      name = name.substr(0, name.len() - 5);
    end
    suffix = $sformatf("_q%0d", Cfg.WriteQueueLines);
    if ((name.len() > suffix.len()) && (name.substr(
            name.len() - suffix.len(), name.len() - 1
        ) == suffix)) begin
      name = name.substr(0, name.len() - suffix.len() - 1);
    end
    script.delete();
    case (name)
      "open_line_read":         script_open_line_read();
      "open_line_seed_rowan":   script_open_line_read();
      "queue_read":             script_queue_read();
      "release_same_cycle":     script_release_same_cycle();
      "stale_wrap":             script_stale_wrap();
      "window_tag":             script_window_tag();
      "window_tag_seed_aspen":  script_window_tag();
      "bursts":                 script_bursts();
      "torn_read":              script_torn_read();
      "drain_inv":              script_drain_inv();
      "read_tags":              script_read_tags();
      "unwritten_ahead":        script_unwritten_ahead();
      "busy_hold":              script_busy_hold();
      "read_budget": begin
        add(OpBudget, 71, 0);
        add(OpBudget, 71, 24);
        add(OpDrainAll);
      end
      "r9a_reset_failed_write": script_r9a_reset_failed_write();
      "r9b_seq_wrap":           script_r9b_seq_wrap();
      "random_mix": begin
        add(OpRingLog2, 6);
        add(OpRandom, 20000);
        add(OpDrainAll);
      end
      "saturation_b60": begin
        add(OpSaturate, 30000, 60);
        add(OpDrainAll);
      end
      "drain_starved": begin
        add(OpDrainStarved, 240);
        add(OpDrainAll);
      end
      "mark_place":             script_mark_place();
      "mark_room":              script_mark_room();
      "mark_turns":             script_mark_turns();
      "mark_inv_all":           script_mark_inv_all();
      "mark_drain_other":       script_mark_drain_other();
      "random_marks": begin
        add(OpRingLog2, 6);
        add(OpKnob, KnobMarkEvery, 3);
        add(OpKnob, KnobMarkDirect, 5);
        add(OpRandom, 20000);
        add(OpDrainAll);
      end
      "saturation_marks": begin
        add(OpKnob, KnobMarkEvery, 2);
        add(OpSaturate, 30000, 60);
        add(OpDrainAll);
      end
      "aw_ahead": begin
        add(OpAwAhead, 400);
        add(OpDrainAll);
      end
      "intake_joined": begin
        add(OpIntake, 20000, 47, 3, 60);
        add(OpDrainAll);
      end
      "saturation_b120": begin
        add(OpSaturate, 30000, 120);
        add(OpDrainAll);
      end
      default:                  fail($sformatf("unknown test %s", name));
    endcase
    run_script();
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    done_o       = 1'b0;
    rst_n        = 1'b0;
    cfg          = '0;
    maint        = '0;
    hist_req     = '0;
    rec_valid    = '0;
    rec          = '0;
    rec_idle     = '1;
    rec_mark     = '0;
    wr_req_ready = 1'b0;
    wdata_ready  = 1'b0;
    wrsp_valid   = 1'b0;
    wrsp         = '0;
    rd_req_ready = 1'b0;
    rdata_valid  = 1'b0;
    rdata        = '0;
    ring_hold    = '0;
    wait (enable_i === 1'b1);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "open_line_read";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_hwc: %s build, test %s, seed %0d", EnvName, test_name, seed);
    errors       = 0;
    now          = 0;
    intake_on    = 1'b0;
    cfg          = '0;
    maint        = '0;
    hist_req     = '0;
    wrsp         = '0;
    rdata        = '0;
    wr_req_ready = 1'b0;
    wdata_ready  = 1'b0;
    wrsp_valid   = 1'b0;
    rd_req_ready = 1'b0;
    rdata_valid  = 1'b0;
    for (int c = 0; c < NumCores; c++) begin
      cfg.ring_base[c] = page_base_t'(34'h40000 + c * 34'h4000);
      cfg.mode[c]      = RecAlways;
    end
    set_ring_log2(10);
    default_knobs();
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    step(2);
    run_test(test_name);
    step(4);
    if (h_outstanding != 0) fail("history responses missing");
    $display("lines closed %0d written %0d, bursts by lines %0d/%0d/%0d/%0d, updates %0d",
             m_closed, m_written, bursts_by_lines[1], bursts_by_lines[2], bursts_by_lines[3],
             bursts_by_lines[4], upd_seen);
    $display(
        "reads: stale %0d unwritten %0d open %0d queue %0d memory %0d error %0d, memory requests %0d",
        h_stale, h_unwritten, h_open, h_queue, h_mem, h_error, rd_reqs);
    $display("cycles with a read in progress %0d, with the write queue full %0d", busy_cycles,
             queue_full_cycles);
    $display("records made %0d dropped at the FIFO %0d", src_made, src_drops);
    $display("marks written %0d dropped %0d counted %0d", e_written, e_dropped, e_counted);
    if (e_counted != e_dropped) begin
      fail($sformatf("%0d mark drops counted, %0d expected", e_counted, e_dropped));
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    passed = 1'b1;
    done_o = 1'b1;
  end

endmodule
