# Cells, macros and worst setup paths of one synthesized block at the slow corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

proc fail {message} {
  puts "synth $::env(DESIGN_NAME): $message"
  exit 1
}

# Cell and macro counts
set stat_name $::env(REPORTS_DIR)/synth_stat.txt
if {[catch {open $stat_name} stat_file]} {
  fail "no synthesis report $stat_name"
}
set stat [read $stat_file]
close $stat_file

# A hierarchical netlist is counted in the report's totals over the whole hierarchy
set hierarchy_start [string first "=== design hierarchy ===" $stat]
if {$hierarchy_start >= 0} {
  set stat [string range $stat $hierarchy_start end]
}

if {![regexp -line {^\s*(\d+)\s+\S+\s+cells\s*$} $stat -> cells]} {
  fail "no cell count in $stat_name"
}
set macros 0
set macro_lines [regexp -all -inline -line {^\s*(\d+)\s+[\d.eE+-]+\s+(fake\w+)\s*$} $stat]
foreach {line count name} $macro_lines {
  incr macros $count
}

set netlist_cells 0
set netlist_macros 0
foreach inst [[ord::get_db_block] getInsts] {
  incr netlist_cells
  if {[[$inst getMaster] isBlock]} {
    incr netlist_macros
  }
}
if {$netlist_cells != $cells || $netlist_macros != $macros} {
  fail "report counts $cells cells and $macros macros, netlist $netlist_cells and $netlist_macros"
}

# The reset tree is not buffered before placement, so recovery and removal checks are left out.
set sta_recovery_removal_checks_enabled 0

# A top is too large to time both corners in one run within the memory of a shared machine, so
# CORNERS=WC and CORNERS=BC time its setup and its hold in two runs.
set setup_check [expr {"WC" in $::env(CORNERS)}]
set hold_check [expr {"BC" in $::env(CORNERS)}]
puts "synth $::env(DESIGN_NAME): cells $cells, macros $macros"

# Synthesis leaves some enables driving over a hundred loads from one small buffer. We size the
# drivers as the floorplan step would, so the slack reflects logic depth rather than that slew.
# On a top the resizer needs more memory than a shared machine has, so ESN_TIMING_REPAIR=0
# leaves the drivers as synthesized and the slack then includes that slew.
if {![info exists ::env(ESN_TIMING_REPAIR)] || $::env(ESN_TIMING_REPAIR)} {
  repair_design
} else {
  puts "synth $::env(DESIGN_NAME): drivers not sized (ESN_TIMING_REPAIR=0)"
}

# Hold at the fast corner, for information only, because the clock is still ideal
if {$hold_check} {
  sta::redirect_string_begin
  report_checks -path_delay min -scenes BC -group_path_count 1 -endpoint_path_count 1 \
    -format summary -digits 0
  set hold_summary [sta::redirect_string_end]
  if {![regexp -line {^\S.*\s(-?\d+)\s*$} $hold_summary -> hold_slack]} {
    fail "no hold path in the BC summary:\n$hold_summary"
  }
  set hold_failing [llength [find_timing_paths -path_delay min -scenes BC \
    -group_path_count 10000000 -endpoint_path_count 1 -slack_max 0]]
  puts "synth $::env(DESIGN_NAME): worst hold slack $hold_slack ps at BC,\
    $hold_failing endpoints at or below 0 ps"
}
if {!$setup_check} {
  exit 0
}

sta::redirect_string_begin
report_checks -path_delay max -scenes WC -group_path_count 10 -endpoint_path_count 1 \
  -format summary -digits 0
set summary [sta::redirect_string_end]
if {![regexp -line {^\S.*\s(-?\d+)\s*$} $summary -> slack]} {
  fail "no setup path in the WC summary:\n$summary"
}
puts "synth $::env(DESIGN_NAME): worst setup slack $slack ps at WC"
puts $summary
report_checks -path_delay max -scenes WC -fields {fanout} -digits 0

# Failing endpoints grouped by start and end unit, then by start and end register
#
# A hierarchical netlist is linked flat, so a cell's name is the path of the units above it
# (divided by /) followed by its own name. Generate indices are dropped from the unit path, so
# the same unit of every group and SPU falls in one row. A port or a flat block has no unit path.
proc unit_name {pin} {
  set path [string map {\\ ""} $pin]
  set parts [lrange [split $path /] 0 end-2]
  if {[llength $parts] == 0} {
    return "(top)"
  }
  regsub -all {\[\d+\]} [join $parts /] {[*]} name
  return $name
}

proc register_name {pin} {
  set path [string map {\\ ""} $pin]
  set parts [split $path /]
  set name [expr {[llength $parts] > 1 ? [lindex $parts end-1] : [lindex $parts 0]}]
  regsub {\$_.*$} $name {} name
  regsub -all {\[\d+\]} $name {[*]} name
  return $name
}

# Adds one failing path to a dictionary of groups: worst slack, count and worst path
proc add_failing {groups_name key from to path_slack} {
  upvar $groups_name groups
  if {[dict exists $groups $key]} {
    lassign [dict get $groups $key] worst count worst_from worst_to
    incr count
    if {$path_slack < $worst} {
      set worst $path_slack
      set worst_from $from
      set worst_to $to
    }
    dict set groups $key [list $worst $count $worst_from $worst_to]
  } else {
    dict set groups $key [list $path_slack 1 $from $to]
  }
}

sta::redirect_string_begin
report_checks -path_delay max -scenes WC -group_path_count 10000000 -endpoint_path_count 1 \
  -slack_max 0 -format summary -digits 0
set failing [sta::redirect_string_end]

set unit_groups [dict create]
set register_groups [dict create]
set total_negative 0
set failing_count 0
foreach line [split $failing "\n"] {
  if {![regexp {^(\S+)\s+\(\S+\)\s+(\S+)\s+\(\S+\)\s+(-?\d+)\s*$} $line -> from to path_slack]
      || [string index $path_slack 0] ne "-"} {
    continue
  }
  incr failing_count
  incr total_negative $path_slack
  add_failing unit_groups "[unit_name $from] -> [unit_name $to]" $from $to $path_slack
  add_failing register_groups "[register_name $from] -> [register_name $to]" $from $to \
    $path_slack
}
if {$slack < 0 && $failing_count == 0} {
  fail "worst slack $slack ps but no failing path parsed"
}
puts "synth $::env(DESIGN_NAME): setup total negative slack $total_negative ps over\
  $failing_count endpoints at WC"

proc print_groups {groups limit} {
  set rows {}
  dict for {key value} $groups {
    lappend rows [list {*}$value $key]
  }
  set rows [lsort -integer -index 0 $rows]
  foreach row [lrange $rows 0 [expr {$limit - 1}]] {
    lassign $row worst count from to key
    puts [format "%6d ps %7d endpoints  %s" $worst $count $key]
    puts "                            worst from $from"
    puts "                            to $to"
  }
  if {[llength $rows] > $limit} {
    puts "  ([expr {[llength $rows] - $limit}] more groups)"
  }
}

puts "failing endpoints by start and end unit: [dict size $unit_groups] groups"
print_groups $unit_groups 1000
puts "failing endpoints by start and end register: [dict size $register_groups] groups"
print_groups $register_groups 100
