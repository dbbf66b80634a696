// Tower calibration checker

module l1c_tower_cal_checker
  import l1c_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input tag_t                                       raw_tag_i,
    input tag_t                                       tower_tag_i,
    input logic                                       cfg_valid_i,
    input logic                                       cfg_write_i,
    input logic       [CfgDataWidth-1:0]              cfg_rdata_i,
    input cal_tower_t [RowsPerGroup-1:0][Columns-1:0] tower_i
);

  localparam int unsigned Latency = 3;

  // Count cycles out of reset
  logic [1:0] warm_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      warm_q <= '0;
    end else if (warm_q != 2'(Latency)) begin
      warm_q <= warm_q + 2'd1;
    end
  end

  tag_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      warm_q == 2'(Latency) |-> tower_tag_i == $past(
      raw_tag_i, Latency
  ));

  read_data_only_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_rdata_i != '0 |-> $past(
      cfg_valid_i && !cfg_write_i
  ));

  // Saturated towers, one and a whole beat
  localparam beat_t LastFullBeat = beat_t'(RowGroups - 1);

  logic [RowsPerGroup-1:0][Columns-1:0] saturated;

  always_comb begin
    for (int row = 0; row < int'(RowsPerGroup); row++) begin
      for (int column = 0; column < int'(Columns); column++) begin
        saturated[row][column] = tower_i[row][column].ecal_sat || tower_i[row][column].hcal_sat;
      end
    end
  end

  tower_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tower_tag_i.valid && |saturated);

  every_tower_of_beat_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      tower_tag_i.valid && tower_tag_i.beat != '0 && tower_tag_i.beat <= LastFullBeat && &saturated);

endmodule

bind l1c_tower_cal l1c_tower_cal_checker u_tower_cal_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .raw_tag_i  (raw.tag),
    .tower_tag_i(tower.tag),
    .cfg_valid_i(cfg.valid),
    .cfg_write_i(cfg.write),
    .cfg_rdata_i(cfg_rdata_o),
    .tower_i    (tower.tower)
);
