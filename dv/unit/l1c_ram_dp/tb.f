../common/l1c_tb_random_pkg.sv
tb_ram_dp_case.sv
tb_l1c_ram_dp.sv
