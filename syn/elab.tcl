# ============================================================================
# elab.tcl : Yosys elaboration check of one shipped build
# ============================================================================
# usage: yosys -c syn/elab.tcl -- BUILD FILE...

yosys -import

set build [lindex $argv 0]
set files [lrange $argv 1 end]

# The update queue's age matrix unrolls past slang's default limit at 16 entries
yosys read_slang -D SYNTHESIS --unroll-limit=100000 -G Build=$build --top dpf_build {*}$files
yosys hierarchy -check -top dpf_build
yosys proc

# No latch anywhere
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr

yosys opt_clean
# Multiple drivers, undriven nets and combinational loops are errors
yosys check -assert -noinit
