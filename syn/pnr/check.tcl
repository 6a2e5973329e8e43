# ============================================================================
# check.tcl : Figures of one routed unit at both corners
# ============================================================================
# Run by the flow's run target, whose environment names the result folders.
# It writes dpf_summary.txt to the reports folder, one figure a line.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  puts "check: $spef missing"
  exit 1
}
read_spef $spef

# ----------------------------------------------------------------------------
# Cells, macros and area
# ----------------------------------------------------------------------------

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]

set cells      0
set macros     0
set cell_area  0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area   [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[is_physical_only_master $master]
            || (![has_liberty_cell $master] && ![has_signal_pins $master])} {
    continue
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}

set core      [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------

# A net needs a route when it joins two pins or more
set routed   0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [lsearch {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}

# ----------------------------------------------------------------------------
# Timing per corner
# ----------------------------------------------------------------------------

proc slack_of {corner min_max} {
  set slack [sta::worst_slack -corner $corner $min_max]
  if {$slack > 1e29} {
    return unconstrained
  }
  return [format %.1f $slack]
}

set out [open $::env(REPORTS_DIR)/dpf_summary.txt w]
puts $out [format "%-28s %s" "Cells"              $cells]
puts $out [format "%-28s %.1f" "Cell area/um2"     $cell_area]
puts $out [format "%-28s %s" "Macros"             $macros]
puts $out [format "%-28s %.1f" "Macro area/um2"    $macro_area]
puts $out [format "%-28s %.1f" "Core area/um2"     $core_area]
puts $out [format "%-28s %s" "Routed nets"        $routed]
puts $out [format "%-28s %s" "Unrouted nets"      $unrouted]
foreach corner $::env(CORNERS) {
  puts $out [format "%-28s %s" "$corner setup slack/ps" [slack_of $corner -max]]
  puts $out [format "%-28s %.1f" "$corner setup TNS/ps" \
    [sta::total_negative_slack -corner $corner -max]]
  puts $out [format "%-28s %s" "$corner hold slack/ps" [slack_of $corner -min]]
  puts $out [format "%-28s %.1f" "$corner hold TNS/ps" \
    [sta::total_negative_slack -corner $corner -min]]
}
close $out

# Worst paths of each corner, for reading
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -scenes $corner -fields {slew capacitance fanout} \
    -digits 1 > $::env(REPORTS_DIR)/dpf_${corner}_setup.txt
  report_checks -path_delay min -scenes $corner -fields {slew capacitance fanout} \
    -digits 1 > $::env(REPORTS_DIR)/dpf_${corner}_hold.txt
}
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $::env(REPORTS_DIR)/dpf_drv.txt
exit 0
