// Fast-command decoder

module l1c_fc_decoder
  import l1c_pkg::*;
  import l1c_ctrl_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         fc_valid_i,
    input  logic      [ FcWordWidth-1:0] fc_word_i,
    input  logic      [RelearnWidth-1:0] relearn_i,
    output fc_event_t                    event_o,
    output logic                         phase_error_o
);

  logic                            valid_q;
  logic      [    FcWordWidth-1:0] word_q;
  logic      [     PhaseWidth-1:0] tick_q;
  logic      [       GapWidth-1:0] gap_q;
  logic                            learned_q;
  logic      [     PhaseWidth-1:0] phase_q;
  logic                            error_q;
  logic      [     PhaseWidth-1:0] candidate_q;
  logic      [   RelearnWidth-1:0] run_q;
  fc_event_t                       event_q;

  logic      [FcSyndromeWidth-1:0] syndrome;
  logic                            parity;
  logic      [    FcWordWidth-1:0] flip;
  logic      [    FcWordWidth-1:0] corrected;
  logic                            single_error;
  logic                            double_error;
  fc_cmd_t                         cmd;

  logic                            on_phase;
  logic                            same_run;
  logic      [   RelearnWidth-1:0] run_next;
  logic      [   RelearnWidth-1:0] relearn_limit;
  logic                            run_done;
  logic                            decode;
  logic                            relearn;
  logic                            ignore;
  logic                            learn;
  logic                            error_next;

  // Sample the strobe
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      word_q  <= '0;
    end else begin
      valid_q <= fc_valid_i;
      word_q  <= fc_word_i;
    end
  end

  // Count the crossing phase and the gap since the last strobe
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tick_q <= '0;
      gap_q  <= '0;
    end else begin
      tick_q <= (tick_q == PhaseWidth'(BeatsPerCrossing - 1)) ? '0 : tick_q + 1'b1;
      if (valid_q) begin
        gap_q <= GapWidth'(1);
      end else if (gap_q != '0 && gap_q != '1) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  // Check the extended Hamming code
  assign syndrome[0] = word_q[FcBitP1] ^ word_q[FcBitBc0] ^ word_q[FcBitL1a] ^
      word_q[FcBitCounterReset];
  assign syndrome[1] = word_q[FcBitP2] ^ word_q[FcBitBc0] ^ word_q[FcBitResync] ^
      word_q[FcBitCounterReset];
  assign syndrome[2] = word_q[FcBitP4] ^ word_q[FcBitL1a] ^ word_q[FcBitResync] ^
      word_q[FcBitCounterReset];
  assign parity = word_q[FcBitP0] ^ (^word_q[FcCodeBits-1:0]);
  assign single_error = parity;
  assign double_error = !parity && (syndrome != '0);

  // Correct a single error in bits 0 to 6
  always_comb begin
    flip = '0;
    for (int unsigned bit_index = 0; bit_index < FcCodeBits; bit_index++) begin
      flip[bit_index] = parity && (syndrome == FcSyndromeWidth'(bit_index + 1));
    end
  end
  assign corrected = word_q ^ flip;

  // Extract the command, nothing on a double error
  always_comb begin
    cmd = '0;
    if (!double_error) begin
      cmd.bc0 = corrected[FcBitBc0];
      cmd.l1a = corrected[FcBitL1a];
      cmd.resync = corrected[FcBitResync];
      cmd.counter_reset = corrected[FcBitCounterReset];
    end
  end

  // Follow runs of strobes on one phase, ten cycles apart
  assign on_phase = tick_q == phase_q;
  assign same_run = (tick_q == candidate_q) && (gap_q == GapWidth'(BeatsPerCrossing)) &&
      (run_q != '0);
  assign run_next = !same_run ? RelearnWidth'(1) : (run_q == '1) ? run_q : run_q + 1'b1;
  assign relearn_limit = (relearn_i == '0) ? RelearnWidth'(1) : relearn_i;
  assign run_done = run_next >= relearn_limit;

  // Decide the fate of the strobe
  always_comb begin
    learn = 1'b0;
    decode = 1'b0;
    relearn = 1'b0;
    ignore = 1'b0;
    error_next = error_q;
    if (valid_q) begin
      if (!learned_q) begin
        learn  = 1'b1;
        decode = 1'b1;
      end else if (run_done && (error_q || !on_phase)) begin
        relearn = !on_phase;
        learn = !on_phase;
        decode = 1'b1;
        error_next = 1'b0;
      end else if (on_phase) begin
        decode = 1'b1;
      end else begin
        ignore = 1'b1;
        error_next = 1'b1;
      end
    end
  end

  // Hold the phase state
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      learned_q   <= 1'b0;
      phase_q     <= '0;
      error_q     <= 1'b0;
      candidate_q <= '0;
      run_q       <= '0;
    end else begin
      error_q <= error_next;
      if (learn) begin
        learned_q <= 1'b1;
        phase_q   <= tick_q;
      end
      if (valid_q) begin
        candidate_q <= tick_q;
        run_q       <= run_next;
      end
    end
  end

  // Register the outcome
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q.strobe <= decode;
      event_q.cmd <= decode ? cmd : '0;
      event_q.single_error <= decode && single_error;
      event_q.double_error <= decode && double_error;
      event_q.phase_ignored <= ignore;
      event_q.relearn <= relearn;
      event_q.phase_error <= error_next;
    end
  end

  assign event_o = event_q;
  assign phase_error_o = error_q;

endmodule
