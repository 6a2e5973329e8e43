// ============================================================================
// lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// Package maxima are kept for every build, and the smaller builds leave some unused
lint_off -rule UNUSEDPARAM -file "*dpf_pkg.sv"
