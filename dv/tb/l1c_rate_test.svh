// Rate counter reference and test

typedef enum int {
  RateJet,
  RateEgamma,
  RateTau,
  RateL1a,
  RateEvents,
  RateDropped,
  RateBusy,
  RateCount
} l1c_rate_e;

class l1c_rate_interval;
  longint start_edge;
  longint close_edge = -1;
  int length;
  int threshold[3];
  longint count[RateCount];
  int uncertain[3];
  int unresolved = 0;

  function new(longint start_edge, int length, int threshold[3]);
    this.start_edge = start_edge;
    this.length = length;
    this.threshold = threshold;
    foreach (count[i]) count[i] = 0;
    uncertain = '{0, 0, 0};
  endfunction
endclass

// A result register read, compared once every accept has an outcome
class l1c_rate_read;
  int addr;
  int rdata;
  longint done_edge;
  string origin;

  function new(int addr, int rdata, longint done_edge, string origin);
    this.addr = addr;
    this.rdata = rdata;
    this.done_edge = done_edge;
    this.origin = origin;
  endfunction
endclass

class l1c_rate_test;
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
  int register_checks = 0;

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
        "RATE_BUSY"
    };
    threshold_register = '{0, 0, 0};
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
    if (cfg.verbose > 0 || active)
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
    if (bc0) begin
      orbits++;
      if (orbits >= open.length) close(e);
    end
  endfunction

  // Word 9 of a frame is sent at edge e: count the leading objects of each class
  function void frame(longint e, bit [63:0] expected[3][10], bit [63:0] actual[3][10],
                      bit boundary);
    l1c_rate_interval open;
    if (intervals.size() == 0) return;
    open = intervals[$];
    for (int c = 0; c < 3; c++) begin
      int threshold;
      bit model_count;
      bit seen_count;
      threshold   = open.threshold[c] > 0 ? open.threshold[c] : 1;
      model_count = int'(expected[c][1][11:0]) >= threshold;
      seen_count  = int'(actual[c][1][11:0]) >= threshold;
      if (model_count) open.count[c]++;
      if (boundary && model_count != seen_count) open.uncertain[c]++;
    end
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
    bit close_by;
    int closed;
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
      closed = closed_before(txn.done_edge + 1, close_by);
      if (close_by)
        fail(txn.done_edge,
             "rate register written at an interval boundary, the test must avoid it");
      if (a == 'h0900) interval_register = txn.data & 'hFFFF;
      else threshold_register[(a-'h0904)/4] = txn.data & 'hFFF;
      return;
    end
    if (!(a inside {'h0900, 'h0904, 'h0908, 'h090C, 'h0910}) && !is_result(a)) begin
      if (!txn.slverr || txn.rdata != 0)
        fail(txn.done_edge, $sformatf(
             "read 0x%04x = 0x%08x pslverr %0d, expected PSLVERR", a, txn.rdata, txn.slverr));
      return;
    end
    if (txn.slverr) begin
      fail(txn.done_edge, $sformatf("read 0x%04x (%s) answered with PSLVERR", a, txn.origin));
      return;
    end
    case (a)
      'h0900: expect_read(txn, interval_register);
      'h0904, 'h0908, 'h090C: expect_read(txn, threshold_register[(a-'h0904)/4]);
      default: begin
        l1c_rate_read read;
        read = new(a, txn.rdata, txn.done_edge, txn.origin);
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
      if (kind < 3) slack = intervals[closed-1].uncertain[kind];
      if (kind == RateDropped) slack = intervals[closed-1].unresolved;
    end
    if (want > 'hFFFF_FFFF) want = 'hFFFF_FFFF;
    return longint'(unsigned'(rdata)) <= want + slack && longint'(unsigned'(rdata)) >= want - slack;
  endfunction

  // Compare every result read with the interval it returns. A read within a few edges of a close
  // may return either interval.
  function void compare();
    foreach (reads[i]) begin
      l1c_rate_read read;
      bit close_by;
      bit ok;
      int closed;
      int earliest;
      int kind;
      string name;
      read = reads[i];
      closed = closed_before(read.done_edge + 1, close_by);
      earliest = closed_before(read.done_edge - 4, close_by);
      kind = read.addr == 'h0910 ? -1 : (read.addr - 'h0920) / 4;
      name = kind < 0 ? "RATE_STATUS" : names[kind];
      ok = 0;
      for (int c = earliest; c <= closed; c++) ok |= result_matches(kind, c, read.rdata);
      checked++;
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
        push(0, 'h093C, 0, "unmapped");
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

  function void summary();
    string suffix;
    suffix = "";
    if (active && !finished) suffix = ", sequence not finished";
    $display("[rate] intervals %0d, result reads %0d, register transfers %0d, errors %0d%s",
             intervals.size() - 1, reads.size(), register_checks, errors,
             suffix);
  endfunction
endclass
