../common/l1c_tb_random_pkg.sv
tb_ctrl_pkg.sv
tb_ctrl_stub_unit.sv
tb_l1c_ctrl.sv
