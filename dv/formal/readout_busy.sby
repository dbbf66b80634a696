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
! sed -i -e 's/\(DescriptorDepth = \)32;/\12;/' -e 's/\(DerandEvents = \)16;/\12;/' -e 's/\(RingDepth = \)512;/\116;/' -e 's/\(EventNumberWidth = \)24;/\14;/' rtl/l1c_pkg.sv
! test $(grep -c -e 'DescriptorDepth = 2;' -e 'DerandEvents = 2;' -e 'RingDepth = 16;' -e 'EventNumberWidth = 4;' rtl/l1c_pkg.sv) -eq 4
! test $(grep -c -e "HighReset = LevelWidth'(DescriptorDepth);" -e "LowReset = LevelWidth'(DescriptorDepth \* 3 / 4);" rtl/readout/l1c_readout_pkg.sv) -eq 2
read_slang --no-synthesis-define -D FORMAL -F rtl/l1c.f rtl/check/l1c_readout_flow_checker.sv l1c_formal_reset.sv l1c_readout_formal.sv --top l1c_readout_formal
setundef -anyconst a:anyconst %ci1 t:$buf %i
prep -top l1c_readout_formal
cutpoint w:u_readout.u_ring.read_data_o w:u_readout.u_events.u_derand.u_ram.rdata_o
cutpoint w:u_readout.u_events.u_copy.window_written w:u_readout.u_events.u_copy.in_range w:u_readout.u_events.u_copy.mismatch w:u_readout.u_events.u_busy.behind
memory_map
techmap t:$shiftx
opt -fast
setundef -anyseq
opt_clean
chformal -assert -remove l1c_readout_formal/*event_in_accept_order
chformal -assert -remove l1c_readout_formal/*outstanding_bounded
chformal -assert -remove l1c_readout_formal/*no_event_without_accept
chformal -assert -remove l1c_readout_formal/*ready_sink_served

[files]
rtl
dv/formal/l1c_formal_reset.sv
dv/formal/l1c_readout_formal.sv
