# Output framer proof model
prep -top l1c_out_order_formal

# Cut the payload words free
cutpoint w:u_out_framer.lane_objects w:u_out_framer.sum_words w:u_out_framer.status_bits w:u_out_framer.crc_field
opt_clean
