# Layout figures per corner

set report_path $::env(REPORTS_DIR)/6_layout.rpt
set report [open $report_path w]

proc worst_slack {args} {
  # Take a list of no pins as no path
  foreach {option value} $args {
    if {$option in {-from -to} && [llength $value] == 0} {
      return none
    }
  }
  set ends [find_timing_paths {*}$args -sort_by_slack -group_path_count 1]
  if {[llength $ends] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $ends 0] slack]]
}

proc failing_endpoints {args} {
  set count 0
  foreach end [find_timing_paths {*}$args -slack_max 0 -group_path_count 1000000 \
      -endpoint_path_count 1] {
    if {[get_property $end slack] < 0} {
      incr count
    }
  }
  return $count
}

# Slack of each corner and kind of path
set data_inputs [all_inputs -no_clocks]
set reset_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set where [list -corner $corner -path_delay $delay]
    puts $report "$corner $check worst [worst_slack {*}$where]"
    puts $report "$corner $check failing [failing_endpoints {*}$where]"
    puts $report "$corner $check inputs [worst_slack {*}$where -from $data_inputs]"
    puts $report "$corner $check outputs [worst_slack {*}$where -to [all_outputs]]"
    puts $report "$corner $check reset [worst_slack {*}$where -to $reset_pins]"
  }
}

# Count instances by kind and nets without wires
set block [ord::get_db_block]
set macros 0
set cells 0
set physical 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    incr macros
  } elseif {[$master isFiller] || [$master isEndCap] || [string match *TAPCELL* [$master getName]]} {
    incr physical
  } else {
    incr cells
  }
}
set unrouted 0
set nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "physical $physical"
puts $report "nets $nets"
puts $report "unrouted $unrouted"
close $report
puts "Layout figures written to $report_path"
