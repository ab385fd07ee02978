# gatesyn script: synthesis of one top at the slow corner, settings from tools.mk
proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default eq ""} {
    puts stderr "ERROR: $name is not set"
    exit 1
  }
  return $default
}

# File lists hold one path, -f LIST, +define+ or +incdir+ a word, relative to the repo root
proc read_file_list {path root} {
  set files {}
  set defines {}
  set incdirs {}
  set handle [open $path]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {(//|#).*} $line {} line
    lappend words {*}$line
  }
  close $handle
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-f" || $word eq "-F"} {
      incr i
      lassign [read_file_list [file join $root [lindex $words $i]] $root] f d n
      lappend files {*}$f
      lappend defines {*}$d
      lappend incdirs {*}$n
    } elseif {[string match +define+* $word]} {
      lappend defines {*}[lrange [split $word +] 2 end]
    } elseif {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        lappend incdirs [file join $root $dir]
      }
    } else {
      lappend files [file join $root $word]
    }
  }
  return [list $files $defines $incdirs]
}

set root [setting KL_ROOT]
set top [setting KL_SYN_TOP]
set out [setting KL_SYN_OUT]
file mkdir $out

set files {}
set defines [setting KL_SYN_DEFINES " "]
set incdirs {}
foreach source [setting KL_SYN_SOURCES] {
  set path [file join $root $source]
  if {![file exists $path]} {
    puts stderr "ERROR: $source is missing"
    exit 1
  }
  if {[file extension $path] eq ".f"} {
    lassign [read_file_list $path $root] f d n
    lappend files {*}$f
    lappend defines {*}$d
    lappend incdirs {*}$n
  } else {
    lappend files $path
  }
}
foreach path $files {
  if {![file exists $path]} {
    puts stderr "ERROR: $path is missing"
    exit 1
  }
}

set_thread_count [setting KL_SYN_THREADS 4]
foreach lib [setting KL_SYN_LIBS] {
  read_liberty $lib
}
set_dont_use [setting KL_SYN_DONT_USE]
set_design_rules -same_polarity

set options [list -top $top]
foreach define [lsort -unique [string trim $defines]] {
  lappend options -define $define
}
foreach dir [lsort -unique $incdirs] {
  lappend options -include $dir
}
set sources {}
foreach path $files {
  if {[lsearch -exact $sources $path] < 0} {
    lappend sources $path
  }
}
read_rtl {*}$options {*}$sources
read_sdc [setting KL_SYN_SDC]

synthesize -effort [setting KL_SYN_EFFORT 2] -stages [file join $out stages]
report_results
report_results > [file join $out results.txt]
report_checks -path_count 5
write_netlist [file join $out $top.v]

set slack [worst_slack -max]
set report [open [file join $out worst_slack.txt] w]
puts $report $slack
close $report

# Path report by unit
#
# A unit is one instance of the top, or one instance inside u_decoder. Only
# registers and macros keep their hierarchical names after synthesis, so the
# unit of a path is taken from its start and end points, and ports count as top.
set split_units {u_decoder}
set path_limit 1000000

proc unit_of {point} {
  set parts [split [lindex [split $point /] 0] .]
  if {[llength $parts] < 2} {
    return top
  }
  set unit [lindex $parts 0]
  if {[lsearch -exact $::split_units $unit] >= 0 && [llength $parts] > 2} {
    append unit . [lindex $parts 1]
  }
  return $unit
}

proc read_text {path} {
  set handle [open $path]
  set text [read $handle]
  close $handle
  return $text
}

# Logic levels are the cells that a path passes through, without the one it starts at.
proc read_paths {path} {
  set paths {}
  set start ""
  set end ""
  set slack ""
  set cells {}
  foreach line [split [read_text $path] "\n"] {
    if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> end slack]} {
      set start ""
      set cells {}
    } elseif {[regexp {^Startpoint (\S+),} $line -> start]} {
    } elseif {[regexp {(\S+)/\S+ -> \S+ \(} $line -> cell]} {
      if {$cell ne [file dirname $start] && [lsearch -exact $cells $cell] < 0} {
        lappend cells $cell
      }
    } elseif {[regexp {^\s+\S+\s+slack \((met|violated)\)} $line]} {
      lappend paths [list $slack [llength $cells] $start $end]
    }
  }
  return $paths
}

# Endpoint lines of the short format: end point, slack and start point
proc read_ends {path} {
  set ends {}
  foreach line [split [read_text $path] "\n"] {
    if {[regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> end slack start]} {
      lappend ends [list $slack $start $end]
    }
  }
  return $ends
}

proc sum {values} {
  set total 0
  foreach value $values {
    incr total $value
  }
  return $total
}

proc path_lines {paths} {
  set lines {}
  foreach path $paths {
    lassign $path slack levels start end
    set unit [unit_of $end]
    if {$unit eq "top"} {
      set unit [unit_of $start]
    }
    lappend lines [format "%10.1f  %6d  %-26s %s -> %s" $slack $levels $unit $start $end]
  }
  return $lines
}

set reports [file join $out paths]
file mkdir $reports

# all_registers also lists the macros, so they are counted apart
set registers {}
set macros {}
set macro_names {}
foreach cell [get_cells -filter "is_macro == true" *] {
  set name [get_full_name $cell]
  dict set macro_names $name 1
  dict incr macros [unit_of $name]
}
foreach cell [all_registers -cells] {
  set name [get_full_name $cell]
  if {![dict exists $macro_names $name]} {
    dict incr registers [unit_of $name]
  }
}
set units [lsort -unique [concat [dict keys $registers] [dict keys $macros] top]]

report_checks -path_count 10 > [file join $reports worst.txt]
report_checks -path_count $path_limit -slack_max 0 -format end > [file join $reports failing.txt]
set failing [read_ends [file join $reports failing.txt]]

set summary {}
set details {}
foreach unit $units {
  set file [file join $reports [string map {. _} $unit].txt]
  if {$unit eq "top"} {
    report_checks -to [all_outputs] -path_count 10 > $file
  } else {
    report_checks -to [get_cells $unit.*] -path_count 10 > $file
  }
  set paths [read_paths $file]
  set counts [list [expr {[dict exists $registers $unit] ? [dict get $registers $unit] : 0}] \
                   [expr {[dict exists $macros $unit] ? [dict get $macros $unit] : 0}]]
  set below 0
  set negative 0.0
  foreach item $failing {
    lassign $item item_slack item_start item_end
    if {[unit_of $item_end] eq $unit} {
      incr below
      set negative [expr {$negative + $item_slack}]
    }
  }
  if {[llength $paths] == 0} {
    lappend summary [format "%-26s %10s  %6s  %9d  %10.1f  %9d  %6d" $unit "untimed" "-" $below $negative {*}$counts]
    continue
  }
  lassign [lindex $paths 0] worst levels
  lappend summary [format "%-26s %10.1f  %6d  %9d  %10.1f  %9d  %6d" $unit $worst $levels $below $negative {*}$counts]
  lappend details "" $unit {*}[path_lines $paths]
}

# Port paths, which the unit budgets of the SDC split between two units
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set port_groups [list \
  "input to register" inputs_to_registers [list -from $data_inputs -to [all_registers -data_pins]] \
  "register to output" registers_to_outputs [list -from [all_registers -clock_pins] -to [all_outputs]] \
  "input to output" inputs_to_outputs [list -from $data_inputs -to [all_outputs]]]
set port_lines {}
foreach {title name options} $port_groups {
  set file [file join $reports $name.txt]
  report_checks {*}$options -path_count 10 > $file
  set paths [read_paths $file]
  if {[llength $paths] == 0} {
    lappend port_lines "" $title "      none"
    continue
  }
  lappend port_lines "" $title {*}[path_lines $paths]
}

set worst [path_lines [read_paths [file join $reports worst.txt]]]
set heading [format "%10s  %6s  %-26s %s" "slack" "levels" "unit" "start -> end"]

set report [open [file join $out path_report.txt] w]
puts $report "Setup at the slow corner, ideal clock, wires by fan-out, times in ps"
puts $report ""
puts $report [format "worst slack              %10.1f" $slack]
puts $report [format "total negative slack     %10.1f" [total_negative_slack -max]]
puts $report [format "endpoints below zero     %10d" [llength $failing]]
puts $report [format "registers                %10d" [sum [dict values $registers]]]
puts $report [format "macros                   %10d" [sum [dict values $macros]]]
puts $report ""
puts $report "Worst ten endpoints"
puts $report $heading
puts $report [join $worst "\n"]
puts $report ""
puts $report "By unit: worst slack, its logic levels, endpoints below zero and their sum, registers and macros"
puts $report [format "%-26s %10s  %6s  %9s  %10s  %9s  %6s" "unit" "worst" "levels" "below 0" "negative" "registers" "macros"]
puts $report [join $summary "\n"]
puts $report ""
puts $report "Worst ten endpoints of each unit"
puts $report $heading
puts $report [join $details "\n"]
puts $report ""
puts $report "Worst ten paths through the ports"
puts $report $heading
puts $report [join $port_lines "\n"]
close $report

puts [format "worst setup slack of %s: %.1f ps, path report in %s" $top $slack [file join $out path_report.txt]]
