# Synthesis timing and size report
#
# Run through the flow's "run" target after its synth step. Writes the report
# named by L1C_REPORT: worst setup slack at the slow corner, the ten worst
# paths, and cell count and area.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_file $::env(L1C_REPORT)
set corner WC
set path_count 10
set_cmd_units -time ps -capacitance fF -distance um

# Count combinational cells on a path, the launching register excluded
proc path_levels { path_end } {
  set levels 0
  set first 1
  set from_register 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { $first } {
      set first 0
      set from_register [expr { ![sta::Pin_is_top_level_port $pin] }]
    }
    if { [sta::Pin_is_top_level_port $pin] } {
      continue
    }
    if { [get_property $pin direction] eq "output" } {
      incr levels
    }
  }
  if { $from_register && $levels > 0 } {
    incr levels -1
  }
  return $levels
}

proc pin_name { pin } {
  return [get_full_name $pin]
}

set out [open $report_file w]
puts $out "design $::env(DESIGN_NAME)"
puts $out "corner $corner"
puts $out "clock period [get_property [get_clocks core_clock] period] ps"

# Worst setup slack
#
# Path objects are only valid until the next timing query, so the total
# negative slack is taken first and the paths are used before any other query.
set total_negative [total_negative_slack -corner $corner -max]
set paths [find_timing_paths -path_delay max -corner $corner \
  -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
if { [llength $paths] == 0 } {
  puts $out "worst setup slack: none (no constrained path)"
} else {
  set worst [get_property [lindex $paths 0] slack]
  puts $out [format "worst setup slack: %.1f ps" $worst]
}
puts $out [format "total negative setup slack: %.1f ps" $total_negative]

# Ten worst paths
puts $out ""
puts $out "worst setup paths at $corner"
puts $out [format "%-4s %10s %7s  %-60s %s" rank slack levels startpoint endpoint]
set rank 0
foreach path_end $paths {
  incr rank
  set slack [get_property $path_end slack]
  set start [pin_name [get_property $path_end startpoint]]
  set end [pin_name [get_property $path_end endpoint]]
  puts $out [format "%-4d %10.1f %7d  %-60s %s" $rank $slack [path_levels $path_end] $start $end]
}


# Worst slack of each register, bits merged
#
# Names the stages behind the worst paths, for example a multiply whose
# endpoints sit below a wide adder tree in the list above.
set register_slack [dict create]
foreach pin [all_registers -data_pins] {
  set slack [get_property $pin slack_max]
  if { $slack eq "" || $slack eq "INF" || $slack > 1e20 } {
    continue
  }
  set name [get_full_name $pin]
  regsub {\$_[A-Z0-9_]+_/[A-Z0-9]+$} $name {} name
  regsub {/[A-Z0-9]+$} $name {} name
  regsub {\[[0-9]+\]$} $name {} name
  if { ![dict exists $register_slack $name] || $slack < [lindex [dict get $register_slack $name] 0] } {
    dict set register_slack $name [list $slack $pin]
  }
}
set register_rows {}
dict for {name entry} $register_slack {
  lappend register_rows [list $name {*}$entry]
}
set register_rows [lsort -real -index 1 $register_rows]
puts $out ""
puts $out "worst setup slack per register at $corner, bits merged (20 worst)"
puts $out [format "%10s %7s  %-40s %s" slack levels register startpoint]
foreach row [lrange $register_rows 0 19] {
  lassign $row name slack pin
  set path_end [lindex [find_timing_paths -path_delay max -corner $corner -to $pin] 0]
  set start [pin_name [get_property $path_end startpoint]]
  puts $out [format "%10.1f %7d  %-40s %s" $slack [path_levels $path_end] $name $start]
}

# Worst hold slack, for information before clock tree synthesis
puts $out ""
puts $out [format "worst hold slack at BC (ideal clock): %.1f ps" \
  [worst_slack -corner BC -min]]

# Port boundary
#
# A layout part must meet its neighbours at registers: no input may reach an output without a
# register, and every output should leave a register, through buffers at most.
set data_inputs {}
foreach port [all_inputs] {
  if { [get_full_name $port] ne "clk_i" } {
    lappend data_inputs $port
  }
}
set through 0
if { [llength $data_inputs] > 0 && [llength [all_outputs]] > 0 } {
  set through [llength [find_timing_paths -from $data_inputs -to [all_outputs] -path_delay max \
    -corner $corner -group_path_count 1000000 -endpoint_path_count 1]]
}
set logic_outputs {}
foreach port [all_outputs] {
  set path_end [lindex [find_timing_paths -to $port -path_delay max -corner $corner] 0]
  if { $path_end eq "" } {
    continue
  }
  set start [get_property $path_end startpoint]
  set start_cell ""
  if { ![sta::Pin_is_top_level_port $start] } {
    set start_cell [get_full_name [get_cells -of_objects $start]]
  }
  set logic 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [sta::Pin_is_top_level_port $pin] || [get_property $pin direction] ne "output" } {
      continue
    }
    set cell [get_cells -of_objects $pin]
    if { [get_full_name $cell] ne $start_cell &&
         ![string match BUF* [get_property [get_lib_cells -of_objects $cell] name]] } {
      incr logic
    }
  }
  if { $logic > 0 } {
    lappend logic_outputs [get_full_name $port]
  }
}
puts $out ""
puts $out "input-to-output paths: $through"
puts $out "outputs with logic after their register: [llength $logic_outputs]"
foreach name [lrange $logic_outputs 0 9] {
  puts $out "  $name"
}

# Cells and area
set block [ord::get_db_block]
set dbu [$block getDefUnits]
set cells 0
set registers 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
  if { [$master isBlock] } {
    incr macros
    set macro_area [expr { $macro_area + $area }]
  } else {
    incr cells
    set cell_area [expr { $cell_area + $area }]
    if { [$master isSequential] } {
      incr registers
    }
  }
}
puts $out ""
puts $out "cells: $cells"
puts $out "registers: $registers"
puts $out [format "cell area: %.1f um^2" $cell_area]
puts $out "macros: $macros"
puts $out [format "macro area: %.1f um^2" $macro_area]

# Worst path in full
puts $out ""
close $out
if { [llength $paths] > 0 } {
  report_checks -path_delay max -corner $corner -fields {fanout slew cap} \
    -digits 1 >> $report_file
}
puts "report written to $report_file"
