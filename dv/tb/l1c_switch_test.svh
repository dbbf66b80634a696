// Realignments swept over the edges of an alignment switch

class l1c_switch_case;
  int gap;
  int after_open;
  longint r0 = -1;
  longint w0 = -1;
  longint last_old = -1;
  longint first_new = -1;
  longint start = -1;
  bit skipped = 0;
  bit done = 0;
  bit cancelled = 0;
  bit idle = 0;
  int failures_at_start = 0;
  l1c_apb_txn txn;

  function new(int gap, int after_open);
    this.gap = gap;
    this.after_open = after_open;
  endfunction

  // Edge name of the start against the last old read beat B and the first new one N
  function string place();
    if (start < last_old + 7) return $sformatf("w0 + %0d, B %s %0d", start - w0, start < last_old ? "-" : "+",
                                               start < last_old ? last_old - start : start - last_old);
    if (start < first_new) return $sformatf("w0 + %0d, B + %0d, N - %0d", start - w0, start - last_old,
                                            first_new - start);
    return $sformatf("w0 + %0d, N + %0d", start - w0, start - first_new);
  endfunction
endclass

class l1c_switch_test;
  // Edges from a realignment's start to the next case
  localparam int CaseLength = 120;

  l1c_apb_driver apb;
  l1c_tower_store store;
  l1c_scoreboard sb;

  bit active = 0;
  bit finished = 0;
  int errors = 0;

  // Lane timing: headers of the earliest lane at lane_start + 10 g, the latest spread edges later
  longint lane_start;
  int spread;
  int config_edges;

  // Cases, and the reset that places the read phase of the next one
  l1c_switch_case cases[$];
  int current = -1;
  int state = 0;
  longint reset_at = -1;
  longint hold_until = -1;
  int windows_at_end = -1;
  longint final_window = -1;

  // Outcomes seen
  int cancels_before = 0;
  int idle_before = 0;
  int cancelled_idle = 0;
  int cancelled_reading = 0;
  int kept = 0;
  int skipped = 0;

  // Cover events for the next edge: cancelled at the first start that reads the next old crossing
  // at once, at the last start that cancels, kept at the first start that keeps the switch, and
  // cancelled one edge before the old schedule's last read beat
  bit [3:0] cover_bits = '0;

  function new(l1c_apb_driver apb, l1c_tower_store store, l1c_scoreboard sb);
    this.apb = apb;
    this.store = store;
    this.sb = sb;
  endfunction

  function void fail(longint e, string text);
    errors++;
    if (errors <= 20) $display("[switch] ERROR edge %0d: %s", e, text);
  endfunction

  // Old schedule's last read beat B and new schedule's first read beat N after a window that
  // opens at w0, for free-running read beats on the given phase
  function void switch_beats(longint w0, int phase, output longint last_old, output longint first_new);
    last_old = w0 + 9;
    while (((last_old % 10) + 10) % 10 != phase) last_old++;
    first_new = w0 + spread + 4;
    while (first_new < last_old + 10) first_new += 10;
  endfunction

  function int reset_phase(int gap);
    return int'(((lane_start + spread + 4 - gap) % 10 + 10) % 10);
  endfunction

  // Every gap of 0 to 9 edges between B + 10 and N, each with starts on every edge from w0 + 17,
  // the first after the window closes, to N + 1
  function void plan(longint lane_start, int spread, int config_writes);
    longint last_old;
    longint first_new;
    this.lane_start = lane_start;
    this.spread = spread;
    config_edges = 4 * (config_writes + 10) + 100;
    if (!active) return;
    for (int gap = 0; gap <= 9; gap++) begin
      switch_beats(lane_start, reset_phase(gap), last_old, first_new);
      for (longint start = lane_start + 17; start <= first_new + 1; start++) begin
        l1c_switch_case entry;
        entry = new(gap, int'(start - lane_start));
        cases.push_back(entry);
      end
    end
    $display("[switch] %0d cases, lane spread %0d, %0d edges for the configuration after reset",
             cases.size(), spread, config_edges);
  endfunction

  // Header edge of the next crossing zero of the earliest lane at or after edge e
  function longint zero_after(longint e);
    longint g;
    g = (e - lane_start + 9) / 10;
    if (g < 0) g = 0;
    while (store.crossing_of(g) != 0) g++;
    return lane_start + 10 * g;
  endfunction

  // Reset so that the free-running read beats, R0 + 10 + 10 j, leave the case's gap before the
  // beats of the new schedule, which fall at P + 4 + 10 k with P the latest lane's crossing zero
  function void plan_reset(longint e);
    l1c_switch_case entry;
    longint zero;
    longint r0;
    int phase;
    entry = cases[current];
    phase = reset_phase(entry.gap);
    zero = zero_after(e + 20 + config_edges);
    r0 = zero - config_edges;
    while (((r0 % 10) + 10) % 10 != phase) r0--;
    entry.r0 = r0;
    reset_at = r0 - 7;
    state = 1;
    $display("[switch] case %0d, gap %0d, start at w0 + %0d: reset with R0 at edge %0d, crossing zero at %0d",
             current, entry.gap, entry.after_open, r0, zero);
  endfunction

  function void next_case(longint e);
    current++;
    if (current >= cases.size()) begin
      state = 5;
      windows_at_end = -1;
      return;
    end
    plan_reset(e);
  endfunction

  // Plan the CONTROL.resync once the window opens, from the old schedule's phase and the lanes
  function void window_opened(longint e, longint w0);
    l1c_switch_case entry;
    longint last_beat;
    longint next_beat;
    longint beat;
    longint first;
    entry = cases[current];
    l1c_model_read_beats(last_beat, next_beat);
    switch_beats(w0, int'(((next_beat % 10) + 10) % 10), beat, first);
    entry.w0 = w0;
    entry.last_old = beat;
    entry.first_new = first;
    entry.start = w0 + entry.after_open;
    if (first - beat - 10 != entry.gap)
      fail(e, $sformatf("case %0d: the gap is %0d idle edges, planned %0d", current,
                        first - beat - 10, entry.gap));
    if (entry.start < w0 + 17) begin
      entry.skipped = 1;
      skipped++;
      $display("[switch] case %0d: start %0d is before w0 + 17, skipped", current, entry.start);
      state = 4;
      hold_until = e;
      return;
    end
    entry.txn = new(1, 'h0008, 3, $sformatf("switch case %0d", current));
    state = 3;
    $display(
        "[switch] case %0d: window opened at %0d, last old read beat B = %0d, first new N = %0d, realignment at %s = %0d",
        current, w0, beat, first, entry.place(), entry.start);
  endfunction

  // The cancel rule of the Alignment section, from the close of the window on
  function bit cancels(l1c_switch_case entry);
    return entry.start >= entry.w0 + 17 && entry.start <= entry.first_new - 3;
  endfunction

  function void outcome(longint e);
    l1c_switch_case entry;
    int cancels_now;
    int idle_now;
    string verdict;
    entry = cases[current];
    cancels_now = l1c_model_cancels(idle_now);
    entry.cancelled = cancels_now != cancels_before;
    entry.idle = idle_now != idle_before;
    cancels_before = cancels_now;
    idle_before = idle_now;
    verdict = "keeps the switch";
    if (entry.cancelled) verdict = "cancels the switch";
    if (entry.cancelled && entry.idle) verdict = {verdict, " while idle"};
    if (entry.cancelled != cancels(entry) || (entry.cancelled && entry.idle != (entry.start >= entry.last_old + 7)))
      fail(e, $sformatf("case %0d at %s: model %s", current, entry.place(), verdict));
    if (entry.cancelled && entry.idle) cancelled_idle++;
    else if (entry.cancelled) cancelled_reading++;
    else kept++;
    entry.failures_at_start = sb.failures();
    $display("[switch] case %0d: realignment at %s (edge %0d), model %s", current, entry.place(),
             entry.start, verdict);
  endfunction

  // Fire the case's cover point when its frames matched the model after the start
  function void case_end(longint e);
    l1c_switch_case entry;
    entry = cases[current];
    entry.done = 1;
    if (sb.failures() != entry.failures_at_start) return;
    if (entry.cancelled && entry.start == entry.last_old + 7) cover_bits[0] = 1;
    if (entry.cancelled && entry.start >= entry.last_old + 7 && entry.start == entry.first_new - 3)
      cover_bits[1] = 1;
    if (!entry.cancelled && entry.start == entry.first_new - 2) cover_bits[2] = 1;
    if (entry.cancelled && entry.start == entry.last_old - 1) cover_bits[3] = 1;
  endfunction

  function void step(longint e, longint r0_now);
    longint w0;
    longint close;
    longint last_old;
    longint first_new;
    l1c_switch_case entry;
    if (!active || finished) return;
    case (state)
      0: next_case(e);

      // Wait for the window after the reset
      1: begin
        entry = cases[current];
        if (r0_now != entry.r0 || e < entry.r0) return;
        if (l1c_model_window_open(w0) && w0 >= entry.r0) begin
          state = 2;
          window_opened(e, w0);
        end
      end

      // Push the CONTROL.resync so that pready_o is sampled the edge before the start
      3: begin
        entry = cases[current];
        if (e == entry.start - 5) begin
          if (!apb.idle()) fail(e, $sformatf("APB busy, case %0d cannot be placed", current));
          apb.push(entry.txn);
        end
        if (e == entry.w0 + 16) begin
          if (l1c_model_switch_waiting(close, last_old, first_new) == 0 || close != e ||
              last_old != entry.last_old || first_new != entry.first_new)
            fail(e, $sformatf(
                 "case %0d: the model's switch (close %0d, B %0d, N %0d) differs from the plan (%0d, %0d, %0d)",
                 current, close, last_old, first_new, e, entry.last_old, entry.first_new));
        end
        if (e == entry.start) begin
          if (entry.txn.done_edge != entry.start - 1)
            fail(e, $sformatf("case %0d: CONTROL.resync ended at edge %0d, planned for %0d",
                              current, entry.txn.done_edge, entry.start - 1));
          outcome(e);
          state = 4;
          hold_until = e + CaseLength;
        end
      end

      // Let the frames after the start reach the ports, then go on
      4: begin
        if (e < hold_until) return;
        entry = cases[current];
        if (!entry.skipped) case_end(e);
        if (current + 1 < cases.size()) begin
          next_case(e);
        end else begin
          state = 5;
          windows_at_end = -1;
        end
      end

      // After the last case, the next alignment completes
      5: begin
        longint wait_end;
        longint first_zero;
        longint window_open;
        int windows;
        windows = l1c_model_alignment_edges(wait_end, first_zero, window_open);
        if (windows_at_end < 0) windows_at_end = windows;
        else if (windows != windows_at_end && final_window < 0) final_window = e;
        if (final_window >= 0 && e > final_window + 2000) finished = 1;
      end
      default: ;
    endcase
  endfunction

  function void summary();
    if (!active) return;
    foreach (cases[i]) if (!cases[i].done && !cases[i].skipped) fail(-1, $sformatf("case %0d never ran", i));
    $display(
        "[switch] %0d cases: %0d cancelled while idle, %0d cancelled while the last old crossing was read, %0d kept, %0d skipped, %0d errors",
        cases.size(), cancelled_idle, cancelled_reading, kept, skipped, errors);
    if (cancelled_idle == 0 || cancelled_reading == 0 || kept == 0 || skipped > 0)
      fail(-1, "the cases did not reach every edge of the gap");
    if (!finished) fail(-1, "the cases did not finish with an alignment");
  endfunction
endclass
