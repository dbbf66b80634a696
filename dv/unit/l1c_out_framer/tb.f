tb_l1c_out_framer.sv
