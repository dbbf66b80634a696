// Energy sums checker

module l1c_energy_sums_checker
  import l1c_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     store_write_i,
    input serial_t                                  store_write_serial_i,
    input logic                                     store_read_i,
    input logic                                     store_read_hit_i,
    input serial_t                                  store_read_serial_i,
    input logic                                     sums_valid_i,
    input serial_t                                  sums_serial_i,
    input logic    [    SumWords-1:0][SumWidth-1:0] sums_word_i,
    input logic                                     cfg_valid_i,
    input logic                                     cfg_write_i,
    input logic    [CfgDataWidth-1:0]               cfg_rdata_i
);

  localparam int unsigned SumValueWidth = 24;
  localparam int unsigned ReadToSums = 4;

  logic written_q;
  serial_t last_write_serial_q;
  logic [3:0] since_sums_q;
  logic [SumWords-1:0] padding_set;

  // Track the first store write and the spacing of results
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
      last_write_serial_q <= '0;
      since_sums_q <= '1;
    end else begin
      if (store_write_i) begin
        written_q <= 1'b1;
        last_write_serial_q <= store_write_serial_i;
      end
      if (sums_valid_i) begin
        since_sums_q <= '0;
      end else if (since_sums_q != '1) begin
        since_sums_q <= since_sums_q + 4'd1;
      end
    end
  end

  always_comb begin
    for (int word = 0; word < SumWords; word++) begin
      padding_set[word] = sums_word_i[word][SumWidth-2:SumValueWidth] != '0;
    end
  end

  // Store one crossing after another
  store_serial_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_write_i && written_q |-> store_write_serial_i == last_write_serial_q + serial_t'(1));

  // One result per crossing, a fixed time after its jets
  sums_after_jets :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sums_valid_i |-> $past(
      store_read_i && store_read_hit_i, ReadToSums
  ));

  sums_serial_of_jets :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sums_valid_i |-> sums_serial_i == $past(
      store_read_serial_i, ReadToSums
  ));

  sums_once_per_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sums_valid_i |-> since_sums_q >= 4'(BeatsPerCrossing - 1));

  sum_words_padding_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sums_valid_i |-> padding_set == '0);

  read_data_only_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_rdata_i != '0 |-> $past(
      cfg_valid_i && !cfg_write_i
  ));

  // Saturated sums
  logic [SumWords-1:0] sum_saturated;

  always_comb begin
    for (int index = 0; index < int'(SumWords); index++) begin
      sum_saturated[index] = sums_word_i[index][SumWidth-1];
    end
  end

  sum_saturated_flag :
  cover property (@(posedge clk_i) disable iff (!rst_ni) sums_valid_i && |sum_saturated);

endmodule

bind l1c_energy_sums l1c_energy_sums_checker u_energy_sums_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .store_write_i       (finish_q),
    .store_write_serial_i(finish_serial_q),
    .store_read_i        (store_read),
    .store_read_hit_i    (store_read_hit),
    .store_read_serial_i (jet_cand.serial),
    .sums_valid_i        (sums.valid),
    .sums_serial_i       (sums.serial),
    .sums_word_i         (sums.word),
    .cfg_valid_i         (cfg.valid),
    .cfg_write_i         (cfg.write),
    .cfg_rdata_i         (cfg_rdata_o)
);
