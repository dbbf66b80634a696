tb_l1c_spy.sv
