// Fast-command decoder reference

class l1c_fc_ref;
  // Settings as programmed, and the orbit length of the read timebase
  int orbit = 3564;
  int relearn = 8;
  bit readout_enable = 0;

  // CONTROL.readout_enable as it stands after the edge after the strobe, which judges its accept
  bit strobe_enable = 0;

  // Phase tracking
  bit have_phase;
  int phase;
  bit phase_error;
  int new_phase;
  int new_count;
  longint new_last;
  int back_count;
  longint back_last;

  // Local timebase
  bit bc0_seen;
  int crossing;
  longint orbit_count;

  // Expected counters
  int single_errors;
  int double_errors;
  int phase_errors;
  int bc0_errors;
  int refused;
  int accepted;
  int accepted_busy;
  int relearns;
  int clears;

  // Disagreements with the model's decoder
  int model_errors = 0;

  // Events of the last strobe
  bit got_resync;
  bit got_counter_reset;
  bit got_l1a;
  bit got_bc0;

  function void reset();
    have_phase = 0;
    phase = 0;
    phase_error = 0;
    new_phase = -1;
    new_count = 0;
    new_last = 0;
    back_count = 0;
    back_last = 0;
    bc0_seen = 0;
    crossing = 0;
    orbit_count = 0;
    readout_enable = 0;
    strobe_enable = 0;
    orbit = 3564;
    relearn = 8;
    single_errors = 0;
    double_errors = 0;
    phase_errors = 0;
    bc0_errors = 0;
    refused = 0;
    accepted = 0;
    accepted_busy = 0;
    relearns = 0;
    clears = 0;
  endfunction

  function int held(int count);
    return count > 65535 ? 65535 : count;
  endfunction

  // Check the decoder against the model's after each strobe
  function void compare_model(longint e, int model_command);
    int model_crossing;
    longint model_orbit_count;
    int flags;
    int counts[4];
    int model_counts[4];
    flags  = l1c_model_fc_state(model_crossing, model_orbit_count);
    counts = '{held(single_errors), held(double_errors), held(phase_errors), held(bc0_errors)};
    for (int i = 0; i < 4; i++) model_counts[i] = l1c_model_counter('h0070 + 4 * i);
    if (model_crossing == crossing && model_orbit_count == (orbit_count & 'hFFFF_FFFF) &&
        flags == int'({phase_error, bc0_seen}) && model_counts == counts)
      return;
    model_errors++;
    if (model_errors < 10)
      $display(
          "[fc] ERROR edge %0d: decoder crossing %0d orbit %0d flags %0d counts %p, model %0d %0d %0d %p (command %0d)",
          e,
          crossing,
          orbit_count,
          {
            phase_error, bc0_seen
          },
          counts,
          model_crossing,
          model_orbit_count,
          flags,
          model_counts,
          model_command
      );
  endfunction

  function new();
    reset();
  endfunction

  function int relearn_strobes();
    return relearn > 0 ? relearn : 1;
  endfunction

  // Decode the strobe of edge e, report it and its effects to the model, and compare
  function void step(longint e, bit valid, bit [7:0] word, bit busy);
    int model_command;
    got_resync = 0;
    got_counter_reset = 0;
    got_l1a = 0;
    got_bc0 = 0;
    if (!valid) return;

    // The counter wraps at the orbit length of the read timebase, which the model follows
    orbit = l1c_model_fc_orbit(e);
    model_command = l1c_model_fc_strobe(e, int'(word));
    decode(e, word, busy);
    compare_model(e, model_command);
  endfunction

  function void decode(longint e, bit [7:0] word, bit busy);
    bit [3:0] cmd;
    int kind;
    int ph;
    bit refuse;
    longint orbit_at_accept;
    int previous;
    ph = int'(e % 10);

    // Check the phase and learn a new one
    if (!have_phase) begin
      have_phase = 1;
      phase = ph;
    end
    if (ph != phase) begin
      if (ph == new_phase && e == new_last + 10) new_count++;
      else new_count = 1;
      new_phase  = ph;
      new_last   = e;
      back_count = 0;
      if (new_count < relearn_strobes()) begin
        phase_error = 1;
        phase_errors++;
        return;
      end
      phase = ph;
      phase_error = 0;
      bc0_seen = 0;
      relearns++;
      new_count = 0;
      new_phase = -1;
    end else begin
      new_count = 0;
      new_phase = -1;

      // Strobes back on the learned phase clear the flag, keeping the BC0 state
      if (phase_error) begin
        if (back_count > 0 && e == back_last + 10) back_count++;
        else back_count = 1;
        back_last = e;
        if (back_count >= relearn_strobes()) begin
          phase_error = 0;
          back_count  = 0;
          clears++;
        end
      end
    end

    // Correct the code word
    l1c_fc_code::decode(word, cmd, kind);
    if (kind == 1) single_errors++;

    // Step the local crossing counter
    previous = crossing;
    if (crossing + 1 >= orbit) crossing = 0;
    else crossing++;
    if (kind == 2) begin
      double_errors++;
      return;
    end
    if (cmd[0]) begin
      if (bc0_seen && previous != orbit - 1) bc0_errors++;
      crossing = 0;
      orbit_count++;
      bc0_seen = 1;
      got_bc0  = 1;
    end

    // Take the accept before a resync or counter reset of the same word. The model adds the
    // refusal during a resync, whose end depends on the events it counts as pending.
    orbit_at_accept = orbit_count;
    if (cmd[1]) begin
      refuse = !bc0_seen || phase_error || !strobe_enable;
      refuse = l1c_model_l1a(e, crossing, orbit_at_accept, int'(refuse), int'(busy)) != 0;
      if (refuse) begin
        refused++;
      end else begin
        got_l1a = 1;
        accepted++;
        if (busy) accepted_busy++;
      end
    end
    if (cmd[3]) begin
      got_counter_reset = 1;
      l1c_model_counter_reset(e);
      orbit_count = 0;
    end
    if (cmd[2]) begin
      got_resync = 1;
      l1c_model_resync(e);
    end
  endfunction
endclass
