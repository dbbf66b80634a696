// Crossing record from the output framer to the latency ring

interface l1c_record_if;
  import l1c_pkg::*;

  logic valid;
  serial_t serial;
  crossing_t crossing;
  logic [RecordWords-1:0][LaneWordWidth-1:0] word;

  modport source(output valid, output serial, output crossing, output word);
  modport sink(input valid, input serial, input crossing, input word);
  modport monitor(input valid, input serial, input crossing, input word);
endinterface
