// Lane alignment and read timebase

module l1c_deskew
  import l1c_pkg::*;
  import l1c_link_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Lane state
    input logic [InputLanes-1:0] zero_header_i,
    input logic [InputLanes-1:0] locked_i,
    input logic [InputLanes-1:0] mask_i,
    input logic [InputLanes-1:0] stale_i,

    // Settings
    input timeout_t  timeout_i,
    input logic      realign_i,
    input logic      switch_request_i,
    input crossing_t orbit_length_i,

    // Frame lookup at the start of a read crossing
    output logic      lookup_o,
    output crossing_t lookup_crossing_o,
    output crossing_t start_crossing_o,
    output logic      lookup_start_o,
    output logic      lookup_aligned_o,

    // Payload beat loaded into the read stage
    output logic  read_o,
    output beat_t read_beat_o,

    // Tag of the read stage
    output tag_t tag_o,
    output logic flip_o,

    // End of a read crossing
    output logic close_o,
    output tag_t closed_tag_o,
    output logic closed_any_o,

    // Alignment results
    output logic                  align_done_o,
    output logic                  realign_needed_o,
    output logic [InputLanes-1:0] lane_aligned_o,
    output logic [InputLanes-1:0] out_of_alignment_o
);

  localparam int unsigned PhaseWidth = $clog2(BeatsPerCrossing);
  localparam int unsigned QuietWidth = $clog2(QuietCycles + 1);
  localparam int unsigned AgeWidth = $clog2(WindowEdges + 1);
  localparam int unsigned DecadeWidth = 3;
  localparam int unsigned WaitWidth = TimeoutWidth + 4;
  localparam logic [PhaseWidth-1:0] LastPhase = PhaseWidth'(BeatsPerCrossing - 1);
  // The first header beat leaves at R0 + 10, so the read stage loads it at R0 + 8
  localparam logic [PhaseWidth-1:0] ResetPhase = PhaseWidth'(2);

  typedef enum logic [2:0] {
    AlignWait   = 3'd0,
    AlignSearch = 3'd1,
    AlignWindow = 3'd2,
    AlignSwitch = 3'd3,
    AlignDone   = 3'd4
  } align_state_e;

  align_state_e                   state_q;
  logic         [  WaitWidth-1:0] wait_edges_q;
  logic         [ QuietWidth-1:0] quiet_q;
  logic         [   AgeWidth-1:0] window_age_q;
  logic         [ InputLanes-1:0] window_set_q;
  logic         [ PhaseWidth-1:0] p_phase_q;
  logic         [DecadeWidth-1:0] p_decade_q;
  logic                           aligned_q;
  logic                           realign_needed_q;

  // Read grid
  logic         [ PhaseWidth-1:0] phase_q;
  logic                           open_q;
  crossing_t                      crossing_q;
  serial_t                        serial_q;
  logic                           bank_q;
  crossing_t                      orbit_q;

  // Watch crossing-zero headers of unmasked lanes
  logic         [ InputLanes-1:0] arrival_vector;
  logic                           arrival;
  logic                           all_locked;
  logic                           open_window;
  logic                           window_last;
  logic                           switching;
  logic         [  WaitWidth-1:0] timeout_edges;
  logic         [  WaitWidth-1:0] wait_edges_now;
  logic                           wait_over;
  logic                           p_reset;
  logic         [ PhaseWidth-1:0] p_phase_now;
  logic         [DecadeWidth-1:0] p_decade_now;

  assign arrival_vector = zero_header_i & ~mask_i;
  assign arrival = |arrival_vector;
  assign all_locked = &(locked_i | mask_i);
  assign open_window = state_q == AlignSearch && arrival && quiet_q == QuietWidth'(QuietCycles);
  assign window_last = state_q == AlignWindow && window_age_q == AgeWidth'(WindowEdges);
  assign switching = state_q == AlignSwitch || window_last;

  // End the lock wait. The wait count is one more than the edges since the realignment started,
  // and a realignment reaches this unit one edge after its start edge, which it then judges.
  assign timeout_edges = (WaitWidth'(timeout_i) << 3) + (WaitWidth'(timeout_i) << 1);
  assign wait_edges_now = realign_i ? WaitWidth'(1) : wait_edges_q;
  assign wait_over = all_locked || wait_edges_now > timeout_edges;

  // Count edges since the latest arrival in the window
  assign p_reset = open_window || (state_q == AlignWindow && arrival);
  assign p_phase_now = p_reset ? '0 : p_phase_q;
  assign p_decade_now = p_reset ? '0 : p_decade_q;

  // Choose what the read stage loads
  logic      new_start;
  logic      resume_start;
  logic      old_start;
  logic      begin_crossing;
  logic      emit;
  beat_t     beat_now;
  crossing_t crossing_next;
  logic      aligned_next;
  logic      flip;

  assign new_start = switching && !realign_i && !p_reset && p_phase_now == PhaseWidth'(1) &&
      !open_q;
  // A realignment in the switch wait starts the held crossing at once, because its slot may
  // already have passed and waiting for the next one would idle the lanes for a whole frame
  assign resume_start = switching && realign_i && !open_q;
  assign old_start = (!switching && !open_q && phase_q == '0) || resume_start;
  assign begin_crossing = new_start || old_start;
  assign emit = open_q || begin_crossing;
  assign beat_now = open_q ? beat_t'(phase_q) : '0;

  // Prepare the following crossing number, ready long before the next header beat
  crossing_t successor_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      successor_q <= '0;
    end else if ({1'b0, crossing_q} + 1'b1 >= {1'b0, orbit_q}) begin
      successor_q <= '0;
    end else begin
      successor_q <= crossing_q + 1'b1;
    end
  end

  assign crossing_next = new_start ? crossing_t'(p_decade_q) : successor_q;

  assign aligned_next = new_start || aligned_q;
  assign flip = begin_crossing && switch_request_i && crossing_next == '0;

  assign lookup_o = begin_crossing;
  // Lanes compare both candidates and pick one late, because new_start settles late
  assign lookup_crossing_o = successor_q;
  assign start_crossing_o = crossing_t'(p_decade_q);
  assign lookup_start_o = new_start;
  assign lookup_aligned_o = aligned_q;
  assign read_o = open_q;
  assign read_beat_o = beat_t'(phase_q);

  // Step the read grid and tag the read stage
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q    <= ResetPhase;
      open_q     <= 1'b0;
      crossing_q <= crossing_t'(OrbitLengthDefault - 1);
      serial_q   <= '1;
      bank_q     <= 1'b0;
      tag_o      <= '0;
      flip_o     <= 1'b0;
    end else begin
      if (new_start || resume_start) begin
        phase_q <= PhaseWidth'(1);
      end else if (phase_q == LastPhase) begin
        phase_q <= '0;
      end else begin
        phase_q <= phase_q + 1'b1;
      end

      if (begin_crossing) begin
        open_q <= 1'b1;
      end else if (phase_q == LastPhase) begin
        open_q <= 1'b0;
      end

      if (begin_crossing) begin
        crossing_q <= crossing_next;
        serial_q   <= serial_q + 1'b1;
        bank_q     <= bank_q ^ flip;
      end

      tag_o.valid <= emit;
      tag_o.beat  <= beat_now;
      if (begin_crossing) begin
        tag_o.crossing <= crossing_next;
        tag_o.serial   <= serial_q + 1'b1;
        tag_o.bank     <= bank_q ^ flip;
        tag_o.first    <= crossing_next == '0;
        tag_o.aligned  <= aligned_next;
      end
      flip_o <= flip;
    end
  end

  // Close the crossing in the read stage
  assign close_o = tag_o.valid && tag_o.beat == beat_t'(BeatsPerCrossing - 1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      closed_tag_o <= '0;
      closed_any_o <= 1'b0;
    end else if (close_o) begin
      closed_tag_o <= tag_o;
      closed_any_o <= 1'b1;
    end
  end

  // Run the alignment
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q            <= AlignWait;
      wait_edges_q       <= '0;
      quiet_q            <= '0;
      window_age_q       <= '0;
      window_set_q       <= '0;
      p_phase_q          <= '0;
      p_decade_q         <= '0;
      aligned_q          <= 1'b0;
      lane_aligned_o     <= '0;
      out_of_alignment_o <= '0;
      align_done_o       <= 1'b0;
    end else begin
      out_of_alignment_o <= '0;
      align_done_o       <= 1'b0;

      if (p_phase_now == LastPhase) begin
        p_phase_q <= '0;
        if (p_decade_now != '1) begin
          p_decade_q <= p_decade_now + 1'b1;
        end else begin
          p_decade_q <= p_decade_now;
        end
      end else begin
        p_phase_q  <= p_phase_now + 1'b1;
        p_decade_q <= p_decade_now;
      end

      if (realign_i) begin
        state_q      <= wait_over ? AlignSearch : AlignWait;
        wait_edges_q <= WaitWidth'(2);
        quiet_q      <= QuietWidth'(!arrival);
        aligned_q    <= 1'b0;
      end else begin
        unique case (state_q)
          AlignWait: begin
            if (wait_edges_q != '1) begin
              wait_edges_q <= wait_edges_q + 1'b1;
            end
            // The edge that ends the wait is the first edge of the search
            if (wait_over) begin
              state_q <= AlignSearch;
              quiet_q <= QuietWidth'(!arrival);
            end
          end
          AlignSearch: begin
            if (open_window) begin
              state_q      <= AlignWindow;
              window_age_q <= AgeWidth'(1);
              window_set_q <= arrival_vector;
            end else if (arrival) begin
              quiet_q <= '0;
            end else if (quiet_q != QuietWidth'(QuietCycles)) begin
              quiet_q <= quiet_q + 1'b1;
            end
          end
          AlignWindow: begin
            window_set_q <= window_set_q | arrival_vector;
            window_age_q <= window_age_q + 1'b1;
            if (window_last) begin
              lane_aligned_o     <= window_set_q | arrival_vector;
              out_of_alignment_o <= locked_i & ~mask_i & ~(window_set_q | arrival_vector);
              state_q            <= new_start ? AlignDone : AlignSwitch;
            end
          end
          AlignSwitch: begin
            if (new_start) begin
              state_q <= AlignDone;
            end
          end
          default: ;
        endcase
        if (new_start) begin
          aligned_q    <= 1'b1;
          align_done_o <= 1'b1;
        end
      end
    end
  end

  // Take the orbit length when the closed crossings turn aligned. The local crossing counter
  // loads it from the same status at the same edge, so both wrap at one value.
  logic status_aligned_q;
  logic status_aligned_last_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      status_aligned_q      <= 1'b0;
      status_aligned_last_q <= 1'b0;
      orbit_q               <= crossing_t'(OrbitLengthDefault);
    end else begin
      if (tag_o.valid && tag_o.beat == '0 && closed_any_o) begin
        status_aligned_q <= closed_tag_o.aligned;
      end
      status_aligned_last_q <= status_aligned_q;
      if (status_aligned_q && !status_aligned_last_q) begin
        orbit_q <= orbit_length_i;
      end
    end
  end

  // Hold realign_needed until the next alignment
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      realign_needed_q <= 1'b0;
    end else if (align_done_o) begin
      realign_needed_q <= 1'b0;
    end else if (|stale_i) begin
      realign_needed_q <= 1'b1;
    end
  end

  assign realign_needed_o = realign_needed_q || |stale_i;

endmodule
