// Accept windows from free-running records

class l1c_free_count_case;
  int latency;
  int window;
  longint r0 = -1;
  longint enable_edge = -1;
  int polls = 0;
  int events = 0;
  int wrapped = 0;
  int failures_at_start = 0;

  function new(int latency, int window);
    this.latency = latency;
    this.window = window;
  endfunction
endclass

class l1c_free_count_test;
  // Accepts after readout is enabled, and the edges a case may take to enable it
  localparam int Accepts = 8;
  localparam int PollLimit = 1500;
  localparam int DrainLimit = 4000;

  l1c_apb_driver apb;
  l1c_fc_source fc;
  l1c_tower_store store;
  l1c_scoreboard sb;

  bit active = 0;
  bit finished = 0;
  int errors = 0;
  int orbit;
  longint lane_start;

  // Edges from R0 to the crossing-zero header of the earliest lane on which the block aligns.
  // The zero an orbit before it, 50 edges after R0, comes within 16 edges of the end of the lock
  // wait and opens no window, so the free-running count passes the orbit length first.
  int zero_after_r0;

  l1c_free_count_case cases[$];
  int current = 0;
  int state = 0;
  longint reset_at = -1;
  longint last_accept = -1;
  l1c_apb_txn poll_txn;
  l1c_apb_txn nodata_txn;

  // Events whose latest record at the accept carried a crossing number at or above the orbit
  // length and whose window ends at least an orbit length below it, behind and ahead
  int wrapped_behind = 0;
  int wrapped_ahead = 0;
  int free_records = 0;

  bit [1:0] cover_bits = '0;

  function new(bit active, int orbit, longint lane_start);
    this.active = active;
    this.orbit = orbit;
    this.lane_start = lane_start;
    zero_after_r0 = 10 * orbit + 50;
    void'($value$plusargs("FREE_ZERO=%d", zero_after_r0));
  endfunction

  function void fail(longint e, string text);
    errors++;
    if (errors <= 20) $display("[free] ERROR edge %0d: %s", e, text);
  endfunction

  function longint strobe_edge(longint g);
    return fc.start_edge + fc.offset + 10 * g;
  endfunction

  function longint next_index(longint e);
    return (e - fc.start_edge - fc.offset) / 10 + 1;
  endfunction

  // Every L1A_LATENCY from 0 to 5 with windows of one to five crossings and pre 0 to 4. The first
  // case runs from the reset of the run.
  function void plan(l1c_fc_source fc, l1c_apb_driver apb, l1c_tower_store store, l1c_scoreboard sb,
                     longint r0);
    int windows[6] = '{'h01, 'h02, 'h13, 'h25, 'h45, 'h05};
    this.fc = fc;
    this.apb = apb;
    this.store = store;
    this.sb = sb;
    if (!active) return;
    fc.l1a_mean = 100000000;
    foreach (windows[w])
    for (int latency = 0; latency <= 5; latency++) begin
      l1c_free_count_case entry;
      entry = new(latency, windows[w]);
      cases.push_back(entry);
    end
    cases[0].r0 = r0;
    state = 1;
    $display("[free] %0d cases on an orbit of %0d, crossing zero %0d edges after each R0",
             cases.size(), orbit, zero_after_r0);
  endfunction

  // R0 of the first case at edge 9 or later, with crossing zero of the earliest lane at input
  // index g_zero
  function longint first_r0(output longint g_zero);
    g_zero = (9 + zero_after_r0 - lane_start + 9) / 10;
    return lane_start + 10 * g_zero - zero_after_r0;
  endfunction

  // Reset so that the earliest lane's crossing zero falls zero_after_r0 edges after R0
  function void plan_reset(longint e);
    longint g;
    l1c_free_count_case entry;
    entry = cases[current];
    g = (e + 20 + zero_after_r0 - lane_start + 9) / 10;
    while (store.crossing_of(g) != 0) g++;
    entry.r0 = lane_start + 10 * g - zero_after_r0;
    reset_at = entry.r0 - 7;
    state = 1;
  endfunction

  // Writes of the case, the first in the first cycle after reset
  function void first_writes();
    l1c_free_count_case entry;
    l1c_apb_txn txn;
    if (!active || state != 1) return;
    entry = cases[current];
    entry.failures_at_start = sb.failures();
    txn = new(1, 'h0014, orbit, "free count");
    apb.push(txn);
    txn = new(1, 'h002C, entry.window, "free count");
    apb.push(txn);
    txn = new(1, 'h0028, entry.latency, "free count");
    apb.push(txn);
    txn = new(1, 'h0008, 2, "free count");
    apb.push(txn);
    state = 2;
    $display("[free] case %0d: L1A_LATENCY %0d, WINDOW 0x%02x, R0 at edge %0d", current,
             entry.latency, entry.window, entry.r0);
  endfunction

  // Follow an event that the scoreboard has just compared with the model
  function void event_done(longint e, bit [255:0] header, bit matched);
    int latest_crossing;
    longint latest_serial;
    int last_crossing;
    int behind;
    l1c_free_count_case entry;
    if (!active || state < 3 || state > 4) return;
    entry = cases[current];
    entry.events++;
    latest_serial = l1c_model_event_latest(latest_crossing);
    if (latest_serial < 0 || latest_crossing < orbit) return;
    free_records++;
    last_crossing = (int'(header[55:44]) + int'(header[58:56]) - 1) % orbit;
    if (latest_crossing - last_crossing < orbit) return;
    behind = l1c_model_event_behind();
    entry.wrapped++;
    if (behind < 0) wrapped_ahead++;
    else wrapped_behind++;
    $display(
        "[free] event %0d: latest record serial %0d crossing %0d, window ends at crossing %0d, %0d serials %s, %s, %s",
        header[23:0], latest_serial, latest_crossing, last_crossing, behind < 0 ? -behind : behind,
        sb.pick(behind < 0, "ahead", "behind"), sb.pick(header[59], "without data", "with data"),
        sb.pick(matched, "as the model gives", "unlike the model"));
    if (matched) cover_bits[behind < 0 ? 1 : 0] = 1;
  endfunction

  function void step(longint e);
    l1c_free_count_case entry;
    l1c_apb_txn txn;
    if (!active || finished) return;
    entry = cases[current];
    case (state)
      0: plan_reset(e);

      // Poll STATUS until the resync is over, then enable readout and accept every crossing
      2: begin
        if (poll_txn != null && poll_txn.done_edge > 0) begin
          entry.polls++;
          if (!poll_txn.rdata[7]) begin
            txn = new(1, 'h0008, 1, "free count");
            apb.push(txn);
            entry.enable_edge = e + 4;
            for (longint g = next_index(e); g < next_index(e) + Accepts; g++) begin
              fc.extra[g] = fc.extra.exists(g) ? fc.extra[g] | 4'b0010 : 4'b0010;
              last_accept = strobe_edge(g);
            end
            $display("[free] case %0d: resync over by the read set up at edge %0d, readout enabled at %0d",
                     current, poll_txn.setup_edge, entry.enable_edge);
            poll_txn = null;
            state = 3;
            return;
          end
          poll_txn = null;
        end
        if (e > entry.r0 + PollLimit) begin
          fail(e, $sformatf("case %0d: the resync did not end within %0d edges of R0", current,
                            PollLimit));
          state = 3;
          last_accept = e;
          return;
        end
        if (poll_txn == null && apb.idle()) begin
          poll_txn = new(0, 'h000C, 0, "free count poll");
          apb.push(poll_txn);
        end
      end

      // Drain, then read CNT_NODATA
      3: begin
        if (!apb.idle() || e < last_accept + 40) return;
        if (l1c_model_pending() != 0 && e < last_accept + DrainLimit) return;
        if (l1c_model_pending() != 0)
          fail(e, $sformatf("case %0d: %0d events of the model still pending %0d edges after the last accept",
                            current, l1c_model_pending(), DrainLimit));
        nodata_txn = new(0, 'h0068, 0, "free count");
        nodata_txn.check_counter = 1;
        apb.push(nodata_txn);
        state = 4;
      end
      4: begin
        if (nodata_txn.done_edge <= 0) return;
        $display("[free] case %0d: %0d events, %0d from a wrapped distance, CNT_NODATA %0d (model %0d)%s",
                 current, entry.events, entry.wrapped, nodata_txn.rdata, nodata_txn.model_counter,
                 sb.pick(sb.failures() == entry.failures_at_start, "", ", mismatches with the model"));
        current++;
        if (current >= cases.size()) begin
          finished = 1;
          return;
        end
        plan_reset(e);
      end
      default: ;
    endcase
  endfunction

  function void summary();
    if (!active) return;
    if (current < cases.size()) fail(-1, $sformatf("%0d of %0d cases ran", current, cases.size()));
    $display(
        "[free] %0d events saw a latest record numbered at or above %0d, %0d windows behind and %0d ahead by a wrapped distance",
        free_records, orbit, wrapped_behind, wrapped_ahead);
  endfunction

  // Orbits of 20 crossings or fewer past the free-running count must also reach a window ahead
  function int require_errors();
    if (!active) return 0;
    if (wrapped_behind == 0 || (orbit <= 20 && wrapped_ahead == 0)) begin
      $display("[tb] ERROR: the free-count cases did not reach a window behind%s by a wrapped distance",
               sb.pick(orbit <= 20, " and one ahead", ""));
      return 1;
    end
    return 0;
  endfunction
endclass
