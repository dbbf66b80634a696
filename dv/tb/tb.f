+incdir+.
l1c_tb_if.sv
l1c_tb_pkg.sv
tb_l1c_top.sv
