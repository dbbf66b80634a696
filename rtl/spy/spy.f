l1c_spy.sv
