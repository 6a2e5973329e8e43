// ============================================================================
// dpf_thr.sv : Accuracy and timeliness throttle
// ============================================================================

module dpf_thr
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg = DefaultCfg
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  csr_cfg_t                         cfg_i,
  input  pfq_core_cnt_t [Cfg.NumCores-1:0] issued_i,
  input  pbuf_cnt_t     [Cfg.NumCores-1:0] pbuf_cnt_i,
  input  str_cnt_t      [Cfg.NumCores-1:0] str_cnt_i,
  output lookahead_t    [Cfg.NumCores-1:0] lookahead_o,
  output sample_exp_t   [Cfg.NumCores-1:0] sample_exp_o
);

  localparam int unsigned NumCores = Cfg.NumCores;

  // Fields used by other units
  logic unused_cfg;

  assign unused_cfg = ^{
    cfg_i.enable,
    cfg_i.mode,
    cfg_i.pf_enable,
    cfg_i.ring_base,
    cfg_i.ring_log2,
    cfg_i.table_base,
    cfg_i.table_log2,
    cfg_i.kill_threshold
  };

  // ==========================================================================
  // Window constants
  // ==========================================================================

  localparam int unsigned WindowIssues = 64;
  localparam int unsigned CountWidth = 7;
  localparam int unsigned StepWidth = 3;

  typedef logic [CountWidth-1:0] count_t;
  typedef logic [StepWidth-1:0] step_t;

  localparam count_t WindowSize = count_t'(WindowIssues);
  localparam count_t CountMax = '1;
  localparam lookahead_t LookaheadReset = 5'd8;
  localparam lookahead_t LookaheadLow = 5'd1;
  localparam lookahead_t LookaheadHigh = 5'(LookaheadMax);
  localparam sample_exp_t SampleExpReset = 3'd2;
  localparam sample_exp_t SampleExpHigh = '1;

  localparam logic [3:0] LateHiShiftMax = 4'd6;

  // 64 >> shift, zero for shifts of 7 and more
  function automatic count_t window_fraction(logic [3:0] shift);
    return (shift > 4'd6) ? '0 : count_t'(WindowSize >> shift);
  endfunction

  function automatic count_t add_saturate(count_t count, step_t step);
    logic [CountWidth:0] sum;
    sum = {1'b0, count} + (CountWidth + 1)'(step);
    return sum[CountWidth] ? CountMax : sum[CountWidth-1:0];
  endfunction

  // ==========================================================================
  // Thresholds
  // ==========================================================================

  count_t used_hi_limit;
  count_t used_lo_limit;
  count_t late_hi_limit;

  assign used_hi_limit = WindowSize - window_fraction(cfg_i.used_hi_shift);
  assign used_lo_limit = window_fraction(cfg_i.used_lo_shift);

  // Shifts above 6 act as 6, because a late_hi of zero would lower the
  // lookahead in every window
  logic [3:0] late_hi_shift;

  assign late_hi_shift = (cfg_i.late_hi_shift > LateHiShiftMax) ? LateHiShiftMax :
                                                                  cfg_i.late_hi_shift;
  assign late_hi_limit = window_fraction(late_hi_shift);

  // ==========================================================================
  // Per-core windows
  // ==========================================================================

  for (genvar c = 0; c < NumCores; c++) begin : g_core
    step_t                      issued_step_q;
    step_t                      used_step_q;
    step_t                      late_step_q;
    step_t                      evicted_step_q;
    count_t                     issued_q;
    count_t                     used_q;
    count_t                     late_q;
    count_t                     evicted_q;
    logic                       window_end_q;
    count_t                     end_used_q;
    count_t                     end_late_q;
    count_t                     end_evicted_q;
    lookahead_t                 lookahead_q;
    sample_exp_t                sample_exp_q;

    logic        [CountWidth:0] issued_sum;
    logic                       window_end;
    count_t                     used_next;
    count_t                     late_next;
    count_t                     evicted_next;
    logic        [CountWidth:0] wanted;
    logic                       inaccurate;
    logic                       thrashing;
    logic                       running_late;
    lookahead_t                 lookahead_down;
    lookahead_t                 lookahead_up;
    sample_exp_t                sample_exp_down;
    sample_exp_t                sample_exp_up;

    // Event stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        issued_step_q  <= '0;
        used_step_q    <= '0;
        late_step_q    <= '0;
        evicted_step_q <= '0;
      end else begin
        issued_step_q  <= step_t'(issued_i[c].issued);
        used_step_q    <= step_t'(pbuf_cnt_i[c].used);
        late_step_q    <= step_t'(pbuf_cnt_i[c].late) + step_t'(str_cnt_i[c].late);
        evicted_step_q <= step_t'(pbuf_cnt_i[c].evicted);
      end
    end

    // Window counting
    assign issued_sum   = {1'b0, issued_q} + (CountWidth + 1)'(issued_step_q);
    assign window_end   = issued_sum >= (CountWidth + 1)'(WindowIssues);
    assign used_next    = add_saturate(used_q, used_step_q);
    assign late_next    = add_saturate(late_q, late_step_q);
    assign evicted_next = add_saturate(evicted_q, evicted_step_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        issued_q      <= '0;
        used_q        <= '0;
        late_q        <= '0;
        evicted_q     <= '0;
        window_end_q  <= 1'b0;
        end_used_q    <= '0;
        end_late_q    <= '0;
        end_evicted_q <= '0;
      end else begin
        window_end_q <= window_end;
        if (window_end) begin
          issued_q      <= count_t'(issued_sum - (CountWidth + 1)'(WindowIssues));
          used_q        <= '0;
          late_q        <= '0;
          evicted_q     <= '0;
          end_used_q    <= used_next;
          end_late_q    <= late_next;
          end_evicted_q <= evicted_next;
        end else begin
          issued_q  <= issued_sum[CountWidth-1:0];
          used_q    <= used_next;
          late_q    <= late_next;
          evicted_q <= evicted_next;
        end
      end
    end

    // Window decision
    assign wanted          = {1'b0, end_used_q} + {1'b0, end_late_q};
    assign inaccurate      = wanted < {1'b0, used_lo_limit};
    assign thrashing       = end_evicted_q >= late_hi_limit;
    assign running_late    = wanted >= {1'b0, used_hi_limit} && end_late_q >= late_hi_limit;

    assign lookahead_down  = (lookahead_q > LookaheadLow) ? lookahead_q - 1'b1 : LookaheadLow;
    assign lookahead_up    = (lookahead_q < LookaheadHigh) ? lookahead_q + 1'b1 : LookaheadHigh;
    assign sample_exp_down = (sample_exp_q != '0) ? sample_exp_q - 1'b1 : '0;
    assign sample_exp_up   = (sample_exp_q != SampleExpHigh) ? sample_exp_q + 1'b1 : SampleExpHigh;

    // While pinned, the adaptive value follows the register, so unpinning starts from it
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lookahead_q  <= LookaheadReset;
        sample_exp_q <= SampleExpReset;
      end else begin
        if (cfg_i.pin_lookahead) begin
          lookahead_q <= cfg_i.lookahead;
        end else if (window_end_q) begin
          if (inaccurate || thrashing) begin
            lookahead_q <= lookahead_down;
          end else if (running_late) begin
            lookahead_q <= lookahead_up;
          end
        end

        if (cfg_i.pin_sample) begin
          sample_exp_q <= cfg_i.sample_exp;
        end else if (window_end_q) begin
          if (inaccurate) begin
            sample_exp_q <= sample_exp_up;
          end else if (!thrashing) begin
            sample_exp_q <= sample_exp_down;
          end
        end
      end
    end

    assign lookahead_o[c]  = cfg_i.pin_lookahead ? cfg_i.lookahead : lookahead_q;
    assign sample_exp_o[c] = cfg_i.pin_sample ? cfg_i.sample_exp : sample_exp_q;

`ifndef SYNTHESIS
    // ========================================================================
    // Assertions
    // ========================================================================
    // verilog_format: off

    a_lookahead_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookahead_o[c] >= LookaheadLow && lookahead_o[c] <= LookaheadHigh)
    else $error("dpf_thr: lookahead out of range");

    a_issue_rate :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(issued_i[c].issued) <= NumLlcPorts)
    else $error("dpf_thr: more issues than LLC ports in one cycle");
`endif
  end

  // verilog_format: on
endmodule
