// Deskew alignment checker

module l1c_deskew_align_checker
  import l1c_pkg::*;
  import l1c_link_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic      [InputLanes-1:0] arrival_vector_i,
    input logic      [InputLanes-1:0] locked_i,
    input logic      [InputLanes-1:0] mask_i,
    input logic                       realign_i,
    input logic                       open_window_i,
    input logic                       tag_valid_i,
    input beat_t                      tag_beat_i,
    input crossing_t                  tag_crossing_i,
    input logic                       tag_aligned_i,
    input logic      [InputLanes-1:0] lane_aligned_i,
    input logic      [InputLanes-1:0] out_of_alignment_i
);

  // The read stage shows the first header two edges after the latest arrival, or a whole number
  // of crossings later
  localparam int unsigned StartDelay = 2;
  localparam int unsigned MaxStartCrossing = 7;
  localparam int unsigned SinceWidth = $clog2(
      StartDelay + BeatsPerCrossing * (MaxStartCrossing + 1) + 1
  );
  localparam int unsigned AgeWidth = $clog2(WindowEdges + 1);
  localparam int unsigned QuietWidth = $clog2(QuietCycles + 1);

  typedef logic [SinceWidth-1:0] since_t;

  logic [QuietWidth-1:0] quiet_q;
  logic window_q;
  logic [AgeWidth-1:0] age_q;
  logic [InputLanes-1:0] set_q;
  logic [InputLanes-1:0] window_set;
  logic window_end;
  logic published_q;
  logic [InputLanes-1:0] expected_aligned_q;
  logic [InputLanes-1:0] expected_late_q;
  logic start_pending_q;
  since_t since_q;
  logic arrival;
  logic header;
  logic results_ok;
  logic start_ok;

  assign arrival = |arrival_vector_i;
  assign window_set = set_q | arrival_vector_i;
  assign window_end = window_q && age_q == AgeWidth'(WindowEdges);
  assign header = tag_valid_i && tag_beat_i == '0;

  // Count edges since the latest arrival, whatever the alignment state
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      quiet_q <= '0;
    end else if (arrival) begin
      quiet_q <= '0;
    end else if (quiet_q != QuietWidth'(QuietCycles)) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // Collect the arrivals of the window, its opening edge and sixteen more
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      window_q <= 1'b0;
      age_q    <= '0;
      set_q    <= '0;
    end else if (realign_i || window_end) begin
      window_q <= 1'b0;
    end else if (open_window_i) begin
      window_q <= 1'b1;
      age_q    <= AgeWidth'(1);
      set_q    <= arrival_vector_i;
    end else if (window_q) begin
      age_q <= age_q + 1'b1;
      set_q <= window_set;
    end
  end

  // Expect the window's lanes aligned and the other locked lanes late
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      published_q        <= 1'b0;
      expected_aligned_q <= '0;
      expected_late_q    <= '0;
    end else begin
      published_q <= window_end && !realign_i;
      if (window_end) begin
        expected_aligned_q <= window_set;
        expected_late_q    <= locked_i & ~mask_i & ~window_set;
      end
    end
  end

  // Count edges since the latest arrival of the window
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_q <= '1;
    end else if ((open_window_i || window_q) && arrival) begin
      since_q <= since_t'(1);
    end else if (since_q != '1) begin
      since_q <= since_q + 1'b1;
    end
  end

  // Wait for the first aligned header after the window
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      start_pending_q <= 1'b0;
    end else if (realign_i) begin
      start_pending_q <= 1'b0;
    end else if (window_end) begin
      start_pending_q <= 1'b1;
    end else if (header && tag_aligned_i) begin
      start_pending_q <= 1'b0;
    end
  end

  assign results_ok = lane_aligned_i == expected_aligned_q && out_of_alignment_i == expected_late_q;
  assign start_ok = tag_crossing_i <= crossing_t'(MaxStartCrossing) &&
      since_q == since_t'(StartDelay + BeatsPerCrossing * tag_crossing_i);

`ifdef FORMAL

  // Proof forms, one expression each
  window_after_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !open_window_i || quiet_q == QuietWidth'(QuietCycles));

  window_lanes_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !published_q || results_ok);

  start_at_latest_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(start_pending_q && header && tag_aligned_i) || start_ok);

`else

  // Simulation forms
  window_after_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_window_i |-> quiet_q == QuietWidth'(QuietCycles))
  else $error("alignment window opened %0d edges after an arrival", quiet_q);

  window_lanes_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) published_q |-> results_ok)
  else
    $error(
        "aligned lanes %h and late lanes %h, expected %h and %h",
        lane_aligned_i,
        out_of_alignment_i,
        expected_aligned_q,
        expected_late_q
    );

  start_at_latest_lane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_pending_q && header && tag_aligned_i |-> start_ok)
  else
    $error(
        "first aligned crossing %0d read %0d edges after the latest arrival",
        tag_crossing_i,
        since_q
    );

`endif

endmodule

bind l1c_deskew l1c_deskew_align_checker u_deskew_align_checker (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .arrival_vector_i  (arrival_vector),
    .locked_i          (locked_i),
    .mask_i            (mask_i),
    .realign_i         (realign_i),
    .open_window_i     (open_window),
    .tag_valid_i       (tag_o.valid),
    .tag_beat_i        (tag_o.beat),
    .tag_crossing_i    (tag_o.crossing),
    .tag_aligned_i     (tag_o.aligned),
    .lane_aligned_i    (lane_aligned_o),
    .out_of_alignment_i(out_of_alignment_o)
);
