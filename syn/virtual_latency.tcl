# Virtual clock latency from the built tree, then the repair after the clock tree

# config.mk skips the flow's own repair after the clock tree (SKIP_CTS_REPAIR_TIMING),
# because it has to see this latency, or it pads every input path for hold with the
# tree's whole insertion delay. We run the same repair here once the latency is set.
#
# A clock latency holds for every corner, so we take the slow corner's, where the tree
# is longest: the soonest arrival at a register as the early latency (input hold) and the
# last as the late one (input setup). At the fast corner the tree is about half as long,
# which makes input setup there stricter and input hold easier than in the chip.

estimate_parasitics -placement

set latency_report ""
sta::with_output_to_variable latency_report {
  report_clock_latency -clock clk -scenes WC -digits 2
}

# the rising edge's line "MIN MAX latency"
set rising [string first "rise -> rise" $latency_report]
if {$rising < 0 || ![regexp -line {^\s*(\d+\.\d+)\s+(\d+\.\d+) latency$} \
    [string range $latency_report $rising end] -> early late]} {
  error "no latency of clk at WC in:\n$latency_report"
}

set_clock_latency -source -early $early [get_clocks clk_virtual]
set_clock_latency -source -late $late [get_clocks clk_virtual]
puts "clk_virtual source latency: early $early, late $late (clk at its registers, WC)"

repair_timing_helper

detailed_placement
check_placement -verbose
