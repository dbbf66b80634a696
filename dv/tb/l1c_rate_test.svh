// Rate counter reference and test

typedef enum int {
  RateJet,
  RateEgamma,
  RateTau,
  RateL1a,
  RateEvents,
  RateDropped,
  RateBusy,
  RateRejectEcal,
  RateRejectHcal,
  RateCount
} l1c_rate_e;

class l1c_rate_interval;
  longint start_edge;
  longint close_edge = -1;
  int length;
  int threshold[3];
  longint count[RateCount];
  int unresolved = 0;

  // Frames whose rejected deposits the testbench cannot count from the lane words
  int reject_unknown = 0;

  function new(longint start_edge, int length, int threshold[3]);
    this.start_edge = start_edge;
    this.length = length;
    this.threshold = threshold;
    foreach (count[i]) count[i] = 0;
  endfunction
endclass

// A result register read, compared once every accept has an outcome
class l1c_rate_read;
  int addr;
  int rdata;
  longint done_edge;
  string origin;
  bit model_known = 0;
  int model_data = 0;

  function new(int addr, int rdata, longint done_edge, string origin);
    this.addr = addr;
    this.rdata = rdata;
    this.done_edge = done_edge;
    this.origin = origin;
  endfunction
endclass

// A scheduled counter or register read and what it must return
typedef enum int {
  ProbeSweep,
  ProbeModel,
  ProbeExact
} l1c_probe_e;

class l1c_rate_probe;
  l1c_apb_txn txn;
  string what;
  l1c_probe_e kind;
  int slack = 0;
  int expected = 0;
  int sweep = -1;
  int phase = 0;
  bit evaluated = 0;

  function new(l1c_apb_txn txn, string what, l1c_probe_e kind);
    this.txn  = txn;
    this.what = what;
    this.kind = kind;
  endfunction
endclass

// Clears of one counter swept over the ten edges of a crossing
class l1c_rate_sweep;
  string name;
  int addr;
  string pattern = "";
  int trials = 0;
  int ones = 0;
  int zeros = 0;
  int others = 0;

  function new(string name, int addr);
    this.name = name;
    this.addr = addr;
  endfunction
endclass

class l1c_rate_test;
  // A read whose PREADY is sampled this many edges or more after the closing BC0 strobe returns
  // the closed interval, an earlier one the interval before
  localparam int ResultEdges = 7;

  l1c_tb_cfg cfg;
  l1c_apb_driver apb;
  l1c_frame_checker sb;
  string names[RateCount];

  // Registers as written
  int interval_register = 1;
  int threshold_register[3];

  // Intervals since reset, the last one open
  l1c_rate_interval intervals[$];
  int orbits = 0;

  // Accepts whose outcome is not known yet, by interval
  int accept_interval[$];

  // Reads of the result registers
  l1c_rate_read reads[$];

  // Test sequence
  bit active = 0;
  bit mid_reset = 0;
  bit reset_requested = 0;
  bit after_reset = 0;
  int step_index = 0;
  int intervals_wanted = 8;
  int intervals_read = 0;
  longint read_at = -1;
  bit finished = 0;

  int errors = 0;
  int checked = 0;
  int model_checked = 0;
  int register_checks = 0;

  // Directed cases, chosen by +RATE_CASE=
  string test_case = "";
  l1c_fc_source fc;
  l1c_axi_sink sink;
  l1c_lane_phy lanes[l1c_lanes::All];
  l1c_tower_store store;
  longint g_start = 0;
  longint lane_start = 0;
  int latest_skew = 0;
  int cases_closed = 0;

  // Transfers pushed at a fixed edge, so that their done edges are known
  longint plan_at[$];
  l1c_apb_txn plan_txn[$];
  l1c_rate_probe probes[$];
  l1c_rate_sweep sweeps[$];

  // Orbit ends and interval closes seen by the testbench
  longint last_close = -1;
  longint next_close = -1;

  // Last frame sent and the leading ET values the model has shown
  longint frame_edge = -1;
  int frame_et[3];
  int et_values[3][$];
  int learn_frames = 0;

  // Placement at the closing edge
  int last_pass[3];
  int first_pass[3];
  int equal_pass[3];
  int frames_at_close = 0;
  int l1a_at_close = 0;
  int events_at_close = 0;
  int close_reads_old = 0;
  int close_reads_new = 0;
  int boundary_reads_old = 0;
  int boundary_reads_new = 0;

  // Accepts by event number, and the events that came out
  longint accept_edges[$];
  bit event_seen[int];
  l1c_apb_txn drop_clear;
  int clear_number = -1;
  longint sweep_accepts_from = -1;
  longint sweep_accepts_to = -1;
  longint stall_from = -1;
  longint stall_to = -1;
  longint accepts_off = -1;
  longint accepts_on = -1;

  // An unmasked lane left silent, which sets STATUS.realign_needed
  bit lane_silenced = 0;

  // BC0 in every strobe, to wrap RATE_STATUS
  bit quiet_closes = 0;
  longint flood_end = -1;

  // Settings written a few edges before, at and after a closing edge
  int write_reach = 3;
  int write_offsets = 7;
  bit stray_closes = 0;
  bit stray_close[longint];
  int written_at_stray = 0;
  int edge_writes = 0;
  longint edge_check_at = -1;
  longint last_write_edge = -1;
  int written_before = 0;
  int written_at = 0;
  int written_after = 0;
  int planned_interval = 1;
  int planned_threshold[3];

  // Testbench cover events for the next edge
  bit [3:0] cover_bits = '0;

  // Results of rejected deposits, read and not zero
  int reject_reads = 0;
  int reject_nonzero = 0;
  bit cover_reject = 0;

  // Rejection settings and calibration of both banks as written, 0x1000 to 0x15FF by word
  localparam int BankWords = 'h180;
  bit [31:0] bank_words[2][BankWords];
  int active_bank = 0;
  bit switch_pending = 0;
  longint switch_request = -1;
  longint pending_clear = -1;

  // Rejected deposit counts made from the lane words
  int reject_frames = 0;
  int reject_frames_unknown = 0;
  int bank_flips = 0;
  int bank_errors = 0;
  int reject_own_reads = 0;
  int reject_own_nonzero = 0;
  int reject_own_skipped = 0;
  int at_ceiling = 0;
  int above_ceiling = 0;
  int saturated_kept = 0;
  int column_kept = 0;

  function new(l1c_tb_cfg cfg, l1c_apb_driver apb, l1c_frame_checker sb);
    this.cfg = cfg;
    this.apb = apb;
    this.sb = sb;
    names = '{
        "RATE_JET",
        "RATE_EGAMMA",
        "RATE_TAU",
        "RATE_L1A",
        "RATE_EVENTS",
        "RATE_DROPPED",
        "RATE_BUSY",
        "RATE_REJECT_ECAL",
        "RATE_REJECT_HCAL"
    };
    threshold_register = '{0, 0, 0};
    planned_threshold = '{0, 0, 0};
    reset_banks();
  endfunction

  function void fail(longint e, string text);
    errors++;
    if (errors <= 20) $display("[rate] ERROR edge %0d: %s", e, text);
  endfunction

  function void push(bit write, int addr, int data, string origin);
    l1c_apb_txn txn;
    txn = new(write, addr, data, origin);
    apb.push(txn);
  endfunction

  static function bit is_result(int a);
    return a >= 'h0920 && a <= 'h0938;
  endfunction

  // Reset release at edge r0: the first interval starts
  function void reset(longint r0);
    l1c_rate_interval first;
    interval_register  = 1;
    threshold_register = '{0, 0, 0};
    intervals.delete();
    first = new(r0, 1, threshold_register);
    intervals.push_back(first);
    orbits = 0;
    accept_interval.delete();
    reads.delete();
    accept_edges.delete();
    event_seen.delete();
    last_close = -1;
    frame_edge = -1;
    reset_banks();
    if (reset_requested) begin
      after_reset = 1;
      reset_requested = 0;
    end
  endfunction

  // Reset from edge e: compare what was read so far, the accepts still queued may or may not
  // have been dropped
  function void before_reset();
    foreach (accept_interval[i]) intervals[accept_interval[i]].unresolved++;
    accept_interval.delete();
    compare();
    reads.delete();
  endfunction

  function int open_index();
    return intervals.size() - 1;
  endfunction

  // The BC0 strobe of edge e ends the open interval
  function void close(longint e);
    l1c_rate_interval next;
    intervals[$].close_edge = e;
    next = new(e + 1, interval_register > 0 ? interval_register : 1, threshold_register);
    intervals.push_back(next);
    orbits = 0;

    // A setting written up to three edges before the close applies from the next interval
    if (last_write_edge >= e - 3 && last_write_edge < e) begin
      written_before++;
      cover_bits[0] = 1;
    end
    if ((cfg.verbose > 0 || active) && (!quiet_closes || (open_index() - 1) % 10000 == 0))
      $display(
          "[rate] edge %0d: interval %0d closed, jet %0d egamma %0d tau %0d l1a %0d events %0d busy %0d",
          e,
          open_index() - 1,
          intervals[$-1].count[RateJet],
          intervals[$-1].count[RateEgamma],
          intervals[$-1].count[RateTau],
          intervals[$-1].count[RateL1a],
          intervals[$-1].count[RateEvents],
          intervals[$-1].count[RateBusy]
      );
  endfunction

  // Count the edge, with the closing strobe last
  function void step(longint e, bit busy, bit bc0, bit l1a, bit event_done, int dropped);
    l1c_rate_interval open;
    if (intervals.size() == 0) return;
    open = intervals[$];
    if (busy) open.count[RateBusy]++;
    if (l1a) begin
      open.count[RateL1a]++;
      accept_interval.push_back(open_index());
    end

    // The scoreboard found the drops that came before this event in accept order
    if (event_done) begin
      open.count[RateEvents]++;
      for (int i = 0; i < dropped && accept_interval.size() > 0; i++) begin
        int index;
        index = accept_interval.pop_front();
        intervals[index].count[RateDropped]++;
      end
      if (accept_interval.size() > 0) void'(accept_interval.pop_front());
    end
    if (l1a) accept_edges.push_back(e);
    if (event_done && sink != null && sink.event_q.size() > 0)
      event_seen[int'(sink.event_q[0][23:0])] = 1;
    if (bc0) begin
      orbits++;
      if (orbits >= open.length) begin
        close(e);
        closed_at(e, l1a, event_done);
      end
      if (test_case != "") orbit_end(e);
    end
  endfunction

  // Word 9 of a frame is sent at edge e: count the leading objects of each class
  function void frame(longint e, bit [63:0] expected[3][10]);
    l1c_rate_interval open;
    if (intervals.size() == 0) return;
    open = intervals[$];
    for (int c = 0; c < 3; c++) begin
      int threshold;
      threshold = open.threshold[c] > 0 ? open.threshold[c] : 1;
      if (int'(expected[c][1][11:0]) >= threshold) open.count[c]++;
      frame_et[c] = int'(expected[c][1][11:0]);
    end
    frame_edge = e;
    if (test_case == "edge") edge_frame(e, expected[0][9][48]);
  endfunction

  // Accepts still waiting at the end were dropped
  function void finish();
    foreach (accept_interval[i]) intervals[accept_interval[i]].count[RateDropped]++;
    accept_interval.delete();
  endfunction

  // Intervals closed before a read at edge d, and whether a close lies too near to tell
  function int closed_before(longint d, output bit close_by);
    int closed;
    closed   = 0;
    close_by = 0;
    foreach (intervals[i]) begin
      if (intervals[i].close_edge < 0) continue;
      if (intervals[i].close_edge < d) closed++;
      if (intervals[i].close_edge >= d - 4 && intervals[i].close_edge <= d + 1) close_by = 1;
    end
    return closed;
  endfunction

  // Handle a finished transfer to a rate register
  function void done(l1c_apb_txn txn);
    int a;
    a = txn.addr & 'hFFFC;
    register_checks++;
    if (txn.write) begin
      bit expect_error;
      expect_error = !(a == 'h0900 || a == 'h0904 || a == 'h0908 || a == 'h090C);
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
      l1c_model_rate_write(txn.done_edge, txn.addr, txn.data, txn.strb);
      if (a == 'h0900) interval_register = txn.data & 'hFFFF;
      else threshold_register[(a-'h0904)/4] = txn.data & 'hFFF;
      last_write_edge = txn.done_edge;

      // A write whose PREADY is sampled at the closing edge applies from the interval that edge
      // opens, and one sampled later waits for the end of that interval. The counts of the
      // closing edge are taken before the write, so the new interval has counted nothing yet.
      if (intervals.size() > 1 && intervals[$-1].close_edge == txn.done_edge) begin
        intervals[$].length = interval_register > 0 ? interval_register : 1;
        intervals[$].threshold = threshold_register;
        written_at++;
        cover_bits[1] = 1;
        if (stray_close.exists(txn.done_edge)) begin
          written_at_stray++;
          cover_bits[3] = 1;
        end
      end
      if (last_close >= 0 && txn.done_edge > last_close && txn.done_edge <= last_close + 3) begin
        written_after++;
        cover_bits[2] = 1;
      end
      return;
    end
    if (!(a inside {'h0900, 'h0904, 'h0908, 'h090C, 'h0910, 'h093C, 'h0940}) && !is_result(a)) begin
      if (!txn.slverr || txn.rdata != 0)
        fail(txn.done_edge, $sformatf(
             "read 0x%04x = 0x%08x pslverr %0d, expected PSLVERR", a, txn.rdata, txn.slverr));
      return;
    end
    if (txn.slverr) begin
      fail(txn.done_edge, $sformatf("read 0x%04x (%s) answered with PSLVERR", a, txn.origin));
      return;
    end

    // Compare with the model as it stands after the setup edge
    if (txn.data_known) begin
      model_checked++;
      if (txn.rdata != txn.model_data)
        fail(txn.done_edge, $sformatf("read 0x%04x (%s) = 0x%08x, model 0x%08x", a, txn.origin,
                                      txn.rdata, txn.model_data));
    end

    // Rejected deposits against the model here, and against the testbench's own counts with
    // the other results
    if (a == 'h093C || a == 'h0940) begin
      if (!txn.data_known) fail(txn.done_edge, $sformatf("read 0x%04x (%s) not predicted", a, txn.origin));
      else begin
        reject_reads++;
        if (txn.rdata != 0 && txn.rdata == txn.model_data) begin
          reject_nonzero++;
          cover_reject = 1;
        end
      end
    end
    case (a)
      'h0900: expect_read(txn, interval_register);
      'h0904, 'h0908, 'h090C: expect_read(txn, threshold_register[(a-'h0904)/4]);
      default: begin
        l1c_rate_read read;
        read = new(a, txn.rdata, txn.done_edge, txn.origin);
        read.model_known = txn.data_known;
        read.model_data = txn.model_data;
        reads.push_back(read);
      end
    endcase
  endfunction

  function void expect_read(l1c_apb_txn txn, int data);
    checked++;
    if (txn.rdata != data)
      fail(txn.done_edge, $sformatf(
           "read 0x%04x (%s) = 0x%08x, expected 0x%08x", txn.addr, txn.origin, txn.rdata, data));
  endfunction

  // Expected value of a result register after the given number of closed intervals
  function bit result_matches(int kind, int closed, int rdata);
    longint want;
    int slack;
    if (kind < 0) return rdata == (closed & 'hFFFF);
    want  = 0;
    slack = 0;
    if (closed > 0) begin
      want = intervals[closed-1].count[kind];
      if (kind == RateDropped) slack = intervals[closed-1].unresolved;
      if (kind >= RateRejectEcal && intervals[closed-1].reject_unknown > 0) return 1;
    end
    if (want > 'hFFFF_FFFF) want = 'hFFFF_FFFF;
    return longint'(unsigned'(rdata)) <= want + slack && longint'(unsigned'(rdata)) >= want - slack;
  endfunction

  // Compare every result read with the interval it must return
  function void compare();
    foreach (reads[i]) begin
      l1c_rate_read read;
      bit close_by;
      bit ok;
      int closed;
      int closed_by_read;
      longint last_close;
      int kind;
      string name;
      read = reads[i];
      closed = closed_before(read.done_edge - ResultEdges + 1, close_by);
      closed_by_read = closed_before(read.done_edge + 1, close_by);
      last_close = closed_by_read > 0 ? intervals[closed_by_read-1].close_edge : -1;
      kind = read.addr == 'h0910 ? -1 : (read.addr - 'h0920) / 4;
      name = kind < 0 ? "RATE_STATUS" : names[kind];
      ok = result_matches(kind, closed, read.rdata);
      checked++;
      if (kind >= RateRejectEcal) begin
        if (closed > 0 && intervals[closed-1].reject_unknown > 0) reject_own_skipped++;
        else begin
          reject_own_reads++;
          if (ok && read.rdata != 0) reject_own_nonzero++;
          if (read.model_known && !result_matches(kind, closed, read.model_data))
            fail(read.done_edge, $sformatf(
                 "%s of interval %0d: model %0d, lane words give %0d",
                 name,
                 closed - 1,
                 unsigned'(read.model_data),
                 closed > 0 ? intervals[closed-1].count[kind] : 0
                 ));
        end
      end
      if (read.origin == "close edge") close_read(read, kind, closed_by_read);
      if (read.origin == "after close" && last_close >= 0) begin
        $display("[rate] %s read %0d edges after the close at %0d returns %0d, %0d closed before",
                 name, read.done_edge - last_close, last_close, read.rdata, closed);
        if (read.done_edge - last_close == ResultEdges - 1 &&
            !result_matches(kind, closed + 1, read.rdata))
          boundary_reads_old++;
        if (read.done_edge - last_close == ResultEdges &&
            !result_matches(kind, closed - 1, read.rdata))
          boundary_reads_new++;
      end
      if (!ok) begin
        if (kind < 0)
          fail(read.done_edge, $sformatf(
               "RATE_STATUS %0d (%s), expected %0d intervals",
               read.rdata,
               read.origin,
               closed & 'hFFFF
               ));
        else
          fail(read.done_edge, $sformatf(
               "%s of interval %0d reads %0d (%s), expected %0d",
               name,
               closed - 1,
               unsigned'(read.rdata),
               read.origin,
               closed > 0 ? intervals[closed-1].count[kind] : 0
               ));
      end else if (cfg.verbose > 0 && active) begin
        $display("[rate] %s after %0d intervals = %0d, read at edge %0d", name, closed,
                 unsigned'(read.rdata), read.done_edge);
      end
    end
  endfunction

  // Push the reads of every result
  function void push_results(string origin);
    push(0, 'h0910, 0, origin);
    for (int a = 'h0920; a <= 'h0938; a += 4) push(0, a, 0, origin);
    push(0, 'h093C, 0, origin);
    push(0, 'h0940, 0, origin);
    push(0, 'h0900, 0, origin);
    push(0, 'h0904, 0, origin);
    push(0, 'h0908, 0, origin);
    push(0, 'h090C, 0, origin);
  endfunction

  // First access after a reset that ended an interval
  function void first_access();
    if (active && reset_requested) push(0, 'h0910, 0, "first cycle after reset");
  endfunction

  // Program and read the counters over several intervals
  function void sequence_step(longint e);
    int closed;
    if (!active || finished) return;
    if (test_case != "") begin
      case_step(e);
      return;
    end
    closed = intervals.size() - 1;
    case (step_index)
      0: begin
        $display("[rate] edge %0d: two orbits per interval, thresholds jet 40 egamma 20 tau 30", e);
        push_results("reset value");
        push(1, 'h0900, 2, "interval");
        push(1, 'h0904, 40, "threshold");
        push(1, 'h0908, 20, "threshold");
        push(1, 'h090C, 30, "threshold");
        push(1, 'h0910, 1, "read-only");
        push(1, 'h0924, 1, "read-only");
        push(1, 'h0938, 1, "read-only");
        push(0, 'h0914, 0, "unmapped");
        push(0, 'h0944, 0, "unmapped");
        step_index = 1;
      end
      1: begin
        // Read all results shortly after each close, and change settings in mid-interval
        if (closed > intervals_read && e >= intervals[closed-1].close_edge + 60 && apb.idle()) begin
          intervals_read = closed;
          push_results($sformatf("interval %0d", closed - 1));
          read_at = e + 4 * longint'(cfg.orbit);
          if (closed >= intervals_wanted) begin
            step_index = 3;
            return;
          end
        end
        if (read_at >= 0 && e >= read_at && apb.idle()) begin
          read_at = -1;
          case (closed)
            2: begin
              push(1, 'h0900, 3, "interval");
              $display("[rate] edge %0d: three orbits per interval from the next one", e);
            end
            4: begin
              push(1, 'h0900, 0, "interval");
              push(1, 'h0904, 0, "threshold");
              push(1, 'h090C, 4095, "threshold");
              $display(
                  "[rate] edge %0d: interval length 0, jet threshold 0, tau 4095 from the next one",
                  e);
            end
            5: begin
              if (mid_reset && !after_reset) begin
                reset_requested = 1;
                $display("[rate] edge %0d: reset requested in mid-interval", e);
              end
            end
            default: push_results($sformatf("mid-interval %0d", closed));
          endcase
        end
        if (after_reset && step_index == 1) step_index = 2;
      end
      2: begin
        // After the reset the results read zero until the first interval closes again
        $display("[rate] edge %0d: after the reset, reset values and one more interval", e);
        push_results("after reset");
        push(1, 'h0900, 1, "interval");
        intervals_read = 0;
        intervals_wanted = 3;
        step_index = 1;
        after_reset = 0;
        mid_reset = 0;
      end
      default: begin
        if (apb.idle()) finished = 1;
      end
    endcase
  endfunction

  // Fewest flagged deposits found next to one condition of the rejection rule
  function int corners_reached();
    int fewest;
    fewest = at_ceiling;
    if (above_ceiling < fewest) fewest = above_ceiling;
    if (saturated_kept < fewest) fewest = saturated_kept;
    if (column_kept < fewest) fewest = column_kept;
    return fewest;
  endfunction

  // Both banks at their reset values, bank 0 active
  function void reset_banks();
    for (int b = 0; b < 2; b++)
    for (int w = 0; w < BankWords; w++) bank_words[b][w] = w >= 'h80 ? IdentityTable[w%4] : 32'h0;
    bank_words[0]['h0E] = 'hFFFF;
    bank_words[1]['h0E] = 'hFFFF;
    active_bank = 0;
    switch_pending = 0;
    switch_request = -1;
    pending_clear = -1;
  endfunction

  // Follow a write that the model accepted into the shadow bank, or a switch request
  function void register_written(l1c_apb_txn txn);
    int a;
    a = txn.addr & 'hFFFC;
    if (a == 'h0018) begin
      if (!txn.strb[0] || !txn.data[0]) return;
      if (switch_pending && (pending_clear < 0 || txn.done_edge < pending_clear)) return;
      switch_pending = 1;
      switch_request = txn.done_edge;
      pending_clear = -1;
      return;
    end
    if (a < 'h1000 || a >= 'h1600) return;
    for (int i = 0; i < 4; i++)
    if (txn.strb[i]) bank_words[1-active_bank][(a-'h1000)/4][8*i+:8] = txn.data[8*i+:8];
  endfunction

  // Rejected core deposits of input crossing g, ECAL and HCAL, with the settings of the bank.
  // A missing lane reads as zero raw towers or zero bits.
  function void rejected_deposits(longint g, int bank, bit [63:0] link, output int counts[2]);
    bit [31:0] enable[2];
    int ceiling[2];
    bit corners;
    enable  = '{bank_words[bank]['h0C], bank_words[bank]['h0D]};
    corners = (enable[0] | enable[1]) != 0;
    ceiling = '{int'(bank_words[bank]['h0E][7:0]), int'(bank_words[bank]['h0E][15:8])};
    counts  = '{0, 0};
    for (int r = 4; r <= 21; r++) begin
      bit [63:0] bits;
      if (link[l1c_lanes::missing_bit(l1c_lanes::timing_lane(r))]) continue;
      bits = store.timing_bits(g, r);
      for (int c = 4; c < 32; c++) begin
        bit [15:0] tower;
        tower = link[l1c_lanes::missing_bit(l1c_lanes::tower_lane(r, c))] ? 16'h0 :
            store.tower(g, r, c);
        for (int k = 0; k < 2; k++) begin
          bit [31:0] table_q[4];
          bit saturated;
          int raw;
          if (!bits[2*c+k]) continue;
          if (!enable[k][c]) begin
            if (corners) column_kept++;
            continue;
          end
          raw = int'(tower[8*k+:8]);
          for (int w = 0; w < 4; w++) table_q[w] = bank_words[bank]['h80+'h80*k+4*c+w];
          void'(l1c_sums_ref::calibrate(table_q, raw, saturated));
          if (raw <= ceiling[k] && !saturated) counts[k]++;

          // Follow the deposits next to each condition of the rule
          if (saturated && raw <= ceiling[k]) saturated_kept++;
          else if (raw == ceiling[k]) at_ceiling++;
          else if (raw == ceiling[k] + 1) above_ceiling++;
        end
      end
    end
  endfunction

  // Output frame of input crossing g with word 9 sent now: switch banks at its crossing zero and
  // count its rejected deposits into the open interval
  function void reject_frame(longint header_edge, int crossing, longint g, bit [63:0] link,
                             bit known);
    l1c_rate_interval open;
    int counts[2];
    bit timing_read;
    if (intervals.size() == 0) return;
    open = intervals[$];

    // Flip at the first crossing zero whose header beat leaves the receiver three edges after the
    // request, 37 edges before its output header
    if (switch_pending && pending_clear < 0 && crossing == 0 &&
        header_edge - 37 >= switch_request + 3) begin
      active_bank = 1 - active_bank;
      pending_clear = header_edge + 27;
      bank_flips++;
    end
    if (!known) begin
      open.reject_unknown++;
      reject_frames_unknown++;
      return;
    end
    if (int'(link[50]) != active_bank) begin
      bank_errors++;
      open.reject_unknown++;
      fail(header_edge, $sformatf("crossing %0d: model bank %0d, the switch requests give bank %0d",
                                  crossing, link[50], active_bank));
      return;
    end

    // Leave out a CRC error beside a timing lane that was read, because the words as received
    // are not kept here
    timing_read = link[48] && !(link[51] && link[53] && link[55]);
    if ((link[48] && g < 0) ||
        (timing_read && ((link[47:0] & {24{2'b10}}) != 0 || link[52] || link[54] || link[56]))) begin
      open.reject_unknown++;
      reject_frames_unknown++;
      return;
    end
    reject_frames++;
    if (!timing_read) return;
    rejected_deposits(g, active_bank, link, counts);
    open.count[RateRejectEcal] += counts[0];
    open.count[RateRejectHcal] += counts[1];
  endfunction

  function void summary();
    string suffix;
    if (test_case != "") case_summary();
    suffix = "";
    if (active && !finished) suffix = ", sequence not finished";
    $display(
        "[rate] intervals %0d, result reads %0d, register transfers %0d, reads compared with the model %0d, errors %0d%s",
        intervals.size() - 1, reads.size(), register_checks, model_checked, errors, suffix);
    if (reject_reads > 0)
      $display("[rate] rejected deposit results read %0d, not zero and equal to the model %0d",
               reject_reads, reject_nonzero);
    if (reject_frames_unknown > 0 || reject_own_reads + reject_own_skipped > 0 || bank_flips > 0)
      $display(
          "[rate] rejected deposits counted from the lane words in %0d frames (%0d not countable), bank flips %0d; results compared %0d, above zero %0d, skipped %0d",
          reject_frames, reject_frames_unknown, bank_flips, reject_own_reads, reject_own_nonzero,
          reject_own_skipped);
    if (at_ceiling + above_ceiling + saturated_kept + column_kept > 0)
      $display(
          "[rate] flagged core deposits at the ceiling %0d, one above it %0d, saturated at or below it %0d, in a disabled column %0d",
          at_ceiling, above_ceiling, saturated_kept, column_kept);
  endfunction

  // Take the environment's sources and plan the case given by +RATE_CASE=
  function void plan(l1c_fc_source fc, l1c_axi_sink sink, l1c_lane_phy lanes[l1c_lanes::All],
                     l1c_tower_store store, longint g_start);
    this.fc = fc;
    this.sink = sink;
    this.lanes = lanes;
    this.store = store;
    this.g_start = g_start;
    void'($value$plusargs("RATE_CASE=%s", test_case));
    void'($value$plusargs("WRITE_REACH=%d", write_reach));
    write_offsets = 2 * write_reach + 1;
    stray_closes = $test$plusargs("RATE_STRAY_BC0=1");
    lane_start  = lanes[0].start_edge;
    latest_skew = 0;
    foreach (lanes[l]) if (lanes[l].skew > latest_skew) latest_skew = lanes[l].skew;
    foreach (frame_et[c]) begin
      frame_et[c]   = 0;
      last_pass[c]  = 0;
      first_pass[c] = 0;
      equal_pass[c] = 0;
    end
    case (test_case)
      "": ;
      "edge": plan_edge();
      "clear": plan_clear();
      "saturate": plan_saturate();
      "interval", "read", "write_edge": ;
      default: fail(0, $sformatf("unknown RATE_CASE %s", test_case));
    endcase
    if (test_case != "") $display("[rate] case %s", test_case);
  endfunction

  // Header edge of crossing index g on the latest lane, and the strobe edge of g
  function longint header_edge(longint g);
    return lane_start + latest_skew + 10 * g;
  endfunction

  function longint strobe_edge(longint g);
    return fc.start_edge + fc.offset + 10 * g;
  endfunction

  // First BC0 strobe after edge e
  function longint bc0_after(longint e);
    longint g;
    g = (e - fc.start_edge - fc.offset) / 10 + 1;
    if (g < 0) g = 0;
    while (store.crossing_of(g) != 0) g++;
    return strobe_edge(g);
  endfunction

  // Queue a transfer for the push edge, so it ends 4, 8 or 12 edges later in the planned order
  function void plan_push(longint at, l1c_apb_txn txn);
    int i;
    i = plan_at.size();
    while (i > 0 && plan_at[i-1] > at) i--;
    plan_at.insert(i, at);
    plan_txn.insert(i, txn);
  endfunction

  function l1c_apb_txn plan_write(longint at, int addr, int data, string origin);
    l1c_apb_txn txn;
    txn = new(1, addr, data, origin);
    plan_push(at, txn);
    return txn;
  endfunction

  function l1c_apb_txn plan_read(longint at, int addr, string origin);
    l1c_apb_txn txn;
    txn = new(0, addr, 0, origin);
    plan_push(at, txn);
    return txn;
  endfunction

  function void plan_check(longint at, int addr, string what, l1c_probe_e kind, int value);
    l1c_rate_probe probe;
    probe = new(plan_read(at, addr, what), what, kind);
    if (kind == ProbeModel) probe.slack = value;
    else probe.expected = value;
    probes.push_back(probe);
  endfunction

  function void plan_results(longint at, string origin);
    void'(plan_read(at, 'h0910, origin));
    for (int a = 'h0920; a <= 'h0938; a += 4) void'(plan_read(at, a, origin));
  endfunction

  // Clear and read a counter once per trial, the clear one edge later in the crossing each time
  function void plan_sweep(string name, int addr, longint first_done, int trials);
    l1c_rate_sweep sweep;
    sweep = new(name, addr);
    sweeps.push_back(sweep);
    for (int i = 0; i < trials; i++) begin
      l1c_rate_probe probe;
      longint done_edge;
      done_edge = first_done + 51 * i;
      void'(plan_write(done_edge - 4, addr, 0, $sformatf("%s clear", name)));
      probe = new(plan_read(done_edge - 4, addr, $sformatf("%s after clear", name)), name,
                  ProbeSweep);
      probe.sweep = sweeps.size() - 1;
      probe.phase = i % 10;
      probes.push_back(probe);
    end
  endfunction

  function bit probes_done();
    foreach (probes[i]) if (!probes[i].evaluated) return 0;
    return 1;
  endfunction

  function bit case_idle();
    return plan_at.size() == 0 && apb.idle() && probes_done();
  endfunction

  // Push the transfers due at edge e
  function void run_plan(longint e);
    bit first;
    first = 1;
    while (plan_at.size() > 0 && plan_at[0] <= e) begin
      if (plan_at[0] < e)
        fail(e, $sformatf("transfer to 0x%04x (%s) planned for edge %0d was not pushed",
                          plan_txn[0].addr, plan_txn[0].origin, plan_at[0]));
      else if (first && !apb.idle())
        fail(e, $sformatf("APB busy at the planned push of 0x%04x (%s)", plan_txn[0].addr,
                          plan_txn[0].origin));
      apb.push(plan_txn[0]);
      void'(plan_at.pop_front());
      void'(plan_txn.pop_front());
      first = 0;
    end
  endfunction

  // Compare every finished probe with the model or the testbench's own records
  function void evaluate_probes(longint e);
    foreach (probes[i]) begin
      l1c_rate_probe probe;
      int value;
      int want;
      probe = probes[i];
      if (probe.evaluated || probe.txn.done_edge <= 0) continue;
      probe.evaluated = 1;
      value = probe.txn.rdata;
      checked++;
      if (probe.txn.slverr) begin
        fail(probe.txn.done_edge, $sformatf("read of %s answered with PSLVERR", probe.what));
        continue;
      end
      case (probe.kind)
        ProbeSweep: begin
          l1c_rate_sweep sweep;
          sweep = sweeps[probe.sweep];
          sweep.trials++;
          if (value == 0) sweep.zeros++;
          else if (value == 1) sweep.ones++;
          else begin
            sweep.others++;
            fail(probe.txn.done_edge, $sformatf(
                 "%s reads %0d after a clear at phase %0d, expected 0 or 1",
                 probe.what,
                 value,
                 probe.phase
                 ));
          end
          sweep.pattern = {sweep.pattern, value <= 9 ? $sformatf("%0d", value) : "+"};
        end
        ProbeModel: begin
          want = probe.txn.model_counter;
          $display("[rate] edge %0d: %s reads %0d, model %0d", probe.txn.done_edge, probe.what,
                   value, want);
          if (value > want + probe.slack || value + probe.slack < want)
            fail(probe.txn.done_edge, $sformatf(
                 "%s reads %0d, model %0d (slack %0d)", probe.what, value, want, probe.slack));
        end
        default: begin
          $display("[rate] edge %0d: %s reads %0d, expected %0d", probe.txn.done_edge,
                   probe.what, value, probe.expected);
          if (value != probe.expected)
            fail(probe.txn.done_edge, $sformatf(
                 "%s reads %0d, expected %0d", probe.what, value, probe.expected));
        end
      endcase
    end
  endfunction

  function void case_step(longint e);
    run_plan(e);
    evaluate_probes(e);
    case (test_case)
      "interval": interval_step(e);
      "write_edge": write_edge_step(e);
      "edge": edge_step(e);
      "read": read_step(e);
      "clear": clear_step(e);
      "saturate": saturate_step(e);
      default: finished = 1;
    endcase
  endfunction

  // An interval closed at edge e
  function void closed_at(longint e, bit l1a, bit event_done);
    l1c_rate_interval closing;
    last_close = e;
    if (test_case != "edge") return;
    closing = intervals[$-1];
    if (l1a) l1a_at_close++;
    if (event_done) events_at_close++;
    if (frame_edge != e) return;
    frames_at_close++;
    for (int c = 0; c < 3; c++)
    if (closing.threshold[c] > 1 && frame_et[c] >= closing.threshold[c]) last_pass[c]++;
  endfunction

  // Every orbit end of the directed cases
  function void orbit_end(longint b);
    longint span;
    int k;
    bit closed_now;
    span = 10 * longint'(cfg.orbit);
    k = open_index();
    closed_now = last_close == b;
    case (test_case)
      "write_edge": begin
        if (step_index != 1) return;
        void'(plan_read(b + 16, 'h0910, "orbit end"));
        if (closed_now) plan_results(b + 60, $sformatf("interval %0d", k - 1));
        edge_check_at = b + 100;
      end
      "interval": begin
        if (step_index != 1) return;
        void'(plan_read(b + 16, 'h0910, "orbit end"));
        if (closed_now) plan_results(b + 60, $sformatf("interval %0d", k - 1));
        if (k == 1 && orbits == 2) begin
          $display("[rate] edge %0d: one orbit written after two orbits of a four-orbit interval", b);
          void'(plan_write(b + span / 2, 'h0900, 1, "interval"));
          void'(plan_read(b + span / 2, 'h0900, "interval"));
        end
        if (k == 2 && orbits == 0) begin
          $display("[rate] edge %0d: three, then two orbits written in one interval", b);
          void'(plan_write(b + 3 * span / 10, 'h0900, 3, "interval"));
          void'(plan_write(b + 6 * span / 10, 'h0900, 2, "interval"));
          void'(plan_read(b + 6 * span / 10, 'h0900, "interval"));
        end
        if (k == 3 && orbits == 1) begin
          $display("[rate] edge %0d: length 0 written six edges before the close at %0d", b,
                   b + span);
          void'(plan_write(b + span - 10, 'h0900, 0, "interval"));
        end
        if (k == 4 && orbits == 0) begin
          $display("[rate] edge %0d: three orbits written five edges after the close", b);
          void'(plan_write(b + 1, 'h0900, 3, "interval"));
        end
        if (k == 5 && orbits == 1) void'(plan_write(b + span / 2, 'h0900, 2, "interval"));
        if (k == 6 && orbits == 0) void'(plan_write(b + span / 2, 'h0900, 1, "interval"));
      end
      "edge": begin
        if (step_index != 1) return;
        next_close = b + span;
        void'(plan_read(b + 16, 'h0910, "orbit end"));
        plan_results(b + 60, $sformatf("interval %0d", k - 1));
        if (learned()) begin
          int set;
          int threshold[3];
          set = (k + 1) % 4;
          for (int c = 0; c < 3; c++) threshold[c] = threshold_of(c, set);
          $display("[rate] edge %0d: thresholds jet %0d egamma %0d tau %0d for interval %0d", b,
                   threshold[0], threshold[1], threshold[2], k + 1);
          for (int c = 0; c < 3; c++)
          void'(plan_write(b + span / 2, 'h0904 + 4 * c, threshold[c], "threshold"));
        end
      end
      "read": begin
        int registers[8] = '{'h0910, 'h0920, 'h0924, 'h0928, 'h092C, 'h0930, 'h0934, 'h0938};
        int j;
        longint c;
        if (step_index != 1) return;
        j = open_index();
        plan_results(b + 60, $sformatf("interval %0d", j - 1));
        if (j >= 2 && j < 18) begin
          c = b + span;
          void'(plan_read(c - 8, registers[(j+3)%8], "before close"));
          void'(plan_read(c - 8, registers[j%8], "close edge"));
          // Alternate which of the two reads lands on the edges around the copy
          if (j % 2 == 0) void'(plan_read(c + 1 + j % 5, 'h0910, "after close"));
          void'(plan_read(c + 1 + j % 5, registers[(j+5)%8], "after close"));
          if (j % 2 == 1) void'(plan_read(c + 1 + j % 5, 'h0910, "after close"));
        end
      end
      default: ;
    endcase
  endfunction

  // Lengths written in mid-interval
  function void interval_step(longint e);
    if (step_index == 0) begin
      $display("[rate] edge %0d: four orbits from the next interval", e);
      push_results("reset value");
      push(1, 'h0900, 4, "interval");
      push(0, 'h0900, 0, "interval");
      step_index = 1;
    end
    if (step_index == 1 && intervals.size() - 1 >= 8) step_index = 3;
    if (step_index == 3 && case_idle()) finished = 1;
  endfunction

  // One setting written per close, its PREADY three edges before to three edges after the closing
  // edge. Interval lengths alternate between one and two orbits, and thresholds between 0 and 4095,
  // so that a write applied to the wrong interval moves a close or changes a count.
  function void write_edge_step(longint e);
    if (step_index == 0) begin
      $display("[rate] edge %0d: settings written from three edges before to three after a close", e);
      push_results("reset value");
      step_index = 1;
    end
    if (step_index == 1 && e == edge_check_at) begin
      l1c_rate_interval open;
      longint close_edge;
      int offset;
      int kind;
      open = intervals[$];

      // Plan only when the next BC0 closes the open interval, whose length no pending write changes
      if (orbits + 1 >= open.length) begin
        close_edge = bc0_after(e);

        // Close on a BC0 halfway to the regular one, away from the orbit's last crossing
        if (stray_closes) begin
          longint g_now;
          longint g_zero;
          longint g;
          g_now = (e - fc.start_edge - fc.offset) / 10 + 1;
          g_zero = (close_edge - fc.start_edge - fc.offset) / 10;
          g = (g_now + g_zero) / 2;
          while (store.crossing_of(g) == cfg.orbit - 1) g--;
          if (g_zero - g_now >= 20) begin
            fc.extra[g] = fc.extra.exists(g) ? fc.extra[g] | 4'b0001 : 4'b0001;
            close_edge = strobe_edge(g);
            stray_close[close_edge] = 1;
          end
        end
        offset = edge_writes % write_offsets - write_reach;
        kind = edge_writes % 2;
        if (kind == 0) begin
          planned_interval = planned_interval == 1 ? 2 : 1;
          void'(plan_write(close_edge + offset - 4, 'h0900, planned_interval, "interval at close"));
          $display("[rate] edge %0d: RATE_INTERVAL %0d written %0d edges from the close at %0d", e,
                   planned_interval, offset, close_edge);
        end else begin
          int c;
          c = (edge_writes / 2) % 3;
          planned_threshold[c] = planned_threshold[c] == 0 ? 4095 : 0;
          void'(plan_write(close_edge + offset - 4, 'h0904 + 4 * c, planned_threshold[c],
                           "threshold at close"));
          $display("[rate] edge %0d: threshold %0d of class %0d written %0d edges from the close at %0d",
                   e, planned_threshold[c], c, offset, close_edge);
        end
        edge_writes++;
      end
    end
    if (step_index == 1 && edge_writes >= 2 * write_offsets && intervals.size() - 1 >= 2 * write_offsets + 3)
      step_index = 3;
    if (step_index == 3 && case_idle()) finished = 1;
  endfunction

  // Results read in the cycle an interval closes
  function void read_step(longint e);
    if (step_index == 0) begin
      $display("[rate] edge %0d: one orbit per interval, thresholds jet 40 egamma 20 tau 30", e);
      push_results("reset value");
      push(1, 'h0904, 40, "threshold");
      push(1, 'h0908, 20, "threshold");
      push(1, 'h090C, 30, "threshold");
      step_index = 1;
    end
    if (step_index == 1 && intervals.size() - 1 >= 19) step_index = 3;
    if (step_index == 3 && case_idle()) finished = 1;
  endfunction

  function void close_read(l1c_rate_read read, int kind, int closed);
    bit at_close;
    bit new_value;
    bit old_value;
    at_close = 0;
    foreach (intervals[i]) if (intervals[i].close_edge == read.done_edge) at_close = 1;
    if (!at_close) begin
      fail(read.done_edge, "a read planned for a closing edge missed it");
      return;
    end
    new_value = result_matches(kind, closed, read.rdata);
    old_value = result_matches(kind, closed - 1, read.rdata);
    if (new_value && !old_value) close_reads_new++;
    if (old_value && !new_value) close_reads_old++;
  endfunction

  // Crossings, accepts and events placed at the closing edges, thresholds at the model's ET values
  function void plan_edge();
    fc.offset = latest_skew % 10;
    for (longint g = g_start; g < g_start + 20 * longint'(cfg.orbit); g++)
    if (store.crossing_of(g) == 0) fc.extra[g] = 4'b0010;
    $display("[rate] strobes on the edges of word 9, an accept in every BC0 word");
  endfunction

  function void edge_frame(longint e, bit aligned);
    l1c_rate_interval open;
    open = intervals[$];
    if (aligned && learn_frames < 24) begin
      learn_frames++;
      for (int c = 0; c < 3; c++) begin
        bit known;
        known = 0;
        for (int i = 0; i < et_values[c].size(); i++) if (et_values[c][i] == frame_et[c]) known = 1;
        if (!known && frame_et[c] > 0) begin
          et_values[c].push_back(frame_et[c]);
          et_values[c].sort();
        end
      end
    end
    for (int c = 0; c < 3; c++) begin
      if (open.threshold[c] <= 1) continue;
      if (frame_et[c] == open.threshold[c]) equal_pass[c]++;
      if (last_close >= 0 && e == last_close + 10 && frame_et[c] >= open.threshold[c])
        first_pass[c]++;
    end
  endfunction

  function bit learned();
    if (learn_frames < 24) return 0;
    for (int c = 0; c < 3; c++) if (et_values[c].size() == 0) return 0;
    return 1;
  endfunction

  // Threshold sets: the middle value, the highest, the lowest, the middle value plus one
  function int threshold_of(int c, int set);
    int n;
    n = et_values[c].size();
    case (set)
      0: return et_values[c][n/2];
      1: return et_values[c][n-1];
      2: return et_values[c][0];
      default: return et_values[c][n/2] + 1;
    endcase
  endfunction

  // Hold every last beat until the closing edge and take it there
  function void pin_sink(longint e);
    if (next_close < 0 || e + 1 > next_close || e + 1 < next_close - 200) return;
    if (sink.last_valid && !sink.last_ready)
      sink.ready = sink.last_tlast ? e + 1 == next_close : 1'b1;
    else sink.ready = 0;
  endfunction

  function void edge_step(longint e);
    if (step_index == 0) begin
      push_results("reset value");
      next_close = bc0_after(e);
      step_index = 1;
    end
    pin_sink(e);
    if (step_index == 1 && intervals.size() - 1 >= 14) step_index = 3;
    if (step_index == 3 && case_idle()) finished = 1;
  endfunction

  // Clears swept over a crossing for a late lane, a lane with CRC errors and an overloaded readout
  function void plan_clear();
    int drop;
    int crc;
    int crossings;
    int trials;
    longint g_late;
    longint g_crc;
    longint g_drop;
    drop = cfg.drop_lane >= 0 ? cfg.drop_lane % 24 : 7;
    crc = (drop + 5) % 24;
    crossings = cfg.crc_errors > 0 ? cfg.crc_errors : 70;

    // Late crossings of a silent lane
    g_late = g_start + 20;
    lanes[drop].loss_edge = lanes[drop].header_edge(g_late);
    lane_silenced = 1;
    lanes[drop].return_edge = lanes[drop].header_edge(g_late + 80);
    plan_sweep($sformatf("LANE_LATE[%0d]", drop), 'h010C + 16 * drop, header_edge(g_late + 10), 12);
    void'(plan_write(header_edge(g_late + 100), 'h010C + 16 * drop, 0, "quiet clear"));
    plan_check(header_edge(g_late + 100), 'h010C + 16 * drop, $sformatf(
               "LANE_LATE[%0d] after a quiet clear", drop), ProbeModel, 0);

    // CRC errors, one per crossing
    g_crc = g_late + 120;
    for (longint g = g_crc; g < g_crc + crossings; g++) lanes[crc].flip_bit[g] = 100;
    trials = (crossings - 10) / 5;
    if (trials > 12) trials = 12;
    plan_sweep($sformatf("LANE_CRC[%0d]", crc), 'h0100 + 16 * crc, header_edge(g_crc + 5), trials);
    void'(plan_write(header_edge(g_crc + crossings + 10), 'h0100 + 16 * crc, 0, "quiet clear"));
    plan_check(header_edge(g_crc + crossings + 10), 'h0100 + 16 * crc, $sformatf(
               "LANE_CRC[%0d] after a quiet clear", crc), ProbeModel, 0);

    // Accepts on every strobe into a full descriptor queue while the sink is stalled
    g_drop = g_crc + crossings + 30;
    stall_from = strobe_edge(g_drop) - 100;
    stall_to = strobe_edge(g_drop + 130);
    for (longint g = g_drop; g < g_drop + 120; g++) fc.extra[g] = 4'b0010;
    plan_sweep("CNT_DROPPED", 'h0064, strobe_edge(g_drop + 60), 12);
    sweep_accepts_from = strobe_edge(g_drop + 59);
    sweep_accepts_to = strobe_edge(g_drop + 118);
    accepts_off = strobe_edge(g_drop + 120) - 5;
    accepts_on = stall_to + 300;
    drop_clear = plan_write(strobe_edge(g_drop + 125) + 1, 'h0064, 0, "quiet clear");
    plan_check(strobe_edge(g_drop + 125) + 1, 'h0064, "CNT_DROPPED after a quiet clear",
               ProbeExact, 0);
    $display(
        "[rate] lane %0d silent from crossing index %0d, lane %0d with CRC errors from %0d for %0d crossings, overload from %0d",
        drop, g_late, crc, g_crc, crossings, g_drop);
  endfunction

  function void clear_step(longint e);
    if (stall_from >= 0 && e + 1 >= stall_from && e + 1 < stall_to) sink.ready = 0;
    if (e == accepts_off) fc.l1a_enable = 0;
    if (e == accepts_on) fc.l1a_enable = 1;
    if (drop_clear != null && clear_number < 0 && drop_clear.done_edge > 0) begin
      clear_number = 0;
      foreach (accept_edges[i]) if (accept_edges[i] < drop_clear.done_edge) clear_number++;
    end
    if (e > accepts_on + 200 && case_idle()) finished = 1;
  endfunction

  // Drops counted before the last clear of CNT_DROPPED, from the accepts that never came out
  function int dropped_cleared();
    int count;
    if (clear_number < 0) return 0;
    count = 0;
    for (int n = 0; n < clear_number; n++) if (!event_seen.exists(n)) count++;
    return count;
  endfunction

  // Late and CRC counters run into 0xFFFF, hold there and count again after a clear
  function void plan_saturate();
    int drop;
    int crc;
    int crossings;
    int late_addr;
    int crc_addr;
    longint g_first;
    longint g_clear;
    drop = cfg.drop_lane >= 0 ? cfg.drop_lane % 24 : 7;
    crc = (drop + 5) % 24;
    crossings = cfg.crc_errors > 0 ? cfg.crc_errors : 65600;
    late_addr = 'h010C + 16 * drop;
    crc_addr = 'h0100 + 16 * crc;
    if (crossings < 65560) fail(0, "CRC_ERR below 65560 crossings cannot saturate the counters");
    g_first = g_start + 10;
    lanes[drop].loss_edge = lanes[drop].header_edge(g_first);
    lane_silenced = 1;
    lanes[drop].return_edge = lanes[drop].header_edge(g_first + crossings);
    for (longint g = g_first; g < g_first + crossings; g++) lanes[crc].flip_bit[g] = 100;
    for (longint g = g_first + crossings + 30; g < g_first + crossings + 35; g++)
      lanes[crc].flip_bit[g] = 100;

    // Near the top, at the top, holding, after a quiet clear and after five more errors
    plan_check(header_edge(g_first + 65500) + 5, late_addr, "LANE_LATE near the top", ProbeModel, 1);
    plan_check(header_edge(g_first + 65500) + 5, crc_addr, "LANE_CRC near the top", ProbeModel, 1);
    plan_check(header_edge(g_first + 65550) + 5, late_addr, "LANE_LATE at the top", ProbeExact,
               65535);
    plan_check(header_edge(g_first + 65550) + 5, crc_addr, "LANE_CRC at the top", ProbeExact,
               65535);
    plan_check(header_edge(g_first + crossings - 5) + 5, late_addr, "LANE_LATE holding",
               ProbeExact, 65535);
    plan_check(header_edge(g_first + crossings - 5) + 5, crc_addr, "LANE_CRC holding", ProbeExact,
               65535);
    void'(plan_write(header_edge(g_first + crossings + 15) + 5, late_addr, 0, "quiet clear"));
    void'(plan_write(header_edge(g_first + crossings + 15) + 5, crc_addr, 0, "quiet clear"));
    plan_check(header_edge(g_first + crossings + 15) + 5, late_addr, "LANE_LATE after the clear",
               ProbeModel, 0);
    plan_check(header_edge(g_first + crossings + 15) + 5, crc_addr, "LANE_CRC after the clear",
               ProbeModel, 0);
    plan_check(header_edge(g_first + crossings + 45) + 5, late_addr, "LANE_LATE at the end",
               ProbeModel, 0);
    plan_check(header_edge(g_first + crossings + 45) + 5, crc_addr,
               "LANE_CRC after five more errors", ProbeModel, 0);
    $display("[rate] lane %0d silent and lane %0d with CRC errors for %0d crossings from index %0d",
             drop, crc, crossings, g_first);

    // BC0 on every strobe ends an interval every crossing, in two floods around the wrap of RATE_STATUS
    quiet_closes = 1;
    for (longint g = g_first + 100; g < g_first + 65600; g++) fc.extra[g] = 4'b0001;
    for (longint g = g_first + 65800; g < g_first + 65900; g++) fc.extra[g] = 4'b0001;
    flood_end = strobe_edge(g_first + 65900);

    // Every BC0 of a flood comes at a wrong count, so CNT_BC0 saturates in the second flood.
    // Read it at the top and clear it there, away from any regular BC0.
    g_clear = g_first + 65905;
    while (store.crossing_of(g_clear) == 0 || store.crossing_of(g_clear + 1) == 0 ||
           store.crossing_of(g_clear + 2) == 0 || store.crossing_of(g_clear + 3) == 0)
      g_clear++;
    plan_check(strobe_edge(g_clear) + 2, 'h007C, "CNT_BC0 at the top", ProbeExact, 65535);
    void'(plan_write(strobe_edge(g_clear + 1) + 2, 'h007C, 0, "CNT_BC0 clear at the top"));
    plan_check(strobe_edge(g_clear + 1) + 2, 'h007C, "CNT_BC0 after the clear", ProbeExact, 0);

    // Stop accepts while the local crossing counter does not follow the lanes, because their
    // windows can fall on the edge at which the newest ring record decides the serials
    accepts_off = strobe_edge(g_first + 90);
    accepts_on = bc0_after(flood_end) + 500;
    plan_quiet_status(g_first + 65700, "below the wrap");
    plan_quiet_status(g_first + 65950, "after the wrap");
    $display("[rate] BC0 on every strobe from crossing index %0d to %0d and %0d to %0d", g_first + 100,
             g_first + 65600, g_first + 65800, g_first + 65900);
  endfunction

  // Read RATE_STATUS and every result away from any BC0
  function void plan_quiet_status(longint g, string origin);
    while (store.crossing_of(g - 3) == 0 || store.crossing_of(g - 2) == 0 ||
           store.crossing_of(g - 1) == 0 || store.crossing_of(g) == 0 ||
           store.crossing_of(g + 1) == 0 || store.crossing_of(g + 2) == 0 ||
           store.crossing_of(g + 3) == 0 || store.crossing_of(g + 4) == 0)
      g++;
    plan_results(strobe_edge(g) + 2, origin);
  endfunction

  function void saturate_step(longint e);
    if (e == accepts_off) fc.l1a_enable = 0;
    if (e == accepts_on) fc.l1a_enable = 1;
    if (e > accepts_on + 200 && case_idle()) finished = 1;
  endfunction

  // Coverage of the placements and the sweep patterns
  function void case_summary();
    string names_short[3] = '{"jet", "egamma", "tau"};
    foreach (probes[i])
    if (!probes[i].evaluated) fail(-1, $sformatf("read of %s never finished", probes[i].what));
    foreach (sweeps[i]) begin
      l1c_rate_sweep sweep;
      sweep = sweeps[i];
      $display("[rate] %s after clears at phases 0 to 9 and on: %s", sweep.name, sweep.pattern);
      if (sweep.ones == 0 || sweep.zeros == 0)
        fail(-1, $sformatf("%s sweep did not straddle a count (%0d ones, %0d zeros)", sweep.name,
                           sweep.ones, sweep.zeros));
    end
    if (test_case == "clear") begin
      int kept;
      kept = 0;
      foreach (accept_edges[n])
      if (accept_edges[n] >= sweep_accepts_from && accept_edges[n] <= sweep_accepts_to &&
          event_seen.exists(n))
        kept++;
      $display("[rate] overload: %0d accepts before the last clear of CNT_DROPPED, %0d of them dropped, %0d kept during the sweep",
               clear_number, dropped_cleared(), kept);
      if (kept > 0 || clear_number < 0)
        fail(-1, "the descriptor queue was not full during the CNT_DROPPED sweep");
    end
    if (test_case == "edge") begin
      $display("[rate] closing edges with a frame %0d, an accept %0d, an event %0d", frames_at_close,
               l1a_at_close, events_at_close);
      for (int c = 0; c < 3; c++) begin
        $display("[rate] %s: values %p, last crossing reached %0d, first crossing reached %0d, ET equal to the threshold %0d",
                 names_short[c], et_values[c], last_pass[c], first_pass[c], equal_pass[c]);
        if (last_pass[c] == 0 || first_pass[c] == 0 || equal_pass[c] == 0)
          fail(-1, $sformatf("%s: a placement at the closing edge or at the threshold was not reached",
                             names_short[c]));
      end
      if (frames_at_close == 0 || l1a_at_close == 0 || events_at_close == 0)
        fail(-1, "no frame, accept or event at a closing edge");
    end
    if (test_case == "write_edge") begin
      $display(
          "[rate] settings written one to three edges before a close %0d, at the close %0d, one to three edges after %0d",
          written_before, written_at, written_after);
      if (stray_closes)
        $display("[rate] settings written at the closing edge of a BC0 before the orbit's end %0d",
                 written_at_stray);
      if (written_before < 3 || written_at < 2 || written_after < 3 || (stray_closes && written_at_stray < 2))
        fail(-1, "the writes did not reach every placement around a closing edge");
    end
    if (test_case == "saturate") begin
      $display("[rate] %0d intervals closed", intervals.size() - 1);
      if (intervals.size() - 1 <= 65536) fail(-1, "RATE_STATUS did not wrap");
    end
    if (test_case == "read") begin
      $display("[rate] reads at the closing edge: %0d returned the closing interval, %0d the one before",
               close_reads_new, close_reads_old);
      if (close_reads_new + close_reads_old == 0) fail(-1, "no read landed on a closing edge");
      $display("[rate] reads telling the intervals apart %0d and %0d edges after a close: %0d and %0d",
               ResultEdges - 1, ResultEdges, boundary_reads_old, boundary_reads_new);
      if (boundary_reads_old == 0 || boundary_reads_new == 0)
        fail(-1, "no read landed on each side of the copy");
    end
  endfunction
endclass
