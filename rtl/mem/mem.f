l1c_ram_sp.sv
l1c_ram_dp.sv
l1c_serial_store.sv
