l1c_jet_finder.sv
l1c_jet_sort.sv
