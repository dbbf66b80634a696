// Input lane receiver

module l1c_lane_rx
  import l1c_pkg::*;
  import l1c_link_pkg::*;
#(
    parameter int unsigned LaneId = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Port word, registered at the block input, zero when not valid
    input logic                       word_valid_i,
    input logic                       word_ctrl_i,
    input logic   [LaneWordWidth-1:0] word_data_i,
    input stamp_t                     stamp_i,

    // Settings
    input lock_count_t verify_i,
    input lock_count_t loss_i,
    input crossing_t   orbit_length_i,

    // Lock and header events
    output logic locked_o,
    output logic locked_next_o,
    output logic zero_header_o,
    output logic header_error_o,
    output logic lock_loss_o,

    // Read side
    input  logic                             lookup_i,
    input  crossing_t                        lookup_crossing_i,
    input  crossing_t                        start_crossing_i,
    input  logic                             lookup_start_i,
    input  logic                             lookup_aligned_i,
    input  logic                             masked_i,
    input  logic                             read_i,
    input  beat_t                            read_beat_i,
    output logic         [LaneWordWidth-1:0] word_o,
    output logic         [LaneWordWidth-1:0] header_word_o,
    input  logic                             close_i,
    input  logic                             align_done_i,
    output lane_status_t                     status_o,
    output logic                             late_o,
    output logic                             crc_error_o,
    output logic                             stale_o,

    // Read point, watched by the bound checker
    output logic   read_en_o,
    output stamp_t read_stamp_o
);

  localparam int unsigned IndexWidth = $clog2(HeaderEntries);
  localparam int unsigned AddrWidth = $clog2(BufferDepth);
  localparam int unsigned RunWidth = $clog2(StaleCrossings + 1);
  localparam int unsigned PhaseWidth = $clog2(BeatsPerCrossing);
  localparam int unsigned GroupRow = (LaneId < TowerLanes) ? LaneId / LanesPerRow :
                                                            LaneId - TowerLanes;
  localparam bit LastRowAbsent = GroupRow == RowsPerGroup - 1;

  localparam int unsigned HeaderHighLsb = HdrCrossingLsb + CrossingWidth;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [LaneWordWidth-1:HeaderHighLsb] header_high_t;

  // Decode the header fields
  logic                     good_header;
  crossing_t                header_crossing;
  logic      [CrcWidth-1:0] header_crc;

  assign good_header = word_valid_i && word_ctrl_i &&
      word_data_i[HdrMarkerLsb+:MarkerWidth] == FrameMarker &&
      word_data_i[HdrLaneLsb+:MarkerWidth] == MarkerWidth'(LaneId);
  assign header_crossing = word_data_i[HdrCrossingLsb+:CrossingWidth];
  assign header_crc = word_data_i[HdrCrcLsb+:CrcWidth];

  // Frame lock
  lock_state_e                  state_q;
  lock_state_e                  state_d;
  logic        [PhaseWidth-1:0] phase_q;
  logic        [PhaseWidth-1:0] phase_d;
  lock_count_t                  count_q;
  lock_count_t                  count_d;
  lock_count_t                  verify_target;
  lock_count_t                  loss_target;
  logic                         verify_done_q;
  logic                         loss_done_q;
  logic                         slot;
  logic                         record;
  logic                         frame_start;
  logic                         header_error;
  logic                         lock_loss;
  crossing_t                    last_crossing_q;
  crossing_t                    next_crossing;

  // Treat a zero setting as one
  assign verify_target = (verify_i == '0) ? lock_count_t'(1) : verify_i;
  assign loss_target = (loss_i == '0) ? lock_count_t'(1) : loss_i;
  assign slot = phase_q == '0;

  // Expect the crossing after the last recorded one, ready one cycle after the record
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_crossing <= '0;
    end else if ({1'b0, last_crossing_q} + 1'b1 >= {1'b0, orbit_length_i}) begin
      next_crossing <= '0;
    end else begin
      next_crossing <= last_crossing_q + 1'b1;
    end
  end

  // Step the frame lock
  always_comb begin
    state_d = state_q;
    phase_d = (phase_q == PhaseWidth'(BeatsPerCrossing - 1)) ? '0 : phase_q + 1'b1;
    count_d = count_q;
    record = 1'b0;
    frame_start = 1'b0;
    header_error = 1'b0;
    lock_loss = 1'b0;
    unique case (state_q)
      LockHunt: begin
        if (good_header) begin
          frame_start = 1'b1;
          phase_d = PhaseWidth'(1);
          if (verify_target == lock_count_t'(1)) begin
            state_d = LockLocked;
            record  = 1'b1;
            count_d = '0;
          end else begin
            state_d = LockVerify;
            count_d = lock_count_t'(1);
          end
        end
      end
      LockVerify: begin
        if (slot) begin
          if (good_header) begin
            frame_start = 1'b1;
            if (verify_done_q) begin
              state_d = LockLocked;
              record  = 1'b1;
              count_d = '0;
            end else begin
              count_d = count_q + 1'b1;
            end
          end else begin
            state_d = LockHunt;
          end
        end
      end
      LockLocked: begin
        if (slot) begin
          if (good_header) begin
            frame_start = 1'b1;
            record = 1'b1;
            count_d = '0;
            header_error = header_crossing != next_crossing;
          end else begin
            header_error = word_valid_i;
            if (loss_done_q) begin
              state_d   = LockHunt;
              lock_loss = 1'b1;
              count_d   = '0;
            end else begin
              count_d = count_q + 1'b1;
            end
          end
        end else begin
          header_error = word_valid_i && word_ctrl_i;
        end
      end
      default: state_d = LockHunt;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q         <= LockHunt;
      phase_q         <= '0;
      count_q         <= '0;
      last_crossing_q <= '0;
      header_error_o  <= 1'b0;
      lock_loss_o     <= 1'b0;
      verify_done_q   <= 1'b0;
      loss_done_q     <= 1'b0;
    end else begin
      verify_done_q  <= {1'b0, count_d} + 1'b1 >= {1'b0, verify_target};
      loss_done_q    <= {1'b0, count_d} + 1'b1 >= {1'b0, loss_target};
      state_q        <= state_d;
      phase_q        <= phase_d;
      count_q        <= count_d;
      header_error_o <= header_error;
      lock_loss_o    <= lock_loss;
      if (record) begin
        last_crossing_q <= header_crossing;
      end
    end
  end

  assign locked_o = state_q == LockLocked;
  assign locked_next_o = state_d == LockLocked;
  assign zero_header_o = record && header_crossing == '0;

  // Check the payload CRC
  logic [CrcWidth-1:0] crc_q;
  logic [CrcWidth-1:0] crc_next;
  logic                words_ok_q;
  logic                pending_q;
  logic                verified;

  l1c_crc32_step u_crc (
      .crc_i (crc_q),
      .data_i(word_data_i),
      .crc_o (crc_next)
  );

  assign verified = state_q == LockLocked && slot && good_header && pending_q &&
      words_ok_q && header_crc == ~crc_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      crc_q      <= '1;
      words_ok_q <= 1'b0;
      pending_q  <= 1'b0;
    end else begin
      if (frame_start) begin
        crc_q      <= '1;
        words_ok_q <= 1'b1;
      end else begin
        crc_q      <= crc_next;
        words_ok_q <= words_ok_q && word_valid_i;
      end
      if (record) begin
        pending_q <= 1'b1;
      end else if (slot) begin
        pending_q <= 1'b0;
      end
    end
  end

  // Keep the last four recorded headers
  logic         [HeaderEntries-1:0] entry_valid_q;
  logic         [HeaderEntries-1:0] entry_verified_q;
  crossing_t    [HeaderEntries-1:0] entry_crossing_q;
  header_high_t [HeaderEntries-1:0] entry_high_q;
  stamp_t       [HeaderEntries-1:0] entry_stamp_q;
  index_t                           write_index_q;
  index_t                           frame_index_q;
  stamp_t                           stamp_wrap;

  assign stamp_wrap = stamp_i + 1'b1;

  // An entry is dropped one cycle before its stamp would alias
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_valid_q    <= '0;
      entry_verified_q <= '0;
      write_index_q    <= '0;
      frame_index_q    <= '0;
    end else begin
      for (int unsigned entry = 0; entry < HeaderEntries; entry++) begin
        if (entry_stamp_q[entry] == stamp_wrap) begin
          entry_valid_q[entry] <= 1'b0;
        end
      end
      if (verified) begin
        entry_verified_q[frame_index_q] <= 1'b1;
      end
      if (record) begin
        entry_valid_q[write_index_q]    <= 1'b1;
        entry_verified_q[write_index_q] <= 1'b0;
        frame_index_q                   <= write_index_q;
        write_index_q                   <= write_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (record) begin
      entry_crossing_q[write_index_q] <= header_crossing;
      entry_high_q[write_index_q]     <= word_data_i[LaneWordWidth-1:HeaderHighLsb];
      entry_stamp_q[write_index_q]    <= stamp_i;
    end
  end

  // Store every word. A word not received arrives as zero, so the buffer is written straight
  // from the port flops.
  logic   [LaneWordWidth-1:0] buffer_data;
  stamp_t                     read_stamp_q;

  l1c_elastic_buffer u_buffer (
      .clk_i       (clk_i),
      .write_addr_i(stamp_i[AddrWidth-1:0]),
      .write_data_i(word_data_i),
      .read_addr_i (read_stamp_q[AddrWidth-1:0]),
      .read_data_o (buffer_data)
  );

  // Judge each entry's age one cycle ahead of the lookup
  logic   [HeaderEntries-1:0] fresh_q;
  stamp_t [HeaderEntries-1:0] next_age;

  always_comb begin
    for (int unsigned entry = 0; entry < HeaderEntries; entry++) begin
      next_age[entry] = stamp_wrap - entry_stamp_q[entry];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < HeaderEntries; entry++) begin
        if (record && write_index_q == index_t'(entry)) begin
          fresh_q[entry] <= 1'b1;
        end else begin
          fresh_q[entry] <= next_age[entry] <= stamp_t'(OnTimeAge);
        end
      end
    end
  end

  // Compare the four entries in parallel, for the next crossing and for a new start
  logic   [HeaderEntries-1:0] usable;
  logic   [HeaderEntries-1:0] hit_next;
  logic   [HeaderEntries-1:0] hit_start;
  stamp_t [HeaderEntries-1:0] first_stamp;
  index_t                     select_next;
  index_t                     select_start;

  always_comb begin
    for (int unsigned entry = 0; entry < HeaderEntries; entry++) begin
      usable[entry] = entry_valid_q[entry] && fresh_q[entry];
      hit_next[entry] = usable[entry] && entry_crossing_q[entry] == lookup_crossing_i;
      hit_start[entry] = usable[entry] && entry_crossing_q[entry] == start_crossing_i;
      first_stamp[entry] = entry_stamp_q[entry] + 1'b1;
    end
  end

  // Prefer the newest entry when a lane repeats a crossing number
  function automatic index_t pick_newest(logic [HeaderEntries-1:0] hit, index_t write_index);
    index_t newest;
    newest = write_index - 1'b1;
    if (hit[newest]) begin
      return newest;
    end else if (hit[newest-index_t'(1)]) begin
      return newest - index_t'(1);
    end else if (hit[newest-index_t'(2)]) begin
      return newest - index_t'(2);
    end
    return write_index;
  endfunction

  assign select_next  = pick_newest(hit_next, write_index_q);
  assign select_start = pick_newest(hit_start, write_index_q);

  // Hold the selected frame for the ten beats of the crossing
  logic   select_hit_q;
  logic   select_count_q;
  index_t select_index_q;

  // Choose between the two candidates last, because a new start settles late in the cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      select_hit_q   <= 1'b0;
      select_count_q <= 1'b0;
      select_index_q <= '0;
      read_stamp_q   <= '0;
    end else if (lookup_i) begin
      if (lookup_start_i) begin
        select_hit_q   <= !masked_i && |hit_start;
        select_count_q <= !masked_i;
        select_index_q <= select_start;
        read_stamp_q   <= first_stamp[select_start];
      end else begin
        select_hit_q   <= !masked_i && lookup_aligned_i && |hit_next;
        select_count_q <= !masked_i && lookup_aligned_i;
        select_index_q <= select_next;
        read_stamp_q   <= first_stamp[select_next];
      end
    end else begin
      read_stamp_q <= read_stamp_q + 1'b1;
    end
  end

  // Read one payload word a beat, row 26 stays zero. The buffer's output register holds the
  // word, so only the decision to keep it is registered here.
  logic keep_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      keep_q <= 1'b0;
    end else begin
      keep_q <= read_i && select_hit_q && !(LastRowAbsent && read_beat_i == beat_t'(RowGroups));
    end
  end

  assign word_o = keep_q ? buffer_data : '0;

  // Rebuild the selected header for the spy port. A recorded header always carries the marker
  // and this lane's id, so only the bits above the crossing number are kept.
  always_comb begin
    header_word_o = '0;
    if (select_hit_q) begin
      header_word_o[HdrMarkerLsb+:MarkerWidth] = FrameMarker;
      header_word_o[HdrLaneLsb+:MarkerWidth] = MarkerWidth'(LaneId);
      header_word_o[HdrCrossingLsb+:CrossingWidth] = entry_crossing_q[select_index_q];
      header_word_o[LaneWordWidth-1:HeaderHighLsb] = entry_high_q[select_index_q];
    end
  end

  assign read_en_o = read_i && select_hit_q;
  assign read_stamp_o = read_stamp_q;

  // Report the crossing when it closes
  logic [RunWidth-1:0] run_q;
  logic                frame_bad;

  assign frame_bad = select_hit_q && !entry_verified_q[select_index_q];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      status_o    <= '0;
      late_o      <= 1'b0;
      crc_error_o <= 1'b0;
      run_q       <= '0;
    end else begin
      late_o      <= close_i && select_count_q && !select_hit_q;
      crc_error_o <= close_i && frame_bad;
      if (close_i) begin
        status_o.missing   <= !select_hit_q;
        status_o.crc_error <= frame_bad;
      end
      if (align_done_i) begin
        run_q <= '0;
      end else if (close_i) begin
        if (!select_count_q || select_hit_q) begin
          run_q <= '0;
        end else if (run_q != RunWidth'(StaleCrossings)) begin
          run_q <= run_q + 1'b1;
        end
      end
    end
  end

  assign stale_o = run_q == RunWidth'(StaleCrossings);

endmodule
