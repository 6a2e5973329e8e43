# ============================================================================
# synth.tcl : Map one unit or the top level to ASAP7 cells
# ============================================================================
# usage: yosys -c syn/synth.tcl -- UNIT OUT_DIR LIB_DIR FILE...
# UNIT dpf_build maps the top level of the default build, with the units in
# DPF_UNITS left as black boxes for the unit netlists to fill. A unit named as
# the parent in DPF_SUBUNITS (sub-unit:parent:instances ...) likewise leaves
# its sub-units as black boxes.

yosys -import

set unit    [lindex $argv 0]
set out     [lindex $argv 1]
set lib_dir [lindex $argv 2]
set files   [lrange $argv 3 end]
set is_top  [expr {$unit eq "dpf_build"}]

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
set slang_args {-D SYNTHESIS -D DPF_ASAP7_RAM --keep-hierarchy --ignore-assertions
  --unroll-limit=100000}
if {$is_top} {
  read_slang {*}$slang_args -G Build=0 --top dpf_build {*}$files
} else {
  read_slang {*}$slang_args --top $unit {*}$files
}
hierarchy -check -top $unit

# Units as black boxes
# slang names every instance's module after its path, so the sixteen prefetch
# buffers and recorders are sixteen modules each here. Every instance links to
# the one netlist of its unit at default parameters. The buffers differ only
# in CoreId, which selects one bit of the snoop mask, so the timing is that of
# the instance itself. Sub-units are boxed the same way inside their parent,
# so that each is mapped once and not once per instance.
set boxed {}
if {$is_top} {
  set boxed $::env(DPF_UNITS)
} elseif {[info exists ::env(DPF_SUBUNITS)]} {
  foreach entry $::env(DPF_SUBUNITS) {
    lassign [split $entry ":"] name parent
    if {$parent eq $unit} {
      lappend boxed $name
    }
  }
}
set unit_modules {}
foreach name $boxed {
  set modules [tee -q -s result.string select -list-mod "${name}\$*"]
  if {[llength $modules] == 0} {
    puts "synth: $name is not instantiated in $unit"
    exit 1
  }
  blackbox "${name}\$*"
  foreach module $modules {
    lappend unit_modules $module $name
  }
}
if {[llength $boxed]} {
  hierarchy -top $unit
}

# The first-set helper is flattened into its parent, because ABC maps a kept
# module without the arrival times at its pins and deepens its tree
setattr -mod -set keep_hierarchy 1 *
setattr -mod -unset keep_hierarchy dpf_first_set*
flatten

# Carry chains map to Kogge-Stone prefix trees, as in the OpenROAD flow, where
# the default map would ripple
synth -top $unit -noabc -extra-map $::env(DPF_LCU_MAP)
opt -purge
tee -q -o $out/stat_generic.txt stat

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

# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------

# Empty modules with each unit's ports stand in for a unit that has no netlist
if {[llength $boxed]} {
  select -none
  select {*}[lmap name $boxed {string cat "=" $name "\$*"}]
  write_verilog -noattr -blackboxes -selected $out/ports.v
  select -clear
  foreach {module name} $unit_modules {
    chtype -map $module $name
  }
}

write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
