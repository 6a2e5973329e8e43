// ============================================================================
// dpf_csr_cnt.sv : Event counters and their read multiplexer
// ============================================================================

module dpf_csr_cnt
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg            = DefaultCfg,
  localparam int unsigned CoreCounters   = 20,
  localparam int unsigned GlobalCounters = 9,
  localparam int unsigned CounterWidth   = 32,
  localparam int unsigned IndexWidth     = 5
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  rec_cnt_t      [Cfg.NumCores-1:0] rec_cnt_i,
  input  str_cnt_t      [Cfg.NumCores-1:0] str_cnt_i,
  input  idx_core_cnt_t [Cfg.NumCores-1:0] idx_core_cnt_i,
  input  idx_cnt_t                         idx_cnt_i,
  input  pfq_core_cnt_t [Cfg.NumCores-1:0] pfq_core_cnt_i,
  input  pbuf_cnt_t     [Cfg.NumCores-1:0] pbuf_cnt_i,
  input  ifl_cnt_t                         ifl_cnt_i,
  input  hwc_cnt_t                         hwc_cnt_i,
  input  err_cnt_t                         pfq_err_cnt_i,
  input  err_cnt_t                         mif_err_cnt_i,
  input  logic                             err_valid_i,
  input  logic                             rd_global_i,
  input  core_id_t                         rd_core_i,
  input  logic          [  IndexWidth-1:0] rd_index_i,
  output logic          [CounterWidth-1:0] rd_data_o
);

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned CoreSelWidth = (NumCores > 1) ? $clog2(NumCores) : 1;

  // ==========================================================================
  // Step width
  // ==========================================================================

  // Widest event field of any unit. A step adds at most three fields, so two
  // more bits hold every sum, whatever width a unit gives its field.
  localparam int unsigned NumFields = 32;
  localparam int unsigned FieldWidths[NumFields] = '{
      $bits(rec_cnt_i[0].records),
      $bits(rec_cnt_i[0].dropped),
      $bits(rec_cnt_i[0].duplicates),
      $bits(rec_cnt_i[0].gated),
      $bits(str_cnt_i[0].triggers),
      $bits(str_cnt_i[0].started),
      $bits(str_cnt_i[0].killed),
      $bits(str_cnt_i[0].late),
      $bits(str_cnt_i[0].starved),
      $bits(str_cnt_i[0].refused),
      $bits(idx_core_cnt_i[0].refused),
      $bits(idx_core_cnt_i[0].hits),
      $bits(idx_cnt_i.upd_sampled),
      $bits(idx_cnt_i.upd_dropped),
      $bits(idx_cnt_i.merges),
      $bits(pfq_core_cnt_i[0].issued),
      $bits(pfq_core_cnt_i[0].filt_inflight),
      $bits(pfq_core_cnt_i[0].filt_held),
      $bits(pfq_core_cnt_i[0].filt_recent),
      $bits(pfq_core_cnt_i[0].filt_demand),
      $bits(pbuf_cnt_i[0].used),
      $bits(pbuf_cnt_i[0].late),
      $bits(pbuf_cnt_i[0].evicted),
      $bits(pbuf_cnt_i[0].snooped),
      $bits(pbuf_cnt_i[0].poisoned),
      $bits(ifl_cnt_i.fills),
      $bits(ifl_cnt_i.fills_dropped),
      $bits(ifl_cnt_i.victims_written),
      $bits(ifl_cnt_i.victims_dropped),
      $bits(hwc_cnt_i.marks_dropped),
      $bits(pfq_err_cnt_i.stray),
      $bits(mif_err_cnt_i.stray)
  };

  function automatic int unsigned widest_field();
    int unsigned widest;
    widest = 1;
    for (int unsigned i = 0; i < NumFields; i++) begin
      if (FieldWidths[i] > widest) begin
        widest = FieldWidths[i];
      end
    end
    return widest;
  endfunction

  localparam int unsigned StepWidth = widest_field() + 2;

  // ==========================================================================
  // Counter indices
  // ==========================================================================

  localparam int unsigned CntRecords = 0;
  localparam int unsigned CntRecDropped = 1;
  localparam int unsigned CntDuplicates = 2;
  localparam int unsigned CntGated = 3;
  localparam int unsigned CntTriggers = 4;
  localparam int unsigned CntRefused = 5;
  localparam int unsigned CntIndexHits = 6;
  localparam int unsigned CntIssued = 7;
  localparam int unsigned CntUsed = 8;
  localparam int unsigned CntLate = 9;
  localparam int unsigned CntEvicted = 10;
  localparam int unsigned CntSnooped = 11;
  localparam int unsigned CntPoisoned = 12;
  localparam int unsigned CntStarted = 13;
  localparam int unsigned CntKilled = 14;
  localparam int unsigned CntInflight = 15;
  localparam int unsigned CntHeld = 16;
  localparam int unsigned CntRecent = 17;
  localparam int unsigned CntDemand = 18;
  localparam int unsigned CntStarved = 19;

  localparam int unsigned CntUpdSampled = 0;
  localparam int unsigned CntUpdDropped = 1;
  localparam int unsigned CntMerges = 2;
  localparam int unsigned CntFills = 3;
  localparam int unsigned CntFillsDropped = 4;
  localparam int unsigned CntVictimsWritten = 5;
  localparam int unsigned CntVictimsDropped = 6;
  localparam int unsigned CntStrayOrError = 7;
  localparam int unsigned CntMarksDropped = 8;

  typedef logic [StepWidth-1:0] step_t;
  typedef logic [CounterWidth-1:0] count_t;

  step_t  core_step     [      NumCores] [CoreCounters];
  step_t  core_step_q   [      NumCores] [CoreCounters];
  step_t  global_step   [GlobalCounters];
  step_t  global_step_q [GlobalCounters];
  count_t core_count_q  [      NumCores] [CoreCounters];
  count_t global_count_q[GlobalCounters];

  // ==========================================================================
  // Increments per cycle
  // ==========================================================================

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      core_step[c][CntRecords]    = step_t'(rec_cnt_i[c].records);
      core_step[c][CntRecDropped] = step_t'(rec_cnt_i[c].dropped);
      core_step[c][CntDuplicates] = step_t'(rec_cnt_i[c].duplicates);
      core_step[c][CntGated]      = step_t'(rec_cnt_i[c].gated);
      core_step[c][CntTriggers]   = step_t'(str_cnt_i[c].triggers);
      core_step[c][CntRefused]    = step_t'(idx_core_cnt_i[c].refused) + step_t'(str_cnt_i[c].refused);
      core_step[c][CntIndexHits]  = step_t'(idx_core_cnt_i[c].hits);
      core_step[c][CntIssued]     = step_t'(pfq_core_cnt_i[c].issued);
      core_step[c][CntUsed]       = step_t'(pbuf_cnt_i[c].used);
      core_step[c][CntLate]       = step_t'(pbuf_cnt_i[c].late) + step_t'(str_cnt_i[c].late);
      core_step[c][CntEvicted]    = step_t'(pbuf_cnt_i[c].evicted);
      core_step[c][CntSnooped]    = step_t'(pbuf_cnt_i[c].snooped);
      core_step[c][CntPoisoned]   = step_t'(pbuf_cnt_i[c].poisoned);
      core_step[c][CntStarted]    = step_t'(str_cnt_i[c].started);
      core_step[c][CntKilled]     = step_t'(str_cnt_i[c].killed);
      core_step[c][CntInflight]   = step_t'(pfq_core_cnt_i[c].filt_inflight);
      core_step[c][CntHeld]       = step_t'(pfq_core_cnt_i[c].filt_held);
      core_step[c][CntRecent]     = step_t'(pfq_core_cnt_i[c].filt_recent);
      core_step[c][CntDemand]     = step_t'(pfq_core_cnt_i[c].filt_demand);
      core_step[c][CntStarved]    = step_t'(str_cnt_i[c].starved);
    end

    global_step[CntUpdSampled] = step_t'(idx_cnt_i.upd_sampled);
    global_step[CntUpdDropped] = step_t'(idx_cnt_i.upd_dropped);
    global_step[CntMerges] = step_t'(idx_cnt_i.merges);
    global_step[CntFills] = step_t'(ifl_cnt_i.fills);
    global_step[CntFillsDropped] = step_t'(ifl_cnt_i.fills_dropped);
    global_step[CntVictimsWritten] = step_t'(ifl_cnt_i.victims_written);
    global_step[CntVictimsDropped] = step_t'(ifl_cnt_i.victims_dropped);
    global_step[CntStrayOrError]   = step_t'(pfq_err_cnt_i.stray) + step_t'(mif_err_cnt_i.stray)
                                   + step_t'(err_valid_i);
    global_step[CntMarksDropped] = step_t'(hwc_cnt_i.marks_dropped);
  end

  // ==========================================================================
  // Increment stage and counters
  // ==========================================================================

  // The increments are registered first, so each counter add starts from a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_step_q    <= '{default: '{default: '0}};
      global_step_q  <= '{default: '0};
      core_count_q   <= '{default: '{default: '0}};
      global_count_q <= '{default: '0};
    end else begin
      core_step_q   <= core_step;
      global_step_q <= global_step;
      for (int c = 0; c < NumCores; c++) begin
        for (int i = 0; i < CoreCounters; i++) begin
          core_count_q[c][i] <= core_count_q[c][i] + count_t'(core_step_q[c][i]);
        end
      end
      for (int i = 0; i < GlobalCounters; i++) begin
        global_count_q[i] <= global_count_q[i] + count_t'(global_step_q[i]);
      end
    end
  end

  // ==========================================================================
  // Read multiplexer
  // ==========================================================================

  // Select and index come from flops, and the caller registers the result
  always_comb begin
    rd_data_o = '0;
    if (rd_global_i) begin
      if (32'(rd_index_i) < GlobalCounters) begin
        rd_data_o = global_count_q[rd_index_i[3:0]];
      end
    end else if (32'(rd_core_i) < NumCores && 32'(rd_index_i) < CoreCounters) begin
      rd_data_o = core_count_q[rd_core_i[CoreSelWidth-1:0]][rd_index_i];
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  // Two LLC ports and four update lanes bound the increments
  for (genvar c = 0; c < NumCores; c++) begin : g_core_checks
    a_issued_per_cycle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pfq_core_cnt_i[c].issued <= 2'(NumLlcPorts))
    else $error("dpf_csr_cnt: more issues than LLC ports in one cycle");
  end

  a_sampled_per_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(idx_cnt_i.upd_sampled) <= UpdLanes)
  else $error("dpf_csr_cnt: more sampled updates than update lanes");
`endif

  // verilog_format: on
endmodule
