# ============================================================================
# macro_align.tcl : macro pin edges on the M5 track grid
# ============================================================================

# The register-file macros carry 24 nm pins on M4 along one edge, with their
# own M4 obstruction and supply straps inside it. A V4 via on an M5 track
# that crosses the middle of a pin puts its 46 nm M4 pad past the pin towards
# those shapes. Each macro is therefore moved by under half an M5 pitch along
# x, so that a track lies on the outer edge of its pin column and the pad
# ends within the pin.

set block      [ord::get_db_block]
set m5_layer   [[ord::get_db_tech] findLayer M5]
set m5_grid    [$block findTrackGrid $m5_layer]
lassign [$m5_grid getGridPatternX 0] track_origin track_count track_pitch

# ----------------------------------------------------------------------------
# Pin edge per macro
# ----------------------------------------------------------------------------

proc macro_pin_edge {inst} {
  set box    [$inst getBBox]
  set left   [$box xMin]
  set right  [$box xMax]
  set pin_lo $right
  set pin_hi $left
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] in {POWER GROUND}} {
      continue
    }
    set pin_box [$iterm getBBox]
    set pin_lo  [expr {min($pin_lo, [$pin_box xMin])}]
    set pin_hi  [expr {max($pin_hi, [$pin_box xMax])}]
  }
  if {$pin_lo - $left <= $right - $pin_hi} {
    return $left
  }
  return $right
}

# ----------------------------------------------------------------------------
# Shift onto the nearest track
# ----------------------------------------------------------------------------

set moved 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set edge   [macro_pin_edge $inst]
  set offset [expr {($edge - $track_origin) % $track_pitch}]
  set shift  [expr {$offset <= $track_pitch / 2 ? -$offset : $track_pitch - $offset}]
  if {$shift == 0} {
    continue
  }
  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  incr moved
}
puts "macro_align: $moved macros moved onto the M5 track grid (pitch $track_pitch)"
