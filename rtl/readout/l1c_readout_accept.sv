// Accept window to serial conversion

module l1c_readout_accept
  import l1c_pkg::*;
  import l1c_readout_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Accepts from control
    input logic                                l1a_i,
    input crossing_t                           l1a_crossing_i,
    input event_number_t                       event_number_i,
    input logic          [OrbitCountWidth-1:0] orbit_count_i,

    // Settings
    input logic          [LatencyWidth-1:0] latency_i,
    input window_field_t                    length_i,
    input window_field_t                    pre_i,
    input crossing_t                        orbit_length_i,
    input quadrant_t                        quadrant_i,
    input logic                             eta_side_i,

    // Latest ring record
    input logic      written_i,
    input serial_t   latest_serial_i,
    input crossing_t latest_crossing_i,

    // Descriptor queue
    input  logic        queue_full_i,
    output logic        reserve_o,
    output logic        push_o,
    output descriptor_t push_descriptor_o,

    // Window already past the ring lifetime at the accept
    output logic behind_o,

    // Counted events
    output logic drop_o
);

  localparam int unsigned OffsetWidth = CrossingWidth + 1;
  localparam int unsigned Stages = 9;
  localparam int unsigned ReduceStages = ReduceSteps / 2 + 1;

  typedef logic [OffsetWidth-1:0] offset_t;

  typedef struct packed {
    logic        valid;
    event_info_t info;
    serial_t     latest_serial;
    crossing_t   latest_crossing;
    crossing_t   local_crossing;
    offset_t     offset;
    crossing_t   end_crossing;
    crossing_t   distance;
    serial_t     last_serial;
    serial_t     first_serial;
  } stage_t;

  stage_t stage_q[Stages];
  stage_t stage_d[Stages];

  // Subtract the shifted orbit length when it fits
  function automatic offset_t reduce_step(offset_t value, crossing_t orbit, int unsigned shift);
    logic [OffsetWidth+ReduceSteps-1:0] divisor;
    logic [OffsetWidth+ReduceSteps-1:0] wide;
    divisor = (OffsetWidth + ReduceSteps)'(orbit) << shift;
    wide = (OffsetWidth + ReduceSteps)'(value);
    return (wide >= divisor) ? offset_t'(wide - divisor) : value;
  endfunction

  // Subtract the shifted orbit length from a crossing number when it fits
  function automatic crossing_t reduce_crossing(crossing_t value, crossing_t orbit,
                                                int unsigned shift);
    return ((value >> shift) >= orbit) ? value - (orbit << shift) : value;
  endfunction

  // Take two steps of the crossing reduction, from the given shift down
  function automatic crossing_t reduce_crossing_pair(crossing_t value, crossing_t orbit,
                                                     int unsigned shift);
    return reduce_crossing(reduce_crossing(value, orbit, shift), orbit, shift - 1);
  endfunction

  // Add the orbit length back to a negative difference
  function automatic crossing_t wrap_difference(offset_t difference, crossing_t orbit);
    return difference[OffsetWidth-1] ? crossing_t'(difference + offset_t'(orbit))
                                     : crossing_t'(difference);
  endfunction

  assign drop_o = l1a_i && queue_full_i;
  assign reserve_o = l1a_i && !queue_full_i;

  // Capture the accept with the distance back to the last crossing
  always_comb begin
    stage_d[0] = '0;
    stage_d[0].valid = reserve_o;
    stage_d[0].info.event_number = event_number_i;
    stage_d[0].info.accept_crossing = l1a_crossing_i;
    stage_d[0].info.orbit_count = orbit_count_i;
    stage_d[0].info.length = length_i;
    stage_d[0].info.orbit = orbit_length_i;
    stage_d[0].info.quadrant = quadrant_i;
    stage_d[0].info.eta_side = eta_side_i;
    stage_d[0].info.no_record = !written_i;
    stage_d[0].latest_serial = latest_serial_i;
    stage_d[0].latest_crossing = latest_crossing_i;
    stage_d[0].local_crossing = l1a_crossing_i;
    stage_d[0].offset = offset_t'(latency_i) + offset_t'(pre_i) + 1'b1 - offset_t'(length_i);
  end

  // Reduce the offset and both crossing numbers modulo the orbit length. The offset takes a stage
  // to add back the orbit when negative, then two steps a stage, because the latency can span
  // several short orbits. A crossing number can reach the orbit length after an alignment to a
  // shorter orbit, from a record or a local count of the old one, so it takes two steps in every
  // stage. Its eight steps cover any 12-bit number, whose quotient by an orbit of at least 16 is
  // below 256.
  for (genvar s = 1; s <= ReduceStages; s++) begin : g_reduce
    always_comb begin
      stage_d[s] = stage_q[s-1];
      if (s == 1) begin
        if (stage_q[s-1].offset[OffsetWidth-1]) begin
          stage_d[s].offset = stage_q[s-1].offset + offset_t'(stage_q[s-1].info.orbit);
        end
      end else begin
        stage_d[s].offset = reduce_step(
          reduce_step(
            stage_q[s-1].offset, stage_q[s-1].info.orbit, 2 * (ReduceStages - s) + 1
          ),
          stage_q[s-1].info.orbit,
          2 * (ReduceStages - s)
        );
      end
      stage_d[s].latest_crossing = reduce_crossing_pair(
          stage_q[s-1].latest_crossing, stage_q[s-1].info.orbit, 2 * (ReduceStages - s) + 1);
      stage_d[s].local_crossing = reduce_crossing_pair(
          stage_q[s-1].local_crossing, stage_q[s-1].info.orbit, 2 * (ReduceStages - s) + 1);
    end
  end

  // Find the last crossing of the window
  always_comb begin
    stage_d[5] = stage_q[4];
    stage_d[5].end_crossing = wrap_difference(
        offset_t'(stage_q[4].local_crossing) - stage_q[4].offset, stage_q[4].info.orbit);
  end

  // Measure the distance from the latest record and find the first crossing
  always_comb begin
    stage_d[6] = stage_q[5];
    stage_d[6].distance = wrap_difference(
      offset_t'(stage_q[5].latest_crossing) - offset_t'(stage_q[5].end_crossing),
      stage_q[5].info.orbit
    );
    stage_d[6].info.first_crossing = wrap_difference(
      offset_t'(stage_q[5].end_crossing) - offset_t'(stage_q[5].info.length) + 1'b1,
      stage_q[5].info.orbit
    );
  end

  // Turn the distance into the last serial, ahead or behind
  always_comb begin
    logic ahead;
    ahead = offset_t'(stage_q[6].distance) + offset_t'(AheadLimit)
        >= offset_t'(stage_q[6].info.orbit);
    stage_d[7] = stage_q[6];
    if (ahead) begin
      stage_d[7].last_serial = stage_q[6].latest_serial +
          (serial_t'(stage_q[6].info.orbit) - serial_t'(stage_q[6].distance));
    end else begin
      stage_d[7].last_serial = stage_q[6].latest_serial - serial_t'(stage_q[6].distance);
    end
  end

  // Step back to the first serial
  always_comb begin
    stage_d[8] = stage_q[7];
    stage_d[8].first_serial = stage_q[7].last_serial - serial_t'(stage_q[7].info.length) + 1'b1;
  end

  // Pipeline registers
  for (genvar s = 0; s < Stages; s++) begin : g_stage
    always_ff @(posedge clk_i) begin
      if (!rst_ni) stage_q[s].valid <= 1'b0;
      else stage_q[s].valid <= stage_d[s].valid;
    end

    // Data fields need no reset or enable, because only a valid stage is used
    always_ff @(posedge clk_i) begin
      stage_q[s].info            <= stage_d[s].info;
      stage_q[s].latest_serial   <= stage_d[s].latest_serial;
      stage_q[s].latest_crossing <= stage_d[s].latest_crossing;
      stage_q[s].local_crossing  <= stage_d[s].local_crossing;
      stage_q[s].offset          <= stage_d[s].offset;
      stage_q[s].end_crossing    <= stage_d[s].end_crossing;
      stage_q[s].distance        <= stage_d[s].distance;
      stage_q[s].last_serial     <= stage_d[s].last_serial;
      stage_q[s].first_serial    <= stage_d[s].first_serial;
    end
  end

  // Guard the ring lifetime of a window still in the last two stages, because the queue takes
  // it too late for busy. Both compares follow the latest record, as the oldest-window guard does.
  always_comb begin
    serial_t last_behind;
    serial_t first_behind;
    logic last_stage_behind;
    logic first_stage_behind;
    last_behind = latest_serial_i - stage_q[Stages-2].last_serial;
    first_behind = latest_serial_i - stage_q[Stages-1].first_serial;
    last_stage_behind = !last_behind[SerialWidth-1] &&
        (last_behind + serial_t'(stage_q[Stages-2].info.length) > serial_t'(LifetimeLimit));
    first_stage_behind = !first_behind[SerialWidth-1] && (first_behind >= serial_t'(LifetimeLimit));
    behind_o = (stage_q[Stages-2].valid && !stage_q[Stages-2].info.no_record && last_stage_behind) ||
        (stage_q[Stages-1].valid && !stage_q[Stages-1].info.no_record && first_stage_behind);
  end

  assign push_o = stage_q[Stages-1].valid;
  assign push_descriptor_o.info = stage_q[Stages-1].info;
  assign push_descriptor_o.first_serial = stage_q[Stages-1].first_serial;

endmodule
