// Testbench environment and scenes

class l1c_env extends l1c_env_base;

  function new(virtual l1c_tb_if vif, l1c_tb_cfg cfg);
    super.new(vif, cfg);
  endfunction

  function void build();
    int shuffle[24];
    int drop;
    int wrong;
    int late;
    int guard;
    int strays;
    setup_model();

    // Free-running read beats fall two edges after every crossing-zero window closes, so that a
    // resync there finds the old schedule still reading its last crossing
    if (cfg.scene == "cancel") begin
      r0 = 13;
      cancel_idle = $test$plusargs("CANCEL_IDLE=1");
      cancels_wanted = cancel_idle ? 1 : 2;
      void'($value$plusargs("CANCELS=%d", cancels_wanted));
    end
    status_edges = $test$plusargs("STATUS_EDGES=1");
    void'($value$plusargs("STATUS_REACH=%d", status_reach));
    end_accepts = $test$plusargs("END_ACCEPTS=1");
    void'($value$plusargs("RESYNC_CASE=%s", resync_case));
    void'($value$plusargs("RESET_EDGES=%d", reset_edges));
    if (reset_edges < 1) reset_edges = 1;
    reset_after_switch = $test$plusargs("RESET_AFTER_SWITCH=1");

    // Place crossing zero after the configuration and the lock wait, or for the free-count cases
    // so that the first case runs from the reset of the run
    guard = 10 + 4 * (list_addr.size() + 6) + 400;
    if (cfg.scene == "links") guard += 10 * lock_timeout + 600;
    g_zero = (r0 + guard - LaneStart) / 10;
    free_count = new(cfg.scene == "free_count", cfg.orbit, LaneStart);
    if (free_count.active) r0 = free_count.first_r0(g_zero);
    store = new(cfg.orbit, int'((longint'(cfg.orbit) - g_zero % cfg.orbit) % cfg.orbit));
    g_l1a_on = g_zero + l1a_latency + 12;

    // Lanes with random skew, the extremes always present
    for (int l = 0; l < 24; l++) begin
      lanes[l] = new(l, store);
      lanes[l].start_edge = LaneStart;
      lanes[l].skew = cfg.skew > 0 ? rng.below(cfg.skew + 1) : 0;
    end
    for (int l = 0; l < 24; l++) shuffle[l] = l;
    for (int l = 23; l > 0; l--) begin
      int j;
      int t;
      j = rng.below(l + 1);
      t = shuffle[l];
      shuffle[l] = shuffle[j];
      shuffle[j] = t;
    end
    lanes[shuffle[0]].skew = 0;
    lanes[shuffle[1]].skew = cfg.skew;
    if (cfg.skew_all >= 0) for (int l = 0; l < l1c_lanes::Towers; l++) lanes[l].skew = cfg.skew_all;

    // Timing lanes, silent unless the test sends them, with skews of their own stream so that
    // the tower lanes keep theirs
    timing_rng = new(longint'(cfg.seed) * 6151 + 29);
    for (int l = l1c_lanes::Towers; l < l1c_lanes::All; l++) begin
      lanes[l] = new(l, store);
      lanes[l].start_edge = LaneStart;
      lanes[l].silent = !cfg.timing;
      if (cfg.timing)
        lanes[l].skew = cfg.timing_skew >= 0 ? cfg.timing_skew :
            cfg.skew > 0 ? timing_rng.below(cfg.skew + 1) : 0;
      if (cfg.timing && cfg.timing_skews[l-l1c_lanes::Towers] >= 0)
        lanes[l].skew = cfg.timing_skews[l-l1c_lanes::Towers];
    end

    // Give the lock wait cases a lane on every phase of the crossing
    if (cfg.scene == "lock_wait") for (int l = 0; l < 24; l++) lanes[l].skew = l % (cfg.skew + 1);
    if ($value$plusargs("ZERO_AFTER_WAIT=%d", zero_after_wait)) place_zero_after_wait();

    fc = new(store, rng);
    fc.start_edge = LaneStart;
    // Keep the strobes five edges away from the read beats, which the model fixes edges to
    fc.offset = (cfg.skew + 9) % 10;
    if (cfg.timing || cfg.skew_all >= 0) fc.offset = strobe_offset();
    begin
      int offset;
      if ($value$plusargs("FC_OFFSET=%d", offset)) fc.offset = offset % 10;
    end
    fc.l1a_mean = cfg.l1a_mean;
    fc.burst = cfg.burst;
    fc.spacing = cfg.window;
    fc_ref = new();
    apb = new();
    if ($test$plusargs("READ_WDATA=1")) begin
      apb.vary_read_data(longint'(cfg.seed) * 7919 + 3);
      $display("[tb] PWDATA of every read changes on every cycle of the transfer");
    end
    sink = new(rng, cfg.sink_ready);
    sb = new(cfg, store);
    sb.lanes = lanes;
    sums_ref = new(cfg, store);
    sums_ref.load(list_addr, list_data);
    sums_ref.enabled = cfg.scene != "reconfig" && (!cfg.timing || cfg.scene == "saturated");
    spy = new(cfg, store, apb);
    spy.lanes = lanes;
    spy.fc = fc;
    spy.active = cfg.scene == "spy";
    spy.mid_reset = $test$plusargs("MIDRESET=1");
    rates = new(cfg, apb, sb);
    rates.active = cfg.scene == "rates" || $test$plusargs("RATE_CASE=") ||
        $test$plusargs("TIMING_CASE=rates");
    rates.mid_reset = $test$plusargs("MIDRESET=1");
    rates.plan(fc, sink, lanes, store, g_l1a_on);
    readout = new(cfg);
    readout.fc_ref = fc_ref;
    g_l1a_on = readout.plan(fc, sink, g_l1a_on);
    pending = new(cfg, apb);
    g_l1a_on = pending.plan(fc, sink, store, g_l1a_on);
    strobes = new(apb);
    strobes.active = cfg.scene == "strobes";
    strobes.plan(fc, store, g_l1a_on + 100);
    enable_edges = new(apb);
    enable_edges.active = cfg.scene == "enable_edge" || cfg.scene == "resync_accept";
    enable_edges.resync = cfg.scene == "resync_accept";
    enable_edges.plan(fc, g_l1a_on + 100);
    regs = new(apb);
    regs.active = cfg.scene == "registers";
    regs.plan(fc, g_l1a_on + 200, cfg.orbit);
    switches = new(apb, store, sb);
    switches.active = cfg.scene == "switch_gap";
    switches.plan(LaneStart, cfg.skew, list_addr.size());
    free_count.plan(fc, apb, store, sb, r0);
    twice = new(apb, sb);
    twice.active = cfg.scene == "resync_twice";
    twice.lanes = lanes;
    twice.plan(fc, LaneStart, g_l1a_on + 50, cfg.orbit);
    lock_wait = new(apb, store, sb);
    lock_wait.active = cfg.scene == "lock_wait";
    foreach (list_addr[i])
    if (list_addr[i] == 'h0020)
      lock_wait.plan(lanes, LaneStart, cfg.orbit, lock_verify, list_data[i] & 'hFFFF,
                     LaneStart + 10 * (g_l1a_on + 20));

    // The spy test masks one lane that does not set the latency
    if (spy.active)
      for (int l = 23; l >= 0; l--) if (lanes[l].skew < cfg.skew) spy.mask_lane = l;
    if ($test$plusargs("QUADRANT=")) region_quadrant = cfg.quadrant;
    if ($test$plusargs("SIDE=")) region_side = cfg.eta_side;
    sb.quadrant = region_quadrant;
    sb.eta_side = region_side;
    sb.seed_threshold = seed_threshold;
    // A saturated deposit is never rejected, so the saturated scene keeps the testbench's own
    // references with the timing lanes on
    sb.seed_check = identity_cal && cfg.scene != "reconfig" && (!cfg.timing || cfg.scene == "saturated");
    $display("[tb] region quadrant %0d side %0d, seed check %s", region_quadrant, region_side,
             sb.seed_check ? "on" : "off");

    // Open with one burst of accepts so that short runs read out too
    if (cfg.scene != "readout" && !free_count.active)
      for (int i = 0; i < cfg.burst; i++) fc.extra[g_l1a_on+2+i*cfg.window] = 4'b0010;

    // Scene faults and events
    if (cfg.scene == "links") begin
      drop = cfg.drop_lane >= 0 ? cfg.drop_lane % 24 : -1;
      late = shuffle[1];
      if (late == drop) late = shuffle[2];
      wrong = shuffle[3];
      if (wrong == drop) wrong = shuffle[4];
      lanes[late].first_edge = r0 + 10 * lock_timeout + 100;
      lanes[wrong].crossing_offset = -7;
      $display(
          "[tb] links: late lane %0d (skew %0d) starts at edge %0d, lane %0d numbers crossings 7 late",
          late, lanes[late].skew, lanes[late].first_edge, wrong);

      // Cut the late lane at its third header, while it verifies, and bring it back mid-frame
      if ($test$plusargs("VERIFY_CUT=1")) begin
        longint first_header;
        first_header = lanes[late].header_edge(
            (lanes[late].first_edge - LaneStart - lanes[late].skew + 9) / 10);
        lanes[late].loss_edge = first_header + 20;
        lanes[late].return_edge = first_header + 20 + 95;
        $display("[tb] links: late lane %0d cut while verifying, from edge %0d to %0d", late,
                 lanes[late].loss_edge, lanes[late].return_edge);
      end
      if (drop >= 0) begin
        longint g_drop;
        g_drop = g_zero + l1a_latency + 80;
        lanes[drop].loss_edge = lanes[drop].header_edge(g_drop) + 5;
        g_mask = g_drop + 30;
        mask_lane = drop;
        fc.extra[g_drop+l1a_latency] = 4'b0010;
        $display(
            "[tb] links: lane %0d lost inside crossing index %0d (edge %0d), masked at index %0d",
            drop, g_drop, lanes[drop].loss_edge, g_mask);
      end
      // A lane that goes quiet at a header for 40 crossings, relocks and rejoins
      begin
        int quiet;
        quiet = shuffle[5];
        if (quiet == drop) quiet = shuffle[6];
        lanes[quiet].loss_edge = lanes[quiet].header_edge(g_zero + l1a_latency + 300);
        lanes[quiet].return_edge = lanes[quiet].header_edge(g_zero + l1a_latency + 340);
        fc.extra[g_zero+2*l1a_latency+300] = 4'b0010;
        $display("[tb] links: lane %0d silent from edge %0d to %0d", quiet, lanes[quiet].loss_edge,
                 lanes[quiet].return_edge);
      end
      for (int i = 0; i < cfg.crc_errors; i++) begin
        int lane;
        longint g;
        lane = rng.below(24);
        if (lane == drop || lane == wrong) lane = (lane + 5) % 24;
        g = g_zero + l1a_latency + 40 + 61 * i;
        lanes[lane].flip_bit[g] = rng.below(lane >= 16 ? 512 : 576);
        if (i == 0) fc.extra[g+l1a_latency] = 4'b0010;
        $display("[tb] links: payload bit %0d of lane %0d flipped in crossing index %0d",
                 lanes[lane].flip_bit[g], lane, g);
      end
    end
    if (cfg.scene == "commands") begin
      for (longint g = g_zero; g < g_zero + cfg.crossings; g++)
      if (rng.percent(2)) fc.errors[g] = 1;
      for (int i = 0; i < 3; i++) fc.errors[g_zero+300+97*i] = 2;
      fc.extra[g_zero+450] = 4'b1000;

      // An accept before the first BC0 is refused, a stray BC0 is counted twice
      fc.extra[g_zero-5] = 4'b0010;
      fc.extra[g_zero+cfg.orbit+150] = 4'b0001;
      fc_resync_at.push_back(g_zero + 700);
      fc.extra[g_zero+700] = 4'b0100;
      g_apb_resync = g_zero + cfg.orbit + 300;
      fc.phase_change_at = g_zero + 2 * cfg.orbit + 300;
      fc.phase_change_by = 3;

      // A short phase glitch, cleared by strobes back on the learned phase
      fc.glitch_at = g_zero + 2 * cfg.orbit + 100;
      fc.glitch_length = 4;
      fc.glitch_by = 4;
      busy_sweep = $test$plusargs("BUSY_SWEEP");
      $display(
          "[tb] commands: counter reset at index %0d, resync at %0d, APB resync at %0d, phase change at %0d",
          g_zero + 450, g_zero + 700, g_apb_resync, fc.phase_change_at);
    end
    if (cfg.scene == "reconfig") begin
      string second;
      second = "cfg/reconfig_b.cfg";
      void'($value$plusargs("CONFIG2=%s", second));
      for (int i = 1; i <= 2; i++) begin
        longint g_flip;
        g_flip = g_zero + (i + 1) * cfg.orbit;
        g_switch.push_back(g_flip - 160);
        switch_files.push_back(i % 2 == 1 ? second : cfg.config_file);
        for (int k = 0; k < 8; k++) fc.extra[g_flip-20+3*k] = 4'b0010;
      end
    end
    if (cfg.scene == "resync" && resync_case == "drop") begin
      longint orbit_start;

      // Stall the sink while 58 accepts and the resync word come, then let it drain before the
      // next crossing zero, so that the end of the resync waits for the alignment
      for (int c = 0; c < 3; c++) begin
        orbit_start = g_zero + (2 + 3 * c) * cfg.orbit;
        for (int k = -56; k < 2; k++) fc.extra[orbit_start+k] = 4'b0010;
        fc.extra[orbit_start+2] = 4'b0110;
        stall_from.push_back(orbit_start - 58);
        stall_until.push_back(orbit_start + 3);
      end
      g_resync_done = g_zero + 11 * cfg.orbit;
      $display("[tb] resync: three fills of 59 accepts with the sink stalled, the last with a resync");
    end else if (cfg.scene == "resync") begin
      longint orbit_start;

      // Resync in mid-burst: six accepts taken before it, two refused after it
      orbit_start = g_zero + 2 * cfg.orbit;
      for (int k = 0; k < 8; k++) fc.extra[orbit_start+10+2*k] = 4'b0010;
      fc.extra[orbit_start+21] = 4'b0100;
      g_resync_status.push_back(orbit_start + 26);

      // The last accept of a burst and the resync in one word, shortly before crossing zero
      orbit_start = g_zero + 4 * cfg.orbit;
      for (int k = 0; k < 7; k++) fc.extra[orbit_start-30+k] = 4'b0010;
      fc.extra[orbit_start-23] = 4'b0110;
      g_resync_status.push_back(orbit_start - 18);

      // CONTROL.resync with a burst queued
      orbit_start = g_zero + 6 * cfg.orbit;
      for (int k = 0; k < 8; k++) fc.extra[orbit_start+10+3*k] = 4'b0010;
      g_apb_resync = orbit_start + 26;
      g_resync_status.push_back(orbit_start + 31);

      // An orbit length in range is still refused while readout runs
      g_orbit_write = g_zero + 7 * cfg.orbit + 100;
      g_resync_done = g_zero + 8 * cfg.orbit;
      $display("[tb] resync: fast command at %0d, with an accept at %0d, CONTROL.resync at %0d",
               g_zero + 2 * cfg.orbit + 21, g_zero + 4 * cfg.orbit - 23, g_apb_resync);
    end
    if (cfg.scene == "orbit") begin
      new_orbit = cfg.orbit + 50;
      g_orbit_change = g_zero + 4 * cfg.orbit;
      store.change_orbit(g_orbit_change, new_orbit);
      g_resync_done = g_orbit_change + 3 * new_orbit;
      $display("[tb] orbit: system orbit %0d from input index %0d, resync 30 crossings later",
               new_orbit, g_orbit_change);
    end
    if (cfg.scene == "counters") begin
      g_flood = g_l1a_on + 200;
      for (longint g = g_flood; g < g_flood + flood_length; g++) begin
        fc.extra[g] = 4'b0010;
        fc.errors[g] = 1;
        lanes[crc_lane].flip_bit[g] = 100;
      end
      for (longint g = g_flood + flood_length + 30; g < g_flood + flood_length + 35; g++)
      lanes[crc_lane].flip_bit[g] = 100;
      g_resync_done = g_flood + flood_length + 100;
      $display(
          "[tb] counters: accepts with a corrected bit and CRC errors on lane %0d for %0d crossings from index %0d",
          crc_lane, flood_length, g_flood);
    end
    if (cfg.scene == "reset") g_reset = g_zero + 800;

    // Timing lane events and the bank switch of the rejection tests
    timing = new(cfg, apb, sb, fc, store);
    timing.lanes = lanes;
    sb.timing_counts_wanted = timing.case_name == "rho" || timing.case_name == "oot";
    begin
      longint done_index;
      timing.plan(g_l1a_on, l1a_latency, list_addr, list_data, identity_cal, done_index);
      if (done_index > g_resync_done) g_resync_done = done_index;
    end
    if (timing.g_switch >= 0) begin
      g_switch.push_back(timing.g_switch);
      switch_files.push_back(cfg.switch_file);
    end

    // BC0 a hundred crossings after the lanes' crossing zero, so that the local crossing counter
    // is above the shortest orbit length at the take edge of an alignment
    if (cfg.scene == "orbit_take") begin
      fc.bc0_crossing = 100;
      orbit_take_next = g_l1a_on + 60;
      g_resync_done = g_l1a_on + 60 + 6 * cfg.orbit;
    end
    // Mask and unmask a lane that does not set the latency, once the accepts have started
    if (cfg.scene == "mask_edge") begin
      mask_edges = 1;
      for (int l = 23; l >= 0; l--) if (lanes[l].skew < cfg.skew) mask_edge_lane = l;
      mask_edge_next = g_l1a_on + 50;
      g_resync_done = g_l1a_on + 50 + 30 * MaskEdgeCases + 20;
      $display("[tb] mask edges: lane %0d (skew %0d) masked and unmasked from index %0d",
               mask_edge_lane, mask_edge_lane >= 0 ? lanes[mask_edge_lane].skew : -1,
               mask_edge_next);
    end
    if (cfg.scene == "resync_edge") begin
      start_case = 0;
      start_next = g_l1a_on + 50;
    end
    if (cfg.scene == "window_edge") begin
      window_case = 0;
      g_resync_done = g_l1a_on + 50 + 6 * cfg.orbit;
    end
    if (cfg.scene == "resync_edge") begin
      g_resync_done = g_l1a_on + 50 + 3 * StartPhases * cfg.orbit + 2 * cfg.orbit;
    end
    if (cfg.scene == "resync_accept") g_resync_done = enable_edges.g_end;

    // The window opens on the crossing-zero header of the lane without skew
    if (cfg.scene == "restart") begin
      restart_at.push_back(lanes[shuffle[0]].header_edge(g_zero) + 8);
      restart_at.push_back(lanes[shuffle[0]].header_edge(g_zero + cfg.orbit) - 6);
      $display(
          "[tb] restart: resyncs at edge %0d inside the first window and at %0d, six edges before the second opens",
          restart_at[0], restart_at[1]);
    end

    // Payload words sent with the control flag set
    if ($value$plusargs("STRAY_CTRL=%d", strays)) begin
      for (int i = 0; i < strays; i++) begin
        int lane;
        longint g;
        lane = rng.below(24);
        g = g_zero + l1a_latency + 40 + 37 * i;
        lanes[lane].stray_control[g] = 1 + rng.below(9);
        if (i == 0) fc.extra[g+l1a_latency] = 4'b0010;
        $display("[tb] payload word %0d of lane %0d sent with control set in crossing index %0d",
                 lanes[lane].stray_control[g], lane, g);
      end
    end

    // Command words that carry an accept together with BC0 or counter reset
    if ($test$plusargs("FC_WORDS=1")) begin
      longint g;
      g = g_l1a_on + 40;
      while (store.crossing_of(g) != 0) g++;
      fc.extra[g] = 4'b1010;
      fc.extra[g+3] = 4'b0010;
      fc.extra[g+60] = 4'b1010;
      fc.extra[g+63] = 4'b0010;
      fc.extra[g+cfg.orbit] = 4'b1000;
      fc.extra[g+cfg.orbit+3] = 4'b0010;
      fc.extra[g+2*cfg.orbit] = 4'b0010;
      fc.extra[g+2*cfg.orbit+60] = 4'b1000;
      $display(
          "[tb] command words: BC0, accept and counter reset at index %0d, accept and counter reset at %0d, BC0 and counter reset at %0d, BC0 and accept at %0d",
          g, g + 60, g + cfg.orbit, g + 2 * cfg.orbit);
    end
  endfunction

  // Strobe phase between the read beats before and after the timing lanes join. The strobes sit
  // on the phase of the latest lane's skew + 9, as with the tower lanes alone.
  function int strobe_offset();
    int towers;
    int joined;
    int d;
    towers = 0;
    for (int l = 0; l < l1c_lanes::Towers; l++) if (lanes[l].skew > towers) towers = lanes[l].skew;
    joined = towers;
    if (cfg.timing)
      for (int l = l1c_lanes::Towers; l < l1c_lanes::All; l++)
      if (lanes[l].skew > joined) joined = lanes[l].skew;
    if (cfg.timing && !cfg.unmask_timing && config_lane_mask >= 0 &&
        (config_lane_mask & 'h0700_0000) == 0)
      towers = joined;
    if (!cfg.timing || (!cfg.unmask_timing && towers != joined)) joined = towers;
    d = ((joined - towers) % 10 + 10) % 10;
    if (d > 5) d -= 10;
    return ((towers + 9 + d / 2) % 10 + 10) % 10;
  endfunction

  // Place the first crossing zero of the earliest lane zero_after_wait edges after the end of the
  // lock wait that follows reset, which is the header edge that locks the last lane
  function void place_zero_after_wait();
    longint wait_end;
    longint first;
    longint zero_edge;
    wait_end = 0;
    foreach (lanes[l]) begin
      first = lanes[l].header_edge(0);
      while (first < r0) first += 10;
      first += 10 * (lock_verify - 1);
      if (first > wait_end) wait_end = first;
    end
    g_zero = (wait_end + zero_after_wait - LaneStart + 9) / 10;
    zero_edge = lanes[0].start_edge + 10 * g_zero;
    store.first_crossing = int'((longint'(cfg.orbit) - g_zero % cfg.orbit) % cfg.orbit);
    g_l1a_on = g_zero + l1a_latency + 12;
    $display(
        "[tb] lock wait ends at edge %0d, first crossing zero at edge %0d on the unskewed lane, %0d edges after it",
        wait_end, zero_edge, zero_edge - wait_end);
    if (zero_edge - wait_end != zero_after_wait) begin
      run_errors++;
      $display("[tb] ERROR: no crossing zero falls %0d edges after the lock wait with skew %0d",
               zero_after_wait, cfg.skew);
    end
  endfunction

  // Scene actions at the middle of each crossing of the lane timebase
  function void scene_step();
    longint g;
    l1c_apb_txn txn;
    if ((e - LaneStart - cfg.skew) % 10 != 0) return;
    g = tx_index(e);
    regs.crossing(g);
    timing.crossing(g, e);

    // Accepts run once the ring holds the crossings they read
    if (g == g_l1a_on) begin
      fc.l1a_enable = 1;
      $display("[tb] accepts start at edge %0d", e);
    end
    foreach (fc_resync_at[i])
    if (g == fc_resync_at[i] - 30) begin
      fc.l1a_enable = 0;
    end
    if (g == g_apb_resync - 30) fc.l1a_enable = 0;
    if (busy_sweep && g == g_zero + 480) begin
      fc.l1a_enable = 0;
      sweep_base = e + 203;
      $display("[tb] readout disabled and enabled %0d times from edge %0d, one edge later each time",
               SweepWrites, sweep_base);
    end

    // Keep accepts away from the strobes that end a phase error
    if (fc.glitch_at >= 0 && g == fc.glitch_at - 10) fc.l1a_enable = 0;
    if (fc.glitch_at >= 0 && g == fc.glitch_at + 40 && stage == 0 && resync_state == 0)
      fc.l1a_enable = 1;
    foreach (stall_from[i]) begin
      if (g == stall_from[i]) sink.stalled = 1;
      if (g == stall_until[i]) sink.stalled = 0;
    end
    if (end_accepts && resync_state != 0) begin
      longint ended;
      ended = l1c_model_resync_end();
      if (ended == -2 || e < ended + 30)
        fc.extra[g+2] = fc.extra.exists(g + 2) ? fc.extra[g+2] | 4'b0010 : 4'b0010;
    end
    if (cfg.scene == "orbit_take" && g == orbit_take_next) orbit_take_control();
    if (cfg.scene == "window_edge" && g == g_l1a_on + 50) begin
      txn = new(1, 'h0008, 3, "realign");
      apb.push(txn);
    end
    if (g == g_apb_resync) begin
      txn = new(1, 'h0008, 3, "resync");
      apb.push(txn);
      $display("[tb] CONTROL.resync written at edge %0d", e);
    end
    foreach (g_resync_status[i])
    if (g == g_resync_status[i]) begin
      txn = new(0, 'h000C, 0, "resync");
      apb.push(txn);
    end
    if (g == g_orbit_write) begin
      txn = new(1, 'h0014, cfg.orbit - 1, "orbit while running");
      apb.push(txn);
      txn = new(0, 'h0014, 0, "orbit while running");
      apb.push(txn);
      $display("[tb] ORBIT_LENGTH %0d written with readout enabled at edge %0d", cfg.orbit - 1, e);
    end
    if (g_orbit_change >= 0) begin
      if (g == g_orbit_change - 100) fc.l1a_enable = 0;

      // Stop readout and write the new length before the system changes its orbit
      if (g == g_orbit_change - 50) begin
        txn = new(1, 'h0008, 0, "orbit change");
        apb.push(txn);
        txn = new(1, 'h0014, new_orbit, "orbit change");
        apb.push(txn);
        $display("[tb] readout disabled and ORBIT_LENGTH %0d written at edge %0d", new_orbit, e);
      end
      if (g == g_orbit_change + 30) begin
        txn = new(1, 'h0008, 3, "orbit change");
        apb.push(txn);
        $display("[tb] readout enabled with CONTROL.resync at edge %0d", e);
      end

      // Follow the new length once the alignment at crossing zero of the new orbit is over
      if (g == g_orbit_change + new_orbit + 50) store.orbit = new_orbit;
    end
    if (g_flood >= 0) begin
      int counters[3];
      counters = '{'h006C, 'h0070, 'h0100 + 16 * crc_lane};

      // Refuse every accept of the flood
      if (g == g_flood - 10) begin
        fc.l1a_enable = 0;
        txn = new(1, 'h0008, 0, "counters");
        apb.push(txn);
      end

      // Read at the top, then clear the control counters while the flood goes on
      if (g == g_flood + flood_length - 20) begin
        foreach (counters[i]) begin
          txn = new(0, counters[i], 0, "counter top");
          txn.check_counter = 1;
          apb.push(txn);
        end
        $display("[tb] counters read at the top at edge %0d", e);
      end

      // Clear each control counter with its read ending one edge before a refused accept
      for (int i = 0; i < 2; i++)
      if (g == g_flood + flood_length - 15 + 2 * i) begin
        txn = new(1, counters[i], 0, "counter clear");
        apb.push(txn);
        txn = new(0, counters[i], 0, "counter clear");
        txn.check_counter = 1;
        apb.push(txn);
      end

      // Clear the lane counter once its errors have stopped, then take five more
      if (g == g_flood + flood_length + 5) begin
        txn = new(1, 'h0008, 1, "counters");
        apb.push(txn);
        fc.l1a_enable = 1;
      end
      if (g == g_flood + flood_length + 15) begin
        txn = new(1, counters[2], 0, "counter clear");
        apb.push(txn);
        txn = new(0, counters[2], 0, "counter clear");
        txn.check_counter = 1;
        apb.push(txn);
      end
    end
    if (g == g_mask) begin
      txn = new(1, 'h001C, l1c_lanes::lane_mask(1 << mask_lane), "mask");
      apb.push(txn);
      $display("[tb] lane %0d masked at edge %0d", mask_lane, e);
    end
    foreach (g_switch[i])
    if (g == g_switch[i]) begin
      int addr;
      int data;
      void'(l1c_model_load_banked(switch_files[i]));
      for (int k = 0; k < l1c_model_apb_count(); k++) begin
        void'(l1c_model_apb_get(k, addr, data));
        txn = new(1, addr, data, "bank");
        apb.push(txn);
      end
      // A shadow write while the switch is pending must fail
      txn = new(1, 'h1000, 7, "pending");
      apb.push(txn);
      $display("[tb] bank switch to %s requested from edge %0d (%0d writes)", switch_files[i], e,
               l1c_model_apb_count());
    end
    if (g == g_reset && reset_after_switch) begin
      txn = new(0, 'h0018, 0, "bank before reset");
      apb.push(txn);
    end else if (g == g_reset) begin
      reset_start = e + 1;
      r0 = e + 1 + reset_edges;
      $display("[tb] reset from edge %0d to %0d", reset_start, r0 - 1);
    end
  endfunction

  // Cancel each alignment switch while the old schedule still reads its last crossing, or with
  // CANCEL_IDLE while the read timebase is idle between the old and the new schedule
  function void cancel_step();
    longint window_close;
    longint last_old;
    longint first_new;
    longint low;
    longint high;
    if (cancel_push >= 0 && e == cancel_push) begin
      if (!apb.idle()) begin
        run_errors++;
        $display("[tb] ERROR edge %0d: APB busy, the cancelling resync for edge %0d cannot be placed",
                 e, cancel_target);
      end
      apb.push(cancel_txn);
      cancel_push = -1;
    end
    if (cancel_txn != null && cancel_txn.done_edge > 0) begin
      if (cancel_txn.done_edge != cancel_target) begin
        run_errors++;
        $display("[tb] ERROR: cancelling resync ended at edge %0d, planned for %0d",
                 cancel_txn.done_edge, cancel_target);
      end
      cancel_txn = null;
    end
    if (cancel_txn != null || l1c_model_switch_waiting(window_close, last_old, first_new) == 0)
      return;
    if (window_close == cancel_window) return;
    cancel_window = window_close;

    if (cancels_done + cancels_missed >= cancels_wanted) return;

    // The realignment starts the edge after pready_o of the CONTROL write. Keep it four edges
    // after the close and three before the old schedule's last read beat ends, or inside the
    // idle gap, at least three edges before the new schedule's first read beat.
    low  = window_close + 4;
    high = last_old + 5;
    if (cancel_idle) begin
      low  = last_old + 9;
      high = first_new - 4;
    end
    if (e + 4 > low) low = e + 4;
    if (low > high || (low == e + 4 && !apb.idle())) begin
      cancels_missed++;
      run_errors++;
      $display(
          "[tb] ERROR edge %0d: no room to cancel the switch, window closed at %0d, old schedule's last read beat %0d, first new beat %0d",
          e, window_close, last_old, first_new);
      return;
    end
    cancel_target = low;
    cancel_push = low - 4;
    cancel_txn = new(1, 'h0008, 3, "cancel");
    cancels_done++;
    if (cancel_push == e) begin
      apb.push(cancel_txn);
      cancel_push = -1;
    end
    $display(
        "[tb] resync planned for edge %0d: window closed at %0d, old schedule's last read beat %0d, first new beat %0d",
        cancel_target, window_close, last_old, first_new);
  endfunction

  // Read STATUS set up one edge before, at or after the edge at which the status of the first
  // crossing of each new schedule leaves the receiver, where STATUS.aligned sets and a resync
  // with nothing pending ends
  function void status_edge_step();
    longint window_close;
    longint last_old;
    longint first_new;
    longint setup;
    if (status_push >= 0 && e == status_push) begin
      if (!apb.idle()) begin
        run_errors++;
        $display("[tb] ERROR edge %0d: APB busy, the STATUS read at an alignment cannot be placed", e);
      end
      apb.push(status_txn);
      status_push = -1;
    end
    if (l1c_model_switch_waiting(window_close, last_old, first_new) == 0 ||
        window_close == status_window)
      return;
    status_window = window_close;

    // Leave out an alignment that comes while the configuration is still being written
    if (!apb.idle() && apb.queue_q.size() > 2) begin
      $display("[tb] no STATUS read at the alignment of edge %0d, the configuration is being written",
               window_close);
      return;
    end
    setup = first_new + 10 + status_edge_reads % (2 * status_reach + 1) - status_reach;
    status_push = setup - 1;
    status_txn = new(0, 'h000C, 0, $sformatf("alignment %0d", setup - first_new - 10));
    status_edge_reads++;
    $display("[tb] STATUS read planned for setup edge %0d, first new read beat %0d", setup,
             first_new);
  endfunction

  // Count the accepts that the model takes at the edge at which a resync ends
  function void accept_step();
    if (!end_accepts || !fc_ref.got_l1a) return;
    if (fc_ref.got_l1a && resync_state != 0) accepts_after_end++;
    if (fc_ref.got_l1a && l1c_model_resync_end() == e) begin
      accepts_at_end++;
      cover_bits[14] = 1;
      $display("[tb] accept taken at edge %0d, the edge at which the resync ended", e);
    end
  endfunction

  // Disable readout and realign twice, then realign with readout on. Restore the orbit length
  // before the second and third realignments, so that the second case writes a value other than
  // the one the register holds and its CROSSING read shows whether the write itself was taken.
  function void orbit_take_control();
    l1c_apb_txn txn;
    if (orbit_take_state >= 1) begin
      txn = new(1, 'h0014, cfg.orbit, "orbit restored");
      apb.push(txn);
    end
    txn = new(1, 'h0008, orbit_take_state >= 2 ? 3 : 2, "orbit take");
    apb.push(txn);
    orbit_take_state++;
    $display("[tb] orbit take: CONTROL.resync, case %0d, at edge %0d", orbit_take_state, e);
  endfunction

  // Write ORBIT_LENGTH with pready_o one edge after the take edge of the first alignment and at
  // the take edge of the second, at the value the local crossing counter reaches at the strobe of
  // that edge, and read CROSSING right after. The register holds the longer length of the run
  // before each write, so the counter wraps at that strobe only when the write is taken there.
  function void orbit_take_step();
    longint window_close;
    longint last_old;
    longint first_new;
    int value;
    l1c_apb_txn txn;
    if (orbit_take_push >= 0 && e == orbit_take_push) begin
      if (!apb.idle()) begin
        run_errors++;
        $display("[tb] ERROR edge %0d: APB busy, the ORBIT_LENGTH write cannot be placed", e);
      end
      foreach (orbit_take_txn[i]) apb.push(orbit_take_txn[i]);
      orbit_take_txn.delete();
      orbit_take_push = -1;
    end
    for (int i = 0; i < 2; i++) begin
      txn = orbit_take_read[i];
      if (txn == null || txn.done_edge <= 0) continue;
      orbit_take_read[i] = null;
      $display("[tb] orbit take, write %s the take edge: CROSSING reads %0d, model %0d",
               i == 0 ? "at" : "after", txn.rdata, txn.model_data);
      if (txn.rdata == txn.model_data && (i == 0) == (txn.model_data == 0)) begin
        orbit_take_hits++;
        cover_bits[15+i] = 1;
      end
    end
    if (l1c_model_switch_waiting(window_close, last_old, first_new) == 0 ||
        window_close == orbit_take_window || orbit_take_state < 1 || orbit_take_state > 2)
      return;
    orbit_take_window = window_close;
    orbit_take_edge = first_new + 9;
    if ((orbit_take_edge - last_strobe_edge) % 10 != 0) begin
      run_errors++;
      $display("[tb] ERROR: no strobe falls on the take edge %0d, strobes at %0d + 10 n",
               orbit_take_edge, last_strobe_edge);
      return;
    end
    value = fc_ref.crossing + int'((orbit_take_edge - last_strobe_edge) / 10);
    if (value >= cfg.orbit || value < 16) begin
      run_errors++;
      $display(
          "[tb] ERROR: the counter reaches %0d at the take edge, outside 16 to ORBIT_LENGTH %0d - 1, so the write cannot show its edge",
          value, cfg.orbit);
      return;
    end
    txn = new(1, 'h0014, value, $sformatf("orbit take %0d", orbit_take_state));
    orbit_take_txn.push_back(txn);
    orbit_take_read[2-orbit_take_state] = new(0, 'h0048, 0, "orbit take");
    orbit_take_txn.push_back(orbit_take_read[2-orbit_take_state]);
    orbit_take_push = orbit_take_edge - 2 - orbit_take_state;
    orbit_take_next = tx_index(orbit_take_edge) + 30;
    $display(
        "[tb] orbit take case %0d: ORBIT_LENGTH %0d with pready_o at edge %0d, take edge %0d",
        orbit_take_state, value, orbit_take_push + 4, orbit_take_edge);
  endfunction

  // Write LANE_MASK with pready_o at offsets -4 to +1 from a read beat, two cases per offset (mask
  // the lane, then unmask it), each followed by a read of LANE_MASK
  function void mask_edge_step();
    int offset;
    longint beat;
    l1c_apb_txn txn;
    if (mask_edge_push >= 0 && e == mask_edge_push) begin
      if (!apb.idle()) begin
        run_errors++;
        $display("[tb] ERROR edge %0d: APB busy, the LANE_MASK write cannot be placed", e);
      end
      apb.push(mask_edge_txn[mask_edge_case-1]);
      txn = new(0, 'h001C, 0, "mask edge");
      apb.push(txn);
      mask_edge_push = -1;
    end
    if (mask_edge_case >= MaskEdgeCases || mask_edge_push >= 0 || tx_index(e) < mask_edge_next ||
        last_frame_header < 0 || mask_edge_lane < 0)
      return;

    // Plan on the read beats of the frames sent, 37 edges before each output header
    offset = mask_edge_case / 2 - 4;
    beat = last_frame_header - 37;
    while (beat + offset - 4 <= e) beat += 10;
    mask_edge_beat[mask_edge_case] = beat;
    mask_edge_txn[mask_edge_case] = new(1, 'h001C, l1c_lanes::lane_mask(mask_edge_case % 2 == 0 ? 1 << mask_edge_lane : 0),
                                        $sformatf("mask edge %0d", offset));
    mask_edge_push = beat + offset - 4;
    mask_edge_next = tx_index(e) + 30;
    $display("[tb] mask edge case %0d: LANE_MASK 0x%06x with pready_o at edge %0d, read beat %0d %s %0d",
             mask_edge_case, mask_edge_txn[mask_edge_case].data, beat + offset, beat,
             offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
    mask_edge_case++;
  endfunction

  // Note the lane's status in the frames of the planned read beat and the one after, as sent and
  // as the model gives
  function void mask_edge_frame();
    longint beat;
    bit masked;
    bit shown;
    bit model;
    int offset;
    int index;
    string change;
    string port_from;
    string model_from;
    beat = sb.capture_edge - 37;
    for (int c = 0; c < mask_edge_case; c++) begin
      if (beat != mask_edge_beat[c] && beat != mask_edge_beat[c] + 10) continue;
      index  = beat == mask_edge_beat[c] ? 0 : 1;
      masked = c % 2 == 0;
      shown  = sb.actual_words[0][9][2*mask_edge_lane] == masked;
      model  = sb.expected_words[0][9][2*mask_edge_lane] == masked;
      mask_edge_shown[c][index] = shown;
      mask_edge_model[c][index] = model;
      if (shown == model) mask_edge_frames[c]++;
      if (index == 0) continue;
      offset = c / 2 - 4;
      if (mask_edge_txn[c].done_edge != mask_edge_beat[c] + offset) begin
        run_errors++;
        $display("[tb] ERROR: LANE_MASK write of case %0d ended at edge %0d, planned for %0d", c,
                 mask_edge_txn[c].done_edge, mask_edge_beat[c] + offset);
        continue;
      end
      change = masked ? "masked" : "unmasked";
      port_from = mask_edge_shown[c] == 2'b11 ? "at" : mask_edge_shown[c] == 2'b10 ? "after" : "neither at nor after";
      model_from = mask_edge_model[c] == 2'b11 ? "at" : mask_edge_model[c] == 2'b10 ? "after" : "neither at nor after";
      $display(
          "[tb] mask edge case %0d, pready_o at read beat %0d %s %0d: lane %0d %s from the crossing %s the beat, model %s",
          c, mask_edge_beat[c], offset < 0 ? "-" : "+", offset < 0 ? -offset : offset,
          mask_edge_lane, change, port_from, model_from);
      if (mask_edge_frames[c] != 2) continue;
      mask_edge_checked++;
      if (offset == -3 && mask_edge_shown[c] == 2'b11) cover_bits[18] = 1;
      if (offset == -2 && mask_edge_shown[c] == 2'b10) cover_bits[19] = 1;
    end
  endfunction

  // Start a realignment at each edge from a read beat to nine edges after it, by a CONTROL.resync
  // whose pready_o is sampled the edge before, once the previous realignment has aligned again
  function void start_edge_step();
    int phase;
    longint beat;
    l1c_apb_txn txn;
    if (start_push >= 0 && e == start_push) begin
      if (!apb.idle()) begin
        run_errors++;
        $display("[tb] ERROR edge %0d: APB busy, the realignment of start case %0d cannot be placed",
                 e, start_case - 1);
      end
      apb.push(start_txn[start_case-1]);
      start_push = -1;
    end
    if (start_case > 0 && start_txn[start_case-1] != null && start_txn[start_case-1].done_edge > 0 &&
        start_push < 0) begin
      txn = start_txn[start_case-1];
      phase = start_case - 1;
      if (txn.done_edge + 1 != start_beat[phase] + phase) begin
        run_errors++;
        $display("[tb] ERROR: the realignment of start case %0d began at edge %0d, planned for %0d",
                 phase, txn.done_edge + 1, start_beat[phase] + phase);
      end
      start_txn[phase] = null;
    end
    if (start_case < 0 || start_case >= StartPhases || start_push >= 0 || tx_index(e) < start_next ||
        resync_state == 1 || resync_state == 2 || last_frame_header < 0 || !sb.last_aligned)
      return;

    // Plan on the read beats of the frames sent, 37 edges before each output header
    phase = start_case;
    beat = last_frame_header - 37;
    while (beat + phase - 5 <= e) beat += 10;
    start_beat[phase] = beat;
    start_txn[phase] = new(1, 'h0008, 3, $sformatf("start phase %0d", phase));
    start_push = beat + phase - 5;
    start_case++;
    start_next = tx_index(e) + 3 * cfg.orbit;
    $display("[tb] start case %0d: realignment planned at read beat %0d + %0d", phase, beat, phase);
  endfunction

  // Start a realignment at w0 + 15, w0 + 16 and w0 + 17 of three successive windows with a
  // CONTROL.resync whose pready_o is sampled the edge before
  function void window_edge_step();
    longint w0;
    l1c_apb_txn txn;
    if (window_push >= 0 && e == window_push) begin
      if (!apb.idle()) begin
        run_errors++;
        $display("[tb] ERROR edge %0d: APB busy, the resync at the window's close cannot be placed",
                 e);
      end
      apb.push(window_txn[window_case-1]);
      window_push = -1;
    end
    if (window_case > 0 && window_txn[window_case-1] != null &&
        window_txn[window_case-1].done_edge > 0) begin
      txn = window_txn[window_case-1];
      if (txn.done_edge + 1 != window_target[window_case-1]) begin
        run_errors++;
        $display("[tb] ERROR: the realignment planned for edge %0d started at %0d",
                 window_target[window_case-1], txn.done_edge + 1);
      end else if (window_case == 2) begin
        cover_bits[17] = 1;
      end
      window_txn[window_case-1] = null;
    end
    if (window_case >= 3 || tx_index(e) < g_l1a_on + 50) return;
    if (l1c_model_window_open(w0) == 0 || w0 == window_seen) return;
    window_seen = w0;
    window_target[window_case] = w0 + 15 + window_case;
    window_push = window_target[window_case] - 5;
    window_txn[window_case] = new(1, 'h0008, 3, $sformatf("window edge %0d", 15 + window_case));
    $display("[tb] window opened at edge %0d, realignment planned for w0 + %0d = %0d", w0,
             15 + window_case, window_target[window_case]);
    window_case++;
  endfunction

  // Resync the alignment that is under way at the planned edges
  function void restart_step();
    l1c_apb_txn txn;
    foreach (restart_at[i])
    if (e + 4 == restart_at[i]) begin
      if (!apb.idle()) begin
        run_errors++;
        $display("[tb] ERROR edge %0d: APB busy, the resync for edge %0d cannot be placed", e,
                 restart_at[i]);
      end
      txn = new(1, 'h0008, 3, "restart");
      apb.push(txn);
    end
  endfunction

  // A reset that the spy or rate test asks for, in mid-capture or mid-interval
  function void unit_reset_step();
    if (switches.reset_at == e || free_count.reset_at == e) begin
      reset_start = e + 1;
      r0 = e + 7;
      return;
    end
    if (!(spy.reset_requested || rates.reset_requested)) return;
    reset_start = e + 1;
    r0 = e + 1 + reset_edges;
    if (spy.reset_requested)
      $display("[tb] reset from edge %0d to %0d for the spy test", reset_start, r0 - 1);
    else $display("[tb] reset from edge %0d to %0d for the rate test", reset_start, r0 - 1);
  endfunction

  // Follow the model's alignments and cancelled switches for the cover points
  function void model_cover_step();
    longint wait_end;
    longint first_zero;
    longint window_open;
    int windows;
    int cancels;
    int idle;
    windows = l1c_model_alignment_edges(wait_end, first_zero, window_open);
    if (windows != windows_seen) begin
      windows_seen = windows;
      $display("[tb] model: window opened at %0d, lock wait ended at %0d, first crossing zero after it at %0d",
               window_open, wait_end, first_zero);
      if (first_zero >= 0 && first_zero - wait_end <= 20) begin
        zero_after_wait_alignments++;
        cover_bits[9] = 1;
      end
    end
    cancels = l1c_model_cancels(idle);
    if (cancels != cancels_seen) begin
      $display("[tb] model: switch cancelled at edge %0d%s", e,
               idle != idle_cancels_seen ? ", read timebase idle" : "");
      if (idle != idle_cancels_seen) cover_bits[12] = 1;
      cancels_seen = cancels;
      idle_cancels_seen = idle;
    end
  endfunction

  // Word 9 of a frame was sent at edge e
  function void frame_done(bit had_expected);
    bit [63:0] link;
    longint g;
    if (had_expected) rates.frame(e, sb.expected_words);
    else rates.frame(e, sb.actual_words);
    if (!had_expected) begin
      rates.reject_frame(sb.capture_edge, -1, -1, '0, 0);
      return;
    end
    last_frame_header = sb.capture_edge;
    if (mask_edges) mask_edge_frame();
    link = sb.expected_words[0][9];

    // Note whether the first aligned frame after a reset on bank 1 came with no mismatch since it
    if (check_after_reset && link[48]) begin
      check_after_reset = 0;
      if (sb.failures() == failures_at_reset) begin
        frames_after_short_reset++;
        if (reset_edges == 1) cover_bits[23] = 1;
      end
      $display("[tb] first aligned frame after the reset on bank 1 at edge %0d, %0d mismatches since the reset",
               sb.capture_edge, sb.failures() - failures_at_reset);
    end
    if (link[48] && first_aligned_edge < 0) first_aligned_edge = sb.capture_edge;
    if (link[48] && sb.actual_words[0][0][27:16] >= 12'(cfg.orbit)) long_orbit_frames++;
    g = -1;
    if (link[48]) void'(sb.latency_of(sb.capture_edge, sb.expected_crossing, g));
    rates.reject_frame(sb.expected_edge, sb.expected_crossing, g, link, 1);
    spy.frame(sb.capture_edge, sb.expected_crossing, sb.expected_serial, g, link);
    if (link[48] && link[47:0] == 0)
      sums_ref.check(sb.expected_serial, region_quadrant, g, sb.expected_words);
    timing.frame(sb.capture_edge, g);
  endfunction

  function bit unit_tests_done();
    if (g_resync_done >= 0 && (tx_index(e) < g_resync_done || resync_state != 0)) return 0;
    return (!spy.active || spy.finished) && (!rates.active || rates.finished) &&
        (!strobes.active || strobes.finished) && (!regs.active || regs.finished) &&
        (!switches.active || switches.finished) && (!lock_wait.active || lock_wait.finished) &&
        (!enable_edges.active || enable_edges.finished) &&
        (!free_count.active || free_count.finished) && (!twice.active || twice.finished) &&
        (!reset_after_switch || resets_on_bank_one > 0) &&
        readout.finished && pending.finished;
  endfunction

  function void resync_step(bit busy);
    if (fc_ref.got_resync) start_resync("fast command");
    case (resync_state)
      1: begin
        if (busy) resync_state = 2;
        else if (e > resync_edge + 40) begin
          run_errors++;
          $display("[tb] ERROR edge %0d: busy did not rise after the resync of edge %0d", e,
                   resync_edge);
          resync_state = 2;
        end
      end
      2: begin
        if (!busy) begin
          if (cfg.scene == "resync") begin
            l1c_apb_txn txn;
            txn = new(0, 'h000C, 0, "resync over");
            apb.push(txn);
            resync_drains++;
            if (outstanding_events() > accepts_after_end) begin
              run_errors++;
              $display("[tb] ERROR edge %0d: busy fell with %0d accepted events unsent", e,
                       outstanding_events());
            end
          end
          if (l1c_model_accepts_dropped() > dropped_at_resync) begin
            drops_in_resync++;
            cover_bits[13] = 1;
          end
          resync_state = 3;
          resync_edge = e;
          $display("[tb] resync over, busy fell at edge %0d", e);
        end
      end
      3: begin
        if (e > resync_edge + 2000) begin
          resync_state = 0;
          if (stage == 0 && tx_index(e) >= g_l1a_on) fc.l1a_enable = 1;
        end
      end
      default: ;
    endcase
  endfunction

  // Checks while rst_ni is low
  function void reset_checks();
    if (e <= reset_start) return;
    if (vif.tx_valid_o !== 3'b000 || vif.m_axis_tvalid_o !== 1'b0 || vif.pready_o !== 1'b0 || vif.busy_o !== 1'b1)
    begin
      reset_errors++;
      if (reset_errors < 10)
        $display(
            "[tb] ERROR edge %0d: in reset tx_valid %b tvalid %b pready %b busy %b",
            e,
            vif.tx_valid_o,
            vif.m_axis_tvalid_o,
            vif.pready_o,
            vif.busy_o
        );
    end
  endfunction

  // Run stages: traffic, drain, final reads
  function bit stage_step();
    int outstanding;
    case (stage)
      0: begin
        if (sb.aligned_frames >= cfg.crossings && tx_index(
                e
            ) > g_l1a_on + cfg.burst * cfg.window + 20 && unit_tests_done()) begin
          stage = 1;
          stage_edge = e;
          fc.l1a_enable = 0;
          $display("[tb] %0d crossings checked at edge %0d, draining readout", sb.aligned_frames,
                   e);
        end else if (sb.aligned_frames < cfg.crossings && (!switches.active || switches.finished) &&
                     (!lock_wait.active || lock_wait.finished) &&
                     tx_index(e) > g_zero + cfg.crossings + 3 * cfg.orbit + 2000) begin
          run_errors++;
          $display("[tb] ERROR: only %0d aligned frames after %0d input crossings",
                   sb.aligned_frames, tx_index(e));
          stage = 1;
          stage_edge = e;
        end
      end
      1: begin
        // Drops at the end of the stream leave no gap, so an idle stream also ends the drain
        outstanding = (fc_ref.accepted - epoch_accepted) - (sb.events + sb.events_dropped - epoch_events);
        if ((outstanding <= 0 && e > stage_edge + 200 && resync_state == 0) ||
            (e > stage_edge + 200 && e > last_event_edge + 5000) || e > stage_edge + 40000) begin
          stage = 2;
          push_final_reads();
        end
      end
      2: begin
        if (apb.idle()) begin
          stage = 3;
          rates.finish();
          rates.compare();
          check_accounting();
          if (l1c_model_frames_due(e) != 0) begin
            run_errors++;
            $display("[tb] ERROR: %0d expected frames were never presented", l1c_model_frames_due(e
                     ));
          end
          return 1;
        end
      end
      default: return 1;
    endcase
    return 0;
  endfunction

  // Drive every input for the next edge
  function void drive(longint next);
    bit [l1c_lanes::All-1:0] valid;
    bit [l1c_lanes::All-1:0] ctrl;
    bit [l1c_lanes::All-1:0][63:0] data;
    for (int l = 0; l < l1c_lanes::All; l++) begin
      lanes[l].step(next);
      valid[l] = lanes[l].valid;
      ctrl[l]  = lanes[l].ctrl;
      data[l]  = lanes[l].data;
    end
    fc.step(next);
    vif.rst_ni <= !(next >= reset_start && next < r0);
    vif.rx_valid_i <= valid;
    vif.rx_ctrl_i <= ctrl;
    vif.rx_data_i <= data;
    vif.fc_valid_i <= fc.valid;
    vif.fc_word_i <= fc.word;
    vif.psel_i <= apb.psel;
    vif.penable_i <= apb.penable;
    vif.pwrite_i <= apb.pwrite;
    vif.paddr_i <= apb.paddr;
    vif.pwdata_i <= apb.pwdata;
    vif.pstrb_i <= apb.pstrb;
    vif.m_axis_tready_i <= sink.ready;
    cover_bits[21:20] |= free_count.cover_bits;
    cover_bits[22] |= twice.cover_bit;
    free_count.cover_bits = '0;
    twice.cover_bit = 0;
    vif.tb_cover <= cover_bits;
    cover_bits = '0;
    vif.tb_cover_readout <= readout.cover_bits;
    readout.cover_bits = '0;
    vif.tb_cover_busy <= busy_fall_cover;
    busy_fall_cover = '0;
    vif.tb_cover_pending <= pending.cover_bits;
    pending.cover_bits = '0;
    vif.tb_cover_rates <= rates.cover_bits;
    rates.cover_bits = '0;
    vif.tb_cover_edges <= {edge_cover, lock_wait.cover_bits, switches.cover_bits};
    edge_cover = '0;
    switches.cover_bits = '0;
    lock_wait.cover_bits = '0;
    vif.tb_cover_enable <= enable_edges.cover_bits;
    enable_edges.cover_bits = '0;
    vif.tb_cover_timing <= timing.cover_bits | {2'b00, rates.cover_reject, spy.last_lane_cover, 12'h000};
    timing.cover_bits = '0;
    rates.cover_reject = 0;
    spy.last_lane_cover = 0;
  endfunction

  task run();
    bit [2:0] tx_valid;
    bit [2:0] tx_ctrl;
    bit [2:0][63:0] tx_data;
    bit tvalid;
    bit tlast;
    bit [255:0] tdata;
    bit pready;
    bit pslverr;
    bit [31:0] prdata;
    bit busy;
    bit fc_valid;
    bit [7:0] fc_word;
    bit in_reset;
    bit finished;
    int frames_before;
    int dropped_before;
    bit had_expected;
    int causes;

    build();
    cfg.show();
    $display("[tb] crossing zero at input index %0d (edge %0d), accepts from index %0d", g_zero,
             LaneStart + 10 * g_zero, g_l1a_on);
    drive(1);
    finished = 0;
    while (!finished) begin
      @(posedge vif.clk_i);
      e++;
      tx_valid = vif.tx_valid_o;
      tx_ctrl = vif.tx_ctrl_o;
      tx_data = vif.tx_data_o;
      tvalid = vif.m_axis_tvalid_o;
      tlast = vif.m_axis_tlast_o;
      tdata = vif.m_axis_tdata_o;
      pready = vif.pready_o;
      pslverr = vif.pslverr_o;
      prdata = vif.prdata_o;
      busy = vif.busy_o;
      fc_valid = vif.fc_valid_i;
      fc_word = vif.fc_word_i;
      in_reset = !vif.rst_ni;
      @(negedge vif.clk_i);

      if (e == reset_start && e > 1) begin
        resets++;
        apb.flush();
        sink.reset();
        rates.before_reset();
        spy.reset();
        sb.reset();
        fc_ref.reset();
        fc.l1a_enable = 0;
        resync_state  = 0;
        busy_seen_last = 1;
        busy_causes_last = 0;
      end
      if (in_reset) begin
        reset_checks();
      end else begin
        if (e == r0) begin
          l1c_model_reset(r0);
          sb.lane_mask = 'h0700_0000;
          rates.reset(r0);
          readout.reset();
          sb.reset();
          epoch_accepted = fc_ref.accepted;
          epoch_events   = sb.events + sb.events_dropped;
          epoch_dropped  = sb.events_dropped;
          $display("[tb] reset released, R0 = edge %0d", r0);
          if (reset_on_bank_one) begin
            resets_on_bank_one++;
            reset_on_bank_one = 0;
            check_after_reset = 1;
            failures_at_reset = sb.failures();
          end
          if (resets > 0) begin
            longint g;
            g = tx_index(e) + 1;
            while (store.crossing_of(g) != 0) g++;
            g_l1a_on = g + l1a_latency + 12;
          end
        end
        // Report the write that ends at this edge before the lane words of the edge, which the
        // alignment takes with its LANE_MASK and lock timeout, and the sink before the strobe,
        // because an accept at the edge at which a resync ends or starts depends on them
        if (pready && apb.current != null && apb.current.write && apb.psel && apb.penable)
          l1c_model_apb_ending(e, apb.current.addr, apb.current.data, apb.current.strb);
        l1c_model_advance(e);
        model_cover_step();
        frames_before = sb.frames;
        had_expected = sb.have_expected;
        sb.step(e, tx_valid, tx_ctrl, tx_data);
        if (sb.frames != frames_before) begin
          frame_done(had_expected);
          cover_bits[5:0] |= sb.tie_cover;
          sb.tie_cover = '0;
          cover_bits[10] |= sb.resync_frame_cover;
          sb.resync_frame_cover = 0;
        end
        dropped_before = sb.events_dropped;
        sink.step(e, tvalid, tdata, tlast);
        if (sink.header_new) begin
          l1c_model_event_header(e, int'(tdata[23:0]));
          pending.header_shown(e, int'(tdata[23:0]));
        end
        if (sink.event_done) begin
          int failures_before;
          failures_before = sb.failures();
          sb.check_event(e, sink.event_q);
          timing.event_done(sink.event_q, sb.failures() == failures_before);
          readout.event_done(e, sink.event_q[0], sb.last_forms);
          pending.event_done(e, sink.event_q[0], sb.last_forms, sb.failures() == failures_before);
          free_count.event_done(e, sink.event_q[0], sb.failures() == failures_before);
          last_event_edge = e;
        end
        fc_ref.strobe_enable = readout_enable_after(e + 1);
        fc_ref.step(e, fc_valid, fc_word, busy);
        if (fc_valid) last_strobe_edge = e;
        accept_step();
        rates.step(e, busy, fc_ref.got_bc0, fc_ref.got_l1a, sink.event_done,
                   sb.events_dropped - dropped_before);
        if (cfg.busy_check) note_busy_level();
        readout.step(e, busy, busy_quiet(), tvalid, tdata);
        pending.step(e, busy, busy_quiet(), busy_levels, fc_ref.got_l1a, fc_ref.accepted);

        // Take APB transfers after the counts of the same edge, because a write in the cycle of
        // a count clears the counter and a read takes its value at its setup edge
        apb.sample(e, pready, prdata, pslverr);
        busy_sampled = busy;
        apb_setup();
        apb_done();
        resync_step(busy);
        causes = check_busy(busy);
        readout.busy_count(busy, causes);
        pending.busy_count(e, busy, causes);
        busy_sweep_step();
        if (e > r0 + 100 && stage == 0 && resync_state == 0 && fc_ref.bc0_seen && busy && !busy_last) begin
          busy_rises++;
          if (busy_rises < 10) $display("[tb] busy rose at edge %0d", e);
        end
        if (busy && e > r0 + 10 * (g_l1a_on - g_zero)) busy_edges++;
        busy_last = busy;
        scene_step();
        if (cancels_wanted > 0) cancel_step();
        switches.step(e, r0);
        lock_wait.step(e);
        if (status_edges) status_edge_step();
        if (cfg.scene == "orbit_take") orbit_take_step();
        if (mask_edges) mask_edge_step();
        if (window_case >= 0) window_edge_step();
        if (start_case >= 0) start_edge_step();
        free_count.step(e);
        twice.step(e, fc_ref.readout_enable && fc_ref.bc0_seen && !fc_ref.phase_error);
        restart_step();
        spy.step(e, LaneStart + 10 * (g_l1a_on + 20));
        rates.sequence_step(e);
        strobes.step(e);
        if (enable_edges.active) enable_edges.step(e, busy, fc_ref.got_l1a, errors());
        if (strobes.timebase_cover) begin
          cover_bits[11] = 1;
          strobes.timebase_cover = 0;
        end
        if (strobes.sweep_cover) begin
          edge_cover[0] = 1;
          strobes.sweep_cover = 0;
        end
        edge_cover[2:1] |= sb.start_beat_cover;
        sb.start_beat_cover = '0;
        unit_reset_step();
        if (stage_step()) finished = 1;
      end
      if (e + 1 == r0) begin
        if (resets > 0) begin
          spy.first_access();
          rates.first_access();
        end
        push_config();
      end
      if (in_reset) apb.sample(e, e + 1 == r0 ? pready : 1'b0, prdata, pslverr);
      apb.drive(e);
      if (sb.aligned_frames > 0 && sb.aligned_frames % 1000 == 0 && tx_valid[0] && tx_ctrl[0])
        $display(
            "[tb] progress: %0d of %0d crossings checked at edge %0d, %0d errors so far",
            sb.aligned_frames,
            cfg.crossings,
            e,
            errors()
        );
      if (longint'(e) >= cfg.watchdog) begin
        watchdog_fired = 1;
        $display("[tb] ERROR: watchdog at edge %0d, stage %0d", e, stage);
        finished = 1;
      end
      drive(e + 1);
    end
  endtask

  function bit report();
    int total;
    int frames_sent;
    int flips_sent;
    int strays_sent;
    frames_sent = 0;
    flips_sent  = 0;
    strays_sent = 0;
    foreach (lanes[l]) begin
      frames_sent += lanes[l].frames_sent;
      flips_sent += lanes[l].flips_sent;
      strays_sent += lanes[l].strays_sent;
    end
    $display("[tb] ---------------- summary ----------------");
    cfg.show();
    $display("[tb] input lane frames %0d, payload bits flipped %0d, BC0 sent %0d", frames_sent,
             flips_sent, fc.sent_bc0);
    if (strays_sent > 0) $display("[tb] payload words sent with control set %0d", strays_sent);
    sb.summary();
    sums_ref.summary();
    spy.summary();
    rates.summary();
    readout.summary();
    pending.summary();
    strobes.summary();
    regs.summary();
    switches.summary();
    lock_wait.summary();
    enable_edges.summary();
    timing.summary();
    free_count.summary();
    twice.summary();
    if (apb.read_data_rng != null)
      $display("[tb] %0d reads with PWDATA changed inside the access phase", apb.reads_varied);
    if (reset_after_switch)
      $display("[tb] %0d resets of %0d edge%s on bank 1, %0d followed by an aligned frame equal to the model",
               resets_on_bank_one, reset_edges, sb.pick(reset_edges == 1, "", "s"), frames_after_short_reset);
    if (cfg.scene == "oot") l1c_model_study_print();
    $display(
        "[tb] accepts sent %0d, accepted %0d (while busy %0d), refused %0d, events %0d, dropped %0d",
        fc.sent_l1a, fc_ref.accepted, fc_ref.accepted_busy, fc_ref.refused, sb.events,
        sb.events_dropped);
    if (fc.model_accepts > 0)
      $display("[tb] accept model: %0d accepts in %0d crossings with accepts on, one per %.1f crossings, mean %0d",
               fc.model_accepts, fc.model_crossings,
               real'(fc.model_crossings) / real'(fc.model_accepts), fc.l1a_mean);
    else
      $display("[tb] accept model: no accepts in %0d crossings with accepts on, mean %0d",
               fc.model_crossings, fc.l1a_mean);
    $display("[tb] busy rises in traffic %0d, busy edges %0d, resets %0d", busy_rises, busy_edges,
             resets);
    busy_summary();
    $display("[tb] fast-command decoder against the model: %0d disagreements",
             fc_ref.model_errors);
    $display(
        "[tb] apb transfers %0d, apb errors %0d, protocol %0d/%0d, counters %0d, status %0d, reset %0d, run %0d",
        apb.transfers, apb_errors, apb.protocol_errors, sink.protocol_errors, counter_errors,
        status_errors, reset_errors, run_errors);
    total = errors();
    if (!sb.residual_ok()) total++;

    // The readout target: nothing lost and busy never raised at the reset busy levels, with the
    // accept model at its mean rate or above
    if (cfg.scene == "readout" && !cfg.harsh && busy_levels == 'h1820 && !readout.raises_busy())
    begin
      if (busy_rises > 0 || sb.events_dropped > 0) begin
        total++;
        $display("[tb] ERROR: readout target missed, busy rose %0d times, %0d events dropped",
                 busy_rises, sb.events_dropped);
      end
      if (fc.model_crossings == 0) begin
        total++;
        $display("[tb] ERROR: readout target not measured, the accept model never ran");
      end
      if (fc.model_accepts < fc.model_crossings / fc.l1a_mean) begin
        total++;
        $display(
            "[tb] ERROR: readout target missed, %0d accepts in %0d crossings, below one per %0d",
            fc.model_accepts, fc.model_crossings, fc.l1a_mean);
      end
    end

    // Every tower saturated: one object per class on the chip of quadrant 3 and side 1 only
    if (cfg.scene == "saturated") total += sb.saturated_errors(region_quadrant, region_side);
    total += sb.require_errors();
    total += resync_scene_errors();
    total += orbit_scene_errors();
    total += counter_scene_errors();
    total += busy_level_errors_at_end();
    total += readout.require_errors();
    total += timing.require_errors(spy.last_lane_words, rates.reject_nonzero,
                                   rates.reject_own_nonzero, rates.corners_reached());
    total += pending.require_errors();
    total += free_count.require_errors();
    if (reset_after_switch && frames_after_short_reset == 0) begin
      total++;
      $display("[tb] ERROR: no aligned frame after a reset on bank 1 matched the model");
    end
    if (apb.read_data_rng != null && apb.reads_varied < 100) begin
      total++;
      $display("[tb] ERROR: %0d reads with PWDATA changed in the access phase, at least 100 wanted",
               apb.reads_varied);
    end
    if (cfg.scene == "restart") begin
      $display("[tb] restart scene: first aligned frame at edge %0d, resyncs at %0d and %0d",
               first_aligned_edge, restart_at[0], restart_at[1]);
      if (first_aligned_edge < restart_at[1]) begin
        total++;
        $display("[tb] ERROR: the block aligned before the second resync");
      end
    end
    if (zero_after_wait >= 0) begin
      $display("[tb] %0d alignments with a crossing zero within 20 edges after the lock wait",
               zero_after_wait_alignments);
      if (zero_after_wait_alignments == 0) begin
        total++;
        $display("[tb] ERROR: no crossing zero came just after the end of a lock wait");
      end
    end
    if (status_edges) begin
      $display("[tb] %0d STATUS reads planned next to the edge at which an alignment sets it",
               status_edge_reads);
      if (status_edge_reads < 2 * status_reach + 1) begin
        total++;
        $display("[tb] ERROR: fewer than %0d STATUS reads were placed at an alignment",
                 2 * status_reach + 1);
      end
    end
    if (end_accepts) begin
      $display("[tb] %0d accepts taken at the edge at which a resync ended", accepts_at_end);
      if (accepts_at_end == 0) begin
        total++;
        $display("[tb] ERROR: no accept came at the edge at which a resync ended");
      end
    end
    if (cfg.scene == "orbit_take" && orbit_take_hits != 2) begin
      total++;
      $display("[tb] ERROR: %0d of the two CROSSING reads after an ORBIT_LENGTH write at the take edge matched the model",
               orbit_take_hits);
    end
    if (mask_edges) begin
      $display("[tb] mask edges: %0d of %0d LANE_MASK writes checked in the frames of their read beat and the next",
               mask_edge_checked, MaskEdgeCases);
      if (mask_edge_checked != MaskEdgeCases) begin
        total++;
        $display("[tb] ERROR: %0d LANE_MASK writes next to a read beat were not checked, or the lane's status differed from the model",
                 MaskEdgeCases - mask_edge_checked);
      end
    end
    if (start_case >= 0) begin
      $display("[tb] start cases: %0d of %0d realignments placed, frames read at the start + 3 aligned and equal to the model %0d, at the start + 4 with aligned clear %0d",
               start_case, StartPhases, sb.start_beat_frames[0], sb.start_beat_frames[1]);
      if (start_case < StartPhases || start_txn[StartPhases-1] != null ||
          sb.start_beat_frames[0] == 0 || sb.start_beat_frames[1] == 0) begin
        total++;
        $display("[tb] ERROR: the realignments did not start on every edge of a crossing, or no frame next to a start matched the model");
      end
    end
    if (window_case >= 0 && (window_case < 3 || window_txn[2] != null)) begin
      total++;
      $display("[tb] ERROR: %0d of the three realignments at a window's close were placed",
               window_case);
    end
    if (cancel_idle && idle_cancels_seen == 0) begin
      total++;
      $display("[tb] ERROR: no switch was cancelled while the read timebase was idle");
    end
    if (cancels_wanted > 0) begin
      $display("[tb] cancel scene: %0d of %0d switches cancelled", cancels_done, cancels_wanted);
      if (cancels_done < cancels_wanted) begin
        total++;
        $display("[tb] ERROR: the cancel scene cancelled %0d switches, expected %0d", cancels_done,
                 cancels_wanted);
      end
    end
    if (sb.require_file_bank && sums_ref.file_bank == 0) begin
      total++;
      $display("[tb] ERROR: no frame was checked on the bank of the configuration file");
    end
    if (cfg.scene == "sums") total += sums_ref.coverage_errors();
    if (sb.aligned_frames == 0) begin
      total++;
      $display("[tb] ERROR: no aligned frame was checked");
    end
    if (total == 0)
      $display(
          "[tb] PASS %s: %0d crossings, %0d events, latency %0d",
          cfg.test_name,
          sb.aligned_frames,
          sb.events,
          sb.latency_max
      );
    else $display("[tb] FAIL %s: %0d errors", cfg.test_name, total);
    return total == 0;
  endfunction
endclass
