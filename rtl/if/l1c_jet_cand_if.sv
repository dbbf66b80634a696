// Calibrated jet candidates in their fixed slots, once per crossing

interface l1c_jet_cand_if;
  import l1c_pkg::*;

  logic valid;
  serial_t serial;
  crossing_t crossing;
  jet_cand_t [JetSlots-1:0] cand;

  modport source(output valid, output serial, output crossing, output cand);
  modport sort(input valid, input serial, input crossing, input cand);
  modport sums(input valid, input serial, input cand);
endinterface
