# Layout corner report

# Hook after the flow's final report: worst slack at every corner, routing and size

# Bound the ports by the routed clock arrivals
source [file join [file dirname [info script]] clock_bound.tcl]

set report_file $::env(REPORTS_DIR)/6_corners.rpt
set_cmd_units -time ps
set out [open $report_file w]
puts $out "design $::env(DESIGN_NAME)"
puts $out "geometry $::env(GEOMETRY)"
puts $out [format "clock period %.0f ps" [get_property [get_clocks core_clock] period]]

# Time each corner
foreach corner $::env(CORNERS) {
  puts $out [format "corner %s worst setup slack: %.1f ps" $corner \
    [sta::worst_slack -corner $corner -max]]
  puts $out [format "corner %s worst hold slack: %.1f ps" $corner \
    [sta::worst_slack -corner $corner -min]]
  puts $out [format "corner %s total negative setup slack: %.1f ps" $corner \
    [total_negative_slack -corner $corner -max]]
  puts $out [format "corner %s total negative hold slack: %.1f ps" $corner \
    [total_negative_slack -corner $corner -min]]
}

# Count signal nets without wires
set block [ord::get_db_block]
set signal_nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $out "signal nets: $signal_nets"
puts $out "unrouted nets: $unrouted"

# Count logic cells and macros, fill and tap cells left out
set dbu [$block getDefUnits]
set cells 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } elseif { [$master getType] in {CORE CORE_TIEHIGH CORE_TIELOW CORE_ANTENNACELL} } {
    incr cells
    set cell_area [expr { $cell_area + $area }]
  }
}
set die [$block getDieArea]
set die_area [expr { double([$die dx]) * [$die dy] / $dbu / $dbu }]
puts $out "cells: $cells"
puts $out [format "cell area: %.1f um^2" $cell_area]
puts $out "macros: $macros"
puts $out [format "macro area: %.1f um^2" $macro_area]
puts $out [format "die area: %.1f um^2" $die_area]
close $out
puts "corner report written to $report_file"
