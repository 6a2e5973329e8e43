# ============================================================================
# block.tcl : Slow-corner timing of the whole linked block
# ============================================================================
# usage: sta -no_splash -exit syn/block.tcl
# environment: DPF_TOP, DPF_TOP_NETLIST, DPF_NETLISTS, DPF_UNITS, DPF_CENSUS,
#              DPF_LIBS, DPF_SDC, DPF_OUT, DPF_PATHS

foreach var {DPF_TOP DPF_TOP_NETLIST DPF_NETLISTS DPF_UNITS DPF_CENSUS DPF_LIBS DPF_SDC DPF_OUT
             DPF_PATHS} {
  if {![info exists ::env($var)] || $::env($var) eq ""} {
    puts "block: $var is not set"
    exit 1
  }
}
set out        $::env(DPF_OUT)
set path_count $::env(DPF_PATHS)
set unit_names $::env(DPF_UNITS)
set started    [clock seconds]
set steps      {}

proc step_done {name} {
  global started steps
  set now [clock seconds]
  lappend steps $name [expr {$now - $started}]
  set started $now
  puts "block: $name done"
}

proc fail {message} {
  puts "block: $message"
  exit 1
}

proc clean {name} {
  return [string map {\\ ""} [string trim $name]]
}

# ----------------------------------------------------------------------------
# Unit instances and the top level's own cells
# ----------------------------------------------------------------------------

set file [open $::env(DPF_TOP_NETLIST)]
set module ""
array set children {}
while {[gets $file line] >= 0} {
  if {[regexp {^module\s+(\S+?)\s*\(} $line -> name]} {
    set module [clean $name]
    set children($module) {}
  } elseif {$module ne "" && [regexp {^  (\S+)\s+(\S+)\s*\($} $line -> type name]} {
    lappend children($module) [clean $type] [clean $name]
  }
}
close $file

# Walk from the top module down to the unit instances, whose paths prefix the
# names of every cell below them
array set unit_of_path {}
set top_cells {}
proc walk {module prefix} {
  global children unit_names unit_of_path top_cells
  foreach {type name} $children($module) {
    set path [expr {$prefix eq "" ? $name : "$prefix/$name"}]
    if {[lsearch -exact $unit_names $type] >= 0} {
      set unit_of_path($path) $type
    } elseif {[info exists children($type)]} {
      walk $type $path
    } else {
      lappend top_cells $type
    }
  }
}
if {![info exists children($::env(DPF_TOP))]} {
  fail "$::env(DPF_TOP) not found in $::env(DPF_TOP_NETLIST)"
}
walk $::env(DPF_TOP) ""
if {[array size unit_of_path] == 0} {
  fail "no unit instance found in $::env(DPF_TOP_NETLIST)"
}

# Label of a unit instance, with the core number where there is one per core
array set label_of_path {}
array set instance_count {}
foreach path [array names unit_of_path] {
  incr instance_count($unit_of_path($path))
}
foreach path [array names unit_of_path] {
  set unit $unit_of_path($path)
  if {$instance_count($unit) > 1 && [regexp {\[(\d+)\][^/]*$} $path -> index]} {
    set label_of_path($path) "$unit\[$index\]"
  } else {
    set label_of_path($path) $unit
  }
}

# Unit instance path of a hierarchical cell name, or "" for the top level
proc unit_path {name} {
  global unit_of_path
  set path ""
  foreach token [lrange [split [clean $name] "/"] 0 end-1] {
    set path [expr {$path eq "" ? $token : "$path/$token"}]
    if {[info exists unit_of_path($path)]} {
      return $path
    }
  }
  return ""
}

source [file join [file dirname [info script]] sta_common.tcl]

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

foreach lib $::env(DPF_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(DPF_NETLISTS) {
  read_verilog $netlist
}
if {![link_design $::env(DPF_TOP)]} {
  fail "$::env(DPF_TOP) does not link"
}
set ::env(DPF_TIME_DATA_ONLY) 1
read_sdc $::env(DPF_SDC)
step_done link

# ----------------------------------------------------------------------------
# Setup timing
# ----------------------------------------------------------------------------

report_checks -path_delay max -format full_clock_expanded -fields {fanout cap slew} \
  -digits 1 > $out/worst_path.txt
set worst_slack    [sta::worst_slack -max]
set total_negative [sta::total_negative_slack -max]
set failing        [sta::endpoint_violation_count max]
set slew_failing   [sta::max_slew_violation_count]
set cap_failing    [sta::max_capacitance_violation_count]
report_check_types -max_slew -max_capacitance -violators -digits 1 > $out/slew_cap.txt
step_done timing

# Units along a path
proc units_along {pins} {
  global label_of_path
  set units {}
  foreach pin $pins {
    if {[instance_of $pin] eq ""} {
      continue
    }
    set path [unit_path $pin]
    set unit [expr {$path eq "" ? "top" : $label_of_path($path)}]
    if {[lindex $units end] ne $unit} {
      lappend units $unit
    }
  }
  return $units
}

# Worst paths, one per endpoint
set file [open $out/paths.txt w]
puts $file [format "%-4s %9s %9s  %-64s %-64s %s" Rank "Slack/ps" "Delay/ps" Startpoint Endpoint \
  Units]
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
  set pins [lrange $pins [lsearch -exact $pins $start] end]
  puts $file [format "%-4d %9s %9s  %-64s %-64s %s" $rank [picoseconds [$path_end slack]] \
    [picoseconds [$path_end data_arrival_time]] [clean $start] [clean $end] \
    [join [units_along $pins] " > "]]
}
close $file
if {$rank == 0} {
  fail "no constrained path found"
}
report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out/paths_full.txt

# Endpoints per unit instance
array set unit_slack {}
array set unit_ends {}
array set unit_fail {}
set counted_failing 0
foreach pin [sta::endpoints] {
  set slack [sta::endpoint_slack $pin clk max]
  if {$slack > 1e20} {
    continue
  }
  set path [unit_path [get_full_name $pin]]
  if {![info exists unit_slack($path)] || $slack < $unit_slack($path)} {
    set unit_slack($path) $slack
  }
  incr unit_ends($path)
  if {$slack < 0} {
    incr unit_fail($path)
    incr counted_failing
  }
}
if {$counted_failing != $failing} {
  fail "failing endpoints counted per unit ($counted_failing) differ from the total ($failing)"
}
step_done endpoints

# ----------------------------------------------------------------------------
# Cells, flops, area and macros
# ----------------------------------------------------------------------------

# Each unit netlist's own census, after buffering, counted once per instance
array set census {}
foreach {unit file_name} $::env(DPF_CENSUS) {
  set file [open $file_name]
  while {[gets $file line] >= 0} {
    set key [string trim [string range $line 0 31]]
    set census($unit,$key) [string trim [string range $line 33 end]]
  }
  close $file
  foreach key {Cells Flops Area/um2} {
    if {![info exists census($unit,$key)] || ![string is double -strict $census($unit,$key)]} {
      fail "$key not found in $file_name"
    }
  }
}

# The top level's own cells, from its netlist
set cells 0
set flops 0
set area 0.0
foreach type $top_cells {
  set lib_cell [get_lib_cells -quiet */$type]
  if {[llength $lib_cell] == 0} {
    fail "no Liberty cell for $type in the top level"
  }
  incr cells
  set area [expr {$area + [get_property [lindex $lib_cell 0] area]}]
  if {[regexp {^(DFF|ASYNC_DFF|DHL|DLL)} $type]} {
    incr flops
  }
}
set census(top,Cells) $cells
set census(top,Flops) $flops
set census(top,Area/um2) $area

proc value {name key} {
  upvar $name table
  return [expr {[info exists table($key)] ? $table($key) : 0}]
}

set rows {}
foreach unit $unit_names {
  lappend rows $unit [lmap path [array names unit_of_path] {
    expr {$unit_of_path($path) eq $unit ? $path : [continue]}
  }]
}
lappend rows top [list ""]

set file [open $out/units.txt w]
puts $file [format "%-10s %9s %10s %9s %12s %9s %9s %9s  %s" Unit Instances Cells Flops Area/um2 \
  "Slack/ps" Endpoints Failing Macros]
set total_cells 0
set total_flops 0
set total_area  0.0
set total_ends  0
array set total_macros {}
foreach {unit paths} $rows {
  set count [llength $paths]
  if {![info exists census($unit,Cells)]} {
    fail "no census of $unit"
  }
  set cells [expr {$count * $census($unit,Cells)}]
  set flops [expr {$count * $census($unit,Flops)}]
  set area [expr {$count * $census($unit,Area/um2)}]
  set ends 0
  set fails 0
  set slack ""
  foreach path $paths {
    incr ends [value unit_ends $path]
    incr fails [value unit_fail $path]
    if {[info exists unit_slack($path)] && ($slack eq "" || $unit_slack($path) < $slack)} {
      set slack $unit_slack($path)
    }
  }
  set macro_text {}
  foreach key [lsort [array names census "$unit,Macro *"]] {
    set ref [lindex [split $key " "] 1]
    set macros [expr {$count * $census($key)}]
    lappend macro_text "$ref x$macros"
    incr total_macros($ref) $macros
  }
  incr total_cells $cells
  incr total_flops $flops
  incr total_ends $ends
  set total_area [expr {$total_area + $area}]
  puts $file [format "%-10s %9d %10d %9d %12.1f %9s %9d %9d  %s" $unit $count $cells $flops $area \
    [expr {$slack eq "" ? "-" : [format "%.1f" $slack]}] $ends $fails \
    [expr {[llength $macro_text] ? [join $macro_text ", "] : "-"}]]
}
set macro_text {}
set macro_total 0
foreach ref [lsort [array names total_macros]] {
  lappend macro_text "$ref x$total_macros($ref)"
  incr macro_total $total_macros($ref)
}
puts $file [format "%-10s %9s %10d %9d %12.1f %9.1f %9d %9d  %s" total - $total_cells $total_flops \
  $total_area $worst_slack $total_ends $failing [join $macro_text ", "]]
close $file

# Every linked cell is in exactly one row
set linked_cells [sta::network_leaf_instance_count]
if {$linked_cells != $total_cells} {
  fail "the unit table holds $total_cells cells of the $linked_cells linked"
}

set file [open $out/summary.txt w]
puts $file [format "%-32s %s" "Top" $::env(DPF_TOP)]
puts $file [format "%-32s %s" "Corner" "slow (SS Liberty), setup"]
puts $file [format "%-32s %s" "Placement" "none"]
puts $file [format "%-32s %s" "Wire parasitics" "none, pin loads only"]
puts $file [format "%-32s %s" "Clock period/ps" [get_property [get_clocks clk] period]]
puts $file [format "%-32s %d" "Cells" $total_cells]
puts $file [format "%-32s %d" "Flops" $total_flops]
puts $file [format "%-32s %.1f" "Area/um2" $total_area]
puts $file [format "%-32s %d" "Macros" $macro_total]
puts $file [format "%-32s %.1f" "Worst setup slack/ps" $worst_slack]
puts $file [format "%-32s %.1f" "Total negative slack/ps" $total_negative]
puts $file [format "%-32s %d" "Failing endpoints" $failing]
puts $file [format "%-32s %d" "Endpoints" $total_ends]
puts $file [format "%-32s %d" "Slew violations" $slew_failing]
puts $file [format "%-32s %d" "Cap violations" $cap_failing]
puts $file [format "%-32s %s" "Checks" "setup on data pins, no reset recovery or removal"]
foreach {name seconds} $steps {
  puts $file [format "%-32s %d" "Step $name/s" $seconds]
}
close $file
