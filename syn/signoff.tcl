# figures of the routed unit, read by layout_report.py
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# slack at each corner
foreach corner $::env(CORNERS) {
  puts $report [format "corner %s setup %.1f hold %.1f setup_tns %.1f hold_tns %.1f" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner] \
    [total_negative_slack -max -corner $corner] [total_negative_slack -min -corner $corner]]
}

# cells and area, leaving out fill, taps and end caps
set block [ord::get_db_block]
set cells 0
set macros 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {$type ne "CORE"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report [format "cells %d macros %d area %.1f" $cells $macros $area]

# signal nets with two or more pins and no wire
set nets 0
set unrouted 0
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
puts $report "nets $nets unrouted $unrouted"

close $report

# ports without a delay, an empty file when every port has one
check_setup -no_input_delay -no_output_delay > $::env(REPORTS_DIR)/6_port_delays.rpt
