// Second resync on the switch that the first one brought

class l1c_resync_twice_case;
  int offset;
  longint w0 = -1;
  longint last_old = -1;
  longint first_new = -1;
  longint start = -1;
  longint ended = -1;
  int cancels_before = 0;
  int failures_at_start = 0;
  int polls = 0;
  l1c_apb_txn first_txn;
  l1c_apb_txn second_txn;

  function new(int offset);
    this.offset = offset;
  endfunction
endclass

class l1c_resync_twice_test;
  // Realignment starts from K - 2 to K + 9, and the crossings of accepts after the resync ends
  localparam int FirstOffset = -2;
  localparam int Cases = 12;
  localparam int AcceptsAfterEnd = 10;
  localparam int QuietEdges = 300;
  localparam int DrainLimit = 4000;

  l1c_apb_driver apb;
  l1c_fc_source fc;
  l1c_scoreboard sb;
  l1c_lane_phy lanes[l1c_lanes::All];

  bit active = 0;
  bit finished = 0;
  int errors = 0;
  int orbit;
  longint g_start;
  longint lane_start;
  int spread;

  l1c_resync_twice_case cases[$];
  int current = 0;
  int state = 0;
  longint quiet_until = -1;
  bit accepting = 0;
  longint accept_until = -1;
  longint last_accept = -1;
  bit drain_failed = 0;
  l1c_apb_txn poll_txn;

  // Cases whose resync outlasted the kept switch and ended with its own alignment
  int held = 0;
  int matched = 0;

  bit cover_bit = 0;

  function new(l1c_apb_driver apb, l1c_scoreboard sb);
    this.apb = apb;
    this.sb = sb;
  endfunction

  function void fail(longint e, string text);
    errors++;
    if (errors <= 20) $display("[twice] ERROR edge %0d: %s", e, text);
  endfunction

  function longint strobe_edge(longint g);
    return fc.start_edge + fc.offset + 10 * g;
  endfunction

  function longint next_index(longint e);
    return (e - fc.start_edge - fc.offset) / 10 + 1;
  endfunction

  function void plan(l1c_fc_source fc, longint lane_start, longint g_start, int orbit);
    this.fc = fc;
    this.lane_start = lane_start;
    this.g_start = g_start;
    this.orbit = orbit;
    if (!active) return;
    fc.l1a_mean = 100000000;
    spread = 0;
    for (int l = 0; l < l1c_lanes::Towers; l++) if (lanes[l].skew > spread) spread = lanes[l].skew;
    for (int i = 0; i < Cases; i++) begin
      l1c_resync_twice_case entry;
      entry = new(FirstOffset + i);
      cases.push_back(entry);
    end
    $display("[twice] %0d cases from crossing index %0d, latest tower lane %0d edges after the earliest",
             Cases, g_start, spread);
  endfunction

  // Last read beat B of the running schedule and first read beat K of the new one, for a window
  // that opens at w0 on the earliest lane's crossing zero
  function void switch_beats(longint w0, output longint last_old, output longint first_new);
    longint last_beat;
    longint next_beat;
    l1c_model_read_beats(last_beat, next_beat);
    last_old = w0 + 9;
    while ((last_old - next_beat) % 10 != 0) last_old++;
    first_new = w0 + spread + 4;
    while (first_new < last_old + 10) first_new += 10;
  endfunction

  function void keep_accepting(longint e);
    longint g;
    if (!accepting || (accept_until >= 0 && e > accept_until)) return;
    g = next_index(e) + 1;
    if (!fc.extra.exists(g) || !fc.extra[g][1]) begin
      fc.extra[g] = fc.extra.exists(g) ? fc.extra[g] | 4'b0010 : 4'b0010;
      last_accept = strobe_edge(g);
    end
  endfunction

  function void step(longint e, bit ready);
    l1c_resync_twice_case entry;
    longint w0;
    longint close;
    longint last_old;
    longint first_new;
    int idle;
    if (!active || finished) return;
    keep_accepting(e);
    entry = cases[current];
    case (state)
      // Start from an aligned block with readout enabled, BC0 seen and nothing pending
      0: begin
        if ((e - lane_start) / 10 < g_start || e < quiet_until || !ready || !apb.idle()) return;
        if (l1c_model_resync_end() == -2 || (l1c_model_pending() != 0 && !drain_failed) ||
            !sb.last_aligned)
          return;
        entry.failures_at_start = sb.failures();
        entry.cancels_before = l1c_model_cancels(idle);
        entry.first_txn = new(1, 'h0008, 3, $sformatf("twice case %0d first", current));
        apb.push(entry.first_txn);
        state = 1;
      end

      // Plan the second CONTROL.resync from the window of the first one
      1: begin
        if (entry.first_txn.done_edge <= 0) return;
        if (!l1c_model_window_open(w0) || w0 <= entry.first_txn.done_edge) return;
        entry.w0 = w0;
        switch_beats(w0, entry.last_old, entry.first_new);
        entry.start = entry.first_new + entry.offset;
        if (entry.start - 5 <= e) begin
          fail(e, $sformatf("case %0d: window at %0d leaves no room for a start at K %s %0d", current,
                            w0, entry.offset < 0 ? "-" : "+", entry.offset < 0 ? -entry.offset : entry.offset));
          state = 4;
          return;
        end
        entry.second_txn = new(1, 'h0008, 3, $sformatf("twice case %0d second", current));
        state = 2;
        $display("[twice] case %0d: window opened at %0d, B = %0d, K = %0d, second realignment at K %s %0d = %0d",
                 current, w0, entry.last_old, entry.first_new, entry.offset < 0 ? "-" : "+",
                 entry.offset < 0 ? -entry.offset : entry.offset, entry.start);
      end

      // Check the model's switch at the close, and write CONTROL.resync so that pready_o is
      // sampled at A - 1, with an accept on every crossing from then on
      2: begin
        if (e == entry.w0 + 16 &&
            (l1c_model_switch_waiting(close, last_old, first_new) == 0 || close != e ||
             last_old != entry.last_old || first_new != entry.first_new))
          fail(e, $sformatf("case %0d: the model's switch (close %0d, B %0d, K %0d) differs from the plan (%0d, %0d, %0d)",
                            current, close, last_old, first_new, e, entry.last_old, entry.first_new));
        if (e != entry.start - 5) return;
        if (!apb.idle()) fail(e, $sformatf("APB busy, case %0d cannot be placed", current));
        apb.push(entry.second_txn);
        accepting = 1;
        accept_until = -1;
        state = 3;
      end

      // Follow the resync to its end with STATUS reads, then keep accepting ten more crossings
      3: begin
        if (entry.second_txn.done_edge > 0 && entry.ended < 0 && e > entry.start &&
            l1c_model_resync_end() >= entry.start - 1) begin
          entry.ended = l1c_model_resync_end();
          accept_until = e + 10 * AcceptsAfterEnd;
          $display("[twice] case %0d: realignment at %0d, the resync ended at %0d", current,
                   entry.start, entry.ended);
        end
        if (e == entry.start) begin
          if (entry.second_txn.done_edge != entry.start - 1)
            fail(e, $sformatf("case %0d: CONTROL.resync ended at edge %0d, planned for %0d", current,
                              entry.second_txn.done_edge, entry.start - 1));
          if (l1c_model_cancels(idle) != entry.cancels_before)
            fail(e, $sformatf("case %0d: the model cancelled the switch at K %0d", current, entry.offset));
        end
        if (poll_txn != null && poll_txn.done_edge > 0) begin
          entry.polls++;
          poll_txn = null;
        end
        if (entry.second_txn.done_edge > 0 && poll_txn == null && apb.idle() &&
            (accept_until < 0 || e <= accept_until)) begin
          poll_txn = new(0, 'h000C, 0, "twice poll");
          apb.push(poll_txn);
        end
        if (entry.ended >= 0 && e > accept_until && apb.idle()) begin
          accepting = 0;
          state = 4;
        end
      end

      // Drain, then go on to the next case. A block that took accepts the model refused leaves
      // the model's events waiting, so the drain has a limit.
      4: begin
        if (!apb.idle() || e < last_accept + 40) return;
        if (l1c_model_pending() != 0 && e < last_accept + DrainLimit) return;
        if (l1c_model_pending() != 0) begin
          fail(e, $sformatf("case %0d: %0d events of the model still pending %0d edges after the last accept",
                            current, l1c_model_pending(), DrainLimit));
          drain_failed = 1;
        end
        if (entry.ended > entry.first_new + 10 * orbit) held++;
        if (sb.failures() == entry.failures_at_start) begin
          matched++;
          if (entry.offset == FirstOffset && entry.ended > entry.first_new + 10 * orbit) cover_bit = 1;
        end
        $display("[twice] case %0d: the resync of the realignment at K %s %0d ended %0d edges after K, %0d STATUS reads, %s",
                 current, entry.offset < 0 ? "-" : "+", entry.offset < 0 ? -entry.offset : entry.offset,
                 entry.ended - entry.first_new, entry.polls,
                 sb.pick(sb.failures() == entry.failures_at_start, "as the model gives", "unlike the model"));
        current++;
        state = 0;
        quiet_until = e + QuietEdges;
        if (current >= cases.size()) finished = 1;
      end
      default: ;
    endcase
  endfunction

  function void summary();
    if (!active) return;
    $display("[twice] %0d of %0d cases ran, %0d resyncs held past the kept switch, %0d cases equal to the model",
             current, Cases, held, matched);
    if (current < Cases || held < Cases)
      fail(-1, "every second resync must run and last until the alignment of its own realignment");
  endfunction
endclass
