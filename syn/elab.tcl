# ============================================================================
# elab.tcl : Yosys elaboration check of one shipped build
# ============================================================================
# usage: yosys -c syn/elab.tcl -- BUILD FILE...

yosys -import

set build [lindex $argv 0]
set files [lrange $argv 1 end]

yosys read_slang -D SYNTHESIS -G Build=$build --top dpf_build {*}$files
yosys hierarchy -check -top dpf_build
yosys proc

# No latch anywhere
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

yosys opt_clean
# Multiple drivers, undriven nets and combinational loops are errors
yosys check -assert -noinit
