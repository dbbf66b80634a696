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
! bash timebase_sizes.sh rtl/l1c_pkg.sv 8
read_slang --no-synthesis-define -D FORMAL -F rtl/l1c.f rtl/check/l1c_out_order_checker.sv l1c_formal_reset.sv l1c_deskew_formal.sv l1c_out_order_formal.sv --top l1c_out_order_formal
prep -top l1c_out_order_formal
cutpoint w:u_out_framer.lane_objects w:u_out_framer.sum_words w:u_out_framer.status_bits w:u_out_framer.crc_field
opt_clean
chformal -assert -remove l1c_out_order_formal/*frame_gap_in_range
chformal -assert -remove l1c_out_order_formal/*crossing_follows
chformal -assert -remove l1c_out_order_formal/*orbit_wraps_alike
chformal -assert -remove l1c_out_order_formal/*timebase_*
chformal -assert -remove l1c_out_order_formal/*restart_has_header
chformal -assert -remove l1c_out_order_formal/*wrap_matches_orbit

[files]
rtl
dv/formal/timebase_sizes.sh
dv/formal/l1c_formal_reset.sv
dv/formal/l1c_deskew_formal.sv
dv/formal/l1c_out_order_formal.sv
