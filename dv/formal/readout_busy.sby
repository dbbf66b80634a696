# Readout: an accept is dropped only while busy is asserted, and the pending count matches the
# queues
# Size: 2 descriptors, 2 derandomizer events, 16 ring records, 4-bit event numbers, busy levels
# reset to 2 and 1. The record stores and the window timing are cut, so record words, window
# arrival, record checks and the ring lifetime guard are free.

[options]
mode prove

[engines]
abc pdr

[script]
! bash proof_sizes.sh readout
read_slang --no-synthesis-define -D FORMAL -F rtl/l1c.f rtl/check/l1c_readout_flow_checker.sv l1c_formal_reset.sv l1c_readout_formal.sv --top l1c_readout_formal
script readout_model.ys
chformal -assert -remove l1c_readout_formal/*event_in_accept_order
chformal -assert -remove l1c_readout_formal/*outstanding_bounded
chformal -assert -remove l1c_readout_formal/*no_event_without_accept
chformal -assert -remove l1c_readout_formal/*ready_sink_served

[files]
rtl
dv/formal/proof_sizes.sh
dv/formal/l1c_formal_reset.sv
dv/formal/l1c_readout_formal.sv
dv/formal/readout_model.ys
