l1c_pkg.sv
if/l1c_raw_if.sv
if/l1c_tower_if.sv
if/l1c_site_if.sv
if/l1c_rho_if.sv
if/l1c_jet_cand_if.sv
if/l1c_obj_if.sv
if/l1c_sums_if.sv
if/l1c_link_status_if.sv
if/l1c_record_if.sv
if/l1c_cfg_if.sv
if/l1c_fc_if.sv
if/l1c_cluster_if.sv
if/l1c_spy_if.sv
if/l1c_timing_count_if.sv
-F mem/mem.f
-F link/link.f
-F calo/calo.f
-F jet/jet.f
-F cluster/merge.f
-F cluster/cluster.f
-F sums/sums.f
-F out/out.f
-F readout/readout.f
-F spy/spy.f
-F ctrl/ctrl.f
l1c_top.sv
