tb_l1c_jet_finder.sv
