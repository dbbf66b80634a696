# Cassis-L1CT timing constraints
#
# One SDC serves the top and every unit. Times are in ps and loads in fF,
# the units of the ASAP7 cell libraries, which are read first.

set clk_period 2500
set clk_port_name clk_i

# Clock
create_clock -name core_clock -period $clk_period [get_ports $clk_port_name]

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

# Input delays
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
#
# The driving registers sit on the same balanced clock tree as the registers
# here, so a data input is timed from the clock at the first register it feeds
# (from the first register of the design if it feeds none). Timed from the
# ideal edge instead, every input would need a hold delay as long as the whole
# propagated clock tree, more than the hold repair can give a unit with wide
# inputs straight into registers. Before clock tree synthesis the clock is
# ideal and nothing changes. The reset is timed from the ideal edge: it reaches
# the registers through its own buffer tree, which has no such clock to match.
proc l1c_input_delay { ports min max } {
  if { [llength $ports] == 0 } {
    return
  }
  set clock_pins [all_registers -edge_triggered -clock_pins]
  if { [llength $clock_pins] == 0 } {
    set_input_delay -clock core_clock -min $min $ports
    set_input_delay -clock core_clock -max $max $ports
    return
  }
  set clock_pin_of {}
  foreach pin $clock_pins {
    dict set clock_pin_of [get_full_name [get_cells -of_objects $pin]] $pin
  }
  foreach port $ports {
    set reference [lindex $clock_pins 0]
    foreach pin [get_fanout -from $port -flat -endpoints_only] {
      # Skip output ports, which have no cell, on a path through the unit
      if { [sta::Pin_is_top_level_port $pin] } {
        continue
      }
      set cell [get_full_name [get_cells -of_objects $pin]]
      if { [dict exists $clock_pin_of $cell] } {
        set reference [dict get $clock_pin_of $cell]
        break
      }
    }
    set_input_delay -clock core_clock -min $min -reference_pin $reference $port
    set_input_delay -clock core_clock -max $max -reference_pin $reference $port
  }
}
proc l1c_output_delay { ports min max } {
  if { [llength $ports] > 0 } {
    set_output_delay -clock core_clock -min $min $ports
    set_output_delay -clock core_clock -max $max $ports
  }
}

l1c_input_delay $lane_inputs 50 500
l1c_input_delay $command_inputs 50 500
l1c_input_delay $apb_inputs 50 1000
l1c_input_delay $stream_inputs 50 1000
l1c_input_delay $unit_inputs 50 500
if { [llength $reset_ports] > 0 } {
  set_input_delay -clock core_clock -min 50 $reset_ports
  set_input_delay -clock core_clock -max 500 $reset_ports
}

# Output delays
#
# The min delay is the hold time of the capturing register, about 10 ps at the
# fast corner, with no credit for the wire. The max delay is the route to the
# capturing register plus its setup time, sized as for the inputs.
l1c_output_delay $lane_outputs 10 500
l1c_output_delay $busy_outputs 10 500
l1c_output_delay $apb_outputs 10 1000
l1c_output_delay $stream_outputs 10 1000
l1c_output_delay $unit_outputs 10 500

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
