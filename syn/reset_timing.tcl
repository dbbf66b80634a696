# Reset timing after placement

# Time the reset paths now that repair_design has buffered the reset net
set reset_ports [get_ports -quiet rst_ni]
if { [llength $reset_ports] > 0 } {
  unset_path_exceptions -from $reset_ports
}
