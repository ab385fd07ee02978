# Port delays from the registers of the built tree, then the repair after the clock tree

# config.mk skips the flow's own repair after the clock tree (SKIP_CTS_REPAIR_TIMING),
# because it has to see these delays. We run the same repair here once they are set.
#
# In the chip the registers on both sides of a port hang on one balanced tree. We stand
# for the other unit's registers with this unit's first and last clock sinks: a port
# delay with -reference_pin counts from the arrival of clk at that pin, which the timer
# takes at each corner on its own. Each check takes the sink that makes it hardest:
#
#   input setup     latest sink    sender launches late
#   input hold      earliest sink  sender launches early
#   output setup    earliest sink  receiver captures early
#   output hold     latest sink    receiver captures late

estimate_parasitics -placement

# Soonest and last arrival of clk at a register or macro, over both corners
set earliest ""
set latest ""
foreach pin [all_registers -clock_pins] {
  set early [get_property $pin arrival_min_rise]
  set late [get_property $pin arrival_max_rise]
  if {$earliest eq "" || $early < $earliest_time} {
    set earliest $pin
    set earliest_time $early
  }
  if {$latest eq "" || $late > $latest_time} {
    set latest $pin
    set latest_time $late
  }
}
if {$earliest eq ""} {
  error "no register clock pin to refer the port delays to"
}

# The budgets are read back from the delays that the SDC put on clk_virtual, one value
# for each kind of delay. A port with a budget of its own would need a line of its own.
set constraints [file join $::env(OBJECTS_DIR) port_reference_before.sdc]
write_sdc -no_timestamp $constraints
set handle [open $constraints]
set text [read $handle]
close $handle
set budgets [dict create]
foreach line [split $text "\n"] {
  if {![regexp {^set_(input|output)_delay (-?[0-9.]+) -clock \[get_clocks \{clk_virtual\}\] .*-(min|max) } \
      $line -> direction value delay]} {
    continue
  }
  set key $direction.$delay
  if {[dict exists $budgets $key] && [dict get $budgets $key] != $value} {
    error "$direction ports have more than one $delay delay: [dict get $budgets $key] and $value"
  }
  dict set budgets $key $value
}
foreach key {input.max input.min output.max output.min} {
  if {![dict exists $budgets $key]} {
    error "no $key delay on clk_virtual in the constraints"
  }
}

# The first call of each direction has no -add_delay, so it replaces the delays on clk_virtual.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max [dict get $budgets input.max] -clock clk -reference_pin $latest $data_inputs
set_input_delay -min [dict get $budgets input.min] -clock clk -reference_pin $earliest -add_delay $data_inputs
set_output_delay -max [dict get $budgets output.max] -clock clk -reference_pin $earliest [all_outputs]
set_output_delay -min [dict get $budgets output.min] -clock clk -reference_pin $latest -add_delay [all_outputs]
puts "port delays refer to [get_full_name $earliest] (earliest, [format %.1f $earliest_time]) and\
  [get_full_name $latest] (latest, [format %.1f $latest_time])"

repair_timing_helper

detailed_placement
check_placement -verbose
