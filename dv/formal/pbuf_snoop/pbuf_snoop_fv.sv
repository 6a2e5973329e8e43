// ============================================================================
// pbuf_snoop_fv.sv : Prefetch buffer snoop race proof harness
// ============================================================================

module pbuf_snoop_fv
  import dpf_pkg::*;
#(
  parameter  int unsigned AddrBits       = 3,
  parameter  int unsigned DataBits       = 8,
  localparam int unsigned HarnessStreams = 4
) (
  input logic                                            clk_i,
  input logic                                            rst_ni,
  input logic       [        AddrBits-1:0]               track_addr_i,
  input logic                                            port_ready_i,
  input logic                                            lookup_valid_i,
  input logic       [        AddrBits-1:0]               lookup_addr_i,
  input logic                                            snoop_valid_i,
  input logic                                            snoop_mine_i,
  input logic       [        AddrBits-1:0]               snoop_addr_i,
  input logic       [     NumLlcPorts-1:0]               cand_valid_i,
  input logic       [     NumLlcPorts-1:0][AddrBits-1:0] cand_addr_i,
  input stream_id_t [     NumLlcPorts-1:0]               cand_stream_i,
  input logic       [     NumLlcPorts-1:0]               fill_valid_i,
  input logic       [     NumLlcPorts-1:0][         1:0] fill_pick_i,
  input logic       [     NumLlcPorts-1:0]               fill_poison_i,
  input logic       [     NumLlcPorts-1:0][DataBits-1:0] fill_data_i,
  input logic       [StreamAllocLanes-1:0]               realloc_valid_i,
  input stream_id_t [StreamAllocLanes-1:0]               realloc_stream_i,
  input logic       [  HarnessStreams-1:0]               kill_i,
  input logic                                            inv_all_i
);

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // Four lines, two per bank, and four in-flight indices
  function automatic dpf_cfg_t harness_cfg();
    dpf_cfg_t cfg = SmallCfg;
    cfg.NumCores    = 1;
    cfg.NumStreams  = HarnessStreams;
    cfg.PbufLines   = 4;
    cfg.InflightMax = 4;
    return cfg;
  endfunction

  localparam dpf_cfg_t Cfg = harness_cfg();

  localparam int unsigned Lines = Cfg.PbufLines;
  localparam int unsigned BankLines = Lines / 2;
  localparam int unsigned Ids = Cfg.InflightMax;

  // Addresses are only compared for equality, so eight lines give every
  // collision among four buffer lines, the tracked line and a newcomer. The
  // buffer moves data without looking at it, so one byte stands for the line.

  typedef logic [DataBits-1:0] data_t;

  line_addr_t                   track_addr;
  line_addr_t                   lookup_addr;
  line_addr_t                   snoop_addr;
  line_addr_t [NumLlcPorts-1:0] cand_addr;

  always_comb begin
    track_addr  = line_addr_t'(track_addr_i);
    lookup_addr = line_addr_t'(lookup_addr_i);
    snoop_addr  = line_addr_t'(snoop_addr_i);
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      cand_addr[b] = line_addr_t'(cand_addr_i[b]);
    end
  end

  typedef logic [1:0] id_t;

  // ==========================================================================
  // Issue model
  // ==========================================================================

  // Candidates are probed one cycle ahead of their allocation, as the
  // arbiter does, because a probe counts allocations of its own cycle.
  logic        [NumLlcPorts-1:0] cand_valid_q;
  line_addr_t  [NumLlcPorts-1:0] cand_addr_q;
  stream_id_t  [NumLlcPorts-1:0] cand_stream_q;
  logic        [NumLlcPorts-1:0] cand_held_q;

  line_addr_t  [ PbufProbes-1:0] probe_addr;
  logic        [ PbufProbes-1:0] probe_hit;
  pbuf_idx_t   [NumLlcPorts-1:0] free_count;
  pbuf_idx_t   [NumLlcPorts-1:0] alloc_line;

  logic        [        Ids-1:0] out_valid_q;
  logic        [        Ids-1:0] out_bank_q;
  pbuf_idx_t   [        Ids-1:0] out_line_q;
  line_addr_t  [        Ids-1:0] out_addr_q;

  logic        [NumLlcPorts-1:0] id_found;
  id_t         [NumLlcPorts-1:0] id_pick;
  pbuf_alloc_t [NumLlcPorts-1:0] alloc;
  pbuf_fill_t  [NumLlcPorts-1:0] fill;

  assign probe_addr = {track_addr, cand_addr[1], cand_addr[0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= '0;
    end else begin
      cand_valid_q <= cand_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    cand_addr_q   <= cand_addr;
    cand_stream_q <= cand_stream_i;
    cand_held_q   <= probe_hit[NumLlcPorts-1:0];
  end

  // Lowest free in-flight index per port, port 0 first
  always_comb begin
    id_found = '0;
    id_pick  = '0;
    for (int unsigned i = Ids; i > 0; i--) begin
      if (!out_valid_q[i-1]) begin
        id_found[0] = 1'b1;
        id_pick[0]  = id_t'(i - 1);
      end
    end
    for (int unsigned i = Ids; i > 0; i--) begin
      if (!out_valid_q[i-1] && !(id_found[0] && id_pick[0] == id_t'(i - 1))) begin
        id_found[1] = 1'b1;
        id_pick[1]  = id_t'(i - 1);
      end
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      alloc[b] = '0;
      alloc[b].valid = cand_valid_q[b] && !cand_held_q[b] && id_found[b] && (free_count[b] != '0);
      alloc[b].addr = cand_addr_q[b];
      alloc[b].inflight = inflight_idx_t'(id_pick[b]);
      alloc[b].stream = cand_stream_q[b];
    end
    if (alloc[0].valid && cand_addr_q[1] == cand_addr_q[0]) begin
      alloc[1].valid = 1'b0;
    end
  end

  // A fill names an index in flight on its own port
  always_comb begin
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      fill[b] = '0;
      fill[b].valid    = fill_valid_i[b] && out_valid_q[fill_pick_i[b]] &&
                         (out_bank_q[fill_pick_i[b]] == 1'(b));
      fill[b].line = out_line_q[fill_pick_i[b]];
      fill[b].inflight = inflight_idx_t'(fill_pick_i[b]);
      fill[b].poison = fill_poison_i[b];
      fill[b].data = line_data_t'(fill_data_i[b][DataBits-1:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumLlcPorts; b++) begin
        if (fill[b].valid) begin
          out_valid_q[fill_pick_i[b]] <= 1'b0;
        end
        if (alloc[b].valid) begin
          out_valid_q[id_pick[b]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      if (alloc[b].valid) begin
        out_bank_q[id_pick[b]] <= 1'(b);
        out_line_q[id_pick[b]] <= alloc_line[b];
        out_addr_q[id_pick[b]] <= alloc[b].addr;
      end
    end
  end

  // ==========================================================================
  // Buffer under test
  // ==========================================================================

  lookup_req_t                            lookup;
  lookup_rsp_t                            lookup_rsp;
  snoop_req_t                             snoop;
  logic                                   snoop_ack;
  stream_realloc_t [StreamAllocLanes-1:0] realloc;
  maint_t                                 maint;
  pbuf_lookup_t                           lookup_seen;
  pf_event_t       [  PbufEventLanes-1:0] events;
  pbuf_cnt_t                              counts;

  always_comb begin
    lookup          = '0;
    lookup.valid    = lookup_valid_i;
    lookup.addr     = lookup_addr;
    snoop           = '0;
    snoop.valid     = snoop_valid_i;
    snoop.addr      = snoop_addr;
    snoop.core_mask = core_mask_t'(snoop_mine_i);
    maint           = '0;
    maint.inv_all   = inv_all_i;
    for (int unsigned k = 0; k < StreamAllocLanes; k++) begin
      realloc[k].valid  = realloc_valid_i[k];
      realloc[k].stream = realloc_stream_i[k];
    end
  end

  dpf_pbuf #(
    .Cfg   (Cfg),
    .CoreId(0)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .port_ready_i(port_ready_i),
    .lookup_i    (lookup),
    .lookup_rsp_o(lookup_rsp),
    .lookup_o    (lookup_seen),
    .snoop_i     (snoop),
    .snoop_ack_o (snoop_ack),
    .alloc_i     (alloc),
    .alloc_line_o(alloc_line),
    .fill_i      (fill),
    .probe_addr_i(probe_addr),
    .probe_hit_o (probe_hit),
    .free_o      (free_count),
    .event_o     (events),
    .realloc_i   (realloc),
    .kill_i      (kill_i),
    .maint_i     (maint),
    .cnt_o       (counts)
  );

  // ==========================================================================
  // Shadow of the tracked line
  // ==========================================================================

  // The tracked line may be hit only while its latest prefetch has a clean
  // fill and no snoop, lookup or invalidate-all since its request.
  logic  lookup_fire;
  logic  snoop_fire;
  logic  track_lookup;
  logic  track_snoop;
  logic  track_alloc;
  id_t   track_alloc_id;
  logic  track_fill;
  logic  track_fill_clean;
  data_t track_fill_data;
  logic  may_hit;
  data_t hit_data;

  logic  track_live_q;
  logic  track_out_q;
  logic  track_filled_q;
  id_t   track_id_q;
  data_t track_data_q;

  assign lookup_fire  = lookup_valid_i && port_ready_i;
  assign snoop_fire   = snoop_valid_i && port_ready_i;
  assign track_lookup = lookup_fire && (lookup_addr == track_addr);
  assign track_snoop  = snoop_fire && snoop_mine_i && (snoop_addr == track_addr);

  always_comb begin
    track_alloc      = 1'b0;
    track_alloc_id   = '0;
    track_fill       = 1'b0;
    track_fill_clean = 1'b0;
    track_fill_data  = track_data_q;
    for (int unsigned b = 0; b < NumLlcPorts; b++) begin
      if (alloc[b].valid && alloc[b].addr == track_addr) begin
        track_alloc    = 1'b1;
        track_alloc_id = id_pick[b];
      end
      if (fill[b].valid && track_out_q && fill_pick_i[b] == track_id_q) begin
        track_fill       = 1'b1;
        track_fill_clean = !fill[b].poison;
        track_fill_data  = fill_data_i[b];
      end
    end
  end

  assign may_hit  = track_live_q && (track_filled_q || track_fill_clean) && !track_snoop &&
                    !inv_all_i;
  assign hit_data = track_fill ? track_fill_data : track_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_live_q   <= 1'b0;
      track_out_q    <= 1'b0;
      track_filled_q <= 1'b0;
    end else if (track_alloc) begin
      track_live_q   <= !track_snoop && !track_lookup && !inv_all_i;
      track_out_q    <= 1'b1;
      track_filled_q <= 1'b0;
    end else begin
      track_live_q   <= track_live_q && !track_snoop && !track_lookup && !inv_all_i &&
                        !(track_fill && !track_fill_clean);
      track_filled_q <= track_filled_q || track_fill_clean;
      if (track_fill) begin
        track_out_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (track_alloc) begin
      track_id_q <= track_alloc_id;
    end
    if (track_fill) begin
      track_data_q <= track_fill_data;
    end
  end

  // ==========================================================================
  // Answer and acknowledge pipelines
  // ==========================================================================

  logic  [1:0] lookup_pipe_q;
  logic  [1:0] snoop_pipe_q;
  logic  [1:0] track_pipe_q;
  logic  [1:0] may_hit_pipe_q;
  data_t [1:0] hit_data_pipe_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_pipe_q  <= '0;
      snoop_pipe_q   <= '0;
      track_pipe_q   <= '0;
      may_hit_pipe_q <= '0;
    end else begin
      lookup_pipe_q  <= {lookup_pipe_q[0], lookup_fire};
      snoop_pipe_q   <= {snoop_pipe_q[0], snoop_fire};
      track_pipe_q   <= {track_pipe_q[0], track_lookup};
      may_hit_pipe_q <= {may_hit_pipe_q[0], may_hit};
    end
  end

  always_ff @(posedge clk_i) begin
    hit_data_pipe_q <= {hit_data_pipe_q[0], hit_data};
  end

  // ==========================================================================
  // Line invariants
  // ==========================================================================

  logic duplicate;
  logic stray_fill;

  always_comb begin
    duplicate  = 1'b0;
    stray_fill = 1'b0;
    for (int unsigned i = 0; i < Lines; i++) begin
      for (int unsigned j = i + 1; j < Lines; j++) begin
        if (!u_dut.is_invalid[i] && !u_dut.is_invalid[j] &&
            u_dut.tag_q[i].addr == u_dut.tag_q[j].addr) begin
          duplicate = 1'b1;
        end
      end
      if (u_dut.fill_write[i] &&
          (u_dut.tag_q[i].inflight != fill[i/BankLines].inflight ||
           u_dut.tag_q[i].addr != out_addr_q[fill_pick_i[i/BankLines]])) begin
        stray_fill = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic answer_ok;
  logic tracked_hit;
  logic tracked_hit_ok;
  logic ack_ok;

  assign answer_ok = lookup_rsp.valid == lookup_pipe_q[1];
  assign tracked_hit = lookup_rsp.valid && lookup_rsp.hit && track_pipe_q[1];
  assign tracked_hit_ok = !tracked_hit || (may_hit_pipe_q[1] &&
                                          lookup_rsp.data[DataBits-1:0] == hit_data_pipe_q[1]);
  assign ack_ok = snoop_ack == snoop_pipe_q[1];

`ifdef FORMAL
  logic started_q;

  initial started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == started_q);
  end

  always_ff @(posedge clk_i) begin
    if (started_q) begin
      assume (track_addr_i == $past(track_addr_i));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_snooped_no_hit : assert (tracked_hit_ok);
      a_answer_cycle : assert (answer_ok);
      a_ack_cycle : assert (ack_ok);
      a_unique_line : assert (!duplicate);
      a_fill_own_line : assert (!stray_fill);
    end
  end
`else
  a_snooped_no_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_rsp.valid && lookup_rsp.hit && track_pipe_q[1] |->
    may_hit_pipe_q[1] && lookup_rsp.data[DataBits-1:0] == hit_data_pipe_q[1])
  else $error("pbuf_snoop_fv: tracked line hit after a snoop, lookup or bad fill");

  a_answer_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_fire |-> ##2 lookup_rsp.valid)
  else $error("pbuf_snoop_fv: lookup not answered in cycle t+2");

  a_answer_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_rsp.valid |-> lookup_pipe_q[1])
  else $error("pbuf_snoop_fv: answer without a lookup");

  a_ack_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_fire |-> ##2 snoop_ack)
  else $error("pbuf_snoop_fv: snoop not acknowledged in cycle t+2");

  a_ack_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_ack |-> snoop_pipe_q[1])
  else $error("pbuf_snoop_fv: acknowledge without a snoop");

  a_unique_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate)
  else $error("pbuf_snoop_fv: one address held by two lines");

  a_fill_own_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stray_fill)
  else $error("pbuf_snoop_fv: fill written to a line of another request");
`endif

endmodule
