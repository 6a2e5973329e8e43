// ============================================================================
// dpf_ifl_walk.sv : In-memory table walk sequencing
// ============================================================================

module dpf_ifl_walk
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg        = DefaultCfg,
  localparam int unsigned NumEntries = Cfg.IflEntries
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic  [TableLog2Width-1:0] table_log2_i,
  input  logic                       inv_all_i,
  input  logic                       flush_start_i,
  input  logic  [    NumEntries-1:0] live_i,
  input  logic  [    NumEntries-1:0] walk_live_i,
  input  logic                       bucket_err_i,
  output logic                       req_valid_o,
  output hash_t                      req_bucket_o,
  output logic                       req_zero_o,
  input  logic                       req_take_i,
  output logic                       active_o,
  output logic                       inv_o,
  output logic                       done_o,
  output logic                       failed_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned CursorW = HashWidth + 1;

  typedef logic [CursorW-1:0] cursor_t;

  typedef enum logic [1:0] {
    WalkIdle  = 2'd0,
    WalkDrain = 2'd1,
    WalkRun   = 2'd2
  } walk_state_e;

  // ==========================================================================
  // Bucket count
  // ==========================================================================

  cursor_t buckets;

  assign buckets = (table_log2_i > TableLog2Width'(HashWidth)) ? CursorW'(1) << HashWidth
                                                               : CursorW'(1) << table_log2_i;

  // ==========================================================================
  // Walk state
  // ==========================================================================

  walk_state_e state_q;
  cursor_t     cursor_q;
  logic        zero_q;
  logic        failed_q;
  logic        done_q;
  logic        cursor_end;
  logic        finish;

  assign cursor_end = (cursor_q >= buckets);
  assign finish     = (state_q == WalkRun) && cursor_end && (walk_live_i == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= WalkIdle;
      cursor_q <= '0;
      zero_q   <= 1'b0;
      failed_q <= 1'b0;
      done_q   <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (req_take_i) begin
        cursor_q <= cursor_q + 1'b1;
      end
      if (bucket_err_i) begin
        failed_q <= 1'b1;
      end

      // An invalidate-all restarts any walk, after the entries in use drain
      if (inv_all_i) begin
        state_q  <= WalkDrain;
        cursor_q <= '0;
        zero_q   <= 1'b1;
        failed_q <= 1'b0;
      end else begin
        unique case (state_q)
          WalkIdle: begin
            if (flush_start_i) begin
              state_q  <= WalkRun;
              cursor_q <= '0;
              zero_q   <= 1'b0;
              failed_q <= 1'b0;
            end
          end
          WalkDrain: begin
            if (live_i == '0) begin
              state_q <= WalkRun;
            end
          end
          WalkRun: begin
            if (finish) begin
              state_q <= WalkIdle;
              done_q  <= 1'b1;
            end
          end
          default: begin
            state_q <= WalkIdle;
          end
        endcase
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign req_valid_o  = (state_q == WalkRun) && !cursor_end && !inv_all_i;
  assign req_bucket_o = cursor_q[HashWidth-1:0];
  assign req_zero_o   = zero_q;
  assign active_o     = (state_q != WalkIdle);
  assign inv_o        = (state_q != WalkIdle) && zero_q;
  assign done_o       = done_q;
  assign failed_o     = failed_q;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  a_take_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_take_i |-> req_valid_o)
  else $error("dpf_ifl_walk: bucket taken without a request");
  a_walk_live_subset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (walk_live_i & ~live_i) == '0)
  else $error("dpf_ifl_walk: walk entry not live");
  a_drain_no_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state_q == WalkDrain) |-> (cursor_q == '0))
  else $error("dpf_ifl_walk: buckets taken before the drain ended");
`endif

  // verilog_format: on
endmodule
