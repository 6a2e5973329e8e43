# ============================================================================
# gls.tcl : Map one unit to ASAP7 cells for gate-level simulation
# ============================================================================
# usage: yosys -c syn/gls.tcl -- UNIT NAME OUT_DIR LIB_DIR "PARAMS" FILE...
# PARAMS holds name and value pairs for the unit's parameters. The netlist is
# written flat, as one module called NAME.

yosys -import

set unit    [lindex $argv 0]
set name    [lindex $argv 1]
set out     [lindex $argv 2]
set lib_dir [lindex $argv 3]
set params  [lindex $argv 4]
set files   [lrange $argv 5 end]

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------

set macro_libs [lsort [glob $lib_dir/fakeram7_*.lib $lib_dir/fakeregfile_*.lib]]
set cell_libs  {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  lappend cell_libs {*}[glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
set seq_lib    [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]

foreach lib [concat $cell_libs $macro_libs] {
  read_liberty -lib $lib
}

set lib_args {}
foreach lib [concat $cell_libs $macro_libs] {
  lappend lib_args -liberty $lib
}
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}

# ----------------------------------------------------------------------------
# Generic synthesis
# ----------------------------------------------------------------------------

set param_args {}
foreach {key value} $params {
  lappend param_args -G $key=$value
}

# Every instance keeps its own module until the netlist is written, so that
# ABC maps many small modules in place of one flat design
read_slang -D SYNTHESIS -D DPF_ASAP7_RAM --keep-hierarchy --ignore-assertions --unroll-limit=100000 \
  {*}$param_args --top $unit {*}$files
hierarchy -check -top $unit

synth -top $unit -noabc
opt -purge
tee -q -o $out/stat_generic.txt stat

# ----------------------------------------------------------------------------
# Mapping
# ----------------------------------------------------------------------------

dfflibmap -liberty $seq_lib {*}$dont_use
opt

# Undriven bits become constants here, as they would on silicon, so the
# simulation starts from X only in the flops
setundef -zero

# A plain structural map, because this netlist is simulated and not timed
abc -script {+strash;map} {*}$lib_args {*}$dont_use

# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------

# Flat, so that no sub-module of the unit meets its RTL namesake in the
# top-level build
flatten
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

check -assert -mapped
yosys rename $unit $name
tee -o $out/stat.txt stat -top $name {*}$lib_args

write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
