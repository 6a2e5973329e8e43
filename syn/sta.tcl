# ============================================================================
# sta.tcl : Slow-corner timing and size of the synthesized netlist
# ============================================================================
# usage: sta -no_splash -exit syn/sta.tcl
# environment: DPF_TOP, DPF_NETLIST, DPF_LIBS, DPF_SDC, DPF_OUT, DPF_PATHS

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

foreach var {DPF_TOP DPF_NETLIST DPF_LIBS DPF_SDC DPF_OUT DPF_PATHS} {
  if {![info exists ::env($var)] || $::env($var) eq ""} {
    puts "sta: $var is not set"
    exit 1
  }
}
set out $::env(DPF_OUT)
set path_count $::env(DPF_PATHS)

foreach lib $::env(DPF_LIBS) {
  read_liberty $lib
}
read_verilog $::env(DPF_NETLIST)
if {![link_design $::env(DPF_TOP)]} {
  puts "sta: $::env(DPF_TOP) does not link"
  exit 1
}

set ::env(DPF_TIME_DATA_ONLY) 1
read_sdc $::env(DPF_SDC)

# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------

# Sub-unit of a cell: generate scopes, then the first u_ scope
proc unit_of {name} {
  set unit $::env(DPF_TOP)
  foreach token [split [string map {\\ ""} $name] "/."] {
    if {[string match g_* $token]} {
      append unit "/" $token
    } elseif {[string match u_* $token]} {
      return "$unit/$token"
    } else {
      break
    }
  }
  return $unit
}

source [file join [file dirname [info script]] sta_common.tcl]

# ----------------------------------------------------------------------------
# Cells, area and macros
# ----------------------------------------------------------------------------

set cell_count 0
set area 0.0
array set lib_area {}
array set macro_count {}
foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set ref [get_property $cell ref_name]
  if {![info exists lib_area($ref)]} {
    set lib_area($ref) [get_property [get_lib_cells -of_objects $cell] area]
  }
  set area [expr {$area + $lib_area($ref)}]
  incr cell_count
  if {[string match fake* $ref]} {
    incr macro_count($ref)
  }
}
if {$cell_count == 0} {
  puts "sta: the netlist holds no cells"
  exit 1
}

# ----------------------------------------------------------------------------
# Setup timing
# ----------------------------------------------------------------------------

report_checks -path_delay max -format full_clock_expanded -fields {fanout cap slew} \
  -digits 1 > $out/worst_path.txt
set worst_slack [sta::worst_slack -max]
set total_negative [sta::total_negative_slack -max]

# Worst paths, one per endpoint
set file [open $out/paths.txt w]
puts $file [format "%-4s %9s  %-60s %-60s %s" Rank "Slack/ps" Startpoint Endpoint Units]
set rank 0
foreach path_end [find_timing_paths -path_delay max -group_path_count $path_count \
                    -endpoint_path_count 1 -sort_by_slack] {
  incr rank
  set path [$path_end path]
  set start [get_full_name [[$path start_path] pin]]
  set end [get_full_name [$path_end pin]]
  set pins {}
  foreach pin [lreverse [$path pins]] {
    lappend pins [get_full_name $pin]
  }
  set units {}
  foreach pin [lrange $pins [lsearch -exact $pins $start] end] {
    set unit [unit_of [instance_of $pin]]
    if {[lindex $units end] ne $unit} {
      lappend units $unit
    }
  }
  puts $file [format "%-4d %9s  %-60s %-60s %s" $rank [picoseconds [$path_end slack]] $start $end \
    [join $units " > "]]
}
close $file
if {$rank == 0} {
  puts "sta: no constrained path found"
  exit 1
}

# Worst slack and failing endpoints per unit
array set unit_slack {}
array set unit_fail {}
array set unit_ends {}
set failing 0
foreach path_end [find_timing_paths -path_delay max -group_path_count 10000000 \
                    -endpoint_path_count 1 -slack_max 1e30] {
  set end [get_full_name [$path_end pin]]
  set unit [unit_of [instance_of $end]]
  set slack [$path_end slack]
  if {![info exists unit_slack($unit)] || $slack < $unit_slack($unit)} {
    set unit_slack($unit) $slack
  }
  incr unit_ends($unit)
  if {$slack < 0} {
    incr unit_fail($unit)
    incr failing
  }
}
set file [open $out/units.txt w]
puts $file [format "%-44s %9s %9s %9s" Unit "Slack/ps" Endpoints Failing]
foreach unit [lsort [array names unit_slack]] {
  set fails [expr {[info exists unit_fail($unit)] ? $unit_fail($unit) : 0}]
  puts $file [format "%-44s %9s %9d %9d" $unit [picoseconds $unit_slack($unit)] \
    $unit_ends($unit) $fails]
}
close $file

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

set file [open $out/summary.txt w]
puts $file [format "%-28s %s" "Netlist" $::env(DPF_NETLIST)]
puts $file [format "%-28s %s" "Corner" "WC (slow), no wire parasitics"]
puts $file [format "%-28s %s" "Clock period/ps" [get_property [get_clocks clk] period]]
puts $file [format "%-28s %d" "Cells" $cell_count]
puts $file [format "%-28s %.1f" "Area/um2" $area]
puts $file [format "%-28s %s" "Worst setup slack/ps" [format "%.1f" $worst_slack]]
puts $file [format "%-28s %s" "Total negative slack/ps" [format "%.1f" $total_negative]]
puts $file [format "%-28s %d" "Failing endpoints" $failing]
puts $file [format "%-28s %s" "Checks" "setup on data pins, no reset recovery or removal"]
set macros 0
foreach ref [lsort [array names macro_count]] {
  puts $file [format "%-28s %d" "Macro $ref" $macro_count($ref)]
  incr macros $macro_count($ref)
}
puts $file [format "%-28s %d" "Macros" $macros]
close $file
