// Calibrated tower beats

interface l1c_tower_if;
  import l1c_pkg::*;

  tag_t tag;
  cal_tower_t [RowsPerGroup-1:0][Columns-1:0] tower;

  modport source(output tag, output tower);
  modport window(input tag, input tower);
  modport pileup(input tag, input tower);
  modport sums(input tag, input tower);
endinterface
