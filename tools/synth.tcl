# file lists follow the -F rule: paths are relative to the list
proc list_files {list_file} {
  set dir [file dirname $list_file]
  set handle [open $list_file]
  set text [regsub -all -line {(//|#).*$} [read $handle] {}]
  close $handle
  set files {}
  set words [regexp -all -inline {\S+} $text]
  for {set i 0} {$i < [llength $words]} {incr i} {
    set word [lindex $words $i]
    if {$word eq "-F"} {
      incr i
      lappend files {*}[list_files [file join $dir [lindex $words $i]]]
    } elseif {[string index $word 0] eq "-" || [string index $word 0] eq "+"} {
      error "$list_file: option $word is not read here"
    } else {
      lappend files [file join $dir $word]
    }
  }
  return $files
}

set top $::env(SYNTH_TOP)
set out $::env(SYNTH_OUT)

# libraries, macros last
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}

# sources
set rtl_options [list -top $top]
foreach define $::env(SYNTH_DEFINES) {
  lappend rtl_options -define $define
}
foreach parameter $::env(SYNTH_PARAMS) {
  lappend rtl_options -parameter $parameter
}
read_rtl {*}$rtl_options {*}[list_files $::env(SYNTH_LIST)]

set_design_rules -same_polarity

# Units are optimized across their borders, and each cell is then placed in
# a unit, so that the flat netlist names every cell by its unit.
set by_unit [expr {[info exists ::env(SYNTH_BY_UNIT)] && $::env(SYNTH_BY_UNIT) ne ""}]
if {$by_unit} {
  set_keep_hierarchy -all -across
}

# Count the load of wide fan-outs to register and macro pins, which the
# default estimate leaves to layout; the netlist itself stays unbuffered.
set_layout_estimate -figures {pin_trees 4}
set_thread_count $::env(SYNTH_THREADS)
read_sdc $::env(SYNTH_SDC)

# the inner stages guide the equivalence check of a layout
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  synthesize -stages $::env(SYNTH_STAGES)
} else {
  synthesize
}
if {$by_unit} {
  write_netlist -flat -paths $out/$top.v
} else {
  write_netlist $out/$top.v
}

# reports
report_results > $out/results.rpt
report_cell_usage -flat > $out/cells.rpt
report_memories > $out/memories.rpt
report_checks -path_count 20000 -format end > $out/endpoints.rpt
report_checks -path_count 5 > $out/paths.rpt
report_estimate > $out/estimate.rpt
