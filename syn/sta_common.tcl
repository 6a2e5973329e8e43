# ============================================================================
# sta_common.tcl : Helpers shared by the timing scripts
# ============================================================================

# Instance path of a pin, or "" for a top-level port
proc instance_of {pin_name} {
  set cut [string last "/" $pin_name]
  if {$cut < 0} {
    return ""
  }
  return [string range $pin_name 0 [expr {$cut - 1}]]
}

proc picoseconds {seconds} {
  return [format "%.1f" [expr {$seconds * 1e12}]]
}
