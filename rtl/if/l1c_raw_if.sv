// Raw tower beats from the link receiver

interface l1c_raw_if;
  import l1c_pkg::*;

  tag_t tag;
  raw_tower_t [RowsPerGroup-1:0][Columns-1:0] tower;
  tower_timing_t [RowsPerGroup-1:0][Columns-1:0] out_of_time;

  modport source(output tag, output tower, output out_of_time);
  modport sink(input tag, input tower, input out_of_time);
  modport timing(input tag);
endinterface
