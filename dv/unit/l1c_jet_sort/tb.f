tb_l1c_jet_sort.sv
