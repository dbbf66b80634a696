# Lane alignment: a window opens only 16 quiet cycles after any arrival, lanes within 16 cycles
# of each other are all aligned, a larger skew leaves some lane out of alignment, the first
# aligned crossing k is read 2 + 10k edges after the latest arrival of the window, and timing
# lanes masked as at reset are neither aligned nor out of alignment
# Size: one tower lane beside the three timing lanes, and 6-bit crossing numbers. Each lane's
# crossing-zero header arrives at its own offset of 0 to 31 cycles after the start of an orbit,
# offsets, lock and mask are held from the start, and orbits start freely but at least 160
# cycles apart.
# Unbounded: k-induction at depth 40, helped by invariants of the alignment state and of the
# checker in the harness.

[options]
mode prove
depth 40

[engines]
smtbmc yices

[script]
! bash proof_sizes.sh timebase
read_slang --no-synthesis-define -D FORMAL -F rtl/l1c.f rtl/check/l1c_deskew_align_checker.sv l1c_formal_pkg.sv l1c_formal_reset.sv l1c_deskew_formal.sv l1c_deskew_align_formal.sv --top l1c_deskew_align_formal
setundef -anyconst a:anyconst %ci1 t:$buf %i
prep -top l1c_deskew_align_formal

[files]
rtl
dv/formal/proof_sizes.sh
dv/formal/l1c_formal_pkg.sv
dv/formal/l1c_formal_reset.sv
dv/formal/l1c_deskew_formal.sv
dv/formal/l1c_deskew_align_formal.sv
