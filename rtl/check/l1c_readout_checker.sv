// Readout checker

module l1c_readout_checker
  import l1c_pkg::*;
  import l1c_readout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Stream
    input logic       tvalid_i,
    input logic       tready_i,
    input beat_data_t tdata_i,
    input logic       tlast_i,

    // Accepts
    input logic          l1a_i,
    input logic          kept_i,
    input event_number_t event_number_i,

    // Descriptor queue
    input logic                       push_i,
    input logic                       pop_i,
    input logic [QueueCountWidth-1:0] queue_reserved_i,
    input logic [QueueCountWidth-1:0] queue_count_i,

    // Derandomizer pointers
    input logic [SlotPointerWidth-1:0] alloc_pointer_i,
    input logic [SlotPointerWidth-1:0] done_pointer_i,
    input logic [SlotPointerWidth-1:0] fetch_pointer_i,
    input logic [SlotPointerWidth-1:0] load_pointer_i,
    input logic [SlotPointerWidth-1:0] sent_pointer_i,
    input logic                        derand_write_i,
    input logic                        derand_grant_i,

    // Busy
    input logic [PendingWidth-1:0] pending_i,
    input logic                    level_busy_i,
    input logic [  LevelWidth-1:0] high_i,
    input logic [  LevelWidth-1:0] low_i,
    input logic                    busy_i,
    input logic                    drained_i,

    // Ring writes
    input logic    record_valid_i,
    input serial_t record_serial_i,
    input logic    ring_grant_i,
    input logic    ring_written_i,

    // Copy engine
    input logic copy_wait_i,
    input logic copy_read_i,
    input logic ring_read_i,
    input logic window_overwritten_i,
    input logic header_write_i,
    input logic header_no_record_i,
    input logic header_no_data_i,

    // Window arithmetic after the crossing numbers are reduced, and at the distance
    input logic      reduced_valid_i,
    input crossing_t reduced_orbit_i,
    input crossing_t reduced_latest_i,
    input crossing_t reduced_local_i,
    input logic      distance_valid_i,
    input crossing_t distance_orbit_i,
    input crossing_t distance_i,
    input crossing_t distance_first_i,

    // Accept windows and outcomes
    input window_field_t length_i,
    input logic          drop_i,
    input logic          no_data_i
);

  localparam int unsigned OrderDepth = 64;
  localparam int unsigned OrderIndexWidth = $clog2(OrderDepth);
  localparam int unsigned WordsPerBeat = AxisWidth / LaneWordWidth;
  localparam logic [LaneWordWidth-1:0] CountFields = {
    {(LaneWordWidth - RecordHcalLsb - TimingCountWidth) {1'b0}},
    {TimingCountWidth{1'b1}},
    {(RecordHcalLsb - TimingCountWidth) {1'b0}},
    {TimingCountWidth{1'b1}}
  };

  logic [SlotPointerWidth-1:0] allocated;
  logic [SlotPointerWidth-1:0] done;
  logic [SlotPointerWidth-1:0] fetched;
  logic [SlotPointerWidth-1:0] loaded;
  logic handshake;

  assign handshake = tvalid_i && tready_i;
  assign allocated = alloc_pointer_i - sent_pointer_i;
  assign done = done_pointer_i - sent_pointer_i;
  assign fetched = fetch_pointer_i - sent_pointer_i;
  assign loaded = load_pointer_i - sent_pointer_i;

  // Hold every beat until the sink takes it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tvalid_i && !tready_i |=> tvalid_i && $stable(
      tdata_i
  ) && $stable(
      tlast_i
  ))
  else $error("stream beat changed while stalled");

  // Keep the descriptor queue within bounds
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      queue_reserved_i <= QueueCountWidth'(DescriptorDepth) && queue_count_i <= queue_reserved_i)
  else $error("descriptor queue over its depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> queue_count_i != '0)
  else $error("descriptor queue popped while empty");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i |-> queue_count_i < queue_reserved_i)
  else $error("descriptor pushed without a reserved entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      kept_i |-> queue_reserved_i < QueueCountWidth'(DescriptorDepth))
  else $error("accept kept with a full descriptor queue");

  // Keep the derandomizer pointers in order
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      allocated <= SlotPointerWidth'(DerandEvents) && done <= allocated &&
      fetched <= done && loaded <= done)
  else $error("derandomizer pointers out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(derand_write_i && derand_grant_i))
  else $error("derandomizer read granted over a write");

  // Count pending events from the queue and the derandomizer
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_i == PendingWidth'(queue_reserved_i) + PendingWidth'(allocated))
  else $error("pending count differs from the queues");

  assert property (@(posedge clk_i) disable iff (!rst_ni) drained_i == (pending_i == '0))
  else $error("drained differs from the pending count");

  // Follow the busy hysteresis
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_busy_i && !$past(
      level_busy_i
  ) |-> pending_i >= PendingWidth'($past(
      high_i
  )))
  else $error("busy rose below the high level");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !level_busy_i && $past(
      level_busy_i
  ) |-> pending_i <= PendingWidth'($past(
      low_i
  )))
  else $error("busy fell above the low level");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_i >= PendingWidth'($past(
      high_i
  )) |-> level_busy_i)
  else $error("busy low at the high level");

  assert property (@(posedge clk_i) disable iff (!rst_ni) level_busy_i |-> busy_i)
  else $error("level busy not on the busy output");

  // Send kept events in accept order
  event_number_t order_q[OrderDepth];
  logic [OrderIndexWidth-1:0] order_write_q;
  logic [OrderIndexWidth-1:0] order_read_q;
  logic [OrderIndexWidth:0] order_count_q;
  logic at_header_q;
  logic [RecordIndexWidth+BeatIndexWidth+1:0] beats_left_q;
  logic header_handshake;
  logic [RecordIndexWidth+BeatIndexWidth+1:0] header_beats;

  assign header_handshake = handshake && at_header_q;
  assign header_beats = tdata_i[HeaderNoDataBit] ? '0 : ($bits(
      header_beats
  ))'(BeatsPerRecord * tdata_i[HeaderLengthLsb+:WindowFieldWidth]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      order_write_q <= '0;
      order_read_q  <= '0;
      order_count_q <= '0;
      at_header_q   <= 1'b1;
      beats_left_q  <= '0;
    end else begin
      if (kept_i) begin
        order_q[order_write_q] <= event_number_i;
        order_write_q <= order_write_q + 1'b1;
      end
      if (header_handshake) order_read_q <= order_read_q + 1'b1;
      order_count_q <= order_count_q + (OrderIndexWidth + 1)'(kept_i) -
          (OrderIndexWidth + 1)'(header_handshake);
      if (handshake) begin
        at_header_q <= tlast_i;
        if (at_header_q) beats_left_q <= header_beats;
        else beats_left_q <= beats_left_q - 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_handshake |-> order_count_q != '0 &&
      tdata_i[EventNumberWidth-1:0] == order_q[order_read_q])
  else $error("event sent out of accept order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handshake |-> tlast_i == (at_header_q ? (header_beats == '0) : (beats_left_q == 1)))
  else $error("event length differs from its header");

  // Send only the count fields in words 22 and 23, in the last beat of each record
  logic [LaneWordWidth-1:0] flagged_word;
  logic [LaneWordWidth-1:0] rejected_word;

  assign flagged_word  = tdata_i[(RecordFlaggedWord%WordsPerBeat)*LaneWordWidth+:LaneWordWidth];
  assign rejected_word = tdata_i[(RecordRejectedWord%WordsPerBeat)*LaneWordWidth+:LaneWordWidth];

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      handshake && !at_header_q && 32'(beats_left_q) % BeatsPerRecord == 1 |->
      ((flagged_word | rejected_word) & ~CountFields) == '0)
  else $error("record count words carry bits beside the counts");

  // Expect consecutive serials from the framer
  logic record_seen_q;
  serial_t record_serial_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      record_seen_q   <= 1'b0;
      record_serial_q <= '0;
    end else if (record_valid_i) begin
      record_seen_q   <= 1'b1;
      record_serial_q <= record_serial_i;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_i && record_seen_q |-> record_serial_i == record_serial_q + 1'b1)
  else $error("crossing record serial skipped");

  // Keep copy reads off the cycle that writes the registered record
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_valid_i |=> !ring_grant_i)
  else $error("copy read granted while the ring is written");

  // Request ring reads exactly in the copy engine's read state
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_read_i == copy_read_i)
  else $error("ring read request differs from the copy state");

  // Send an overwritten window at once, even when its distance reads as ahead after a long wait
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      copy_wait_i && ring_written_i && window_overwritten_i |=> !copy_wait_i)
  else $error("overwritten window held in the copy wait");

  // Send a window accepted before the first record without data
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header_write_i && header_no_record_i |-> header_no_data_i)
  else $error("window accepted before the first record sent with data");

  // Keep every crossing number of the window arithmetic below the orbit length of the accept
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reduced_valid_i |-> reduced_latest_i < reduced_orbit_i && reduced_local_i < reduced_orbit_i)
  else $error("latest or local crossing not reduced below the orbit length");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      distance_valid_i |-> distance_i < distance_orbit_i && distance_first_i < distance_orbit_i)
  else $error("window distance or first crossing at or above the orbit length");

  // Count the cycles since the last accept
  localparam int unsigned SpacingWidth = 8;

  logic [SpacingWidth-1:0] since_accept_q;
  logic                    any_accept_q;
  logic                    in_event_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_accept_q <= '0;
      any_accept_q   <= 1'b0;
      in_event_q     <= 1'b0;
    end else begin
      if (l1a_i) begin
        since_accept_q <= '0;
        any_accept_q   <= 1'b1;
      end else if (since_accept_q != '1) begin
        since_accept_q <= since_accept_q + 1'b1;
      end
      if (handshake) in_event_q <= !tlast_i;
    end
  end

  // Every window length
  l1a_window_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) l1a_i && length_i == 3'd1);

  l1a_window_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) l1a_i && length_i == 3'd2);

  l1a_window_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) l1a_i && length_i == 3'd3);

  l1a_window_4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) l1a_i && length_i == 3'd4);

  l1a_window_5 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) l1a_i && length_i == 3'd5);

  // Two windows that share a crossing
  l1a_windows_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      l1a_i && any_accept_q &&
      32'(since_accept_q) < BeatsPerCrossing * 32'(length_i) - 1);

  // Full queues and busy
  descriptor_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      queue_reserved_i == QueueCountWidth'(DescriptorDepth));

  derandomizer_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      allocated == SlotPointerWidth'(DerandEvents));

  busy_level_raised :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(level_busy_i));

  busy_level_released :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(level_busy_i));

  busy_port_raised :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(busy_i));

  busy_port_released :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(busy_i));

  // Stream stalls and event outcomes
  tready_low_inside_event :
  cover property (@(posedge clk_i) disable iff (!rst_ni) in_event_q && tvalid_i && !tready_i);

  accept_before_first_record :
  cover property (@(posedge clk_i) disable iff (!rst_ni) kept_i && !ring_written_i);

  accept_dropped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_i);

  event_sent_without_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni) no_data_i);

  crc_error_in_event :
  cover property (@(posedge clk_i) disable iff (!rst_ni) header_handshake && tdata_i[HeaderCrcBit]);

endmodule

bind l1c_readout l1c_readout_checker u_readout_checker (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .tvalid_i            (m_axis_tvalid_o),
    .tready_i            (m_axis_tready_i),
    .tdata_i             (m_axis_tdata_o),
    .tlast_i             (m_axis_tlast_o),
    .l1a_i               (fc.l1a),
    .kept_i              (u_events.kept),
    .event_number_i      (fc.event_number),
    .push_i              (u_events.push),
    .pop_i               (u_events.pop),
    .queue_reserved_i    (u_events.u_queue.reserved_q),
    .queue_count_i       (u_events.u_queue.count_q),
    .alloc_pointer_i     (u_events.u_copy.alloc_pointer_q),
    .done_pointer_i      (u_events.done_pointer),
    .fetch_pointer_i     (u_events.u_stream.fetch_pointer_q),
    .load_pointer_i      (u_events.u_stream.load_pointer_q),
    .sent_pointer_i      (u_events.sent_pointer),
    .derand_write_i      (u_events.derand_write),
    .derand_grant_i      (u_events.derand_grant),
    .pending_i           (u_events.u_busy.pending_q),
    .level_busy_i        (u_events.u_busy.level_busy_q),
    .high_i              (u_events.high),
    .low_i               (u_events.low),
    .busy_i              (fc.busy),
    .drained_i           (fc.drained),
    .record_valid_i      (record.valid),
    .record_serial_i     (record.serial),
    .ring_grant_i        (u_events.ring_grant),
    .ring_written_i      (ring_written),
    .copy_wait_i         (u_events.u_copy.state_q == u_events.u_copy.CopyWait),
    .copy_read_i         (u_events.u_copy.state_q == u_events.u_copy.CopyRead),
    .ring_read_i         (ring_read),
    .window_overwritten_i(u_events.u_copy.overwritten_q),
    .header_write_i      (u_events.header_write),
    .header_no_record_i  (u_events.header.info.no_record),
    .header_no_data_i    (u_events.header.no_data),
    .reduced_valid_i     (u_events.u_accept.stage_q[4].valid),
    .reduced_orbit_i     (u_events.u_accept.stage_q[4].info.orbit),
    .reduced_latest_i    (u_events.u_accept.stage_q[4].latest_crossing),
    .reduced_local_i     (u_events.u_accept.stage_q[4].local_crossing),
    .distance_valid_i    (u_events.u_accept.stage_q[6].valid),
    .distance_orbit_i    (u_events.u_accept.stage_q[6].info.orbit),
    .distance_i          (u_events.u_accept.stage_q[6].distance),
    .distance_first_i    (u_events.u_accept.stage_q[6].info.first_crossing),
    .length_i            (u_events.length),
    .drop_i              (u_events.drop),
    .no_data_i           (u_events.no_data_sent)
);
