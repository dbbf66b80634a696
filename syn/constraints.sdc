# Cassis-L1CT timing constraints
#
# One SDC serves the top and every unit. Times are in ps and loads in fF,
# the units of the ASAP7 cell libraries, which are read first.

set clk_period 2500
set clk_port_name clk_i

# Clock, kept when the layout hook reads this file again after clock tree synthesis
if { [llength [get_clocks -quiet core_clock]] == 0 } {
  create_clock -name core_clock -period $clk_period [get_ports $clk_port_name]
}

# Port groups of the top
proc l1c_ports { patterns } {
  set found {}
  foreach pattern $patterns {
    set ports [get_ports -quiet $pattern]
    if { [llength $ports] > 0 } {
      lappend found {*}$ports
    }
  }
  return $found
}

set reset_ports [l1c_ports {rst_ni}]
set lane_inputs [l1c_ports {rx_valid_i* rx_ctrl_i* rx_data_i*}]
set command_inputs [l1c_ports {fc_valid_i fc_word_i*}]
set apb_inputs [l1c_ports {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i*}]
set stream_inputs [l1c_ports {m_axis_tready_i}]
set lane_outputs [l1c_ports {tx_valid_o* tx_ctrl_o* tx_data_o*}]
set apb_outputs [l1c_ports {prdata_o* pready_o pslverr_o}]
set stream_outputs [l1c_ports {m_axis_tvalid_o m_axis_tdata_o* m_axis_tlast_o}]
set busy_outputs [l1c_ports {busy_o}]

# Everything else is a unit port facing another unit
set clock_ports [get_ports $clk_port_name]
set named_inputs [concat $reset_ports $lane_inputs $command_inputs $apb_inputs $stream_inputs]
set named_outputs [concat $lane_outputs $apb_outputs $stream_outputs $busy_outputs]
set unit_inputs {}
foreach port [all_inputs] {
  if { [lsearch -exact $named_inputs $port] < 0 && [lsearch -exact $clock_ports $port] < 0 } {
    lappend unit_inputs $port
  }
}
set unit_outputs {}
foreach port [all_outputs] {
  if { [lsearch -exact $named_outputs $port] < 0 } {
    lappend unit_outputs $port
  }
}

# Port delays
#
# Every data input comes from a register outside this block or unit: the lane
# words from the deserializer registers at the die edge, the fast-command word
# and the reset from one register each near the block, PSEL from the APB bridge
# after it decodes the address, TREADY from the stream sink's fill level, and a
# unit input from a register in a neighbouring unit. The earliest arrival is
# 50 ps, the clock-to-output delay of a register at the fast corner with no
# wire after it. The latest arrival is that register's slow-corner delay plus
# the route: 500 ps for the lane words, the fast-command word, the reset and a
# unit input (at most one buffered route across the block, 20 percent of the
# period), and 1000 ps for APB and TREADY, whose sources decode before driving.
# Every output goes to such a register. Its minimum delay is the negated hold
# time of the capturing register, about 10 ps at the fast corner, with no
# credit for the wire. Its maximum delay is the route to the capturing register
# plus its setup time, sized as for the inputs.
#
# The registers on the far side of a port sit on the same clock tree as the
# registers here, so a port is timed against the clock arrivals at its own
# registers rather than the ideal edge. Its far register is taken to be clocked
# anywhere between the earliest and the latest of them: an input's minimum
# delay counts from the earliest clock among the registers it feeds and its
# maximum delay from the latest, and an output's minimum delay from the latest
# clock among the registers that drive it and its maximum delay from the
# earliest. One reference pin carries both delays of a port, so the difference
# between the slow-corner arrivals is added to the maximum delay. A port with
# no register on its side of the unit is bounded by every register's clock.
# Before clock tree synthesis the clock is ideal and every reference adds
# nothing. The layout hook clock_bound.tcl reads this file again once the
# clock is propagated. The reset is timed from the ideal edge: it reaches the
# registers through its own buffer tree, which has no such clock to match.

# Arrival at every register clock pin, by cell: pin, fast and slow arrival
proc l1c_register_clocks { } {
  set clocks {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    set early [get_property $pin arrival_min_rise]
    set late [get_property $pin arrival_max_rise]
    if { $early eq "" || $late eq "" } {
      set early 0.0
      set late 0.0
    }
    dict set clocks [get_full_name [get_cells -of_objects $pin]] [list $pin $early $late]
  }
  return $clocks
}

# Clock entries of the registers among pins, or of every register if none
proc l1c_port_clocks { clocks pins } {
  set found {}
  foreach pin $pins {
    if { [sta::Pin_is_top_level_port $pin] } {
      continue
    }
    set cell [get_full_name [get_cells -of_objects $pin]]
    if { [dict exists $clocks $cell] } {
      dict set found $cell [dict get $clocks $cell]
    }
  }
  if { [dict size $found] == 0 } {
    return [dict values $clocks]
  }
  return [dict values $found]
}

# Reference entry by fast arrival, earliest or latest, and the slow-corner
# difference to add to the maximum delay
proc l1c_port_bound { entries reference_latest } {
  set reference [lindex $entries 0]
  set slow_low [lindex $reference 2]
  set slow_high $slow_low
  foreach entry $entries {
    set fast [lindex $entry 1]
    if { $reference_latest ? $fast > [lindex $reference 1] : $fast < [lindex $reference 1] } {
      set reference $entry
    }
    set slow_low [expr { min($slow_low, [lindex $entry 2]) }]
    set slow_high [expr { max($slow_high, [lindex $entry 2]) }]
  }
  if { $reference_latest } {
    set spread [expr { [lindex $reference 2] - $slow_low }]
  } else {
    set spread [expr { $slow_high - [lindex $reference 2] }]
  }
  return [list [lindex $reference 0] $spread]
}

proc l1c_input_delay { clocks ports min max } {
  foreach port $ports {
    if { [dict size $clocks] == 0 } {
      set_input_delay -clock core_clock -min $min $port
      set_input_delay -clock core_clock -max $max $port
      continue
    }
    set pins [get_fanout -from $port -flat -endpoints_only]
    lassign [l1c_port_bound [l1c_port_clocks $clocks $pins] 0] reference spread
    set_input_delay -clock core_clock -min $min -reference_pin $reference $port
    set_input_delay -clock core_clock -max [expr { $max + $spread }] -reference_pin $reference $port
  }
}

proc l1c_output_delay { clocks ports min max } {
  foreach port $ports {
    if { [dict size $clocks] == 0 } {
      set_output_delay -clock core_clock -min $min $port
      set_output_delay -clock core_clock -max $max $port
      continue
    }
    set pins [get_fanin -to $port -flat -startpoints_only]
    lassign [l1c_port_bound [l1c_port_clocks $clocks $pins] 1] reference spread
    set_output_delay -clock core_clock -min $min -reference_pin $reference $port
    set_output_delay -clock core_clock -max [expr { $max + $spread }] -reference_pin $reference $port
  }
}

set register_clocks [l1c_register_clocks]
l1c_input_delay $register_clocks $lane_inputs 50 500
l1c_input_delay $register_clocks $command_inputs 50 500
l1c_input_delay $register_clocks $apb_inputs 50 1000
l1c_input_delay $register_clocks $stream_inputs 50 1000
l1c_input_delay $register_clocks $unit_inputs 50 500
if { [llength $reset_ports] > 0 } {
  set_input_delay -clock core_clock -min 50 $reset_ports
  set_input_delay -clock core_clock -max 500 $reset_ports
}
l1c_output_delay $register_clocks $lane_outputs -10 500
l1c_output_delay $register_clocks $busy_outputs -10 500
l1c_output_delay $register_clocks $apb_outputs -10 1000
l1c_output_delay $register_clocks $stream_outputs -10 1000
l1c_output_delay $register_clocks $unit_outputs -10 500

# Port drive and load
#
# Every input is driven by a two-times buffer, the driver the flow assumes in
# synthesis, and every output sees about four buffer inputs.
set data_inputs [concat $named_inputs $unit_inputs]
if { [llength $data_inputs] > 0 } {
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
}
if { [llength [all_outputs]] > 0 } {
  set_load 2.0 [all_outputs]
}

# Reset before placement
#
# Leave the reset out of timing until the placer has buffered it. Before
# placement it is one net with a load on every register, and its delay says
# nothing about the routed block. The layout hook reset_timing.tcl removes
# this exception once the design is placed.
proc l1c_design_placed { } {
  if { [info commands ::ord::get_db_block] eq "" } {
    return 0
  }
  set block [::ord::get_db_block]
  if { $block eq "NULL" } {
    return 0
  }
  foreach inst [$block getInsts] {
    if { [[$inst getMaster] getType] ne "CORE" } {
      continue
    }
    return [$inst isPlaced]
  }
  return 0
}

if { [llength $reset_ports] > 0 && ![l1c_design_placed] } {
  set_false_path -from $reset_ports
}
