// ============================================================================
// lint.vlt : Verilator lint waivers, each with its reason
// ============================================================================

`verilator_config

// Package maxima are kept for every build, and the smaller builds leave some unused
lint_off -rule UNUSEDPARAM -file "*dpf_pkg.sv"

// The configuration helpers each read one field of the configuration struct
lint_off -rule UNUSEDSIGNAL -file "*dpf_pkg.sv"

// Every buffer produces the same snoop acknowledge, and instance 0 drives the port
lint_off -rule UNUSEDSIGNAL -file "*dpf_top.sv" -match "*snoop_ack*"

// The synchronizer output is the block reset and also the end of its own flop chain
lint_off -rule SYNCASYNCNET -file "*dpf_sync_reset.sv"

// The flop limit is read only where the macro wrappers are built
lint_off -rule UNUSEDPARAM -file "*dpf_ram_pkg.sv" -match "*FlopMaxBits*"

// The diagonal of the stream cores' credit age order is never read, and with
// one context per core the whole matrix is its diagonal
lint_off -rule UNUSEDSIGNAL -file "*dpf_str_core.sv" -match "*older_q*"

// The buffer's bank flags ride with the lookup for the arbiter alone, and the
// stream cores read only the lookup fields
lint_off -rule UNUSEDSIGNAL -file "*dpf_str_core.sv" -match "*'lookup_i'[1:0]*"
