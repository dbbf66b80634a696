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

  l1c_tb_cfg cfg;
  l1c_tower_store store;
  l1c_apb_driver apb;
  l1c_lane_phy lanes[24];
  int orbit;

  // Register state as written
  bit at_crossing = 0;
  int start_crossing = 0;
  int address = 0;
  bit address_known = 1;
  int spy_state = 0;

  // Crossings read, oldest first
  l1c_read_crossing reads_q[$];

  // Sequence
  bit active = 0;
  bit mid_reset = 0;
  bit reset_requested = 0;
  int step_index = 0;
  longint wait_until = 0;
  longint arm_edge = -1;
  bit arm_by_crossing = 0;
  int mask_lane = -1;
  int captures = 0;
  bit finished = 0;

  // Status polling
  bit poll_pending = 0;
  longint last_poll = 0;
  int last_status = 0;
  bit seen_armed = 0;
  bit seen_capturing = 0;
  int frozen_first = -1;
  longint frozen_edge = -1;

  // Readback
  bit have_capture = 0;
  l1c_read_crossing captured[64];
  bit [63:0] captured_words[64][10][24];
  bit captured_known[64][10][24];
  int word_errors = 0;
  int words_checked = 0;
  int zero_words = 0;

  // Errors
  int errors = 0;
  int register_checks = 0;

  function new(l1c_tb_cfg cfg, l1c_tower_store store, l1c_apb_driver apb);
    this.cfg   = cfg;
    this.store = store;
    this.apb   = apb;
    this.orbit = cfg.orbit;
  endfunction

  function void fail(longint e, string text);
    errors++;
    if (errors <= 20) $display("[spy] ERROR edge %0d: %s", e, text);
  endfunction

  function void push(bit write, int addr, int data, string origin);
    l1c_apb_txn txn;
    txn = new(write, addr, data, origin);
    apb.push(txn);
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

  // Word the receiver read for lane l, beat b of a crossing
  function bit [63:0] read_word(l1c_read_crossing read, int lane, int beat, output bit known);
    bit [63:0] word;
    known = 1;
    if (!read.link[48] || read.link[2*lane]) return '0;
    if (read.link[2*lane+1] || read.g < 0) begin
      known = 0;
      return '0;
    end
    word = store.lane_word(read.g, lane, beat);
    if (beat == 0) word[27:16] = 12'(store.shifted_crossing(read.g, lanes[lane].crossing_offset));
    return word;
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
    if (lane == 24) begin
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
    known = 0;
    if (!have_capture) return '0;
    word  = captured_words[(at>>10)&'h3F][(at>>6)&'hF][(at>>1)&'h1F];
    known = captured_known[(at>>10)&'h3F][(at>>6)&'hF][(at>>1)&'h1F];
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
      if (a == 'h080C && (((txn.data >> 1) & 'h1F) > 23 || ((txn.data >> 6) & 'hF) > 9))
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
      if (s[0]) seen_armed = 1;
      if (s[1]) begin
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
      for (int lane = 0; lane < 24; lane++)
      captured_words[i][beat][lane] =
          read_word(captured[i], lane, beat, captured_known[i][beat][lane]);
    end
    have_capture = 1;
    $display(
        "[spy] capture %0d: armed at edge %0d, first crossing %0d (serial %0d, read beat %0d), SPY_STATUS gives %0d",
        captures, arm_edge, reads_q[first].crossing, reads_q[first].serial, reads_q[first].beat,
        frozen_first);
    if (frozen_first != reads_q[first].crossing)
      fail(e, $sformatf("first_crossing %0d, expected %0d", frozen_first, reads_q[first].crossing));
    push(1, 'h080C, 0, "readback");
    for (int i = 0; i < 64 * 10 * 24 * 2; i++) push(0, 'h0810, 0, "readback");
    push(0, 'h080C, 0, "wrap");
    push(0, 'h0810, 0, "wrap");
    push(1, 'h080C, spy_address(37, 9, 23, 1), "position");
    push(0, 'h0810, 0, "position");
    push(0, 'h080C, 0, "position");
    push(1, 'h080C, spy_address(63, 9, 23, 1), "last");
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
    frozen_first = -1;
    frozen_edge = -1;
  endfunction

  // Pick a start 20 crossings before the end of the orbit, 45 or more crossings ahead
  function bit push_arm_at_crossing(longint e, string origin);
    int ahead;
    if (!apb.idle() || reads_q.size() == 0 || beat_phase(e) != 1) return 0;
    ahead = (orbit - 20 - reads_q[$].crossing + orbit) % orbit;
    if (ahead < 45) return 0;
    arm_clear();
    arm_edge  = e + 8;
    spy_state = 1;
    push(1, 'h0804, orbit - 20, origin);
    push(1, 'h0800, 3, origin);
    push(1, 'h0800, 3, "arm while armed");
    push(0, 'h0800, 0, origin);
    push(0, 'h0804, 0, origin);
    push(0, 'h0808, 0, origin);
    push(0, 'h0810, 0, "while armed");
    $display("[spy] edge %0d: armed for crossing %0d, %0d crossings ahead", e, orbit - 20, ahead);
    return 1;
  endfunction

  // Run the sequence, once per edge before the APB driver steps
  function void step(longint e, longint traffic_edge);
    if (!active || finished || e < wait_until) return;
    case (step_index)
      StepStart: begin
        if (e < traffic_edge) return;
        $display("[spy] edge %0d: idle checks, address checks, lane %0d masked", e, mask_lane);
        push_register_reads("idle");
        push(1, 'h080C, spy_address(5, 3, 24, 0), "lane 24");
        push(1, 'h080C, spy_address(5, 10, 7, 0), "beat 10");
        push(0, 'h080C, 0, "after refused writes");
        push(1, 'h080C, spy_address(5, 3, 7, 1), "position");
        push(0, 'h080C, 0, "position");
        push(1, 'h0808, 1, "read-only");
        push(1, 'h0810, 1, "read-only");
        push(0, 'h0814, 0, "unmapped");
        if (mask_lane >= 0) push(1, 'h001C, 1 << mask_lane, "mask");
        step_index = StepArmNow;
        wait_until = e + 400;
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
        if (push_arm_at_crossing(e, "arm at crossing")) step_index = StepWaitCapture;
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
        if (captures == 1 && mid_reset) step_index = StepCaptureBeforeReset;
        else if (captures == 1) step_index = StepArmAtCrossing;
        else finished = 1;
      end
      StepCaptureBeforeReset: begin
        if (push_arm_at_crossing(e, "arm before reset")) step_index = StepResetPending;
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
        if (mask_lane >= 0) push(1, 'h001C, 1 << mask_lane, "mask");
        step_index = StepArmNow;
        wait_until = e + 400;
      end
      default: ;
    endcase
  endfunction

  function void summary();
    string suffix;
    suffix = "";
    if (active && !finished) suffix = ", sequence not finished";
    $display(
        "[spy] captures %0d, words checked %0d (%0d zero), word errors %0d, register transfers %0d, errors %0d%s",
        captures, words_checked, zero_words, word_errors, register_checks, errors,
        suffix);
  endfunction
endclass
