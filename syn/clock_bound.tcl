# Port delays against the built clock tree

# Read the SDC again with the clock propagated, so that each port is bounded by the clock arrivals at its own registers
set_propagated_clock [all_clocks]
read_sdc [file join [file dirname [info script]] constraints.sdc]
