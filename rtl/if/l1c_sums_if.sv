// Energy sum words, once per crossing

interface l1c_sums_if;
  import l1c_pkg::*;

  logic valid;
  serial_t serial;
  logic [SumWords-1:0][SumWidth-1:0] word;

  modport source(output valid, output serial, output word);
  modport sink(input valid, input serial, input word);
endinterface
