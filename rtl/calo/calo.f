l1c_recip_table.sv
l1c_window_pkg.sv
l1c_tower_cal_pkg.sv
l1c_tower_cal_table.sv
l1c_tower_cal_reject.sv
l1c_tower_cal_columns.sv
l1c_tower_cal.sv
l1c_pileup.sv
l1c_window_row.sv
l1c_window_sum9.sv
l1c_window_max9.sv
l1c_window_sum3.sv
l1c_window_max3.sv
l1c_window.sv
