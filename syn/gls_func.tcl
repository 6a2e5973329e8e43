# ============================================================================
# gls_func.tcl : Gate netlist with each cell as its Liberty function
# ============================================================================
# usage: yosys -c syn/gls_func.tcl -- NAME NETLIST LIB_DIR OUT_FILE
# Verilator takes this form of a netlist from syn/gls.tcl. Every standard
# cell instance is replaced by the logic and flops of its Liberty function,
# with no optimization, and the RAM macros stay instances of their models.

yosys -import

set name    [lindex $argv 0]
set netlist [lindex $argv 1]
set lib_dir [lindex $argv 2]
set out     [lindex $argv 3]

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------

foreach lib [lsort [glob $lib_dir/fakeram7_*.lib $lib_dir/fakeregfile_*.lib]] {
  read_liberty -lib $lib
}

# A cell without a function is left out here, so an instance of one fails
# the hierarchy check below
foreach group {AO INVBUF OA SEQ SIMPLE} {
  foreach lib [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*] {
    read_liberty -ignore_miss_func $lib
  }
}

# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------

read_verilog $netlist
hierarchy -check -top $name
flatten -noscopeinfo
select -assert-none t:*_ASAP7_75t_R
opt_clean -purge
tee -o [file rootname $out].stat stat
write_verilog -noattr $out
