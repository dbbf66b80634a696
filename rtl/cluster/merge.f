l1c_merge_pkg.sv
l1c_presort.sv
l1c_iso_store.sv
l1c_merge_sort.sv
