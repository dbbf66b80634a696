l1c_ram_sp.sv
