check/l1c_readout_checker.sv
check/l1c_serial_store_checker.sv
check/l1c_jet_finder_checker.sv
check/l1c_jet_sort_checker.sv
check/l1c_out_framer_checker.sv
check/l1c_ctrl_checker.sv
check/l1c_link_rx_checker.sv
check/l1c_lane_rx_checker.sv
check/l1c_tower_cal_checker.sv
check/l1c_tower_cal_columns_checker.sv
check/l1c_pileup_checker.sv
check/l1c_window_checker.sv
check/l1c_energy_sums_checker.sv
check/l1c_cluster_checker.sv
check/l1c_spy_checker.sv
check/l1c_merge_sort_checker.sv
check/l1c_readout_flow_checker.sv
check/l1c_merge_rank_checker.sv
check/l1c_bank_switch_checker.sv
check/l1c_out_order_checker.sv
check/l1c_deskew_align_checker.sv
