# Cells, macros, worst setup paths and reset release of one synthesized block
source $::env(SCRIPTS_DIR)/load.tcl

proc fail {message} {
  puts "synth $::env(DESIGN_NAME): $message"
  exit 1
}

# Units named in ESN_BLOCKS are black boxes of this netlist, timed by the models that their own
# runs wrote to ESN_BLOCK_DIR. The netlist is read directly, because its database step has no
# view of them.
set blocks [expr {[info exists ::env(ESN_BLOCKS)] ? $::env(ESN_BLOCKS) : {}}]
if {[llength $blocks] > 0} {
  foreach block $blocks {
    foreach view [list $block.lef ${block}_WC.lib ${block}_BC.lib synth_stat.txt] {
      if {![file exists $::env(ESN_BLOCK_DIR)/$block/$view]} {
        fail "no $view of $block in $::env(ESN_BLOCK_DIR)/$block"
      }
    }
  }
  load_design 1_2_yosys.v 1_synth.sdc
} else {
  load_design 1_synth.odb 1_synth.sdc
}

# A top's reset port must reach the reset synchronizer only, because the SDC does not time it
set top_level [expr {$::env(DESIGN_NAME) in {esn_mem esn_sensor}}]
set reset_port [[ord::get_db_block] findBTerm rst_ni]
if {$reset_port eq "NULL" || [$reset_port getNet] eq "NULL"} {
  fail "no reset port rst_ni"
}
set reset_loads [[$reset_port getNet] getITerms]
if {$top_level} {
  if {[llength $reset_loads] == 0} {
    fail "the reset port drives nothing"
  }
  foreach load $reset_loads {
    set load_name [[$load getInst] getName]
    if {![string match {*u_sync_reset[./]*} $load_name]} {
      fail "the reset port drives $load_name outside the reset synchronizer"
    }
  }
  puts "synth $::env(DESIGN_NAME): reset port drives [llength $reset_loads] pins,\
    all in u_sync_reset"
}

# Cell and macro counts of a synthesis report
#
# A hierarchical netlist is counted in the report's totals over the whole hierarchy.
proc read_counts {stat_name} {
  if {[catch {open $stat_name} stat_file]} {
    fail "no synthesis report $stat_name"
  }
  set stat [read $stat_file]
  close $stat_file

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
  return [list $cells $macros]
}

lassign [read_counts $::env(REPORTS_DIR)/synth_stat.txt] cells macros

# A black box is one cell of the report and one instance of the netlist
set netlist_cells 0
set netlist_macros 0
set block_instances [dict create]
foreach inst [[ord::get_db_block] getInsts] {
  incr netlist_cells
  set master [[$inst getMaster] getName]
  if {$master in $blocks} {
    dict incr block_instances $master
  } elseif {[[$inst getMaster] isBlock]} {
    incr netlist_macros
  }
}
if {$netlist_cells != $cells || $netlist_macros != $macros} {
  fail "report counts $cells cells and $macros macros, netlist $netlist_cells and $netlist_macros"
}

set total_cells $cells
set total_macros $macros
foreach block $blocks {
  if {![dict exists $block_instances $block]} {
    fail "no instance of $block in the netlist"
  }
  set count [dict get $block_instances $block]
  lassign [read_counts $::env(ESN_BLOCK_DIR)/$block/synth_stat.txt] block_cells block_macros
  set total_cells [expr {$total_cells - $count + $count * $block_cells}]
  set total_macros [expr {$total_macros + $count * $block_macros}]
  puts "synth $::env(DESIGN_NAME): $count instances of $block timed by its model,\
    $block_cells cells and $block_macros macros each"
}

set sta_recovery_removal_checks_enabled 1

# A top is too large to time both corners in one run within the memory of a shared machine, so
# CORNERS=WC and CORNERS=BC time its setup and its hold in two runs.
set setup_check [expr {"WC" in $::env(CORNERS)}]
set hold_check [expr {"BC" in $::env(CORNERS)}]
puts "synth $::env(DESIGN_NAME): cells $total_cells, macros $total_macros"

# Reset tree of every net that drives asynchronous reset or set pins, with at most fanout loads
# on each buffer. Nets driven by tie cells are left alone.
proc buffer_reset_tree {fanout buffer_cell} {
  set flops [get_cells -hierarchical -filter "ref_name == DFFASRHQNx1_ASAP7_75t_R"]
  set async_pins [get_pins -of_objects $flops -filter "name == RESETN || name == SETN"]
  set nets [dict create]
  foreach net [get_nets -of_objects $async_pins] {
    dict set nets [get_full_name $net] $net
  }
  set buffers 0
  set trees 0
  dict for {name net} $nets {
    set drivers [get_pins -quiet -of_objects $net -filter "direction == output"]
    if {[llength $drivers] == 1
        && [string match TIE* [get_property [get_cells -of_objects $drivers] ref_name]]} {
      continue
    }
    set loads [get_pins -of_objects $net -filter "direction == input"]
    if {[llength $loads] > $fanout} {
      incr trees
    }
    while {[llength $loads] > $fanout} {
      for {set first 0} {$first < [llength $loads]} {incr first $fanout} {
        insert_buffer -buffer_cell $buffer_cell -net $net \
          -load_pins [lrange $loads $first [expr {$first + $fanout - 1}]] \
          -buffer_name reset_tree_$buffers -net_name reset_tree_$buffers
        incr buffers
      }
      set loads [get_pins -of_objects $net -filter "direction == input"]
    }
  }
  puts "synth $::env(DESIGN_NAME): reset trees on $trees nets with $buffers buffers"
}

# Synthesis leaves some enables driving over a hundred loads from one small buffer. We size the
# drivers as the floorplan step would, so the slack reflects logic depth rather than that slew.
# On a top the resizer needs more memory than a shared machine has, so ESN_TIMING_REPAIR=0
# leaves the drivers as synthesized and the slack then includes that slew.
#
# Before placement the resizer only resizes, so the reset would keep one driver for all of its
# flops. We build its tree first, with a buffer at a unit's reset port as its root, because a net
# driven by an ideal port has no delay at all.
if {![info exists ::env(ESN_TIMING_REPAIR)] || $::env(ESN_TIMING_REPAIR)} {
  if {!$top_level} {
    insert_buffer -buffer_cell BUFx4_ASAP7_75t_R -net rst_ni -buffer_name rst_ni_buffer
  }
  buffer_reset_tree 16 BUFx4_ASAP7_75t_R
  repair_design
} else {
  puts "synth $::env(DESIGN_NAME): drivers not sized and the reset tree not buffered\
    (ESN_TIMING_REPAIR=0)"
}

# Every path group but the asynchronous one holds setup and hold checks
set check_groups {}
foreach group [sta::path_group_names] {
  if {$group ni {asynchronous unconstrained}} {
    lappend check_groups $group
  }
}

# Timing model of the block at each corner, with the drivers sized
#
# The model keeps the block's boundary arcs: setup and hold from each input to the clock, clock
# to each output, and input to output. Port delays are set aside while it is made.
proc write_models {} {
  if {![info exists ::env(ESN_TIMING_MODEL)] || !$::env(ESN_TIMING_MODEL)} {
    return
  }
  foreach scene $::env(CORNERS) {
    set model_name $::env(RESULTS_DIR)/$::env(DESIGN_NAME)_$scene.lib
    write_timing_model -scene $scene -library_name $::env(DESIGN_NAME)_$scene \
      -cell_name $::env(DESIGN_NAME) $model_name
    if {![file exists $model_name]} {
      fail "no timing model $model_name"
    }
    lassign [model_reset_arcs $model_name] model_recovery model_removal
    puts "synth $::env(DESIGN_NAME): timing model $model_name, rst_ni release checked by a\
      setup arc of $model_recovery ps and a hold arc of $model_removal ps"
  }
}

# The model writer turns the recovery and removal checks behind rst_ni into rising setup and hold
# arcs of that pin, with the worst internal reset tree delay folded in
proc model_reset_arcs {model_name} {
  set model_file [open $model_name]
  set model [read $model_file]
  close $model_file
  set pin_start [string first {pin("rst_ni")} $model]
  if {$pin_start < 0} {
    fail "no pin rst_ni in $model_name"
  }
  set pin_text [string range $model $pin_start end]
  set next_pin [string first "pin(" $pin_text 4]
  if {$next_pin > 0} {
    set pin_text [string range $pin_text 0 $next_pin]
  }
  set arcs {}
  foreach type {setup_rising hold_rising} {
    set pattern {related_pin : "clk_i";\s*timing_type : %s;\s*rise_constraint\(scalar\)\s*}
    append pattern {\{\s*values\("(-?[0-9.]+)"\)}
    set pattern [format $pattern $type]
    if {![regexp $pattern $pin_text -> value]} {
      fail "no $type arc of rst_ni in $model_name"
    }
    lappend arcs [format %.0f $value]
  }
  return $arcs
}

# Worst recovery or removal slack and the endpoints at or below 0 ps
proc report_release {check path_delay scene} {
  sta::redirect_string_begin
  report_checks -path_delay $path_delay -scenes $scene -path_group asynchronous \
    -group_path_count 1 -endpoint_path_count 1 -format summary -digits 0
  set summary [sta::redirect_string_end]
  if {![regexp -line {^\S.*\s(-?\d+)\s*$} $summary -> release_slack]} {
    fail "no $check path at $scene:\n$summary"
  }
  set endpoints [llength [find_timing_paths -path_delay $path_delay -scenes $scene \
    -path_group asynchronous -group_path_count 10000000 -endpoint_path_count 1]]
  set failing [llength [find_timing_paths -path_delay $path_delay -scenes $scene \
    -path_group asynchronous -group_path_count 10000000 -endpoint_path_count 1 -slack_max 0]]
  puts "synth $::env(DESIGN_NAME): worst $check slack $release_slack ps at $scene,\
    $failing endpoints at or below 0 ps of $endpoints"
  return $release_slack
}

# Release at the reset pins of the units timed by their models, which the models check as setup
# and hold arcs
proc report_block_release {check path_delay scene} {
  foreach block $::blocks {
    set cells [get_cells -hierarchical -filter "ref_name == $block"]
    set pins [get_pins -of_objects $cells -filter "name == rst_ni"]
    if {[llength $pins] != [llength $cells] || [llength $pins] == 0} {
      fail "no rst_ni pin on every instance of $block"
    }
    set paths [find_timing_paths -path_delay $path_delay -scenes $scene -to $pins \
      -group_path_count 10000000 -endpoint_path_count 1]
    if {[llength $paths] != [llength $pins]} {
      fail "[llength $paths] $check paths at $scene to the [llength $pins] rst_ni pins of $block"
    }
    set worst {}
    set failing 0
    foreach path $paths {
      set path_slack [expr {round([$path slack] * 1e12)}]
      if {$worst eq {} || $path_slack < $worst} {
        set worst $path_slack
      }
      if {$path_slack <= 0} {
        incr failing
      }
    }
    puts "synth $::env(DESIGN_NAME): worst $check slack $worst ps at $scene at the rst_ni pins of\
      $block, $failing of [llength $pins] at or below 0 ps"
  }
}

# Hold and removal at the fast corner, for information only, because the clock is still ideal
if {$hold_check} {
  sta::redirect_string_begin
  report_checks -path_delay min -scenes BC -path_group $check_groups -group_path_count 1 \
    -endpoint_path_count 1 -format summary -digits 0 -sort_by_slack
  set hold_summary [sta::redirect_string_end]
  if {![regexp -line {^\S.*\s(-?\d+)\s*$} $hold_summary -> hold_slack]} {
    fail "no hold path in the BC summary:\n$hold_summary"
  }
  set hold_failing [llength [find_timing_paths -path_delay min -scenes BC \
    -path_group $check_groups -group_path_count 10000000 -endpoint_path_count 1 -slack_max 0]]
  puts "synth $::env(DESIGN_NAME): worst hold slack $hold_slack ps at BC,\
    $hold_failing endpoints at or below 0 ps"
  report_release removal min BC
  report_block_release removal min BC
  report_checks -path_delay min -scenes BC -path_group asynchronous -fields {fanout} -digits 0
}
if {!$setup_check} {
  write_models
  exit 0
}

sta::redirect_string_begin
report_checks -path_delay max -scenes WC -path_group $check_groups -group_path_count 10 \
  -endpoint_path_count 1 -format summary -digits 0 -sort_by_slack
set summary [sta::redirect_string_end]
if {![regexp -line {^\S.*\s(-?\d+)\s*$} $summary -> slack]} {
  fail "no setup path in the WC summary:\n$summary"
}
puts "synth $::env(DESIGN_NAME): worst setup slack $slack ps at WC"
puts $summary
report_checks -path_delay max -scenes WC -path_group $check_groups -fields {fanout} -digits 0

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
report_checks -path_delay max -scenes WC -path_group $check_groups -group_path_count 10000000 \
  -endpoint_path_count 1 -slack_max 0 -format summary -digits 0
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

# Release of the synchronized reset at the slow corner
report_release recovery max WC
report_block_release recovery max WC
report_checks -path_delay max -scenes WC -path_group asynchronous -fields {fanout} -digits 0

sta::redirect_string_begin
report_checks -path_delay max -scenes WC -path_group asynchronous -group_path_count 10000000 \
  -endpoint_path_count 1 -slack_max 0 -format summary -digits 0
set failing [sta::redirect_string_end]
set release_groups [dict create]
foreach line [split $failing "\n"] {
  if {[regexp {^(\S+)\s+\(\S+\)\s+(\S+)\s+\(\S+\)\s+(-?\d+)\s*$} $line -> from to path_slack]} {
    add_failing release_groups "[unit_name $from] -> [unit_name $to]" $from $to $path_slack
  }
}
puts "failing recovery endpoints by start and end unit: [dict size $release_groups] groups"
print_groups $release_groups 1000

write_models
