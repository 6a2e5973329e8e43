# ============================================================================
# buffer.tcl : Buffer the high-fanout nets of one unit netlist
# ============================================================================
# usage: openroad -no_splash -exit syn/buffer.tcl
# environment: DPF_TOP, DPF_NETLIST, DPF_LEFS, DPF_LIBS, DPF_SDC, DPF_OUT
# DPF_NETLIST lists the netlists of the unit and of its sub-units.

foreach var {DPF_TOP DPF_NETLIST DPF_LEFS DPF_LIBS DPF_SDC DPF_OUT} {
  if {![info exists ::env($var)] || $::env($var) eq ""} {
    puts "buffer: $var is not set"
    exit 1
  }
}
set out $::env(DPF_OUT)

foreach lef $::env(DPF_LEFS) {
  read_lef $lef
}
foreach lib $::env(DPF_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(DPF_NETLIST) {
  read_verilog $netlist
}
link_design $::env(DPF_TOP)
set block [ord::get_db_block]
if {$block eq "NULL" || $block eq ""} {
  puts "buffer: $::env(DPF_TOP) does not link"
  exit 1
}
set ::env(DPF_TIME_DATA_ONLY) 1
read_sdc $::env(DPF_SDC)
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# ----------------------------------------------------------------------------
# Census
# ----------------------------------------------------------------------------

array set master_area {}
proc census {block} {
  global master_area
  set cells 0
  set flops 0
  set area 0.0
  array set macros {}
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    set ref [$master getName]
    if {![info exists master_area($ref)]} {
      set lib_cell [get_lib_cells -quiet */$ref]
      if {[llength $lib_cell] == 0} {
        puts "buffer: no Liberty cell for $ref"
        exit 1
      }
      set master_area($ref) [get_property [lindex $lib_cell 0] area]
    }
    incr cells
    set area [expr {$area + $master_area($ref)}]
    if {[$master isBlock]} {
      incr macros($ref)
    } elseif {[regexp {^(DFF|ASYNC_DFF|DHL|DLL)} $ref]} {
      incr flops
    }
  }
  return [list $cells $flops $area [array get macros]]
}

lassign [census $block] cells_before flops area_before macro_list

# ----------------------------------------------------------------------------
# Buffering
# ----------------------------------------------------------------------------

# Every input port gets a buffer of its own, because the resizer leaves nets
# driven by a port alone, and in the block these ports are driven by the
# neighbouring unit's cells. Without placement every wire is empty, so the
# resizer sizes buffer trees by fan-out and pin load alone.
set slew_before [sta::max_slew_violation_count]
set cap_before  [sta::max_capacitance_violation_count]
buffer_ports -inputs
repair_design -pre_placement
set slew_after [sta::max_slew_violation_count]
set cap_after  [sta::max_capacitance_violation_count]

lassign [census $block] cells_after flops_after area_after
write_verilog $out/netlist.v

set file [open $out/census.txt w]
puts $file [format "%-32s %d" "Cells" $cells_after]
puts $file [format "%-32s %d" "Cells before buffering" $cells_before]
puts $file [format "%-32s %d" "Flops" $flops_after]
puts $file [format "%-32s %.1f" "Area/um2" $area_after]
puts $file [format "%-32s %.1f" "Area before buffering/um2" $area_before]
puts $file [format "%-32s %d %d" "Slew violations before after" $slew_before $slew_after]
puts $file [format "%-32s %d %d" "Cap violations before after" $cap_before $cap_after]
array set macros $macro_list
foreach ref [lsort [array names macros]] {
  puts $file [format "%-32s %d" "Macro $ref" $macros($ref)]
}
close $file
