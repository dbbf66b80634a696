tb_l1c_link_rx.sv
