# ============================================================================
# synth.tcl : Map one unit of the default build to ASAP7 cells
# ============================================================================
# usage: yosys -c syn/synth.tcl -- UNIT OUT_DIR LIB_DIR FILE...

yosys -import

set unit    [lindex $argv 0]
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

# Cell ports must be known for the final check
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

# The update queue's age matrix unrolls past slang's default limit at 16 entries
# Every instance keeps its own module, so that ABC maps many small modules in
# place of one flat unit of several hundred thousand cells
read_slang -D SYNTHESIS -D DPF_ASAP7_RAM --keep-hierarchy --ignore-assertions \
  --unroll-limit=100000 --top $unit {*}$files
hierarchy -check -top $unit
# Carry chains map to Kogge-Stone prefix trees, as in the OpenROAD flow, where
# the default map would ripple
synth -top $unit -noabc -extra-map $::env(DPF_LCU_MAP)
opt -purge

# ----------------------------------------------------------------------------
# Mapping
# ----------------------------------------------------------------------------

dfflibmap -liberty $seq_lib {*}$dont_use
opt
setundef -zero

set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

# The area script, because the delay script's resynthesis rounds run for hours
# on the combiner and the arbiter
abc -script $::env(DPF_ABC_SCRIPT) {*}$lib_args {*}$dont_use -constr $out/abc.constr -D 2500

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

check -assert -mapped
tee -o $out/stat.txt stat -top $unit {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
