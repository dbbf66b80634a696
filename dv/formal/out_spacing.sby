# Output framer: every output header follows the previous one by ten to nineteen cycles, so
# frames leave every ten cycles and an alignment idles for less than one frame
# Size: as the output order proof

[options]
mode prove

[engines]
abc pdr

[script]
! bash proof_sizes.sh timebase 8
read_slang --no-synthesis-define -D FORMAL -F rtl/l1c.f rtl/check/l1c_out_order_checker.sv l1c_formal_pkg.sv l1c_formal_reset.sv l1c_deskew_formal.sv l1c_out_order_formal.sv --top l1c_out_order_formal
script out_order_model.ys
chformal -assert -remove l1c_out_order_formal/*frame_at_fixed_slot
chformal -assert -remove l1c_out_order_formal/*crossing_follows
chformal -assert -remove l1c_out_order_formal/*orbit_wraps_alike
chformal -assert -remove l1c_out_order_formal/*wrap_matches_orbit

[files]
rtl
dv/formal/proof_sizes.sh
dv/formal/l1c_formal_pkg.sv
dv/formal/l1c_formal_reset.sv
dv/formal/l1c_deskew_formal.sv
dv/formal/l1c_out_order_formal.sv
dv/formal/out_order_model.ys
