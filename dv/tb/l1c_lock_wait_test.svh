// Crossing-zero headers placed against the end of the lock wait of a realignment

typedef enum int {
  WaitLocked,
  WaitLock,
  WaitTimeout,
  WaitTimeoutWrite,
  WaitKinds
} l1c_wait_kind_e;

class l1c_lock_wait_case;
  l1c_wait_kind_e kind;
  int after_end;
  longint zero = -1;
  longint wait_end = -1;
  longint start = -1;
  longint window = -1;
  int lane = -1;
  int windows_before = 0;
  int failures_before = 0;

  function new(l1c_wait_kind_e kind, int after_end);
    this.kind = kind;
    this.after_end = after_end;
  endfunction

  function string name();
    case (kind)
      WaitLocked: return "every lane locked at the start";
      WaitLock: return "last lane locked";
      WaitTimeout: return "timeout";
      default: return "timeout written";
    endcase
  endfunction
endclass

class l1c_lock_wait_test;
  // Lock timeouts of the cases, in crossings
  localparam int ShortTimeout = 2;
  localparam int LongTimeout = 256;

  l1c_apb_driver apb;
  l1c_tower_store store;
  l1c_scoreboard sb;
  l1c_lane_phy lanes[l1c_lanes::All];

  bit active = 0;
  bit finished = 0;
  int errors = 0;
  longint lane_start;
  int orbit;
  int verify;
  int lock_low;

  l1c_lock_wait_case cases[$];
  int current = -1;
  longint next_plan = -1;
  longint check_at = -1;

  // Transfers pushed at a fixed edge
  longint plan_at[$];
  l1c_apb_txn plan_txn[$];
  l1c_apb_txn start_txn;
  l1c_apb_txn end_txn;

  int opened = 0;
  int deferred = 0;

  // Cover events for the next edge: a window opened by a crossing zero 16 edges after a wait that
  // ended by lock, by timeout and by a timeout write, and one 15 edges after that waited an orbit
  bit [3:0] cover_bits = '0;

  function new(l1c_apb_driver apb, l1c_tower_store store, l1c_scoreboard sb);
    this.apb = apb;
    this.store = store;
    this.sb = sb;
  endfunction

  function void fail(longint e, string text);
    errors++;
    if (errors <= 20) $display("[wait] ERROR edge %0d: %s", e, text);
  endfunction

  // Crossing zeros 12 to 20 edges after the end of the wait, for each way the wait ends
  function void plan(l1c_lane_phy lanes[l1c_lanes::All], longint lane_start, int orbit, int verify, int lock_low,
                     longint first);
    this.lanes = lanes;
    this.lane_start = lane_start;
    this.orbit = orbit;
    this.verify = verify;
    this.lock_low = lock_low;
    next_plan = first;
    if (!active) return;
    for (int kind = 0; kind < WaitKinds; kind++)
    for (int after_end = 12; after_end <= 20; after_end++) begin
      l1c_lock_wait_case entry;
      entry = new(l1c_wait_kind_e'(kind), after_end);
      cases.push_back(entry);
    end
    $display("[wait] %0d cases from edge %0d on a %0d-crossing orbit", cases.size(), first, orbit);
  endfunction

  function void plan_push(longint at, l1c_apb_txn txn);
    int i;
    i = plan_at.size();
    while (i > 0 && plan_at[i-1] > at) i--;
    plan_at.insert(i, at);
    plan_txn.insert(i, txn);
  endfunction

  // Header edge of the next crossing zero of the earliest lane at or after edge e
  function longint zero_after(longint e);
    longint g;
    g = (e - lane_start + 9) / 10;
    while (store.crossing_of(g) != 0) g++;
    return lane_start + 10 * g;
  endfunction

  // A lane whose headers fall on the given edge, away from the earliest lane
  function int lane_on(longint at);
    for (int l = 23; l >= 0; l--)
    if (lanes[l].skew > 0 && (at - lanes[l].header_edge(0)) % 10 == 0) return l;
    return -1;
  endfunction

  function l1c_apb_txn lock_write(int timeout, string origin);
    l1c_apb_txn txn;
    txn = new(1, 'h0020, (timeout << 16) | lock_low, origin);
    return txn;
  endfunction

  function void plan_case(longint e);
    l1c_lock_wait_case entry;
    longint zero;
    longint wait_end;
    longint start;
    int timeout;
    entry = cases[current];
    zero = zero_after(e + 400);
    wait_end = zero - entry.after_end;
    case (entry.kind)
      WaitLocked: start = wait_end;
      WaitLock: start = wait_end - 12;
      WaitTimeout: start = wait_end - 10 * ShortTimeout;
      default: start = wait_end - 40;
    endcase
    entry.zero = zero;
    entry.wait_end = wait_end;
    entry.start = start;
    entry.window = entry.after_end >= 16 ? zero : zero + 10 * longint'(orbit);

    // Lane faults: a lane back from silence that locks at the end, or one silent past the window
    if (entry.kind == WaitLock) begin
      entry.lane = lane_on(wait_end);
      if (entry.lane < 0) begin
        fail(e, $sformatf("no lane has headers on edge %0d", wait_end));
        return;
      end
      lanes[entry.lane].return_edge = wait_end - 10 * (verify - 1);
      lanes[entry.lane].loss_edge = lanes[entry.lane].return_edge - 80;
    end
    if (entry.kind == WaitTimeout || entry.kind == WaitTimeoutWrite) begin
      entry.lane = lane_on(lane_start + 3);
      lanes[entry.lane].loss_edge = start - 100;
      lanes[entry.lane].return_edge = entry.window + 30;
    end

    // The timeout of the case, the realignment, and the timeout written at the end
    timeout = entry.kind == WaitTimeoutWrite ? LongTimeout : ShortTimeout;
    plan_push(start - 150, lock_write(timeout, "lock wait timeout"));
    start_txn = new(1, 'h0008, 3, "lock wait realignment");
    plan_push(start - 5, start_txn);
    end_txn = null;
    if (entry.kind == WaitTimeoutWrite) begin
      end_txn = lock_write(1, "lock wait timeout at the end");
      plan_push(wait_end - 4, end_txn);
    end
    check_at = entry.window + 100;
    if (entry.kind == WaitTimeout || entry.kind == WaitTimeoutWrite) check_at = entry.window + 200;
    entry.windows_before = -1;
    $display(
        "[wait] case %0d (%s, zero %0d after the end): realignment at %0d, wait ends at %0d, crossing zero at %0d, window expected at %0d%s",
        current, entry.name(), entry.after_end, start, wait_end, zero, entry.window,
        entry.lane >= 0 ? $sformatf(", lane %0d", entry.lane) : "");
  endfunction

  // The model's end of the wait and window against the plan, and the frames since the start
  function void check_case(longint e);
    l1c_lock_wait_case entry;
    longint wait_end;
    longint first_zero;
    longint window_open;
    int windows;
    entry = cases[current];
    windows = l1c_model_alignment_edges(wait_end, first_zero, window_open);
    if (windows != entry.windows_before + 1 || wait_end != entry.wait_end ||
        window_open != entry.window) begin
      fail(e, $sformatf(
           "case %0d (%s, zero %0d after the end): model wait end %0d and window %0d (%0d windows), planned %0d and %0d",
           current, entry.name(), entry.after_end, wait_end, window_open,
           windows - entry.windows_before, entry.wait_end, entry.window));
      return;
    end
    if (entry.after_end >= 16) opened++;
    else deferred++;
    if (sb.failures() != entry.failures_before) return;
    if (entry.after_end == 16 && entry.kind == WaitLock) cover_bits[0] = 1;
    if (entry.after_end == 16 && entry.kind == WaitTimeout) cover_bits[1] = 1;
    if (entry.after_end == 16 && entry.kind == WaitTimeoutWrite) cover_bits[2] = 1;
    if (entry.after_end == 15) cover_bits[3] = 1;
  endfunction

  function void step(longint e);
    l1c_lock_wait_case entry;
    if (!active || finished) return;
    while (plan_at.size() > 0 && plan_at[0] <= e) begin
      if (plan_at[0] < e || !apb.idle())
        fail(e, $sformatf("transfer %s planned for edge %0d could not be pushed", plan_txn[0].origin,
                          plan_at[0]));
      apb.push(plan_txn[0]);
      void'(plan_at.pop_front());
      void'(plan_txn.pop_front());
    end
    if (current >= 0 && current < cases.size()) begin
      entry = cases[current];
      if (e == entry.start) begin
        longint wait_end;
        longint first_zero;
        longint window_open;
        if (start_txn.done_edge != entry.start - 1)
          fail(e, $sformatf("case %0d: CONTROL.resync ended at edge %0d, planned for %0d", current,
                            start_txn.done_edge, entry.start - 1));
        if (end_txn != null && end_txn.done_edge > 0 && end_txn.done_edge != entry.wait_end)
          fail(e, $sformatf("case %0d: timeout write ended at edge %0d, planned for %0d", current,
                            end_txn.done_edge, entry.wait_end));
        entry.windows_before = l1c_model_alignment_edges(wait_end, first_zero, window_open);
        entry.failures_before = sb.failures();
      end
      if (end_txn != null && e == entry.wait_end && end_txn.done_edge != entry.wait_end)
        fail(e, $sformatf("case %0d: timeout write ended at edge %0d, planned for %0d", current,
                          end_txn.done_edge, entry.wait_end));
      if (e == check_at) begin
        check_case(e);
        next_plan = e + 50;
      end
    end
    if (e == next_plan) begin
      current++;
      if (current >= cases.size()) begin
        finished = 1;
        return;
      end
      plan_case(e);
    end
  endfunction

  function void summary();
    if (!active) return;
    $display("[wait] %0d cases: %0d windows opened at the planned crossing zero, %0d an orbit later, %0d errors",
             cases.size(), opened, deferred, errors);
    if (!finished) fail(-1, "the cases did not finish");
    if (opened + deferred != cases.size()) fail(-1, "not every case ended as the Alignment section gives");
  endfunction
endclass
