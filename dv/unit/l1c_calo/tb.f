tb_l1c_calo.sv
