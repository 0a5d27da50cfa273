# Pin edges of the register-file macros
#
# A fakeregfile_128x64 has its pins on M4 along one side and M4 supply rails
# that stop 24 nm inside them. Wherever the router dropped a pin via on or
# inside the pin edge, its M4 reached the rails, and a unit with these macros
# was left with a few hundred spacing faults and shorts at each such edge. We
# therefore move each macro with its pins on one side by under half an M5
# pitch, so that an M5 track runs 27 nm inside the edge, just past the pins,
# and the next one 21 nm outside. A thin M5 blockage inside the edge then takes
# the inner tracks away, and every pin via lands outside the macro.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]
set track_inside [expr {round(0.027 * $dbu)}]
set via_keepout [expr {round(0.2 * $dbu)}]
set m5 [$tech findLayer M5]

# M5 track origin and pitch
set m5_tracks [[$block findTrackGrid $m5] getGridX]
set track_origin [lindex $m5_tracks 0]
set track_pitch [expr {[lindex $m5_tracks 1] - $track_origin}]

foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ne "BLOCK"} {
    continue
  }
  set box [$inst getBBox]
  set inst_left [$box xMin]
  set inst_right [$box xMax]

  # Span of the signal pins
  set pins_left $inst_right
  set pins_right $inst_left
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ne "SIGNAL"} {
      continue
    }
    set pin_box [$iterm getBBox]
    set pins_left [expr {min($pins_left, [$pin_box xMin])}]
    set pins_right [expr {max($pins_right, [$pin_box xMax])}]
  }

  # Pins on the left or right edge only
  if {$pins_left == $inst_left && $pins_right < $inst_right} {
    set track [expr {$inst_left + $track_inside}]
    set keepout [list $pins_right [expr {$pins_right + $via_keepout}]]
  } elseif {$pins_right == $inst_right && $pins_left > $inst_left} {
    set track [expr {$inst_right - $track_inside}]
    set keepout [list [expr {$pins_left - $via_keepout}] $pins_left]
  } else {
    continue
  }

  # Shortest move, either way, that puts a track there
  set shift [expr {($track_origin - $track) % $track_pitch}]
  if {$shift > $track_pitch / 2} {
    set shift [expr {$shift - $track_pitch}]
  }
  if {$shift != 0} {
    set location [$inst getLocation]
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {[lindex $location 0] + $shift}] [lindex $location 1]
    $inst setPlacementStatus $status
  }

  # No pin vias inside the edge
  odb::dbObstruction_create $block $m5 [expr {[lindex $keepout 0] + $shift}] [$box yMin] \
    [expr {[lindex $keepout 1] + $shift}] [$box yMax]
  puts [format "macro edge: %s moved %+d, M5 blocked inside the pins" [$inst getName] $shift]
}
