// Raw tower beats from the link receiver

interface l1c_raw_if;
  import l1c_pkg::*;

  tag_t tag;
  raw_tower_t [RowsPerGroup-1:0][Columns-1:0] tower;

  modport source(output tag, output tower);
  modport sink(input tag, input tower);
  modport timing(input tag);
endinterface
