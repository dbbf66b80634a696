// Sorted top twelve of one object class, once per crossing

interface l1c_obj_if;
  import l1c_pkg::*;

  logic valid;
  serial_t serial;
  object_t [ObjectsPerClass-1:0] obj;

  modport source(output valid, output serial, output obj);
  modport sink(input valid, input serial, input obj);
endinterface
