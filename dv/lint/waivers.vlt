`verilator_config
// Lint waivers for the shipped build, one reason per line

// Package constants are shared by every unit and each unit reads only its own subset
lint_off -rule UNUSEDPARAM -file "*rtl/l1c_pkg.sv"
// The sort key leaves out the quality bits of the object word on purpose
lint_off -rule UNUSEDSIGNAL -file "*rtl/l1c_pkg.sv" -match "*'obj'*"
// Tag bits and site fields that no consumer reads
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/l1c_site_if.sv"
// Crossing and bank fields are carried on the bus although the current consumers take them from the tag
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/l1c_link_status_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/l1c_jet_cand_if.sv"
// The merge sorter takes only valid, beat and serial from the cluster tag
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/l1c_cluster_if.sv" -match "*'tag'*"
