// Readout busy and drained

module l1c_readout_busy
  import l1c_pkg::*;
  import l1c_readout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [LevelWidth-1:0] high_i,
    input logic [LevelWidth-1:0] low_i,

    // Pending events
    input logic kept_i,
    input logic sent_i,

    // Ring lifetime
    input logic    accept_behind_i,
    input logic    queue_behind_i,
    input logic    oldest_valid_i,
    input logic    oldest_no_record_i,
    input serial_t oldest_first_serial_i,
    input logic    oldest_overwritten_i,
    input serial_t latest_serial_i,

    output logic busy_o,
    output logic drained_o
);

  logic [PendingWidth-1:0] pending_q;
  logic [PendingWidth-1:0] pending_d;
  logic level_busy_q;
  logic level_busy_d;
  logic lifetime_q;
  logic busy_q;
  logic drained_q;
  serial_t behind;

  assign pending_d = pending_q + PendingWidth'(kept_i) - PendingWidth'(sent_i);

  // Rise at the high level, fall at the low level
  always_comb begin
    level_busy_d = level_busy_q;
    if (pending_d >= PendingWidth'(high_i)) level_busy_d = 1'b1;
    else if (pending_d <= PendingWidth'(low_i)) level_busy_d = 1'b0;
  end

  // Guard the oldest window against the ring overwriting it. The distance wraps once the window
  // waits past the 16-bit serial, so an overwritten window holds busy by its flag instead. A
  // window accepted before the first record has no serial to guard.
  assign behind = latest_serial_i - oldest_first_serial_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q    <= '0;
      level_busy_q <= 1'b0;
      lifetime_q   <= 1'b0;
      busy_q       <= 1'b1;
      drained_q    <= 1'b1;
    end else begin
      pending_q <= pending_d;
      level_busy_q <= level_busy_d;
      lifetime_q <= accept_behind_i || queue_behind_i || (oldest_valid_i && !oldest_no_record_i &&
          (oldest_overwritten_i || (!behind[SerialWidth-1] && behind >= serial_t'(LifetimeLimit))));
      busy_q <= level_busy_d || lifetime_q;
      drained_q <= pending_d == '0;
    end
  end

  assign busy_o = busy_q;
  assign drained_o = drained_q;

endmodule
