// ============================================================================
// dpf_pbuf.sv : Per-core prefetch buffer
// ============================================================================

module dpf_pbuf
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t    Cfg          = DefaultCfg,
  parameter int unsigned CoreId       = 0,
  parameter type         lookup_req_t = dpf_pkg::lookup_req_t,
  parameter type         lookup_rsp_t = dpf_pkg::lookup_rsp_t,
  parameter type         snoop_req_t  = dpf_pkg::snoop_req_t
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,
  input  logic                                   port_ready_i,
  input  lookup_req_t                            lookup_i,
  output lookup_rsp_t                            lookup_rsp_o,
  output pbuf_lookup_t                           lookup_o,
  input  snoop_req_t                             snoop_i,
  output logic                                   snoop_ack_o,
  input  pbuf_alloc_t     [     NumLlcPorts-1:0] alloc_i,
  output pbuf_idx_t       [     NumLlcPorts-1:0] alloc_line_o,
  input  pbuf_fill_t      [     NumLlcPorts-1:0] fill_i,
  input  line_addr_t      [      PbufProbes-1:0] probe_addr_i,
  output logic            [      PbufProbes-1:0] probe_hit_o,
  output pbuf_idx_t       [     NumLlcPorts-1:0] free_o,
  output pf_event_t       [  PbufEventLanes-1:0] event_o,
  input  stream_realloc_t [StreamAllocLanes-1:0] realloc_i,
  input  logic            [  Cfg.NumStreams-1:0] kill_i,
  input  maint_t                                 maint_i,
  output pbuf_cnt_t                              cnt_o
);

  // ==========================================================================
  // Sizes and types
  // ==========================================================================

  localparam int unsigned Lines = Cfg.PbufLines;
  localparam int unsigned BankLines = Lines / 2;
  localparam int unsigned BankIdxWidth = (BankLines > 1) ? $clog2(BankLines) : 1;
  localparam int unsigned OwnStreams = streams_per_core(Cfg);
  localparam int unsigned OwnBase = CoreId * OwnStreams;

  localparam int unsigned LaneLookup = 0;
  localparam int unsigned LaneSnoop = 1;
  localparam int unsigned LaneEvict = 2;
  localparam int unsigned LanePoison = 4;

  typedef enum logic [1:0] {
    LineInvalid     = 2'd0,
    LinePending     = 2'd1,
    LinePendingDrop = 2'd2,
    LineValid       = 2'd3
  } line_state_e;

  typedef struct packed {
    line_addr_t    addr;
    inflight_idx_t inflight;
    stream_id_t    stream;
    gen_t          gen;
  } line_tag_t;

  typedef logic [BankIdxWidth-1:0] bank_idx_t;

  // ==========================================================================
  // Line state
  // ==========================================================================

  line_state_e [Lines-1:0] state_q;
  line_state_e [Lines-1:0] state_d;
  line_tag_t   [Lines-1:0] tag_q;
  logic        [Lines-1:0] linked_q;
  logic        [Lines-1:0] linked_d;
  logic        [Lines-1:0] linked_now;

  logic        [Lines-1:0] is_invalid;
  logic        [Lines-1:0] is_pending;
  logic        [Lines-1:0] is_drop;
  logic        [Lines-1:0] is_valid;

  always_comb begin
    for (int unsigned i = 0; i < Lines; i++) begin
      is_invalid[i] = (state_q[i] == LineInvalid);
      is_pending[i] = (state_q[i] == LinePending);
      is_drop[i]    = (state_q[i] == LinePendingDrop);
      is_valid[i]   = (state_q[i] == LineValid);
    end
  end

  // ==========================================================================
  // Cycle 0: lookup and snoop handshakes
  // ==========================================================================

  logic       lookup_fire;
  logic       snoop_fire;

  logic       lookup_valid_q;
  line_addr_t lookup_addr_q;
  asid_t      lookup_asid_q;
  vmid_t      lookup_vmid_q;
  logic       snoop_valid_q;

  assign lookup_fire = lookup_i.valid && port_ready_i;
  assign snoop_fire  = snoop_i.valid && port_ready_i && snoop_i.core_mask[CoreId];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      snoop_valid_q  <= 1'b0;
    end else begin
      lookup_valid_q <= lookup_fire;
      snoop_valid_q  <= snoop_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_fire) begin
      lookup_addr_q <= lookup_i.addr;
      lookup_asid_q <= lookup_i.asid;
      lookup_vmid_q <= lookup_i.vmid;
    end
  end

  // ==========================================================================
  // Cycle 1: tag match
  // ==========================================================================

  logic [Lines-1:0] lookup_eq_q;
  logic [Lines-1:0] snoop_eq_q;
  logic [Lines-1:0] lookup_match;
  logic [Lines-1:0] snoop_match;
  logic [Lines-1:0] hit_line;
  logic [Lines-1:0] late_line;
  logic [Lines-1:0] snooped_line;
  logic             lookup_hit;
  logic             lookup_hit_q;
  logic             lookup_pending;
  logic             lookup_late;

  always_comb begin
    for (int unsigned i = 0; i < Lines; i++) begin
      lookup_match[i] = lookup_eq_q[i] && !is_invalid[i];
      snoop_match[i]  = snoop_eq_q[i] && !is_invalid[i];
    end
  end

  // The snoop is ordered ahead of the lookup it meets in this cycle
  assign hit_line       = lookup_match & is_valid & ~snoop_match;
  assign late_line      = lookup_match & is_pending & ~snoop_match;
  assign snooped_line   = snoop_match & (is_valid | is_pending);
  assign lookup_hit     = |hit_line;
  assign lookup_late    = |late_line;
  assign lookup_pending = |(lookup_match & (is_pending | is_drop));

  always_comb begin
    lookup_o         = '0;
    lookup_o.valid   = lookup_valid_q;
    lookup_o.addr    = lookup_addr_q;
    lookup_o.asid    = lookup_asid_q;
    lookup_o.vmid    = lookup_vmid_q;
    lookup_o.hit     = lookup_hit_q;
    lookup_o.pending = lookup_pending;
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      lookup_o.bank_free[b] = |is_invalid[b*BankLines+:BankLines];
    end
  end

  // ==========================================================================
  // Cycle 1: fills
  // ==========================================================================

  // A fill lands only on the line that holds its own in-flight index
  logic [Lines-1:0] fill_match;
  logic [Lines-1:0] fill_poison;
  logic [Lines-1:0] fill_write;
  logic [Lines-1:0] poison_line;

  always_comb begin
    for (int unsigned i = 0; i < Lines; i++) begin
      fill_match[i]  = fill_i[i / BankLines].valid &&
                       (32'(fill_i[i / BankLines].line) == i) &&
                       (is_pending[i] || is_drop[i]) &&
                       (tag_q[i].inflight == fill_i[i / BankLines].inflight);
      fill_poison[i] = fill_i[i/BankLines].poison;
    end
  end

  assign fill_write  = fill_match & is_pending & ~fill_poison & ~snoop_match & ~lookup_match &
                       {Lines{!maint_i.inv_all}};
  assign poison_line = fill_match & is_pending & fill_poison & ~snoop_match & ~lookup_match;

  // ==========================================================================
  // Cycle 1: allocation
  // ==========================================================================

  logic      [NumLlcPorts-1:0][BankLines-1:0] bank_victim;
  logic      [NumLlcPorts-1:0]                bank_found;
  logic      [      Lines-1:0]                alloc_line;
  logic      [      Lines-1:0]                evict_line;
  bank_idx_t [NumLlcPorts-1:0]                victim_idx;

  for (genvar b = 0; b < NumLlcPorts; b++) begin : g_bank_age
    localparam int unsigned Base = b * BankLines;

    dpf_pbuf_age #(
      .Lines(BankLines)
    ) u_age (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .invalid_i (is_invalid[Base+:BankLines]),
      .valid_i   (is_valid[Base+:BankLines]),
      .matched_i (lookup_match[Base+:BankLines] | snoop_match[Base+:BankLines]),
      .unlinked_i(~linked_now[Base+:BankLines]),
      .alloc_i   (alloc_i[b].valid),
      .victim_o  (bank_victim[b]),
      .found_o   (bank_found[b])
    );

    always_comb begin
      victim_idx[b] = '0;
      for (int unsigned i = 0; i < BankLines; i++) begin
        victim_idx[b] = victim_idx[b] | (bank_victim[b][i] ? bank_idx_t'(i) : '0);
      end
    end

    assign alloc_line_o[b]             = pbuf_idx_t'(Base) + pbuf_idx_t'(victim_idx[b]);
    assign alloc_line[Base+:BankLines] = bank_victim[b] & {BankLines{alloc_i[b].valid}};
  end

  // A matched victim is freed by its hit or snoop, so only others are evicted
  assign evict_line = alloc_line & is_valid & ~lookup_match & ~snoop_match &
                      {Lines{!maint_i.inv_all}};

  // ==========================================================================
  // Cycle 0: tag compare
  // ==========================================================================

  // Lookup and snoop addresses are compared in their handshake cycle with the
  // tags the lines will hold in the match cycle, so that the hit and the
  // victim choice start from flops. A line allocated in this cycle compares
  // with its new address, selected late by the victim choice. The line state
  // is applied in the match cycle.
  logic [NumLlcPorts-1:0] lookup_alloc_eq;
  logic [NumLlcPorts-1:0] snoop_alloc_eq;
  logic [      Lines-1:0] lookup_eq;
  logic [      Lines-1:0] snoop_eq;

  always_comb begin
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      lookup_alloc_eq[b] = (alloc_i[b].addr == lookup_i.addr);
      snoop_alloc_eq[b]  = (alloc_i[b].addr == snoop_i.addr);
    end
    for (int unsigned i = 0; i < Lines; i++) begin
      lookup_eq[i] = lookup_fire && (alloc_line[i] ? lookup_alloc_eq[i/BankLines] :
                                                     (tag_q[i].addr == lookup_i.addr));
      snoop_eq[i]  = snoop_fire && (alloc_line[i] ? snoop_alloc_eq[i/BankLines] :
                                                   (tag_q[i].addr == snoop_i.addr));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_eq_q <= '0;
      snoop_eq_q  <= '0;
    end else begin
      lookup_eq_q <= lookup_eq;
      snoop_eq_q  <= snoop_eq;
    end
  end

  // ==========================================================================
  // Withdrawn streams
  // ==========================================================================

  // Kills and reallocations come late in the cycle from the stream engine, so
  // they are registered here and applied one cycle later: to the links of
  // the lines, and to this cycle's events at the event register's output.
  // Only the core's own stream contexts ever own its lines, so the kills of
  // other cores' contexts are left unused.
  typedef logic [OwnStreams-1:0] own_vec_t;

  own_vec_t                               kill_q;
  stream_realloc_t [StreamAllocLanes-1:0] realloc_q;
  logic            [           Lines-1:0] gone_line;
  logic                                   kill_unused;

  assign kill_unused = ^kill_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_q    <= '0;
      realloc_q <= '0;
    end else begin
      kill_q    <= kill_i[OwnBase+:OwnStreams];
      realloc_q <= realloc_i;
    end
  end

  function automatic logic withdrawn(
      own_vec_t kill, stream_realloc_t [StreamAllocLanes-1:0] realloc, stream_id_t stream);
    logic gone;
    gone = 1'b0;
    for (int unsigned k = 0; k < OwnStreams; k++) begin
      gone = gone | (kill[k] && (stream == stream_id_t'(OwnBase + k)));
    end
    for (int unsigned l = 0; l < StreamAllocLanes; l++) begin
      gone = gone | (realloc[l].valid && (realloc[l].stream == stream));
    end
    return gone;
  endfunction

  // The tag of this cycle names the owner, so a line allocated in the cycle
  // of its stream's kill is unlinked one cycle later like every other line
  always_comb begin
    for (int unsigned i = 0; i < Lines; i++) begin
      gone_line[i] = withdrawn(kill_q, realloc_q, tag_q[i].stream);
    end
  end

  assign linked_now = linked_q & ~gone_line;

  // ==========================================================================
  // Cycle 1: next state
  // ==========================================================================

  // State before this cycle's allocations, which only ever take lines that
  // are free in it
  line_state_e [Lines-1:0] state_kept;

  always_comb begin
    for (int unsigned i = 0; i < Lines; i++) begin
      state_d[i]  = state_q[i];
      linked_d[i] = linked_now[i] && !maint_i.inv_all;

      // snoop, then lookup
      if (snoop_match[i] || lookup_match[i]) begin
        if (is_valid[i]) begin
          state_d[i] = LineInvalid;
        end else if (is_pending[i]) begin
          state_d[i] = LinePendingDrop;
        end
      end

      // fill
      if (fill_match[i]) begin
        if (fill_write[i]) begin
          state_d[i] = LineValid;
        end else begin
          state_d[i] = LineInvalid;
        end
      end

      // invalidate all
      if (maint_i.inv_all) begin
        if (state_d[i] == LineValid) begin
          state_d[i] = LineInvalid;
        end else if (state_d[i] == LinePending) begin
          state_d[i] = LinePendingDrop;
        end
      end

      state_kept[i] = state_d[i];

      // allocation
      if (alloc_line[i]) begin
        state_d[i]  = maint_i.inv_all ? LinePendingDrop : LinePending;
        linked_d[i] = !maint_i.inv_all;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= {Lines{LineInvalid}};
      linked_q <= '0;
    end else begin
      state_q  <= state_d;
      linked_q <= linked_d;
    end
  end

  // The stream unit takes the hit from a flop, set in the handshake cycle from
  // the compare and the next line states, because its own logic behind the
  // hit is deep. The answer and the counters use the equal hit of the match
  // cycle.
  logic [Lines-1:0] next_valid;

  always_comb begin
    for (int unsigned i = 0; i < Lines; i++) begin
      next_valid[i] = (state_d[i] == LineValid);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_hit_q <= 1'b0;
    end else begin
      lookup_hit_q <= |(lookup_eq & ~snoop_eq & next_valid);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Lines; i++) begin
      if (alloc_line[i]) begin
        tag_q[i].addr     <= alloc_i[i/BankLines].addr;
        tag_q[i].inflight <= alloc_i[i/BankLines].inflight;
        tag_q[i].stream   <= alloc_i[i/BankLines].stream;
        tag_q[i].gen      <= alloc_i[i/BankLines].gen;
      end
    end
  end

  // ==========================================================================
  // Data banks
  // ==========================================================================

  logic       [NumLlcPorts-1:0] bank_read;
  logic       [NumLlcPorts-1:0] bank_write;
  bank_idx_t  [NumLlcPorts-1:0] read_idx;
  line_data_t [NumLlcPorts-1:0] bank_rdata;

  for (genvar b = 0; b < NumLlcPorts; b++) begin : g_bank_ram
    localparam int unsigned Base = b * BankLines;

    assign bank_read[b]  = |hit_line[Base+:BankLines];
    assign bank_write[b] = |fill_write[Base+:BankLines];

    always_comb begin
      read_idx[b] = '0;
      for (int unsigned i = 0; i < BankLines; i++) begin
        read_idx[b] = read_idx[b] | (hit_line[Base+i] ? bank_idx_t'(i) : '0);
      end
    end

    dpf_ram_1r1w #(
      .Depth(BankLines),
      .Width(LineWidth)
    ) u_data (
      .clk_i  (clk_i),
      .re_i   (bank_read[b]),
      .raddr_i(read_idx[b]),
      .rdata_o(bank_rdata[b]),
      .we_i   (bank_write[b]),
      .waddr_i(bank_idx_t'(fill_i[b].line - pbuf_idx_t'(Base))),
      .wdata_i(fill_i[b].data)
    );
  end

  // ==========================================================================
  // Cycle 2: answer and acknowledge
  // ==========================================================================

  logic answer_valid_q;
  logic answer_hit_q;
  logic answer_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_valid_q <= 1'b0;
      answer_hit_q   <= 1'b0;
      answer_bank_q  <= 1'b0;
    end else begin
      answer_valid_q <= lookup_valid_q;
      answer_hit_q   <= lookup_hit;
      answer_bank_q  <= bank_read[1];
    end
  end

  always_comb begin
    lookup_rsp_o       = '0;
    lookup_rsp_o.valid = answer_valid_q;
    lookup_rsp_o.hit   = answer_hit_q;
    lookup_rsp_o.data  = answer_hit_q ? bank_rdata[answer_bank_q] : '0;
  end

  // Every instance sees the same snoops, whatever its mask bit
  logic ack_valid_q;
  logic any_snoop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_snoop_q <= 1'b0;
      ack_valid_q <= 1'b0;
    end else begin
      any_snoop_q <= snoop_i.valid && port_ready_i;
      ack_valid_q <= any_snoop_q;
    end
  end

  assign snoop_ack_o = ack_valid_q;

  // ==========================================================================
  // Events and counters
  // ==========================================================================

  // The lines of one lane are one-hot, so their fields are ORed together
  function automatic pf_event_t line_event(logic [Lines-1:0] lines, logic [Lines-1:0] linked,
                                           line_tag_t [Lines-1:0] tags, pf_event_e kind);
    pf_event_t result;
    result      = '0;
    result.kind = kind;
    for (int unsigned i = 0; i < Lines; i++) begin
      if (lines[i]) begin
        result.valid  = result.valid | linked[i];
        result.stream = result.stream | tags[i].stream;
        result.gen    = result.gen | tags[i].gen;
      end
    end
    return result;
  endfunction

  function automatic logic [1:0] count_two(logic first, logic second);
    return {1'b0, first} + {1'b0, second};
  endfunction

  pf_event_t [PbufEventLanes-1:0] event_d;
  pf_event_t [PbufEventLanes-1:0] event_q;
  pbuf_cnt_t                      cnt_d;
  pbuf_cnt_t                      cnt_q;
  logic      [   NumLlcPorts-1:0] evicted;
  logic      [   NumLlcPorts-1:0] poisoned;

  always_comb begin
    event_d[LaneLookup] =
        line_event(hit_line | late_line, linked_now, tag_q, lookup_late ? EvLate : EvUsed);
    event_d[LaneSnoop] = line_event(snooped_line, linked_now, tag_q, EvSnooped);
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      evicted[b] = |evict_line[b*BankLines+:BankLines];
      poisoned[b] = |poison_line[b*BankLines+:BankLines];
      event_d[LaneEvict+b] = line_event(
        evict_line & ({{(Lines - BankLines) {1'b0}}, {BankLines{1'b1}}} << (b * BankLines)),
        linked_now,
        tag_q,
        EvEvicted
      );
      event_d[LanePoison+b] = line_event(
        poison_line & ({{(Lines - BankLines) {1'b0}}, {BankLines{1'b1}}} << (b * BankLines)),
        linked_now,
        tag_q,
        EvPoisoned
      );
    end
  end

  always_comb begin
    cnt_d          = '0;
    cnt_d.used     = {1'b0, lookup_hit};
    cnt_d.late     = {1'b0, lookup_late};
    cnt_d.snooped  = {1'b0, |snooped_line};
    cnt_d.evicted  = count_two(evicted[0], evicted[1]);
    cnt_d.poisoned = count_two(poisoned[0], poisoned[1]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
      cnt_q   <= '0;
    end else begin
      event_q <= event_d;
      cnt_q   <= cnt_d;
    end
  end

  // A kill or a reallocation also silences the events of its own cycle
  always_comb begin
    for (int unsigned l = 0; l < PbufEventLanes; l++) begin
      event_o[l]       = event_q[l];
      event_o[l].valid = event_q[l].valid && !withdrawn(kill_q, realloc_q, event_q[l].stream);
    end
  end

  assign cnt_o = cnt_q;

  // ==========================================================================
  // Free counts and probes
  // ==========================================================================

  pbuf_idx_t [NumLlcPorts-1:0] free_d;
  pbuf_idx_t [NumLlcPorts-1:0] free_q;

  // Ones count as a tree of pairwise sums
  function automatic pbuf_idx_t count_ones(logic [BankLines-1:0] bits);
    pbuf_idx_t sum[BankLines];
    for (int unsigned i = 0; i < BankLines; i++) begin
      sum[i] = pbuf_idx_t'(bits[i]);
    end
    for (int unsigned step = 1; step < BankLines; step = step * 2) begin
      for (int unsigned i = 0; i + step < BankLines; i = i + 2 * step) begin
        sum[i] = sum[i] + sum[i+step];
      end
    end
    return sum[0];
  endfunction

  // The count leaves out the victim choice, because the victim is always
  // free before its allocation
  logic [NumLlcPorts-1:0][BankLines-1:0] free_line;

  always_comb begin
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      for (int unsigned i = 0; i < BankLines; i++) begin
        free_line[b][i] = (state_kept[b*BankLines+i] == LineInvalid) ||
                          (state_kept[b*BankLines+i] == LineValid);
      end
      free_d[b] = count_ones(free_line[b]) - pbuf_idx_t'(alloc_i[b].valid);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '0;
    end else begin
      free_q <= free_d;
    end
  end

  assign free_o = free_q;

  // Allocations of this cycle count as held, to avoid a second copy
  always_comb begin
    for (int unsigned k = 0; k < PbufProbes; k++) begin
      probe_hit_o[k] = 1'b0;
      for (int unsigned i = 0; i < Lines; i++) begin
        if (!is_invalid[i] && (tag_q[i].addr == probe_addr_i[k])) begin
          probe_hit_o[k] = 1'b1;
        end
      end
      for (int unsigned b = 0; b < NumLlcPorts; b++) begin
        if (alloc_i[b].valid && (alloc_i[b].addr == probe_addr_i[k])) begin
          probe_hit_o[k] = 1'b1;
        end
      end
    end
  end

  // Flush and drain act on streams and history only
  logic maint_unused;

  assign maint_unused = ^{maint_i.flush_start, maint_i.flush, maint_i.flush_use_asid,
                          maint_i.flush_use_vmid, maint_i.flush_asid, maint_i.flush_vmid,
                          maint_i.drain, maint_i.ring_reset};

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  line_addr_t             snoop_addr_q;
  logic [      Lines-1:0] duplicate_tag;
  logic [NumLlcPorts-1:0] alloc_held;
  logic [      Lines-1:0] lookup_tag_eq_now;
  logic [      Lines-1:0] snoop_tag_eq_now;

  always_ff @(posedge clk_i) begin
    if (snoop_fire) begin
      snoop_addr_q <= snoop_i.addr;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < Lines; i++) begin
      lookup_tag_eq_now[i] = (tag_q[i].addr == lookup_addr_q);
      snoop_tag_eq_now[i]  = (tag_q[i].addr == snoop_addr_q);
      duplicate_tag[i] = 1'b0;
      for (int unsigned j = i + 1; j < Lines; j++) begin
        if (!is_invalid[i] && !is_invalid[j] && (tag_q[i].addr == tag_q[j].addr)) begin
          duplicate_tag[i] = 1'b1;
        end
      end
    end
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      alloc_held[b] = 1'b0;
      for (int unsigned i = 0; i < Lines; i++) begin
        if (!is_invalid[i] && (tag_q[i].addr == alloc_i[b].addr)) begin
          alloc_held[b] = 1'b1;
        end
      end
    end
  end

  for (genvar i = 0; i < Lines; i++) begin : g_line_asserts
    a_fill_own_index :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_write[i] |-> is_pending[i] && (tag_q[i].inflight == fill_i[i / BankLines].inflight))
    else $error("dpf_pbuf: fill written to line %0d without its in-flight index", i);

    a_valid_from_fill :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (state_d[i] == LineValid) && !is_valid[i] |-> fill_write[i])
    else $error("dpf_pbuf: line %0d turned valid without a fill", i);
  end

  a_unique_tags :
  assert property (@(posedge clk_i) disable iff (!rst_ni) duplicate_tag == '0)
  else $error("dpf_pbuf: one address held by two lines");

  a_lookup_tag_compare :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_eq_q == (lookup_tag_eq_now & {Lines{lookup_valid_q}}))
  else $error("dpf_pbuf: early lookup tag compare differs from the tags");

  a_snoop_tag_compare :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_eq_q == (snoop_tag_eq_now & {Lines{snoop_valid_q}}))
  else $error("dpf_pbuf: early snoop tag compare differs from the tags");

  a_early_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_hit_q == lookup_hit)
  else $error("dpf_pbuf: early hit differs from the hit of the match cycle");

  a_lookup_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lookup_match))
  else $error("dpf_pbuf: lookup matched two lines");

  a_snoop_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(snoop_match))
  else $error("dpf_pbuf: snoop matched two lines");

  a_answer_two_cycles :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_fire |-> ##2 lookup_rsp_o.valid)
  else $error("dpf_pbuf: lookup not answered two cycles after its handshake");

  a_answer_has_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_rsp_o.valid |-> $past(lookup_fire, 2))
  else $error("dpf_pbuf: answer without a lookup two cycles before");

  a_ack_two_cycles :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_i.valid && port_ready_i |-> ##2 snoop_ack_o)
  else $error("dpf_pbuf: snoop not acknowledged two cycles after its handshake");

  a_ack_has_snoop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_ack_o |-> $past(snoop_i.valid && port_ready_i, 2))
  else $error("dpf_pbuf: acknowledge without a snoop two cycles before");

  for (genvar b = 0; b < NumLlcPorts; b++) begin : g_bank_asserts
    logic [BankLines-1:0] next_free;

    for (genvar i = 0; i < BankLines; i++) begin : g_next_free
      assign next_free[i] = (state_d[b*BankLines+i] == LineInvalid) ||
                            (state_d[b*BankLines+i] == LineValid);
    end

    a_free_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free_d[b]) == $countones(next_free))
    else $error("dpf_pbuf: free count of bank %0d differs from the next line states", b);

    a_evict_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0(evict_line[b*BankLines+:BankLines]))
    else $error("dpf_pbuf: two lines of bank %0d evicted in one cycle", b);

    a_poison_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      $onehot0(poison_line[b*BankLines+:BankLines]))
    else $error("dpf_pbuf: two lines of bank %0d poisoned in one cycle", b);

    a_alloc_has_victim :
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i[b].valid |-> bank_found[b])
    else $error("dpf_pbuf: allocation in bank %0d with every line pending", b);

    a_alloc_new_address :
    assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i[b].valid |-> !alloc_held[b])
    else $error("dpf_pbuf: allocation in bank %0d of an address already held", b);

    a_fill_in_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_i[b].valid |-> (32'(fill_i[b].line) / BankLines) == b)
    else $error("dpf_pbuf: fill of port %0d names a line outside its bank", b);

    a_ram_read_write_apart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_read[b] && bank_write[b] |-> read_idx[b] != bank_idx_t'(fill_i[b].line - pbuf_idx_t'(b * BankLines)))
    else $error("dpf_pbuf: bank %0d read and written at one address", b);
  end

  a_alloc_two_addresses :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_i[0].valid && alloc_i[1].valid |-> alloc_i[0].addr != alloc_i[1].addr)
  else $error("dpf_pbuf: two allocations of one address in a cycle");
`endif

  // verilog_format: on
endmodule
