// ============================================================================
// dpf_idx_updq_store.sv : Update queue payload storage and read ports
// ============================================================================

module dpf_idx_updq_store
  import dpf_pkg::*;
#(
  parameter  dpf_cfg_t    Cfg   = DefaultCfg,
  localparam int unsigned Depth = Cfg.UpdQueueDepth
) (
  input  logic                                clk_i,
  input  logic      [UpdLanes-1:0][Depth-1:0] push_slot_i,
  input  upd_cand_t [UpdLanes-1:0]            push_cand_i,
  input  logic      [         1:0][Depth-1:0] first_sel_i,
  input  logic      [         1:0][Depth-1:0] second_sel_i,
  output upd_cand_t [         1:0]            first_o,
  output upd_cand_t [         1:0]            second_o
);

  upd_cand_t [Depth-1:0] cand_q;
  upd_cand_t [Depth-1:0] cand_d;
  logic      [Depth-1:0] write;

  // Each slot takes at most one lane
  always_comb begin
    cand_d = '0;
    write  = '0;
    for (int unsigned i = 0; i < Depth; i++) begin
      for (int unsigned l = 0; l < UpdLanes; l++) begin
        cand_d[i] = cand_d[i] | (push_slot_i[l][i] ? push_cand_i[l] : '0);
        write[i]  = write[i] | push_slot_i[l][i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Depth; i++) begin
      if (write[i]) begin
        cand_q[i] <= cand_d[i];
      end
    end
  end

  // Read ports, the pop selects being one-hot
  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      first_o[p]  = '0;
      second_o[p] = '0;
      for (int unsigned i = 0; i < Depth; i++) begin
        first_o[p]  = first_o[p] | (first_sel_i[p][i] ? cand_q[i] : '0);
        second_o[p] = second_o[p] | (second_sel_i[p][i] ? cand_q[i] : '0);
      end
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================
  // verilog_format: off

  for (genvar i = 0; i < Depth; i++) begin : g_slot
    logic [UpdLanes-1:0] lanes;
    for (genvar l = 0; l < UpdLanes; l++) begin : g_lane
      assign lanes[l] = push_slot_i[l][i];
    end
    a_one_lane :
    assert property (@(posedge clk_i) $onehot0(lanes))
    else $error("dpf_idx_updq_store: two lanes written to slot %0d", i);
  end
`endif

  // verilog_format: on
endmodule
