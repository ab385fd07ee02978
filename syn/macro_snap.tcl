# Macro pin columns centred between the vertical tracks above them, with M5 kept off them

# The ASAP7 fake memories have their M4 supply rails 24 nm inside the pin column.
# Where an M5 track crosses the pin itself, the via there breaks the end-of-line
# rules against those rails, and the router cannot repair it. Each macro is moved
# by less than half a track pitch so that its pins sit between two M5 tracks.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set m5 [$tech findLayer M5]
set grid [$block findTrackGrid $m5]
set track_x [$grid getGridX]
set origin [lindex $track_x 0]
set pitch [expr {[lindex $track_x 1] - $origin}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}

proc signal_pin_boxes {inst} {
  set boxes {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] eq "SIGNAL"} {
      lappend boxes [$iterm getBBox]
    }
  }
  return $boxes
}

foreach inst $macros {
  set boxes [signal_pin_boxes $inst]
  if {[llength $boxes] == 0} {
    continue
  }

  set pin_box [lindex $boxes 0]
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

# The snap alone still let the router drop a via on a track just inside the pin
# column, next to the rails. An M5 blockage over the column, from the macro edge to
# two pitches past the pins, makes the router take each pin out to a track outside.
set blocked 0
foreach inst $macros {
  set boxes [signal_pin_boxes $inst]
  if {[llength $boxes] == 0} {
    continue
  }
  set outline [$inst getBBox]
  set pins_low_x [lindex [lsort -integer [lmap box $boxes {$box xMin}]] 0]
  set pins_high_x [lindex [lsort -integer [lmap box $boxes {$box xMax}]] end]
  set pins_low_y [lindex [lsort -integer [lmap box $boxes {$box yMin}]] 0]
  set pins_high_y [lindex [lsort -integer [lmap box $boxes {$box yMax}]] end]

  # Pins on the left or the right edge; a macro with pins on both edges or on
  # neither has no single column and is refused.
  set on_left [expr {$pins_low_x == [$outline xMin]}]
  set on_right [expr {$pins_high_x == [$outline xMax]}]
  if {$on_left == $on_right} {
    error "macro [$inst getName]: signal pins span x $pins_low_x to $pins_high_x inside\
      [$outline xMin] to [$outline xMax], not one edge column"
  }
  if {$on_left} {
    set low_x [$outline xMin]
    set high_x [expr {$pins_high_x + 2 * $pitch}]
  } else {
    set low_x [expr {$pins_low_x - 2 * $pitch}]
    set high_x [$outline xMax]
  }
  odb::dbObstruction_create $block $m5 $low_x $pins_low_y $high_x $pins_high_y
  incr blocked
}
puts "M5 blocked over the pin columns of $blocked macros"
