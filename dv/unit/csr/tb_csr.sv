// ============================================================================
// tb_csr.sv : Register block and throttle unit testbench top
// ============================================================================

module tb_csr;

  import dpf_pkg::*;

  // One build runs, chosen by +CFG=default or +CFG=small, and the other stays
  // idle.
  tb_csr_env #(
    .Cfg    (DefaultCfg),
    .EnvName("default")
  ) u_default ();

  tb_csr_env #(
    .Cfg    (SmallCfg),
    .EnvName("small")
  ) u_small ();

endmodule
