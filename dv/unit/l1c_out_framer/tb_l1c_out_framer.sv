// Output framer testbench

module tb_l1c_out_framer;
  import l1c_pkg::*;
  import l1c_tb_random_pkg::*;

  localparam int unsigned Crossings = 600;
  localparam int unsigned MissCrossings = 60;
  localparam int unsigned AllCrossings = Crossings + MissCrossings;
  localparam int unsigned OrbitLength = 40;
  localparam int unsigned ResetEdges = 8;
  localparam longint unsigned FirstBeatDelay = 12;
  localparam longint unsigned JetOffset = 28;
  localparam int unsigned ClusterOffsetMin = 24;
  localparam int unsigned ClusterOffsetMax = 33;
  localparam int unsigned SumsOffsetMin = 34;
  localparam int unsigned SumsOffsetMax = 43;
  localparam int unsigned CountsOffsetMin = 12;
  localparam int unsigned CountsOffsetMax = 21;
  localparam longint unsigned FrameOffset = 64'(FramerSlot);
  localparam longint unsigned RecordOffset = 64'(FramerSlot + BeatsPerCrossing - 1);
  localparam longint unsigned FrameEdges = 64'(BeatsPerCrossing);
  localparam int unsigned CrcSamples = 2000;
  localparam int unsigned ReportEvery = 100;
  localparam int unsigned CrcWidth = 32;
  localparam logic [CrcWidth-1:0] CheckValue = 32'hFC89_1918;
  localparam int unsigned PayloadWords = BeatsPerCrossing - 1;

  // Inputs that can be withheld from a crossing, one bit each
  localparam int unsigned InputJets = 0;
  localparam int unsigned InputEgamma = 1;
  localparam int unsigned InputTau = 2;
  localparam int unsigned InputSums = 3;
  localparam int unsigned InputStatus = 4;
  localparam int unsigned InputCounts = 5;
  localparam int unsigned Inputs = 6;
  localparam int unsigned Patterns = 12;
  localparam logic [Inputs-1:0] MissPatterns[Patterns] = '{
      6'b000001,
      6'b000010,
      6'b000100,
      6'b001000,
      6'b010000,
      6'b100000,
      6'b111111,
      6'b001001,
      6'b100110,
      6'b010010,
      6'b011000,
      6'b110000
  };

  typedef object_t [ObjectsPerClass-1:0] objects_t;
  typedef logic [LaneWordWidth-1:0] word_t;
  typedef word_t [OutputLanes-1:0][BeatsPerCrossing-1:0] frame_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned edge_count = 0;
  int unsigned errors = 0;
  int unsigned frames_checked = 0;
  int unsigned records_checked = 0;
  int unsigned misses_seen[Inputs];
  int unsigned assertion_windows = 0;
  bit assertions_off = 1'b0;

  // Plan of the run, by serial
  longint unsigned first_edge[AllCrossings];
  crossing_t crossing_of[AllCrossings];
  logic bank_of[AllCrossings];
  logic aligned_of[AllCrossings];
  objects_t jets_of[AllCrossings];
  objects_t egamma_of[AllCrossings];
  objects_t tau_of[AllCrossings];
  logic [3:0][31:0] sums_of[AllCrossings];
  lane_status_t [InputLanes-1:0] lanes_of[AllCrossings];
  logic realign_of[AllCrossings];
  timing_counts_t counts_of[AllCrossings];
  frame_t frame_of[AllCrossings];
  word_t flagged_of[AllCrossings];
  word_t rejected_of[AllCrossings];
  logic [Inputs-1:0] withheld_of[AllCrossings];

  // Plan of the run, by edge
  tag_t tag_at[longint unsigned];
  int jets_at[longint unsigned];
  int egamma_at[longint unsigned];
  int tau_at[longint unsigned];
  int sums_at[longint unsigned];
  int status_at[longint unsigned];
  int counts_at[longint unsigned];
  int frame_at[longint unsigned];
  int word_at[longint unsigned];
  int record_at[longint unsigned];
  bit quiet_at[longint unsigned];
  longint unsigned last_edge = 64'h7FFF_FFFF_FFFF_FFFF;

  l1c_raw_if raw_bus ();
  l1c_obj_if jets_bus ();
  l1c_obj_if egamma_bus ();
  l1c_obj_if tau_bus ();
  l1c_sums_if sums_bus ();
  l1c_link_status_if status_bus ();
  l1c_timing_count_if counts_bus ();
  l1c_record_if record_bus ();
  logic [OutputLanes-1:0] tx_valid;
  logic [OutputLanes-1:0] tx_ctrl;
  logic [OutputLanes-1:0][LaneWordWidth-1:0] tx_data;

  l1c_out_framer dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .timing(raw_bus),
      .jets(jets_bus),
      .egamma(egamma_bus),
      .tau(tau_bus),
      .sums(sums_bus),
      .status(status_bus),
      .timing_count(counts_bus),
      .tx_valid_o(tx_valid),
      .tx_ctrl_o(tx_ctrl),
      .tx_data_o(tx_data),
      .record(record_bus)
  );

  // Standalone step for the direct CRC comparison
  logic [CrcWidth-1:0] step_crc_in;
  word_t step_data_in;
  logic [CrcWidth-1:0] step_crc_out;

  l1c_out_crc64 u_step (
      .crc_i (step_crc_in),
      .data_i(step_data_in),
      .crc_o (step_crc_out)
  );

  always #1 clk = ~clk;

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
  end

  // Bit-serial CRC-32/BZIP2 register update, no inversion
  function automatic logic [CrcWidth-1:0] crc_shift_byte(logic [CrcWidth-1:0] crc,
                                                         byte unsigned data);
    logic feedback;
    for (int position = 7; position >= 0; position--) begin
      feedback = crc[CrcWidth-1] ^ data[position];
      crc = {crc[CrcWidth-2:0], 1'b0};
      if (feedback) begin
        crc = crc ^ 32'h04C1_1DB7;
      end
    end
    return crc;
  endfunction

  function automatic logic [CrcWidth-1:0] crc_of_bytes(byte unsigned data[$]);
    logic [CrcWidth-1:0] crc;
    crc = '1;
    foreach (data[index]) begin
      crc = crc_shift_byte(crc, data[index]);
    end
    return ~crc;
  endfunction

  function automatic logic [CrcWidth-1:0] crc_of_payload(word_t words[PayloadWords]);
    byte unsigned data[$];
    for (int word = 0; word < PayloadWords; word++) begin
      for (int octet = 7; octet >= 0; octet--) begin
        data.push_back(words[word][8*octet+:8]);
      end
    end
    return crc_of_bytes(data);
  endfunction

  // Random streams
  // The plan and the filler on idle inputs draw from streams of their own, both seeded from the
  // seed plusarg. Under this simulator $urandom feeds every process from one generator, and the
  // order of the draws within an edge can change with the build, which would change the plan.
  longint unsigned plan_random;
  longint unsigned filler_random;


  function automatic objects_t draw_objects(inout longint unsigned state);
    objects_t objects;
    for (int index = 0; index < ObjectsPerClass; index++) begin
      objects[index] = random_range(state, 0, 3) == 0 ? '0 : object_t'(next_random(state));
    end
    return objects;
  endfunction

  // Counts reach the top of their range now and then
  function automatic timing_counts_t draw_counts(inout longint unsigned state);
    timing_counts_t counts;
    counts = timing_counts_t'({next_random(state), next_random(state)});
    if (random_range(state, 0, 7) == 0) counts.flagged_hcal = '1;
    if (random_range(state, 0, 7) == 0) counts.rejected_ecal = '1;
    return counts;
  endfunction

  function automatic void plan_once(ref int schedule[longint unsigned], input longint unsigned at,
                                    input int serial, input string name);
    if (schedule.exists(at)) begin
      $display("tb_l1c_out_framer: plan has two %s writes at edge %0d", name, at);
      errors++;
    end
    schedule[at] = serial;
  endfunction

  // Lay out crossings, gaps and input arrivals
  task automatic plan_run(longint unsigned start_edge);
    longint unsigned at;
    crossing_t crossing;
    logic bank;
    logic aligned;
    at = start_edge;
    crossing = '0;
    bank = 1'b0;
    aligned = 1'b0;
    for (int serial = 0; serial < AllCrossings; serial++) begin
      // Alignments: an idle gap below one frame and a jump of the crossing number
      if (serial == 25) begin
        at += 7;
        crossing = 17;
        aligned  = 1'b1;
      end
      if (serial == 300) begin
        at += 3;
        crossing = 0;
      end
      if (serial == 450) begin
        at += 9;
        crossing = 31;
      end
      if (crossing == 0 && serial > 100 && random_range(plan_random, 0, 1) == 1) begin
        bank = !bank;
      end
      first_edge[serial] = at;
      crossing_of[serial] = crossing;
      bank_of[serial] = bank;
      aligned_of[serial] = aligned;
      jets_of[serial] = draw_objects(plan_random);
      egamma_of[serial] = draw_objects(plan_random);
      tau_of[serial] = draw_objects(plan_random);
      sums_of[serial] = {
        next_random(plan_random),
        next_random(plan_random),
        next_random(plan_random),
        next_random(plan_random)
      };
      for (int lane = 0; lane < InputLanes; lane++) begin
        lanes_of[serial][lane] = lane_status_t'(random_range(plan_random, 0, 2));
      end
      realign_of[serial]  = random_range(plan_random, 0, 7) == 0;
      counts_of[serial]   = draw_counts(plan_random);

      // Withhold inputs from every other crossing after the main run, from four in a row at its
      // end, and from crossings read while not aligned
      withheld_of[serial] = '0;
      if (serial >= Crossings) begin
        int miss;
        miss = serial - Crossings;
        if (miss % 2 == 0) withheld_of[serial] = MissPatterns[(miss/2)%Patterns];
        if (miss >= MissCrossings - 4) withheld_of[serial] = '1;
        aligned = !(miss >= 40 && miss < 46);
        aligned_of[serial] = aligned;
      end
      for (int beat = 0; beat < BeatsPerCrossing; beat++) begin
        tag_t tag;
        tag = '0;
        tag.valid = 1'b1;
        tag.beat = beat_t'(beat);
        tag.crossing = crossing;
        tag.serial = serial_t'(serial);
        tag.bank = bank;
        tag.first = crossing == 0;
        tag.aligned = aligned;
        tag_at[at+64'(beat)] = tag;
      end
      at += FrameEdges;
      crossing = crossing_t'((int'(crossing) + 1) % OrbitLength);
    end
    last_edge = at + FrameOffset + 2 * FrameEdges;

    // Inputs arrive at their own times after the header beat
    for (int serial = 0; serial < AllCrossings; serial++) begin
      longint unsigned egamma_edge;
      longint unsigned tau_edge;
      longint unsigned sums_edge;
      longint unsigned counts_edge;
      egamma_edge = first_edge[serial] +
          64'(random_range(plan_random, ClusterOffsetMin, ClusterOffsetMax));
      tau_edge = first_edge[serial] +
          64'(random_range(plan_random, ClusterOffsetMin, ClusterOffsetMax));
      sums_edge = first_edge[serial] + 64'(random_range(plan_random, SumsOffsetMin, SumsOffsetMax));
      counts_edge = first_edge[serial] +
          64'(random_range(plan_random, CountsOffsetMin, CountsOffsetMax));
      if (!withheld_of[serial][InputJets]) begin
        plan_once(jets_at, first_edge[serial] + JetOffset, serial, "jet");
      end
      if (!withheld_of[serial][InputEgamma]) plan_once(egamma_at, egamma_edge, serial, "e/gamma");
      if (!withheld_of[serial][InputTau]) plan_once(tau_at, tau_edge, serial, "tau");
      if (!withheld_of[serial][InputSums]) plan_once(sums_at, sums_edge, serial, "sums");
      if (!withheld_of[serial][InputCounts]) plan_once(counts_at, counts_edge, serial, "counts");
      // Link status comes with the next header beat
      if (!withheld_of[serial][InputStatus]) begin
        plan_once(
            status_at,
            serial + 1 < AllCrossings ? first_edge[serial+1] : first_edge[serial] + FrameEdges,
            serial, "status");
      end

      // Quiet the checkers over the words of a frame that reads a missing input
      if (withheld_of[serial] != '0) begin
        for (longint unsigned word = 0; word <= FrameEdges; word++) begin
          quiet_at[first_edge[serial]+FrameOffset+word] = 1'b1;
        end
        assertion_windows++;
      end
    end
  endtask

  // Build every expected frame from the plan. The specification sends a frame at its slot for
  // every crossing read and has it carry its own crossing's inputs only, but it never lets an
  // input go missing, so it gives no rule for a frame without one. The test expects the frame in
  // full at its slot with its header and CRC chain, and in place of each missing input the empty
  // form of its fields, never the words of an older crossing: zero object words (no object), zero
  // sums with clear flags, and a quality word whose lane, aligned and realign needed bits are
  // clear. The bank bit comes with the crossing itself and stays. The record's count words take
  // the same empty form, zero, when the counts are missing or the crossing is read while not
  // aligned.
  task automatic expect_frames();
    word_t previous[OutputLanes][PayloadWords];
    bit have_previous;
    objects_t lane_objects[OutputLanes];
    word_t quality;
    timing_counts_t counts;
    have_previous = 1'b0;
    for (int serial = 0; serial < AllCrossings; serial++) begin
      logic [Inputs-1:0] present;
      logic [3:0][31:0] sums;
      present = ~withheld_of[serial];

      // Crossings read while not aligned carry no objects and no sums
      lane_objects[0] = aligned_of[serial] && present[InputJets] ? jets_of[serial] : '0;
      lane_objects[1] = aligned_of[serial] && present[InputEgamma] ? egamma_of[serial] : '0;
      lane_objects[2] = aligned_of[serial] && present[InputTau] ? tau_of[serial] : '0;
      sums = aligned_of[serial] && present[InputSums] ? sums_of[serial] : '0;
      quality = '0;
      if (present[InputStatus]) begin
        for (int lane = 0; lane < InputLanes; lane++) begin
          int position;
          position = lane < TowerLanes ? 2 * lane : 2 * lane + 3;
          quality[position] = lanes_of[serial][lane].missing;
          quality[position+1] = lanes_of[serial][lane].crc_error;
        end
        quality[2*TowerLanes]   = aligned_of[serial];
        quality[2*TowerLanes+1] = realign_of[serial];
      end
      quality[2*TowerLanes+2] = bank_of[serial];
      counts = aligned_of[serial] && present[InputCounts] ? counts_of[serial] : '0;
      flagged_of[serial] = {23'h0, counts.flagged_hcal, 23'h0, counts.flagged_ecal};
      rejected_of[serial] = {23'h0, counts.rejected_hcal, 23'h0, counts.rejected_ecal};
      for (int lane = 0; lane < OutputLanes; lane++) begin
        word_t header;
        header = '0;
        header[7:0] = 8'hBC;
        header[15:8] = 8'(lane);
        header[27:16] = crossing_of[serial];
        header[63:32] = have_previous ? crc_of_payload(previous[lane]) : '0;
        frame_of[serial][lane][0] = header;
        for (int word = 1; word <= 6; word++) begin
          frame_of[serial][lane][word] = {
            lane_objects[lane][2*word-1], lane_objects[lane][2*word-2]
          };
        end
        frame_of[serial][lane][7] = {sums[1], sums[0]};
        frame_of[serial][lane][8] = {sums[3], sums[2]};
        frame_of[serial][lane][9] = quality;
        for (int word = 0; word < PayloadWords; word++) begin
          previous[lane][word] = frame_of[serial][lane][word+1];
        end
      end
      have_previous = 1'b1;
      for (int word = 0; word < BeatsPerCrossing; word++) begin
        frame_at[first_edge[serial]+FrameOffset+64'(word)] = serial;
        word_at[first_edge[serial]+FrameOffset+64'(word)]  = word;
      end
      record_at[first_edge[serial]+RecordOffset] = serial;
    end
  endtask

  // Check the reference and the parallel step before the run
  task automatic check_crc_step();
    byte unsigned check_string[$];
    logic [CrcWidth-1:0] expected;
    string text;
    text = "123456789";
    for (int index = 0; index < text.len(); index++) begin
      check_string.push_back(text[index]);
    end
    if (crc_of_bytes(check_string) != CheckValue) begin
      $display("tb_l1c_out_framer: reference CRC of \"123456789\" is %h, expected %h",
               crc_of_bytes(check_string), CheckValue);
      errors++;
    end else begin
      $display("tb_l1c_out_framer: reference CRC check value %h matches", CheckValue);
    end
    for (int sample = 0; sample < CrcSamples; sample ++) begin
      step_crc_in  = sample == 0 ? '1 : next_random(plan_random);
      step_data_in = {next_random(plan_random), next_random(plan_random)};
      if (sample == 1) begin
        step_data_in = '0;
      end
      #1;
      expected = step_crc_in;
      for (int octet = 7; octet >= 0; octet--) begin
        expected = crc_shift_byte(expected, step_data_in[8*octet+:8]);
      end
      if (step_crc_out != expected) begin
        if (errors < 20) begin
          $display("tb_l1c_out_framer: step of %h over %h is %h, expected %h", step_crc_in,
                   step_data_in, step_crc_out, expected);
        end
        errors++;
      end
    end
    $display("tb_l1c_out_framer: %0d parallel CRC steps compared", CrcSamples);
  endtask

  // Drive the tag and the inputs from the plan
  always @(posedge clk) begin
    longint unsigned at;
    at = edge_count + 1;
    if (tag_at.exists(at)) begin
      raw_bus.tag <= tag_at[at];
    end else begin
      raw_bus.tag <= tag_t'({next_random(filler_random), next_random(filler_random)}) & ~(
          tag_t'(1) << ($bits(tag_t) - 1));
    end
    jets_bus.valid <= jets_at.exists(at);
    jets_bus.serial <= jets_at.exists(
        at
    ) ? serial_t'(jets_at[at]) : serial_t'(next_random(
        filler_random
    ));
    jets_bus.obj <= jets_at.exists(at) ? jets_of[jets_at[at]] : draw_objects(filler_random);
    egamma_bus.valid <= egamma_at.exists(at);
    egamma_bus.serial <= egamma_at.exists(
        at
    ) ? serial_t'(egamma_at[at]) : serial_t'(next_random(
        filler_random
    ));
    egamma_bus.obj <= egamma_at.exists(at) ? egamma_of[egamma_at[at]] : draw_objects(filler_random);
    tau_bus.valid <= tau_at.exists(at);
    tau_bus.serial <= tau_at.exists(
        at
    ) ? serial_t'(tau_at[at]) : serial_t'(next_random(
        filler_random
    ));
    tau_bus.obj <= tau_at.exists(at) ? tau_of[tau_at[at]] : draw_objects(filler_random);
    sums_bus.valid <= sums_at.exists(at);
    sums_bus.serial <= sums_at.exists(
        at
    ) ? serial_t'(sums_at[at]) : serial_t'(next_random(
        filler_random
    ));
    sums_bus.word <= sums_at.exists(
        at
    ) ? sums_of[sums_at[at]] : {next_random(
        filler_random
    ), next_random(
        filler_random
    ), next_random(
        filler_random
    ), next_random(
        filler_random
    )};
    status_bus.valid <= status_at.exists(at);
    if (status_at.exists(at)) begin
      status_bus.serial <= serial_t'(status_at[at]);
      status_bus.crossing <= crossing_of[status_at[at]];
      status_bus.lane <= lanes_of[status_at[at]];
      status_bus.aligned <= aligned_of[status_at[at]];
      status_bus.realign_needed <= realign_of[status_at[at]];
      status_bus.bank <= !bank_of[status_at[at]];
    end else begin
      status_bus.serial <= serial_t'(next_random(filler_random));
      status_bus.lane   <= {next_random(filler_random), next_random(filler_random)};
    end
    status_bus.bank_flip <= 1'b0;
    counts_bus.valid <= counts_at.exists(at);
    counts_bus.serial <= counts_at.exists(
        at
    ) ? serial_t'(counts_at[at]) : serial_t'(next_random(
        filler_random
    ));
    counts_bus.counts <= counts_at.exists(
        at
    ) ? counts_of[counts_at[at]] : draw_counts(
        filler_random
    );
  end

  // Turn every assertion off over the reads that miss, because the stores' checkers flag each miss
  // and Verilator ignores the scope argument of $assertoff
  always @(negedge clk) begin
    if (quiet_at.exists(edge_count + 1) && !assertions_off) begin
      $assertoff;
      assertions_off = 1'b1;
    end else if (!quiet_at.exists(edge_count + 1) && assertions_off) begin
      $asserton;
      assertions_off = 1'b0;
    end
  end

  // Count the reads that miss, which must all belong to withheld inputs
  always @(negedge clk) begin
    if (rst_n) begin
      for (int input_index = 0; input_index < Inputs; input_index++) begin
        if (dut.read_strobe[input_index] && !dut.read_hit[input_index]) begin
          if (int'(dut.word_tag.serial) < AllCrossings &&
              withheld_of[dut.word_tag.serial][input_index]) begin
            misses_seen[input_index]++;
          end else begin
            $display("tb_l1c_out_framer: input %0d of serial %0d missed without being withheld",
                     input_index, dut.word_tag.serial);
            errors++;
          end
        end
      end
    end
  end

  // Compare the lanes and the record with the plan
  always @(negedge clk) begin
    if (rst_n) begin
      if (frame_at.exists(edge_count)) begin
        int serial;
        int word;
        serial = frame_at[edge_count];
        word   = word_at[edge_count];
        for (int lane = 0; lane < OutputLanes; lane++) begin
          if (!tx_valid[lane] || tx_ctrl[lane] != (word == 0) ||
              tx_data[lane] != frame_of[serial][lane][word]) begin
            if (errors < 30) begin
              $display("tb_l1c_out_framer: serial %0d lane %0d word %0d is %b%b %h, expected %h",
                       serial, lane, word, tx_valid[lane], tx_ctrl[lane], tx_data[lane],
                       frame_of[serial][lane][word]);
            end
            errors++;
          end
        end
        if (word == BeatsPerCrossing - 1) begin
          frames_checked++;
          if (frames_checked % ReportEvery == 0) begin
            $display("tb_l1c_out_framer: %0d frames checked, %0d errors", frames_checked, errors);
          end
        end
      end else if (tx_valid != '0 || tx_ctrl != '0) begin
        $display("tb_l1c_out_framer: lane word at edge %0d outside every frame", edge_count);
        errors++;
      end

      if (record_at.exists(edge_count)) begin
        int serial;
        serial = record_at[edge_count];
        if (!record_bus.valid || record_bus.serial != serial_t'(serial) ||
            record_bus.crossing != crossing_of[serial]) begin
          $display("tb_l1c_out_framer: record of serial %0d missing or mislabelled", serial);
          errors++;
        end
        for (int word = 0; word < RecordWords; word++) begin
          word_t expected;
          if (word < 18) begin
            expected = frame_of[serial][word/6][word%6+1];
          end else if (word < 21) begin
            expected = frame_of[serial][0][word-11];
          end else if (word == 21) begin
            expected = {32'h0, 16'(serial), 4'h0, crossing_of[serial]};
          end else if (word == 22) begin
            expected = flagged_of[serial];
          end else begin
            expected = rejected_of[serial];
          end
          if (record_bus.word[word] != expected) begin
            if (errors < 30) begin
              $display("tb_l1c_out_framer: record of serial %0d word %0d is %h, expected %h",
                       serial, word, record_bus.word[word], expected);
            end
            errors++;
          end
        end
        records_checked++;
      end else if (record_bus.valid) begin
        $display("tb_l1c_out_framer: record at edge %0d outside the plan", edge_count);
        errors++;
      end
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    plan_random   = 64'(unsigned'(seed));
    filler_random = {next_random(plan_random), next_random(plan_random)};
    $display("tb_l1c_out_framer: seed %0d", seed);

    raw_bus.tag = '0;
    raw_bus.tower = '0;
    jets_bus.valid = 1'b0;
    egamma_bus.valid = 1'b0;
    tau_bus.valid = 1'b0;
    sums_bus.valid = 1'b0;
    status_bus.valid = 1'b0;
    counts_bus.valid = 1'b0;
    status_bus.crossing = '0;
    status_bus.aligned = 1'b0;
    status_bus.realign_needed = 1'b0;
    status_bus.bank = 1'b0;
    status_bus.bank_flip = 1'b0;
    check_crc_step();
    plan_run(edge_count + FirstBeatDelay);
    expect_frames();
    $display(
        "tb_l1c_out_framer: planned %0d crossings up to edge %0d, the last %0d with inputs withheld",
        AllCrossings, last_edge, MissCrossings);
    repeat (ResetEdges) @(posedge clk);
    rst_n <= 1'b1;
    wait (edge_count == last_edge);
    @(negedge clk);
    if (frames_checked != AllCrossings || records_checked != AllCrossings) begin
      $display("tb_l1c_out_framer: checked %0d frames and %0d records of %0d", frames_checked,
               records_checked, AllCrossings);
      errors++;
    end
    $display(
        "tb_l1c_out_framer: missed reads of jets %0d, e/gamma %0d, tau %0d, sums %0d, status %0d, counts %0d, %0d frames with assertions off",
        misses_seen[InputJets], misses_seen[InputEgamma], misses_seen[InputTau],
        misses_seen[InputSums], misses_seen[InputStatus], misses_seen[InputCounts],
        assertion_windows);
    for (int input_index = 0; input_index < Inputs; input_index++) begin
      if (misses_seen[input_index] == 0) begin
        $display("tb_l1c_out_framer: no read of input %0d missed", input_index);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("tb_l1c_out_framer: %0d frames and records match, CRC included", frames_checked);
      $display("PASS tb_l1c_out_framer");
      $finish;
    end else begin
      $display("FAIL tb_l1c_out_framer: %0d errors", errors);
      $fatal(1);
    end
  end

  // End a hung run
  always @(posedge clk) begin
    if (edge_count > last_edge + 100) begin
      $display("FAIL tb_l1c_out_framer: watchdog after %0d edges", edge_count);
      $fatal(1);
    end
  end

endmodule
