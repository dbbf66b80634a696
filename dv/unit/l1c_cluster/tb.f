tb_l1c_cluster.sv
