// Fast-command source

class l1c_fc_source;
  l1c_tower_store store;
  l1c_rng rng;

  longint start_edge = 0;
  int offset = 0;
  int bc0_crossing = 0;
  int phase_shift = 0;
  longint phase_change_at = -1;
  int phase_change_by = 0;
  longint glitch_at = -1;
  int glitch_length = 0;
  int glitch_by = 0;

  // Accept model, timed in crossings with accepts enabled. Disabling accepts pauses it, so a
  // burst cut short resumes where it stopped once accepts are enabled again.
  bit l1a_enable = 0;
  int l1a_mean = 40;
  int burst = 8;
  int spacing = 5;
  longint model_crossings = 0;
  int model_accepts = 0;
  longint bursts_planned = 0;
  longint burst_start = 0;
  int burst_left = 0;
  longint burst_next = 0;

  // Directed commands by crossing index
  bit [3:0] extra[longint];
  int errors[longint];

  // Strobes off the phase, by edge
  bit [3:0] off_phase[longint];

  // Counts of what was sent
  int sent_l1a = 0;
  int sent_bc0 = 0;

  bit valid;
  bit [7:0] word;
  bit [3:0] cmd;

  function new(l1c_tower_store store, l1c_rng rng);
    this.store = store;
    this.rng   = rng;
  endfunction

  // Place the next burst start. Burst k starts within the last P - L + 1 crossings up to
  // k * P + l1a_mean - 1 (P the burst period, L the burst length), so starts average P apart
  // and every T crossings from the first hold at least floor(T / l1a_mean) accepts. A mean
  // below the window length cannot be reached, and the bursts then follow back to back.
  function void plan_burst();
    longint period;
    longint length;
    longint latest;
    longint earliest;
    period = longint'(burst) * l1a_mean;
    length = longint'(burst) * spacing;
    latest = bursts_planned * period + l1a_mean - 1;
    earliest = latest - (period - length);
    if (bursts_planned > 0 && earliest < burst_start + length) earliest = burst_start + length;
    if (earliest < 0) earliest = 0;
    if (latest < earliest) latest = earliest;
    burst_start = earliest + longint'(rng.below(int'(latest - earliest + 1)));
    bursts_planned++;
  endfunction

  // Draw the accept of the next crossing with accepts enabled
  function bit draw_l1a();
    longint now;
    if (!l1a_enable) return 0;
    now = model_crossings++;
    if (now == 0) plan_burst();

    // Start a burst and place the one after it
    if (now == burst_start) begin
      burst_left = burst;
      burst_next = now;
      plan_burst();
    end
    if (burst_left > 0 && now == burst_next) begin
      burst_left--;
      burst_next = now + spacing;
      model_accepts++;
      return 1;
    end
    return 0;
  endfunction

  function void step(longint e);
    longint t;
    longint g;
    int flips;
    int first;
    int second;
    valid = 0;
    cmd = '0;
    word = 8'(rng.next());
    phase_shift = 0;
    if (phase_change_at >= 0 && e >= start_edge + offset + 10 * phase_change_at)
      phase_shift = phase_change_by;
    if (glitch_at >= 0 && e >= start_edge + offset + 10 * glitch_at &&
        e < start_edge + offset + 10 * (glitch_at + glitch_length))
      phase_shift += glitch_by;
    t = e - start_edge - offset - phase_shift;
    if (off_phase.exists(e)) begin
      valid = 1;
      cmd   = off_phase[e];
      word  = l1c_fc_code::encode(cmd);
      return;
    end
    if (t < 0 || t % 10 != 0) return;
    g = t / 10;
    valid = 1;
    cmd[0] = store.crossing_of(g) == bc0_crossing;
    cmd[1] = draw_l1a();
    if (extra.exists(g)) cmd |= extra[g];
    sent_bc0 += int'(cmd[0]);
    sent_l1a += int'(cmd[1]);
    word  = l1c_fc_code::encode(cmd);

    // Corrupt one or two bits on request
    flips = errors.exists(g) ? errors[g] : 0;
    if (flips > 0) begin
      first = rng.below(8);
      word[first] = ~word[first];
    end
    if (flips > 1) begin
      second = (first + 1 + rng.below(7)) % 8;
      word[second] = ~word[second];
    end
  endfunction
endclass
