l1c_trig_table.sv
l1c_energy_sums.sv
