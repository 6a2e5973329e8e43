// ============================================================================
// tb_idx_one.sv : Index cache testbench at one stream context per core
// ============================================================================

module tb_idx_one;

  tb_idx #(.Cfg(dpf_pkg::WideCfg)) u_tb ();

endmodule
