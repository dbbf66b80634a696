// Lane alignment proof harness

module l1c_deskew_align_formal
  import l1c_pkg::*;
  import l1c_link_pkg::*;
  import l1c_formal_pkg::*;
  import l1c_ctrl_pkg::OrbitLengthMin;
#(
    parameter int unsigned MaxOffset = 31
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic      [InputLanes-1:0] stale_i,
    input  timeout_t                   timeout_i,
    input  logic                       realign_i,
    input  logic                       switch_request_i,
    input  crossing_t                  orbit_length_i,
    input  logic                       orbit_start_i,
    output tag_t                       tag_o
);

  localparam int unsigned OffsetWidth = $clog2(MaxOffset + 1);
  localparam int unsigned MinSpacing = OrbitLengthMin * BeatsPerCrossing;
  localparam int unsigned SinceWidth = $clog2(MinSpacing + 1);

  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [SinceWidth-1:0] since_t;

  // Lanes and skew, held from the start
  (* anyconst *) logic [InputLanes-1:0] locked;
  (* anyconst *) logic [InputLanes-1:0] mask;
  (* anyconst *) offset_t [InputLanes-1:0] offset;

  // Start an orbit's crossing-zero headers at most once per shortest orbit. Orbits are free
  // beyond that, which covers every orbit length the register allows.
  logic orbit_seen_q;
  since_t since_q;

  orbits_apart :
  assume property (@(posedge clk_i) !orbit_start_i || !orbit_seen_q ||
      since_q == since_t'(MinSpacing));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      orbit_seen_q <= 1'b0;
      since_q      <= '0;
    end else if (orbit_start_i) begin
      orbit_seen_q <= 1'b1;
      since_q      <= '0;
    end else if (since_q != since_t'(MinSpacing)) begin
      since_q <= since_q + 1'b1;
    end
  end

  // Send each locked lane's crossing-zero header after its own offset
  logic [InputLanes-1:0] zero_header;

  always_comb begin
    for (int lane = 0; lane < InputLanes; lane++) begin
      zero_header[lane] = locked[lane] && orbit_seen_q && since_q == since_t'(offset[lane]);
    end
  end

  // Measure the skew of the locked lanes that are not masked
  logic [InputLanes-1:0] lanes_in_use;
  offset_t earliest;
  offset_t latest;
  logic within_limit;

  assign lanes_in_use = locked & ~mask;

  always_comb begin
    earliest = '1;
    latest   = '0;
    for (int lane = 0; lane < InputLanes; lane++) begin
      if (lanes_in_use[lane] && offset[lane] < earliest) earliest = offset[lane];
      if (lanes_in_use[lane] && offset[lane] > latest) latest = offset[lane];
    end
  end

  assign within_limit = {1'b0, latest} <= {1'b0, earliest} + (OffsetWidth + 1)'(WindowEdges);

  // Read timebase, started in reset, with the orbit rules and its invariants
  l1c_deskew_formal #(
      .MinOrbit  (OrbitLengthMin),
      .Invariants(1'b1)
  ) u_timebase (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .zero_header_i   (zero_header),
      .locked_i        (locked),
      .mask_i          (mask),
      .stale_i         (stale_i),
      .timeout_i       (timeout_i),
      .realign_i       (realign_i),
      .switch_request_i(switch_request_i),
      .orbit_length_i  (orbit_length_i),
      .tag_o           (tag_o)
  );

  // Note each published alignment result
  logic published_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) published_q <= 1'b0;
    else published_q <= u_timebase.u_deskew.window_last && !realign_i;
  end

  // Lanes within the skew limit are all aligned
  skew_within_limit_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(published_q && within_limit) ||
      (u_timebase.lane_aligned == lanes_in_use && u_timebase.out_of_alignment == '0));

  // A larger skew leaves some lane out of alignment, and every lane in use is one or the other
  skew_over_limit_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(published_q && !within_limit) ||
      (u_timebase.out_of_alignment != '0 &&
       (u_timebase.lane_aligned | u_timebase.out_of_alignment) == lanes_in_use &&
       (u_timebase.lane_aligned & u_timebase.out_of_alignment) == '0));

  // Timing lanes masked as at reset take no part in the result, so the tower lanes align and
  // count as they would without them
  timing_lanes_masked_left_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(published_q && (mask & LaneMaskReset) == LaneMaskReset) ||
      ((u_timebase.lane_aligned | u_timebase.out_of_alignment) & LaneMaskReset) == '0);

  // Strengthen the induction with invariants of the alignment and of the checker
  search_quiet_is_real :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_timebase.u_deskew.state_q != AlignSearch ||
      u_timebase.u_deskew.quiet_q <= u_timebase.u_deskew.u_deskew_align_checker.quiet_q);

  checker_follows_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (u_timebase.u_deskew.state_q == AlignWindow) ==
      u_timebase.u_deskew.u_deskew_align_checker.window_q &&
      (!u_timebase.u_deskew.u_deskew_align_checker.window_q ||
       (u_timebase.u_deskew.u_deskew_align_checker.age_q ==
        u_timebase.u_deskew.window_age_q &&
        u_timebase.u_deskew.u_deskew_align_checker.set_q == u_timebase.u_deskew.window_set_q)));

  checker_counts_from_latest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(u_timebase.u_deskew.state_q == AlignWindow ||
        u_timebase.u_deskew.state_q == AlignSwitch) ||
      u_timebase.u_deskew.p_decade_q == '1 ||
      u_timebase.u_deskew.u_deskew_align_checker.since_q ==
      7'(u_timebase.u_deskew.p_phase_q) +
      7'(u_timebase.u_deskew.p_decade_q) * 7'(BeatsPerCrossing));

  window_age_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_timebase.u_deskew.state_q != AlignWindow ||
      (u_timebase.u_deskew.window_age_q >= 5'd1 &&
       u_timebase.u_deskew.window_age_q <= 5'(WindowEdges) &&
       u_timebase.u_deskew.u_deskew_align_checker.since_q <=
       7'(u_timebase.u_deskew.window_age_q)));

  start_pending_until_first_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_timebase.u_deskew.u_deskew_align_checker.start_pending_q ||
      (u_timebase.u_deskew.state_q == AlignSwitch && !u_timebase.u_deskew.aligned_q) ||
      (u_timebase.u_deskew.state_q == AlignDone &&
       tag_o.valid && tag_o.beat == '0 && tag_o.aligned));

endmodule
