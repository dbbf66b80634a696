tb_l1c_window.sv
