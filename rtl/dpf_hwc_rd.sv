// ============================================================================
// dpf_hwc_rd.sv : History read lookup, memory reads and responses
// ============================================================================

module dpf_hwc_rd
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg        = DefaultCfg,
  localparam int unsigned QueueLines = Cfg.WriteQueueLines,
  localparam int unsigned EntryWidth = $clog2(QueueLines)
) (
  input  logic                                            clk_i,
  input  logic                                            rst_ni,
  input  csr_cfg_t                                        cfg_i,
  input  hist_req_t                                       hist_req_i,
  output logic                                            hist_req_ready_o,
  output hist_rsp_t                                       hist_rsp_o,
  input  seq_t       [Cfg.NumCores-1:0]                   seq_i,
  input  seq_t       [Cfg.NumCores-1:0]                   first_valid_i,
  input  logic       [Cfg.NumCores-1:0]                   failed_i,
  input  line_addr_t [Cfg.NumCores-1:0][SlotsPerLine-1:0] open_slot_i,
  input  slot_t      [Cfg.NumCores-1:0]                   open_count_i,
  input  logic       [Cfg.NumCores-1:0]                   closed_valid_i,
  input  seq_t       [Cfg.NumCores-1:0]                   closed_seq_i,
  input  line_addr_t [Cfg.NumCores-1:0][SlotsPerLine-1:0] closed_slot_i,
  output core_id_t                                        lookup_core_o,
  output seq_t                                            lookup_seq_o,
  input  logic                                            lookup_hit_i,
  input  logic       [  EntryWidth-1:0]                   lookup_entry_i,
  output logic                                            read_valid_o,
  output logic       [  EntryWidth-1:0]                   read_entry_o,
  input  logic                                            read_grant_i,
  input  line_data_t                                      read_data_i,
  output logic       [  QueueLines-1:0]                   pinned_o,
  output logic                                            rd_req_valid_o,
  output mif_req_t                                        rd_req_o,
  input  logic                                            rd_req_ready_i,
  input  logic                                            rdata_valid_i,
  input  mif_rdata_t                                      rdata_i,
  input  logic       [Cfg.NumCores-1:0]                   ring_hold_i,
  output logic       [Cfg.NumCores-1:0]                   hist_busy_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned CoreSelWidth = (NumCores > 1) ? $clog2(NumCores) : 1;
  // A tag is held three cycles longer than the manager's read ID, so there
  // are more tags than history read IDs, and the IDs bound the read rate
  localparam int unsigned HistReadIds = Cfg.AxiReadIds - Cfg.AxiIndexReadIds;
  localparam int unsigned ReadTagsMax = 2 ** $bits(mif_tag_t);
  localparam int unsigned ReadTags = (HistReadIds + 4 < ReadTagsMax) ? HistReadIds + 4 : ReadTagsMax;
  localparam int unsigned ReadTagWidth = $clog2(ReadTags);
  // The answer pointers wrap, so the depth is a power of two of at least 2
  localparam int unsigned AnswerDepth = Cfg.HistAnswerDepth;
  localparam int unsigned AnswerPtrWidth = $clog2(AnswerDepth);
  localparam int unsigned AnswerCntWidth = $clog2(AnswerDepth + 1);
  localparam int unsigned RingIndexWidth = RingLog2Max;

  localparam logic [3:0] FullLine = 4'(SlotsPerLine);

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [ReadTagWidth-1:0] read_tag_t;
  typedef logic [CoreSelWidth-1:0] core_sel_t;

  // Answer from the open line, the close register or the queue RAM
  typedef struct packed {
    stream_id_t   stream;
    gen_t         gen;
    hist_slot_t   slot;
    seq_t         seq;
    hist_status_e status;
    logic [3:0]   filled;
    entry_t       entry;
    hist_line_t   line;
  } answer_t;

  // Response without its valid bit
  typedef struct packed {
    stream_id_t   stream;
    gen_t         gen;
    hist_slot_t   slot;
    seq_t         seq;
    hist_status_e status;
    logic         from_mem;
    logic [3:0]   filled;
    hist_line_t   line;
  } rsp_body_t;

  // Memory read in flight
  typedef struct packed {
    core_id_t   core;
    seq_t       seq;
    stream_id_t stream;
    gen_t       gen;
    hist_slot_t slot;
  } read_meta_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Lookup stage
  hist_req_t                       req_q;
  core_sel_t                       req_core;
  logic                            req_core_ok;
  seq_t                            cur_seq;
  logic       [        SeqWidth:0] req_distance;
  logic                            req_blocked;
  logic                            unwritten;
  logic                            stale;
  logic                            open_hit;
  logic                            close_hit;
  logic                            to_memory;
  logic                            lookup_done;
  answer_t                         answer_new;

  // Answer queue
  answer_t    [   AnswerDepth-1:0] answer_q;
  core_id_t   [   AnswerDepth-1:0] answer_core_q;
  logic       [   AnswerDepth-1:0] answer_ram_q;
  logic                            answer_new_ram;
  logic                            head_need_ram;
  logic       [AnswerPtrWidth-1:0] answer_head_q;
  logic       [AnswerPtrWidth-1:0] answer_tail_q;
  logic       [AnswerCntWidth-1:0] answer_count_q;
  logic                            answer_push;
  logic                            answer_pop;
  answer_t                         answer_head;
  logic                            ram_wait_q;

  // Memory reads
  logic       [      ReadTags-1:0] tag_busy_q;
  logic       [      ReadTags-1:0] tag_err_q;
  read_meta_t [      ReadTags-1:0] tag_meta_q;
  logic                            tag_free_any;
  read_tag_t                       tag_free;
  logic                            rd_valid_q;
  mif_req_t                        rd_req_q;
  logic                            rd_accept;
  read_tag_t                       beat_tag;
  logic                            beat_first;
  logic                            beat_last;
  logic                            last_valid_q;
  read_tag_t                       last_tag_q;
  logic                            last_err_q;
  axi_data_t                       last_data_q;
  read_meta_t                      last_meta_q;
  axi_data_t                       first_beat;
  core_sel_t                       last_core;
  logic       [        SeqWidth:0] last_distance;
  logic                            last_stale;
  hist_rsp_t                       mem_rsp;

  // Output
  logic                            rsp_valid_q;
  rsp_body_t                       rsp_q;

  // Only the ring registers of the built cores are read here
  logic                            unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.mode, cfg_i.pf_enable, cfg_i.table_base,
                        cfg_i.table_log2, cfg_i.pin_lookahead, cfg_i.lookahead,
                        cfg_i.pin_sample, cfg_i.sample_exp, cfg_i.kill_threshold,
                        cfg_i.used_hi_shift, cfg_i.used_lo_shift, cfg_i.late_hi_shift,
                        cfg_i.ring_base, cfg_i.ring_log2};

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Window current - ring_lines < seq <= current on all 48 bits, written as
  // current - seq < ring_lines so that a young ring needs no special case.
  // The top bit of the distance is set for a seq beyond the current one.
  function automatic logic [SeqWidth:0] seq_distance(seq_t current, seq_t seq);
    return {1'b0, current} - {1'b0, seq};
  endfunction

  function automatic logic past_window(seq_t distance, ring_log2_t log2);
    seq_t high;
    high = {SeqWidth{1'b1}} << log2;
    return (distance & high) != '0;
  endfunction

  function automatic phys_addr_t ring_addr(page_base_t base, ring_log2_t log2,
                                           logic [RingIndexWidth-1:0] seq);
    logic [RingIndexWidth-1:0] index;
    index = seq & ~({RingIndexWidth{1'b1}} << log2);
    return {base, 12'h000} + phys_addr_t'({index, 6'b0});
  endfunction

  // ==========================================================================
  // Request register
  // ==========================================================================

  // Lowest free read tag
  always_comb begin
    tag_free     = '0;
    tag_free_any = 1'b0;
    for (int i = ReadTags - 1; i >= 0; i--) begin
      if (!tag_busy_q[i]) begin
        tag_free     = read_tag_t'(i);
        tag_free_any = 1'b1;
      end
    end
  end

  // Room for any outcome is required, so ready never waits on the lookup
  assign lookup_done = req_q.valid
                    && (32'(answer_count_q) < AnswerDepth)
                    && (!rd_valid_q || rd_req_ready_i)
                    && tag_free_any;

  assign hist_req_ready_o = !req_q.valid || lookup_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else if (hist_req_ready_o) begin
      req_q <= hist_req_i;
    end
  end

  // ==========================================================================
  // Lookup
  // ==========================================================================

  assign req_core = core_sel_t'(req_q.core);
  assign req_core_ok = (32'(req_q.core) < NumCores);
  assign cur_seq = seq_i[req_core];

  assign req_distance = seq_distance(cur_seq, req_q.seq);

  // A missing core, a failed ring and a ring-register write held at the
  // register port answer every read stale. A line beyond the current one is
  // not written yet, which is not stale.
  assign req_blocked = !req_core_ok || failed_i[req_core] || ring_hold_i[req_core];
  assign unwritten = !req_blocked && req_distance[SeqWidth];
  assign stale = req_blocked || (!req_distance[SeqWidth] && (past_window(
      req_distance[SeqWidth-1:0], cfg_i.ring_log2[req_core]
  ) || (req_q.seq < first_valid_i[req_core])));

  assign open_hit = (req_q.seq == cur_seq);

  // Line between the open line and the queue RAM
  assign close_hit     = req_core_ok && closed_valid_i[req_core]
                      && (closed_seq_i[req_core] == req_q.seq);

  assign lookup_core_o = req_q.core;
  assign lookup_seq_o = req_q.seq;

  assign to_memory = !stale && !unwritten && !open_hit && !close_hit && !lookup_hit_i;

  always_comb begin
    answer_new        = '0;
    answer_new.stream = req_q.stream;
    answer_new.gen    = req_q.gen;
    answer_new.slot   = req_q.slot;
    answer_new.seq    = req_q.seq;
    answer_new.status = HistOk;
    answer_new.filled = FullLine;
    answer_new.entry  = lookup_entry_i;
    answer_new_ram    = 1'b0;
    if (stale) begin
      answer_new.status = HistStale;
      answer_new.filled = '0;
    end else if (unwritten) begin
      answer_new.status = HistUnwritten;
      answer_new.filled = '0;
    end else if (open_hit) begin
      answer_new.filled   = open_count_i[req_core];
      answer_new.line.tag = cur_seq[TagWidth-1:0];
      for (int unsigned k = 0; k < SlotsPerLine; k++) begin
        answer_new.line.slot[k] = (slot_t'(k) < open_count_i[req_core]) ?
                                  open_slot_i[req_core][k] : EmptySlot;
      end
    end else if (close_hit) begin
      answer_new.line.tag  = closed_seq_i[req_core][TagWidth-1:0];
      answer_new.line.slot = closed_slot_i[req_core];
    end else begin
      answer_new_ram = 1'b1;
    end
  end

  // ==========================================================================
  // Answer queue
  // ==========================================================================

  assign answer_push   = lookup_done && !to_memory;
  assign answer_head   = answer_q[answer_head_q];
  assign head_need_ram = answer_ram_q[answer_head_q];

  // Memory responses cannot wait, so local answers take the free cycles
  assign answer_pop    = (answer_count_q != '0) && !head_need_ram && !last_valid_q;

  assign read_valid_o  = (answer_count_q != '0) && head_need_ram && !ram_wait_q;
  assign read_entry_o  = answer_head.entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_head_q  <= '0;
      answer_tail_q  <= '0;
      answer_count_q <= '0;
      ram_wait_q     <= 1'b0;
    end else begin
      ram_wait_q <= read_valid_o && read_grant_i;
      if (answer_push) begin
        answer_tail_q <= answer_tail_q + 1'b1;
      end
      if (answer_pop) begin
        answer_head_q <= answer_head_q + 1'b1;
      end
      answer_count_q <= answer_count_q + AnswerCntWidth'(answer_push) - AnswerCntWidth'(answer_pop);
    end
  end

  // The head is never the push target, because a pushed entry only becomes
  // the head in a later cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_ram_q <= '0;
    end else begin
      if (answer_push) begin
        answer_ram_q[answer_tail_q] <= answer_new_ram;
      end
      if (ram_wait_q) begin
        answer_ram_q[answer_head_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (answer_push) begin
      answer_q[answer_tail_q].stream <= answer_new.stream;
      answer_q[answer_tail_q].gen    <= answer_new.gen;
      answer_q[answer_tail_q].slot   <= answer_new.slot;
      answer_q[answer_tail_q].seq    <= answer_new.seq;
      answer_q[answer_tail_q].status <= answer_new.status;
      answer_q[answer_tail_q].filled <= answer_new.filled;
      answer_q[answer_tail_q].entry  <= answer_new.entry;
      answer_q[answer_tail_q].line   <= answer_new.line;
    end
    if (ram_wait_q) begin
      answer_q[answer_head_q].line <= read_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (answer_push) begin
      answer_core_q[answer_tail_q] <= req_q.core;
    end
  end

  // Queue entries with a RAM read still to come stay allocated
  always_comb begin
    pinned_o = '0;
    for (int unsigned i = 0; i < AnswerDepth; i++) begin
      if ((AnswerCntWidth'(i) < answer_count_q) && answer_ram_q[answer_head_q + AnswerPtrWidth'(i)]) begin
        pinned_o[answer_q[answer_head_q+AnswerPtrWidth'(i)].entry] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Memory read requests
  // ==========================================================================

  assign rd_accept = rd_valid_q && rd_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else if (lookup_done && to_memory) begin
      rd_valid_q <= 1'b1;
    end else if (rd_accept) begin
      rd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_done && to_memory) begin
      rd_req_q.addr <= ring_addr(
          cfg_i.ring_base[req_core], cfg_i.ring_log2[req_core], req_q.seq[RingIndexWidth-1:0]
      );
      rd_req_q.len <= axi_len_t'(AxiBeatsPerLine - 1);
      rd_req_q.tag <= mif_tag_t'(tag_free);
      rd_req_q.core <= req_q.core;
    end
  end

  assign rd_req_valid_o = rd_valid_q;
  assign rd_req_o       = rd_req_q;

  // ==========================================================================
  // Read tags
  // ==========================================================================

  assign beat_tag       = read_tag_t'(rdata_i.tag);
  assign beat_first     = rdata_valid_i && !rdata_i.last;
  assign beat_last      = rdata_valid_i && rdata_i.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q <= '0;
      tag_err_q  <= '0;
    end else begin
      for (int unsigned t = 0; t < ReadTags; t++) begin
        if (lookup_done && to_memory && (tag_free == read_tag_t'(t))) begin
          tag_busy_q[t] <= 1'b1;
          tag_err_q[t]  <= 1'b0;
        end else begin
          if (last_valid_q && (last_tag_q == read_tag_t'(t))) begin
            tag_busy_q[t] <= 1'b0;
          end
          if (beat_first && rdata_i.err && (beat_tag == read_tag_t'(t))) begin
            tag_err_q[t] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_done && to_memory) begin
      tag_meta_q[tag_free].core   <= req_q.core;
      tag_meta_q[tag_free].seq    <= req_q.seq;
      tag_meta_q[tag_free].stream <= req_q.stream;
      tag_meta_q[tag_free].gen    <= req_q.gen;
      tag_meta_q[tag_free].slot   <= req_q.slot;
    end
  end

  // ==========================================================================
  // Returned beats
  // ==========================================================================

  // First beats wait in a small RAM until the last beat of their tag
  dpf_ram_1r1w #(
    .Depth(ReadTags),
    .Width(AxiDataWidth)
  ) u_first_beat (
    .clk_i  (clk_i),
    .re_i   (beat_last),
    .raddr_i(beat_tag),
    .rdata_o(first_beat),
    .we_i   (beat_first),
    .waddr_i(beat_tag),
    .wdata_i(rdata_i.data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= beat_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_last) begin
      last_tag_q  <= beat_tag;
      last_err_q  <= rdata_i.err || tag_err_q[beat_tag];
      last_data_q <= rdata_i.data;
      last_meta_q <= tag_meta_q[beat_tag];
    end
  end

  // Window repeated against the current seq, so a ring that wrapped during
  // the read never returns a torn line
  assign last_core = core_sel_t'(last_meta_q.core);
  assign last_distance = seq_distance(seq_i[last_core], last_meta_q.seq);
  assign last_stale = last_distance[SeqWidth] || past_window(
      last_distance[SeqWidth-1:0], cfg_i.ring_log2[last_core]
  ) || (last_meta_q.seq < first_valid_i[last_core]) || failed_i[last_core];

  always_comb begin
    mem_rsp          = '0;
    mem_rsp.valid    = last_valid_q;
    mem_rsp.stream   = last_meta_q.stream;
    mem_rsp.gen      = last_meta_q.gen;
    mem_rsp.slot     = last_meta_q.slot;
    mem_rsp.seq      = last_meta_q.seq;
    mem_rsp.from_mem = 1'b1;
    mem_rsp.filled   = FullLine;
    mem_rsp.line     = {last_data_q, first_beat};
    if (last_err_q) begin
      mem_rsp.status = HistError;
    end else if (last_stale) begin
      mem_rsp.status = HistStale;
    end else begin
      mem_rsp.status = HistOk;
    end
  end

  // ==========================================================================
  // Response register
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= mem_rsp.valid || answer_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_rsp.valid) begin
      rsp_q.stream   <= mem_rsp.stream;
      rsp_q.gen      <= mem_rsp.gen;
      rsp_q.slot     <= mem_rsp.slot;
      rsp_q.seq      <= mem_rsp.seq;
      rsp_q.status   <= mem_rsp.status;
      rsp_q.from_mem <= mem_rsp.from_mem;
      rsp_q.filled   <= mem_rsp.filled;
      rsp_q.line     <= mem_rsp.line;
    end else if (answer_pop) begin
      rsp_q.stream   <= answer_head.stream;
      rsp_q.gen      <= answer_head.gen;
      rsp_q.slot     <= answer_head.slot;
      rsp_q.seq      <= answer_head.seq;
      rsp_q.status   <= answer_head.status;
      rsp_q.from_mem <= 1'b0;
      rsp_q.filled   <= answer_head.filled;
      rsp_q.line     <= answer_head.line;
    end
  end

  always_comb begin
    hist_rsp_o          = '0;
    hist_rsp_o.valid    = rsp_valid_q;
    hist_rsp_o.stream   = rsp_q.stream;
    hist_rsp_o.gen      = rsp_q.gen;
    hist_rsp_o.slot     = rsp_q.slot;
    hist_rsp_o.seq      = rsp_q.seq;
    hist_rsp_o.status   = rsp_q.status;
    hist_rsp_o.from_mem = rsp_q.from_mem;
    hist_rsp_o.filled   = rsp_q.filled;
    hist_rsp_o.line     = rsp_q.line;
  end

  // ==========================================================================
  // Reads in progress per ring
  // ==========================================================================

  // From acceptance until the answer leaves, wherever the read waits
  always_comb begin
    core_id_t answer_core;
    hist_busy_o = '0;
    if (req_q.valid && req_core_ok) begin
      hist_busy_o[req_core] = 1'b1;
    end
    for (int unsigned i = 0; i < AnswerDepth; i++) begin
      answer_core = answer_core_q[answer_head_q+AnswerPtrWidth'(i)];
      if ((AnswerCntWidth'(i) < answer_count_q) && (32'(answer_core) < NumCores)) begin
        hist_busy_o[core_sel_t'(answer_core)] = 1'b1;
      end
    end
    for (int unsigned t = 0; t < ReadTags; t++) begin
      if (tag_busy_q[t]) begin
        hist_busy_o[core_sel_t'(tag_meta_q[t].core)] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  a_answer_room: assert property (@(posedge clk_i) disable iff (!rst_ni)
    answer_push |-> 32'(answer_count_q) < AnswerDepth)
    else $error("dpf_hwc_rd: answer queue overflow");
  a_rd_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(rd_req_o))
    else $error("dpf_hwc_rd: read request changed before acceptance");
  a_beat_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    rdata_valid_i |-> 32'(rdata_i.tag) < ReadTags && tag_busy_q[beat_tag])
    else $error("dpf_hwc_rd: read beat for an idle tag");
  a_ram_read_granted: assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_wait_q |-> answer_count_q != '0 && head_need_ram)
    else $error("dpf_hwc_rd: queue read data without a waiting answer");
  a_close_open: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(open_hit && close_hit))
    else $error("dpf_hwc_rd: line both open and closed");
  a_held_ring_local: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_done && to_memory |-> !ring_hold_i[req_core])
    else $error("dpf_hwc_rd: memory read of a ring whose registers are being written");
  a_unwritten_ahead: assert property (@(posedge clk_i) disable iff (!rst_ni)
    unwritten |-> req_q.seq > cur_seq && !stale)
    else $error("dpf_hwc_rd: not-yet-written answer for a written line");
  a_rd_single: assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_done && to_memory |-> !rd_valid_q || rd_req_ready_i)
    else $error("dpf_hwc_rd: read request overwritten");
  a_answer_depth: assert property (@(posedge clk_i)
    (AnswerDepth >= 2) && ((AnswerDepth & (AnswerDepth - 1)) == 0))
    else $error("dpf_hwc_rd: answer depth must be a power of two of at least 2");
`endif

  // verilog_format: on
endmodule
