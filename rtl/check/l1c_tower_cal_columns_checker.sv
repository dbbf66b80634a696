// Column group checker

module l1c_tower_cal_columns_checker
  import l1c_pkg::*;
#(
    parameter int unsigned TableWords = 2 * 2 * 2 * 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  bank_i,
    input logic [TableWords-1:0] write_i,
    input logic [TableWords-1:0] keep_i,
    input logic [           1:0] stage_bank_i,
    input logic [           1:0] stage_other_bank_i
);

  // Both polarities of the write enables and of the stage banks
  write_enable_polarity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i == ~keep_i);

  stage_bank_polarity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_bank_i == ~stage_other_bank_i);

  // Delay the bank with the beat
  stage_bank_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni, 2
  ) |-> stage_bank_i == {$past(
      bank_i, 2
  ), $past(
      bank_i
  )});

endmodule

bind l1c_tower_cal_columns l1c_tower_cal_columns_checker u_tower_cal_columns_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .bank_i            (bank_i),
    .write_i           (u_table.write_q),
    .keep_i            (u_table.keep_q),
    .stage_bank_i      (bank_q),
    .stage_other_bank_i(other_bank_q)
);
