tb_l1c_readout.sv
