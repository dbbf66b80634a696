l1c_out_crc64.sv
l1c_out_framer.sv
