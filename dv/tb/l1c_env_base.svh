// Testbench environment state and register checks

class l1c_env_base;
  virtual l1c_tb_if vif;
  l1c_tb_cfg cfg;
  l1c_rng rng;
  l1c_tower_store store;
  l1c_lane_phy lanes[l1c_lanes::All];
  l1c_fc_source fc;
  l1c_fc_ref fc_ref;
  l1c_apb_driver apb;
  l1c_axi_sink sink;
  l1c_scoreboard sb;
  l1c_sums_ref sums_ref;
  l1c_spy_test spy;
  l1c_rate_test rates;
  l1c_readout_test readout;
  l1c_pending_test pending;
  l1c_strobe_test strobes;
  l1c_reg_test regs;
  l1c_switch_test switches;
  l1c_lock_wait_test lock_wait;
  l1c_enable_test enable_edges;
  l1c_timing_test timing;
  l1c_free_count_test free_count;
  l1c_resync_twice_test twice;
  l1c_rng timing_rng;

  // Time and reset
  longint e = 0;
  longint reset_start = 1;
  longint r0 = 9;
  int resets = 0;
  int reset_edges = 6;
  localparam longint LaneStart = 5;

  // Settings taken from the model's configuration
  int list_addr[$];
  int list_data[$];
  int l1a_latency = 128;
  int lock_timeout = 256;
  int lock_verify = 4;
  int region_quadrant = 0;
  int region_side = 0;
  int seed_threshold = 10;
  int busy_levels = 'h1820;
  bit identity_cal = 1;
  int config_lane_mask = -1;
  longint g_zero;

  // Scene events by crossing index
  longint g_l1a_on;
  longint g_mask = -1;
  int mask_lane = -1;
  longint g_apb_resync = -1;
  longint g_reset = -1;
  longint g_switch[$];
  string switch_files[$];
  int resync_state = 0;
  longint resync_edge = 0;
  longint fc_resync_at[$];

  // Reset scene: the reset waits until BANK_SWITCH reads bank 1 active with nothing pending, and
  // the first aligned frame after it is noted
  bit reset_after_switch = 0;
  bit reset_on_bank_one = 0;
  int resets_on_bank_one = 0;
  bit check_after_reset = 0;
  int failures_at_reset = 0;
  int frames_after_short_reset = 0;

  // Resync scene: status reads, the orbit length write and the end of the cases
  longint g_resync_status[$];
  longint g_orbit_write = -1;
  longint g_resync_done = -1;
  int resyncs_queued = 0;
  int resyncs_in_event = 0;
  int resyncs_same_word = 0;
  int resync_status_reads = 0;
  int resync_drains = 0;
  int resync_over_reads = 0;

  // STATUS read set up next to the edge at which an alignment sets STATUS.aligned
  bit status_edges = 0;
  int status_reach = 1;
  longint status_window = -1;
  longint status_push = -1;
  int status_edge_reads = 0;
  l1c_apb_txn status_txn;

  // Orbit scene: the system's new orbit length and its schedule
  int new_orbit = 0;

  // Cancel scene: resyncs between the close of an alignment window and the first crossing of its
  // schedule
  int cancels_wanted = 0;
  int cancels_done = 0;
  int cancels_missed = 0;
  longint cancel_window = -1;
  l1c_apb_txn cancel_txn;
  longint cancel_target;
  longint cancel_push = -1;
  bit cancel_idle = 0;

  // Restart scene: resyncs inside the first alignment window and just before the second opens
  longint restart_at[$];
  longint first_aligned_edge = -1;

  // Crossing zero placed against the end of the lock wait after reset
  int zero_after_wait = -1;

  // Counter scene: a flood of refused accepts in corrected words and of CRC errors on one lane
  longint g_flood = -1;
  int flood_length = 65560;
  int crc_lane = 3;
  int counter_top_reads = 0;
  longint g_orbit_change = -1;
  int long_orbit_frames = 0;

  // Resync scene with drops: the sink stalls while accepts fill the descriptor queue, and a
  // resync comes in the word of the last accept
  string resync_case = "";
  longint stall_from[$];
  longint stall_until[$];
  int dropped_at_resync = 0;
  int drops_in_resync = 0;

  // Accepts on every crossing from a resync's start to three crossings after its end
  bit end_accepts = 0;
  int accepts_at_end = 0;
  int accepts_after_end = 0;

  // Orbit length written with pready_o at the take edge of an alignment, then one edge later
  int orbit_take_state = 0;
  longint orbit_take_window = -1;
  longint orbit_take_edge = -1;
  longint orbit_take_next = -1;
  longint orbit_take_push = -1;
  l1c_apb_txn orbit_take_txn[$];
  l1c_apb_txn orbit_take_read[2];
  int orbit_take_hits = 0;
  longint last_strobe_edge = -1;

  // LANE_MASK written with pready_o from four edges before to one edge after a read beat, each
  // offset once masking and once unmasking one lane
  localparam int MaskEdgeCases = 12;
  bit mask_edges = 0;
  int mask_edge_lane = -1;
  int mask_edge_case = 0;
  longint mask_edge_next = -1;
  longint mask_edge_push = -1;
  longint mask_edge_beat[MaskEdgeCases];
  l1c_apb_txn mask_edge_txn[MaskEdgeCases];
  bit [1:0] mask_edge_shown[MaskEdgeCases];
  bit [1:0] mask_edge_model[MaskEdgeCases];
  int mask_edge_frames[MaskEdgeCases];
  int mask_edge_checked = 0;
  longint last_frame_header = -1;

  // Realignments that start on every edge of a crossing, from a read beat to nine edges after it
  localparam int StartPhases = 10;
  int start_case = -1;
  longint start_next = -1;
  longint start_push = -1;
  longint start_beat[StartPhases];
  l1c_apb_txn start_txn[StartPhases];

  // Realignments that start at w0 + 15, w0 + 16 and w0 + 17 of successive windows
  int window_case = -1;
  longint window_seen = -1;
  longint window_push = -1;
  longint window_target[3];
  l1c_apb_txn window_txn[3];

  // Testbench cover events for the next edge
  bit [24:0] cover_bits = '0;
  bit [7:0] edge_cover = '0;

  // Alignments and cancelled switches of the model seen so far, and the cases they reached
  int windows_seen = 0;
  int cancels_seen = 0;
  int idle_cancels_seen = 0;
  int zero_after_wait_alignments = 0;
  bit busy_sampled = 1;

  // Run phases
  int stage = 0;
  longint stage_edge = 0;
  int epoch_accepted = 0;
  int epoch_events = 0;
  int epoch_dropped = 0;

  // Errors found by the environment
  int reset_errors = 0;
  int apb_errors = 0;
  int counter_errors = 0;
  int status_errors = 0;
  int run_errors = 0;
  int busy_rises = 0;
  int dropped_read = 0;
  longint last_event_edge = 0;
  longint busy_edges = 0;
  bit busy_last = 1;
  bit watchdog_fired = 0;

  // busy_o against every cause the model follows, on every edge from R0, and the falls after a
  // cause that held it alone: a resync, readout disabled, a phase error and the wait for BC0
  int busy_errors = 0;
  longint busy_checks = 0;
  int busy_causes_last = 0;
  bit busy_seen_last = 1;
  bit [3:0] busy_fall_cover = '0;
  int busy_falls[4] = '{0, 0, 0, 0};
  string busy_cause_name[4] = '{"a resync", "readout disabled", "a phase error", "the wait for BC0"};

  // Readout disabled and enabled again at every edge phase of the strobe, accepts held off
  bit busy_sweep = 0;
  longint sweep_base = -1;
  localparam int SweepWrites = 20;
  localparam int SweepSpacing = 71;

  // Level cases of the busy level test: edges at or above high, inside the band with busy set
  // and clear, and at or below low, and the case of this edge until check_busy counts it
  int busy_level_checks[4] = '{0, 0, 0, 0};
  int level_case = -1;
  int pending_most = 0;

  function new(virtual l1c_tb_if vif, l1c_tb_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    rng = new(longint'(cfg.seed) * 1000003 + 17);
  endfunction

  // Map a testbench scene to the model's scene
  function string model_scene();
    if (cfg.scene == "reset" || cfg.scene == "commands" || cfg.scene == "spy" ||
        cfg.scene == "rates" || cfg.scene == "resync" || cfg.scene == "orbit" ||
        cfg.scene == "counters" || cfg.scene == "strobes" || cfg.scene == "registers" ||
        cfg.scene == "cancel" || cfg.scene == "restart" || cfg.scene == "orbit_take" ||
        cfg.scene == "window_edge" || cfg.scene == "mask_edge" || cfg.scene == "switch_gap" ||
        cfg.scene == "lock_wait" || cfg.scene == "resync_edge" || cfg.scene == "enable_edge" ||
        cfg.scene == "resync_accept" || cfg.scene == "free_count" || cfg.scene == "resync_twice")
      return cfg.timing ? "oot" : "pileup";
    return cfg.scene;
  endfunction

  function bit single_object();
    return cfg.scene == "jet" || cfg.scene == "egamma" || cfg.scene == "tau";
  endfunction

  // Load the model and take its register list
  function void setup_model();
    int addr;
    int data;
    int quadrant;
    int side;
    quadrant = $test$plusargs("QUADRANT=") ? cfg.quadrant : -1;
    side = $test$plusargs("SIDE=") ? cfg.eta_side : -1;
    if (l1c_model_init(
            cfg.config_file,
            model_scene(),
            longint'(cfg.seed),
            single_object() ? cfg.eta : -1,
            single_object() ? cfg.phi : -1,
            single_object() ? cfg.et : -1,
            quadrant,
            side
        ) < 0) begin
      $fatal(1, "[tb] FAIL: model init failed for %s scene %s", cfg.config_file, model_scene());
    end
    if (cfg.oot_mean >= 0 || cfg.reject >= 0) begin
      if (l1c_model_oot_knobs(cfg.oot_mean >= 0 ? cfg.oot_mean : 100, cfg.reject >= 0 ? cfg.reject : 1) < 0)
        $fatal(1, "[tb] FAIL: model refused out-of-time mean %0d and rejection %0d", cfg.oot_mean,
               cfg.reject);
      $display("[tb] model out-of-time mean %0d%%, rejection %0d", cfg.oot_mean, cfg.reject);
    end
    if (cfg.timing_fill) begin
      l1c_model_fill_timing(1);
      $display("[tb] every timing bit set");
    end
    if ($test$plusargs("ROW26=1")) begin
      l1c_model_fill_row26(1);
      $display("[tb] word 9 of lanes 16 to 23 carries a non-zero pattern");
    end
    for (int i = 0; i < l1c_model_apb_count(); i++) begin
      void'(l1c_model_apb_get(i, addr, data));
      list_addr.push_back(addr);
      list_data.push_back(data);
      if (addr == 'h0014 && !cfg.orbit_set) cfg.orbit = data & 'hFFF;
      if (addr == 'h0028) l1a_latency = data & 'h1FF;
      if (addr == 'h0020) begin
        lock_timeout = (data >>> 16) & 'hFFFF;
        lock_verify  = data & 'hF;
      end
      if (addr == 'h0010) begin
        region_quadrant = data & 3;
        region_side = (data >> 2) & 1;
      end
      if (addr == 'h1000) seed_threshold = data & 'hFF;
      if (addr == 'h001C) config_lane_mask = data;
      if (addr == 'h0030) busy_levels = data & 'h3F3F;
      if (addr >= 'h1200 && addr < 'h1600 && data != IdentityTable[(addr>>2)&3]) identity_cal = 0;
    end
    $display("[tb] model configuration %s: %0d register writes", cfg.config_file, list_addr.size());
  endfunction

  // Queue the configuration writes, first access in the first cycle after reset
  function void push_config();
    l1c_apb_txn txn;
    int control;
    control = 1;
    l1c_lanes::timing_masked = 'h0700_0000;
    if (free_count.active) begin
      free_count.first_writes();
      return;
    end
    pending.first_writes();
    txn = new(1, 'h0014, cfg.orbit, "orbit");
    apb.push(txn);
    foreach (list_addr[i]) begin
      if (list_addr[i] == 'h0014) continue;
      if (list_addr[i] == 'h0008) begin
        control = list_data[i];
        continue;
      end

      // Keep the timing lanes masked unless they send from the start
      if (list_addr[i] == 'h001C) begin
        if (cfg.timing && !cfg.unmask_timing) l1c_lanes::timing_masked = list_data[i] & 'h0700_0000;
        txn = new(1, 'h001C, l1c_lanes::lane_mask(list_data[i]), "config");
        apb.push(txn);
        continue;
      end
      txn = new(1, list_addr[i], list_data[i], "config");
      apb.push(txn);
    end
    if ($test$plusargs("WINDOW=") || cfg.scene == "readout") begin
      txn = new(1, 'h002C, (cfg.pre << 4) | cfg.window, "window");
      apb.push(txn);
    end
    txn = new(1, 'h0008, control, "control");
    apb.push(txn);
  endfunction

  // Crossing index of the lane timebase at edge e
  function longint tx_index(longint at);
    return (at - LaneStart) / 10;
  endfunction

  // Take the model's prediction of a read at its setup edge
  function void apb_setup();
    l1c_apb_txn txn;
    int data;
    int pslverr;
    txn = apb.setup_at(e);
    if (txn == null) return;

    // Rate registers the model predicts, except the drop and busy counts
    if ((txn.addr & 'hFF00) == 'h0900) begin
      txn.data_known = l1c_model_rate_read(e, txn.addr, data) == 1;
      txn.model_data = data;
      txn.predicted  = 1;
      return;
    end
    if ((txn.addr & 'hF800) == 'h0800) return;
    txn.data_known = l1c_model_apb_read(e, txn.addr, data, pslverr) == 1;
    txn.model_data = data;
    txn.model_slverr = pslverr != 0;
    txn.model_counter = l1c_model_counter(txn.addr);
    txn.predicted = 1;

    // STATUS.busy is busy_o as sampled at the setup edge
    if (txn.addr == 'h000C) txn.model_data[3] = busy_sampled;
    if (txn.addr == 'h000C || txn.addr == 'h0040 || txn.addr == 'h0048)
      $display(
          "[apb] edge %0d: 0x%04x (%s) set up, model 0x%08x",
          e,
          txn.addr,
          txn.origin,
          txn.model_data
      );
  endfunction

  // Handle the APB transfers that ended at this edge
  function void apb_done();
    l1c_apb_txn txn;
    int pslverr;
    while (apb.done_q.size() > 0) begin
      txn = apb.done_q.pop_front();

      // Spy and rate registers are predicted by the testbench
      if ((txn.addr & 'hF800) == 'h0800) begin
        if (l1c_spy_test::is_spy(txn.addr)) spy.done(txn);
        else rates.done(txn);
        continue;
      end
      if (txn.write) begin
        pslverr = l1c_model_apb_write(txn.done_edge, txn.addr, txn.data, txn.strb);
        if (pslverr != int'(txn.slverr)) begin
          apb_errors++;
          $display("[apb] ERROR edge %0d: write 0x%04x = 0x%08x (%s) pslverr %0d, expected %0d",
                   txn.done_edge, txn.addr, txn.data, txn.origin, txn.slverr, pslverr);
        end
        if (pslverr == 0) rates.register_written(txn);
        if (!txn.slverr) begin
          if (txn.addr == 'h0008 && txn.strb[0]) fc_ref.readout_enable = txn.data[0];
          if (txn.addr == 'h0024 && txn.strb[0]) fc_ref.relearn = txn.data & 'hF;
          if (txn.addr == 'h001C) sb.lane_mask = longint'(txn.data) & 'h7FF_FFFF;
          if (txn.addr == 'h0010) begin
            region_quadrant = txn.data & 3;
            region_side = (txn.data >> 2) & 1;
            sb.quadrant = region_quadrant;
            sb.eta_side = region_side;
          end
          if (txn.addr == 'h0008 && txn.strb[0] && txn.data[1]) start_resync("CONTROL.resync");

          // Clear the decoder's own counts
          if (txn.addr == 'h0070) fc_ref.single_errors = 0;
          if (txn.addr == 'h0074) fc_ref.double_errors = 0;
          if (txn.addr == 'h0078) fc_ref.phase_errors = 0;
          if (txn.addr == 'h007C) fc_ref.bc0_errors = 0;
        end
      end else begin
        if (!txn.predicted) begin
          apb_errors++;
          $display("[apb] ERROR edge %0d: read 0x%04x (%s) ended without a setup phase at edge %0d",
                   txn.done_edge, txn.addr, txn.origin, txn.setup_edge);
          continue;
        end
        if (txn.model_slverr != txn.slverr || (txn.data_known && !txn.slverr && txn.model_data != txn.rdata) ||
            (txn.slverr && txn.rdata != 0)) begin
          apb_errors++;
          $display(
              "[apb] ERROR edge %0d: read 0x%04x = 0x%08x pslverr %0d, expected 0x%08x pslverr %0d%s",
              txn.done_edge, txn.addr, txn.rdata, txn.slverr, txn.model_data, txn.model_slverr,
              txn.data_known ? "" : " (data not predicted)");
        end
        if (txn.check_counter) check_counter(txn);
        if (txn.origin == "counter top") begin
          counter_top_reads++;
          if (txn.rdata != 'hFFFF) begin
            counter_errors++;
            $display("[apb] ERROR edge %0d: counter 0x%04x reads %0d at the top, expected 65535",
                     txn.done_edge, txn.addr, txn.rdata);
          end
        end
        if (txn.addr == 'h0064 && !txn.slverr) dropped_read = txn.rdata + rates.dropped_cleared();
        if (txn.addr == 'h000C && txn.origin == "alignment 0" && !txn.slverr && txn.rdata[0] &&
            txn.rdata == txn.model_data)
          edge_cover[3] = 1;
        if (txn.wdata_changed && txn.rdata == txn.model_data && txn.slverr == txn.model_slverr &&
            txn.data_known)
          cover_bits[24] = 1;
        if (txn.addr == 'h0018 && txn.origin == "bank before reset") bank_before_reset(txn);
        if (txn.addr == 'h000C && txn.origin == "resync") check_resync_status(txn);
        else if (txn.addr == 'h000C && txn.origin == "resync over") check_resync_over(txn);
        else if (txn.addr == 'h000C && txn.origin == "status") check_status(txn);
      end
    end
  endfunction

  // Reset once bank 1 is active and no switch is pending, or request a switch to it first
  function void bank_before_reset(l1c_apb_txn txn);
    l1c_apb_txn next;
    if (!txn.slverr && !txn.rdata[0] && txn.rdata[1]) begin
      reset_start = e + 1;
      r0 = e + 1 + reset_edges;
      reset_on_bank_one = 1;
      $display("[tb] bank 1 active at edge %0d, reset for %0d edge%s from edge %0d", e, reset_edges,
               sb.pick(reset_edges == 1, "", "s"), reset_start);
      return;
    end
    if (!txn.slverr && !txn.rdata[0]) begin
      next = new(1, 'h0018, 1, "bank switch");
      apb.push(next);
    end
    next = new(0, 'h0018, 0, "bank before reset");
    apb.push(next);
  endfunction

  function void check_counter(l1c_apb_txn txn);
    int expected;
    int slack;
    expected = txn.model_counter;
    slack = (txn.addr >= 'h0100 && (txn.addr & 'hC) == 'hC) ? 2 : 0;
    if (expected < 0) return;

    // Drops at the end of the stream are checked with the accounting
    if (txn.addr == 'h0064) return;
    if (txn.rdata > expected + slack || txn.rdata + slack < expected) begin
      counter_errors++;
      $display("[apb] ERROR edge %0d: counter 0x%04x reads %0d, model %0d", txn.done_edge,
               txn.addr, txn.rdata, expected);
    end else if (cfg.verbose > 1 || txn.rdata != 0) begin
      $display("[apb] counter 0x%04x = %0d (model %0d)", txn.addr, txn.rdata, expected);
    end
  endfunction

  // STATUS at the end of a run
  function void check_status(l1c_apb_txn txn);
    bit [31:0] s;
    s = txn.rdata;
    $display(
        "[apb] STATUS 0x%02x: aligned %0d realign_needed %0d phase_error %0d busy %0d bc0_seen %0d bank %0d",
        s[7:0], s[0], s[1], s[2], s[3], s[4], s[6]);
    if (!s[0] || s[2] || !s[4] || s[7]) begin
      status_errors++;
      $display("[apb] ERROR: STATUS 0x%02x, expected aligned, bc0 seen, no phase error or resync",
               s[7:0]);
    end
    if (cfg.scene != "links" && !rates.lane_silenced && timing.lost_lane < 0 && s[1]) begin
      status_errors++;
      $display("[apb] ERROR: realign_needed set in a scene without lane faults");
    end
  endfunction

  // STATUS a few crossings into a resync
  function void check_resync_status(l1c_apb_txn txn);
    bit [31:0] s;
    s = txn.rdata;
    resync_status_reads++;
    $display("[apb] STATUS 0x%02x during the resync: aligned %0d busy %0d resync_active %0d",
             s[7:0], s[0], s[3], s[7]);
    if (s[0] || !s[3] || !s[7]) begin
      status_errors++;
      $display(
          "[apb] ERROR: STATUS 0x%02x during a resync, expected busy and resync_active set and aligned clear",
          s[7:0]);
    end
  endfunction

  // STATUS just after busy fell at the end of a resync
  function void check_resync_over(l1c_apb_txn txn);
    bit [31:0] s;
    s = txn.rdata;
    resync_over_reads++;
    $display("[apb] STATUS 0x%02x after the resync: aligned %0d busy %0d resync_active %0d",
             s[7:0], s[0], s[3], s[7]);
    if (!s[0] || s[3] || s[7]) begin
      status_errors++;
      $display(
          "[apb] ERROR: STATUS 0x%02x after busy fell, expected aligned set and busy and resync_active clear",
          s[7:0]);
    end
  endfunction

  // Take the level case of an edge on which only the pending events and the ring lifetime can
  // raise busy_o. Inside the band, check_busy tells set from clear by the model's level state.
  function void note_busy_level();
    int pending;
    int high;
    int low;
    bit quiet;
    level_case = -1;
    quiet = stage == 0 && resync_state == 0 && fc_ref.bc0_seen && !fc_ref.phase_error;
    if (!quiet || !fc_ref.readout_enable || tx_index(e) < g_l1a_on) return;
    pending = l1c_model_pending();
    if (pending > pending_most) pending_most = pending;
    high = busy_levels & 'h3F;
    low = (busy_levels >> 8) & 'h3F;
    level_case = pending >= high ? 0 : pending <= low ? 3 : 1;
  endfunction

  // Compare busy_o with every cause of the model, after every other report of the edge, and
  // return the causes
  function int check_busy(bit busy);
    int causes;
    causes = l1c_model_busy(e);
    busy_checks++;
    if (busy != (causes != 0)) begin
      busy_errors++;
      if (busy_errors < 10)
        $display(
            "[tb] ERROR edge %0d: busy_o %0d, the model gives %0d (causes 0x%02x, 0x%02x at the edge before, %0d pending)",
            e, busy, causes != 0, causes, busy_causes_last, l1c_model_pending());
    end

    // Note a fall after one cause alone held busy
    if (busy_seen_last && !busy && causes == 0)
      for (int c = 0; c < 4; c++)
      if (busy_causes_last == (8 << c)) begin
        busy_falls[c]++;
        busy_fall_cover[c] = 1;
        if (busy_falls[c] <= 3) $display("[tb] busy fell at edge %0d after %s", e, busy_cause_name[c]);
      end
    busy_causes_last = causes;
    busy_seen_last = busy;

    // Count the level case of the edge
    if (level_case == 1 && !causes[0]) level_case = 2;
    if (level_case >= 0) busy_level_checks[level_case]++;
    level_case = -1;
    return causes;
  endfunction

  function void busy_sweep_step();
    l1c_apb_txn txn;
    longint k;
    if (sweep_base < 0 || e < sweep_base) return;
    k = e - sweep_base;
    if (k < SweepWrites * SweepSpacing) begin
      int i;
      int offset;
      i = int'(k / SweepSpacing);
      offset = int'(k % SweepSpacing);
      if (offset == 0) begin
        txn = new(1, 'h0008, 0, "sweep disable");
        apb.push(txn);
      end
      if (offset == 5 + 3 * (i % 5)) begin
        txn = new(1, 'h0008, 1, "sweep enable");
        apb.push(txn);
      end
    end
    if (k == SweepWrites * SweepSpacing + 100) begin
      if (stage == 0 && resync_state == 0) fc.l1a_enable = 1;
      $display("[tb] readout sweep over at edge %0d", e);
      sweep_base = -1;
    end
  endfunction

  function void busy_summary();
    $display(
        "[tb] busy_o checked on %0d edges, %0d errors, falls after a resync %0d, readout disabled %0d, a phase error %0d, the wait for BC0 %0d",
        busy_checks, busy_errors, busy_falls[0], busy_falls[1], busy_falls[2], busy_falls[3]);

    // The sweep must see busy fall after each cause alone
    if (busy_sweep)
      foreach (busy_falls[c])
      if (busy_falls[c] == 0) begin
        run_errors++;
        $display("[tb] ERROR: busy never fell after %s alone", busy_cause_name[c]);
      end
  endfunction

  // CONTROL.readout_enable as it stands after edge at. A CONTROL write still in flight counts
  // when its pready_o, three edges after its setup edge, is sampled at that edge or earlier.
  function bit readout_enable_after(longint at);
    l1c_apb_txn txn;
    txn = apb.current;
    if (txn != null && txn.write && txn.addr == 'h0008 && txn.strb[0] && txn.setup_edge + 3 <= at)
      return txn.data[0];
    return fc_ref.readout_enable;
  endfunction

  // Only the pending events can raise busy_o at this edge
  function bit busy_quiet();
    return resync_state == 0 && fc_ref.bc0_seen && !fc_ref.phase_error && fc_ref.readout_enable;
  endfunction

  // Every busy case of the level test was reached, with nothing dropped
  function int busy_level_errors_at_end();
    if (!cfg.busy_check) return 0;
    $display(
        "[tb] busy levels 0x%04x: %0d edges at or above high, %0d in the band set and %0d clear, %0d at or below low, at most %0d pending",
        busy_levels, busy_level_checks[0], busy_level_checks[1], busy_level_checks[2],
        busy_level_checks[3], pending_most);
    if (busy_level_checks[0] == 0 || busy_level_checks[1] == 0 || busy_level_checks[2] == 0 ||
        busy_level_checks[3] == 0 || sb.events_dropped > 0 || pending_most >= 32) begin
      $display(
          "[tb] ERROR: the busy level test must check every level case with fewer than 32 events pending and none dropped");
      return 1;
    end
    return 0;
  endfunction

  // Accepted events whose last beat has not been taken, leaving out the drops the model has found
  function int outstanding_events();
    return (fc_ref.accepted - epoch_accepted) - (sb.events - (epoch_events - epoch_dropped)) -
        l1c_model_accepts_dropped();
  endfunction

  // Reads of the final state
  function void push_final_reads();
    l1c_apb_txn txn;
    int counters[$];
    counters = '{'h0060, 'h0064, 'h0068, 'h006C, 'h0070, 'h0074, 'h0078, 'h007C, 'h0080};
    for (int l = 0; l < l1c_lanes::All; l++)
    for (int k = 0; k < 4; k++) counters.push_back('h0100 + 16 * l + 4 * k);
    txn = new(0, 'h000C, 0, "status");
    apb.push(txn);

    // Lanes outside the last alignment window read as cleared
    if (cfg.scene == "links") begin
      txn = new(0, 'h0050, 0, "aligned lanes");
      apb.push(txn);
    end
    foreach (counters[i]) begin
      txn = new(0, counters[i], 0, "counter");
      txn.check_counter = 1;
      apb.push(txn);
    end
    foreach (list_addr[i]) begin
      txn = new(0, list_addr[i], 0, "readback");
      apb.push(txn);
      if (list_addr[i] >= 'h1000 && list_addr[i] < 'h1600) begin
        txn = new(0, list_addr[i] + 'h2000, 0, "mirror");
        apb.push(txn);
      end
    end
    spy.push_register_reads("final");
    rates.push_results("final");
    txn = new(0, 'h0000, 0, "id");
    apb.push(txn);
    txn = new(0, 'h0004, 0, "version");
    apb.push(txn);

    // Accesses that must fail
    txn = new(1, 'h0000, 'h1234, "read-only");
    apb.push(txn);
    txn = new(0, 'h0814, 0, "unmapped");
    apb.push(txn);
    txn = new(1, 'h0920, 1, "read-only");
    apb.push(txn);
    txn = new(1, 'h002C, 'h06, "window");
    apb.push(txn);
    txn = new(1, 'h0014, 8, "orbit");
    apb.push(txn);
    txn = new(1, 'h3000, 1, "mirror");
    apb.push(txn);
  endfunction

  // Follow a resync: busy rises, then falls when the block is aligned and drained
  function void start_resync(string how);
    int pending;
    bit same_word;
    pending   = outstanding_events();
    same_word = how == "fast command" && fc_ref.got_l1a;
    if (pending >= 2) begin
      resyncs_queued++;
      cover_bits[6] = 1;
    end
    if (sink.beats_q.size() > 0) begin
      resyncs_in_event++;
      cover_bits[7] = 1;
    end
    if (same_word) begin
      resyncs_same_word++;
      cover_bits[8] = 1;
    end
    $display("[tb] resync with %0d accepted events unsent, %0d beats of an event taken%s", pending,
             sink.beats_q.size(), sb.pick(same_word, ", an accept in the same word", ""));
    if (cfg.scene == "resync" && pending < 2) begin
      run_errors++;
      $display("[tb] ERROR: the resync scene needs at least two events queued at each resync");
    end
    resync_state = 1;
    resync_edge = e;
    sb.realign_from = e;
    sb.realign_start = how == "fast command" ? e + 2 : e + 1;
    dropped_at_resync = l1c_model_accepts_dropped();
    accepts_after_end = 0;
    fc.l1a_enable = 0;
    $display("[tb] resync by %s at edge %0d", how, e);
  endfunction

  // Every accept not refused gave one event or was dropped while busy
  function void check_accounting();
    int accepted;
    int seen;
    int dropped;
    int stream_dropped;
    accepted = fc_ref.accepted - epoch_accepted;
    seen = sb.events - epoch_events + sb.events_dropped;
    stream_dropped = sb.events_dropped - epoch_dropped;
    dropped = dropped_read > stream_dropped ? dropped_read - stream_dropped : 0;
    $display(
        "[tb] accepts %0d since reset: %0d events, %0d dropped in the stream, CNT_DROPPED %0d, %0d while busy",
        accepted, sb.events - epoch_events, stream_dropped, dropped_read, fc_ref.accepted_busy);
    if (accepted != seen + dropped) begin
      run_errors++;
      $display("[tb] ERROR: %0d accepted events never came out", accepted - seen - dropped);
    end
    if (dropped_read > fc_ref.accepted_busy || dropped_read < stream_dropped) begin
      run_errors++;
      $display("[tb] ERROR: CNT_DROPPED %0d outside %0d to %0d", dropped_read, stream_dropped,
               fc_ref.accepted_busy);
    end
  endfunction

  // Each resync case of the resync scene reached its condition
  function int resync_scene_errors();
    if (cfg.scene != "resync") return 0;
    $display(
        "[tb] resync scene: %0d resyncs with events queued, %0d inside an event, %0d with an accept in the word, %0d status reads during and %0d after, %0d drains checked, %0d events without data",
        resyncs_queued, resyncs_in_event, resyncs_same_word, resync_status_reads,
        resync_over_reads, resync_drains, sb.events_nodata);

    if (resync_case == "drop") begin
      $display("[tb] resync scene with drops: %0d resyncs ended after an accept dropped in them",
               drops_in_resync);
      if (resyncs_same_word < 3 || drops_in_resync < 3 || resync_over_reads < 3 ||
          resync_drains < 3 || sb.events_nodata > 0) begin
        $display("[tb] ERROR: the resync scene with drops did not reach every case");
        return 1;
      end
      return 0;
    end

    // Records of accepted events stay valid, because the ring keeps being written
    if (resyncs_queued < 3 || resyncs_in_event < 1 || resyncs_same_word < 1 ||
        resync_status_reads < 3 || resync_over_reads < 3 || resync_drains < 3 ||
        sb.events_nodata > 0) begin
      $display("[tb] ERROR: the resync scene did not reach every case");
      return 1;
    end
    return 0;
  endfunction

  // The changed orbit length was in effect after the resync
  function int orbit_scene_errors();
    if (cfg.scene != "orbit") return 0;
    $display("[tb] orbit scene: %0d aligned frames numbered %0d or above", long_orbit_frames,
             cfg.orbit);
    if (long_orbit_frames == 0) begin
      $display("[tb] ERROR: no aligned frame carried a crossing number of the new orbit length");
      return 1;
    end
    return 0;
  endfunction

  // Every counter of the flood was read at 0xFFFF
  function int counter_scene_errors();
    if (cfg.scene != "counters") return 0;
    $display("[tb] counter scene: %0d reads at the top", counter_top_reads);
    if (counter_top_reads != 3) begin
      $display("[tb] ERROR: the counter scene read %0d counters at the top, expected 3",
               counter_top_reads);
      return 1;
    end
    return 0;
  endfunction

  function int errors();
    return sb.failures() + reset_errors + apb_errors + apb.protocol_errors + sink.protocol_errors +
        counter_errors + status_errors + run_errors + int'(watchdog_fired) + sums_ref.errors +
        spy.errors + rates.errors + strobes.errors + regs.errors + switches.errors + lock_wait.errors +
        enable_edges.errors + timing.errors + free_count.errors + twice.errors +
        busy_errors +
        fc_ref.model_errors + readout.errors + pending.errors;
  endfunction

endclass
