# ============================================================================
# macros.tcl : Register-file tiles in rows at the core centre
# ============================================================================
# Sourced by the flow's macro placement step in place of the macro placer,
# which pushes the tiles of a small unit against the die edge, where their
# obstructions on M1 to M4 cut off the port pins behind them. Every tile is
# placed unflipped, so its pins face the gap to its left neighbour.

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]
set core  [$block getCoreArea]
set row   [lindex [$block getRows] 0]
set site  [$row getSite]

set gap        8.0
set fill_width 0.8

# ----------------------------------------------------------------------------
# Tiles and grid
# ----------------------------------------------------------------------------

set tiles {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend tiles [list [$inst getName] $inst]
  }
}
set tiles [lsort -index 0 $tiles]
set count [llength $tiles]

set master [[lindex $tiles 0 1] getMaster]
set width  [expr {double([$master getWidth]) / $dbu}]
set height [expr {double([$master getHeight]) / $dbu}]

set core_x [expr {double([$core xMin]) / $dbu}]
set core_y [expr {double([$core yMin]) / $dbu}]
set core_w [expr {double([$core dx]) / $dbu}]
set core_h [expr {double([$core dy]) / $dbu}]

set per_row [expr {max(1, int(($fill_width * $core_w + $gap) / ($width + $gap)))}]
set rows    [expr {($count + $per_row - 1) / $per_row}]
set block_h [expr {$rows * $height + ($rows - 1) * $gap}]

set site_w [expr {double([$site getWidth]) / $dbu}]
set row_h  [expr {double([$site getHeight]) / $dbu}]

proc snap {value origin step} {
  return [expr {$origin + round(($value - $origin) / $step) * $step}]
}

# ----------------------------------------------------------------------------
# Placement
# ----------------------------------------------------------------------------

for {set index 0} {$index < $count} {incr index} {
  set line   [expr {$index / $per_row}]
  set column [expr {$index % $per_row}]
  set in_row [expr {min($per_row, $count - $line * $per_row)}]
  set row_w  [expr {$in_row * $width + ($in_row - 1) * $gap}]

  set x [expr {$core_x + ($core_w - $row_w) / 2 + $column * ($width + $gap)}]
  set y [expr {$core_y + ($core_h - $block_h) / 2 + $line * ($height + $gap)}]
  set x [snap $x $core_x $site_w]
  set y [snap $y $core_y $row_h]

  place_macro -macro_name [lindex $tiles $index 0] -location [list $x $y] -orientation R0
}
