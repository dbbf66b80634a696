// Pileup checker

module l1c_pileup_checker
  import l1c_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     tower_valid_i,
    input beat_t                                    tower_beat_i,
    input serial_t                                  tower_serial_i,
    input logic                                     rho_valid_i,
    input serial_t                                  rho_serial_i,
    input logic    [     Columns-1:0][RhoWidth-1:0] rho_i,
    input logic                                     cfg_valid_i,
    input logic                                     cfg_write_i,
    input logic    [CfgDataWidth-1:0]               cfg_rdata_i
);

  localparam beat_t LastCoreBeat = beat_t'(CoreRowLast / RowsPerGroup + 1);
  localparam int unsigned Latency = 2;
  localparam logic [RhoWidth-1:0] RhoLimit = RhoWidth'(4 * (255 * 128 - 1));

  // Track warm-up, the last serial and the spacing of results
  logic    [        1:0] warm_q;
  logic                  seen_q;
  serial_t               last_serial_q;
  logic    [        3:0] since_q;
  logic                  last_beat;
  logic    [Columns-1:0] over_limit;

  assign last_beat = tower_valid_i && tower_beat_i == LastCoreBeat;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      warm_q <= '0;
      seen_q <= 1'b0;
      last_serial_q <= '0;
      since_q <= '0;
    end else begin
      if (warm_q != 2'(Latency)) warm_q <= warm_q + 2'd1;
      if (rho_valid_i) begin
        seen_q <= 1'b1;
        last_serial_q <= rho_serial_i;
        since_q <= '0;
      end else if (since_q != '1) begin
        since_q <= since_q + 4'd1;
      end
    end
  end

  always_comb begin
    for (int column = 0; column < Columns; column++) begin
      over_limit[column] = rho_i[column] > RhoLimit;
    end
  end

  // One result two cycles after the beat carrying row 21
  rho_after_last_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      warm_q == 2'(Latency) |-> rho_valid_i == $past(
      last_beat, Latency
  ));

  rho_serial_of_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rho_valid_i |-> rho_serial_i == $past(
      tower_serial_i, Latency
  ));

  // Serials step by one, one result per crossing
  rho_serial_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rho_valid_i && seen_q |-> rho_serial_i == last_serial_q + serial_t'(1));

  rho_once_per_crossing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rho_valid_i && seen_q |-> since_q >= 4'(BeatsPerCrossing - 1));

  // A ring below threshold averages to less than the threshold
  rho_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rho_valid_i |-> over_limit == '0);

  read_data_only_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_rdata_i != '0 |-> $past(
      cfg_valid_i && !cfg_write_i
  ));

endmodule

bind l1c_pileup l1c_pileup_checker u_pileup_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tower_valid_i (tower.tag.valid),
    .tower_beat_i  (tower.tag.beat),
    .tower_serial_i(tower.tag.serial),
    .rho_valid_i   (rho.valid),
    .rho_serial_i  (rho.serial),
    .rho_i         (rho.rho),
    .cfg_valid_i   (cfg.valid),
    .cfg_write_i   (cfg.write),
    .cfg_rdata_i   (cfg_rdata_o)
);
