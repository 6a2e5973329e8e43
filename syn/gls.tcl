# ============================================================================
# gls.tcl : Map one build to ASAP7 cells for gate-level simulation
# ============================================================================
# usage: yosys -c syn/gls.tcl -- BUILD OUT_DIR LIB_DIR FILE...

yosys -import

set build   [lindex $argv 0]
set out     [lindex $argv 1]
set lib_dir [lindex $argv 2]
set files   [lrange $argv 3 end]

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

# Every instance keeps its own module, so that ABC maps many small modules in
# place of one flat design
read_slang -D SYNTHESIS -D DPF_ASAP7_RAM --keep-hierarchy --ignore-assertions --unroll-limit=100000 \
  -G Build=$build --top dpf_build {*}$files
hierarchy -check -top dpf_build

synth -top dpf_build -noabc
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

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

check -assert -mapped
tee -o $out/stat.txt stat -top dpf_build {*}$lib_args

# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------

write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
