// ============================================================================
// dpf_ifl.sv : Index fill and victim write-back
// ============================================================================

module dpf_ifl
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg = DefaultCfg
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  csr_cfg_t                      cfg_i,
  input  maint_t                        maint_i,
  input  fill_req_t     [TrigLanes-1:0] fill_req_i,
  input  idx_victim_t                   victim_i,
  output idx_install_t                  install_o,
  input  logic                          install_ready_i,
  output logic                          rd_req_valid_o,
  output mif_req_t                      rd_req_o,
  input  logic                          rd_req_ready_i,
  input  logic                          rdata_valid_i,
  input  mif_rdata_t                    rdata_i,
  output logic                          wr_req_valid_o,
  output mif_req_t                      wr_req_o,
  input  logic                          wr_req_ready_i,
  output logic                          wdata_valid_o,
  output mif_wdata_t                    wdata_o,
  input  logic                          wdata_ready_i,
  input  logic                          wrsp_valid_i,
  input  mif_wrsp_t                     wrsp_i,
  output logic                          walk_done_o,
  output ifl_cnt_t                      cnt_o
);
endmodule
