# Readout: events leave in accept order with none lost, duplicated or made up
# Unbounded: k-induction at depth 20, helped by invariants in the harness that tie the checker's
# counts and the watched event number to the accept pipeline, the descriptor queue, the copy
# engine, the derandomizer headers and the stream pointers.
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
read_slang --no-synthesis-define -D FORMAL -D ORDER_INDUCTION -F rtl/l1c.f rtl/check/l1c_readout_flow_checker.sv l1c_formal_reset.sv l1c_readout_formal.sv --top l1c_readout_formal
script readout_model.ys
chformal -assert -remove l1c_readout_formal/*drop_only_while_busy
chformal -assert -remove l1c_readout_formal/*ready_sink_served
chformal -assert -remove l1c_readout_formal/*pending_matches_queues

[files]
rtl
dv/formal/proof_sizes.sh
dv/formal/l1c_formal_reset.sv
dv/formal/l1c_readout_formal.sv
dv/formal/readout_model.ys
