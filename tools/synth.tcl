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
