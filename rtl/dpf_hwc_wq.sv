// ============================================================================
// dpf_hwc_wq.sv : History write queue and burst former
// ============================================================================

module dpf_hwc_wq
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg        = DefaultCfg,
  localparam int unsigned QueueLines = Cfg.WriteQueueLines,
  localparam int unsigned EntryWidth = $clog2(QueueLines)
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  csr_cfg_t                      cfg_i,
  output logic                          write_ready_o,
  output logic                          mark_room_o,
  input  logic                          write_valid_i,
  input  core_id_t                      write_core_i,
  input  seq_t                          write_seq_i,
  input  hist_line_t                    write_line_i,
  output logic       [Cfg.NumCores-1:0] core_queued_o,
  input  core_id_t                      lookup_core_i,
  input  seq_t                          lookup_seq_i,
  output logic                          lookup_hit_o,
  output logic       [  EntryWidth-1:0] lookup_entry_o,
  input  logic                          read_valid_i,
  input  logic       [  EntryWidth-1:0] read_entry_i,
  output logic                          read_grant_o,
  output line_data_t                    read_data_o,
  input  logic       [  QueueLines-1:0] pinned_i,
  output logic                          wr_req_valid_o,
  output mif_req_t                      wr_req_o,
  input  logic                          wr_req_ready_i,
  output logic                          wdata_valid_o,
  output mif_wdata_t                    wdata_o,
  input  logic                          wdata_ready_i,
  input  logic                          wrsp_valid_i,
  input  mif_wrsp_t                     wrsp_i,
  output logic                          wr_err_valid_o,
  output core_id_t                      wr_err_core_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned CoreSelWidth = (NumCores > 1) ? $clog2(NumCores) : 1;
  localparam int unsigned BurstSlots = 14;
  localparam int unsigned BurstWidth = $clog2(BurstSlots);
  localparam int unsigned GroupLines = 4;
  localparam int unsigned OrderDepth = QueueLines;
  localparam int unsigned BehindDepth = OrderDepth - 1;
  localparam int unsigned BehindCntWidth = $clog2(BehindDepth + 1);
  localparam int unsigned FormedDepth = 2;
  localparam int unsigned BurstReserve = 2;
  localparam int unsigned EndsFirstFree = 5;
  localparam int unsigned FormedCntW = $clog2(FormedDepth + 1);
  localparam int unsigned LeadWidth = BurstWidth + 1;
  localparam int unsigned OrderCntWidth = $clog2(OrderDepth + 1);
  localparam int unsigned QueuedCntWidth = $clog2(QueueLines + 1);
  localparam int unsigned MarkRoomLines = QueueLines / 2;
  localparam int unsigned RingIndexWidth = RingLog2Max;
  localparam int unsigned AgeTickCycles = QueueAgeCycles / 3;
  localparam int unsigned AgeTickWidth = $clog2(AgeTickCycles);
  localparam int unsigned AgeWidth = 2;

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [BurstWidth-1:0] burst_t;
  typedef logic [CoreSelWidth-1:0] core_sel_t;
  typedef logic [1:0] group_pos_t;
  typedef logic [AgeWidth-1:0] age_t;
  typedef logic signed [LeadWidth-1:0] lead_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Entry state
  logic       [    QueueLines-1:0]                     busy_q;
  logic       [    QueueLines-1:0]                     visible_q;
  logic       [    QueueLines-1:0]                     waiting_q;
  core_id_t   [    QueueLines-1:0]                     entry_core_q;
  seq_t       [    QueueLines-1:0]                     entry_seq_q;
  logic       [    QueueLines-1:0]                     free_entries;
  logic       [    QueueLines-1:0]                     write_mask;
  entry_t                                              write_entry;
  logic                                                write_entry_valid;
  logic       [    QueueLines-1:0]                     next_free;
  entry_t                                              next_entry;
  logic                                                next_any;
  logic       [    QueueLines-1:0]                     release_mask;
  logic       [    QueueLines-1:0]                     join_mask;
  logic       [    QueueLines-1:0]                     lookup_match;
  logic       [      NumCores-1:0][QueuedCntWidth-1:0] queued_q;
  logic       [QueuedCntWidth-1:0]                     queued_total_q;
  logic       [QueuedCntWidth-1:0]                     queued_total;
  logic                                                mark_room_q;

  // Burst table
  logic       [    BurstSlots-1:0]                     burst_busy_q;
  core_id_t   [    BurstSlots-1:0]                     burst_core_q;
  logic       [    BurstSlots-1:0][               2:0] burst_lines_q;
  entry_t     [    BurstSlots-1:0][    GroupLines-1:0] burst_entry_q;
  logic                                                burst_free_any;
  logic       [      BurstWidth:0]                     burst_free_count;
  logic                                                group_end;
  logic       [QueuedCntWidth-1:0]                     ends_waiting_q;
  logic                                                form_allow;
  burst_t                                              burst_free;
  burst_t                                              release_burst;

  // Arrival order
  logic       [      NumCores-1:0]                     tail_waiting_q;
  entry_t     [      NumCores-1:0]                     tail_entry_q;
  logic       [      NumCores-1:0]                     tail_formed;
  core_sel_t                                           write_sel;
  logic                                                write_joins;
  logic                                                write_push;
  logic                                                order_push;
  logic                                                requeue;
  entry_t                                              order_entry;
  logic                                                order_ready;
  logic                                                order_valid;
  logic                                                order_pop;
  entry_t                                              order_head;
  logic       [ OrderCntWidth-1:0]                     order_count;
  logic                                                head_valid_q;
  entry_t                                              head_entry_q;
  core_id_t                                            head_core_q;
  seq_t                                                head_seq_q;
  logic                                                head_load;
  logic                                                behind_push;
  logic                                                behind_ready;
  logic                                                behind_valid;
  logic                                                behind_pop;
  entry_t                                              behind_head;
  logic       [BehindCntWidth-1:0]                     behind_count;

  // Burst former
  logic                                                form;
  logic       [    QueueLines-1:0]                     group_match;
  logic       [    GroupLines-1:0]                     pos_present;
  entry_t     [    GroupLines-1:0]                     pos_entry;
  logic       [    QueueLines-1:0][    GroupLines-1:0] pos_mask;
  logic       [               2:0]                     form_lines;
  group_pos_t                                          start_pos;
  entry_t     [    GroupLines-1:0]                     form_entry;
  mif_req_t                                            form_req;
  logic                                                formed_ready;
  logic                                                formed_valid;
  mif_req_t                                            formed_head;
  logic       [    FormedCntW-1:0]                     formed_count;
  lead_t                                               first_lead_q;
  logic                                                offer_held_q;
  logic                                                wr_accept;

  // Line ages
  logic       [  AgeTickWidth-1:0]                     age_tick_q;
  logic                                                age_tick;
  age_t       [    QueueLines-1:0]                     age_q;
  logic                                                head_aged;

  // W streamer
  logic                                                pf_read;
  entry_t                                              pf_entry;
  logic                                                first_ready;
  logic                                                owed_ahead;

  // RAM port
  logic                                                ram_re;
  entry_t                                              ram_raddr;
  line_data_t                                          ram_rdata;

  // Only the ring registers of the built cores are read here
  logic                                                unused_cfg;
  assign unused_cfg = ^{cfg_i.enable, cfg_i.mode, cfg_i.pf_enable, cfg_i.table_base,
                        cfg_i.table_log2, cfg_i.pin_lookahead, cfg_i.lookahead,
                        cfg_i.pin_sample, cfg_i.sample_exp, cfg_i.kill_threshold,
                        cfg_i.used_hi_shift, cfg_i.used_lo_shift, cfg_i.late_hi_shift,
                        cfg_i.ring_base, cfg_i.ring_log2};

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic phys_addr_t ring_addr(page_base_t base, ring_log2_t log2,
                                           logic [RingIndexWidth-1:0] seq);
    logic [RingIndexWidth-1:0] index;
    index = seq & ~({RingIndexWidth{1'b1}} << log2);
    return {base, 12'h000} + phys_addr_t'({index, 6'b0});
  endfunction

  // ==========================================================================
  // Entry allocation
  // ==========================================================================

  // An entry read by a pending history answer is held until that read is done
  assign free_entries = ~busy_q & ~pinned_i;

  // The entry for the next line is chosen a cycle ahead, so the search over
  // the queue does not drive the entry write enables. A free entry stays
  // free until it is written, because only a queued line can be pinned.
  always_comb begin
    next_free = free_entries;
    if (write_entry_valid) begin
      next_free[write_entry] = 1'b0;
    end
    next_entry = '0;
    next_any   = 1'b0;
    for (int i = QueueLines - 1; i >= 0; i--) begin
      if (next_free[i]) begin
        next_entry = entry_t'(i);
        next_any   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_entry       <= '0;
      write_entry_valid <= 1'b0;
    end else if (write_valid_i || !write_entry_valid) begin
      write_entry       <= next_entry;
      write_entry_valid <= next_any;
    end
  end

  assign write_ready_o = write_entry_valid;

  always_comb begin
    write_mask              = '0;
    write_mask[write_entry] = write_valid_i;
  end

  // ==========================================================================
  // B responses
  // ==========================================================================

  assign release_burst = burst_t'(wrsp_i.tag);

  always_comb begin
    release_mask = '0;
    if (wrsp_valid_i) begin
      for (int unsigned j = 0; j < GroupLines; j++) begin
        if (3'(j) < burst_lines_q[release_burst]) begin
          release_mask[burst_entry_q[release_burst][j]] = 1'b1;
        end
      end
    end
  end

  assign wr_err_valid_o = wrsp_valid_i && wrsp_i.err;
  assign wr_err_core_o  = burst_core_q[release_burst];

  // ==========================================================================
  // Entry state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= '0;
      visible_q <= '0;
      waiting_q <= '0;
    end else begin
      busy_q    <= (busy_q & ~release_mask) | write_mask;
      visible_q <= (visible_q & ~release_mask) | write_mask;
      waiting_q <= (waiting_q & ~join_mask) | write_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid_i) begin
      entry_core_q[write_entry] <= write_core_i;
      entry_seq_q[write_entry]  <= write_seq_i;
    end
  end

  // Queued lines per core, for drain
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        queued_q[c] <= queued_q[c]
          + QueuedCntWidth'(write_valid_i && (write_core_i == core_id_t'(c)))
          - ((wrsp_valid_i && (burst_core_q[release_burst] == core_id_t'(c))) ?
             QueuedCntWidth'(burst_lines_q[release_burst]) : '0);
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      core_queued_o[c] = (queued_q[c] != '0);
    end
  end

  // Marks are written only while fewer than half the lines are queued
  assign queued_total = queued_total_q + QueuedCntWidth'(write_valid_i)
                      - (wrsp_valid_i ? QueuedCntWidth'(burst_lines_q[release_burst]) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_total_q <= '0;
      mark_room_q    <= 1'b0;
    end else begin
      queued_total_q <= queued_total;
      mark_room_q    <= (32'(queued_total) < MarkRoomLines);
    end
  end

  assign mark_room_o = mark_room_q;

  // ==========================================================================
  // Queue lookup
  // ==========================================================================

  // An entry released by this cycle's B response already misses, so the read
  // goes to memory, where the line now is.
  always_comb begin
    for (int unsigned e = 0; e < QueueLines; e++) begin
      lookup_match[e] = visible_q[e] && !release_mask[e]
                     && (entry_core_q[e] == lookup_core_i)
                     && (entry_seq_q[e] == lookup_seq_i);
    end
  end

  always_comb begin
    lookup_entry_o = '0;
    for (int unsigned e = 0; e < QueueLines; e++) begin
      if (lookup_match[e]) begin
        lookup_entry_o = lookup_entry_o | entry_t'(e);
      end
    end
  end

  assign lookup_hit_o = (lookup_match != '0);

  // ==========================================================================
  // Arrival order
  // ==========================================================================

  // The order holds one reference per group with waiting lines, that of its
  // first waiting line. A line whose group already waits joins it without a
  // reference, so the order never holds more references than waiting lines
  // and never refuses a line that has a free entry.
  //
  // Lines of a core close in sequence order, so a line joins when it does not
  // start its group and the last line of its core still waits. A burst that
  // takes that line in the same cycle leaves the new line first in its group.
  assign write_sel    = core_sel_t'(write_core_i);

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      tail_formed[c] = 1'b0;
      for (int unsigned j = 0; j < GroupLines; j++) begin
        if (form && (3'(j) < form_lines) && (form_entry[j] == tail_entry_q[c])) begin
          tail_formed[c] = 1'b1;
        end
      end
    end
  end

  assign write_joins = (write_seq_i[1:0] != '0) && tail_waiting_q[write_sel]
                    && !tail_formed[write_sel];
  assign write_push = write_valid_i && !write_joins;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_waiting_q <= '0;
      tail_entry_q   <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        if (write_valid_i && (write_sel == core_sel_t'(c))) begin
          tail_waiting_q[c] <= 1'b1;
          tail_entry_q[c]   <= write_entry;
        end else if (tail_formed[c]) begin
          tail_waiting_q[c] <= 1'b0;
        end
      end
    end
  end

  assign order_push  = write_push || requeue;
  assign order_entry = write_push ? write_entry : order_head;

  // The head reference is held in a register of its own, with copies of its
  // line's core and sequence number, so that the group search starts from
  // flops and not behind two reads across the queue. The other references
  // wait in the FIFO behind it. A reference pushed while that FIFO is empty
  // and the head is free or leaving goes straight to the head, so the order
  // behaves as one FIFO of OrderDepth references.
  assign order_valid = head_valid_q;
  assign order_head  = head_entry_q;
  assign order_ready = behind_ready;
  assign order_count = OrderCntWidth'(head_valid_q) + OrderCntWidth'(behind_count);

  assign head_load   = !head_valid_q || order_pop;
  assign behind_pop  = head_load && behind_valid;
  assign behind_push = order_push && (behind_valid || !head_load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_entry_q <= '0;
    end else if (head_load) begin
      head_valid_q <= behind_valid || order_push;
      head_entry_q <= behind_valid ? behind_head : order_entry;
    end
  end

  // A new line's core and sequence number come from the write port, because
  // its entry is written at the same edge. A head sent back to an otherwise
  // empty order keeps its copies.
  always_ff @(posedge clk_i) begin
    if (head_load) begin
      if (behind_valid) begin
        head_core_q <= entry_core_q[behind_head];
        head_seq_q  <= entry_seq_q[behind_head];
      end else if (write_push) begin
        head_core_q <= write_core_i;
        head_seq_q  <= write_seq_i;
      end
    end
  end

  dpf_fifo #(
    .T    (entry_t),
    .Depth(BehindDepth)
  ) u_order (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (behind_push),
    .in_ready_o (behind_ready),
    .in_data_i  (order_entry),
    .out_valid_o(behind_valid),
    .out_ready_i(behind_pop),
    .out_data_o (behind_head),
    .count_o    (behind_count)
  );

  // ==========================================================================
  // Line ages
  // ==========================================================================

  // Coarse ages in ticks of QueueAgeCycles / 3. A waiting line reaches the
  // top age within QueueAgeCycles of its write and is then no longer held
  // back for later lines of its group, so a group that never completes (a
  // drained core, or one that stopped recording) waits a bounded time.
  assign age_tick = (32'(age_tick_q) == AgeTickCycles - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_tick_q <= '0;
    end else begin
      age_tick_q <= age_tick ? '0 : age_tick_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      for (int unsigned e = 0; e < QueueLines; e++) begin
        if (write_mask[e]) begin
          age_q[e] <= '0;
        end else if (age_tick && waiting_q[e] && (age_q[e] != '1)) begin
          age_q[e] <= age_q[e] + 1'b1;
        end
      end
    end
  end

  assign head_aged = (age_q[order_head] == '1);

  // ==========================================================================
  // Burst former
  // ==========================================================================

  always_comb begin
    burst_free       = '0;
    burst_free_any   = 1'b0;
    burst_free_count = '0;
    for (int i = BurstSlots - 1; i >= 0; i--) begin
      if (!burst_busy_q[i]) begin
        burst_free       = burst_t'(i);
        burst_free_any   = 1'b1;
        burst_free_count = burst_free_count + 1'b1;
      end
    end
  end

  // Waiting lines of the head's aligned group
  always_comb begin
    for (int unsigned e = 0; e < QueueLines; e++) begin
      group_match[e] = waiting_q[e] && (entry_core_q[e] == head_core_q)
                    && (entry_seq_q[e][SeqWidth-1:2] == head_seq_q[SeqWidth-1:2]);
      for (int unsigned k = 0; k < GroupLines; k++) begin
        pos_mask[e][k] = group_match[e] && (entry_seq_q[e][1:0] == group_pos_t'(k));
      end
    end
  end

  always_comb begin
    pos_present = '0;
    pos_entry   = '0;
    for (int unsigned e = 0; e < QueueLines; e++) begin
      for (int unsigned k = 0; k < GroupLines; k++) begin
        if (pos_mask[e][k]) begin
          pos_present[k] = 1'b1;
          pos_entry[k]   = pos_entry[k] | entry_t'(e);
        end
      end
    end
  end

  // Contiguous run from the first waiting line of the head's group. Lines of
  // a group close in order, so its waiting lines always form one run.
  always_comb begin
    logic found;
    start_pos = '0;
    found     = 1'b0;
    for (int unsigned k = 0; k < GroupLines; k++) begin
      if (!found && pos_present[k]) begin
        start_pos = group_pos_t'(k);
        found     = 1'b1;
      end
    end
  end

  always_comb begin
    logic       run;
    group_pos_t pos;
    form_lines = '0;
    form_entry = '0;
    run        = 1'b1;
    for (int unsigned j = 0; j < GroupLines; j++) begin
      pos = start_pos + group_pos_t'(j);
      if (run && (32'(start_pos) + j < GroupLines) && pos_present[pos]) begin
        form_entry[j] = pos_entry[pos];
        form_lines    = form_lines + 1'b1;
      end else begin
        run = 1'b0;
      end
    end
  end

  always_comb begin
    join_mask = '0;
    for (int unsigned j = 0; j < GroupLines; j++) begin
      if (form && (3'(j) < form_lines)) begin
        join_mask[form_entry[j]] = 1'b1;
      end
    end
  end

  // While write IDs run short, a burst that does not reach the end of its
  // group waits, so the lines that arrive meanwhile join it. Its head line
  // goes back to the tail of the arrival order, so a later group that is
  // complete can go first.
  assign group_end = (32'(start_pos) + 32'(form_lines) == GroupLines);
  assign form_allow = group_end || head_aged
                   || ((32'(burst_free_count) > BurstReserve)
                       && ((ends_waiting_q == '0) || !order_ready
                           || (32'(burst_free_count) > EndsFirstFree)));
  assign form = order_valid && formed_ready && burst_free_any && form_allow;
  assign requeue = order_valid && !form && !form_allow && !write_push && order_ready;
  assign order_pop = order_valid && (form || requeue);
  assign wr_accept = wr_req_valid_o && wr_req_ready_i;

  // Waiting lines that end their group. While one is queued and few write
  // IDs are free, partial bursts are held back, so the free IDs go to
  // complete groups first. A full arrival order cannot take the head back,
  // so the head then forms as it is.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ends_waiting_q <= '0;
    end else begin
      ends_waiting_q <= ends_waiting_q
        + QueuedCntWidth'(write_valid_i && (write_seq_i[1:0] == group_pos_t'(GroupLines - 1)))
        - QueuedCntWidth'(form && group_end);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_busy_q <= '0;
    end else begin
      for (int unsigned b = 0; b < BurstSlots; b++) begin
        if (form && (burst_free == burst_t'(b))) begin
          burst_busy_q[b] <= 1'b1;
        end else if (wrsp_valid_i && (release_burst == burst_t'(b))) begin
          burst_busy_q[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (form) begin
      burst_core_q[burst_free]  <= head_core_q;
      burst_lines_q[burst_free] <= form_lines;
      burst_entry_q[burst_free] <= form_entry;
    end
  end

  // Formed requests wait in a short FIFO, so the next burst is formed and its
  // first line fetched while the previous request waits for acceptance
  always_comb begin
    form_req.addr = ring_addr(
      cfg_i.ring_base[head_core_q],
      cfg_i.ring_log2[head_core_q],
      {
        head_seq_q[RingIndexWidth-1:2], start_pos
      }
    );
    form_req.len = axi_len_t'({form_lines, 1'b0}) - 1'b1;
    form_req.tag = mif_tag_t'(burst_free);
    form_req.core = head_core_q;
  end

  dpf_fifo #(
    .T    (mif_req_t),
    .Depth(FormedDepth)
  ) u_formed (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (form),
    .in_ready_o (formed_ready),
    .in_data_i  (form_req),
    .out_valid_o(formed_valid),
    .out_ready_i(wr_accept),
    .out_data_o (formed_head),
    .count_o    (formed_count)
  );

  // First lines buffered less requests accepted. Lines are read in request
  // order, so a positive count means the head's first line is buffered, and a
  // negative one counts requests accepted ahead of their first line.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_lead_q <= '0;
    end else begin
      first_lead_q <= first_lead_q + lead_t'(first_ready) - lead_t'(wr_accept);
    end
  end

  // A request is offered once its first line sits in the line buffer, or
  // while a whole line of earlier bursts is still owed, so the next burst
  // waits at AW while the previous one streams. Either way every W beat is
  // ready when the manager asks for it. An offer stays up until it is taken,
  // because waiting longer only gives its first line more time.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_held_q <= 1'b0;
    end else begin
      offer_held_q <= wr_req_valid_o && !wr_req_ready_i;
    end
  end

  assign wr_req_valid_o = formed_valid && ((first_lead_q > 0) || owed_ahead || offer_held_q);
  assign wr_req_o       = formed_head;

  // ==========================================================================
  // Line prefetch and W beats
  // ==========================================================================

  dpf_hwc_wstream #(
    .Cfg       (Cfg),
    .BurstSlots(BurstSlots),
    .GroupLines(GroupLines)
  ) u_wstream (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .form_i       (form),
    .form_burst_i (burst_free),
    .burst_lines_i(burst_lines_q),
    .burst_entry_i(burst_entry_q),
    .wr_accept_i  (wr_accept),
    .accept_len_i (formed_head.len),
    .ram_read_o   (pf_read),
    .ram_entry_o  (pf_entry),
    .ram_rdata_i  (ram_rdata),
    .first_ready_o(first_ready),
    .owed_ahead_o (owed_ahead),
    .wdata_valid_o(wdata_valid_o),
    .wdata_o      (wdata_o),
    .wdata_ready_i(wdata_ready_i)
  );

  // ==========================================================================
  // Queue RAM
  // ==========================================================================

  // W prefetch has the read port first and needs it at most every other
  // cycle once running, so a history read waits at most two cycles.
  assign read_grant_o = !pf_read;
  assign ram_re       = pf_read || read_valid_i;
  assign ram_raddr    = pf_read ? pf_entry : read_entry_i;
  assign read_data_o  = ram_rdata;

  dpf_ram_1r1w #(
    .Depth(QueueLines),
    .Width(LineWidth)
  ) u_ram (
    .clk_i  (clk_i),
    .re_i   (ram_re),
    .raddr_i(ram_raddr),
    .rdata_o(ram_rdata),
    .we_i   (write_valid_i),
    .waddr_i(write_entry),
    .wdata_i(write_line_i)
  );

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  logic [QueueLines-1:0] group_last;

  always_comb begin
    for (int unsigned e = 0; e < QueueLines; e++) begin
      group_last[e] = (entry_seq_q[e][1:0] == group_pos_t'(GroupLines - 1));
    end
  end

  a_order_per_group :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(order_count) <= 32'($countones(waiting_q)))
  else $error("dpf_hwc_wq: more references than waiting lines");
  a_head_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    head_valid_q |-> (head_core_q == entry_core_q[head_entry_q])
      && (head_seq_q == entry_seq_q[head_entry_q]))
  else $error("dpf_hwc_wq: head copy differs from its entry");
  a_head_filled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) behind_valid |-> head_valid_q)
  else $error("dpf_hwc_wq: references wait behind an empty head");
  a_waiting_listed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (waiting_q != '0) |-> order_valid)
  else $error("dpf_hwc_wq: waiting lines with an empty arrival order");
  a_head_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    order_valid |-> waiting_q[order_head] && pos_present[head_seq_q[1:0]]
      && (head_seq_q[1:0] == start_pos))
  else $error("dpf_hwc_wq: head is not the first waiting line of its group");
  a_tail_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_valid_i && tail_waiting_q[write_sel] |->
      waiting_q[tail_entry_q[write_sel]] && (entry_core_q[tail_entry_q[write_sel]] == write_core_i)
      && (entry_seq_q[tail_entry_q[write_sel]] + 1'b1 == write_seq_i))
  else $error("dpf_hwc_wq: line does not follow the last line of its core");
  a_takes_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (free_entries & ~write_mask) != '0 |=> write_ready_o)
  else $error("dpf_hwc_wq: line refused while an entry is free");
  a_first_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_lead_q <= lead_t'(formed_count))
  else $error("dpf_hwc_wq: first line counted without a formed request");
  a_first_lead_floor :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    first_lead_q >= -lead_t'(BurstSlots))
  else $error("dpf_hwc_wq: more requests accepted ahead of their first line than bursts");
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(wr_req_o))
  else $error("dpf_hwc_wq: write request changed before acceptance");
  a_write_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_valid_i |-> write_ready_o)
  else $error("dpf_hwc_wq: write without a free entry");
  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_push |-> order_ready)
  else $error("dpf_hwc_wq: arrival order overflow");
  a_write_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_valid_i |-> !busy_q[write_entry] && !visible_q[write_entry] && !pinned_i[write_entry])
  else $error("dpf_hwc_wq: write to an entry in use");
  a_next_entry_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    write_entry_valid |-> free_entries[write_entry])
  else $error("dpf_hwc_wq: entry chosen ahead is no longer free");
  a_release_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wrsp_valid_i |-> 32'(wrsp_i.tag) < BurstSlots && burst_busy_q[release_burst])
  else $error("dpf_hwc_wq: B response for an idle burst slot");
  a_release_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (release_mask & (waiting_q | ~visible_q)) == '0)
  else $error("dpf_hwc_wq: release of a line not in a burst");
  a_lookup_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lookup_match))
  else $error("dpf_hwc_wq: line queued twice");
  a_read_no_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ram_re && write_valid_i |-> ram_raddr != write_entry)
  else $error("dpf_hwc_wq: queue RAM read and write of one entry");
  a_aged_forms :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    order_valid && waiting_q[order_head] && head_aged |-> !requeue)
  else $error("dpf_hwc_wq: aged line sent back behind later lines");
  a_ends_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(ends_waiting_q) == 32'($countones(waiting_q & group_last)))
  else $error("dpf_hwc_wq: count of waiting group ends wrong");
  a_queued_total :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(queued_total_q) == 32'($countones(busy_q)))
  else $error("dpf_hwc_wq: queued line count out of step");
`endif

  // verilog_format: on
endmodule
