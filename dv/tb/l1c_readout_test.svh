// Readout cases

class l1c_readout_test;
  localparam int RingDepth = 512;
  localparam int NoRecord = -1000000000;
  localparam int Accepts = 20;
  localparam int QuietEdges = 20;

  l1c_tb_cfg cfg;
  string test_case = "";
  int errors = 0;
  bit finished = 1;

  // Old windows: BC0 comes at this crossing of the lanes, so the local crossing counter lags
  // them and every window lies farther behind the latest record than the ring holds
  int bc0_shift = 600;
  int old_events = 0;
  int old_nodata = 0;
  int behind_least = -1;
  int behind_most = -1;

  // Ring lifetime: bursts of accepts into a stalled sink, one stall length per round
  int stalls[4] = '{250, 120, 400, 100};
  longint stall_from[4];
  longint stall_to[4];
  longint lifetime_end = -1;
  l1c_axi_sink sink;

  // Overwritten windows: the first burst fills the derandomizer, the second waits behind it until
  // its windows are overwritten, and the third is taken before the release
  localparam int FirstBurst = 16;
  localparam int SecondBurst = 8;
  localparam int SerialWrap = 65536;
  int overwrite_wait = 50;
  int overwrite_slack = 0;
  bit overwrite_sides = 0;
  int third_burst = 7;
  longint stall_start = -1;
  longint realign_g = -1;
  longint second_g = -1;
  longint release_edge = -1;
  int busy_low_edges = 0;
  int drip_event = 0;
  int taken_beats = 0;
  int event_beats = 0;
  longint drip_target = -1;
  longint waits_longest = 0;
  int waited_nodata = 0;
  int near_slot = 0;
  int past_wrap = 0;
  int overwritten_data = 0;
  int shown_data = 0;
  int copied_before = 0;
  int copied_at = 0;
  l1c_fc_source fc;
  l1c_fc_ref fc_ref;

  // Edges on which the ring lifetime sets busy_o, and quiet edges on which nothing sets it
  bit busy_checks = 0;
  int quiet_edges = 0;
  int pending_peak = 0;
  int ring_last = -1;
  int set_checks = 0;
  int clear_checks = 0;
  int releases = 0;

  // Testbench cover events for the next edge
  bit [9:0] cover_bits = '0;

  function new(l1c_tb_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void fail(longint e, string text);
    errors++;
    if (errors <= 20) $display("[readout] ERROR edge %0d: %s", e, text);
  endfunction

  // Plan the case given by +READOUT_CASE= and return the crossing index at which accepts start
  function longint plan(l1c_fc_source fc, l1c_axi_sink sink, longint g_l1a_on);
    longint g;
    this.sink = sink;
    this.fc   = fc;
    void'($value$plusargs("READOUT_CASE=%s", test_case));
    case (test_case)
      "": ;
      "old": begin
        void'($value$plusargs("BC0_SHIFT=%d", bc0_shift));
        fc.bc0_crossing = bc0_shift;
        g_l1a_on += bc0_shift + RingDepth;
        busy_checks = 1;
        $display(
            "[readout] BC0 at lane crossing %0d, so windows lie about %0d crossings further back",
            bc0_shift, bc0_shift);
      end
      "lifetime": begin
        // Directed accepts only, spaced by the window length
        fc.l1a_mean = 100000000;
        busy_checks = 1;
        finished = 0;
        g = g_l1a_on + 20;
        foreach (stalls[r]) begin
          for (int k = 0; k < Accepts; k++) fc.extra[g+k*cfg.window] = 4'b0010;
          stall_from[r] = fc.start_edge + fc.offset + 10 * g - 50;
          stall_to[r]   = fc.start_edge + fc.offset + 10 * (g + stalls[r]);
          $display(
              "[readout] round %0d: %0d accepts from crossing index %0d, sink stalled from edge %0d to %0d",
              r, Accepts, g, stall_from[r], stall_to[r]);
          g += Accepts * cfg.window + stalls[r] + 250;
        end
        lifetime_end = fc.start_edge + fc.offset + 10 * g;
      end
      "overwrite": begin
        void'($value$plusargs("OVERWRITE_WAIT=%d", overwrite_wait));
        void'($value$plusargs("OVERWRITE_SLACK=%d", overwrite_slack));
        void'($value$plusargs("THIRD_BURST=%d", third_burst));
        overwrite_sides = $test$plusargs("OVERWRITE_SIDES=1");
        if (overwrite_sides && overwrite_slack == 0) overwrite_slack = 1;
        fc.l1a_mean = 100000000;
        busy_checks = 1;
        finished = 0;
        plan_overwrite(g_l1a_on);
      end
      default: fail(0, $sformatf("unknown READOUT_CASE %s", test_case));
    endcase
    if (test_case != "") $display("[readout] case %s", test_case);
    return g_l1a_on;
  endfunction

  // Place the first burst and the BC0 that moves the windows of the later bursts
  function void plan_overwrite(longint g_l1a_on);
    longint g;
    string  ending;
    if (overwrite_slack > 0) begin
      // Young first windows, then a BC0 at lane crossing 150 that moves the next windows 150 back
      realign_g = g_l1a_on + 100;
      while (fc.store.crossing_of(realign_g) != 150) realign_g++;
      third_burst = 0;
    end else begin
      // Windows older than the ring from a BC0 600 crossings late, then one at lane crossing zero
      fc.bc0_crossing = 600;
      realign_g = g_l1a_on + 800;
      while (fc.store.crossing_of(realign_g) != 0) realign_g++;
    end
    g = realign_g - 5 * FirstBurst - 10;
    for (int k = 0; k < FirstBurst; k++) fc.extra[g+5*k] = 4'b0010;
    fc.extra[realign_g] = 4'b0001;
    stall_start = fc.start_edge + fc.offset + 10 * g - 50;
    if (overwrite_slack > 0) plan_second(realign_g + 5);
    if (overwrite_sides)
      ending = "each copy edge placed one edge before or at an overwrite";
    else if (overwrite_slack > 0)
      ending = $sformatf("each slot freed 1 to %0d edges after an overwrite", overwrite_slack);
    else ending = $sformatf("release %0d crossings after the last overwrite", overwrite_wait);
    $display(
        "[readout] overwrite case: %0d accepts from crossing index %0d, BC0 at index %0d, sink stalled from edge %0d, %s",
        FirstBurst, g, realign_g, stall_start, ending);
  endfunction

  // Accepts of the second burst from crossing index g, and of the third 150 crossings later
  function void plan_second(longint g);
    int spacing;
    spacing  = overwrite_slack > 0 ? 10 : 5;
    second_g = g;
    for (int k = 0; k < SecondBurst; k++) fc.extra[g+spacing*k] = 4'b0010;
    for (int k = 0; k < third_burst; k++) fc.extra[g+150+5*k] = 4'b0010;
    $display("[readout] second burst of %0d accepts from crossing index %0d, third of %0d from %0d",
             SecondBurst, g, third_burst, g + 150);
  endfunction

  // Drive the sink and place the second burst
  function void overwrite_step(longint e, bit busy, bit tvalid, bit [255:0] tdata);
    longint index;
    longint over;
    int last_waiting;
    if (stall_start < 0 || e + 1 < stall_start) return;
    index = (e - fc.start_edge - fc.offset) / 10;

    // Take the second burst once the windows older than the ring no longer hold busy
    busy_low_edges = busy ? 0 : busy_low_edges + 1;
    if (second_g < 0 && index > realign_g + 2 && busy_low_edges >= QuietEdges)
      plan_second(index + 3);
    if (second_g < 0 && index > realign_g + 300) begin
      fail(e, "busy held by the windows older than the ring, so the second burst has no slot");
      second_g = index;
      release_edge = e;
    end

    // Stall, then free one slot at a time after each overwrite or all after the last one
    last_waiting = FirstBurst + SecondBurst - 1;
    if (overwrite_slack > 0) begin
      if (drip_event < SecondBurst) drip_step(e, tvalid, tdata);
      else sink.ready = 1;
    end else begin
      if (release_edge < 0 && second_g >= 0) begin
        over = l1c_model_window_overwrite(last_waiting);
        if (over >= 0) begin
          release_edge = over + 10 * longint'(overwrite_wait);
          $display("[readout] event %0d overwritten at edge %0d, sink released at edge %0d",
                   last_waiting, over, release_edge);
        end
      end
      sink.ready = release_edge >= 0 && e + 1 >= release_edge;
    end
    if (release_edge >= 0 && e > release_edge + 2000 && l1c_model_pending() == 0) finished = 1;
  endfunction

  // Take every beat of event drip_event except its last, which waits for its slot's edge. A last
  // beat at the overwrite less the window length less 3 starts the copy of the waiting event so that
  // its last read falls one edge before the overwrite, and one edge later moves it onto the overwrite.
  function void drip_step(longint e, bit tvalid, bit [255:0] tdata);
    longint over;
    taken_beats = sink.beats_q.size();
    if (taken_beats == 0 && tvalid) event_beats = tdata[59] ? 1 : 1 + 6 * int'(tdata[58:56]);
    if (drip_target < 0) begin
      over = l1c_model_window_overwrite(FirstBurst + drip_event);
      if (over >= 0 && overwrite_sides) drip_target = over - cfg.window - 3 + drip_event % 2;
      else if (over >= 0) drip_target = over + 1 + drip_event % overwrite_slack;
    end
    if (sink.event_done) begin
      drip_event++;
      drip_target = -1;
      taken_beats = 0;
      event_beats = 0;
      if (drip_event == SecondBurst) release_edge = e;
      sink.ready = 0;
      return;
    end
    if (event_beats == 0) sink.ready = 0;
    else if (taken_beats < event_beats - 1) sink.ready = 1;
    else sink.ready = drip_target >= 0 && e + 1 == drip_target;
    if (drip_target >= 0 && e + 1 > drip_target && taken_beats == event_beats - 1) sink.ready = 1;
  endfunction

  // Windows older than the ring and stalled windows raise busy until they are copied
  function bit raises_busy();
    return test_case != "";
  endfunction

  function void reset();
    quiet_edges  = 0;
    pending_peak = 0;
    ring_last    = -1;
  endfunction

  // Follow an event that the scoreboard has just compared with the model
  function void event_done(longint e, bit [255:0] header, int forms);
    int behind;
    longint copy_start;
    longint copy_edge;
    longint over;
    longint header_edge;
    bit overwritten;
    behind = l1c_model_event_behind();
    overwritten = l1c_model_event_copy_edges(copy_start, copy_edge, over, header_edge) && over <= e;

    // Windows overwritten after their accept, in the form that the copy edge fixes
    if (overwritten && behind < RingDepth && copy_edge >= 0) begin
      if (forms == 2 && header[59]) begin
        cover_bits[2] = 1;
        if (over == copy_edge) begin
          copied_at++;
          cover_bits[9] = 1;
        end
        if (over < copy_start) begin
          waited_nodata++;
          cover_bits[5] = 1;
          if (copy_start - over <= 4) begin
            near_slot++;
            cover_bits[6] = 1;
          end
          if (e - over >= 10 * longint'(SerialWrap - RingDepth)) begin
            past_wrap++;
            cover_bits[7] = 1;
          end
          if (e - over > waits_longest) waits_longest = e - over;
        end
        if (cfg.verbose > 0 || test_case == "overwrite")
          $display(
              "[readout] event %0d without data: overwritten at edge %0d, copy from %0d to %0d, taken at %0d",
              header[23:0], over, copy_start, copy_edge, e);
      end else if (forms == 1 && !header[59]) begin
        overwritten_data++;
        if (over < header_edge) cover_bits[1] = 1;
        if (over == copy_edge + 1) begin
          copied_before++;
          cover_bits[8] = 1;
        end
        if (cfg.verbose > 0 || test_case == "overwrite")
          $display(
              "[readout] event %0d with data: overwritten at edge %0d, copy from %0d to %0d, header at %0d, taken at %0d",
              header[23:0], over, copy_start, copy_edge, header_edge, e);
      end
    end else if (forms == 1 && !header[59]) begin
      shown_data++;
    end
    if (behind == NoRecord || behind < RingDepth) return;
    old_events++;
    if (behind_least < 0 || behind < behind_least) behind_least = behind;
    if (behind > behind_most) behind_most = behind;

    // The first record was overwritten before the accept, so no copy time can find it
    if (header[59]) begin
      old_nodata++;
      cover_bits[0] = 1;
    end else begin
      fail(e, $sformatf(
           "event %0d of a window %0d serials behind the ring sent with data", header[23:0], behind
           ));
    end
  endfunction

  // Stall the sink for the directed rounds, and count the quiet edges
  function void step(longint e, bit busy, bit quiet, bit tvalid, bit [255:0] tdata);
    int pending;
    foreach (stall_from[r]) if (e + 1 >= stall_from[r] && e + 1 < stall_to[r]) sink.ready = 0;
    if (test_case == "overwrite") overwrite_step(e, busy, tvalid, tdata);
    if (lifetime_end >= 0 && e >= lifetime_end) finished = 1;
    if (!busy_checks) return;
    pending = l1c_model_pending();
    if (pending > pending_peak) pending_peak = pending;
    quiet_edges = quiet ? quiet_edges + 1 : 0;
  endfunction

  // Count the edges set by the ring lifetime and the releases, from the causes of busy_o that
  // check_busy has just compared
  function void busy_count(bit busy, int causes);
    int ring;
    if (!busy_checks) return;
    ring = causes[1];
    if (ring == 1) begin
      set_checks++;
      if (busy) cover_bits[3] = 1;
    end else if (quiet_edges > QuietEdges && !causes[0]) begin
      clear_checks++;
      if (!busy && ring_last != 0) begin
        releases++;
        cover_bits[4] = 1;
      end
    end
    ring_last = ring;
  endfunction

  // Stimulus the case needs
  function int require_errors();
    int total;
    total = 0;
    if (test_case == "old" && (old_events < 20 || releases == 0)) begin
      total++;
      $display(
          "[readout] ERROR: %0d events of windows older than the ring and %0d busy releases checked, 20 and 1 needed",
          old_events, releases);
    end
    if (test_case == "overwrite" && ((!overwrite_sides && waited_nodata < SecondBurst) ||
        (overwrite_sides && (copied_before < SecondBurst / 2 || copied_at < SecondBurst / 2)) ||
        (overwrite_slack > 0 && !overwrite_sides && near_slot < SecondBurst) ||
        (overwrite_wait >= SerialWrap - RingDepth && past_wrap < SecondBurst) ||
        shown_data + overwritten_data < (overwrite_slack > 0 ? FirstBurst : third_burst) ||
        fc_ref.accepted_busy > 0)) begin
      total++;
      $display(
          "[readout] ERROR: %0d waiting windows overwritten without data, %0d within 4 edges of their copy start, %0d past the serial wrap, %0d copied one edge before their overwrite and %0d at it, %0d with data, %0d accepts while busy",
          waited_nodata, near_slot, past_wrap, copied_before, copied_at,
          shown_data + overwritten_data, fc_ref.accepted_busy);
    end
    if (test_case == "lifetime" && (set_checks == 0 || releases < 4)) begin
      total++;
      $display(
          "[readout] ERROR: busy checked set on %0d edges and released %0d times, at least 1 and 4 needed",
          set_checks, releases);
    end
    return total;
  endfunction

  function void summary();
    if (test_case == "") return;
    $display(
        "[readout] windows overwritten after their accept: %0d without data before their copy started (%0d within 4 edges, %0d past the serial wrap, longest wait %0d edges), %0d with data, %0d copied one edge before the overwrite, %0d at it",
        waited_nodata, near_slot, past_wrap, waits_longest, overwritten_data, copied_before,
        copied_at);
    $display(
        "[readout] windows older than the ring: %0d events, %0d without data, %0d to %0d serials behind",
        old_events, old_nodata, behind_least, behind_most);
    $display(
        "[readout] busy from the ring lifetime: %0d edges checked set, %0d checked clear, %0d releases, at most %0d pending, errors %0d",
        set_checks, clear_checks, releases, pending_peak, errors);
  endfunction
endclass
