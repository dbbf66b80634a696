l1c_cluster.sv
