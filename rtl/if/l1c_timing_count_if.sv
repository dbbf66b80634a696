// Out-of-time counts of one crossing from the calibration to the framer

interface l1c_timing_count_if;
  import l1c_pkg::*;

  logic valid;
  serial_t serial;
  timing_counts_t counts;

  modport source(output valid, output serial, output counts);
  modport framer(input valid, input serial, input counts);
endinterface
