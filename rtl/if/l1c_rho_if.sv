// Pileup density per eta ring, once per crossing

interface l1c_rho_if;
  import l1c_pkg::*;

  logic valid;
  serial_t serial;
  logic [Columns-1:0][RhoWidth-1:0] rho;

  modport source(output valid, output serial, output rho);
  modport sink(input valid, input serial, input rho);
endinterface
