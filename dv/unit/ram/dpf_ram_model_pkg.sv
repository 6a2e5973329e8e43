// ============================================================================
// dpf_ram_model_pkg.sv : Instance counts of the macro models
// ============================================================================

package dpf_ram_model_pkg;

  // Macro kinds
  typedef enum int {
    Regfile32x46  = 0,
    Regfile64x64  = 1,
    Regfile128x64 = 2,
    MacroKinds    = 3
  } macro_kind_e;

  int instances[MacroKinds];

endpackage
