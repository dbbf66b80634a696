// Output lane framer

module l1c_out_framer
  import l1c_pkg::*;
(
    input  logic                                                           clk_i,
    input  logic                                                           rst_ni,
           l1c_raw_if.timing                                               timing,
           l1c_obj_if.sink                                                 jets,
           l1c_obj_if.sink                                                 egamma,
           l1c_obj_if.sink                                                 tau,
           l1c_sums_if.sink                                                sums,
           l1c_link_status_if.framer                                       status,
           l1c_timing_count_if.framer                                      timing_count,
    output logic                      [OutputLanes-1:0]                    tx_valid_o,
    output logic                      [OutputLanes-1:0]                    tx_ctrl_o,
    output logic                      [OutputLanes-1:0][LaneWordWidth-1:0] tx_data_o,
           l1c_record_if.source                                            record
);

  localparam int unsigned TagDelay = FramerSlot - 1;
  localparam int unsigned CrcWidth = 32;
  localparam int unsigned ObjectWords = ObjectsPerClass / 2;
  localparam int unsigned ObjectBits = ObjectsPerClass * ObjectWidth;
  localparam int unsigned SumsBits = SumWords * SumWidth;
  localparam int unsigned CountsBits = $bits(timing_counts_t);
  localparam int unsigned LaneIdWidth = 8;
  localparam int unsigned RecordSumsWord = OutputLanes * ObjectWords;
  localparam int unsigned RecordQualityWord = RecordSumsWord + 2;
  localparam int unsigned RecordTagWord = RecordQualityWord + 1;
  localparam int unsigned RecordSerialLsb = 16;

  // Stores keep a crossing until this many later ones have arrived
  localparam int unsigned JetStoreBits = 1;
  localparam int unsigned ClusterStoreBits = 2;
  localparam int unsigned SumsStoreBits = 2;
  localparam int unsigned StatusStoreBits = 2;
  localparam int unsigned CountsStoreBits = 2;

  localparam beat_t HeaderBeat = 4'd0;
  localparam beat_t FirstPayloadBeat = 4'd1;
  localparam beat_t LastObjectBeat = 4'd6;
  localparam beat_t SumsLowBeat = 4'd7;
  localparam beat_t SumsHighBeat = 4'd8;
  localparam beat_t QualityBeat = 4'd9;

  localparam int unsigned InputJets = 0;
  localparam int unsigned InputEgamma = 1;
  localparam int unsigned InputTau = 2;
  localparam int unsigned InputSums = 3;
  localparam int unsigned InputStatus = 4;
  localparam int unsigned InputCounts = 5;
  localparam int unsigned Inputs = 6;

  typedef logic [ObjectWords-1:0][LaneWordWidth-1:0] object_words_t;

  // Link status as kept by serial, in the order of the quality word
  typedef struct packed {
    lane_status_t [TimingLanes-1:0] timing_lane;
    logic realign_needed;
    logic aligned;
    lane_status_t [TowerLanes-1:0] tower_lane;
  } status_entry_t;

  tag_t [TagDelay-1:0] tag_q;
  // The first-of-orbit flag is not needed to form a frame
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t word_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  beat_t tx_beat_q;

  logic [Inputs-1:0] read_strobe;
  logic [Inputs-1:0] read_hit;
  object_words_t [OutputLanes-1:0] stored_objects;
  object_words_t [OutputLanes-1:0] lane_objects;
  logic [SumWords/2-1:0][LaneWordWidth-1:0] stored_sums;
  logic [SumWords/2-1:0][LaneWordWidth-1:0] sum_words;
  status_entry_t status_entry;
  status_entry_t stored_status;
  status_entry_t status_bits;
  logic [LaneWordWidth-1:0] quality_word;
  timing_counts_t stored_counts;
  timing_counts_t counts;
  logic [LaneWordWidth-1:0] flagged_word;
  logic [LaneWordWidth-1:0] rejected_word;

  logic [OutputLanes-1:0][LaneWordWidth-1:0] word_next;
  logic [OutputLanes-1:0][CrcWidth-1:0] crc_q;
  logic [OutputLanes-1:0][CrcWidth-1:0] crc_base;
  logic [OutputLanes-1:0][CrcWidth-1:0] crc_stepped;
  logic [OutputLanes-1:0][CrcWidth-1:0] crc_now;
  logic [OutputLanes-1:0][CrcWidth-1:0] crc_field;
  logic tx_payload;
  logic frame_done;
  logic sent_frame_q;

  logic [RecordWords-1:0][LaneWordWidth-1:0] record_word_q;
  logic record_valid_q;
  serial_t record_serial_q;
  crossing_t record_crossing_q;

  // Delay the receiver's tag to the frame slot
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q <= {tag_q[TagDelay-2:0], timing.tag};
    end
  end

  assign word_tag = tag_q[TagDelay-1];

  // Mark the beats that take each input
  always_comb begin
    read_strobe = '0;
    if (word_tag.valid) begin
      if (word_tag.beat >= FirstPayloadBeat && word_tag.beat <= LastObjectBeat) begin
        read_strobe[InputJets] = 1'b1;
        read_strobe[InputEgamma] = 1'b1;
        read_strobe[InputTau] = 1'b1;
      end
      read_strobe[InputSums]   = word_tag.beat == SumsLowBeat || word_tag.beat == SumsHighBeat;
      read_strobe[InputStatus] = word_tag.beat == QualityBeat;
      read_strobe[InputCounts] = word_tag.beat == QualityBeat;
    end
  end

  // Keep every input by serial. Every input arrives for every crossing read after reset, and the
  // bound checker of each store flags a miss, which reads as zeros.
  l1c_serial_store #(
      .IndexBits(JetStoreBits),
      .Width    (ObjectBits)
  ) u_jet_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (jets.valid),
      .write_serial_i(jets.serial),
      .write_data_i  (jets.obj),
      .read_i        (read_strobe[InputJets]),
      .read_serial_i (word_tag.serial),
      .read_data_o   (stored_objects[InputJets]),
      .read_hit_o    (read_hit[InputJets])
  );

  l1c_serial_store #(
      .IndexBits(ClusterStoreBits),
      .Width    (ObjectBits)
  ) u_egamma_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (egamma.valid),
      .write_serial_i(egamma.serial),
      .write_data_i  (egamma.obj),
      .read_i        (read_strobe[InputEgamma]),
      .read_serial_i (word_tag.serial),
      .read_data_o   (stored_objects[InputEgamma]),
      .read_hit_o    (read_hit[InputEgamma])
  );

  l1c_serial_store #(
      .IndexBits(ClusterStoreBits),
      .Width    (ObjectBits)
  ) u_tau_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (tau.valid),
      .write_serial_i(tau.serial),
      .write_data_i  (tau.obj),
      .read_i        (read_strobe[InputTau]),
      .read_serial_i (word_tag.serial),
      .read_data_o   (stored_objects[InputTau]),
      .read_hit_o    (read_hit[InputTau])
  );

  // Sums may arrive in the cycle word 7 is formed, so the store passes them through
  l1c_serial_store #(
      .IndexBits(SumsStoreBits),
      .Width    (SumsBits),
      .Bypass   (1'b1)
  ) u_sums_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (sums.valid),
      .write_serial_i(sums.serial),
      .write_data_i  (sums.word),
      .read_i        (read_strobe[InputSums]),
      .read_serial_i (word_tag.serial),
      .read_data_o   (stored_sums),
      .read_hit_o    (read_hit[InputSums])
  );

  assign status_entry.timing_lane = status.lane[InputLanes-1:TowerLanes];
  assign status_entry.realign_needed = status.realign_needed;
  assign status_entry.aligned = status.aligned;
  assign status_entry.tower_lane = status.lane[TowerLanes-1:0];

  l1c_serial_store #(
      .IndexBits(StatusStoreBits),
      .Width    ($bits(status_entry_t))
  ) u_status_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (status.valid),
      .write_serial_i(status.serial),
      .write_data_i  (status_entry),
      .read_i        (read_strobe[InputStatus]),
      .read_serial_i (word_tag.serial),
      .read_data_o   (stored_status),
      .read_hit_o    (read_hit[InputStatus])
  );

  l1c_serial_store #(
      .IndexBits(CountsStoreBits),
      .Width    (CountsBits)
  ) u_counts_store (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_i       (timing_count.valid),
      .write_serial_i(timing_count.serial),
      .write_data_i  (timing_count.counts),
      .read_i        (read_strobe[InputCounts]),
      .read_serial_i (word_tag.serial),
      .read_data_o   (stored_counts),
      .read_hit_o    (read_hit[InputCounts])
  );

  // Read a missing crossing as zeros
  for (genvar lane = 0; lane < OutputLanes; lane++) begin : g_objects
    assign lane_objects[lane] = read_hit[lane] ? stored_objects[lane] : '0;
  end

  assign sum_words = read_hit[InputSums] ? stored_sums : '0;
  assign status_bits = read_hit[InputStatus] ? stored_status : '0;

  // Write no counts from a crossing read while not aligned, like its objects and sums
  assign counts = read_hit[InputCounts] && word_tag.aligned ? stored_counts : '0;

  // Take the bank of the crossing from its own tag
  always_comb begin
    quality_word = '0;
    quality_word[2*TowerLanes-1:0] = status_bits.tower_lane;
    quality_word[QualityAlignedBit] = status_bits.aligned;
    quality_word[QualityRealignBit] = status_bits.realign_needed;
    quality_word[QualityBankBit] = word_tag.bank;
    quality_word[QualityTimingLsb+:2*TimingLanes] = status_bits.timing_lane;
  end

  // Place the counts, ECAL low and HCAL high
  always_comb begin
    flagged_word = '0;
    flagged_word[TimingCountWidth-1:0] = counts.flagged_ecal;
    flagged_word[RecordHcalLsb+:TimingCountWidth] = counts.flagged_hcal;
    rejected_word = '0;
    rejected_word[TimingCountWidth-1:0] = counts.rejected_ecal;
    rejected_word[RecordHcalLsb+:TimingCountWidth] = counts.rejected_hcal;
  end

  // Form the next word of each lane
  always_comb begin
    for (int lane = 0; lane < OutputLanes; lane++) begin
      word_next[lane] = '0;
      case (word_tag.beat)
        HeaderBeat: begin
          word_next[lane][HdrMarkerLsb+:$bits(FrameMarker)] = FrameMarker;
          word_next[lane][HdrLaneLsb+:LaneIdWidth] = LaneIdWidth'(lane);
          word_next[lane][HdrCrossingLsb+:CrossingWidth] = word_tag.crossing;
          word_next[lane][HdrCrcLsb+:CrcWidth] = crc_field[lane];
        end
        // Send no objects and no sums from a crossing read while not aligned
        4'd1, 4'd2, 4'd3, 4'd4, 4'd5, 4'd6: begin
          if (word_tag.aligned) begin
            word_next[lane] = lane_objects[lane][word_tag.beat-FirstPayloadBeat];
          end
        end
        SumsLowBeat: if (word_tag.aligned) word_next[lane] = sum_words[0];
        SumsHighBeat: if (word_tag.aligned) word_next[lane] = sum_words[1];
        QualityBeat: word_next[lane] = quality_word;
        default: word_next[lane] = '0;
      endcase
    end
  end

  // Run the CRC a cycle behind, on the words already sent
  assign tx_payload = tx_valid_o[0] && tx_beat_q >= FirstPayloadBeat && tx_beat_q <= QualityBeat;
  assign frame_done = tx_valid_o[0] && tx_beat_q == QualityBeat;

  for (genvar lane = 0; lane < OutputLanes; lane++) begin : g_crc
    assign crc_base[lane] = tx_beat_q == FirstPayloadBeat ? '1 : crc_q[lane];

    l1c_out_crc64 u_crc (
        .crc_i (crc_base[lane]),
        .data_i(tx_data_o[lane]),
        .crc_o (crc_stepped[lane])
    );

    assign crc_now[lane]   = tx_payload ? crc_stepped[lane] : crc_q[lane];
    assign crc_field[lane] = (sent_frame_q || frame_done) ? ~crc_now[lane] : '0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      crc_q <= '0;
      sent_frame_q <= 1'b0;
    end else begin
      crc_q <= crc_now;
      sent_frame_q <= sent_frame_q || frame_done;
    end
  end

  // Drive the lanes
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_beat_q  <= '0;
      tx_valid_o <= '0;
      tx_ctrl_o  <= '0;
      tx_data_o  <= '0;
    end else begin
      tx_beat_q  <= word_tag.beat;
      tx_valid_o <= {OutputLanes{word_tag.valid}};
      tx_ctrl_o  <= {OutputLanes{word_tag.valid && word_tag.beat == HeaderBeat}};
      tx_data_o  <= word_tag.valid ? word_next : '0;
    end
  end

  // Collect the crossing record as its words are sent
  always_ff @(posedge clk_i) begin
    if (word_tag.valid) begin
      for (int lane = 0; lane < OutputLanes; lane++) begin
        for (int word = 0; word < ObjectWords; word++) begin
          if (word_tag.beat == FirstPayloadBeat + beat_t'(word)) begin
            record_word_q[lane*ObjectWords+word] <= word_next[lane];
          end
        end
      end
      if (word_tag.beat == SumsLowBeat) begin
        record_word_q[RecordSumsWord] <= word_next[0];
      end
      if (word_tag.beat == SumsHighBeat) begin
        record_word_q[RecordSumsWord+1] <= word_next[0];
      end
      if (word_tag.beat == QualityBeat) begin
        record_word_q[RecordQualityWord] <= word_next[0];
        record_word_q[RecordTagWord] <= '0;
        record_word_q[RecordTagWord][CrossingWidth-1:0] <= word_tag.crossing;
        record_word_q[RecordTagWord][RecordSerialLsb+:SerialWidth] <= word_tag.serial;
        record_word_q[RecordFlaggedWord] <= flagged_word;
        record_word_q[RecordRejectedWord] <= rejected_word;
        record_serial_q <= word_tag.serial;
        record_crossing_q <= word_tag.crossing;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      record_valid_q <= 1'b0;
    end else begin
      record_valid_q <= word_tag.valid && word_tag.beat == QualityBeat;
    end
  end

  assign record.valid = record_valid_q;
  assign record.serial = record_serial_q;
  assign record.crossing = record_crossing_q;
  assign record.word = record_word_q;

endmodule
