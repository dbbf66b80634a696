// Read timebase proof harness

module l1c_deskew_formal
  import l1c_pkg::*;
  import l1c_link_pkg::*;
  import l1c_formal_pkg::*;
#(
    // Shortest orbit length allowed, zero for any
    parameter int unsigned MinOrbit   = 0,
    // Add the alignment state invariants that an induction proof needs
    parameter bit          Invariants = 1'b0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic      [InputLanes-1:0] zero_header_i,
    input  logic      [InputLanes-1:0] locked_i,
    input  logic      [InputLanes-1:0] mask_i,
    input  logic      [InputLanes-1:0] stale_i,
    input  timeout_t                   timeout_i,
    input  logic                       realign_i,
    input  logic                       switch_request_i,
    input  crossing_t                  orbit_length_i,
    output tag_t                       tag_o
);

  logic lookup;
  crossing_t lookup_crossing;
  crossing_t start_crossing;
  logic lookup_start;
  logic lookup_aligned;
  logic read;
  beat_t read_beat;
  logic flip;
  logic close;
  tag_t closed_tag;
  logic closed_any;
  logic align_done;
  logic realign_needed;
  logic [InputLanes-1:0] lane_aligned;
  logic [InputLanes-1:0] out_of_alignment;

  l1c_deskew u_deskew (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .zero_header_i     (zero_header_i),
      .locked_i          (locked_i),
      .mask_i            (mask_i),
      .stale_i           (stale_i),
      .timeout_i         (timeout_i),
      .realign_i         (realign_i),
      .switch_request_i  (switch_request_i),
      .orbit_length_i    (orbit_length_i),
      .lookup_o          (lookup),
      .lookup_crossing_o (lookup_crossing),
      .start_crossing_o  (start_crossing),
      .lookup_start_o    (lookup_start),
      .lookup_aligned_o  (lookup_aligned),
      .read_o            (read),
      .read_beat_o       (read_beat),
      .tag_o             (tag_o),
      .flip_o            (flip),
      .close_o           (close),
      .closed_tag_o      (closed_tag),
      .closed_any_o      (closed_any),
      .align_done_o      (align_done),
      .realign_needed_o  (realign_needed),
      .lane_aligned_o    (lane_aligned),
      .out_of_alignment_o(out_of_alignment)
  );

  // Start in reset
  l1c_formal_reset u_start (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  // Orbit length as the register rules allow
  if (MinOrbit > 0) begin : g_orbit_rules
    orbit_in_rules :
    assume property (@(posedge clk_i) orbit_length_i >= crossing_t'(MinOrbit));
  end

  // Strengthen the induction with invariants of the alignment state and the read grid
  if (Invariants) begin : g_invariants
    timebase_state_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) u_deskew.state_q <= AlignDone);

    timebase_unaligned_until_done :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_deskew.state_q == AlignDone || !u_deskew.aligned_q);

    timebase_phase_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_deskew.phase_q < 4'(BeatsPerCrossing) && u_deskew.p_phase_q < 4'(BeatsPerCrossing) &&
        (!u_deskew.open_q || u_deskew.phase_q != '0));
  end

  // Keep the orbit as long as the rules allow and the crossing inside it
  if (Invariants && MinOrbit > 0) begin : g_orbit_invariants
    timebase_orbit_in_rules :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_deskew.orbit_q >= crossing_t'(MinOrbit) && u_deskew.crossing_q < u_deskew.orbit_q);
  end

endmodule
