// ============================================================================
// dpf_rec.sv : Per-core retire recorder
// ============================================================================

module dpf_rec
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg          = DefaultCfg,
  parameter type      retire_req_t = dpf_pkg::retire_req_t,
  parameter type      hint_req_t   = dpf_pkg::hint_req_t
) (
  input  logic        clk_i,
  input  logic        rst_ni,
  input  retire_req_t retire_i,
  input  hint_req_t   hint_i,
  input  logic        port_ready_i,
  input  rec_mode_e   mode_i,
  input  logic        rec_active_i,
  output logic        rec_valid_o,
  output rec_entry_t  rec_o,
  input  logic        rec_ready_i,
  output logic        idle_o,
  output rec_cnt_t    cnt_o
);
endmodule
