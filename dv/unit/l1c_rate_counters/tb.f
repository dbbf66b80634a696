tb_l1c_rate_counters.sv
