// Link receiver checks

module l1c_link_rx_checker
  import l1c_pkg::*;
  import l1c_link_pkg::*;
(
    input logic                                                              clk_i,
    input logic                                                              rst_ni,
    input tag_t                                                              raw_tag,
    input logic                                                              read_valid,
    input beat_t                                                             read_beat,
    input logic    [InputLanes-1:0][LaneWordWidth-1:0]                       lane_word,
    input logic                                                              status_valid,
    input serial_t                                                           status_serial,
    input logic                                                              status_bank_flip,
    input stamp_t                                                            stamp,
    input logic    [InputLanes-1:0]                                          read_en,
    input stamp_t  [InputLanes-1:0]                                          read_stamp,
    input logic    [InputLanes-1:0]                                          zero_header,
    input logic    [InputLanes-1:0]                                          locked,
    input logic    [InputLanes-1:0]                                          mask,
    input logic                                                              align_done,
    input logic                                                              realign_needed,
    input logic    [InputLanes-1:0]                                          out_of_alignment,
    input logic    [InputLanes-1:0][ LaneCounters-1:0][LaneCounterWidth-1:0] lane_count
);

  localparam beat_t LastBeat = beat_t'(BeatsPerCrossing - 1);

  // Track the previous beat and serial
  logic    started_q;
  logic    any_crossing_q;
  tag_t    last_tag_q;
  serial_t last_serial_q;
  logic    last_bank_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      started_q      <= 1'b0;
      any_crossing_q <= 1'b0;
      last_tag_q     <= '0;
      last_serial_q  <= '0;
      last_bank_q    <= 1'b0;
    end else begin
      started_q  <= 1'b1;
      last_tag_q <= raw_tag;
      if (raw_tag.valid && raw_tag.beat == '0) begin
        any_crossing_q <= 1'b1;
        last_serial_q  <= raw_tag.serial;
        last_bank_q    <= raw_tag.bank;
      end
    end
  end

  // Beats of a crossing follow each other
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q && last_tag_q.valid && last_tag_q.beat != LastBeat |->
      raw_tag.valid && raw_tag.beat == last_tag_q.beat + 1'b1 &&
      raw_tag.serial == last_tag_q.serial && raw_tag.crossing == last_tag_q.crossing &&
      raw_tag.bank == last_tag_q.bank && raw_tag.first == last_tag_q.first &&
      raw_tag.aligned == last_tag_q.aligned)
  else
    $error(
        "link_rx: beat %0d of serial %0d not followed by the next beat",
        last_tag_q.beat,
        last_tag_q.serial
    );

  // A crossing starts after the previous one ends
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      started_q && raw_tag.valid && (!last_tag_q.valid || last_tag_q.beat == LastBeat) |->
      raw_tag.beat == '0)
  else $error("link_rx: crossing starts at beat %0d", raw_tag.beat);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      raw_tag.valid |-> raw_tag.beat <= LastBeat)
  else $error("link_rx: beat %0d out of range", raw_tag.beat);

  // Serial steps by one per crossing
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      raw_tag.valid && raw_tag.beat == '0 && any_crossing_q |->
      raw_tag.serial == last_serial_q + 1'b1)
  else $error("link_rx: serial %0d after %0d", raw_tag.serial, last_serial_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      raw_tag.valid && raw_tag.beat == '0 && !any_crossing_q |-> raw_tag.serial == '0)
  else $error("link_rx: first serial %0d", raw_tag.serial);

  // Link status comes exactly with a header beat that has a crossing before it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_valid == (raw_tag.valid && raw_tag.beat == '0 && any_crossing_q))
  else
    $error(
        "link_rx: status valid %0b with beat %0d valid %0b",
        status_valid,
        raw_tag.beat,
        raw_tag.valid
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_valid |-> status_serial == last_serial_q)
  else $error("link_rx: status serial %0d, expected %0d", status_serial, last_serial_q);

  // The bank flips only at a header beat of crossing 0, and every flip is announced
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      raw_tag.valid && raw_tag.beat == '0 && any_crossing_q |->
      status_bank_flip == (raw_tag.bank != last_bank_q))
  else
    $error(
        "link_rx: bank %0b after %0b with bank_flip %0b",
        raw_tag.bank,
        last_bank_q,
        status_bank_flip
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_bank_flip |-> raw_tag.valid && raw_tag.beat == '0 && raw_tag.crossing == '0)
  else $error("link_rx: bank_flip away from the header beat of crossing 0");

  // The read point lies inside the buffer: written, and not yet overwritten
  for (genvar lane = 0; lane < InputLanes; lane++) begin : g_lane
    stamp_t read_age;

    assign read_age = stamp - read_stamp[lane];

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_en[lane] |-> read_age >= StampWidth'(1) && read_age < StampWidth'(BufferDepth))
    else $error("link_rx: lane %0d reads a word of age %0d", lane, read_age);
  end

  // A lane word reaches the tower grid and the timing bits only when its lane was read, so a
  // missing, late, masked or unaligned lane gives zero
  logic [InputLanes-1:0] read_en_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_en_q <= '0;
    end else begin
      read_en_q <= read_en;
    end
  end

  for (genvar lane = 0; lane < InputLanes; lane++) begin : g_word
    localparam int unsigned GroupRow = (lane < TowerLanes) ? lane / LanesPerRow : lane - TowerLanes;

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_word[lane] != '0 |-> read_en_q[lane])
    else $error("link_rx: lane %0d word %h not read", lane, lane_word[lane]);

    // Row 26 reads as zero
    if (GroupRow == RowsPerGroup - 1) begin : g_last_row
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          read_valid && read_beat == beat_t'(RowGroups) |-> lane_word[lane] == '0)
      else $error("link_rx: lane %0d word 9 %h not dropped", lane, lane_word[lane]);
    end
  end

  timing_bits_received :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid && lane_word[InputLanes-1:TowerLanes] != '0);

  // Measure the spread of the crossing-zero headers of one orbit
  localparam int unsigned AgeWidth = $clog2(WindowEdges + 2);

  logic                  group_open_q;
  logic [  AgeWidth-1:0] group_age_q;
  logic [  AgeWidth-1:0] group_spread_q;
  logic [InputLanes-1:0] group_lanes_q;
  logic                  group_done;

  assign group_done = group_open_q && group_age_q == AgeWidth'(WindowEdges + 1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      group_open_q   <= 1'b0;
      group_age_q    <= '0;
      group_spread_q <= '0;
      group_lanes_q  <= '0;
    end else if (!group_open_q) begin
      if (|zero_header) begin
        group_open_q   <= 1'b1;
        group_age_q    <= AgeWidth'(1);
        group_spread_q <= '0;
        group_lanes_q  <= zero_header;
      end
    end else if (group_done) begin
      group_open_q <= 1'b0;
    end else begin
      group_age_q <= group_age_q + 1'b1;
      if (|zero_header) begin
        group_spread_q <= group_age_q;
        group_lanes_q  <= group_lanes_q | zero_header;
      end
    end
  end

  // Skew extremes, every locked unmasked lane present
  skew_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      group_done && group_spread_q == '0 && group_lanes_q == (locked & ~mask) &&
      $countones(
      group_lanes_q
  ) == InputLanes);

  skew_sixteen :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      group_done && group_spread_q == AgeWidth'(WindowEdges));

  // Alignment outcomes
  alignment_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) align_done);

  lane_out_of_alignment :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |out_of_alignment);

  realign_needed_raised :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(realign_needed));

  lane_masked_while_locked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(mask & ~$past(mask) & locked));

  // Lane counters at saturation, then cleared by a write
  for (genvar lane = 0; lane < InputLanes; lane++) begin : g_counter_lane
    for (genvar counter = 0; counter < LaneCounters; counter++) begin : g_counter
      lane_counter_saturated :
      cover property (@(posedge clk_i) disable iff (!rst_ni)
          lane_count[lane][counter] == '1 && $past(
          lane_count[lane][counter]
      ) != '1);

      lane_counter_cleared_at_saturation :
      cover property (@(posedge clk_i) disable iff (!rst_ni) $past(
          lane_count[lane][counter]
      ) == '1 && lane_count[lane][counter] == '0);
    end
  end

endmodule

bind l1c_link_rx l1c_link_rx_checker u_link_rx_checker (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .raw_tag         (raw.tag),
    .read_valid      (read_tag.valid),
    .read_beat       (read_tag.beat),
    .lane_word       (lane_word),
    .status_valid    (status.valid),
    .status_serial   (status.serial),
    .status_bank_flip(status.bank_flip),
    .stamp           (stamp_q),
    .read_en         (read_en),
    .read_stamp      (read_stamp),
    .zero_header     (zero_header),
    .locked          (locked),
    .mask            (mask),
    .align_done      (align_done),
    .realign_needed  (realign_needed),
    .out_of_alignment(out_of_alignment),
    .lane_count      (u_regs.lane_count_q)
);
