// ============================================================================
// tb_csr.sv : Register block and throttle unit testbench top
// ============================================================================

// The build is chosen at run time with +CFG=default or +CFG=small, and the
// other environment stays idle.
module tb_csr;

  import dpf_pkg::*;

  tb_csr_env #(
    .Cfg    (DefaultCfg),
    .EnvName("default")
  ) u_default ();

  tb_csr_env #(
    .Cfg    (SmallCfg),
    .EnvName("small")
  ) u_small ();

endmodule
