# Macro pin columns centred between the vertical tracks above them

# The ASAP7 fake memories have their M4 supply rails 24 nm inside the pin column.
# Where an M5 track crosses the pin itself, the via there breaks the end-of-line
# rules against those rails, and the router cannot repair it. Each macro is moved
# by less than half a track pitch so that its pins sit between two M5 tracks.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set grid [$block findTrackGrid [$tech findLayer M5]]
set track_x [$grid getGridX]
set origin [lindex $track_x 0]
set pitch [expr {[lindex $track_x 1] - $origin}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set pin_box ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      set pin_box [$iterm getBBox]
      break
    }
  }
  if {$pin_box eq ""} {
    continue
  }

  set center [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
  set shift [expr {($origin + $pitch / 2 - $center) % $pitch}]
  if {$shift > $pitch / 2} {
    set shift [expr {$shift - $pitch}]
  }
  if {$shift == 0} {
    continue
  }

  set status [$inst getPlacementStatus]
  lassign [$inst getLocation] x y
  $inst setPlacementStatus PLACED
  $inst setLocation [expr {$x + $shift}] $y
  $inst setPlacementStatus $status
  puts "macro [$inst getName] moved by $shift database units"
}
