tb_l1c_energy_sums.sv
