l1c_link_pkg.sv
l1c_crc32_step.sv
l1c_elastic_buffer.sv
l1c_lane_rx.sv
l1c_deskew.sv
l1c_link_regs.sv
l1c_link_rx.sv
