# Synthesis and timing with gatesyn

# Check the inputs that tools/synth.sh passes on
foreach name {SYNTH_TOP SYNTH_FILES SYNTH_SDC SYNTH_LIBS SYNTH_LEFS SYNTH_OUT SYNTH_THREADS} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "error: $name is not set"
    exit 2
  }
}
set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)
file mkdir $out

# Expand a file list into sources and defines
proc read_file_list {path sources_name defines_name} {
  upvar $sources_name sources
  upvar $defines_name defines
  set handle [open $path]
  set words [regsub -all {//[^\n]*|#[^\n]*} [read $handle] ""]
  close $handle
  set index 0
  while {$index < [llength $words]} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_file_list [lindex $words $index] sources defines
    } elseif {[string match "+define+*" $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} {
          lappend defines $define
        }
      }
    } else {
      lappend sources $word
    }
    incr index
  }
}

puts "== synth $top: read libraries"
foreach library $::env(SYNTH_LIBS) {
  read_liberty $library
}
foreach lef $::env(SYNTH_LEFS) {
  read_lef $lef
}
set_thread_count $::env(SYNTH_THREADS)
if {[info exists ::env(SYNTH_FIGURES)]} { set_layout_estimate -figures $::env(SYNTH_FIGURES) }

puts "== synth $top: read $::env(SYNTH_FILES)"
set sources {}
set defines {}
read_file_list $::env(SYNTH_FILES) sources defines
set options [list -top $top]
foreach define $defines {
  lappend options -define $define
}
if {[info exists ::env(SYNTH_PARAMETERS)]} {
  foreach parameter $::env(SYNTH_PARAMETERS) {
    lappend options -parameter $parameter
  }
}
read_rtl {*}$options {*}$sources

# Keep every register in its written polarity for the equivalence check
set_design_rules -same_polarity
read_sdc $::env(SYNTH_SDC)

puts "== synth $top: synthesize"
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  # Write the inner stages that guide the equivalence checker
  file mkdir $::env(SYNTH_STAGES)
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}

# Time data pins only
# The reset net has no buffer tree before placement, so recovery and removal
# are left to the layout flow. Constraints given after synthesize change only
# the reports.
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  set_false_path -to $async_pins
}

puts "== synth $top: write netlist and reports to $out"
write_netlist $out/$top.v
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_checks -path_count 50 -as_given > $out/timing.rpt
report_checks -path_count 1000000 -slack_max 0 -format end -as_given > $out/failing.rpt

# Group a cell name by its instances
# Only the instance levels (u_*) count, without their generate indices, so
# every instance of one unit falls into the same group.
proc unit_of {name depth} {
  set levels {}
  foreach level [lrange [split $name .] 0 end-1] {
    if {[regexp {^(u_[A-Za-z0-9_]*)} $level -> instance]} {
      lappend levels $instance
    }
  }
  return [join [lrange $levels 0 [expr {$depth - 1}]] .]
}

# Find the longest common group of a list
proc common_unit {units} {
  set common [split [lindex $units 0] .]
  foreach unit [lrange $units 1 end] {
    set levels [split $unit .]
    set length 0
    while {$length < [llength $common] && $length < [llength $levels]
           && [lindex $common $length] eq [lindex $levels $length]} {
      incr length
    }
    set common [lrange $common 0 [expr {$length - 1}]]
  }
  return [join $common .]
}

# Write cells, registers, macros and area by unit
# The netlist is flat, so a register or macro goes by its name, and a gate
# goes to the deepest group that holds every register, macro and output that
# it drives. A gate that drives only outputs goes by the registers and
# macros that drive those outputs. The report only reads the netlist.
proc report_units {path depth} {
  set start [clock seconds]
  foreach cell [get_cells *] {
    if {[get_property $cell is_macro]} {
      set is_macro($cell) 1
    }
  }
  foreach cell [all_registers -cells] {
    if {![info exists is_macro($cell)]} {
      set is_register($cell) 1
    }
  }

  # Sort registers and macros by name
  set groups {}
  foreach cell [get_cells *] {
    if {[info exists is_register($cell)] || [info exists is_macro($cell)]} {
      set unit [unit_of [get_full_name $cell] $depth]
      set owner($cell) $unit
      if {![info exists ends($unit)]} {
        set ends($unit) {}
        lappend groups $unit
      }
      if {[info exists is_register($cell)]} {
        continue
      }
      foreach pin [get_pins -of_objects $cell -filter "direction==input"] {
        lappend ends($unit) $pin
      }
    }
  }
  foreach pin [concat [all_registers -data_pins] [all_registers -async_pins]] {
    set cell [$pin instance]
    if {[info exists is_register($cell)]} {
      lappend ends($owner($cell)) $pin
    }
  }
  puts "== synth: units, [llength $groups] groups of registers and macros ([expr {[clock seconds] - $start}] s)"

  # Give each output to the registers and macros that drive it
  foreach port [all_outputs] {
    set units {}
    foreach cell [get_fanin -to $port -startpoints_only -only_cells] {
      if {[info exists owner($cell)]} {
        lappend units $owner($cell)
      }
    }
    set unit [common_unit $units]
    if {![info exists ends($unit)]} {
      set ends($unit) {}
      lappend groups $unit
    }
    lappend ends($unit) $port
  }

  # Mark the gates in the input cone of each group
  foreach unit $groups {
    if {[llength $ends($unit)] == 0} {
      continue
    }
    foreach cell [get_fanin -to $ends($unit) -only_cells] {
      if {![info exists owner($cell)]} {
        lappend reach($cell) $unit
      }
    }
  }
  puts "== synth: units, cones traced ([expr {[clock seconds] - $start}] s)"

  # Add up each group and every group above it
  foreach cell [get_cells *] {
    if {[info exists owner($cell)]} {
      set unit $owner($cell)
    } elseif {[info exists reach($cell)]} {
      set unit [common_unit [lsort -unique $reach($cell)]]
    } else {
      set unit ""
    }
    set area [get_property $cell area]
    set macro [info exists is_macro($cell)]
    set levels [split $unit .]
    for {set length 0} {$length <= [llength $levels]} {incr length} {
      set key [join [lrange $levels 0 [expr {$length - 1}]] .]
      if {![info exists total($key)]} {
        set total($key) [list 0 0 0 0.0 0.0]
      }
      lassign $total($key) cells flops macros cell_area macro_area
      incr cells
      if {[info exists is_register($cell)]} {
        incr flops
      }
      if {$macro} {
        incr macros
        set macro_area [expr {$macro_area + $area}]
      }
      set total($key) [list $cells $flops $macros [expr {$cell_area + $area}] $macro_area]
    }
  }

  set handle [open $path w]
  puts $handle [format "%-48s %10s %10s %7s %13s %13s" unit cells registers macros "area (um2)" "macro (um2)"]
  foreach key [lsort [array names total]] {
    lassign $total($key) cells flops macros cell_area macro_area
    set label [expr {$key eq "" ? "(all)" : $key}]
    puts $handle [format "%-48s %10d %10d %7d %13.1f %13.1f" $label $cells $flops $macros $cell_area $macro_area]
  }
  close $handle
  puts "== synth: units written to $path ([expr {[clock seconds] - $start}] s)"
}

# Report units down to three levels unless told otherwise
set unit_depth 3
if {[info exists ::env(SYNTH_UNIT_DEPTH)] && $::env(SYNTH_UNIT_DEPTH) ne ""} {
  set unit_depth $::env(SYNTH_UNIT_DEPTH)
}
report_units $out/units.rpt $unit_depth

# Read a figure from a report line of the form "name value"
proc report_figure {path name} {
  set handle [open $path]
  set text [read $handle]
  close $handle
  if {[regexp -line "^$name (\\S+)" $text -> value]} {
    return $value
  }
  return "none"
}

proc count_lines {path pattern} {
  set handle [open $path]
  set count 0
  foreach line [split [read $handle] "\n"] {
    if {[regexp $pattern $line]} {
      incr count
    }
  }
  close $handle
  return $count
}

# Summary
set macros 0
set macro_area 0.0
foreach cell [get_cells *] {
  if {[get_property $cell is_macro]} {
    incr macros
    set macro_area [expr {$macro_area + [get_property $cell area]}]
  }
}
set summary {}
foreach {label value} [list \
  top $top \
  cells [report_figure $out/results.rpt cells] \
  registers [report_figure $out/results.rpt registers] \
  macros $macros \
  "area (um2)" [report_figure $out/results.rpt area] \
  "macro area (um2)" [format %.1f $macro_area] \
  "worst setup slack, unbuffered" "[report_figure $out/results.rpt {worst slack}] ps" \
  "failing endpoints, unbuffered" [count_lines $out/failing.rpt {^Endpoint }]] {
  lappend summary [format "%-30s %s" $label $value]
}
set handle [open $out/summary.txt w]
puts $handle [join $summary "\n"]
close $handle
