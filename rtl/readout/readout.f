l1c_readout_pkg.sv
l1c_readout_regs.sv
l1c_readout_accept.sv
l1c_readout_queue.sv
l1c_readout_ring.sv
l1c_readout_copy.sv
l1c_readout_derand.sv
l1c_readout_stream.sv
l1c_readout_busy.sv
l1c_readout_events.sv
l1c_readout.sv
