// Spy buffer test

// One crossing of the read timebase, from its output frame
class l1c_read_crossing;
  longint beat;
  int crossing;
  int serial;
  longint g;
  bit [63:0] link;

  function new(longint beat, int crossing, int serial, longint g, bit [63:0] link);
    this.beat = beat;
    this.crossing = crossing;
    this.serial = serial;
    this.g = g;
    this.link = link;
  endfunction
endclass

class l1c_spy_test;
  localparam int StepStart = 0;
  localparam int StepArmNow = 1;
  localparam int StepArmAtCrossing = 2;
  localparam int StepWaitFreeze = 3;
  localparam int StepWaitCapture = 4;
  localparam int StepReadback = 5;
  localparam int StepReadbackWait = 6;
  localparam int StepCaptureBeforeReset = 7;
  localparam int StepResetPending = 8;
  localparam int StepAfterReset = 9;
  localparam int StepCaseBegin = 10;
  localparam int StepCaseCapture = 11;
  localparam int StepHoldArmed = 12;
  localparam int StepCaseEnd = 13;

  l1c_tb_cfg cfg;
  l1c_tower_store store;
  l1c_apb_driver apb;
  l1c_lane_phy lanes[l1c_lanes::All];
  l1c_fc_source fc;
  l1c_rng rng;
  int orbit;

  // Register state as written
  bit at_crossing = 0;
  int start_crossing = 0;
  int address = 0;
  bit address_known = 1;
  int spy_state = 0;
  bit [23:0] mask_now = 0;

  // Timing lane words read back
  int timing_words = 0;
  int last_lane_words = 0;
  bit last_lane_cover = 0;

  // Crossings read, oldest first
  l1c_read_crossing reads_q[$];

  // Sequence
  bit active = 0;
  bit mid_reset = 0;
  bit reset_requested = 0;
  string case_name = "";
  int step_index = 0;
  longint wait_until = 0;
  longint arm_edge = -1;
  bit arm_by_crossing = 0;
  int arm_start = 0;
  int mask_lane = -1;
  int captures = 0;
  int action = 0;
  longint action_edge = 0;
  bit finished = 0;

  // Status polling
  bit poll_pending = 0;
  longint last_poll = 0;
  int last_status = 0;
  bit seen_armed = 0;
  bit seen_capturing = 0;
  longint armed_edge = -1;
  longint capturing_edge = -1;
  int frozen_first = -1;
  longint frozen_edge = -1;

  // Readback
  bit have_capture = 0;
  l1c_read_crossing captured[64];
  bit [63:0] captured_words[64][10][l1c_lanes::All];
  bit captured_known[64][10][l1c_lanes::All];
  int word_errors = 0;
  int words_checked = 0;
  int zero_words = 0;
  int resync_words = 0;

  // Lane faults of the capture
  int drop_lane = -1;
  longint g_drop = -1;
  int gap_lane = -1;
  longint g_gap = -1;
  int flip_lanes[$];
  longint flip_g[$];

  // Mask change, re-arm, bank switch and resync
  int switch_lane = -1;
  l1c_apb_txn mask_txn[2];
  int address_armed = 0;
  int address_capturing = 0;
  bit rearmed_capturing = 0;
  l1c_apb_txn bank_txn[$];
  l1c_apb_txn bank_wait;
  longint traffic_start = 0;
  l1c_apb_txn resync_txn;
  longint resync_edge = -1;
  int resync_phase = 1;

  // Errors
  int errors = 0;
  int register_checks = 0;
  int case_checks = 0;

  function new(l1c_tb_cfg cfg, l1c_tower_store store, l1c_apb_driver apb);
    this.cfg   = cfg;
    this.store = store;
    this.apb   = apb;
    this.orbit = cfg.orbit;
    rng = new(longint'(cfg.seed) * 7919 + 101);
    void'($value$plusargs("SPY_CASE=%s", case_name));
    void'($value$plusargs("SPY_RESYNC_PHASE=%d", resync_phase));
  endfunction

  function void fail(longint e, string text);
    errors++;
    if (errors <= 20) $display("[spy] ERROR edge %0d: %s", e, text);
  endfunction

  // Count a case check and fail it when it does not hold
  function void expect_case(bit ok, longint e, string text);
    case_checks++;
    if (!ok) fail(e, text);
  endfunction

  function void push(bit write, int addr, int data, string origin);
    l1c_apb_txn txn;
    txn = new(write, addr, data, origin);
    apb.push(txn);
  endfunction

  // Queue a transfer and keep it for a later look at its response
  function l1c_apb_txn push_kept(bit write, int addr, int data, string origin);
    l1c_apb_txn txn;
    txn = new(write, addr, data, origin);
    apb.push(txn);
    return txn;
  endfunction

  static function bit is_spy(int addr);
    return (addr & 'hFFFC) >= 'h0800 && (addr & 'hFFFC) <= 'h0810;
  endfunction

  // Reset of the block: the buffer returns to idle
  function void reset();
    at_crossing = 0;
    start_crossing = 0;
    address = 0;
    address_known = 1;
    spy_state = 0;
    mask_now = 0;
    reads_q.delete();
    poll_pending = 0;
    have_capture = 0;
    if (reset_requested && step_index == StepResetPending) begin
      step_index = StepAfterReset;
      reset_requested = 0;
    end
  endfunction

  // Record each crossing read, 37 edges before its output header
  function void frame(longint header_edge, int crossing, int serial, longint g, bit [63:0] link);
    l1c_read_crossing read;
    read = new(header_edge - 37, crossing, serial, g, link);
    reads_q.push_back(read);
    if (reads_q.size() > 4000) void'(reads_q.pop_front());
  endfunction

  // Word the lane model put on lane l for beat b of input crossing g, zero when not sent
  function bit [63:0] sent_word(longint g, int lane, int beat);
    bit [63:0] word;
    int flip;
    if (g < 0 || !lanes[lane].sending(lanes[lane].header_edge(g) + beat)) return '0;
    word = store.lane_word(g, lane, beat);
    if (beat == 0) word[27:16] = 12'(store.shifted_crossing(g, lanes[lane].crossing_offset));
    if (beat > 0 && lanes[lane].flip_bit.exists(g)) begin
      flip = lanes[lane].flip_bit[g];
      if (beat == 1 + flip / 64) word[flip%64] = ~word[flip%64];
    end

    // Zero row 26, which does not exist
    if (l1c_lanes::row26(lane, beat)) word = '0;
    return word;
  endfunction

  // Crossing read within 20 edges after the resync
  function bit near_resync(l1c_read_crossing read);
    return resync_edge >= 0 && read.beat >= resync_edge && read.beat <= resync_edge + 20;
  endfunction

  // Word the receiver read for lane l, beat b of a crossing
  function bit [63:0] read_word(l1c_read_crossing read, int lane, int beat, output bit known);
    known = 1;
    if (!read.link[48] || read.link[l1c_lanes::missing_bit(lane)]) return '0;
    if (read.g < 0) begin
      known = 0;
      return '0;
    end
    return sent_word(read.g, lane, beat);
  endfunction

  // First crossing of the capture armed at edge arm_edge, and the next candidate when the arm
  // lies within two edges of a read beat
  function int capture_start(output int second);
    second = -1;
    foreach (reads_q[i]) begin
      if (reads_q[i].beat <= arm_edge - 3) continue;
      if (arm_by_crossing && reads_q[i].crossing != start_crossing) continue;
      if (reads_q[i].beat <= arm_edge + 2)
        for (int j = i + 1; j < reads_q.size(); j++)
        if (!arm_by_crossing || reads_q[j].crossing == start_crossing) begin
          second = j;
          break;
        end
      return i;
    end
    return -1;
  endfunction

  static function int spy_address(int crossing, int beat, int lane, int half);
    return (crossing << 10) | (beat << 6) | (lane << 1) | half;
  endfunction

  // Expected SPY_ADDR after one read of SPY_DATA
  static function int advance(int at);
    int half;
    int lane;
    int beat;
    int crossing;
    half = at & 1;
    lane = (at >> 1) & 'h1F;
    beat = (at >> 6) & 'hF;
    crossing = (at >> 10) & 'h3F;
    half++;
    if (half == 2) begin
      half = 0;
      lane++;
    end
    if (lane == l1c_lanes::All) begin
      lane = 0;
      beat++;
    end
    if (beat == 10) begin
      beat = 0;
      crossing = (crossing + 1) % 64;
    end
    return spy_address(crossing, beat, lane, half);
  endfunction

  // Expected SPY_DATA at an address of the frozen capture
  function bit [31:0] data_at(int at, output bit known);
    bit [63:0] word;
    int crossing;
    int beat;
    int lane;
    known = 0;
    if (!have_capture) return '0;
    crossing = (at >> 10) & 'h3F;
    beat = (at >> 6) & 'hF;
    lane = (at >> 1) & 'h1F;
    word = captured_words[crossing][beat][lane];
    known = captured_known[crossing][beat][lane];
    return at[0] ? word[63:32] : word[31:0];
  endfunction

  // Handle a finished transfer to a spy register
  function void done(l1c_apb_txn txn);
    int a;
    a = txn.addr & 'hFFFC;
    register_checks++;
    if (txn.write) begin
      bit expect_error;
      expect_error = a == 'h0808 || a == 'h0810;
      if (a == 'h080C && (((txn.data >> 1) & 'h1F) > l1c_lanes::All - 1 || ((txn.data >> 6) & 'hF) > 9))
        expect_error = 1;
      if (txn.slverr != expect_error)
        fail(txn.done_edge, $sformatf(
             "write 0x%04x = 0x%08x (%s) pslverr %0d, expected %0d",
             a,
             txn.data,
             txn.origin,
             txn.slverr,
             expect_error
             ));
      if (expect_error || txn.slverr) return;
      case (a)
        'h0800: begin
          at_crossing = txn.data[1];
          if (txn.data[0]) begin
            arm_clear();
            spy_state = 1;
            arm_edge = txn.done_edge;
            arm_by_crossing = txn.data[1];
          end
        end
        'h0804:  start_crossing = txn.data & 'hFFF;
        'h080C: begin
          address = txn.data & 'hFFFF;
          address_known = 1;
        end
        default: ;
      endcase
      return;
    end

    // Reads
    case (a)
      'h0800:  expect_read(txn, 0, int'(at_crossing) << 1);
      'h0804:  expect_read(txn, 0, start_crossing);
      'h080C: begin
        if (address_known) expect_read(txn, 0, address);
      end
      'h0808:  status_read(txn);
      'h0810:  data_read(txn);
      default: ;
    endcase
  endfunction

  function void expect_read(l1c_apb_txn txn, bit slverr, int data);
    if (txn.slverr != slverr || (!slverr && txn.rdata != data) || (slverr && txn.rdata != 0))
      fail(txn.done_edge, $sformatf(
           "read 0x%04x (%s) = 0x%08x pslverr %0d, expected 0x%08x pslverr %0d",
           txn.addr,
           txn.origin,
           txn.rdata,
           txn.slverr,
           data,
           slverr
           ));
  endfunction

  function void status_read(l1c_apb_txn txn);
    int s;
    s = txn.rdata;
    poll_pending = 0;
    if (txn.slverr) begin
      fail(txn.done_edge, "SPY_STATUS answered with PSLVERR");
      return;
    end
    if (cfg.verbose > 1 || s[2:0] != last_status[2:0])
      $display("[spy] edge %0d: SPY_STATUS 0x%08x (%s)", txn.done_edge, s, txn.origin);
    last_status = s;
    if (s & 'hF000_FFF8)
      fail(txn.done_edge, $sformatf("SPY_STATUS 0x%08x has reserved bits set", s));
    if (!(s[2:0] inside {3'b000, 3'b001, 3'b010, 3'b100}))
      fail(txn.done_edge, $sformatf("SPY_STATUS 0x%08x is not one state", s));
    if (spy_state == 0 && s != 0)
      fail(txn.done_edge, $sformatf("SPY_STATUS 0x%08x while idle, expected 0", s));
    if (spy_state == 1 || spy_state == 2) begin
      if (s[0]) begin
        seen_armed = 1;
        armed_edge = txn.done_edge;
      end
      if (s[1]) begin
        if (!seen_capturing) capturing_edge = txn.done_edge;
        seen_capturing = 1;
        spy_state = 2;
      end
      if (s[0] && seen_capturing)
        fail(txn.done_edge, "SPY_STATUS armed again after capturing without a new arm");
      if (s[2]) begin
        spy_state = 3;
        frozen_first = (s >> 16) & 'hFFF;
        frozen_edge = txn.done_edge;
      end
      if (s[2:0] == 0) fail(txn.done_edge, "SPY_STATUS idle after an arm");
    end
    if (spy_state == 3 && s[2:0] != 3'b100 && txn.done_edge > frozen_edge)
      fail(txn.done_edge, $sformatf("SPY_STATUS 0x%08x after the freeze, expected frozen", s));
  endfunction

  function void data_read(l1c_apb_txn txn);
    bit [31:0] want;
    bit known;
    if (spy_state == 1 || spy_state == 2) begin
      if (!txn.slverr || txn.rdata != 0)
        fail(txn.done_edge, $sformatf(
             "SPY_DATA read in state %0d (1 armed, 2 capturing) gave 0x%08x pslverr %0d, expected PSLVERR",
             spy_state,
             txn.rdata,
             txn.slverr
             ));
      return;
    end
    if (txn.slverr) begin
      fail(txn.done_edge, $sformatf("SPY_DATA read at 0x%04x answered with PSLVERR", address));
      address_known = 0;
      return;
    end
    if (spy_state == 3 && address_known) begin
      want = data_at(address, known);
      if (known) begin
        words_checked++;
        if (want == 0) zero_words++;
        if (near_resync(captured[(address >> 10) & 'h3F])) resync_words++;

        // Count the timing lane words, and those of the last lane that carry bits
        if (((address >> 1) & 'h1F) >= l1c_lanes::Towers && ((address >> 6) & 'hF) > 0) begin
          timing_words++;
          if (((address >> 1) & 'h1F) == l1c_lanes::All - 1 && want != 0 && txn.rdata == want) begin
            last_lane_words++;
            last_lane_cover = 1;
          end
        end
        if (txn.rdata != want) begin
          word_errors++;
          if (word_errors <= 10)
            fail(txn.done_edge, $sformatf(
                 "SPY_DATA at crossing %0d beat %0d lane %0d half %0d = 0x%08x, expected 0x%08x",
                 (address >> 10) & 'h3F,
                 (address >> 6) & 'hF,
                 (address >> 1) & 'h1F,
                 address & 1,
                 txn.rdata,
                 want
                 ));
          else errors++;
        end
      end
    end
    address = advance(address);
  endfunction

  // Poll SPY_STATUS while the APB is free
  function void poll(longint e);
    if (poll_pending || !apb.idle() || e < last_poll + 100) return;
    last_poll = e;
    poll_pending = 1;
    push(0, 'h0808, 0, "poll");
  endfunction

  // Phase of e against the read beats: 0 at a beat
  function int beat_phase(longint e);
    if (reads_q.size() == 0) return -1;
    return int'((e - reads_q[$].beat) % 10);
  endfunction

  // Check the capture start and read every word back
  function void start_readback(longint e);
    int second;
    int first;
    first = capture_start(second);
    if (first >= 0 && frozen_first != reads_q[first].crossing && second >= 0 &&
        frozen_first == reads_q[second].crossing) begin
      $display(
          "[spy] arm at edge %0d lies next to read beat %0d, capture starts one crossing later",
          arm_edge, reads_q[first].beat);
      first = second;
    end
    if (first < 0 || first + 64 > reads_q.size()) begin
      fail(e, "the captured crossings are not in the testbench record");
      have_capture = 0;
      return;
    end

    // Take the words now, because the scene store keeps only the recent crossings
    for (int i = 0; i < 64; i++) begin
      captured[i] = reads_q[first+i];
      for (int beat = 0; beat < 10; beat++)
      for (int lane = 0; lane < l1c_lanes::All; lane++) begin
        captured_words[i][beat][lane] =
            read_word(captured[i], lane, beat, captured_known[i][beat][lane]);
      end
    end
    have_capture = 1;
    $display(
        "[spy] capture %0d: armed at edge %0d, first crossing %0d (serial %0d, read beat %0d), SPY_STATUS gives %0d",
        captures, arm_edge, reads_q[first].crossing, reads_q[first].serial, reads_q[first].beat,
        frozen_first);
    if (frozen_first != reads_q[first].crossing)
      fail(e, $sformatf("first_crossing %0d, expected %0d", frozen_first, reads_q[first].crossing));

    // Check the status edges against the read beats of the first and last crossing
    if (frozen_edge >= 0 && frozen_edge <= captured[63].beat)
      fail(e, $sformatf("frozen at edge %0d, before crossing 63 was read at edge %0d", frozen_edge,
                        captured[63].beat));
    if (capturing_edge >= 0 && capturing_edge < captured[0].beat - 2)
      fail(e, $sformatf("capturing at edge %0d, before crossing 0 was read at edge %0d",
                        capturing_edge, captured[0].beat));
    if (armed_edge > captured[0].beat + 10)
      fail(e, $sformatf("still armed at edge %0d, after crossing 0 was read at edge %0d",
                        armed_edge, captured[0].beat));

    push(1, 'h080C, 0, "readback");
    for (int i = 0; i < 64 * 10 * l1c_lanes::All * 2; i++) push(0, 'h0810, 0, "readback");
    push(0, 'h080C, 0, "wrap");
    push(0, 'h0810, 0, "wrap");
    push(1, 'h080C, spy_address(37, 9, 23, 1), "position");
    push(0, 'h0810, 0, "position");
    push(0, 'h080C, 0, "position");
    push(1, 'h080C, spy_address(37, 4, l1c_lanes::All - 1, 0), "last lane");
    push(0, 'h0810, 0, "position");
    push(0, 'h080C, 0, "position");
    push(1, 'h080C, spy_address(63, 9, l1c_lanes::All - 1, 1), "last");
    push(0, 'h0810, 0, "last");
    push(0, 'h080C, 0, "last");
    push(0, 'h0808, 0, "after readback");
  endfunction

  // Read every spy register
  function void push_register_reads(string origin);
    push(0, 'h0808, 0, origin);
    push(0, 'h0800, 0, origin);
    push(0, 'h0804, 0, origin);
    push(0, 'h080C, 0, origin);
    push(0, 'h0810, 0, origin);
  endfunction

  // First access after a reset that ended a capture
  function void first_access();
    if (active && step_index == StepAfterReset) push(0, 'h0808, 0, "first cycle after reset");
  endfunction

  function void arm_clear();
    seen_armed = 0;
    seen_capturing = 0;
    armed_edge = -1;
    capturing_edge = -1;
    frozen_first = -1;
    frozen_edge = -1;
  endfunction

  // Arm for crossing start, 45 or more crossings ahead, in mid-crossing
  function bit push_arm_at_crossing(longint e, int start, string origin);
    int ahead;
    if (!apb.idle() || reads_q.size() == 0 || beat_phase(e) != 1) return 0;
    ahead = (start - reads_q[$].crossing + orbit) % orbit;
    if (ahead < 45) return 0;
    arm_clear();
    arm_edge  = e + 8;
    spy_state = 1;
    push(1, 'h0804, start, origin);
    push(1, 'h0800, 3, origin);
    push(1, 'h0800, 3, "arm while armed");
    push(0, 'h0800, 0, origin);
    push(0, 'h0804, 0, origin);
    push(0, 'h0808, 0, origin);
    push(0, 'h0810, 0, "while armed");
    $display("[spy] edge %0d: armed for crossing %0d, %0d crossings ahead", e, start, ahead);
    return 1;
  endfunction

  // Arm for the next crossing, clear of the read beats
  function bit push_arm_now(longint e, string origin);
    if (!apb.idle() || beat_phase(e) != 1) return 0;
    arm_clear();
    arm_edge  = e + 4;
    spy_state = 1;
    push(1, 'h0800, 1, origin);
    $display("[spy] edge %0d: armed for the next crossing (%s)", e, origin);
    return 1;
  endfunction

  function void push_mask(bit [23:0] mask, string origin);
    mask_now = mask;
    push(1, 'h001C, l1c_lanes::lane_mask(mask), origin);
  endfunction

  // Lanes that do not set the latency
  function bit early_lane(int lane);
    return lanes[lane].skew < cfg.skew;
  endfunction

  // Next early lane from lane on, other than the ones given
  function int pick_lane(int lane, int avoid_a, int avoid_b, int avoid_c);
    for (int i = 0; i < 24; i++) begin
      int l;
      l = (lane + i) % 24;
      if (early_lane(l) && l != avoid_a && l != avoid_b && l != avoid_c) return l;
    end
    return -1;
  endfunction

  // Plan the lane faults of a capture armed at edge e: bit flips, a gap of two payload words, a
  // flipped row-26 word and a lane lost for eight crossings
  function void plan_faults(longint e);
    longint g_now;
    int flips;
    int lane;
    int at_bit;
    g_now = (e - lanes[0].start_edge) / 10;

    // Flip a word 9 bit of lanes 16 to 23, which is stored as zero
    lane = 16 + rng.below(8);
    while (lane == mask_lane) lane = 16 + (lane - 15) % 8;
    at_bit = 512 + rng.below(64);
    lanes[lane].flip_bit[g_now+8] = at_bit;
    flip_lanes.push_back(lane);
    flip_g.push_back(g_now + 8);

    // Flip the payload bits the run asks for
    flips = cfg.crc_errors > 5 ? 5 : cfg.crc_errors;
    drop_lane = cfg.drop_lane >= 0 ? pick_lane(cfg.drop_lane % 24, mask_lane, -1, -1) : -1;
    gap_lane = pick_lane(drop_lane >= 0 ? drop_lane + 5 : 5, mask_lane, drop_lane, -1);
    for (int i = 0; i < flips; i++) begin
      lane = rng.below(24);
      while (lane == mask_lane || lane == drop_lane || lane == gap_lane) lane = (lane + 1) % 24;
      at_bit = rng.below(lane >= 16 ? 512 : 576);
      lanes[lane].flip_bit[g_now+12+5*i] = at_bit;
      flip_lanes.push_back(lane);
      flip_g.push_back(g_now + 12 + 5 * i);
    end

    // Drop words 3 and 4 of one frame
    g_gap = g_now + 40;
    lanes[gap_lane].loss_edge = lanes[gap_lane].header_edge(g_gap) + 3;
    lanes[gap_lane].return_edge = lanes[gap_lane].header_edge(g_gap) + 5;

    // Lose a lane inside a frame and bring it back before realign_needed
    if (drop_lane >= 0) begin
      g_drop = g_now + 44;
      lanes[drop_lane].loss_edge = lanes[drop_lane].header_edge(g_drop) + 5;
      lanes[drop_lane].return_edge = lanes[drop_lane].header_edge(g_drop + 8);
    end
    foreach (flip_lanes[i])
    $display("[spy] faults: payload bit %0d of lane %0d flipped in crossing index %0d",
             lanes[flip_lanes[i]].flip_bit[flip_g[i]], flip_lanes[i], flip_g[i]);
    $display("[spy] faults: lane %0d misses words 3 and 4 of crossing index %0d", gap_lane, g_gap);
    if (drop_lane >= 0)
      $display("[spy] faults: lane %0d lost from word 5 of crossing index %0d to index %0d",
               drop_lane, g_drop, g_drop + 8);
  endfunction

  // Index of input crossing g in the capture
  function int captured_index(longint g);
    for (int i = 0; i < 64; i++) if (captured[i].g == g) return i;
    return -1;
  endfunction

  // Link status of lane l in input crossing g of the capture: 0 read, 1 missing, 2 CRC error
  function int captured_status(longint g, int lane);
    int i;
    i = captured_index(g);
    if (i < 0) return -1;
    return int'(captured[i].link[2*lane+:2]);
  endfunction

  // Check that the capture holds the planned faults
  function void check_faults(longint e);
    foreach (flip_lanes[i])
    expect_case(captured_status(flip_g[i], flip_lanes[i]) == 2, e, $sformatf(
                "lane %0d of crossing index %0d not a captured CRC error (status %0d)",
                flip_lanes[i], flip_g[i], captured_status(flip_g[i], flip_lanes[i])));
    expect_case(captured_status(g_gap, gap_lane) == 2, e, $sformatf(
                "lane %0d of crossing index %0d with two words missing not a captured CRC error",
                gap_lane, g_gap));
    if (drop_lane < 0) return;
    expect_case(captured_status(g_drop, drop_lane) == 2, e, $sformatf(
                "lane %0d of crossing index %0d, cut at word 5, not a captured CRC error", drop_lane,
                g_drop));
    for (longint g = g_drop + 1; g <= g_drop + 8; g++)
    expect_case(captured_status(g, drop_lane) == 1, e, $sformatf(
                "lost lane %0d of crossing index %0d not captured as missing", drop_lane, g));
    expect_case(captured_status(g_drop + 14, drop_lane) == 0, e, $sformatf(
                "lane %0d not read again in crossing index %0d", drop_lane, g_drop + 14));
  endfunction

  // Check that a LANE_MASK write applies from the next crossing read
  function void check_mask(longint e);
    int changes[2][2];
    changes = '{'{0, 0}, '{0, 0}};
    if (mask_txn[0] == null || mask_txn[1] == null) begin
      fail(e, "the LANE_MASK writes were not made");
      return;
    end
    expect_case(!mask_txn[0].slverr && !mask_txn[1].slverr, e, "LANE_MASK write refused");
    for (int i = 0; i < 64; i++) begin
      bit lane_masked;
      bit switch_masked;
      lane_masked = captured[i].beat < mask_txn[1].done_edge;
      switch_masked = captured[i].beat > mask_txn[0].done_edge;
      changes[0][lane_masked]++;
      changes[1][switch_masked]++;
      expect_case(captured[i].link[2*mask_lane] == lane_masked, e, $sformatf(
                  "lane %0d missing %0d in crossing %0d read at edge %0d, unmasked at edge %0d",
                  mask_lane, captured[i].link[2*mask_lane], captured[i].crossing,
                  captured[i].beat, mask_txn[1].done_edge));
      expect_case(captured[i].link[2*switch_lane] == switch_masked, e, $sformatf(
                  "lane %0d missing %0d in crossing %0d read at edge %0d, masked at edge %0d",
                  switch_lane, captured[i].link[2*switch_lane], captured[i].crossing,
                  captured[i].beat, mask_txn[0].done_edge));
    end
    expect_case(changes[0][0] > 0 && changes[0][1] > 0 && changes[1][0] > 0 && changes[1][1] > 0,
                e, "the LANE_MASK writes fell outside the capture");
    $display("[spy] mask: lane %0d masked in %0d captured crossings, lane %0d in %0d", mask_lane,
             changes[0][1], switch_lane, changes[1][1]);
  endfunction

  // Check the bank flip at crossing 0 inside the capture
  function void check_bank(longint e);
    int bank;
    int flips;
    if (bank_txn.size() != 4) begin
      fail(e, "the BANK_SWITCH transfers were not made");
      return;
    end
    bank = bank_txn[0].rdata[1];
    expect_case(!bank_txn[0].slverr && bank_txn[0].rdata == bank << 1, e, $sformatf(
                "BANK_SWITCH 0x%0x before the request", bank_txn[0].rdata));
    expect_case(!bank_txn[1].slverr, e, "BANK_SWITCH request refused");
    expect_case(!bank_txn[2].slverr && bank_txn[2].rdata == (bank << 1 | 1), e, $sformatf(
                "BANK_SWITCH 0x%0x after the request, expected pending", bank_txn[2].rdata));
    expect_case(!bank_txn[3].slverr && bank_txn[3].rdata == (1 - bank) << 1, e, $sformatf(
                "BANK_SWITCH 0x%0x after the capture, expected bank %0d", bank_txn[3].rdata,
                1 - bank));
    expect_case(bank_txn[1].done_edge > captured[0].beat, e,
                "bank switch requested before the capture began");
    flips = 0;
    for (int i = 0; i < 64; i++) begin
      int want;
      want = captured[i].crossing >= captured[0].crossing ? bank : 1 - bank;
      if (i > 0 && captured[i].link[50] != captured[i-1].link[50]) flips++;
      expect_case(captured[i].link[50] == want, e, $sformatf(
                  "crossing %0d of the capture used bank %0d, expected %0d", captured[i].crossing,
                  captured[i].link[50], want));
    end
    expect_case(flips == 1, e, $sformatf("%0d bank flips in the capture, expected 1", flips));
  endfunction

  // Check that the capture spans the realignment
  function void check_resync(longint e);
    int unaligned;
    int after;
    unaligned = 0;
    after = 0;
    expect_case(resync_edge > captured[0].beat && resync_edge < captured[63].beat, e,
                $sformatf("resync at edge %0d outside the capture", resync_edge));
    for (int i = 0; i < 64; i++) begin
      if (!captured[i].link[48]) unaligned++;
      else if (unaligned > 0) after++;
      if (near_resync(captured[i]) && captured[i].link[48])
        expect_case(captured[i].g >= 0, e, $sformatf(
                    "aligned crossing %0d read next to the resync has no known input crossing",
                    captured[i].crossing));
      if (i > 0 && captured[i].serial != captured[i-1].serial + 1)
        fail(e, $sformatf("captured serial %0d follows %0d", captured[i].serial,
                          captured[i-1].serial));
    end
    expect_case(unaligned > 0 && after > 0, e, $sformatf(
                "%0d crossings read unaligned and %0d aligned after them in the capture", unaligned,
                after));
    expect_case(resync_words > 0, e, "no word read within 20 edges of the resync was checked");
    $display(
        "[spy] resync: %0d crossings unaligned, %0d aligned after them, %0d words checked within 20 edges of the resync",
        unaligned, after, resync_words);
  endfunction

  // Check the case once its capture was read back
  function void check_case(longint e);
    case (case_name)
      "faults": check_faults(e);
      "mask": check_mask(e);
      "rearm": begin
        expect_case(rearmed_capturing, e, "the second arm was not made while capturing");
        expect_case(captured[0].beat > arm_edge, e, "the capture began before the second arm");
      end
      "bank": check_bank(e);
      "resync": check_resync(e);
      "wrap_last", "wrap_zero": begin
        for (int i = 0; i < 64; i++)
        expect_case(captured[i].crossing == (arm_start + i) % orbit, e, $sformatf(
                    "captured crossing %0d is %0d, expected %0d", i, captured[i].crossing,
                    (arm_start + i) % orbit));
      end
      default: ;
    endcase
    $display("[spy] case %s: %0d checks, %0d errors so far", case_name, case_checks, errors);
  endfunction

  // Start each case
  function void case_begin(longint e);
    case (case_name)
      "faults": begin
        if (!apb.idle() || beat_phase(e) != 1) return;
        plan_faults(e);
        void'(push_arm_now(e, "arm"));
        step_index = StepWaitFreeze;
      end
      "mask": begin
        switch_lane = pick_lane(mask_lane + 7, mask_lane, -1, -1);
        if (mask_lane < 0 || switch_lane < 0) begin
          fail(e, "no two lanes off the latency to mask");
          finished = 1;
          return;
        end
        if (push_arm_now(e, "arm")) step_index = StepCaseCapture;
      end
      "rearm": begin
        if (action == 0) begin
          address_armed = spy_address(11, 4, 13, 1);
          push(1, 'h080C, address_armed, "before the arm");
          push(0, 'h080C, 0, "before the arm");
          action = 1;
        end else if (push_arm_now(e, "arm")) begin
          action = 0;
          step_index = StepCaseCapture;
        end
      end
      "bank": begin
        // Wait for the switch of the configuration writes to complete, so that the next flip is
        // the one requested while capturing
        if (action == 0 && apb.idle() && e >= action_edge + 200) begin
          bank_wait = push_kept(0, 'h0018, 0, "bank");
          action = 1;
        end else if (action == 1 && bank_wait.done_edge > 0) begin
          action = bank_wait.rdata[0] ? 0 : 2;
          action_edge = e;
        end else if (action == 2 && push_arm_at_crossing(e, orbit - 20, "arm at crossing")) begin
          action = 0;
          step_index = StepCaseCapture;
        end
        if (step_index == StepCaseBegin && e > traffic_start + 30 * orbit) begin
          fail(e, "BANK_SWITCH still pending");
          finished = 1;
        end
      end
      "resync": begin
        // Hold the accepts well clear of the resync
        if (fc == null) begin
          fail(e, "no fast-command source to hold the accepts");
          finished = 1;
          return;
        end
        fc.l1a_enable = 0;
        if (push_arm_at_crossing(e, orbit - 30, "arm at crossing")) step_index = StepCaseCapture;
      end
      "wrap_last": begin
        // A start the crossing numbers never reach keeps the buffer armed
        if (!apb.idle() || beat_phase(e) != 1) return;
        arm_clear();
        arm_edge = e + 8;
        arm_by_crossing = 1;
        spy_state = 1;
        push(1, 'h0804, orbit, "start outside the orbit");
        push(1, 'h0800, 3, "start outside the orbit");
        $display("[spy] edge %0d: armed for crossing %0d, outside the orbit", e, orbit);
        step_index = StepHoldArmed;
      end
      "wrap_zero": begin
        arm_start = 0;
        step_index = StepArmAtCrossing;
      end
      default: begin
        fail(e, $sformatf("unknown spy case %s", case_name));
        finished = 1;
      end
    endcase
  endfunction

  // Make the requests of each case while capturing
  function void case_capture(longint e);
    poll(e);
    if (spy_state == 3) begin
      fail(e, "froze before the requests of the case were made");
      step_index = StepWaitFreeze;
      return;
    end
    if (e > arm_edge + (arm_by_crossing ? 10 * orbit : 0) + 2000 && spy_state != 2) begin
      fail(e, "the capture never began");
      finished = 1;
      return;
    end
    if (spy_state != 2 || !apb.idle()) return;
    if (beat_phase(e) != (case_name == "resync" ? resync_phase : 1)) return;
    case (case_name)
      "mask": begin
        if (action == 0 && e >= arm_edge + 100) begin
          mask_txn[0] = push_kept(1, 'h001C, l1c_lanes::lane_mask(mask_now | (24'(1) << switch_lane)), "mask");
          mask_now |= 24'(1) << switch_lane;
          $display("[spy] edge %0d: lane %0d masked while capturing", e, switch_lane);
          action = 1;
          action_edge = e;
        end else if (action == 1 && e >= action_edge + 200) begin
          mask_txn[1] = push_kept(1, 'h001C, l1c_lanes::lane_mask(24'(1) << switch_lane), "mask");
          mask_now = 24'(1) << switch_lane;
          $display("[spy] edge %0d: lane %0d unmasked while capturing", e, mask_lane);
          step_index = StepWaitFreeze;
        end
      end
      "rearm": begin
        if (action == 0 && e >= arm_edge + 150) begin
          address_capturing = spy_address(50, 9, 23, 0);
          push(0, 'h0810, 0, "while capturing");
          push(0, 'h080C, 0, "while capturing");
          push(1, 'h080C, address_capturing, "while capturing");
          push(0, 'h080C, 0, "while capturing");
          action = 1;
        end else if (action == 1) begin
          rearmed_capturing = 1;
          push(1, 'h0800, 1, "arm while capturing");
          push(0, 'h0808, 0, "restarted");
          $display("[spy] edge %0d: armed again while capturing", e);
          step_index = StepWaitFreeze;
        end
      end
      "bank": begin
        bank_txn.push_back(push_kept(0, 'h0018, 0, "bank"));
        bank_txn.push_back(push_kept(1, 'h0018, 1, "bank switch"));
        bank_txn.push_back(push_kept(0, 'h0018, 0, "bank"));
        $display("[spy] edge %0d: bank switch requested while capturing", e);
        step_index = StepWaitFreeze;
      end
      "resync": begin
        if (e < capturing_edge + 30) return;
        resync_txn = push_kept(1, 'h0008, 3, "resync");
        $display("[spy] edge %0d: CONTROL.resync written while capturing", e);
        step_index = StepWaitFreeze;
      end
      default: step_index = StepWaitFreeze;
    endcase
  endfunction

  // Run the sequence, once per edge before the APB driver steps
  function void step(longint e, longint traffic_edge);
    if (resync_txn != null && resync_edge < 0 && resync_txn.done_edge > 0) begin
      resync_edge = resync_txn.done_edge;
      $display("[spy] resync written at edge %0d", resync_edge);
    end
    if (!active || finished || e < wait_until) return;
    case (step_index)
      StepStart: begin
        if (e < traffic_edge) return;
        $display("[spy] edge %0d: idle checks, address checks, lane %0d masked%s", e, mask_lane,
                 case_name == "" ? "" : $sformatf(", case %s", case_name));
        push_register_reads("idle");
        push(1, 'h080C, spy_address(5, 3, l1c_lanes::All, 0), "lane 27");
        push(1, 'h080C, spy_address(5, 10, 7, 0), "beat 10");
        push(0, 'h080C, 0, "after refused writes");
        push(1, 'h080C, spy_address(5, 3, 7, 1), "position");
        push(0, 'h080C, 0, "position");
        push(1, 'h0808, 1, "read-only");
        push(1, 'h0810, 1, "read-only");
        push(0, 'h0814, 0, "unmapped");
        if (mask_lane >= 0) push_mask(24'(1) << mask_lane, "mask");
        step_index = case_name == "" ? StepArmNow : StepCaseBegin;
        wait_until = e + 400;
        traffic_start = e;
      end
      StepArmNow: begin
        // Arm in mid-crossing so that the write lies well clear of a read beat
        if (!apb.idle() || beat_phase(e) != 1) return;
        arm_clear();
        arm_edge  = e + 4;
        spy_state = 1;
        push(1, 'h0800, 1, "arm");
        push(0, 'h0810, 0, "while armed");
        push(0, 'h080C, 0, "while armed");
        $display("[spy] edge %0d: armed for the next crossing", e);
        step_index = StepWaitFreeze;
      end
      StepArmAtCrossing: begin
        if (push_arm_at_crossing(e, arm_start, "arm at crossing"))
          step_index = case_name == "" ? StepWaitCapture : StepWaitFreeze;
      end
      StepWaitCapture: begin
        // Arm again while capturing: the capture waits for the start crossing of the next orbit
        poll(e);
        if (spy_state == 2 && apb.idle() && beat_phase(e) == 1) begin
          push(0, 'h0810, 0, "while capturing");
          push(1, 'h0800, 3, "arm while capturing");
          push(0, 'h0808, 0, "restarted");
          $display("[spy] edge %0d: armed again while capturing", e);
          step_index = StepWaitFreeze;
        end else if (spy_state == 3) begin
          fail(e, "froze before the second arm");
          step_index = StepWaitFreeze;
        end else if (e > arm_edge + 10 * orbit + 2000) begin
          fail(e, "the capture at the start crossing never began");
          finished = 1;
        end
      end
      StepWaitFreeze: begin
        poll(e);
        if (spy_state == 3 && apb.idle()) begin
          wait_until = e + 100;
          step_index = StepReadback;
        end else if (e > arm_edge + (arm_by_crossing ? 10 * orbit : 0) + 2000) begin
          fail(e, $sformatf("no freeze seen after the arm of edge %0d", arm_edge));
          finished = 1;
        end
      end
      StepReadback: begin
        captures++;
        start_readback(e);
        step_index = StepReadbackWait;
      end
      StepReadbackWait: begin
        if (!apb.idle()) return;
        $display("[spy] edge %0d: readback %0d done, %0d words checked, %0d word errors", e,
                 captures, words_checked, word_errors);
        if (case_name != "") begin
          if (case_name == "bank") bank_txn.push_back(push_kept(0, 'h0018, 0, "bank"));
          step_index = StepCaseEnd;
        end else if (captures == 1 && mid_reset) step_index = StepCaptureBeforeReset;
        else if (captures == 1) begin
          arm_start  = orbit - 20;
          step_index = StepArmAtCrossing;
        end else finished = 1;
      end
      StepCaptureBeforeReset: begin
        if (push_arm_at_crossing(e, orbit - 20, "arm before reset")) step_index = StepResetPending;
      end
      StepResetPending: begin
        poll(e);
        if (spy_state == 2 && !reset_requested) begin
          reset_requested = 1;
          $display("[spy] edge %0d: capturing, reset requested", e);
        end else if (e > arm_edge + 10 * orbit + 2000) begin
          fail(e, "the capture before the reset never began");
          finished = 1;
        end
      end
      StepAfterReset: begin
        if (e < traffic_edge) return;
        $display("[spy] edge %0d: after the reset, idle checks and a new capture", e);
        push_register_reads("after reset");
        if (mask_lane >= 0) push_mask(24'(1) << mask_lane, "mask");
        step_index = StepArmNow;
        wait_until = e + 400;
      end
      StepCaseBegin: case_begin(e);
      StepCaseCapture: case_capture(e);
      StepHoldArmed: begin
        poll(e);
        if (spy_state != 1) begin
          fail(e, $sformatf("capture began with SPY_START %0d, outside the orbit", orbit));
          finished = 1;
        end else if (e > arm_edge + 10 * (orbit + 20)) begin
          expect_case(seen_armed, e, "SPY_STATUS never read armed");
          arm_start = orbit - 1;
          step_index = StepArmAtCrossing;
        end
      end
      StepCaseEnd: begin
        if (!apb.idle()) return;
        if (have_capture) check_case(e);
        finished = 1;
      end
      default: ;
    endcase
  endfunction

  function void summary();
    string suffix;
    suffix = "";
    if (active && !finished) suffix = ", sequence not finished";
    if (case_name != "") suffix = {$sformatf(", case %s with %0d checks", case_name, case_checks),
                                   suffix};
    $display(
        "[spy] captures %0d, words checked %0d (%0d zero), word errors %0d, register transfers %0d, errors %0d%s",
        captures, words_checked, zero_words, word_errors, register_checks, errors,
        suffix);
    if (active && cfg.timing)
      $display("[spy] timing lane payload words checked %0d, lane 26 words with bits set %0d",
               timing_words, last_lane_words);
  endfunction
endclass
