l1c_ctrl_pkg.sv
l1c_fc_decoder.sv
l1c_timebase.sv
l1c_apb_slave.sv
l1c_ctrl_regs.sv
l1c_rate_counters.sv
l1c_ctrl.sv
