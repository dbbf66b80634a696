// Output frame order proof harness

module l1c_out_order_formal
  import l1c_pkg::*;
  import l1c_link_pkg::*;
  import l1c_ctrl_pkg::OrbitLengthMin;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic      [InputLanes-1:0] zero_header_i,
    input logic      [InputLanes-1:0] locked_i,
    input logic      [InputLanes-1:0] mask_i,
    input logic      [InputLanes-1:0] stale_i,
    input timeout_t                   timeout_i,
    input logic                       realign_i,
    input logic                       switch_request_i,
    input crossing_t                  orbit_length_i
);

  // Frame words are left unused, so the proof keeps only the logic the checker reads
  logic [OutputLanes-1:0] tx_valid;
  logic [OutputLanes-1:0] tx_ctrl;
  logic [OutputLanes-1:0][LaneWordWidth-1:0] tx_data;

  tag_t read_tag;

  // Read timebase, started in reset, with the orbit rules and its invariants
  l1c_deskew_formal #(
      .MinOrbit  (OrbitLengthMin),
      .Invariants(1'b1)
  ) u_timebase (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .zero_header_i   (zero_header_i),
      .locked_i        (locked_i),
      .mask_i          (mask_i),
      .stale_i         (stale_i),
      .timeout_i       (timeout_i),
      .realign_i       (realign_i),
      .switch_request_i(switch_request_i),
      .orbit_length_i  (orbit_length_i),
      .tag_o           (read_tag)
  );

  // Register the tag as the receiver does
  l1c_raw_if raw ();

  always_ff @(posedge clk_i) begin
    if (!rst_ni) raw.tag <= '0;
    else raw.tag <= read_tag;
  end

  assign raw.tower = '0;
  assign raw.out_of_time = '0;

  // Objects, sums and status stay idle, the frame order does not depend on them
  l1c_obj_if jets ();
  l1c_obj_if egamma ();
  l1c_obj_if tau ();
  l1c_sums_if sums ();
  l1c_link_status_if status ();
  l1c_record_if record ();
  l1c_timing_count_if counts ();

  assign jets.valid = 1'b0;
  assign jets.serial = '0;
  assign jets.obj = '0;
  assign egamma.valid = 1'b0;
  assign egamma.serial = '0;
  assign egamma.obj = '0;
  assign tau.valid = 1'b0;
  assign tau.serial = '0;
  assign tau.obj = '0;
  assign sums.valid = 1'b0;
  assign sums.serial = '0;
  assign sums.word = '0;
  assign status.valid = 1'b0;
  assign status.serial = '0;
  assign status.crossing = '0;
  assign status.lane = '0;
  assign status.aligned = 1'b0;
  assign status.realign_needed = 1'b0;
  assign status.bank = 1'b0;
  assign status.bank_flip = 1'b0;
  assign status.align_done = 1'b0;
  assign counts.valid = 1'b0;
  assign counts.serial = '0;
  assign counts.counts = '0;

  l1c_out_framer u_out_framer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .timing      (raw.timing),
      .jets        (jets.sink),
      .egamma      (egamma.sink),
      .tau         (tau.sink),
      .sums        (sums.sink),
      .status      (status.framer),
      .timing_count(counts.framer),
      .tx_valid_o  (tx_valid),
      .tx_ctrl_o   (tx_ctrl),
      .tx_data_o   (tx_data),
      .record      (record.source)
  );

  // Note an alignment whose first frame has not reached the lanes yet
  logic restart_on_way_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      restart_on_way_q <= 1'b0;
    end else if (u_timebase.u_deskew.new_start) begin
      restart_on_way_q <= 1'b1;
    end else if (u_out_framer.u_out_order_checker.header &&
                 u_out_framer.u_out_order_checker.restart) begin
      restart_on_way_q <= 1'b0;
    end
  end

  // Find an aligned header between the timebase and the lanes
  logic aligned_header_on_way;

  always_comb begin
    aligned_header_on_way = (read_tag.valid && read_tag.beat == '0 && read_tag.aligned) ||
        (raw.tag.valid && raw.tag.beat == '0 && raw.tag.aligned) ||
        (u_out_framer.u_out_order_checker.header && u_out_framer.u_out_order_checker.tx_aligned_q);
    for (int stage = 0; stage < FramerSlot - 1; stage++) begin
      if (u_out_framer.tag_q[stage].valid && u_out_framer.tag_q[stage].beat == '0 &&
          u_out_framer.tag_q[stage].aligned) begin
        aligned_header_on_way = 1'b1;
      end
    end
  end

  restart_has_header :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !restart_on_way_q ||
      (aligned_header_on_way && !u_out_framer.u_out_order_checker.header_aligned_q));

  // The wrap the checker learned is the orbit of the timebase, unless an alignment is on its way
  wrap_matches_orbit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_out_framer.u_out_order_checker.wrap_seen_q || restart_on_way_q ||
      u_out_framer.u_out_order_checker.wrap_from_q + 1'b1 == u_timebase.u_deskew.orbit_q);

endmodule
