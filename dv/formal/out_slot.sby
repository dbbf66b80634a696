# Output framer: every crossing the read timebase reads leaves as exactly one frame, its header
# at the fixed slot after the header beat leaves the receiver, with the same crossing number
# Size: as the output order proof
# Unbounded: k-induction at depth 30, long enough for the first frame to reach the lanes.

[options]
mode prove
depth 30

[engines]
smtbmc yices

[script]
! bash proof_sizes.sh timebase 8
read_slang --no-synthesis-define -D FORMAL -F rtl/l1c.f rtl/check/l1c_out_order_checker.sv l1c_formal_pkg.sv l1c_formal_reset.sv l1c_deskew_formal.sv l1c_out_order_formal.sv --top l1c_out_order_formal
script out_order_model.ys
chformal -assert -remove l1c_out_order_formal/*frame_gap_in_range
chformal -assert -remove l1c_out_order_formal/*crossing_follows
chformal -assert -remove l1c_out_order_formal/*orbit_wraps_alike
chformal -assert -remove l1c_out_order_formal/*timebase_*
chformal -assert -remove l1c_out_order_formal/*restart_has_header
chformal -assert -remove l1c_out_order_formal/*wrap_matches_orbit

[files]
rtl
dv/formal/proof_sizes.sh
dv/formal/l1c_formal_pkg.sv
dv/formal/l1c_formal_reset.sv
dv/formal/l1c_deskew_formal.sv
dv/formal/l1c_out_order_formal.sv
dv/formal/out_order_model.ys
