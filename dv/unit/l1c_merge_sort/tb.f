tb_l1c_merge_sort.sv
