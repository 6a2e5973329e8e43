// ============================================================================
// dpf_mif.sv : AXI4 metadata manager
// ============================================================================

module dpf_mif
  import dpf_pkg::*;
#(
  parameter dpf_cfg_t Cfg       = DefaultCfg,
  parameter type      axi_req_t = dpf_pkg::axi_req_t,
  parameter type      axi_rsp_t = dpf_pkg::axi_rsp_t
) (
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       hist_rd_req_valid_i,
  input  mif_req_t   hist_rd_req_i,
  output logic       hist_rd_req_ready_o,
  output logic       hist_rdata_valid_o,
  output mif_rdata_t hist_rdata_o,
  input  logic       hist_wr_req_valid_i,
  input  mif_req_t   hist_wr_req_i,
  output logic       hist_wr_req_ready_o,
  input  logic       hist_wdata_valid_i,
  input  mif_wdata_t hist_wdata_i,
  output logic       hist_wdata_ready_o,
  output logic       hist_wrsp_valid_o,
  output mif_wrsp_t  hist_wrsp_o,
  input  logic       idx_rd_req_valid_i,
  input  mif_req_t   idx_rd_req_i,
  output logic       idx_rd_req_ready_o,
  output logic       idx_rdata_valid_o,
  output mif_rdata_t idx_rdata_o,
  input  logic       idx_wr_req_valid_i,
  input  mif_req_t   idx_wr_req_i,
  output logic       idx_wr_req_ready_o,
  input  logic       idx_wdata_valid_i,
  input  mif_wdata_t idx_wdata_i,
  output logic       idx_wdata_ready_o,
  output logic       idx_wrsp_valid_o,
  output mif_wrsp_t  idx_wrsp_o,
  output axi_req_t   axi_req_o,
  input  axi_rsp_t   axi_rsp_i,
  output mif_err_t   err_o,
  output err_cnt_t   err_cnt_o
);
endmodule
