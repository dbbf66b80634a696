# Read timebase: the bank flips exactly at a requested crossing zero and holds for the crossing
# Size: full, 24 lanes and 12-bit crossing numbers

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --no-synthesis-define -D FORMAL -F rtl/l1c.f rtl/check/l1c_bank_switch_checker.sv l1c_formal_pkg.sv l1c_formal_reset.sv l1c_deskew_formal.sv --top l1c_deskew_formal
prep -top l1c_deskew_formal

[files]
rtl
dv/formal/l1c_formal_pkg.sv
dv/formal/l1c_formal_reset.sv
dv/formal/l1c_deskew_formal.sv
