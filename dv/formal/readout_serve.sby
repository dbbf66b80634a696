# Readout: a complete event waits at most StallBound cycles at a ready sink
# Unbounded: k-induction at depth 20, helped by invariants in the harness that tie the record
# buffer to the fetch and load positions and the stream pointers to the copy engine.
# Size: 2 descriptors, 2 derandomizer events, 16 ring records, 4-bit event numbers, busy levels
# reset to 2 and 1. The record stores and the window timing are cut, so record words, window
# arrival, record checks and the ring lifetime guard are free.

[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
! bash proof_sizes.sh readout
read_slang --no-synthesis-define -D FORMAL -D SERVE_INDUCTION -F rtl/l1c.f rtl/check/l1c_readout_flow_checker.sv l1c_formal_reset.sv l1c_readout_formal.sv --top l1c_readout_formal
script readout_model.ys
chformal -assert -remove l1c_readout_formal/*event_in_accept_order
chformal -assert -remove l1c_readout_formal/*outstanding_bounded
chformal -assert -remove l1c_readout_formal/*no_event_without_accept
chformal -assert -remove l1c_readout_formal/*drop_only_while_busy
chformal -assert -remove l1c_readout_formal/*pending_matches_queues

[files]
rtl
dv/formal/proof_sizes.sh
dv/formal/l1c_formal_reset.sv
dv/formal/l1c_readout_formal.sv
dv/formal/readout_model.ys
