# Figures of one routed unit for syn/pnr/report.py, one "name value" a line

set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]

# logic cells and macros, without fillers, taps and decaps
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_WELLTAP CORE_SPACER CORE_ANTENNACELL}} {
    continue
  }
  if {[string match DECAP* [$master getName]] || [string match TAPCELL* [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $microns / $microns}]
}

# signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}

set report [open [file join $::env(REPORTS_DIR) 6_unit.rpt] w]
puts $report "design $::env(DESIGN_NAME)"
puts $report "cells $cells"
puts $report [format "area %.1f" $area]
foreach corner $::env(CORNERS) {
  puts $report [format "setup_wns_%s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "setup_tns_%s %.1f" $corner [total_negative_slack -max -corner $corner]]
  puts $report [format "hold_wns_%s %.1f" $corner [worst_slack -min -corner $corner]]
  puts $report [format "hold_tns_%s %.1f" $corner [total_negative_slack -min -corner $corner]]
}
puts $report "unrouted_nets $unrouted"
close $report
