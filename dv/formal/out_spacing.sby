# Output framer: every output header follows the previous one by ten to nineteen cycles, so
# frames leave every ten cycles and an alignment idles for less than one frame
# Size: as the output order proof

[options]
mode prove

[engines]
abc pdr

[script]
! bash timebase_sizes.sh rtl/l1c_pkg.sv 8
read_slang --no-synthesis-define -D FORMAL -F rtl/l1c.f rtl/check/l1c_out_order_checker.sv l1c_formal_reset.sv l1c_deskew_formal.sv l1c_out_order_formal.sv --top l1c_out_order_formal
prep -top l1c_out_order_formal
cutpoint w:u_out_framer.lane_objects w:u_out_framer.sum_words w:u_out_framer.status_bits w:u_out_framer.crc_field
opt_clean
chformal -assert -remove l1c_out_order_formal/*frame_at_fixed_slot
chformal -assert -remove l1c_out_order_formal/*crossing_follows
chformal -assert -remove l1c_out_order_formal/*orbit_wraps_alike
chformal -assert -remove l1c_out_order_formal/*wrap_matches_orbit

[files]
rtl
dv/formal/timebase_sizes.sh
dv/formal/l1c_formal_reset.sv
dv/formal/l1c_deskew_formal.sv
dv/formal/l1c_out_order_formal.sv
