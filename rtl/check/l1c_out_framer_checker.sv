// Output framer checker

module l1c_out_framer_checker
  import l1c_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic                                         word_aligned_i,
    input logic    [OutputLanes-1:0]                    tx_valid_i,
    input logic    [OutputLanes-1:0]                    tx_ctrl_i,
    input logic    [OutputLanes-1:0][LaneWordWidth-1:0] tx_data_i,
    input logic                                         record_valid_i,
    input serial_t                                      record_serial_i,
    input logic    [RecordWords-1:0][LaneWordWidth-1:0] record_word_i
);

  localparam int unsigned CrcWidth = 32;
  localparam int unsigned LastWord = BeatsPerCrossing - 1;
  localparam int unsigned QualityUsedBits = QualityTimingLsb + 2 * TimingLanes;
  localparam logic [LaneWordWidth-1:0] CountFields = {
    {(LaneWordWidth - RecordHcalLsb - TimingCountWidth) {1'b0}},
    {TimingCountWidth{1'b1}},
    {(RecordHcalLsb - TimingCountWidth) {1'b0}},
    {TimingCountWidth{1'b1}}
  };

  logic tx_aligned_q;
  logic in_frame_q;
  int unsigned word_q;
  logic header_seen_q;
  logic header_aligned_q;
  crossing_t header_crossing_q;
  int unsigned cycles_since_header;
  logic record_seen_q;
  serial_t record_serial_q;
  logic first_header_q;
  crossing_t tx_crossing;
  logic lanes_agree;
  logic headers_good;
  logic idle_zero;
  logic mid_frame;
  // Starts clear in every simulation, because reset cannot clear it and keep its meaning
  /* verilator lint_off PROCASSINIT */
  logic clocked_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  assign tx_crossing = tx_data_i[0][HdrCrossingLsb+:CrossingWidth];
  assign lanes_agree = tx_valid_i == {OutputLanes{tx_valid_i[0]}} &&
      tx_ctrl_i == {OutputLanes{tx_ctrl_i[0]}};

  assign mid_frame = in_frame_q && word_q < LastWord;

  // Mark the first edge, whose past value is not a sampled one
  always_ff @(posedge clk_i) begin
    clocked_q <= 1'b1;
  end

  // Compare the header fields and idle words of every lane
  always_comb begin
    headers_good = 1'b1;
    idle_zero = 1'b1;
    for (int lane = 0; lane < OutputLanes; lane++) begin
      if (tx_data_i[lane][HdrMarkerLsb+:8] != FrameMarker ||
          tx_data_i[lane][HdrLaneLsb+:8] != 8'(lane) ||
          tx_data_i[lane][HdrCrossingLsb+:CrossingWidth] != tx_crossing ||
          tx_data_i[lane][HdrCrossingLsb+CrossingWidth+:4] != '0) begin
        headers_good = 1'b0;
      end
      if (!tx_valid_i[lane] && tx_data_i[lane] != '0) begin
        idle_zero = 1'b0;
      end
    end
  end

  // Follow the frame on the lanes
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_aligned_q <= 1'b0;
      in_frame_q <= 1'b0;
      word_q <= 0;
      header_seen_q <= 1'b0;
      header_aligned_q <= 1'b0;
      header_crossing_q <= '0;
      cycles_since_header <= 0;
      record_seen_q <= 1'b0;
      record_serial_q <= '0;
      first_header_q <= 1'b1;
    end else begin
      tx_aligned_q <= word_aligned_i;
      if (tx_valid_i[0] && tx_ctrl_i[0]) begin
        in_frame_q <= 1'b1;
        word_q <= 1;
        header_seen_q <= 1'b1;
        header_aligned_q <= tx_aligned_q;
        header_crossing_q <= tx_crossing;
        cycles_since_header <= 1;
        first_header_q <= 1'b0;
      end else begin
        if (in_frame_q) begin
          word_q <= word_q + 1;
          in_frame_q <= word_q < LastWord;
        end
        if (cycles_since_header <= BeatsPerCrossing) begin
          cycles_since_header <= cycles_since_header + 1;
        end
      end
      if (record_valid_i) begin
        record_seen_q   <= 1'b1;
        record_serial_q <= record_serial_i;
      end
    end
  end

  lanes_in_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lanes_agree);

  control_only_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(tx_ctrl_i[0] && !tx_valid_i[0]));

  header_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx_ctrl_i[0] |-> headers_good);

  idle_words_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_zero);

  // One frame of ten words per crossing
  payload_follows_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_frame_q |-> tx_valid_i[0] && !tx_ctrl_i[0]);

  no_word_outside_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid_i[0] && !in_frame_q |-> tx_ctrl_i[0]);

  header_every_ten_cycles :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid_i[0] && tx_ctrl_i[0] && header_seen_q |-> cycles_since_header >= BeatsPerCrossing);

  record_with_last_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_i == (tx_valid_i[0] && in_frame_q && word_q == LastWord));

  record_serials_consecutive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_i && record_seen_q |-> record_serial_i == record_serial_q + 1'b1);

  // Nothing above the last timing lane's bits, and nothing beside the counts
  quality_top_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid_i[0] && in_frame_q && word_q == LastWord |->
      tx_data_i[0][LaneWordWidth-1:QualityUsedBits] == '0);

  record_counts_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid_i |-> (record_word_i[RecordFlaggedWord] & ~CountFields) == '0 &&
      (record_word_i[RecordRejectedWord] & ~CountFields) == '0);

  first_header_without_crc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid_i[0] && tx_ctrl_i[0] && first_header_q |->
      tx_data_i[0][HdrCrcLsb+:CrcWidth] == '0);

  // Crossing numbers count up, or wrap to zero, while aligned
  crossings_consecutive :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid_i[0] && tx_ctrl_i[0] && tx_aligned_q && header_aligned_q &&
      cycles_since_header == BeatsPerCrossing |->
      tx_crossing == header_crossing_q + 1'b1 || tx_crossing == '0);

  // Frames of crossings read while not aligned, and a frame cut by reset
  frame_sent_not_aligned :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid_i[0] && tx_ctrl_i[0] && !tx_aligned_q);

  frame_cut_by_reset :
  cover property (@(posedge clk_i) clocked_q && $past(rst_ni && mid_frame) && !rst_ni);

endmodule

bind l1c_out_framer l1c_out_framer_checker u_out_framer_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .word_aligned_i(word_tag.aligned),
    .tx_valid_i(tx_valid_o),
    .tx_ctrl_i(tx_ctrl_o),
    .tx_data_i(tx_data_o),
    .record_valid_i(record.valid),
    .record_serial_i(record.serial),
    .record_word_i(record.word)
);
