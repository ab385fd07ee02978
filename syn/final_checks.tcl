# Worst slack at each corner, port delays and unrouted nets of the finished layout

# The flow reports only the worst slack over both corners, so each corner gets its own
# endpoint line here, headed by the corner and the kind of check.
set report $::env(REPORTS_DIR)/6_final_checks.rpt
set handle [open $report w]
close $handle

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set handle [open $report a]
    puts $handle "corner $corner $delay"
    close $handle
    report_checks -scenes $corner -path_delay $delay -group_path_count 1 -format end >> $report
  }
}

set handle [open $report a]
puts $handle "port delays"
close $handle
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints >> $report

# signal nets with pins but no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
set handle [open $report a]
puts $handle "unrouted nets $unrouted"
close $handle
