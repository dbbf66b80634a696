check/l1c_readout_checker.sv
