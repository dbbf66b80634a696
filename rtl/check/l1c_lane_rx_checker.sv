// Lane receiver cover points

module l1c_lane_rx_checker
  import l1c_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input lock_state_e state_i,
    input logic        locked_i,
    input logic        lock_loss_i,
    input logic        header_error_i,
    input logic        crc_error_i,
    input logic        late_i,
    input logic        masked_i
);

  // Remember a lost lock until the lane locks again
  logic lost_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lost_q <= 1'b0;
    end else if (lock_loss_i) begin
      lost_q <= 1'b1;
    end else if (locked_i) begin
      lost_q <= 1'b0;
    end
  end

  // Lock states
  lock_hunt :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_i == LockHunt);

  lock_verify :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_i == LockVerify);

  lock_locked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_i == LockLocked);

  // Lock transitions
  lock_hunt_to_verify :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $past(
      state_i
  ) == LockHunt && state_i == LockVerify);

  lock_verify_to_locked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $past(
      state_i
  ) == LockVerify && state_i == LockLocked);

  lock_verify_to_hunt :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $past(
      state_i
  ) == LockVerify && state_i == LockHunt);

  lock_locked_to_hunt :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $past(
      state_i
  ) == LockLocked && state_i == LockHunt);

  // Lane events
  lane_lost_and_relocked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lost_q && locked_i);

  lane_header_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) header_error_i);

  lane_crc_error_counted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) crc_error_i);

  lane_late_counted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) late_i);

  lane_lost_then_masked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lost_q && masked_i && !$past(masked_i));

endmodule

bind l1c_lane_rx l1c_lane_rx_checker u_lane_rx_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .state_i       (state_q),
    .locked_i      (locked_o),
    .lock_loss_i   (lock_loss_o),
    .header_error_i(header_error_o),
    .crc_error_i   (crc_error_o),
    .late_i        (late_o),
    .masked_i      (masked_i)
);
