../common/l1c_tb_random_pkg.sv
tb_l1c_readout.sv
