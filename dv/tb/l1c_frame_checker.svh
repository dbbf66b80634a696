// Output frame checks

typedef enum int {
  GroupHeader,
  GroupJets,
  GroupEgamma,
  GroupTau,
  GroupSums,
  GroupLink,
  GroupTiming,
  GroupEventHeader,
  GroupEventJets,
  GroupEventEgamma,
  GroupEventTau,
  GroupEventSums,
  GroupEventOther,
  GroupCount
} l1c_group_e;

class l1c_frame_checker;
  l1c_tb_cfg cfg;
  l1c_tower_store store;
  l1c_lane_phy lanes[l1c_lanes::All];

  // Field groups
  string group_name[GroupCount];
  int group_checked[GroupCount];
  int group_errors[GroupCount];

  // Expected frame
  bit have_expected;
  longint expected_edge;
  int expected_crossing;
  int expected_serial;

  // Out-of-time counts of the expected frame's crossing: flagged ECAL, HCAL, rejected ECAL, HCAL
  bit timing_counts_wanted = 0;
  bit counts_known = 0;
  int expected_counts[4];
  bit [63:0] expected_words[3][10];
  bit residual_valid[2][12];
  real residual_fixed[2][12];
  real residual_double[2][12];
  bit late_reported;

  // Frame on the output lanes
  int capture_word = -1;
  longint capture_edge;
  bit [63:0] actual_words[3][10];
  bit [63:0] previous_words[3][10];
  bit have_previous;

  // Frame sequence
  int frames = 0;
  int aligned_frames = 0;
  int alignments = 0;
  bit last_aligned;
  longint last_header_edge = -1;
  int previous_crossing = -1;
  int gap_errors = 0;
  int sequence_errors = 0;
  int unexpected_frames = 0;
  int missing_frames = 0;
  int valid_errors = 0;
  int crc_chain_errors = 0;
  longint realign_from = -1000000;
  longint realign_start = -1000000;
  int resync_frames = 0;
  bit resync_frame_cover = 0;
  int start_beat_frames[2] = '{0, 0};
  bit [1:0] start_beat_cover = '0;

  // Latency
  int latency_min = 1 << 30;
  int latency_max = -(1 << 30);
  int latency_bad = 0;
  int latency_count = 0;
  int aligned_skew = 0;
  longint lane_mask = 'h0700_0000;

  // Seeds
  bit seed_check = 0;
  int seed_threshold = 10;
  int quadrant = 0;
  int eta_side = 0;
  int seed_frames = 0;
  int seed_errors = 0;
  int saturated_jets = 0;
  int seed_exclusion_errors = 0;
  int sort_errors = 0;
  int jets_seen = 0;

  // e/gamma and tau objects, class 0 on lane 1 and class 1 on lane 2
  l1c_cluster_ref cluster;
  string class_name[2] = '{"egamma", "tau"};
  bit require_class[2];
  bit require_isolation;
  bit require_dense;
  int object_expected[2];
  int object_seen[2];
  int field_errors[2][6];
  int isolated_count[2];
  int not_isolated_count[2];
  int object_order_errors[2];
  int reference_frames = 0;
  int reference_errors[2];
  int reference_shifted[2];
  int reference_model_differ[2];
  int reference_objects[2];
  int lone_saturated[2];
  int hoe_pass_frames = 0;
  int candidates_most[2];
  int group_most[2];
  int crowded_frames[2];
  int iso_sensitive[2];
  int rho_changed_frames = 0;
  int crowded_run = 0;
  int crowded_run_longest = 0;

  // Jets against the testbench's own evaluation, and the plateaus they settle
  l1c_jet_ref jet_ref;
  bit require_ties;
  bit require_file_bank;
  int jet_frames = 0;
  int jet_ref_errors = 0;
  int jet_model_differ = 0;
  int tie_confirmed[TiePlaces][2];
  int uneven_confirmed = 0;
  int dropped_confirmed = 0;
  bit [5:0] tie_cover;

  // Residuals, jets and e/gamma
  int residual_total[2];
  int residual_pass[2];
  real residual_sum[2];
  real residual_square[2];

  // Events
  int events = 0;
  int events_dropped = 0;
  int events_lost = 0;
  int events_unexpected = 0;
  int events_nodata = 0;
  int events_crc_flag = 0;
  int events_overwritten_data = 0;
  int events_overwritten_nodata = 0;
  int form_errors = 0;
  int copy_errors = 0;
  int last_forms = 0;

  // Printing limits
  int printed = 0;

  function new(l1c_tb_cfg cfg, l1c_tower_store store);
    this.cfg = cfg;
    this.store = store;
    group_name[GroupHeader] = "frame header";
    group_name[GroupJets] = "jets";
    group_name[GroupEgamma] = "egamma";
    group_name[GroupTau] = "tau";
    group_name[GroupSums] = "sums";
    group_name[GroupLink] = "link quality";
    group_name[GroupTiming] = "frame timing";
    group_name[GroupEventHeader] = "event header";
    group_name[GroupEventJets] = "event jets";
    group_name[GroupEventEgamma] = "event egamma";
    group_name[GroupEventTau] = "event tau";
    group_name[GroupEventSums] = "event sums";
    group_name[GroupEventOther] = "event record";
    cluster = new(store);
    cluster.take_config();
    jet_ref = new(cluster);
    jet_ref.take_config();
    foreach (tie_confirmed[p, o]) tie_confirmed[p][o] = 0;
    parse_require();
    for (int c = 0; c < 2; c++) begin
      object_expected[c] = 0;
      object_seen[c] = 0;
      isolated_count[c] = 0;
      not_isolated_count[c] = 0;
      object_order_errors[c] = 0;
      reference_errors[c] = 0;
      reference_shifted[c] = 0;
      reference_model_differ[c] = 0;
      reference_objects[c] = 0;
      lone_saturated[c] = 0;
      candidates_most[c] = 0;
      group_most[c] = 0;
      crowded_frames[c] = 0;
      iso_sensitive[c] = 0;
      for (int f = 0; f < 6; f++) field_errors[c][f] = 0;
    end
    for (int c = 0; c < 2; c++) begin
      residual_total[c] = 0;
      residual_pass[c] = 0;
      residual_sum[c] = 0.0;
      residual_square[c] = 0.0;
    end
  endfunction

  // Checks the test asks for, from +REQUIRE=
  function void parse_require();
    string item;
    item = "";
    for (int i = 0; i <= cfg.require.len(); i++) begin
      if (i == cfg.require.len() || cfg.require[i] == ",") begin
        if (item == "egamma") require_class[0] = 1;
        else if (item == "tau") require_class[1] = 1;
        else if (item == "isolation") require_isolation = 1;
        else if (item == "dense") require_dense = 1;
        else if (item == "ties") require_ties = 1;
        else if (item == "file_bank") require_file_bank = 1;
        else if (item != "") $display("[tb] unknown requirement '%s' ignored", item);
        item = "";
      end else begin
        item = {item, cfg.require.substr(i, i)};
      end
    end
  endfunction

  // Reset of the block: the next header carries a zero CRC
  function void reset();
    realign_start = -1000000;
    have_previous = 0;
    capture_word = -1;
    have_expected = 0;
    last_aligned = 0;
    last_header_edge = -1;
    previous_crossing = -1;
  endfunction

  function void note(l1c_group_e group, bit ok, string text);
    group_checked[group]++;
    if (ok) return;
    group_errors[group]++;
    if (group_errors[group] <= 10) $display("[sb] ERROR %s: %s", group_name[group], text);
  endfunction

  // Choose between two texts without padding them to one width
  function string pick(bit condition, string yes, string no);
    if (condition) return yes;
    return no;
  endfunction

  function l1c_group_e frame_group(int lane, int word);
    if (word == 0) return GroupHeader;
    if (word == 9) return GroupLink;
    if (word >= 7) return GroupSums;
    if (lane == 0) return GroupJets;
    if (lane == 1) return GroupEgamma;
    return GroupTau;
  endfunction

  function l1c_group_e record_group(int word);
    if (word < 6) return GroupEventJets;
    if (word < 12) return GroupEventEgamma;
    if (word < 18) return GroupEventTau;
    if (word < 20) return GroupEventSums;
    return GroupEventOther;
  endfunction

  // Fetch the next expected frame when the model has it
  function void fetch();
    real fixed_et;
    real double_et;
    if (have_expected) return;
    if (l1c_model_next_frame(expected_edge, expected_crossing, expected_serial) == 0) return;
    have_expected = 1;
    late_reported = 0;
    for (int lane = 0; lane < 3; lane++)
    for (int k = 0; k < 10; k++) expected_words[lane][k] = 64'(l1c_model_frame_word(lane, k));
    for (int c = 0; c < 2; c++)
    for (int i = 0; i < 12; i++) begin
      residual_valid[c][i]  = l1c_model_frame_residual(c, i, fixed_et, double_et) == 1;
      residual_fixed[c][i]  = fixed_et;
      residual_double[c][i] = double_et;
    end
    if (timing_counts_wanted)
      counts_known = l1c_model_frame_timing(expected_counts[0], expected_counts[1],
                                            expected_counts[2], expected_counts[3]) == 1;
  endfunction

  // Latest aligned lane: healthy at alignment and not masked
  function void find_aligned_skew(longint header_edge);
    aligned_skew = -1;
    for (int l = 0; l < l1c_lanes::All; l++) begin
      if (lanes[l].silent || lanes[l].crossing_offset != 0 || lane_mask[l]) continue;
      if (lanes[l].first_edge >= 0 && lanes[l].first_edge > header_edge - 250) continue;
      if (lanes[l].loss_edge >= 0 && lanes[l].loss_edge < header_edge - 60 &&
          (lanes[l].return_edge < 0 || lanes[l].return_edge > header_edge - 250))
        continue;
      if (lanes[l].skew > aligned_skew) aligned_skew = lanes[l].skew;
    end
  endfunction

  // Latency of an aligned frame from the lane timing
  function int latency_of(longint header_edge, int crossing, output longint g);
    longint estimate;
    estimate = (header_edge - lanes[0].start_edge) / 10 - 4;
    for (int d = 0; d <= 8; d++) begin
      g = estimate - d;
      if (g >= 0 && store.crossing_of(g) == crossing) break;
      g = estimate + d;
      if (store.crossing_of(g) == crossing) break;
      g = -1;
    end
    if (g < 0) return -1000;
    return int'(header_edge - (lanes[0].start_edge + aligned_skew + 10 * g + 9));
  endfunction

  // Check the jets of a frame: order and exclusion
  function void check_jets(longint e);
    bit [31:0] obj[12];
    for (int i = 0; i < 12; i++) obj[i] = actual_words[0][1+i/2][32*(i%2)+:32];
    for (int i = 0; i < 12; i++) begin
      if (obj[i] == 0) continue;
      jets_seen++;
      if (obj[i][16:12] > 27 || obj[i][21:17] > 17) begin
        seed_exclusion_errors++;
        $display("[sb] ERROR edge %0d: jet %0d outside the core (eta %0d phi %0d)", e, i,
                 obj[i][16:12], obj[i][21:17]);
      end
      for (int j = i + 1; j < 12; j++) begin
        int deta;
        int dphi;
        if (obj[j] == 0) continue;
        deta = int'(obj[i][16:12]) - int'(obj[j][16:12]);
        dphi = int'(obj[i][21:17]) - int'(obj[j][21:17]);
        if (deta < 0) deta = -deta;
        if (dphi < 0) dphi = -dphi;
        if (deta <= 4 && dphi <= 4) begin
          seed_exclusion_errors++;
          if (seed_exclusion_errors < 10)
            $display(
                "[sb] ERROR edge %0d: jets %0d and %0d within four towers (%08x %08x)",
                e,
                i,
                j,
                obj[i],
                obj[j]
            );
        end
      end
      if (i > 0 && !sorted_pair(obj[i-1], obj[i])) begin
        sort_errors++;
        if (sort_errors < 10)
          $display("[sb] ERROR edge %0d: jets %0d and %0d out of order", e, i - 1, i);
      end
    end
  endfunction

  // Tower total of the healthy input, identity calibration
  function int tower_total(longint g, int row, int column);
    bit [15:0] tower;
    if (row < 0 || row > 25 || column < 0 || column > 31) return 0;
    tower = store.tower(g, row, column);
    return 128 * (int'(tower[7:0]) + int'(tower[15:8]));
  endfunction

  function int phi_key(int row);
    return (18 * quadrant + row - 4 + 72) % 72;
  endfunction

  function int eta_key(int column);
    return eta_side ? column : 35 - column;
  endfunction

  // Every reported jet must be a seed under the total order
  function void check_seeds(longint g);
    int t[26][32];
    bit [31:0] obj;
    int row;
    int column;
    int centre;
    bit upper;
    bit seed;
    seed_frames++;
    for (int r = 0; r < 26; r++) for (int c = 0; c < 32; c++) t[r][c] = tower_total(g, r, c);
    for (int i = 0; i < 12; i++) begin
      obj = actual_words[0][1+i/2][32*(i%2)+:32];
      if (obj == 0) continue;
      row = int'(obj[21:17]) + 4;
      column = int'(obj[16:12]) + 4;
      if (row > 21 || column > 31) continue;
      centre = t[row][column];
      seed   = centre >= (seed_threshold > 0 ? seed_threshold : 1) * 128;
      for (int dr = -4; dr <= 4; dr++)
      for (int dc = -4; dc <= 4; dc++) begin
        int value;
        if (dr == 0 && dc == 0) continue;
        value = (row + dr >= 0 && row + dr < 26 && column + dc >= 0 && column + dc < 32) ? t[row+dr][column+dc] : 0;
        upper = phi_key(row + dr) > phi_key(row) ||
            (phi_key(row + dr) == phi_key(row) && eta_key(column + dc) > eta_key(column));
        if (upper ? value >= centre : value > centre) seed = 0;
      end
      if (!seed) begin
        seed_errors++;
        if (seed_errors < 10)
          $display(
              "[sb] ERROR crossing index %0d: jet %08x at row %0d column %0d is not a seed (T %0d)",
              g,
              obj,
              row,
              column,
              centre
          );
      end
      if (obj[11:0] == 12'hFFF) saturated_jets++;
    end
  endfunction

  function bit sorted_pair(bit [31:0] a, bit [31:0] b);
    if (a == 0) return b == 0;
    if (a[11:0] != b[11:0]) return a[11:0] > b[11:0];
    if (a[21:17] != b[21:17]) return a[21:17] < b[21:17];
    return a[16:12] < b[16:12];
  endfunction

  // Order and range of the e/gamma or tau objects of a frame
  function void check_order(int cls, longint e);
    bit [31:0] obj[12];
    for (int i = 0; i < 12; i++) obj[i] = actual_words[cls+1][1+i/2][32*(i%2)+:32];
    for (int i = 0; i < 12; i++) begin
      if (obj[i] != 0 && (obj[i][16:12] > 27 || obj[i][21:17] > 17 || obj[i][31:25] != 0)) begin
        object_order_errors[cls]++;
        if (object_order_errors[cls] < 10)
          $display(
              "[sb] ERROR edge %0d: %s %0d is %08x, outside the core or with unused quality bits",
              e,
              class_name[cls],
              i,
              obj[i]
          );
      end
      if (i > 0 && !sorted_pair(obj[i-1], obj[i])) begin
        object_order_errors[cls]++;
        if (object_order_errors[cls] < 10)
          $display(
              "[sb] ERROR edge %0d: %s %0d (%08x) and %0d (%08x) out of order",
              e,
              class_name[cls],
              i - 1,
              obj[i-1],
              i,
              obj[i]
          );
      end
    end
  endfunction

  // Jets of a frame against the testbench's evaluation, which also names the plateaus settled
  function void check_jet_reference(longint g);
    bit [31:0] want;
    bit [31:0] seen;
    bit same_model;
    bit same_seen;
    jet_frames++;
    jet_ref.evaluate(g, int'(expected_words[0][9][50]));
    same_model = 1;
    same_seen  = 1;
    for (int i = 0; i < 12; i++) begin
      want = expected_words[0][1+i/2][32*(i%2)+:32];
      seen = actual_words[0][1+i/2][32*(i%2)+:32];
      if (same_model && want != jet_ref.jets[i]) begin
        jet_model_differ++;
        if (jet_model_differ < 10)
          $display(
              "[sb] ERROR crossing index %0d: jet %0d from the model %08x, testbench reference %08x",
              g,
              i,
              want,
              jet_ref.jets[i]
          );
        same_model = 0;
      end
      if (same_seen && seen != jet_ref.jets[i]) begin
        jet_ref_errors++;
        if (jet_ref_errors < 10)
          $display(
              "[sb] ERROR crossing index %0d: jet %0d seen %08x, testbench reference %08x",
              g,
              i,
              seen,
              jet_ref.jets[i]
          );
        same_seen = 0;
      end
    end
    tie_cover = '0;
    if (!same_seen) return;

    // Count only what the ports confirmed
    foreach (tie_confirmed[p, o]) tie_confirmed[p][o] += jet_ref.ties[p][o];
    uneven_confirmed += jet_ref.uneven_ties;
    dropped_confirmed += jet_ref.dropped;
    tie_cover = {
      jet_ref.dropped > 0,
      jet_ref.ties[TieCore][0] > 0 && jet_ref.ties[TieCore][1] > 0,
      jet_ref.ties[TieEtaEdge][0] > 0,
      jet_ref.ties[TieEtaEdge][1] > 0,
      jet_ref.ties[TiePhiEdge][0] > 0,
      jet_ref.ties[TiePhiEdge][1] > 0
    };
  endfunction

  // Compare e/gamma and tau objects with the model field by field
  function void compare_objects();
    bit [31:0] want;
    bit [31:0] seen;
    for (int cls = 0; cls < 2; cls++)
    for (int i = 0; i < 12; i++) begin
      want = expected_words[cls+1][1+i/2][32*(i%2)+:32];
      seen = actual_words[cls+1][1+i/2][32*(i%2)+:32];
      if (want != 0) begin
        object_expected[cls]++;
        if (want[24]) isolated_count[cls]++;
        else not_isolated_count[cls]++;
      end
      if (seen != 0) object_seen[cls]++;
      if (want[11:0] != seen[11:0]) field_errors[cls][0]++;
      if (want[21:12] != seen[21:12]) field_errors[cls][1]++;
      if (want[22] != seen[22]) field_errors[cls][2]++;
      if (want[23] != seen[23]) field_errors[cls][3]++;
      if (want[24] != seen[24]) field_errors[cls][4]++;
      if (want[31:25] != seen[31:25]) field_errors[cls][5]++;
    end
  endfunction

  function bit same_list(bit [31:0] a[2][12], bit [31:0] b[2][12], int cls);
    for (int i = 0; i < 12; i++) if (a[cls][i] != b[cls][i]) return 0;
    return 1;
  endfunction

  // Check e/gamma and tau against the testbench's own evaluation of the input towers
  function void check_clusters(longint g);
    bit [31:0] seen[2][12];
    bit crowded;
    reference_frames++;
    cluster.quadrant = quadrant;
    cluster.eta_side = eta_side;
    cluster.use_bank(int'(expected_words[0][9][50]));
    if (cluster.eg_hoe >= 128) hoe_pass_frames++;
    cluster.evaluate(g);
    if (cluster.rho_changed) rho_changed_frames++;
    crowded = 1;
    for (int cls = 0; cls < 2; cls++) begin
      for (int i = 0; i < 12; i++) seen[cls][i] = actual_words[cls+1][1+i/2][32*(i%2)+:32];
      if (cluster.candidates[cls] > candidates_most[cls])
        candidates_most[cls] = cluster.candidates[cls];
      if (cluster.group_most[cls] > group_most[cls]) group_most[cls] = cluster.group_most[cls];
      if (cluster.candidates[cls] > 12) crowded_frames[cls]++;
      else crowded = 0;
      iso_sensitive[cls] += cluster.iso_sensitive[cls];
      for (int i = 0; i < 12; i++) if (seen[cls][i] != 0) reference_objects[cls]++;
      if (seen[cls][0][11:0] == 12'hFFF && seen[cls][0][21:12] == {5'd17, 5'd27} && seen[cls][0][22] &&
          seen[cls][1] == 0)
        lone_saturated[cls]++;
    end
    crowded_run = crowded ? crowded_run + 1 : 0;
    if (crowded_run > crowded_run_longest) crowded_run_longest = crowded_run;

    // Hold the model and the testbench's evaluation to the same lists
    for (int cls = 0; cls < 2; cls++)
    for (int i = 0; i < 12; i++)
    if (expected_words[cls+1][1+i/2][32*(i%2)+:32] != cluster.objects[cls][i]) begin
      reference_model_differ[cls]++;
      if (reference_model_differ[cls] < 10)
        $display(
            "[sb] ERROR crossing index %0d: %s %0d from the model %08x, testbench reference %08x",
            g,
            class_name[cls],
            i,
            expected_words[cls+1][1+i/2][32*(i%2)+:32],
            cluster.objects[cls][i]
        );
      break;
    end

    // Name the crossing a wrong list belongs to, which shows a latency slip
    for (int cls = 0; cls < 2; cls++) begin
      if (same_list(seen, cluster.objects, cls)) continue;
      reference_errors[cls]++;
      if (reference_errors[cls] < 10)
        for (int i = 0; i < 12; i++)
        if (seen[cls][i] != cluster.objects[cls][i]) begin
          $display(
              "[sb] ERROR crossing index %0d: %s %0d seen %08x, testbench reference %08x (%0d candidates)",
              g, class_name[cls], i, seen[cls][i], cluster.objects[cls][i],
              cluster.candidates[cls]);
          break;
        end
    end
    for (int cls = 0; cls < 2; cls++) begin
      if (same_list(seen, cluster.objects, cls)) continue;
      for (int d = -1; d <= 1; d += 2) begin
        cluster.evaluate(g + d);
        if (same_list(seen, cluster.objects, cls) && seen[cls][0] != 0) begin
          reference_shifted[cls]++;
          if (reference_shifted[cls] < 10)
            $display(
                "[sb] ERROR crossing index %0d: %s objects are those of crossing index %0d",
                g,
                class_name[cls],
                g + d
            );
        end
      end
    end
  endfunction

  // ET residuals of jets and e/gamma against the double-precision values
  function void residuals();
    bit [31:0] seen;
    bit [31:0] expected;
    real diff;
    real tolerance;
    for (int c = 0; c < 2; c++)
    for (int i = 0; i < 12; i++) begin
      if (!residual_valid[c][i] || residual_double[c][i] <= 40.0) continue;
      seen = actual_words[c][1+i/2][32*(i%2)+:32];
      expected = expected_words[c][1+i/2][32*(i%2)+:32];
      diff = real'(seen[11:0]) - residual_double[c][i];
      tolerance = residual_double[c][i] * 0.01;
      if (tolerance < 1.0) tolerance = 1.0;
      residual_total[c]++;
      residual_sum[c] += diff;
      residual_square[c] += diff * diff;
      if (seen[21:12] == expected[21:12] && seen != 0 && diff <= tolerance && diff >= -tolerance)
        residual_pass[c]++;
    end
  endfunction

  // Compare a complete frame
  function void compare_frame(longint e);
    bit [63:0] crc_header;
    bit aligned;
    int latency;
    longint input_index;
    string text;
    frames++;

    // Count the frames read within 20 edges of a resync, which are compared like any other
    if (have_expected && capture_edge >= realign_from + 37 && capture_edge <= realign_from + 57) begin
      resync_frames++;
      resync_frame_cover = 1;
      $display("[sb] frame of serial %0d at edge %0d read %0d edges after a resync, aligned %0d",
               expected_serial, capture_edge, capture_edge - 37 - realign_from,
               expected_words[0][9][48]);
    end
    for (int lane = 0; lane < 3; lane++) begin

      // Check the CRC chain on what was sent
      crc_header = actual_words[lane][0];
      if (crc_header[63:32] != (have_previous ? l1c_crc::frame(previous_words[lane]) : 32'h0)) begin
        crc_chain_errors++;
        if (crc_chain_errors < 10)
          $display(
              "[sb] ERROR edge %0d lane %0d: header CRC %08x does not cover the previous frame",
              e,
              lane,
              crc_header[63:32]
          );
      end
      for (int k = 0; k < 10; k++) begin
        l1c_group_e group;
        group = frame_group(lane, k);
        if (!have_expected) continue;
        $sformat(text, "serial %0d crossing %0d lane %0d word %0d expected %016x seen %016x",
                 expected_serial, expected_crossing, lane, k, expected_words[lane][k],
                 actual_words[lane][k]);
        note(group, actual_words[lane][k] == expected_words[lane][k], text);
      end
    end
    previous_words = actual_words;
    have_previous  = 1;
    if (!have_expected) return;

    // The crossings read three and four edges after a realignment starts, the last one read as
    // before and the first one with aligned clear
    if (capture_edge - 37 == realign_start + 3 || capture_edge - 37 == realign_start + 4) begin
      bit after;
      bit same;
      after = capture_edge - 37 == realign_start + 4;
      same = 1;
      for (int lane = 0; lane < 3; lane++)
      for (int k = 0; k < 10; k++) if (actual_words[lane][k] != expected_words[lane][k]) same = 0;
      $display("[sb] frame of serial %0d read at the realignment's start + %0d, aligned %0d, %s",
               expected_serial, after ? 4 : 3, expected_words[0][9][48],
               pick(same, "equal to the model", "differs from the model"));
      if (same && expected_words[0][9][48] != after) begin
        start_beat_frames[after]++;
        start_beat_cover[after] = 1;
      end
    end

    // Follow the crossing sequence
    aligned = expected_words[0][9][48];
    if (aligned) begin
      if (!last_aligned || capture_edge != last_header_edge + 10) begin
        alignments++;
        find_aligned_skew(capture_edge);
        $display(
            "[sb] alignment seen: first aligned frame at edge %0d crossing %0d, latest aligned lane skew %0d",
            capture_edge, expected_crossing, aligned_skew);
      end else if (actual_words[0][0][27:16] != 12'((previous_crossing + 1) % store.orbit)) begin
        sequence_errors++;
        if (sequence_errors < 10)
          $display(
              "[sb] ERROR edge %0d: crossing %0d follows crossing %0d",
              capture_edge,
              actual_words[0][0][27:16],
              previous_crossing
          );
      end
      aligned_frames++;
      latency = latency_of(capture_edge, int'(actual_words[0][0][27:16]), input_index);
      if (seed_check && input_index >= 0 && expected_words[0][9][47:0] == 0) begin
        check_seeds(input_index);
        check_clusters(input_index);
        if (require_ties) check_jet_reference(input_index);
      end
      latency_count++;
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      if (latency != 32) begin
        latency_bad++;
        if (latency_bad < 10)
          $display("[sb] ERROR edge %0d: latency %0d, expected 32", capture_edge, latency);
      end
      if (cfg.verbose > 0)
        $display(
            "[frame] serial %0d crossing %0d header edge %0d latency %0d",
            expected_serial,
            actual_words[0][0][27:16],
            capture_edge,
            latency
        );
      check_jets(capture_edge);
      for (int c = 0; c < 2; c++) check_order(c, capture_edge);
      residuals();
      compare_objects();
    end else if (last_aligned && capture_edge - 37 < realign_start + 4) begin
      // Only a realignment clears aligned, from the crossing read four edges after its start
      sequence_errors++;
      $display("[sb] ERROR edge %0d: frame not aligned after alignment, read %0d edges after the last realignment's start",
               capture_edge, capture_edge - 37 - realign_start);
    end
    last_aligned = aligned;
    last_header_edge = capture_edge;
    previous_crossing = int'(actual_words[0][0][27:16]);
    have_expected = 0;
  endfunction

  // Sample the output lanes at edge e
  function void step(longint e, bit [2:0] tx_valid, bit [2:0] tx_ctrl, bit [2:0][63:0] tx_data);
    bit header;
    fetch();
    header = tx_valid[0] && tx_ctrl[0];
    if ((tx_valid != 3'b000 && tx_valid != 3'b111) || tx_ctrl != {3{tx_ctrl[0]}}) begin
      valid_errors++;
      if (valid_errors < 10)
        $display(
            "[sb] ERROR edge %0d: output lanes disagree (valid %b ctrl %b)", e, tx_valid, tx_ctrl
        );
    end

    // Words of the frame being captured
    if (capture_word >= 0) begin
      if (header || !tx_valid[0]) begin
        valid_errors++;
        if (valid_errors < 10)
          $display(
              "[sb] ERROR edge %0d: frame cut at word %0d (valid %b ctrl %b)",
              e,
              capture_word,
              tx_valid,
              tx_ctrl
          );
      end
      for (int lane = 0; lane < 3; lane++) actual_words[lane][capture_word] = tx_data[lane];
      capture_word++;
      if (capture_word == 10) begin
        capture_word = -1;
        compare_frame(e);
      end
      if (!header) return;
      capture_word = -1;
    end

    // Header of a new frame
    if (header) begin
      note(GroupTiming, have_expected && expected_edge == e, have_expected ? $sformatf(
           "header at edge %0d, expected at %0d (serial %0d)", e, expected_edge, expected_serial
           ) : $sformatf("header at edge %0d, none expected", e));
      if (!have_expected) unexpected_frames++;
      else if (expected_edge != e) begin
        $display("[sb] header at edge %0d, expected serial %0d at edge %0d: compared anyway", e,
                 expected_serial, expected_edge);
      end
      capture_edge = e;
      for (int lane = 0; lane < 3; lane++) actual_words[lane][0] = tx_data[lane];
      capture_word = 1;
      return;
    end
    if (tx_valid[0]) begin
      valid_errors++;
      if (valid_errors < 10) $display("[sb] ERROR edge %0d: output valid outside a frame", e);
    end

    // An expected header that did not come
    if (have_expected && e > expected_edge + 12) begin
      missing_frames++;
      note(GroupTiming, 0, $sformatf(
           "no header for serial %0d crossing %0d due at edge %0d",
           expected_serial,
           expected_crossing,
           expected_edge
           ));
      have_expected = 0;
    end
  endfunction

endclass
