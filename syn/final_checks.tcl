# Worst slack at each corner, clock latency, port delays and unrouted nets of the finished layout

# The flow reports only the worst slack over both corners, so each corner gets its own
# endpoint lines here, headed by the corner and the kind of check. Recovery and removal
# come out in the group asynchronous of the max and min reports.
set report $::env(REPORTS_DIR)/6_final_checks.rpt
set handle [open $report w]
puts $handle "asynchronous pins [llength [all_registers -async_pins]]"
puts $handle "recovery and removal checks $::sta_recovery_removal_checks_enabled"
close $handle

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set handle [open $report a]
    puts $handle "corner $corner $delay"
    close $handle
    report_checks -scenes $corner -path_delay $delay -group_path_count 1 -format end >> $report
  }
}

# Soonest and last arrival of clk at a register or macro, derates included
foreach corner $::env(CORNERS) {
  set latency_report ""
  sta::with_output_to_variable latency_report {
    report_clock_latency -clock clk -scenes $corner -digits 2
  }
  set rising [string first "rise -> rise" $latency_report]
  if {$rising < 0 || ![regexp -line {^\s*(\d+\.\d+)\s+(\d+\.\d+) latency$} \
      [string range $latency_report $rising end] -> early late]} {
    error "no latency of clk at $corner in:\n$latency_report"
  }
  set handle [open $report a]
  puts $handle "clock latency $corner $early $late"
  close $handle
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
