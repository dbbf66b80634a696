l1c_recip_table.sv
l1c_window_pkg.sv
l1c_tower_cal.sv
l1c_pileup.sv
l1c_window_row.sv
l1c_window_shared.sv
l1c_window_centre.sv
l1c_window_buffer.sv
l1c_window.sv
