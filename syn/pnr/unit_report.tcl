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

# One path as "slack levels start end". Levels count the cells after the
# launching register or input port, buffers included.
proc path_figures {path_end} {
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]

  # The pins run from the end back to the start, which is a port, a
  # register's output or its clock pin, and past a clock pin they follow the
  # clock tree.
  set levels 0
  foreach pin [[$path_end path] pins] {
    if {$pin eq $start} {
      break
    }
    if {[get_property $pin direction] eq "output"} {
      incr levels
    }
  }
  if {![sta::Pin_is_top_level_port $start] && [get_property $start direction] ne "output"} {
    incr levels -1
  }
  return [format "%.1f %d %s %s" [expr {[$path_end slack] * 1e12}] $levels \
    [get_full_name $start] [get_full_name $end]]
}

# worst path of one check at one corner
proc worst_path {delay corner} {
  set path_end [lindex [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack] 0]
  if {$path_end eq ""} {
    error "no $delay path at corner $corner"
  }
  return [path_figures $path_end]
}

# instance of the top level that holds a pin, empty for a port
proc top_instance {pin} {
  if {[sta::Pin_is_top_level_port $pin]} {
    return ""
  }
  regexp {^[^./]+} [get_full_name $pin] name
  return $name
}

# Worst path from one instance of the top level to another, among the worst
# paths of the check, or "none" if none of them crosses.
proc worst_crossing {delay corner} {
  foreach path_end [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
                      -group_path_count 20000 -endpoint_path_count 10] {
    set from [top_instance [get_property $path_end startpoint]]
    set to [top_instance [get_property $path_end endpoint]]
    if {$from ne "" && $to ne "" && $from ne $to} {
      return [path_figures $path_end]
    }
  }
  return none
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
  puts $report "setup_path_$corner [worst_path max $corner]"
  puts $report "hold_path_$corner [worst_path min $corner]"
}

# A whole block (one that holds the reset synchronizer) also gets the worst
# paths between its units and the queues of its top level.
if {[llength [get_cells -quiet u_rst_sync*]]} {
  foreach corner $::env(CORNERS) {
    puts $report "setup_cross_$corner [worst_crossing max $corner]"
    puts $report "hold_cross_$corner [worst_crossing min $corner]"
  }
}
puts $report "unrouted_nets $unrouted"
close $report
