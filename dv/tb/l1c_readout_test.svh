// Readout cases

class l1c_readout_test;
  localparam int RingDepth = 512;
  localparam int NoRecord = -1000000000;
  localparam int Accepts = 20;
  localparam int QuietEdges = 20;

  l1c_tb_cfg cfg;
  string test_case = "";
  int errors = 0;
  bit finished = 1;

  // Old windows: BC0 comes at this crossing of the lanes, so the local crossing counter lags
  // them and every window lies farther behind the latest record than the ring holds
  int bc0_shift = 600;
  int old_events = 0;
  int old_nodata = 0;
  int behind_least = -1;
  int behind_most = -1;

  // Ring lifetime: bursts of accepts into a stalled sink, one stall length per round
  int stalls[4] = '{250, 120, 400, 100};
  longint stall_from[4];
  longint stall_to[4];
  longint lifetime_end = -1;
  l1c_axi_sink sink;

  // Busy from the ring lifetime against busy_o
  bit busy_checks = 0;
  int quiet_edges = 0;
  int pending_peak = 0;
  int ring_last = -1;
  int set_checks = 0;
  int clear_checks = 0;
  int releases = 0;

  // Testbench cover events for the next edge
  bit [4:0] cover_bits = '0;

  function new(l1c_tb_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void fail(longint e, string text);
    errors++;
    if (errors <= 20) $display("[readout] ERROR edge %0d: %s", e, text);
  endfunction

  // Plan the case given by +READOUT_CASE= and return the crossing index at which accepts start
  function longint plan(l1c_fc_source fc, l1c_axi_sink sink, longint g_l1a_on);
    longint g;
    this.sink = sink;
    void'($value$plusargs("READOUT_CASE=%s", test_case));
    case (test_case)
      "": ;
      "old": begin
        void'($value$plusargs("BC0_SHIFT=%d", bc0_shift));
        fc.bc0_crossing = bc0_shift;
        g_l1a_on += bc0_shift + RingDepth;
        busy_checks = 1;
        $display(
            "[readout] BC0 at lane crossing %0d, so windows lie about %0d crossings further back",
            bc0_shift, bc0_shift);
      end
      "lifetime": begin
        // Directed accepts only, spaced by the window length
        fc.l1a_mean = 100000000;
        busy_checks = 1;
        finished = 0;
        g = g_l1a_on + 20;
        foreach (stalls[r]) begin
          for (int k = 0; k < Accepts; k++) fc.extra[g+k*cfg.window] = 4'b0010;
          stall_from[r] = fc.start_edge + fc.offset + 10 * g - 50;
          stall_to[r]   = fc.start_edge + fc.offset + 10 * (g + stalls[r]);
          $display(
              "[readout] round %0d: %0d accepts from crossing index %0d, sink stalled from edge %0d to %0d",
              r, Accepts, g, stall_from[r], stall_to[r]);
          g += Accepts * cfg.window + stalls[r] + 250;
        end
        lifetime_end = fc.start_edge + fc.offset + 10 * g;
      end
      default: fail(0, $sformatf("unknown READOUT_CASE %s", test_case));
    endcase
    if (test_case != "") $display("[readout] case %s", test_case);
    return g_l1a_on;
  endfunction

  // Windows older than the ring and stalled windows raise busy until they are copied
  function bit raises_busy();
    return test_case != "";
  endfunction

  function void reset();
    quiet_edges  = 0;
    pending_peak = 0;
    ring_last    = -1;
  endfunction

  // Follow an event that the scoreboard has just compared with the model
  function void event_done(longint e, bit [255:0] header, int forms);
    int behind;
    if (forms == 3 && header[59]) cover_bits[2] = 1;
    if (forms == 3 && !header[59]) cover_bits[1] = 1;
    behind = l1c_model_event_behind();
    if (behind == NoRecord || behind < RingDepth) return;
    old_events++;
    if (behind_least < 0 || behind < behind_least) behind_least = behind;
    if (behind > behind_most) behind_most = behind;

    // The first record was overwritten before the accept, so no copy time can find it
    if (header[59]) begin
      old_nodata++;
      cover_bits[0] = 1;
    end else begin
      fail(e, $sformatf(
           "event %0d of a window %0d serials behind the ring sent with data", header[23:0], behind
           ));
    end
  endfunction

  // Compare busy_o with the ring lifetime on every edge, and stall the sink for the directed rounds
  function void step(longint e, bit busy, bit quiet, int busy_levels);
    int ring;
    int high;
    int pending;
    bit level_clear;
    foreach (stall_from[r]) if (e + 1 >= stall_from[r] && e + 1 < stall_to[r]) sink.ready = 0;
    if (lifetime_end >= 0 && e >= lifetime_end) finished = 1;
    ring = l1c_model_busy_ring(e);
    if (!busy_checks) return;
    high = busy_levels & 'h3F;
    pending = l1c_model_pending();
    if (pending > pending_peak) pending_peak = pending;
    quiet_edges = quiet ? quiet_edges + 1 : 0;

    // The pending events set busy only once they reach the high level
    level_clear = l1c_model_busy_level(e) == 0 || pending_peak < high;
    if (ring == 1) begin
      set_checks++;
      if (!busy)
        fail(e, "busy_o clear while a window waiting for the derandomizer is 384 serials behind");
      else cover_bits[3] = 1;
    end else if (ring == 0 && quiet_edges > QuietEdges && level_clear) begin
      clear_checks++;
      if (busy) begin
        fail(e, "busy_o set with every window not yet sent fewer than 384 serials behind");
      end else if (ring_last != 0) begin
        releases++;
        cover_bits[4] = 1;
      end
    end
    ring_last = ring;
  endfunction

  // Stimulus the case needs
  function int require_errors();
    int total;
    total = 0;
    if (test_case == "old" && (old_events < 20 || releases == 0)) begin
      total++;
      $display(
          "[readout] ERROR: %0d events of windows older than the ring and %0d busy releases checked, 20 and 1 needed",
          old_events, releases);
    end
    if (test_case == "lifetime" && (set_checks == 0 || releases < 4)) begin
      total++;
      $display(
          "[readout] ERROR: busy checked set on %0d edges and released %0d times, at least 1 and 4 needed",
          set_checks, releases);
    end
    return total;
  endfunction

  function void summary();
    if (test_case == "") return;
    $display(
        "[readout] windows older than the ring: %0d events, %0d without data, %0d to %0d serials behind",
        old_events, old_nodata, behind_least, behind_most);
    $display(
        "[readout] busy from the ring lifetime: %0d edges checked set, %0d checked clear, %0d releases, at most %0d pending, errors %0d",
        set_checks, clear_checks, releases, pending_peak, errors);
  endfunction
endclass
