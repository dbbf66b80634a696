# Readout: four events can be sent within the order proof's depth, which uses each of the two
# descriptors and two derandomizer slots twice and wraps every slot pointer
# Size: as the order proof

[options]
mode cover
depth 34

[engines]
smtbmc yices

[script]
! sed -i -e 's/\(DescriptorDepth = \)32;/\12;/' -e 's/\(DerandEvents = \)16;/\12;/' -e 's/\(RingDepth = \)512;/\116;/' -e 's/\(EventNumberWidth = \)24;/\14;/' rtl/l1c_pkg.sv
! sed -i -e "s/\(HighReset = \)6'd32;/\16'd2;/" -e "s/\(LowReset = \)6'd24;/\16'd1;/" rtl/readout/l1c_readout_pkg.sv
! test $(grep -c -e 'DescriptorDepth = 2;' -e 'DerandEvents = 2;' -e 'RingDepth = 16;' -e 'EventNumberWidth = 4;' rtl/l1c_pkg.sv) -eq 4
! test $(grep -c -e "HighReset = 6'd2;" -e "LowReset = 6'd1;" rtl/readout/l1c_readout_pkg.sv) -eq 2
read_slang --no-synthesis-define -D FORMAL -F rtl/l1c.f rtl/check/l1c_readout_flow_checker.sv l1c_readout_formal.sv --top l1c_readout_formal
setundef -anyconst a:anyconst %ci1 t:$buf %i
prep -top l1c_readout_formal
cutpoint w:u_readout.u_ring.u_ram.rdata_o w:u_readout.u_derand.u_ram.rdata_o
cutpoint w:u_readout.u_copy.window_written w:u_readout.u_copy.in_range w:u_readout.u_copy.mismatch w:u_readout.u_busy.behind
memory_map
techmap t:$shiftx
opt -fast
setundef -anyseq
opt_clean
chformal -assert -remove

[files]
rtl
dv/formal/l1c_readout_formal.sv
