// Output frame order checker

module l1c_out_order_checker
  import l1c_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input logic      header_in_i,
    input crossing_t crossing_in_i,
    input logic      word_aligned_i,
    input logic      tx_valid_i,
    input logic      tx_ctrl_i,
    input crossing_t tx_crossing_i
);

  localparam int unsigned GapWidth = $clog2(2 * BeatsPerCrossing + 1);
  localparam logic [GapWidth-1:0] FrameGap = GapWidth'(BeatsPerCrossing);
  localparam logic [GapWidth-1:0] RestartGapLimit = GapWidth'(2 * BeatsPerCrossing - 1);

  logic header;
  logic [FramerSlot-1:0] slot_header_q;
  crossing_t slot_crossing_q[FramerSlot];
  logic slot_ok;
  logic tx_aligned_q;
  logic header_seen_q;
  logic header_aligned_q;
  crossing_t header_crossing_q;
  logic [GapWidth-1:0] gap_q;
  logic wrap_seen_q;
  crossing_t wrap_from_q;
  logic restart;
  logic wrap;
  logic step_ok;
  logic wrap_ok;
  logic gap_ok;

  assign header = tx_valid_i && tx_ctrl_i;

  // Delay the incoming headers to the fixed slot
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_header_q <= '0;
    end else begin
      slot_header_q <= {slot_header_q[FramerSlot-2:0], header_in_i};
    end
  end

  always_ff @(posedge clk_i) begin
    slot_crossing_q[0] <= crossing_in_i;
    for (int stage = 1; stage < FramerSlot; stage++) begin
      slot_crossing_q[stage] <= slot_crossing_q[stage-1];
    end
  end

  assign slot_ok = header == slot_header_q[FramerSlot-1] &&
      (!header || tx_crossing_i == slot_crossing_q[FramerSlot-1]);

  // An alignment restarts the crossing count. It shows as an idle gap, or as the first aligned
  // frame when the new count starts exactly ten cycles after the last frame.
  assign restart = gap_q != FrameGap || (tx_aligned_q && !header_aligned_q);
  assign wrap = tx_crossing_i == '0 && header_crossing_q != '0;

  // Compare with the previous header
  assign step_ok = tx_crossing_i == header_crossing_q + 1'b1 || wrap;
  assign wrap_ok = tx_crossing_i == ((header_crossing_q == wrap_from_q) ? '0 :
                                     header_crossing_q + 1'b1);
  assign gap_ok = gap_q >= FrameGap && gap_q <= RestartGapLimit;

  // Follow headers, spacing and the first wrap of the orbit
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tx_aligned_q      <= 1'b0;
      header_seen_q     <= 1'b0;
      header_aligned_q  <= 1'b0;
      header_crossing_q <= '0;
      gap_q             <= '0;
      wrap_seen_q       <= 1'b0;
      wrap_from_q       <= '0;
    end else begin
      tx_aligned_q <= word_aligned_i;
      if (header) begin
        header_seen_q     <= 1'b1;
        header_aligned_q  <= tx_aligned_q;
        header_crossing_q <= tx_crossing_i;
        gap_q             <= GapWidth'(1);
        if (restart) begin
          wrap_seen_q <= 1'b0;
        end else if (header_seen_q && wrap && !wrap_seen_q) begin
          wrap_seen_q <= 1'b1;
          wrap_from_q <= header_crossing_q;
        end
      end else if (gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

`ifdef FORMAL

  // Proof forms, one expression each
  frame_at_fixed_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_ok);

  frame_gap_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(header && header_seen_q) || gap_ok);

  crossing_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(header && header_seen_q && !restart) || step_ok);

  orbit_wraps_alike :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(header && header_seen_q && !restart && wrap_seen_q) || wrap_ok);

`else

  // Simulation forms
  frame_at_fixed_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_ok)
  else
    $error(
        "output header %0b, expected %0b with crossing %0d",
        header,
        slot_header_q[FramerSlot-1],
        slot_crossing_q[FramerSlot-1]
    );

  frame_gap_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) header && header_seen_q |-> gap_ok)
  else $error("output header %0d cycles after the previous one", gap_q);

  crossing_follows :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header && header_seen_q && !restart |-> step_ok)
  else $error("output crossing %0d follows %0d", tx_crossing_i, header_crossing_q);

  orbit_wraps_alike :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      header && header_seen_q && !restart && wrap_seen_q |-> wrap_ok)
  else
    $error(
        "output crossing %0d follows %0d, the orbit wrapped after %0d",
        tx_crossing_i,
        header_crossing_q,
        wrap_from_q
    );

`endif

endmodule

bind l1c_out_framer l1c_out_order_checker u_out_order_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .header_in_i   (timing.tag.valid && timing.tag.beat == '0),
    .crossing_in_i (timing.tag.crossing),
    .word_aligned_i(word_tag.aligned),
    .tx_valid_i    (tx_valid_o[0]),
    .tx_ctrl_i     (tx_ctrl_o[0]),
    .tx_crossing_i (tx_data_o[0][HdrCrossingLsb+:CrossingWidth])
);
