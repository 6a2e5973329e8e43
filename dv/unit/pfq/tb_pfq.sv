// ============================================================================
// tb_pfq.sv : Prefetch arbiter unit testbench top
// ============================================================================

// The build is chosen at run time with +CFG=default or +CFG=small, and the
// other environment stays idle.
module tb_pfq;

  import dpf_pkg::*;

  tb_pfq_env #(
    .Cfg    (DefaultCfg),
    .EnvName("default")
  ) u_default ();

  tb_pfq_env #(
    .Cfg    (SmallCfg),
    .EnvName("small")
  ) u_small ();

endmodule
