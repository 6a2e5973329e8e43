// ============================================================================
// tb_pfq.sv : Prefetch arbiter unit testbench top
// ============================================================================

module tb_pfq;

  import dpf_pkg::*;

  // One build runs, chosen by +CFG=default or +CFG=small, and the other stays
  // idle.
  tb_pfq_env #(
    .Cfg    (DefaultCfg),
    .EnvName("default")
  ) u_default ();

  tb_pfq_env #(
    .Cfg    (SmallCfg),
    .EnvName("small")
  ) u_small ();

endmodule
