// Copy engine from the ring into the derandomizer

module l1c_readout_copy
  import l1c_pkg::*;
  import l1c_readout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Descriptor queue
    input  logic        queue_empty_i,
    input  descriptor_t queue_head_i,
    input  logic        queue_head_overwritten_i,
    output logic        pop_o,

    // Ring
    input  logic                            ring_written_i,
    input  serial_t                         latest_serial_i,
    input  serial_t                         overwritten_serial_i,
    input  logic    [WrittenCountWidth-1:0] written_count_i,
    output logic                            ring_read_o,
    output logic    [    RingAddrWidth-1:0] ring_addr_o,
    input  logic                            ring_grant_i,
    input  record_t                         ring_data_i,

    // Derandomizer
    input  logic         [SlotPointerWidth-1:0] sent_pointer_i,
    output logic                                derand_write_o,
    output logic         [ DerandAddrWidth-1:0] derand_addr_o,
    output record_t                             derand_data_o,
    output logic                                header_write_o,
    output logic         [       SlotWidth-1:0] header_slot_o,
    output slot_header_t                        header_o,
    output logic         [SlotPointerWidth-1:0] done_pointer_o,

    // Oldest event not yet copied
    output logic    oldest_valid_o,
    output logic    oldest_no_record_o,
    output serial_t oldest_first_serial_o,
    output logic    oldest_overwritten_o
);

  typedef enum logic [1:0] {
    CopyIdle,
    CopyWait,
    CopyRead
  } copy_state_e;

  copy_state_e state_q;
  logic read_q;
  descriptor_t work_q;
  logic overwritten_q;
  serial_t last_serial_q;
  logic [SlotWidth-1:0] slot_q;
  logic [RecordIndexWidth-1:0] record_q;
  serial_t expected_serial_q;
  crossing_t expected_crossing_q;
  logic [SlotPointerWidth-1:0] alloc_pointer_q;
  logic [SlotPointerWidth-1:0] done_pointer_q;
  logic slot_free;
  logic window_written;
  logic last_record;
  logic in_range;
  serial_t age;
  crossing_t next_crossing;

  // Follow each read through the ring's two cycles
  logic pending_valid_q;
  logic pending_last_q;
  logic pending_in_range_q;
  serial_t pending_serial_q;
  crossing_t pending_crossing_q;
  logic [DerandAddrWidth-1:0] pending_row_q;

  // Check the record read two cycles ago
  logic response_valid_q;
  logic response_last_q;
  logic response_in_range_q;
  serial_t response_serial_q;
  crossing_t response_crossing_q;
  logic [DerandAddrWidth-1:0] response_row_q;
  logic no_data_q;
  logic crc_error_q;
  logic mismatch;
  logic record_crc_error;
  logic no_data;
  logic crc_error;

  assign slot_free = (alloc_pointer_q - sent_pointer_i) < SlotPointerWidth'(DerandEvents);

  // Wait until the last crossing of the window is in the ring. A window that waited past half
  // the serial range reads as ahead, so an overwritten one goes at once. A window accepted before
  // the first record has no serials and goes at once too.
  always_comb begin
    serial_t lead;
    lead = latest_serial_i - last_serial_q;
    window_written = work_q.info.no_record ||
        (ring_written_i && (!lead[SerialWidth-1] || overwritten_q));
  end

  assign last_record = record_q == RecordIndexWidth'(work_q.info.length - 1'b1);

  // Accept only records written since reset. Once serials have wrapped, a stale record from
  // before a reset can carry the expected serial and crossing.
  assign age = latest_serial_i - expected_serial_q;
  assign in_range = age < serial_t'(written_count_i);

  // Wrap at the orbit length of the accept, because the register can change before the copy
  assign next_crossing = (expected_crossing_q + 1'b1 >= work_q.info.orbit) ? '0
                                                                          : expected_crossing_q + 1'b1;

  // Hold the next event until the last read of this one reaches the response stage, because
  // its slot header still needs the working event.
  assign pop_o = (state_q == CopyIdle) && !queue_empty_i && slot_free && !pending_valid_q;
  assign ring_read_o = read_q;
  assign ring_addr_o = expected_serial_q[RingAddrWidth-1:0];

  // Step through the window
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q         <= CopyIdle;
      alloc_pointer_q <= '0;
    end else begin
      case (state_q)
        CopyIdle: begin
          if (pop_o) begin
            state_q         <= CopyWait;
            alloc_pointer_q <= alloc_pointer_q + 1'b1;
          end
        end
        CopyWait: begin
          if (window_written) state_q <= CopyRead;
        end
        CopyRead: begin
          if (ring_grant_i && last_record) state_q <= CopyIdle;
        end
        default: state_q <= CopyIdle;
      endcase
    end
  end

  // Keep the read request in a flop of its own, set exactly while the state is CopyRead, because
  // the ring takes it straight to its macro selects
  always_ff @(posedge clk_i) begin
    if (!rst_ni) read_q <= 1'b0;
    else if (state_q == CopyWait) read_q <= window_written;
    else if (state_q == CopyRead) read_q <= !(ring_grant_i && last_record);
    else read_q <= 1'b0;
  end

  // Working event
  always_ff @(posedge clk_i) begin
    if (pop_o) begin
      work_q        <= queue_head_i;
      last_serial_q <= queue_head_i.first_serial + serial_t'(queue_head_i.info.length) - 1'b1;
      slot_q        <= alloc_pointer_q[SlotWidth-1:0];
    end
    if (state_q == CopyWait) begin
      record_q            <= '0;
      expected_serial_q   <= work_q.first_serial;
      expected_crossing_q <= work_q.info.first_crossing;
    end else if (ring_grant_i) begin
      record_q            <= record_q + 1'b1;
      expected_serial_q   <= expected_serial_q + 1'b1;
      expected_crossing_q <= next_crossing;
    end
  end

  // Remember what the read must return
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_valid_q  <= 1'b0;
      response_valid_q <= 1'b0;
    end else begin
      pending_valid_q  <= ring_grant_i;
      response_valid_q <= pending_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ring_grant_i) begin
      pending_last_q     <= last_record;
      pending_in_range_q <= in_range;
      pending_serial_q   <= expected_serial_q;
      pending_crossing_q <= expected_crossing_q;
      pending_row_q      <= {slot_q, record_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (pending_valid_q) begin
      response_last_q     <= pending_last_q;
      response_in_range_q <= pending_in_range_q;
      response_serial_q   <= pending_serial_q;
      response_crossing_q <= pending_crossing_q;
      response_row_q      <= pending_row_q;
    end
  end

  // Compare the integrity word
  assign mismatch = !response_in_range_q ||
      ring_data_i[IntegrityWord*LaneWordWidth+:CrossingWidth] != response_crossing_q ||
      ring_data_i[IntegrityWord*LaneWordWidth+IntegritySerialLsb+:SerialWidth] != response_serial_q;
  assign record_crc_error = |(ring_data_i[QualityWord*LaneWordWidth+:LaneWordWidth] & CrcErrorMask);
  assign no_data = no_data_q || mismatch || overwritten_q || work_q.info.no_record;
  assign crc_error = crc_error_q || record_crc_error;

  // Keep watching the first record of the working event for its overwrite
  always_ff @(posedge clk_i) begin
    if (pop_o) begin
      overwritten_q <= queue_head_overwritten_i;
    end else if (ring_written_i && overwritten_serial_i == work_q.first_serial) begin
      overwritten_q <= 1'b1;
    end
  end

  // Collect the flags of the window
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      no_data_q   <= 1'b0;
      crc_error_q <= 1'b0;
    end else if (state_q == CopyWait) begin
      no_data_q   <= 1'b0;
      crc_error_q <= 1'b0;
    end else if (response_valid_q) begin
      no_data_q   <= no_data;
      crc_error_q <= crc_error;
    end
  end

  // Close the slot after its last record
  always_ff @(posedge clk_i) begin
    if (!rst_ni) done_pointer_q <= '0;
    else if (response_valid_q && response_last_q) done_pointer_q <= done_pointer_q + 1'b1;
  end

  assign derand_write_o = response_valid_q;
  assign derand_addr_o = response_row_q;
  assign derand_data_o = ring_data_i;

  // A window without data reports no CRC flag
  assign header_write_o = response_valid_q && response_last_q;
  assign header_slot_o = response_row_q[DerandAddrWidth-1:RecordIndexWidth];
  assign header_o.info = work_q.info;
  assign header_o.no_data = no_data;
  assign header_o.crc_error = crc_error && !no_data;

  assign done_pointer_o = done_pointer_q;

  // Report the oldest event still to copy
  assign oldest_valid_o = (state_q != CopyIdle) || !queue_empty_i;
  assign oldest_no_record_o = (state_q != CopyIdle) ? work_q.info.no_record
                                                     : queue_head_i.info.no_record;
  assign oldest_first_serial_o = (state_q != CopyIdle) ? work_q.first_serial
                                                        : queue_head_i.first_serial;
  assign oldest_overwritten_o = (state_q != CopyIdle) ? overwritten_q : queue_head_overwritten_i;

endmodule
