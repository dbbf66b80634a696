// Pending readout events

class l1c_pending_event;
  int index;
  int number;
  longint strobe_edge;
  longint header_edge = -1;
  longint done_edge = -1;
  int hold = -1;
  bit no_data;
  bit no_record;

  // Copy edges from the model, and busy_o at the ends of the ring lifetime
  longint copy_start = -1;
  longint copy_edge = -1;
  bit [3:0] busy_ends = '0;
  bit [3:0] busy_seen = '0;

  // Start of the copy that decides the drop of this accept, and the model's decision
  longint deciding_start = -1;
  bit model_dropped = 0;
endclass

class l1c_pending_test;
  localparam int DerandEvents = 16;
  localparam int NoRecord = -1000000000;
  localparam int QuietEdges = 20;

  // Longest wait from a free derandomizer slot to the next header beat with the sink always ready
  localparam int HoldBound = 1000;

  l1c_tb_cfg cfg;
  l1c_apb_driver apb;
  l1c_fc_source fc;
  l1c_axi_sink sink;
  l1c_tower_store store;
  string test_case = "";
  bit finished = 1;
  int errors = 0;

  // Settings of the configuration file
  int latency = 128;
  int window_pre = 2;
  int window_length = 5;

  // Directed accepts by strobe edge, and their events by event number
  int accept_index[longint];
  l1c_pending_event events[int];
  l1c_pending_event order_q[$];
  int planned = 0;
  int accepts_busy = 0;

  // Sink stall, released at run time
  longint stall_from = -1;
  bit stalled = 0;
  longint release_edge = -1;
  int stall_crossings = 40000;

  // Register writes of the case and the edges they ended at
  l1c_apb_txn change_txn;
  l1c_apb_txn restore_txn;
  longint change_edge = -1;
  int step_state = 0;

  // Case actions by strobe index
  longint g_change = -1;

  // Ring lifetime at the accept of the event that waits behind a full derandomizer
  longint waiting_strobe = -1;
  longint model_set_edge = -1;
  longint busy_seen_edge = -1;
  int set_checks = 0;
  int clear_checks = 0;
  int quiet_edges = 0;

  // Results
  longint last_done_edge = -1;
  longint last_header_edge = -1;
  bit hold_failed = 0;
  int checked = 0;
  int hold_worst = 0;
  int region_after = 0;

  // Quiet edges on which the ring lifetime or the pending events set busy_o, and those on which
  // they leave it clear
  bit busy_exact = 0;
  int exact_set = 0;
  int exact_clear = 0;
  int younger_checks = 0;
  int younger_rises = 0;
  int ring_last = 0;
  bit busy_last = 0;

  // Windows older than the ring, one on an idle readout and seventeen behind a stalled sink
  int bc0_shift = 600;
  int old_spans = 0;
  int old_waits = 0;

  // Drops at the edge the copy schedule gives: the last beat of an event is held until a chosen
  // edge, which starts the copy of the event 16 places later one or two edges after an accept
  int hold_index[$];
  longint hold_target[$];
  int hold_at = 0;
  int decisive[int];
  int kept_edges = 0;
  int dropped_edges = 0;
  int drops_expected = 0;
  int drops_at_edge = 0;

  // Testbench cover events for the next edge
  bit [9:0] cover_bits = '0;

  function new(l1c_tb_cfg cfg, l1c_apb_driver apb);
    this.cfg = cfg;
    this.apb = apb;
  endfunction

  function void fail(longint e, string text);
    errors++;
    if (errors <= 20) $display("[pending] ERROR edge %0d: %s", e, text);
  endfunction

  function longint strobe_edge(longint g);
    return fc.start_edge + fc.offset + 10 * g;
  endfunction

  // Strobe index of the next strobe after edge e
  function longint next_index(longint e);
    return (e - fc.start_edge - fc.offset) / 10 + 1;
  endfunction

  function void add_accept(longint g);
    fc.extra[g] = fc.extra.exists(g) ? fc.extra[g] | 4'b0010 : 4'b0010;
    accept_index[strobe_edge(g)] = planned++;
  endfunction

  function void write(int addr, int data, string origin);
    l1c_apb_txn txn;
    txn = new(1, addr, data, origin);
    apb.push(txn);
    change_txn = txn;
  endfunction

  // Plan the case given by +PENDING_CASE= and return the crossing index at which accepts start
  function longint plan(l1c_fc_source fc, l1c_axi_sink sink, l1c_tower_store store,
                        longint g_l1a_on);
    int addr;
    int data;
    longint g;
    this.fc = fc;
    this.sink = sink;
    this.store = store;
    void'($value$plusargs("PENDING_CASE=%s", test_case));
    if (test_case == "") return g_l1a_on;
    void'($value$plusargs("STALL=%d", stall_crossings));
    for (int i = 0; i < l1c_model_apb_count(); i++) begin
      void'(l1c_model_apb_get(i, addr, data));
      if (addr == 'h0028) latency = data & 'h1FF;
      if (addr == 'h002C) begin
        window_length = data & 7;
        window_pre = (data >> 4) & 7;
      end
    end

    // Directed accepts only
    fc.l1a_mean = 100000000;
    finished = 0;
    case (test_case)
      "orbit": begin
        int target;

        // The first window covers crossings 1000 to 1004 of the 3564-crossing orbit
        target = (1000 + window_pre + latency) % store.orbit;
        g = g_l1a_on + 60;
        while (store.crossing_of(g) != target) g++;
        for (int k = 0; k < DerandEvents + 4; k++) add_accept(g + k);
        stall_from = strobe_edge(g) - 50;
        g_change   = g + DerandEvents + 10;
      end
      "region": begin
        g = g_l1a_on + 60;
        for (int k = 0; k < DerandEvents + 2; k++) add_accept(g + k);
        stall_from = strobe_edge(g) - 50;
        g_change   = g + DerandEvents + 6;
      end
      "busy_edge": begin
        // Late enough that a latency of 450 still reads crossings read after the alignment
        g = g_l1a_on + 360;
        for (int k = 0; k < DerandEvents; k++) add_accept(g + k);
        stall_from = strobe_edge(g) - 50;
        g_change   = g + DerandEvents + 2;
      end
      "long_stall": begin
        g = g_l1a_on + 60;
        for (int k = 0; k < DerandEvents + 4; k++) add_accept(g + k);
        stall_from = strobe_edge(g) - 50;
        g_change   = g + stall_crossings;
      end
      "first_record": begin
        // BC0 on the fourth strobe, accepts on the six after it, across the first record
        fc.bc0_crossing = store.crossing_of(3);
        for (g = 4; g < 10; g++) add_accept(g);
      end
      "busy_younger": begin
        // Sixteen events fill the derandomizer, a 17th waits, then a window 300 crossings back
        g = g_l1a_on + 360;
        for (int k = 0; k < DerandEvents + 1; k++) add_accept(g + k);
        stall_from = strobe_edge(g) - 50;
        g_change   = g + DerandEvents + 2;
        busy_exact = 1;
      end
      "old_accept": begin
        // BC0 late by bc0_shift crossings puts every window about 720 serials behind
        void'($value$plusargs("BC0_SHIFT=%d", bc0_shift));
        fc.bc0_crossing = bc0_shift;
        g = g_l1a_on + bc0_shift + 512 + 60;
        add_accept(g);
        for (int k = 0; k < DerandEvents + 1; k++) add_accept(g + 100 + k);
        stall_from = strobe_edge(g + 100) - 50;
        g_change   = g + 100 + DerandEvents + 100;
        busy_exact = 1;
      end
      "drop_edge": begin
        // Accepts 0 to 49 on consecutive strobes, 50 two and 51 five strobes later, 52 after
        // the release. The last beats of events 0, 1 and 2 start the copies of events 16, 17
        // and 18 at the second edge after accepts 48 and 50 (kept) and at the third after 51
        // (dropped). Accept 49 finds 32 waiting copies and is dropped as well.
        g = g_l1a_on + 60;
        for (int k = 0; k < 50; k++) add_accept(g + k);
        add_accept(g + 51);
        add_accept(g + 54);
        add_accept(g + 80);
        stall_from = strobe_edge(g) - 50;
        hold_index = '{0, 1, 2};
        hold_target = '{strobe_edge(g + 48) + 1, strobe_edge(g + 51) + 1, strobe_edge(g + 54) + 2};
        decisive[48] = 16;
        decisive[49] = 17;
        decisive[50] = 17;
        decisive[51] = 18;
        drops_expected = 2;
        g_change = g + 60;
      end
      default: fail(0, $sformatf("unknown PENDING_CASE %s", test_case));
    endcase
    $display(
        "[pending] case %s: %0d accepts planned, sink stalled from edge %0d, change at index %0d",
        test_case, planned, stall_from, g_change);
    return g_l1a_on;
  endfunction

  // Writes placed ahead of the configuration, so that readout runs before the first record
  function void first_writes();
    l1c_apb_txn txn;
    if (test_case != "first_record") return;
    txn = new(1, 'h0028, 0, "first record");
    apb.push(txn);
    txn = new(1, 'h002C, 'h01, "first record");
    apb.push(txn);
    txn = new(1, 'h0008, 1, "first record");
    apb.push(txn);
    $display("[pending] L1A_LATENCY 0, WINDOW 0x01 and readout enable written first");
  endfunction

  // A header beat first appeared on m_axis_tdata_o
  function void header_shown(longint e, int number);
    longint from;
    last_header_edge = e;
    if (!events.exists(number) || events[number].header_edge >= 0) return;
    events[number].header_edge = e;
    if (release_edge < 0 || e < release_edge) return;

    // After the release a waiting event follows the free slot without a long hold
    from = release_edge;
    if (last_done_edge > from) from = last_done_edge;
    if (events[number].strobe_edge > from) from = events[number].strobe_edge;
    events[number].hold = int'(e - from);
    if (e - from > hold_worst) hold_worst = int'(e - from);
    if (test_case == "long_stall" && e - from > HoldBound)
      fail(e, $sformatf(
           "event %0d held %0d edges after its slot was free, at most %0d allowed",
           number,
           e - from,
           HoldBound
           ));
  endfunction

  // Follow an event that the scoreboard has just compared with the model
  function void event_done(longint e, bit [255:0] header, int forms, bit matched);
    l1c_pending_event ev;
    int number;
    int behind;
    number = int'(header[23:0]);
    last_done_edge = e;
    if (!events.exists(number)) return;
    ev = events[number];
    ev.done_edge = e;
    ev.no_data = header[59];
    checked++;
    behind = l1c_model_event_behind();
    ev.no_record = behind == NoRecord;
    $display("[pending] event %0d (accept %0d) taken at edge %0d, header at %0d, %s, %s", number,
             ev.index, e, ev.header_edge, header[59] ? "without data" : "with data",
             matched ? "as the model gives" : "unlike the model");
    case (test_case)
      "orbit": begin
        if (header[59])
          fail(e, $sformatf("event %0d accepted before the orbit change sent without data", number
               ));
        if (ev.index >= DerandEvents && matched && !header[59]) cover_bits[0] = 1;
      end
      "region": begin
        int quadrant;
        int side;
        quadrant = ev.index < DerandEvents + 2 ? 1 : 2;
        side = ev.index < DerandEvents + 2 ? 1 : 0;
        if (header[97:96] != 2'(quadrant) || header[98] != 1'(side))
          fail(e, $sformatf(
               "event %0d carries quadrant %0d side %0d, REGION at its accept was quadrant %0d side %0d",
               number,
               header[97:96],
               header[98],
               quadrant,
               side
               ));
        else if (ev.index >= DerandEvents && ev.index < DerandEvents + 2 && matched)
          cover_bits[1] = 1;
        if (ev.index >= DerandEvents + 2) region_after++;
      end
      "long_stall": begin
        // Its window was overwritten long before a slot could take it
        if (ev.index >= DerandEvents && ev.index < DerandEvents + 4) begin
          if (!header[59])
            fail(e, $sformatf(
                 "event %0d, whose window was overwritten while it waited for a slot, sent with data",
                 number
                 ));
          else if (matched && ev.hold >= 0 && ev.hold <= HoldBound) cover_bits[3] = 1;
        end
      end
      "drop_edge": begin
        // A kept accept whose deciding copy started at A + 2, and the accept after one dropped
        // with its deciding copy at A + 3
        if ((ev.index == 48 || ev.index == 50) && matched && !ev.model_dropped &&
            ev.deciding_start == ev.strobe_edge + 2) begin
          kept_edges++;
          cover_bits[8] = 1;
        end
        if (ev.index == 52 && matched && order_q[51].model_dropped &&
            order_q[51].deciding_start == order_q[51].strobe_edge + 3) begin
          dropped_edges++;
          cover_bits[9] = 1;
        end
      end
      "old_accept": begin
        if (!header[59] || behind < 512)
          fail(e, $sformatf(
               "event %0d of a window %0d serials behind at its accept sent %s",
               number,
               behind,
               header[59] ? "without data" : "with data"
               ));
      end
      "first_record": begin
        if (behind == NoRecord && !header[59])
          fail(e, $sformatf("event %0d accepted before the first record sent with data", number));
        if (behind == NoRecord && header[59] && matched) cover_bits[4] = 1;
      end
      default: ;
    endcase
  endfunction

  // Run the case's steps at edge e, after the fast-command strobe and the sink of that edge
  function void step(longint e, bit busy, bit quiet, int busy_levels, bit got_l1a, int accepted);
    if (test_case == "") return;

    // Take the event number of every directed accept
    if (accept_index.exists(e)) begin
      if (!got_l1a) begin
        fail(e, $sformatf("directed accept %0d refused", accept_index[e]));
      end else begin
        l1c_pending_event ev;
        ev = new();
        ev.index = accept_index[e];
        ev.number = (accepted - 1) & 'hFF_FFFF;
        ev.strobe_edge = e;
        events[ev.number] = ev;
        order_q.push_back(ev);
        if (busy) accepts_busy++;
        if (cfg.verbose > 1)
          $display(
              "[pending] accept %0d taken at edge %0d as event %0d%s",
              ev.index,
              e,
              ev.number,
              busy ? " while busy" : ""
          );
      end
    end

    if (stall_from >= 0 && e + 1 == stall_from) stalled = 1;
    case (test_case)
      "orbit": orbit_step(e);
      "region": region_step(e);
      "busy_edge": busy_edge_step(e, busy);
      "long_stall": long_stall_step(e, quiet, busy_levels);
      "first_record": if (checked == planned) finished = 1;
      "busy_younger": busy_younger_step(e);
      "old_accept": old_accept_step(e, busy);
      "drop_edge": drop_edge_step(e);
      default: ;
    endcase
    if (busy_exact) quiet_edges = quiet ? quiet_edges + 1 : 0;
    if (stalled) sink.ready = 0;
  endfunction

  // Count the quiet edges by the causes of busy_o that check_busy has just compared, and the
  // rises for a window behind an older event not yet copied
  function void busy_count(longint e, bit busy, int causes);
    int ring;
    if (!busy_exact) return;
    ring = causes[1];
    if (quiet_edges > QuietEdges) begin
      if (causes[1:0] != 0) exact_set++;
      else exact_clear++;
      if (ring == 1 && l1c_model_busy_ring_younger()) begin
        younger_checks++;
        if (ring_last == 0 && busy && !busy_last) begin
          younger_rises++;
          cover_bits[5] = 1;
          $display(
              "[pending] busy_o rose at edge %0d for a window behind an older event not yet copied",
              e);
        end
      end
    end
    ring_last = ring;
    busy_last = busy;
  endfunction

  // After the derandomizer is full and a 17th event waits, L1A_LATENCY goes to 300 and one more
  // accept comes, whose window crosses 384 serials while the older event is still short of it
  function void busy_younger_step(longint e);
    if (change_due(e)) begin
      write('h0008, 0, "readout disable");
      write('h0028, 300, "latency change");
      write('h0008, 1, "readout enable");
      $display("[pending] L1A_LATENCY 300 written with readout disabled from edge %0d", e);
    end
    if (step_state == 0 && change_txn != null && change_txn.done_edge > 0) begin
      longint g;
      g = next_index(e) + 12;
      add_accept(g);
      waiting_strobe = strobe_edge(g);
      step_state = 1;
      $display("[pending] accept 17 placed at edge %0d", waiting_strobe);
    end
    if (step_state == 1 && stalled && e == waiting_strobe + 1500) begin
      stalled = 0;
      release_edge = e + 1;
      $display("[pending] sink released from edge %0d", release_edge);
    end
    if (checked == planned && release_edge >= 0) finished = 1;
  endfunction

  // Note busy_o at the ends of the ring lifetime of each old window
  function void old_accept_step(longint e, bit busy);
    longint ends[4];
    foreach (order_q[i]) begin
      l1c_pending_event ev;
      ev = order_q[i];
      // An event without data can be taken at G + 4, before this step of the edge
      if (ev.done_edge >= 0 && (ev.copy_edge < 0 || e > ev.copy_edge + 4)) continue;
      if (ev.copy_edge < 0) void'(l1c_model_pending_copy(ev.number, ev.copy_start, ev.copy_edge));
      ends = '{ev.strobe_edge + 13, ev.strobe_edge + 14, ev.copy_edge + 3, ev.copy_edge + 4};
      for (int k = 0; k < 4; k++)
      if ((k < 2 || ev.copy_edge >= 0) && e == ends[k]) begin
        ev.busy_ends[k] = 1;
        ev.busy_seen[k] = busy;
      end
      if (ev.copy_edge < 0 || e != ev.copy_edge + 4) continue;

      // The idle one sets busy exactly from A + 14 through G + 3, the waiting one through its G + 3
      if (ev.index == 0 && ev.busy_ends == 4'b1111 && ev.busy_seen == 4'b0110) begin
        old_spans++;
        cover_bits[6] = 1;
      end
      if (ev.index == DerandEvents + 1 && ev.copy_start > ev.strobe_edge + 1000 &&
          ev.busy_ends[3:2] == 2'b11 && ev.busy_seen[3:2] == 2'b01) begin
        old_waits++;
        cover_bits[7] = 1;
      end
      $display(
          "[pending] old window of accept %0d: strobe %0d, copy from %0d to %0d, busy_o %b at A + 13, A + 14, G + 3, G + 4",
          ev.index, ev.strobe_edge, ev.copy_start, ev.copy_edge, {
          ev.busy_seen[0], ev.busy_seen[1], ev.busy_seen[2], ev.busy_seen[3]});
    end
    if (stalled && g_change >= 0 && e == strobe_edge(g_change)) begin
      stalled = 0;
      release_edge = e + 1;
      $display("[pending] sink released from edge %0d", release_edge);
    end
    if (checked == planned && release_edge >= 0) finished = 1;
  endfunction

  // Take every beat of the event on the sink but its last, which is taken at target
  function void hold_last(longint e, longint target);
    int taken;
    int total;
    taken = sink.beats_q.size();
    if (taken == 0) begin
      sink.ready = 1;
    end else begin
      total = sink.beats_q[0][59] ? 1 : 1 + 6 * int'(sink.beats_q[0][58:56]);
      sink.ready = taken < total - 1 || e + 1 == target;
    end
  endfunction

  function void drop_edge_step(longint e);
    // Last beats at the chosen edges, then the release
    if (sink.event_done && hold_at < hold_index.size() &&
        events.exists(int'(sink.event_q[0][23:0])) &&
        events[int'(sink.event_q[0][23:0])].index == hold_index[hold_at]) begin
      if (e != hold_target[hold_at])
        fail(e, $sformatf(
             "last beat of event %0d taken at edge %0d, planned for %0d",
             hold_index[hold_at],
             e,
             hold_target[hold_at]
             ));
      hold_at++;
    end
    if (e + 1 < stall_from) begin
    end else if (hold_at < hold_index.size() && e + 1 >= hold_target[hold_at] - 80) begin
      stalled = 0;
      hold_last(e, hold_target[hold_at]);
    end else if (hold_at < hold_index.size()) begin
      sink.ready = 0;
    end else if (release_edge < 0) begin
      release_edge = e + 1;
      $display("[pending] sink released from edge %0d", release_edge);
    end

    // At the third edge after accepts 48 to 51, the copy that decides the drop and the drop
    foreach (order_q[i]) begin
      l1c_pending_event ev;
      l1c_pending_event deciding;
      longint start;
      longint copy;
      bit dropped;
      ev = order_q[i];
      if (!decisive.exists(ev.index) || e != ev.strobe_edge + 3) continue;
      deciding = order_q[decisive[ev.index]];
      void'(l1c_model_pending_copy(deciding.number, start, copy));
      dropped = l1c_model_accepts_dropped() > drops_at_edge;
      ev.deciding_start = start;
      ev.model_dropped = dropped;
      $display(
          "[pending] accept %0d at edge %0d: copy of accept %0d started at %0d, %s by the model",
          ev.index, ev.strobe_edge, deciding.index, start, dropped ? "dropped" : "kept");
    end
    drops_at_edge = l1c_model_accepts_dropped();
    if (checked == planned - drops_expected && release_edge >= 0) finished = 1;
  endfunction

  // Disable readout and write the setting once the strobe index is reached
  function bit change_due(longint e);
    return g_change >= 0 && e == strobe_edge(g_change) + 5;
  endfunction

  // Release the sink 20 edges after the change has ended
  function void release_after_change(longint e);
    if (change_edge < 0 && change_txn != null && change_txn.done_edge > 0) begin
      change_edge = change_txn.done_edge;
      if (change_txn.slverr)
        fail(e, $sformatf("the %s write ended with PSLVERR", change_txn.origin));
    end
    if (stalled && change_edge >= 0 && e == change_edge + 20) begin
      stalled = 0;
      release_edge = e + 1;
      $display("[pending] sink released from edge %0d, %0d edges after the write", release_edge,
               release_edge - change_edge);
    end
  endfunction

  function void orbit_step(longint e);
    if (change_due(e)) begin
      write('h0008, 0, "readout disable");
      write('h0014, 200, "orbit change");
      $display("[pending] readout disabled and ORBIT_LENGTH 200 written from edge %0d", e);
    end
    release_after_change(e);

    // Restore the orbit length and readout once every event is out
    if (step_state == 0 && checked == planned) begin
      write('h0014, store.orbit, "orbit restore");
      write('h0008, 1, "readout enable");
      restore_txn = change_txn;
      step_state  = 1;
    end
    if (step_state == 1 && restore_txn.done_edge > 0) finished = 1;
  endfunction

  // Ten crossings after the write just ended
  function bit settled(longint e);
    return change_txn.done_edge > 0 && e >= change_txn.done_edge + 100;
  endfunction

  // A write pushed now ends on a strobe edge, five edges before a read beat, so that every
  // LANE_MASK write applies from that crossing with two edges to spare
  function bit write_on_strobe(longint e);
    return apb.idle() && (e + 4 - fc.start_edge - fc.offset) % 10 == 0;
  endfunction

  // Every lane is masked while REGION changes, so that the crossings in flight carry no tower
  // and no frame depends on the edge at which the new region reaches the trigger path
  function void region_step(longint e);
    case (step_state)
      0:
      if (change_due(e)) begin
        write('h0008, 0, "readout disable");
        step_state = 1;
      end
      1:
      if (change_txn.done_edge > 0 && write_on_strobe(e)) begin
        write('h001C, l1c_lanes::lane_mask('hFF_FFFF), "region mask");
        step_state = 2;
      end
      2:
      if (settled(e)) begin
        write('h0010, 'h2, "region change");
        change_edge = e;
        step_state  = 3;
        $display("[pending] readout disabled and REGION quadrant 2, side 0 written from edge %0d",
                 e);
      end
      3:
      if (settled(e) && write_on_strobe(e)) begin
        write('h001C, l1c_lanes::lane_mask(0), "region mask");
        step_state = 4;
      end
      4:
      if (change_txn.done_edge > 0 && e == change_txn.done_edge + 20) begin
        stalled = 0;
        release_edge = e + 1;
        step_state = 5;
        $display("[pending] sink released from edge %0d", release_edge);
      end

      // Enable readout again and accept twice with the new region
      5:
      if (checked == DerandEvents + 2) begin
        write('h0008, 1, "readout enable");
        step_state = 6;
      end
      6:
      if (settled(e)) begin
        add_accept(next_index(e) + 2);
        add_accept(next_index(e) + 7);
        step_state = 7;
      end
      default: if (checked == planned) finished = 1;
    endcase
  endfunction

  // Sixteen events fill the derandomizer, then the latency is raised and one more accept comes
  function void busy_edge_step(longint e, bit busy);
    int ring;
    if (change_due(e)) begin
      write('h0008, 0, "readout disable");
      write('h0028, 450, "latency change");
      write('h0008, 1, "readout enable");
      $display("[pending] L1A_LATENCY 450 written with readout disabled from edge %0d", e);
    end
    if (step_state == 0 && change_txn != null && change_txn.done_edge > 0) begin
      longint g;
      g = next_index(e) + 12;
      add_accept(g);
      waiting_strobe = strobe_edge(g);
      step_state = 1;
      $display("[pending] accept 17 placed at edge %0d", waiting_strobe);
    end
    if (waiting_strobe < 0 || e < waiting_strobe) return;
    if (e == waiting_strobe && busy)
      fail(e, "busy_o set at the strobe of accept 17, so the case cannot be checked");
    if (busy && busy_seen_edge < 0) begin
      busy_seen_edge = e;
      $display(
          "[pending] busy_o first seen set at edge %0d, %0d edges after the strobe of accept 17",
          e, e - waiting_strobe);
    end

    // Edges from the later of the two specified edges on which the ring lifetime sets busy
    ring = l1c_model_busy_ring(e);
    if (ring == 1 && model_set_edge < 0) begin
      model_set_edge = e;
      $display("[pending] the ring lifetime requires busy from edge %0d, %0d after the strobe", e,
               e - waiting_strobe);
      if (e != waiting_strobe + 14)
        fail(e, $sformatf(
             "busy is required from %0d edges after the strobe, the case needs 14",
             e - waiting_strobe
             ));
    end
    if (ring == 1) begin
      set_checks++;
      if (busy && e == waiting_strobe + 14) cover_bits[2] = 1;
    end
    if (stalled && e == waiting_strobe + 300) begin
      stalled = 0;
      release_edge = e + 1;
      $display("[pending] sink released from edge %0d", release_edge);
    end
    if (checked == planned && release_edge >= 0) finished = 1;
  endfunction

  // Twenty accepts behind a sink stalled for many orbits, then four fresh ones
  function void long_stall_step(longint e, bit quiet, int busy_levels);
    int ring;
    bit level_clear;
    if (change_due(e)) begin
      stalled = 0;
      release_edge = e + 1;
      sink.ready_percent = 100;
      for (int k = 0; k < 4; k++) add_accept(next_index(e) + 5 + 5 * k);
      $display("[pending] sink released from edge %0d after %0d crossings, ready on every edge",
               release_edge, stall_crossings);
    end

    // Edges on which the ring lifetime sets busy, and quiet edges after the release on which
    // nothing does
    ring = l1c_model_busy_ring(e);
    quiet_edges = quiet ? quiet_edges + 1 : 0;
    level_clear = l1c_model_pending() < (busy_levels & 'h3F);
    if (ring == 1) set_checks++;
    else if (ring == 0 && quiet_edges > QuietEdges && level_clear && release_edge >= 0)
      clear_checks++;

    // An event held back past the bound may never come, so end the case there
    if (release_edge >= 0 && !hold_failed && checked < planned && last_header_edge <= last_done_edge &&
        e - (last_done_edge > release_edge ? last_done_edge : release_edge) > HoldBound) begin
      hold_failed = 1;
      finished = 1;
      fail(e, $sformatf(
           "no header beat within %0d edges after the last beat taken at edge %0d, %0d of %0d events out",
           HoldBound,
           last_done_edge,
           checked,
           planned
           ));
    end
    if (checked == planned && release_edge >= 0) finished = 1;
  endfunction

  // Stimulus the case needs
  function int require_errors();
    int total;
    total = 0;
    if (test_case == "") return 0;
    if (checked != planned - drops_expected || planned == 0) begin
      total++;
      $display("[pending] ERROR: %0d of %0d directed events taken, %0d drops planned", checked,
               planned, drops_expected);
    end
    if (busy_exact && (exact_set == 0 || exact_clear == 0)) begin
      total++;
      $display("[pending] ERROR: busy_o checked set on %0d and clear on %0d edges, both needed",
               exact_set, exact_clear);
    end
    if (test_case == "busy_younger" && younger_rises == 0) begin
      total++;
      $display(
          "[pending] ERROR: busy_o never rose for a window behind an older event not yet copied");
    end
    if (test_case == "old_accept" && (old_spans != 1 || old_waits != 1)) begin
      total++;
      $display(
          "[pending] ERROR: %0d idle old windows with busy over exactly A + 14 to G + 3 and %0d waiting ones through G + 3, 1 and 1 needed",
          old_spans, old_waits);
    end
    if (test_case == "drop_edge" && (kept_edges != 2 || dropped_edges != 1 ||
        l1c_model_accepts_dropped() != drops_expected)) begin
      total++;
      $display(
          "[pending] ERROR: %0d accepts kept with the deciding copy at A + 2 and %0d dropped with it at A + 3, 2 and 1 needed, %0d drops",
          kept_edges, dropped_edges, l1c_model_accepts_dropped());
    end
    if (test_case == "busy_edge" && (set_checks == 0 || accepts_busy > 0)) begin
      total++;
      $display(
          "[pending] ERROR: busy checked set on %0d edges, %0d accepts taken while busy, at least 1 and none needed",
          set_checks, accepts_busy);
    end
    if (test_case == "long_stall" && (set_checks == 0 || clear_checks == 0)) begin
      total++;
      $display("[pending] ERROR: busy checked set on %0d and clear on %0d edges, both needed",
               set_checks, clear_checks);
    end
    if (test_case == "region" && region_after != 2) begin
      total++;
      $display("[pending] ERROR: %0d events checked with the new region, 2 needed", region_after);
    end
    if (test_case == "first_record") begin
      int without_data;
      without_data = 0;
      foreach (order_q[i]) if (order_q[i].no_record) without_data++;
      if (without_data == 0 || without_data == planned) begin
        total++;
        $display(
            "[pending] ERROR: %0d of %0d accepts found no record, the accepts must straddle the first record",
            without_data, planned);
      end
    end
    return total;
  endfunction

  function void summary();
    if (test_case == "") return;
    $display(
        "[pending] case %s: %0d of %0d directed events taken, %0d accepts while busy, errors %0d",
        test_case, checked, planned, accepts_busy, errors);
    if (release_edge >= 0)
      $display(
          "[pending] sink released at edge %0d, longest wait for a header after a free slot %0d edges",
          release_edge,
          hold_worst
      );
    if (waiting_strobe >= 0)
      $display(
          "[pending] accept 17 strobe at edge %0d, busy required from %0d, first seen set at %0d",
          waiting_strobe,
          model_set_edge,
          busy_seen_edge
      );
    if (set_checks + clear_checks > 0)
      $display(
          "[pending] busy from the ring lifetime: %0d edges checked set, %0d checked clear",
          set_checks,
          clear_checks
      );
    if (busy_exact)
      $display(
          "[pending] busy_o against the model: %0d edges set, %0d clear, %0d set by a window behind an older one not yet copied, %0d rises there",
          exact_set, exact_clear, younger_checks, younger_rises);
  endfunction
endclass
