# Timing of the linked top

set report_file $::env(L1C_REPORT)
set path_count 10

# Read libraries, netlists and constraints
#
# Silence three library warnings that every ASAP7 run prints: timing groups
# on output pins (1212), arcs that the FF corner has and SS lacks (1111) and
# the macro files read for both corners (1140). Any other warning fails.
suppress_msg 1111 1140 1212
define_corners WC BC
foreach lib $::env(L1C_WC_LIBS) {
  read_liberty -corner WC $lib
}
foreach lib $::env(L1C_BC_LIBS) {
  read_liberty -corner BC $lib
}
foreach netlist $::env(L1C_NETLISTS) {
  read_verilog $netlist
}
link_design l1c_top
read_sdc $::env(L1C_SDC)
set_cmd_units -time ps -capacitance fF -distance um

# Name the unit instance that holds a pin, or the port
proc pin_unit { pin } {
  if { [sta::Pin_is_top_level_port $pin] } {
    return port
  }
  return [lindex [split [get_full_name $pin] /] 0]
}

proc write_paths { out paths } {
  puts $out [format "%-4s %9s  %-16s %-16s %-50s %s" rank slack from to startpoint endpoint]
  set rank 0
  foreach path_end $paths {
    incr rank
    set start [get_property $path_end startpoint]
    set end [get_property $path_end endpoint]
    puts $out [format "%-4d %9.1f  %-16s %-16s %-50s %s" $rank \
      [get_property $path_end slack] [pin_unit $start] [pin_unit $end] \
      [get_full_name $start] [get_full_name $end]]
  }
}

set out [open $report_file w]
puts $out "design l1c_top, linked from unit netlists"
puts $out "corner WC"
puts $out [format "clock period %.0f ps" [get_property [get_clocks core_clock] period]]

# Worst setup slack
#
# Path objects last only until the next timing query, so each list is
# written out before the next one is asked for.
set total_negative [total_negative_slack -corner WC -max]
set paths [find_timing_paths -path_delay max -corner WC \
  -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
if { [llength $paths] == 0 } {
  puts $out "worst setup slack: none (no constrained path)"
} else {
  puts $out [format "worst setup slack: %.1f ps" [get_property [lindex $paths 0] slack]]
}
puts $out [format "total negative setup slack: %.1f ps" $total_negative]
puts $out ""
puts $out "worst setup paths at WC"
write_paths $out $paths

# Worst paths between units
set unit_pins [get_pins -quiet {u_*/*}]
puts $out ""
puts $out "worst setup paths at WC that cross a unit boundary"
if { [llength $unit_pins] == 0 } {
  puts $out "none (no unit port)"
} else {
  write_paths $out [find_timing_paths -path_delay max -corner WC -through $unit_pins \
    -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
}

# Worst hold slack, for information before clock tree synthesis
puts $out ""
puts $out [format "hold slack at BC (ideal clock): %.1f ps" [worst_slack -corner BC -min]]

# Cells, registers, macros and area by unit
set counts [dict create]
foreach cell [get_cells -hierarchical *] {
  if { [get_property $cell liberty_cell] eq "NULL" } {
    continue
  }
  set key [list [lindex [split [get_full_name $cell] /] 0] [get_property $cell ref_name]]
  dict incr counts $key
}
set scopes {}
array set tally {}
foreach key [dict keys $counts] {
  lassign $key unit ref
  set number [dict get $counts $key]
  set area [get_property [lindex [get_lib_cells */$ref] 0] area]
  if { [string match fake* $ref] } {
    set kind macros
  } elseif { [regexp {^(DFF|DHL|DLL|SDF|ASYNC_DFF|ICG)} $ref] } {
    set kind registers
  } else {
    set kind logic
  }
  if { [lsearch -exact $scopes $unit] < 0 } {
    lappend scopes $unit
  }
  foreach scope [list $unit total] {
    foreach {field value} [list $kind $number ${kind}_area [expr { $number * $area }]] {
      if { ![info exists tally($scope,$field)] } {
        set tally($scope,$field) 0
      }
      set tally($scope,$field) [expr { $tally($scope,$field) + $value }]
    }
  }
}
proc field { scope name } {
  upvar tally tally
  if { [info exists tally($scope,$name)] } {
    return $tally($scope,$name)
  }
  return 0
}
puts $out ""
puts $out [format "%-16s %10s %10s %7s %14s %14s" unit cells registers macros \
  "cell area um2" "macro area um2"]
foreach scope [concat [lsort $scopes] total] {
  set cells [expr { [field $scope logic] + [field $scope registers] }]
  set area [expr { [field $scope logic_area] + [field $scope registers_area] }]
  puts $out [format "%-16s %10d %10d %7d %14.1f %14.1f" $scope $cells [field $scope registers] \
    [field $scope macros] $area [field $scope macros_area]]
}
puts $out ""
puts $out "cells: [expr { [field total logic] + [field total registers] }]"
puts $out "registers: [field total registers]"
puts $out [format "cell area: %.1f um^2" [expr { [field total logic_area] + [field total registers_area] }]]
puts $out "macros: [field total macros]"
puts $out [format "macro area: %.1f um^2" [field total macros_area]]

# Worst path in full
close $out
if { [llength $paths] > 0 } {
  report_checks -path_delay max -corner WC -fields {fanout slew cap} -digits 1 >> $report_file
}
puts "report written to $report_file"
