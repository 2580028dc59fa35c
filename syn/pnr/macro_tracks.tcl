# Memory macro pins on the M5 tracks

# Shift each macro by less than one M5 pitch so that an M5 track runs 11 nm
# outside its pin edge. The macros' own M4 supply rails start 48 nm inside
# that edge, and the router enters their pins with a via on the nearest M5
# track. A track just inside the edge puts the via's M4 enclosure within
# 24 nm of a rail, which is a spacing violation at every pin beside a rail.
set block [ord::get_db_block]
set tracks [$block findTrackGrid [[ord::get_db_tech] findLayer M5]]
lassign [$tracks getGridX] track_origin next_track
set track_pitch [expr {$next_track - $track_origin}]
set outside [ord::microns_to_dbu 0.011]

# Clearance on M5 along each pin edge, none unless the unit sets it
set clearance 0
if {[info exists ::env(MACRO_PIN_CLEARANCE)] && $::env(MACRO_PIN_CLEARANCE) ne ""} {
  set clearance [ord::microns_to_dbu $::env(MACRO_PIN_CLEARANCE)]
}
set inside [ord::microns_to_dbu 0.3]
set m5 [[ord::get_db_tech] findLayer M5]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Find the edge that holds the signal pins
  set box [$inst getBBox]
  set pin_box ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] eq "SIGNAL"} {
      set pin_box [$iterm getBBox]
      break
    }
  }
  if {$pin_box eq ""} {
    continue
  }
  set left_edge [expr {[$pin_box xMin] - [$box xMin] < [$box xMax] - [$pin_box xMax]}]
  if {$left_edge} {
    set target [expr {[$box xMin] - $outside}]
  } else {
    set target [expr {[$box xMax] + $outside}]
  }

  # Move the macro by the shorter way onto the track
  set offset [expr {($target - $track_origin) % $track_pitch}]
  set shift [expr {2 * $offset <= $track_pitch ? -$offset : $track_pitch - $offset}]
  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "macro_tracks: [$inst getName] moved by $shift dbu"

  # Keep M5 off the pin edge
  # Where many pins of a macro lead far away, the router drops a via onto
  # every pin from the one M5 track beside the edge, and the vias and M5 ends
  # of neighbouring pins, 0.144 um apart, break the spacing rules. An M5
  # obstruction along the edge makes each pin leave on M4 and rise to M5
  # where the router chooses, past the obstruction.
  if {$clearance > 0} {
    set box [$inst getBBox]
    if {$left_edge} {
      set x_low [expr {[$box xMin] - $clearance}]
      set x_high [expr {[$box xMin] + $inside}]
    } else {
      set x_low [expr {[$box xMax] - $inside}]
      set x_high [expr {[$box xMax] + $clearance}]
    }
    odb::dbObstruction_create $block $m5 $x_low [$box yMin] $x_high [$box yMax]
  }
}
