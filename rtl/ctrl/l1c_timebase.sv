// Local timebase and fast-command actions

module l1c_timebase
  import l1c_pkg::*;
  import l1c_ctrl_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // The error flags of the event go to the counters only
    input  fc_event_t                       event_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                            readout_enable_i,
    input  logic                            resync_request_i,
    input  logic                            counter_reset_request_i,
    input  crossing_t                       orbit_length_i,
    input  logic                            aligned_i,
    input  logic                            align_done_i,
    input  logic                            drained_i,
    output crossing_t                       crossing_next_o,
    output logic      [OrbitCountWidth-1:0] orbit_next_o,
    output logic                            bc0_seen_next_o,
    output logic                            resync_active_o,
    output logic                            realign_o,
    output logic                            resync_o,
    output logic                            counter_reset_o,
    output logic                            l1a_o,
    output crossing_t                       l1a_crossing_o,
    output logic      [OrbitCountWidth-1:0] l1a_orbit_o,
    output logic                            accepted_o,
    output logic                            counter_clear_o,
    output logic                            refused_o,
    output logic                            bc0_wrong_o
);

  crossing_t                       length_last_q;
  logic                            aligned_q;
  crossing_t                       crossing_q;
  logic      [OrbitCountWidth-1:0] orbit_q;
  logic                            bc0_seen_q;
  logic                            resync_active_q;
  logic                            realigned_q;
  logic                            aligned_low_q;
  logic                            realign_q;
  logic                            resync_q;
  logic                            counter_reset_q;
  logic                            l1a_q;
  crossing_t                       l1a_crossing_q;
  logic      [OrbitCountWidth-1:0] l1a_orbit_q;

  logic                            bc0;
  logic                            bc0_seen_base;
  logic                            bc0_seen_next;
  crossing_t                       crossing_next;
  logic      [OrbitCountWidth-1:0] orbit_stepped;
  logic      [OrbitCountWidth-1:0] orbit_next;
  logic                            accept_allowed;
  logic                            accepted;
  logic                            resync_start;
  logic                            counter_reset;
  logic                            resync_done;

  // Load the orbit length at reset and on the edge after the aligned status rises, where the read
  // timebase loads it too. The strobe of the take edge then wraps at the new length, and a write
  // one edge later is not taken. The end of a resync follows STATUS.aligned as read.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aligned_q     <= 1'b0;
      length_last_q <= crossing_t'(OrbitLengthDefault - 1);
    end else begin
      aligned_q <= aligned_i;
      if (aligned_i && !aligned_q) begin
        length_last_q <= orbit_length_i - 1'b1;
      end
    end
  end

  // Step the crossing counter on every accepted strobe
  assign bc0 = event_i.strobe && event_i.cmd.bc0;
  assign bc0_seen_base = bc0_seen_q && !event_i.relearn;
  assign bc0_seen_next = bc0 || bc0_seen_base;

  always_comb begin
    crossing_next = crossing_q;
    if (bc0) begin
      crossing_next = '0;
    end else if (event_i.strobe) begin
      crossing_next = (crossing_q >= length_last_q) ? '0 : crossing_q + 1'b1;
    end
  end

  assign orbit_stepped = orbit_q + OrbitCountWidth'(bc0);
  assign orbit_next = counter_reset ? '0 : orbit_stepped;

  // Refuse accepts that the timebase or the readout cannot serve
  assign accept_allowed = bc0_seen_next && !event_i.phase_error && !resync_active_q &&
      readout_enable_i;
  assign accepted = event_i.strobe && event_i.cmd.l1a && accept_allowed;

  // Clear the orbit counter after any accept of the same word
  assign counter_reset = (event_i.strobe && event_i.cmd.counter_reset) || counter_reset_request_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      crossing_q      <= '0;
      orbit_q         <= '0;
      bc0_seen_q      <= 1'b0;
      l1a_q           <= 1'b0;
      l1a_crossing_q  <= '0;
      l1a_orbit_q     <= '0;
      counter_reset_q <= 1'b0;
    end else begin
      crossing_q <= crossing_next;
      orbit_q <= orbit_next;
      bc0_seen_q <= bc0_seen_next;
      l1a_q <= accepted;
      if (event_i.strobe && event_i.cmd.l1a) begin
        l1a_crossing_q <= crossing_next;
        l1a_orbit_q    <= orbit_stepped;
      end
      counter_reset_q <= counter_reset;
    end
  end

  // Run a resync until the receiver has realigned and the readout has drained. Aligned must rise
  // after the resync's own alignment completes, because the status of the previous alignment's
  // first crossing can still arrive after the start and set it.
  assign resync_start = (event_i.strobe && event_i.cmd.resync) || resync_request_i;
  assign resync_done  = resync_active_q && realigned_q && aligned_low_q && aligned_q && drained_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      resync_active_q <= 1'b0;
      realigned_q     <= 1'b0;
      aligned_low_q   <= 1'b0;
      realign_q       <= 1'b0;
      resync_q        <= 1'b0;
    end else begin
      realign_q <= resync_start;
      resync_q  <= resync_start;
      if (resync_start) begin
        resync_active_q <= 1'b1;
        realigned_q     <= 1'b0;
        aligned_low_q   <= 1'b0;
      end else begin
        // Drop an alignment strobe taken with the realignment pulse. It belongs to the alignment
        // that completed before the receiver restarted.
        if (realign_q) begin
          realigned_q <= 1'b0;
        end else if (align_done_i) begin
          realigned_q <= 1'b1;
        end
        aligned_low_q <= aligned_low_q || (realigned_q && !aligned_q);
        if (resync_done) begin
          resync_active_q <= 1'b0;
        end
      end
    end
  end

  assign crossing_next_o = crossing_next;
  assign orbit_next_o = orbit_next;
  assign bc0_seen_next_o = bc0_seen_next;
  assign resync_active_o = resync_active_q;
  assign realign_o = realign_q;
  assign resync_o = resync_q;
  assign counter_reset_o = counter_reset_q;
  assign l1a_o = l1a_q;
  assign l1a_crossing_o = l1a_crossing_q;
  assign l1a_orbit_o = l1a_orbit_q;

  // Give the counters each outcome in the cycle it is decided, one edge ahead of the pulses
  assign accepted_o = accepted;
  assign counter_clear_o = counter_reset;
  assign refused_o = event_i.strobe && event_i.cmd.l1a && !accept_allowed;
  assign bc0_wrong_o = bc0 && bc0_seen_base && (crossing_q != length_last_q);

endmodule
