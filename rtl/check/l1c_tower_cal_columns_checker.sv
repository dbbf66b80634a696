// Column group checker

module l1c_tower_cal_columns_checker
  import l1c_pkg::*;
  import l1c_tower_cal_pkg::*;
#(
    parameter int unsigned FirstColumn = 0,
    parameter int unsigned TableWords  = Banks * Kinds * PartColumns * Words
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       cfg_valid_i,
    input logic                       cfg_write_i,
    input column_t                    cfg_column_i,
    input logic    [CfgDataWidth-1:0] cfg_rdata_i,
    input logic                       bank_i,
    input logic    [  TableWords-1:0] write_i,
    input logic    [  TableWords-1:0] keep_i,
    input logic    [             1:0] stage_bank_i,
    input logic    [             1:0] stage_other_bank_i
);

  // Both polarities of the write enables and of the stage banks
  write_enable_polarity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i == ~keep_i);

  stage_bank_polarity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_bank_i == ~stage_other_bank_i);

  // Delay the bank with the beat, once no reset lies within the two stages
  stage_bank_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && $past(
      rst_ni, 2
  ) |-> stage_bank_i == {$past(
      bank_i, 2
  ), $past(
      bank_i
  )});

  // Return read data only for a read of the group's own columns
  logic own_columns;

  assign own_columns = int'(cfg_column_i) / int'(PartColumns) ==
      int'(FirstColumn) / int'(PartColumns);

  read_data_only_for_own_columns :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_rdata_i != '0 |-> $past(
      cfg_valid_i && !cfg_write_i && own_columns
  ));

endmodule

bind l1c_tower_cal_columns l1c_tower_cal_columns_checker #(
    .FirstColumn(FirstColumn)
) u_tower_cal_columns_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cfg_valid_i       (cfg_valid_i),
    .cfg_write_i       (cfg_write_i),
    .cfg_column_i      (cfg_addr_i.column),
    .cfg_rdata_i       (cfg_rdata_o),
    .bank_i            (bank_i),
    .write_i           (u_table.write_q),
    .keep_i            (u_table.keep_q),
    .stage_bank_i      (bank_q),
    .stage_other_bank_i(other_bank_q)
);
