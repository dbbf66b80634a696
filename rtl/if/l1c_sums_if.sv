// Energy sum words, once per crossing

interface l1c_sums_if;
  import l1c_pkg::*;

  logic valid;
  serial_t serial;
  logic [3:0][31:0] word;

  modport source(output valid, output serial, output word);
  modport sink(input valid, input serial, input word);
endinterface
