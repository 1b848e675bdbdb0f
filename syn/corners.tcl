# Setup and hold slack of the routed block at each corner, with the extracted parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

proc fail {message} {
  puts "corners $::env(DESIGN_NAME): $message"
  exit 1
}

set spef $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef]} {
  fail "no parasitics $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

# Worst slack, total negative slack and failing endpoints of one check at one corner
#
# The query returns the worst path of each path group (the clock's and the reset's recovery or
# removal), so the worst slack is the least of them. Each query frees the paths of the one
# before, so a path's slack is read before the next query.
proc check_slack {delay scene} {
  set worst {}
  foreach path_end [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1] {
    set slack [$path_end slack]
    if {$worst eq {} || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq {}} {
    fail "no $delay path at $scene"
  }
  set total 0.0
  set count 0
  foreach path_end [find_timing_paths -path_delay $delay -scenes $scene \
    -group_path_count 10000000 -endpoint_path_count 1 -slack_max 0] {
    set slack [$path_end slack]
    if {$slack < 0} {
      set total [expr {$total + $slack}]
      incr count
    }
  }
  return [list [sta::format_time $worst 1] [sta::format_time $total 1] $count]
}

# Signal and clock nets with two or more pins and no routed wire
proc unrouted_nets {} {
  set total 0
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] ni {SIGNAL CLOCK}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    incr total
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  return [list $unrouted $total]
}

set report_name $::env(REPORTS_DIR)/6_corners.rpt
set report [open $report_name w]
lassign [unrouted_nets] unrouted total
puts $report "routing $unrouted of $total nets unrouted"
foreach scene $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    lassign [check_slack $delay $scene] worst total count
    puts $report "$check $scene worst slack $worst ps, total negative slack $total ps, failing endpoints $count"
  }
}
close $report
puts [exec cat $report_name]
