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
report_checks -path_count 5
write_netlist [file join $out $top.v]

set slack [worst_slack -max]
set report [open [file join $out worst_slack.txt] w]
puts $report $slack
close $report
puts [format "worst setup slack of %s: %.1f ps" $top $slack]
