// Spy buffer checker

module l1c_spy_checker
  import l1c_pkg::*;
#(
    localparam int unsigned RowWidth = $clog2(SpyRows),
    localparam int unsigned LaneIndexWidth = $clog2(InputLanes)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic  [               1:0] state_i,
    input logic                       busy_i,
    input logic                       settling_i,
    input logic                       refill_i,
    input logic                       store_i,
    input logic                       ram_read_i,
    input logic                       write_pending_i,
    input logic                       ram_write_i,
    input logic                       forward_i,
    input logic                       header_i,
    input logic                       start_i,
    input logic                       last_word_i,
    input logic  [      RowWidth-1:0] write_row_i,
    input logic  [LaneIndexWidth-1:0] lane_i,
    input beat_t                      beat_i,
    input logic                       data_read_i,
    input logic                       refused_read_i,
    input logic                       arm_i
);

  localparam logic [1:0] StateIdle = 2'd0;
  localparam logic [1:0] StateArmed = 2'd1;
  localparam logic [1:0] StateCapturing = 2'd2;
  localparam logic [1:0] StateFrozen = 2'd3;

  // Count the crossings stored since the start
  int unsigned crossings_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      crossings_q <= 0;
    end else if (start_i) begin
      crossings_q <= 1;
    end else if (state_i == StateCapturing && store_i && header_i) begin
      crossings_q <= crossings_q + 1;
    end
  end

  // One port: the capture owns it, reads only while idle or frozen
  read_only_when_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ram_read_i |-> state_i == StateIdle || state_i == StateFrozen);

  no_read_with_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ram_read_i && store_i));

  store_only_in_capture :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_i |-> state_i == StateCapturing || start_i);

  // A beat waits in the write flops only while idle or frozen reads hold the port
  write_waits_only_when_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      write_pending_i && state_i != StateIdle && state_i != StateFrozen |-> ram_write_i);

  write_not_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_i && write_pending_i |-> ram_write_i);

  write_never_with_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ram_write_i && ram_read_i));

  // Exactly 64 crossings, each header beat at the start of its ten rows
  freeze_after_all_crossings :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_word_i |-> crossings_q == SpyCrossings);

  header_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      store_i && header_i |-> write_row_i == RowWidth'(BeatsPerCrossing * (start_i ? 0 : crossings_q)));

  row_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) store_i |-> write_row_i < RowWidth'(SpyRows));

  frozen_after_last_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_word_i && state_i == StateCapturing |=> state_i == StateFrozen || state_i == StateArmed);

  // State and busy
  busy_while_armed_capturing_or_settling :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy_i == (state_i == StateArmed || state_i == StateCapturing || settling_i));

  // One settling cycle after the last word, spent refilling the read word
  settling_after_last_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_word_i && !arm_i |=> settling_i && state_i == StateFrozen);

  settling_only_after_last_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(last_word_i && !arm_i) |=> !settling_i);

  refill_while_settling :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settling_i |-> ram_read_i);

  // Every data read that is answered finds the read word refilled
  data_read_word_current :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_read_i |-> !refill_i);

  idle_after_reset :
  assert property (@(posedge clk_i) !rst_ni |=> state_i == StateIdle && !busy_i);

  // The read position stays inside the buffer and a refused read leaves it alone
  position_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lane_i < LaneIndexWidth'(InputLanes) && beat_i < beat_t'(BeatsPerCrossing));

  refused_read_no_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refused_read_i |=> $stable(
      lane_i
  ) && $stable(
      beat_i
  ));

  no_data_read_while_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_read_i |-> !busy_i);

  // Every state, the re-arm and the reads
  spy_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_i == StateIdle);

  spy_armed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_i == StateArmed);

  spy_capturing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_i == StateCapturing);

  spy_frozen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) state_i == StateFrozen);

  spy_rearm_while_armed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) arm_i && state_i == StateArmed);

  spy_rearm_while_capturing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) arm_i && state_i == StateCapturing);

  spy_rearm_when_frozen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) arm_i && state_i == StateFrozen);

  spy_read_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refused_read_i);

  // Reads of the timing lanes, the last lane among them
  spy_timing_lane_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      data_read_i && lane_i >= LaneIndexWidth'(TowerLanes));

  spy_last_lane_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      data_read_i && lane_i == LaneIndexWidth'(InputLanes - 1));

  spy_refill_before_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ram_read_i && write_pending_i && !forward_i);

  spy_refill_forwarded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ram_read_i && forward_i);

  spy_read_refused_while_settling :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refused_read_i && settling_i);

  // Starts clear in every simulation, because reset cannot clear it and keep its meaning
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  // Mark the first sampled reset, so a past value from before the first edge never counts
  always_ff @(posedge clk_i) begin
    if (!rst_ni) reset_seen_q <= 1'b1;
  end

  spy_reset_while_capturing :
  cover property (@(posedge clk_i) reset_seen_q && $past(
      rst_ni
  ) && !rst_ni && $past(
      state_i
  ) == StateCapturing);

endmodule

bind l1c_spy l1c_spy_checker u_checker (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .state_i        (state_q),
    .busy_i         (busy_o),
    .settling_i     (settling_q),
    .refill_i       (refill_q),
    .store_i        (store),
    .ram_read_i     (ram_read),
    .write_pending_i(write_q),
    .ram_write_i    (ram_write),
    .forward_i      (forward),
    .header_i       (header),
    .start_i        (start),
    .last_word_i    (last_word),
    .write_row_i    (write_row),
    .lane_i         (position_q.lane),
    .beat_i         (position_q.beat),
    .data_read_i    (data_read),
    .refused_read_i (read && word_addr == RegSpyData && busy),
    .arm_i          (arm)
);
