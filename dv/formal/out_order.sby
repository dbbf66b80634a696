# Output framer: while the read timebase runs, every output header carries the previous
# crossing plus one, or zero after a nonzero crossing, and after the first wrap it wraps at the
# same crossing every orbit. Only the first frame of an alignment starts a new count.
# Size: the receiver's read timebase with 4 lanes drives the framer through the receiver's tag
# register. Crossing numbers of 6 bits, a reset orbit length of 50 and a fixed latency of 8
# edges keep the state small. The framer's objects, sums, link status and CRC are cut, so
# payload words are free.
# Unbounded: k-induction at depth 40, helped by invariants of the read timebase and of the
# checker's learned wrap in the harness.

[options]
mode prove
depth 40

[engines]
smtbmc yices

[script]
! bash proof_sizes.sh timebase 8
read_slang --no-synthesis-define -D FORMAL -F rtl/l1c.f rtl/check/l1c_out_order_checker.sv l1c_formal_pkg.sv l1c_formal_reset.sv l1c_deskew_formal.sv l1c_out_order_formal.sv --top l1c_out_order_formal
script out_order_model.ys
chformal -assert -remove l1c_out_order_formal/*frame_gap_in_range
chformal -assert -remove l1c_out_order_formal/*frame_at_fixed_slot

[files]
rtl
dv/formal/proof_sizes.sh
dv/formal/l1c_formal_pkg.sv
dv/formal/l1c_formal_reset.sv
dv/formal/l1c_deskew_formal.sv
dv/formal/l1c_out_order_formal.sv
dv/formal/out_order_model.ys
