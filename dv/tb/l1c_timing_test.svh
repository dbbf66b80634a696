// Timing lane and rejection tests

class l1c_timing_test;
  l1c_tb_cfg cfg;
  l1c_apb_driver apb;
  l1c_scoreboard sb;
  l1c_fc_source fc;
  l1c_tower_store store;
  l1c_lane_phy lanes[l1c_lanes::All];
  l1c_rng rng;
  string case_name = "";

  // Plan by input crossing index
  longint g_join = -1;
  longint g_drop = -1;
  longint g_lost_mask = -1;
  longint g_switch = -1;
  longint g_flip = -1;
  int lost_lane = -1;
  int latest_tower_skew = 0;
  int latest_timing_skew = 0;
  bit full_spread = 0;

  // Rejection settings and pileup threshold of the configuration file
  bit [31:0] reject_mask[2] = '{0, 0};
  int ceiling[2] = '{255, 255};
  int pileup_threshold = 6;
  bit identity_cal = 0;
  int counts_compared = 0;

  // Edges of the writes that changed the timing lanes
  l1c_apb_txn join_txn;
  l1c_apb_txn lost_txn;

  // Frames and records seen
  int frames_masked = 0;
  int frames_joined = 0;
  int frames_lost = 0;
  int frames_lost_masked = 0;
  int frames_spread_masked = 0;
  int frames_counted = 0;
  int frames_rho_moved = 0;
  int records = 0;
  int records_flagged = 0;
  int records_rejected = 0;
  int records_both_rejected = 0;
  int records_all_rejected = 0;
  int records_partial = 0;
  int records_kept = 0;
  int records_saturated = 0;
  int crc_records = 0;
  int switch_events = 0;

  int errors = 0;
  bit [15:0] cover_bits = '0;

  function new(l1c_tb_cfg cfg, l1c_apb_driver apb, l1c_scoreboard sb, l1c_fc_source fc,
               l1c_tower_store store);
    this.cfg = cfg;
    this.apb = apb;
    this.sb = sb;
    this.fc = fc;
    this.store = store;
    rng = new(longint'(cfg.seed) * 4099 + 61);
    void'($value$plusargs("TIMING_CASE=%s", case_name));
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= 20) $display("[timing] ERROR: %s", text);
  endfunction

  // Plan the lane events from the crossing at which accepts start
  function void plan(longint g_l1a_on, int l1a_latency, int list_addr[$], int list_data[$],
                     bit identity_cal, output longint done_index);
    done_index = -1;
    this.identity_cal = identity_cal;
    foreach (list_addr[i]) begin
      if (list_addr[i] == 'h1004) pileup_threshold = list_data[i] & 'hFF;
      if (list_addr[i] == 'h1030) reject_mask[0] = list_data[i];
      if (list_addr[i] == 'h1034) reject_mask[1] = list_data[i];
      if (list_addr[i] == 'h1038) ceiling = '{list_data[i] & 'hFF, (list_data[i] >> 8) & 'hFF};
    end
    for (int l = 0; l < l1c_lanes::Towers; l++)
    if (lanes[l].skew > latest_tower_skew) latest_tower_skew = lanes[l].skew;
    for (int l = l1c_lanes::Towers; l < l1c_lanes::All; l++)
    if (!lanes[l].silent && lanes[l].skew > latest_timing_skew) latest_timing_skew = lanes[l].skew;
    full_spread = spread_of(0, l1c_lanes::Towers) == 16 &&
        spread_of(l1c_lanes::Towers, l1c_lanes::All) == 16;

    // Unmask and resync once the accepts have read the masked lanes for a while
    if (cfg.unmask_timing) begin
      g_join = g_l1a_on + 150;
      done_index = g_join + 4 * cfg.orbit;
      $display(
          "[timing] timing lanes (skew %0d, towers up to %0d) unmasked with a resync at index %0d",
          latest_timing_skew, latest_tower_skew, g_join);
    end

    // Lose a timing lane in mid-orbit, read its crossing out, and mask it 30 crossings later
    if (cfg.drop_lane >= l1c_lanes::Towers && cfg.drop_lane < l1c_lanes::All) begin
      lost_lane = cfg.drop_lane;
      g_drop = g_l1a_on + 80;
      while (store.crossing_of(g_drop) != cfg.orbit / 2) g_drop++;
      lanes[lost_lane].loss_edge = lanes[lost_lane].header_edge(g_drop) + 5;
      g_lost_mask = g_drop + 30;
      fc.extra[g_drop+l1a_latency] = 4'b0010;
      fc.extra[g_drop+l1a_latency+20] = 4'b0010;
      fc.extra[g_lost_mask+l1a_latency+20] = 4'b0010;
      done_index = g_lost_mask + l1a_latency + 200;
      $display("[timing] lane %0d lost inside crossing index %0d (edge %0d), masked at index %0d",
               lost_lane, g_drop, lanes[lost_lane].loss_edge, g_lost_mask);
      full_spread &= lanes[lost_lane].skew == 0 || lanes[lost_lane].skew == 16;
      $display(
          "[timing] lost lane skew %0d, tower lanes %0d edges apart, timing lanes %0d edges apart",
          lanes[lost_lane].skew, spread_of(0, l1c_lanes::Towers),
          spread_of(l1c_lanes::Towers, l1c_lanes::All));
    end

    // CRC errors on one lane, each in a crossing that an accept reads out
    if (cfg.crc_lane >= 0) begin
      for (int i = 0; i < cfg.crc_errors; i++) begin
        longint g;
        g = g_l1a_on + 40 + 61 * i;
        lanes[cfg.crc_lane].flip_bit[g] = rng.below(512);
        fc.extra[g+l1a_latency] = 4'b0010;
        $display("[timing] payload bit %0d of lane %0d flipped in crossing index %0d, read out",
                 lanes[cfg.crc_lane].flip_bit[g], cfg.crc_lane, g);
      end
      done_index = g_l1a_on + 40 + 61 * cfg.crc_errors + l1a_latency + 100;
    end

    // Switch banks at a crossing zero with accepts in flight and windows across the switch
    if (cfg.switch_file != "") begin
      g_flip = g_l1a_on + cfg.orbit;
      while (store.crossing_of(g_flip) != 0) g_flip++;
      g_switch = g_flip - 180;
      for (int k = 0; k < 8; k++) fc.extra[g_flip-20+3*k] = 4'b0010;
      for (int k = 0; k < 8; k++) fc.extra[g_flip+l1a_latency-6+2*k] = 4'b0010;
      done_index = g_flip + l1a_latency + 200;
      $display("[timing] bank switch to %s requested at index %0d for crossing zero at %0d",
               cfg.switch_file, g_switch, g_flip);
    end
  endfunction

  // Measure the skew spread of the sending lanes from first up to last
  function int spread_of(int first, int last);
    int earliest;
    int latest;
    earliest = 16;
    latest = 0;
    for (int l = first; l < last; l++) begin
      if (lanes[l].silent) continue;
      if (lanes[l].skew < earliest) earliest = lanes[l].skew;
      if (lanes[l].skew > latest) latest = lanes[l].skew;
    end
    return latest - earliest;
  endfunction

  // Scene actions at crossing index g
  function void crossing(longint g, longint e);
    l1c_apb_txn txn;
    if (g_join >= 0 && g == g_join - 30) fc.l1a_enable = 0;
    if (g == g_join) begin
      l1c_lanes::timing_masked = 0;
      join_txn = new(1, 'h001C, l1c_lanes::lane_mask(0), "timing unmask");
      apb.push(join_txn);
      txn = new(1, 'h0008, 3, "timing resync");
      apb.push(txn);
      $display("[timing] edge %0d: timing lanes unmasked, CONTROL.resync", e);
    end
    if (g == g_lost_mask) begin
      l1c_lanes::timing_masked |= 1 << lost_lane;
      lost_txn = new(1, 'h001C, l1c_lanes::lane_mask(0), "timing lane lost");
      apb.push(lost_txn);
      $display("[timing] edge %0d: lane %0d masked", e, lost_lane);
    end
  endfunction

  // Core towers of input crossing g whose pileup membership rejection changes, by the file's
  // settings under the identity calibration, from the lane words sent
  function int towers_moved(longint g);
    bit [15:0] tower;
    bit [63:0] bits;
    int raw[2];
    int kept[2];
    int moved;
    moved = 0;
    for (int r = 4; r <= 21; r++) begin
      bits = store.timing_bits(g, r);
      for (int c = 0; c < 32; c++) begin
        tower = store.tower(g, r, c);
        raw   = '{int'(tower[7:0]), int'(tower[15:8])};
        for (int k = 0; k < 2; k++)
        kept[k] = (bits[2*c+k] && reject_mask[k][c] && raw[k] <= ceiling[k] && raw[k] != 255) ?
              0 : raw[k];
        if ((raw[0] + raw[1] < pileup_threshold) != (kept[0] + kept[1] < pileup_threshold)) moved++;
      end
    end
    return moved;
  endfunction

  // Flagged and rejected core deposits of input crossing g from the lane words sent, ECAL and
  // HCAL flagged, then ECAL and HCAL rejected, by the file's settings
  function void core_counts(longint g, output int counts[4]);
    bit [15:0] tower;
    bit [63:0] bits;
    int raw;
    counts = '{0, 0, 0, 0};
    for (int r = 4; r <= 21; r++) begin
      bits = store.timing_bits(g, r);
      for (int c = 4; c < 32; c++) begin
        tower = store.tower(g, r, c);
        for (int k = 0; k < 2; k++) begin
          if (!bits[2*c+k]) continue;
          raw = int'(tower[8*k+:8]);
          counts[k]++;
          if (reject_mask[k][c] && raw <= ceiling[k] && raw != 255) counts[2+k]++;
        end
      end
    end
  endfunction

  // Output frame compared: follow the timing lane bits of its link quality word
  function void frame(longint header_edge, longint g);
    bit [63:0] link;
    bit same;
    bit timing_missing;
    bit timing_present;
    link = sb.expected_words[0][9];
    same = 1;
    for (int lane = 0; lane < 3; lane++)
    for (int k = 0; k < 10; k++)
    if (sb.actual_words[lane][k] != sb.expected_words[lane][k]) same = 0;
    if (!link[48] || !same) return;
    timing_missing = link[51] && link[53] && link[55];
    timing_present = !link[51] && !link[53] && !link[55];
    if (timing_missing && l1c_lanes::timing_masked == 'h0700_0000) begin
      frames_masked++;
      cover_bits[0] = 1;
    end
    if (join_txn != null && join_txn.done_edge > 0 && header_edge > join_txn.done_edge &&
        timing_present) begin
      frames_joined++;
      cover_bits[1] = 1;
      if (latest_timing_skew > latest_tower_skew) cover_bits[2] = 1;
    end
    if (lost_lane >= 0 && header_edge > lanes[lost_lane].loss_edge + 60 &&
        link[l1c_lanes::missing_bit(
            lost_lane
        )]) begin
      if (lost_txn == null || lost_txn.done_edge <= 0 || header_edge < lost_txn.done_edge + 60) begin
        frames_lost++;
        cover_bits[3] = 1;
      end else begin
        frames_lost_masked++;
        cover_bits[4] = 1;
        if (full_spread) begin
          frames_spread_masked++;
          cover_bits[15] = 1;
        end
      end
    end
    if (sb.counts_known) frames_counted++;

    // The model's counts against the lane words, where every timing lane arrived whole and the
    // file's settings are active (bank 1, after the switch that the configuration requested)
    if (sb.counts_known && identity_cal && link[50] && timing_present && !link[52] &&
        !link[54] && !link[56]) begin
      int counts[4];
      core_counts(g, counts);
      counts_compared++;
      if (counts != sb.expected_counts)
        fail($sformatf(
             "crossing index %0d: model counts %0d/%0d/%0d/%0d, lane words give %0d/%0d/%0d/%0d",
             g,
             sb.expected_counts[0],
             sb.expected_counts[1],
             sb.expected_counts[2],
             sb.expected_counts[3],
             counts[0],
             counts[1],
             counts[2],
             counts[3]
             ));
    end
    if (case_name == "rho" && link[50] && timing_present && towers_moved(g) > 0) begin
      frames_rho_moved++;
      cover_bits[11] = 1;
    end
  endfunction

  // Record word w of record r of an event
  static function bit [63:0] record_word(const ref bit [255:0] beats_q[$], input int r,
                                         input int w);
    return beats_q[1+6*r+w/4][64*(w%4)+:64];
  endfunction

  // Readout event taken and compared: check and follow the counts of each record
  function void event_done(const ref bit [255:0] beats_q[$], input bit matched);
    int count;
    bit [63:0] link;
    bit [63:0] flagged;
    bit [63:0] rejected;
    int first_kept;
    int last_rejected_bank;
    bit saw_zero;
    if (beats_q.size() < 7 || beats_q[0][59]) return;
    count = (beats_q.size() - 1) / 6;
    saw_zero = 0;
    first_kept = -1;
    for (int r = 0; r < count; r++) begin
      int fe;
      int fh;
      int re;
      int rh;
      link = record_word(beats_q, r, 20);
      flagged = record_word(beats_q, r, 22);
      rejected = record_word(beats_q, r, 23);
      fe = int'(flagged[8:0]);
      fh = int'(flagged[40:32]);
      re = int'(rejected[8:0]);
      rh = int'(rejected[40:32]);
      records++;

      // Rules that hold whatever the scene
      if ((flagged & ~64'h0000_01FF_0000_01FF) != 0 || (rejected & ~64'h0000_01FF_0000_01FF) != 0)
        fail($sformatf(
             "event %0d record %0d: count words %016x %016x have bits outside 8:0 and 40:32",
             beats_q[0][23:0],
             r,
             flagged,
             rejected
             ));
      if (re > fe || rh > fh)
        fail($sformatf(
             "event %0d record %0d: rejected %0d/%0d above flagged %0d/%0d",
             beats_q[0][23:0],
             r,
             re,
             rh,
             fe,
             fh
             ));
      if (fe > 504 || fh > 504)
        fail($sformatf(
             "event %0d record %0d: flagged %0d/%0d above the 504 core towers",
             beats_q[0][23:0],
             r,
             fe,
             fh
             ));
      if ((!link[48] || (link[51] && link[53] && link[55])) && (fe | fh | re | rh) != 0)
        fail($sformatf(
             "event %0d record %0d: counts %0d/%0d/%0d/%0d with no timing lane read",
             beats_q[0][23:0],
             r,
             fe,
             fh,
             re,
             rh
             ));
      if (!matched) continue;

      if (fe + fh > 0) records_flagged++;
      if (re + rh > 0) records_rejected++;
      if (re > 0 && rh > 0) begin
        records_both_rejected++;
        cover_bits[14] = 1;
      end
      if (fe + fh > 0 && re == fe && rh == fh) begin
        records_all_rejected++;
        cover_bits[9] = 1;
      end
      if (re + rh > 0 && re + rh < fe + fh) begin
        records_partial++;
        cover_bits[10] = 1;
      end
      if (fe + fh > 0 && re + rh == 0) begin
        records_kept++;
        cover_bits[8] = 1;
      end
      if (cfg.crc_lane >= 0 && link[l1c_lanes::crc_bit(cfg.crc_lane)]) begin
        crc_records++;
        cover_bits[5] = 1;
      end

      // Every deposit saturated and flagged: none rejected
      if (cfg.timing_fill && link[48] && !link[51] && !link[53] && !link[55]) begin
        if (fe != 504 || fh != 504 || re != 0 || rh != 0)
          fail($sformatf(
               "event %0d record %0d: flagged %0d/%0d rejected %0d/%0d, expected 504/504 and 0/0",
               beats_q[0][23:0],
               r,
               fe,
               fh,
               re,
               rh
               ));
        else begin
          records_saturated++;
          cover_bits[6] = 1;
        end
      end

      // A window across the bank switch: kept on the old bank, rejected on the new one
      if (cfg.switch_file != "") begin
        if (fe + fh > 0 && re + rh == 0) begin
          saw_zero   = 1;
          first_kept = int'(link[50]);
        end else if (saw_zero && re + rh > 0 && int'(link[50]) != first_kept) begin
          switch_events++;
          cover_bits[7] = 1;
          saw_zero = 0;
        end
      end
    end
  endfunction

  // Reach checks of the chosen case
  function int require_errors(int spy_words, int rate_reads, int rate_own_reads,
                             int rate_corners);
    int total;
    total = 0;
    case (case_name)
      "join", "join_late": begin
        if (frames_masked == 0 || frames_joined < 50) begin
          total++;
          $display(
              "[timing] ERROR: %0d frames with the timing lanes masked and %0d after they joined, expected some and 50",
              frames_masked, frames_joined);
        end
        if (case_name == "join_late" && latest_timing_skew <= latest_tower_skew) begin
          total++;
          $display("[timing] ERROR: timing lane skew %0d is not behind the tower lanes (%0d)",
                   latest_timing_skew, latest_tower_skew);
        end
      end
      "lane_lost", "lane_lost_spread": begin
        if (frames_lost == 0 || frames_lost_masked == 0) begin
          total++;
          $display(
              "[timing] ERROR: %0d frames with lane %0d lost and %0d after its mask, both must occur",
              frames_lost, lost_lane, frames_lost_masked);
        end
        if (case_name == "lane_lost_spread" && frames_spread_masked == 0) begin
          total++;
          $display(
              "[timing] ERROR: no frame after the mask of lane %0d with the tower and timing lanes each 16 edges apart and the lost lane at one end",
              lost_lane);
        end
      end
      "crc_readout":
      if (crc_records == 0) begin
        total++;
        $display("[timing] ERROR: no record read out with the CRC error of lane %0d", cfg.crc_lane);
      end
      "saturated":
      if (records_saturated == 0) begin
        total++;
        $display("[timing] ERROR: no record with every deposit saturated and flagged");
      end
      "switch":
      if (switch_events == 0) begin
        total++;
        $display("[timing] ERROR: no event read a window across the switch that enabled rejection");
      end
      "ceiling0":
      if (records_kept == 0) begin
        total++;
        $display("[timing] ERROR: no record with flagged deposits kept");
      end
      "ceiling255":
      if (records_all_rejected == 0) begin
        total++;
        $display("[timing] ERROR: no record with every flagged deposit rejected");
      end
      "one_column":
      if (records_partial == 0) begin
        total++;
        $display("[timing] ERROR: no record with part of its flagged deposits rejected");
      end
      "rho":
      if (frames_rho_moved == 0) begin
        total++;
        $display(
            "[timing] ERROR: no crossing in which rejection moved a tower across the pileup threshold");
      end
      "spy":
      if (spy_words == 0) begin
        total++;
        $display("[timing] ERROR: no lane 26 word with bits set was read back from the spy buffer");
      end
      "rates", "rates_corners": begin
        if (rate_reads == 0) begin
          total++;
          $display("[timing] ERROR: no rejected deposit result read above zero");
        end
        if (rate_own_reads == 0) begin
          total++;
          $display(
              "[timing] ERROR: no rejected deposit result above zero matched the count from the lane words");
        end
        if (case_name == "rates_corners" && rate_corners == 0) begin
          total++;
          $display(
              "[timing] ERROR: no flagged deposit at a ceiling, one above it, saturated at or below it, or in a disabled column");
        end
      end
      "oot":
      if (records_both_rejected == 0) begin
        total++;
        $display("[timing] ERROR: no record with ECAL and HCAL deposits rejected");
      end
      "": ;
      default: begin
        total++;
        $display("[timing] ERROR: unknown case %s", case_name);
      end
    endcase
    if ((case_name == "rho" || case_name == "oot") && frames_counted == 0) begin
      total++;
      $display("[timing] ERROR: the model gave no counts for any frame");
    end
    return total;
  endfunction

  function void summary();
    if (!cfg.timing && case_name == "" && records_flagged == 0 && errors == 0) return;
    $display(
        "[timing] frames: %0d with the timing lanes masked, %0d after the join, %0d with lane %0d lost, %0d after its mask (%0d at full spread), %0d with model counts (%0d against the lane words), %0d with pileup moved",
        frames_masked, frames_joined, frames_lost, lost_lane, frames_lost_masked,
        frames_spread_masked, frames_counted, counts_compared, frames_rho_moved);
    $display(
        "[timing] records: %0d, flagged %0d, rejected %0d (both kinds %0d), all rejected %0d, part %0d, kept %0d, saturated %0d, CRC %0d, switch events %0d, errors %0d",
        records, records_flagged, records_rejected, records_both_rejected, records_all_rejected,
        records_partial, records_kept, records_saturated, crc_records, switch_events, errors);
  endfunction
endclass
