// ============================================================================
// dpf_str_hist.sv : Two-stage history read request choice
// ============================================================================

module dpf_str_hist
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg        = DefaultCfg,
  localparam int unsigned NumStreams = Cfg.NumStreams,
  localparam int unsigned LineSlots  = Cfg.StreamQueueDepth / SlotsPerLine,
  localparam int unsigned OutWidth   = $clog2(LineSlots + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // Contexts
  input  logic       [NumStreams-1:0]               want_i,
  input  logic       [NumStreams-1:0]               first_i,
  input  logic       [NumStreams-1:0]               pend_i,
  input  core_id_t   [NumStreams-1:0]               ring_i,
  input  seq_t       [NumStreams-1:0]               seq_i,
  input  logic       [NumStreams-1:0][OutWidth-1:0] lines_out_i,
  input  hist_slot_t [NumStreams-1:0]               slot_i,
  input  gen_t       [NumStreams-1:0]               gen_i,
  output logic       [NumStreams-1:0]               grant_o,
  output logic       [NumStreams-1:0]               take_o,
  output logic       [NumStreams-1:0]               drop_o,

  // To the combiner
  output hist_req_t                    hist_req_o,
  input  logic                         hist_req_ready_i,
  output logic      [Cfg.NumCores-1:0] ring_busy_o
);

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned Spc = NumStreams / NumCores;
  localparam int unsigned LocalWidth = (Spc > 1) ? $clog2(Spc) : 1;
  localparam int unsigned CoreSelWidth = (NumCores > 1) ? $clog2(NumCores) : 1;
  localparam int unsigned AgeWidth = $clog2(HistAheadWait + 1);

  // ==========================================================================
  // Stage one, per core
  // ==========================================================================

  hist_req_t [NumCores-1:0]                 stage_q;
  logic      [NumCores-1:0]                 stage_first_q;
  logic      [NumCores-1:0][LocalWidth-1:0] stage_local_q;
  logic      [NumCores-1:0]                 stage_live;
  logic      [NumCores-1:0]                 stage_taken;
  logic      [NumCores-1:0]                 stage_first_live;
  logic      [NumCores-1:0]                 stage_aged;
  logic      [NumCores-1:0]                 stage_held;

  for (genvar c = 0; c < NumCores; c++) begin : g_core
    localparam int unsigned Lo = c * Spc;

    logic      [       Spc-1:0] want;
    logic      [       Spc-1:0] first_want;
    logic      [       Spc-1:0] req;
    logic      [       Spc-1:0] gnt;
    logic      [LocalWidth-1:0] gnt_idx;
    logic                       gnt_valid;
    logic                       any_first;
    logic                       preempt;
    logic                       load;
    logic                       held_q;
    logic      [LocalWidth-1:0] held_idx_q;
    logic                       held_want;
    logic                       held_aged;
    logic                       held_pick;
    logic      [LocalWidth-1:0] pick_idx;
    logic      [       Spc-1:0] pick_gnt;
    hist_req_t                  pick;

    assign want       = want_i[Lo+:Spc];
    assign first_want = want & first_i[Lo+:Spc];
    assign any_first  = (first_want != '0);

    // First lines ahead of read-ahead
    assign req        = any_first ? first_want : want;

    dpf_rr_arb #(
      .N(Spc)
    ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req),
      .advance_i(load && !held_pick),
      .gnt_o    (gnt),
      .gnt_idx_o(gnt_idx),
      .valid_o  (gnt_valid)
    );

    // Staged request still pending
    assign stage_live[c]       = stage_q[c].valid && pend_i[Lo+32'(stage_local_q[c])];
    assign stage_first_live[c] = stage_live[c] && stage_first_q[c];

    // A read-ahead staged for HistAheadWait cycles ranks with first lines and
    // is no longer preempted, because first lines of other streams can
    // otherwise hold it back for as long as streams keep starting. The age
    // runs on while a preempted read-ahead is held, so repeated preemption
    // cannot restart it.
    logic [AgeWidth-1:0] age_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        age_q <= '0;
      end else if (load && !preempt && !held_want) begin
        age_q <= '0;
      end else if (((stage_live[c] && !stage_first_q[c]) || held_q) &&
                   (age_q != AgeWidth'(HistAheadWait))) begin
        age_q <= age_q + 1'b1;
      end
    end

    assign stage_aged[c] = stage_live[c] && !stage_first_q[c] &&
                           (age_q == AgeWidth'(HistAheadWait));

    // First line preempts read-ahead
    assign preempt       = stage_live[c] && !stage_first_q[c] && any_first && !stage_taken[c] &&
                           !stage_aged[c];
    assign load = !stage_live[c] || stage_taken[c] || preempt;

    // Preempted read-ahead keeps its turn
    //
    // The round robin has already moved past a preempted context, so the
    // context is held here and staged again ahead of the core's other
    // read-aheads, and ahead of first lines once aged. Without this, first
    // lines arriving in step with its grants can withhold it indefinitely.
    assign held_want = held_q && want[held_idx_q];
    assign held_aged = held_q && (age_q == AgeWidth'(HistAheadWait));
    assign held_pick = held_want && (!any_first || held_aged);
    assign pick_idx = held_pick ? held_idx_q : gnt_idx;
    assign pick_gnt = held_pick ? (Spc'(1) << held_idx_q) : (gnt_valid ? gnt : '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q     <= 1'b0;
        held_idx_q <= '0;
      end else if (preempt) begin
        held_q     <= 1'b1;
        held_idx_q <= stage_local_q[c];
      end else if (!held_want || (load && held_pick)) begin
        held_q <= 1'b0;
      end
    end

    assign stage_held[c] = held_q;

    always_comb begin
      pick        = '0;
      pick.valid  = gnt_valid || held_pick;
      pick.core   = ring_i[Lo+32'(pick_idx)];
      pick.seq    = seq_i[Lo+32'(pick_idx)] + seq_t'(lines_out_i[Lo+32'(pick_idx)]);
      pick.stream = StreamIdWidth'(Lo) + StreamIdWidth'(pick_idx);
      pick.gen    = gen_i[Lo+32'(pick_idx)];
      pick.slot   = slot_i[Lo+32'(pick_idx)];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stage_q[c]       <= '0;
        stage_first_q[c] <= 1'b0;
        stage_local_q[c] <= '0;
      end else if (load) begin
        stage_q[c]       <= pick;
        stage_first_q[c] <= any_first && !held_pick;
        stage_local_q[c] <= pick_idx;
      end
    end

    for (genvar i = 0; i < Spc; i++) begin : g_ctx
      logic staged;

      assign staged        = (stage_local_q[c] == LocalWidth'(i));
      assign grant_o[Lo+i] = load && pick_gnt[i];
      assign take_o[Lo+i]  = stage_taken[c] && staged;
      assign drop_o[Lo+i]  = preempt && staged;
    end
  end

  // ==========================================================================
  // Stage two, across cores
  // ==========================================================================

  hist_req_t                    req_q;
  logic                         out_load;
  logic      [    NumCores-1:0] core_urgent;
  logic      [    NumCores-1:0] core_req;
  logic      [    NumCores-1:0] core_gnt;
  logic      [CoreSelWidth-1:0] core_gnt_idx;
  logic                         core_gnt_valid;

  assign out_load    = !req_q.valid || hist_req_ready_i;
  assign core_urgent = stage_first_live | stage_aged;
  assign core_req    = (core_urgent != '0) ? core_urgent : stage_live;

  dpf_rr_arb #(
    .N(NumCores)
  ) u_core_arb (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_i    (core_req),
    .advance_i(out_load),
    .gnt_o    (core_gnt),
    .gnt_idx_o(core_gnt_idx),
    .valid_o  (core_gnt_valid)
  );

  assign stage_taken = out_load ? core_gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= '0;
    end else if (out_load) begin
      req_q       <= stage_q[core_gnt_idx];
      req_q.valid <= core_gnt_valid;
    end
  end

  assign hist_req_o = req_q;

  // ==========================================================================
  // Rings with queued reads
  // ==========================================================================

  for (genvar r = 0; r < NumCores; r++) begin : g_ring
    logic [NumCores-1:0] staged;

    for (genvar c = 0; c < NumCores; c++) begin : g_stage
      assign staged[c] = stage_live[c] && (32'(stage_q[c].core) == r);
    end

    assign ring_busy_o[r] = (staged != '0) || (req_q.valid && (32'(req_q.core) == r));
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // verilog_format: off
  a_req_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_q.valid && !hist_req_ready_i |=> req_q.valid && $stable(req_q))
    else $error("dpf_str_hist: history request changed before acceptance");
  a_grant_wanted: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (grant_o & ~want_i) == '0)
    else $error("dpf_str_hist: grant without a request");
  a_take_live: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (take_o & ~pend_i) == '0)
    else $error("dpf_str_hist: request taken from a context that withdrew it");
  a_first_ahead: assert property (@(posedge clk_i) disable iff (!rst_ni)
    out_load && core_gnt_valid && (stage_first_live != '0) |->
    stage_first_q[core_gnt_idx] || stage_aged[core_gnt_idx])
    else $error("dpf_str_hist: read-ahead chosen over a first line before its wait");
  a_held_alone: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (stage_held & stage_live & ~stage_first_q) == '0)
    else $error("dpf_str_hist: read-ahead staged while another is held");
  // verilog_format: on
`endif

endmodule
