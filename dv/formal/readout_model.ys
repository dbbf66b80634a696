# Readout proof model
setundef -anyconst a:anyconst %ci1 t:$buf %i
prep -top l1c_readout_formal

# Cut the record stores and the window timing free
cutpoint w:u_readout.u_ring.read_data_o w:u_readout.u_events.u_derand.u_ram.rdata_o
cutpoint w:u_readout.u_events.u_copy.window_written w:u_readout.u_events.u_copy.in_range w:u_readout.u_events.u_copy.mismatch w:u_readout.u_events.u_busy.behind w:u_readout.u_events.u_queue.behind_o

# Map the memories to flops and leave undriven bits free
memory_map
techmap t:$shiftx
opt -fast
setundef -anyseq
opt_clean
