// Readout unit testbench

// Testbench processes keep their state in blocking variables with initial values
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_l1c_readout;
  import l1c_pkg::*;
  import l1c_tb_random_pkg::*;

  localparam longint WatchdogCycles = 3_000_000;
  localparam int unsigned RingRecords = 512;
  localparam int LifetimeRecords = 384;
  localparam int unsigned SerialSpan = 65536;
  localparam int unsigned HistorySpan = 4 * SerialSpan;
  localparam int QualityWordIndex = 20;
  localparam int IntegrityWordIndex = 21;
  localparam int FlaggedWordIndex = 22;
  localparam int RejectedWordIndex = 23;

  // Link quality word: two bits per tower lane, aligned, realign needed and bank, then two bits
  // per timing lane
  localparam int QualityUsedBits = 2 * InputLanes + 3;

  // Counts in words 22 and 23, nine bits at bit 0 and nine at bit 32
  localparam logic [63:0] CountFields = 64'h0000_01FF_0000_01FF;

  // Busy levels after reset are the queue depth and three quarters of it
  localparam int LevelHigh = DescriptorDepth;
  localparam int LevelLow = DescriptorDepth * 3 / 4;
  localparam logic [31:0] LevelsReset = 32'(LevelHigh | (LevelLow << 8));

  // The reduced queues hold fewer events than the accept model piles up, so its busy target
  // is checked at the full depths only
  localparam bit ModelTarget = DescriptorDepth >= 32 && DerandEvents >= 16;

  // Hysteresis test levels and the events held to reach them
  localparam int HoldHigh = DescriptorDepth / 4;
  localparam int HoldLow = DescriptorDepth / 8;
  localparam int HoldEvents = HoldHigh + HoldLow;

  // Accepts that fit the queue and the derandomizer with the sink stalled
  localparam int StallAccepts = 60;
  localparam int StallDrops = StallAccepts - DescriptorDepth - DerandEvents;

  // The accept strobe reaches the readout three edges after the ports, and busy_o follows the
  // readout's busy one edge later, so the fourteenth edge at the ports is the tenth here
  localparam int AcceptBusyEdges = 10;

  // A stall longer than half the serial range
  localparam int HalfSerialStall = 40000;

  typedef logic [RecordWidth-1:0] record_bits_t;

  // Expected event, computed from the accept as the specification states
  typedef struct {
    int          number;
    int          crossing;
    logic [31:0] orbit_count;
    int          length;
    int          first_crossing;
    int          orbit;
    logic [1:0]  quadrant;
    logic        eta_side;
    bit          no_record;
    int          first_serial;
    int          accept_serial;
    bit          lost_in_queue;
    bit          dropped;
    int          kept_index;
  } expected_event_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  always #1 clk_i = !clk_i;

  l1c_cfg_if cfg ();
  l1c_fc_if fc ();
  l1c_record_if record ();

  logic [CfgDataWidth-1:0] cfg_rdata;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic [AxisWidth-1:0] m_axis_tdata;
  logic m_axis_tlast;

  l1c_readout u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg            (cfg.unit),
      .cfg_rdata_o    (cfg_rdata),
      .fc             (fc.readout),
      .record         (record.sink),
      .m_axis_tvalid_o(m_axis_tvalid),
      .m_axis_tready_i(m_axis_tready),
      .m_axis_tdata_o (m_axis_tdata),
      .m_axis_tlast_o (m_axis_tlast)
  );

  // Test state
  int errors = 0;
  longint cycle = 0;
  int epoch = 0;
  string phase = "reset";

  // Helpers
  function automatic int modulo(int value, int base);
    int r;
    r = value % base;
    return (r < 0) ? r + base : r;
  endfunction

  function automatic logic [63:0] mix64(logic [63:0] value);
    logic [63:0] x;
    x = value;
    x = x ^ (x >> 33);
    x = x * 64'hff51_afd7_ed55_8ccd;
    x = x ^ (x >> 33);
    x = x * 64'hc4ce_b9fe_1a85_ec53;
    x = x ^ (x >> 33);
    return x;
  endfunction

  function automatic logic [63:0] word_value(int serial, int crossing, int record_epoch, int word);
    return mix64(mix64({unsigned'(serial), unsigned'(crossing)}) ^
                 {unsigned'(record_epoch), unsigned'(word)});
  endfunction

  function automatic bit crc_flag(int serial, int record_epoch);
    return mix64({unsigned'(record_epoch), unsigned'(serial)} ^ 64'h0bad_f00d_0000_00c3) % 16 == 0;
  endfunction

  // Quality word bit of a lane's CRC error
  function automatic int crc_bit(int lane);
    return lane < TowerLanes ? 2 * lane + 1 : 2 * lane + 4;
  endfunction

  // Lane whose CRC error a flagged record carries, timing lanes included
  function automatic int crc_lane(int serial);
    return serial % InputLanes;
  endfunction

  // Random status bits, with one CRC error on a flagged record
  function automatic logic [63:0] quality_word(int serial, int crossing, int record_epoch);
    logic [63:0] w;
    w = word_value(serial, crossing, record_epoch, QualityWordIndex);
    w[63:QualityUsedBits] = '0;
    for (int lane = 0; lane < InputLanes; lane++) w[crc_bit(lane)] = 1'b0;
    if (crc_flag(serial, record_epoch)) w[crc_bit(crc_lane(serial))] = 1'b1;
    return w;
  endfunction

  // Record as the ring must hold it
  function automatic record_bits_t stored_record(int serial, int crossing, int record_epoch);
    record_bits_t r;
    r = '0;
    for (int w = 0; w < QualityWordIndex; w++) begin
      r[w*64+:64] = word_value(serial, crossing, record_epoch, w);
    end
    r[QualityWordIndex*64+:64] = quality_word(serial, crossing, record_epoch);
    r[IntegrityWordIndex*64+:12] = 12'(crossing);
    r[IntegrityWordIndex*64+16+:16] = 16'(serial);
    r[FlaggedWordIndex*64+:64] = word_value(serial, crossing, record_epoch, FlaggedWordIndex) &
        CountFields;
    r[RejectedWordIndex*64+:64] = word_value(serial, crossing, record_epoch, RejectedWordIndex) &
        CountFields;
    return r;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("[%0d] ERROR (%s): %s", cycle, phase, message);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $finish(1);
    end
  endfunction

  // Record history of the current epoch, long enough to outlast a stall past the 16-bit serial
  int history_serial[HistorySpan];
  int history_crossing[HistorySpan];
  int history_epoch[HistorySpan];
  longint history_edge[HistorySpan];
  int latest_serial = -1;
  int latest_crossing = 0;

  function automatic bit written(int serial);
    if (serial < 0) return 1'b0;
    return history_serial[serial%HistorySpan] == serial &&
        history_epoch[serial%HistorySpan] == epoch;
  endfunction

  // Record written at or before an edge
  function automatic bit written_by(int serial, longint at_edge);
    return written(serial) && history_edge[serial%HistorySpan] <= at_edge;
  endfunction

  // Copy schedule of the Copy timing section, from the edges seen at the readout's ports. The
  // accept reaches the readout three edges after the chip's ports, so A + 13 there is the tenth
  // edge after the readout takes the accept, and busy reaches busy_o one edge after it leaves
  // the readout.
  localparam int ScheduleSpan = 256;
  localparam int PopAfterAccept = 10;

  longint schedule_accept[ScheduleSpan];
  int schedule_first[ScheduleSpan];
  int schedule_length[ScheduleSpan];
  bit schedule_no_record[ScheduleSpan];
  longint schedule_start[ScheduleSpan];
  longint schedule_copy[ScheduleSpan];
  int schedule_reads[ScheduleSpan];
  int schedule_kept = 0;
  int schedule_started = 0;
  int schedule_sent = 0;
  bit record_previous = 1'b0;
  bit schedule_level = 1'b0;
  bit busy_expected = 1'b0;
  bit drop_expected = 1'b0;
  int copy_edges_checked = 0;
  int lifetime_busy_edges = 0;
  longint header_first = -1;
  int latest_after[8] = '{default: -1};

  function automatic void schedule_reset();
    schedule_kept = 0;
    schedule_started = 0;
    schedule_sent = 0;
    record_previous = 1'b0;
    schedule_level = 1'b0;
    drop_expected = 1'b0;
  endfunction

  // Read edges of the event in copy, then the start of the next one
  function automatic void schedule_step(longint at_edge);
    int k;
    k = schedule_started - 1;
    if (k >= 0 && schedule_copy[k%ScheduleSpan] < 0) begin
      int i;
      int last;
      i = k % ScheduleSpan;
      last = schedule_first[i] + schedule_length[i] - 1;
      if (at_edge >= schedule_start[i] + 2 && !record_previous &&
          (schedule_no_record[i] || last <= latest_serial)) begin
        schedule_reads[i]++;
        if (schedule_reads[i] == schedule_length[i]) schedule_copy[i] = at_edge;
      end
    end
    k = schedule_started;
    if (k < schedule_kept && (k == 0 || (schedule_copy[(k-1)%ScheduleSpan] >= 0 &&
        at_edge >= schedule_copy[(k-1)%ScheduleSpan] + 2)) &&
        at_edge >= schedule_accept[k%ScheduleSpan] + PopAfterAccept &&
        schedule_sent >= k - int'(DerandEvents) + 1) begin
      schedule_start[k%ScheduleSpan] = at_edge;
      schedule_started++;
    end
  endfunction

  // Ring lifetime busy as it reaches the readout's busy output at this edge
  function automatic bit schedule_lifetime(longint at_edge);
    for (int k = schedule_sent; k < schedule_kept; k++) begin
      int i;
      i = k % ScheduleSpan;
      if (!schedule_no_record[i] && at_edge >= schedule_accept[i] + PopAfterAccept &&
          (schedule_copy[i] < 0 || at_edge <= schedule_copy[i] + 2) &&
          latest_after[(at_edge-3)%8] >= schedule_first[i] + LifetimeRecords)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Older kept events whose copy has not started before this edge. Only the latest start can
  // fall on this edge.
  function automatic int schedule_waiting(longint at_edge);
    int waiting;
    waiting = schedule_kept - schedule_started;
    if (schedule_started > 0 && schedule_start[(schedule_started-1)%ScheduleSpan] >= at_edge)
      waiting++;
    return waiting;
  endfunction

  // Shadow of the settings
  int shadow_latency = 128;
  int shadow_length = 5;
  int shadow_pre = 2;
  int shadow_high = LevelHigh;
  int shadow_low = LevelLow;
  int event_number = 0;
  int control_number = 0;

  // Scoreboard
  expected_event_t expected_q[$];
  expected_event_t current;
  bit in_flight = 1'b0;
  bit at_header = 1'b1;
  bit current_no_data;
  int record_index;
  int beat_index;
  int events_sent = 0;
  int no_data_sent = 0;
  int dropped_seen = 0;
  int dropped_pulses = 0;
  bit last_beat_taken = 1'b0;
  int accepts = 0;
  int accepts_while_busy = 0;

  // Coverage of the cases the test must reach
  int cover_ring_wrap[6];
  int cover_orbit_wrap[6];
  int cover_ahead = 0;
  int cover_crc = 0;
  int cover_timing_crc = 0;
  int cover_no_data = 0;
  int cover_drops = 0;
  int cover_lost_in_queue = 0;

  function automatic void cover_event(expected_event_t ev, bit no_data, bit crc);
    int last_serial;
    last_serial = ev.first_serial + ev.length - 1;
    if (no_data) begin
      cover_no_data++;
      return;
    end
    if (ev.first_serial / RingRecords != last_serial / RingRecords ||
        (ev.length == 1 && (ev.first_serial % RingRecords == 0 ||
                            ev.first_serial % RingRecords == RingRecords - 1)))
      cover_ring_wrap[ev.length]++;
    if (ev.first_crossing + ev.length > ev.orbit ||
        (ev.length == 1 && (ev.first_crossing == 0 || ev.first_crossing == ev.orbit - 1)))
      cover_orbit_wrap[ev.length]++;
    if (last_serial > ev.accept_serial) cover_ahead++;
    if (crc) cover_crc++;
    for (int i = 0; i < ev.length; i++) begin
      if (crc_flag(ev.first_serial + i, epoch) && crc_lane(ev.first_serial + i) >= TowerLanes) begin
        cover_timing_crc++;
        break;
      end
    end
  endfunction

  // Busy checks
  bit check_levels_exact = 1'b0;
  bit check_levels_loose = 1'b0;
  bit level_model = 1'b0;
  bit level_model_q = 1'b0;
  bit reset_q = 1'b0;
  bit check_drained = 1'b0;
  bit check_never_busy = 1'b0;
  int peak_outstanding = 0;
  bit lifetime_armed = 1'b0;
  bit lifetime_done = 1'b0;
  int lifetime_serial = 0;
  longint lifetime_cross = -1;
  bit accept_probe_armed = 1'b0;
  longint accept_probe_cycle = -1;
  longint accept_probe_rise = -1;

  function automatic int outstanding();
    return expected_q.size() + (in_flight ? 1 : 0);
  endfunction

  // Mark events whose first crossing is overwritten while the derandomizer is full of older
  // pending events, so that they cannot have been copied yet. Events that may have been dropped
  // are not counted as older.
  function automatic void mark_lost_in_queue();
    int older;
    older = in_flight ? 1 : 0;
    foreach (expected_q[i]) begin
      if (older >= DerandEvents && !expected_q[i].lost_in_queue &&
          expected_q[i].first_serial + RingRecords <= latest_serial) begin
        expected_q[i].lost_in_queue = 1'b1;
        cover_lost_in_queue++;
      end
      if (!expected_q[i].dropped) older++;
    end
  endfunction

  // Expected no-data outcome from the copy edge of the schedule
  function automatic bit expected_no_data(expected_event_t ev, output bit crc);
    bit bad;
    longint copy_edge;
    bad = 1'b0;
    crc = 1'b0;
    copy_edge = schedule_copy[ev.kept_index%ScheduleSpan];
    if (copy_edge < 0) fail($sformatf("event %0d sent before its copy edge", ev.number));
    if (ev.no_record) return 1'b1;
    for (int i = 0; i < ev.length; i++) begin
      int serial;
      int crossing;
      serial   = ev.first_serial + i;
      crossing = modulo(ev.first_crossing + i, ev.orbit);
      if (!written(serial)) bad = 1'b1;
      else if (history_crossing[serial%HistorySpan] != crossing) bad = 1'b1;
      else if (crc_flag(serial, epoch)) crc = 1'b1;
    end
    if (written_by(ev.first_serial + RingRecords, copy_edge)) bad = 1'b1;
    if (ev.lost_in_queue && !bad)
      fail($sformatf("event %0d overwritten behind a full derandomizer but copied", ev.number));
    return bad;
  endfunction

  // Check one beat on the stream
  task automatic check_beat();
    logic [AxisWidth-1:0] beat;
    beat = m_axis_tdata;
    if (at_header) begin
      int number;
      bit expect_no_data;
      bit crc;
      number = int'(beat[23:0]);
      while (expected_q.size() > 0 && expected_q[0].number != number) begin
        if (expected_q[0].dropped) begin
          dropped_seen++;
          cover_drops++;
        end else begin
          fail($sformatf("event %0d lost, got event %0d", expected_q[0].number, number));
        end
        void'(expected_q.pop_front());
      end
      if (expected_q.size() == 0) begin
        fail($sformatf("unexpected event %0d", number));
        at_header = m_axis_tlast;
        return;
      end
      current = expected_q.pop_front();
      if (current.dropped) fail($sformatf("event %0d sent, expected dropped", number));
      if (header_first < schedule_copy[current.kept_index%ScheduleSpan] + 4)
        fail($sformatf(
             "event %0d header at edge %0d, copy edge %0d",
             number,
             header_first,
             schedule_copy[current.kept_index%ScheduleSpan]
             ));
      header_first = -1;
      copy_edges_checked++;
      expect_no_data  = expected_no_data(current, crc);
      current_no_data = beat[59];
      if (int'(beat[43:32]) != current.crossing)
        fail($sformatf(
             "event %0d accept crossing %0d, expected %0d", number, beat[43:32], current.crossing));
      if (int'(beat[55:44]) != current.first_crossing)
        fail($sformatf(
             "event %0d first crossing %0d, expected %0d",
             number,
             beat[55:44],
             current.first_crossing
             ));
      if (int'(beat[58:56]) != current.length)
        fail($sformatf("event %0d length %0d, expected %0d", number, beat[58:56], current.length));
      if (beat[95:64] != current.orbit_count)
        fail($sformatf(
             "event %0d orbit count %h, expected %h", number, beat[95:64], current.orbit_count));
      if (beat[97:96] != current.quadrant || beat[98] != current.eta_side)
        fail($sformatf(
             "event %0d region bits %b, expected %b",
             number,
             beat[98:96],
             {
               current.eta_side, current.quadrant
             }
             ));
      if (beat[31:24] != '0 || beat[63:61] != '0 || beat[AxisWidth-1:99] != '0)
        fail($sformatf("event %0d header reserved bits set", number));
      if (current_no_data != expect_no_data)
        fail($sformatf(
             "event %0d no-data %0b, expected %0d (first serial %0d, accept serial %0d)",
             number,
             current_no_data,
             expect_no_data,
             current.first_serial,
             current.accept_serial
             ));
      if (beat[60] != (crc && !current_no_data))
        fail($sformatf(
             "event %0d CRC flag %0b, expected %0b", number, beat[60], crc && !current_no_data));
      if (m_axis_tlast != current_no_data)
        fail($sformatf("event %0d last flag on header %0b", number, m_axis_tlast));
      cover_event(current, current_no_data, beat[60]);
      if (current_no_data) begin
        no_data_sent++;
        events_sent++;
        in_flight = 1'b0;
      end else begin
        in_flight = 1'b1;
        record_index = 0;
        beat_index = 0;
      end
      at_header = m_axis_tlast;
    end else begin
      int serial;
      record_bits_t expected_record;
      bit last;
      serial = current.first_serial + record_index;
      expected_record = stored_record(serial, history_crossing[serial%HistorySpan], epoch);
      last = (record_index == current.length - 1) && (beat_index == BeatsPerRecord - 1);
      if (beat != expected_record[beat_index*AxisWidth+:AxisWidth])
        fail($sformatf(
             "event %0d record %0d beat %0d data differs", current.number, record_index, beat_index
             ));
      if (m_axis_tlast != last)
        fail($sformatf(
             "event %0d record %0d beat %0d last flag %0b",
             current.number,
             record_index,
             beat_index,
             m_axis_tlast
             ));
      if (beat_index == BeatsPerRecord - 1) begin
        beat_index = 0;
        record_index++;
      end else begin
        beat_index++;
      end
      if (m_axis_tlast) begin
        events_sent++;
        in_flight = 1'b0;
      end
      at_header = m_axis_tlast;
    end
  endtask

  // Turn an accept into its expected event
  task automatic expect_accept();
    expected_event_t ev;
    int orbit;
    int c0;
    int end_crossing;
    int distance;
    int last_serial;
    orbit = int'(cfg.orbit_length);
    ev.number = event_number;
    ev.crossing = int'(fc.l1a_crossing);
    ev.orbit_count = fc.orbit_count;
    ev.length = shadow_length;
    ev.orbit = orbit;
    ev.quadrant = cfg.quadrant;
    ev.eta_side = cfg.eta_side;
    ev.no_record = latest_serial < 0;
    c0 = modulo(ev.crossing - shadow_latency, orbit);
    ev.first_crossing = modulo(c0 - shadow_pre, orbit);
    end_crossing = modulo(ev.first_crossing + shadow_length - 1, orbit);
    distance = modulo(latest_crossing - end_crossing, orbit);
    if (distance >= orbit - 16) last_serial = latest_serial + (orbit - distance);
    else last_serial = latest_serial - distance;
    ev.first_serial = last_serial - shadow_length + 1;
    ev.accept_serial = latest_serial;
    ev.lost_in_queue = 1'b0;
    ev.dropped = schedule_waiting(cycle) >= int'(DescriptorDepth);
    ev.kept_index = -1;
    if (ev.dropped) begin
      drop_expected = 1'b1;
      if (!fc.busy) fail($sformatf("event %0d dropped with busy low", ev.number));
    end else begin
      int i;
      i = schedule_kept % ScheduleSpan;
      if (schedule_kept - schedule_sent >= ScheduleSpan) fail("schedule span exceeded");
      schedule_accept[i] = cycle;
      schedule_first[i] = ev.first_serial;
      schedule_length[i] = ev.length;
      schedule_no_record[i] = ev.no_record;
      schedule_start[i] = -1;
      schedule_copy[i] = -1;
      schedule_reads[i] = 0;
      ev.kept_index = schedule_kept;
      schedule_kept++;
    end
    expected_q.push_back(ev);
    accepts++;
    if (fc.busy) accepts_while_busy++;
    event_number = (event_number + 1) % (1 << EventNumberWidth);
  endtask

  // Monitor: sample the ports as the design does
  always @(posedge clk_i) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("[%0d] ERROR: watchdog expired in phase %s", cycle, phase);
      $display("FAIL");
      $finish(1);
    end

    // Outputs that follow the previous edge
    if (reset_q && (m_axis_tvalid || !fc.busy)) fail("stream valid or busy low after reset");
    if (!reset_q && check_levels_exact && fc.busy != level_model_q)
      fail($sformatf(
           "busy %0b, expected %0b (outstanding %0d)", fc.busy, level_model_q, outstanding()));
    if (!reset_q && check_levels_loose && accepts_while_busy == 0 && level_model_q && !fc.busy)
      fail($sformatf("busy low at outstanding %0d", outstanding()));
    if (!reset_q && check_drained && fc.drained != (outstanding() == 0))
      fail($sformatf("drained %0b with %0d outstanding", fc.drained, outstanding()));

    if (lifetime_armed) begin
      if (lifetime_cross < 0 || cycle <= lifetime_cross + 2) begin
        if (fc.busy) fail("lifetime busy raised early");
      end else begin
        if (!fc.busy) fail("lifetime busy not raised");
        lifetime_armed = 1'b0;
        lifetime_done  = 1'b1;
      end
    end

    // Busy from a window already past the lifetime at its accept
    if (accept_probe_cycle >= 0) begin
      if (accept_probe_rise < 0 && fc.busy) accept_probe_rise = cycle;
      if (cycle >= accept_probe_cycle + AcceptBusyEdges && cycle < accept_probe_cycle + 60 &&
          !fc.busy)
        fail($sformatf(
             "busy low %0d edges after the accept of a window past the lifetime",
             cycle - accept_probe_cycle
             ));
    end

    if (check_never_busy && fc.busy)
      fail($sformatf("busy under the accept model, %0d outstanding", outstanding()));
    if (outstanding() > peak_outstanding) peak_outstanding = outstanding();

    reset_q <= !rst_ni;

    if (!rst_ni) begin
      expected_q.delete();
      in_flight = 1'b0;
      at_header = 1'b1;
      latest_serial = -1;
      latest_crossing = 0;
      event_number = 0;
      shadow_latency = 128;
      shadow_length = 5;
      shadow_pre = 2;
      shadow_high = LevelHigh;
      shadow_low = LevelLow;
      level_model = 1'b0;
      last_beat_taken = 1'b0;
      schedule_reset();
      header_first = -1;
      latest_after = '{default: -1};
    end else begin
      // Busy of this edge from the schedule and the level of the previous edge
      schedule_step(cycle);
      busy_expected = schedule_level || schedule_lifetime(cycle);
      if (schedule_lifetime(cycle) && !schedule_level) lifetime_busy_edges++;
      if (!reset_q && fc.busy !== busy_expected)
        fail($sformatf("busy %0b, expected %0b from the schedule", fc.busy, busy_expected));
      if (fc.dropped !== drop_expected)
        fail($sformatf("drop pulse %0b, expected %0b", fc.dropped, drop_expected));
      drop_expected = 1'b0;
      // Sent events and drops reach the rate counters one edge later
      if (fc.event_sent !== last_beat_taken)
        fail($sformatf("event_sent %0b, expected %0b", fc.event_sent, last_beat_taken));
      last_beat_taken = m_axis_tvalid && m_axis_tready && m_axis_tlast;
      if (fc.dropped) dropped_pulses++;
      if (m_axis_tvalid && at_header && header_first < 0) header_first = cycle;
      if (m_axis_tvalid && m_axis_tready) check_beat();
      if (m_axis_tvalid && m_axis_tready && m_axis_tlast) schedule_sent++;
      if (fc.l1a && accept_probe_armed) begin
        accept_probe_cycle = cycle;
        accept_probe_armed = 1'b0;
      end
      if (fc.l1a) expect_accept();
      if (fc.counter_reset) event_number = 0;
      if (schedule_kept - schedule_sent >= shadow_high) schedule_level = 1'b1;
      else if (schedule_kept - schedule_sent <= shadow_low) schedule_level = 1'b0;
      if (cfg.valid && cfg.write) begin
        case (cfg.addr)
          RegL1aLatency: shadow_latency = int'(cfg.wdata[8:0]);
          RegWindow: begin
            shadow_length = int'(cfg.wdata[2:0]);
            shadow_pre = int'(cfg.wdata[6:4]);
          end
          RegBusyLevels: begin
            shadow_high = int'(cfg.wdata[5:0]);
            shadow_low  = int'(cfg.wdata[13:8]);
          end
          default: ;
        endcase
      end
      if (record.valid) begin
        int index;
        index = int'(record.serial);
        if (latest_serial >= 0 && (latest_serial + 1) % SerialSpan != index)
          fail("testbench serials out of step");
        latest_serial = (latest_serial < 0) ? index : latest_serial + 1;
        latest_crossing = int'(record.crossing);
        history_serial[latest_serial%HistorySpan] = latest_serial;
        history_crossing[latest_serial%HistorySpan] = latest_crossing;
        history_epoch[latest_serial%HistorySpan] = epoch;
        history_edge[latest_serial%HistorySpan] = cycle;
        mark_lost_in_queue();
      end
      record_previous = record.valid;
      latest_after[cycle%8] = latest_serial;
      if (lifetime_armed && lifetime_cross < 0 && latest_serial - lifetime_serial >= 384)
        lifetime_cross = cycle;
      if (outstanding() >= shadow_high) level_model = 1'b1;
      else if (outstanding() <= shadow_low) level_model = 1'b0;
    end
    level_model_q <= level_model;
  end

  // Record source: one record every ten cycles
  int source_serial = 0;
  int source_start = 0;
  int source_crossing = 0;
  int source_orbit = 3564;
  int source_gap = 0;
  int source_phase = 0;
  bit source_run = 1'b0;

  always @(posedge clk_i) begin
    record.valid <= 1'b0;
    if (!rst_ni) begin
      source_serial = source_start;
      source_phase  = 0;
    end else if (source_run) begin
      if (source_gap > 0) begin
        source_gap--;
      end else begin
        if (source_phase == 0) begin
          record.valid <= 1'b1;
          record.serial <= 16'(source_serial);
          record.crossing <= 12'(source_crossing);
          for (int w = 0; w < RecordWords; w++) begin
            if (w == QualityWordIndex)
              record.word[w] <= quality_word(source_serial, source_crossing, epoch);
            else record.word[w] <= word_value(source_serial, source_crossing, epoch, w);
          end
          source_serial++;
          source_crossing = (source_crossing + 1) % source_orbit;
        end
        source_phase = (source_phase + 1) % BeatsPerCrossing;
      end
    end
  end

  // Random streams
  // The stimulus and the sink draw from streams of their own, both seeded from the seed plusarg.
  // Under this simulator $urandom feeds every process from one generator, and the order of the
  // draws within an edge can change with the build, which would change the stimulus.
  longint unsigned stimulus_random;
  longint unsigned sink_random;


  // Sink: ready on a share of the cycles
  int ready_percent = 50;
  always @(posedge clk_i) begin
    m_axis_tready <= (random_range(sink_random, 99) < ready_percent);
  end

  // Stimulus tasks
  task automatic tick(int cycles = 1);
    repeat (cycles) @(posedge clk_i);
  endtask

  task automatic cfg_access(logic write, logic [15:0] addr, logic [31:0] data);
    cfg.valid <= 1'b1;
    cfg.write <= write;
    cfg.addr  <= addr;
    cfg.wdata <= data;
    tick();
    cfg.valid <= 1'b0;
    cfg.write <= 1'b0;
  endtask

  task automatic cfg_read_check(logic [15:0] addr, logic [31:0] expected, string name);
    cfg_access(1'b0, addr, '0);
    tick();
    if (cfg_rdata !== expected)
      fail($sformatf("%s reads %h, expected %h", name, cfg_rdata, expected));
  endtask

  task automatic cfg_write(logic [15:0] addr, logic [31:0] data);
    cfg_access(1'b1, addr, data);
    tick();
    if (cfg_rdata !== '0) fail("read data not zero after a write");
  endtask

  // Write the settings and read them back
  task automatic configure(int latency, int length, int pre, int high, int low);
    tick(2);
    cfg_write(RegL1aLatency, unsigned'(latency));
    cfg_write(RegWindow, unsigned'(length) | (unsigned'(pre) << 4));
    cfg_write(RegBusyLevels, unsigned'(high) | (unsigned'(low) << 8));
    cfg_read_check(RegL1aLatency, unsigned'(latency), "L1A_LATENCY");
    cfg_read_check(RegWindow, unsigned'(length) | (unsigned'(pre) << 4), "WINDOW");
    cfg_read_check(RegBusyLevels, unsigned'(high) | (unsigned'(low) << 8), "BUSY_LEVELS");
    tick(2);
  endtask

  // Accept the window whose last crossing is age crossings behind the latest record
  task automatic accept_age(int age, bit with_counter_reset = 1'b0);
    int orbit;
    int end_crossing;
    orbit = int'(cfg.orbit_length);
    end_crossing = modulo(latest_crossing - age, orbit);
    fc.l1a <= 1'b1;
    fc.l1a_crossing <= 12'(modulo(
        end_crossing - shadow_length + 1 + shadow_pre + shadow_latency, orbit
    ));
    fc.orbit_count <= next_random(stimulus_random);
    fc.counter_reset <= with_counter_reset;
    fc.event_number <= EventNumberWidth'(control_number);
    control_number = with_counter_reset ? 0 : control_number + 1;
    tick();
    fc.l1a <= 1'b0;
    fc.counter_reset <= 1'b0;
  endtask

  // Accept at a given local crossing
  task automatic accept_at(int crossing);
    fc.l1a <= 1'b1;
    fc.l1a_crossing <= 12'(crossing);
    fc.orbit_count <= next_random(stimulus_random);
    fc.event_number <= EventNumberWidth'(control_number);
    control_number++;
    tick();
    fc.l1a <= 1'b0;
  endtask

  task automatic random_accept();
    int pick;
    pick = random_range(stimulus_random, 99);
    if (pick < 5) accept_age(random_range(stimulus_random, 1500, 600));
    else if (pick < 15) accept_age(-random_range(stimulus_random, 15, 1));
    else accept_age(random_range(stimulus_random, 300, 0));
  endtask

  task automatic wait_serial(int target, int limit = 200000);
    int waited;
    waited = 0;
    while (latest_serial < target) begin
      tick();
      waited++;
      if (waited > limit) begin
        fail($sformatf("serial %0d never reached", target));
        return;
      end
    end
  endtask

  // Wait until every expected event has left and the design is drained
  task automatic drain(int limit = 200000);
    int waited;
    waited = 0;
    while (!(fc.drained && !in_flight && !m_axis_tvalid)) begin
      tick();
      waited++;
      if (waited > limit) begin
        fail($sformatf("not drained, %0d events outstanding", outstanding()));
        return;
      end
    end
    tick(4);
    while (expected_q.size() > 0) begin
      if (expected_q[0].dropped) begin
        dropped_seen++;
        cover_drops++;
      end else fail($sformatf("event %0d never sent", expected_q[0].number));
      void'(expected_q.pop_front());
    end
  endtask

  task automatic realign(int crossing, int orbit, int gap);
    source_crossing = crossing;
    source_orbit = orbit;
    source_gap = gap;
    cfg.orbit_length <= 12'(orbit);
  endtask

  task automatic start_phase(string name);
    phase = name;
    $display("[%0d] phase %s", cycle, name);
  endtask

  task automatic check_counters(int expected_dropped, int expected_empty);
    cfg_read_check(RegCntDropped, unsigned'(expected_dropped), "CNT_DROPPED");
    if (dropped_pulses != expected_dropped)
      fail($sformatf("%0d drop pulses, expected %0d", dropped_pulses, expected_dropped));
    cfg_read_check(RegCntNoData, unsigned'(expected_empty), "CNT_NODATA");
  endtask

  task automatic clear_counters();
    cfg_write(RegCntDropped, 32'hdead_beef);
    cfg_write(RegCntNoData, 32'h1);
    cfg_read_check(RegCntDropped, '0, "CNT_DROPPED after clear");
    cfg_read_check(RegCntNoData, '0, "CNT_NODATA after clear");
    accepts = 0;
    dropped_seen = 0;
    dropped_pulses = 0;
    no_data_sent = 0;
  endtask

  task automatic reset_block(int cycles, int start_crossing, int start_serial,
                             bit run_source = 1'b1);
    source_start = start_serial;
    rst_ni <= 1'b0;
    source_run = 1'b0;
    tick(cycles);
    epoch++;
    source_crossing = start_crossing;
    source_orbit = 3564;
    cfg.orbit_length <= 12'(3564);
    accepts = 0;
    control_number = 0;
    dropped_seen = 0;
    dropped_pulses = 0;
    no_data_sent = 0;
    // Access the registers in the first cycle after reset
    rst_ni <= 1'b1;
    cfg_read_check(RegL1aLatency, 32'd128, "L1A_LATENCY after reset");
    cfg_read_check(RegWindow, 32'h25, "WINDOW after reset");
    cfg_read_check(RegBusyLevels, LevelsReset, "BUSY_LEVELS after reset");
    cfg_read_check(RegId, '0, "an address of another unit");
    cfg_read_check(RegEventCount, '0, "EVENT_COUNT, a register of the control unit");
    cfg_read_check(RegCntL1a, '0, "CNT_L1A, a register of the control unit");
    check_counters(0, 0);
    if (!fc.drained) fail("drained low after reset");
    source_run = run_source;
  endtask

  // Random traffic with the given accept spacing in crossings
  task automatic traffic(int crossings, int min_gap, int max_gap);
    int stop;
    stop = latest_serial + crossings;
    while (latest_serial < stop) begin
      if (!fc.busy) random_accept();
      tick(random_range(stimulus_random, max_gap * BeatsPerCrossing, min_gap * BeatsPerCrossing));
    end
  endtask


  // Bursts of eight accepts spaced by the window, burst starts from a Poisson process
  task automatic accept_model(int crossings, int mean_spacing);
    int  stop;
    real burst_gap;
    stop = latest_serial + crossings;
    while (latest_serial < stop) begin
      repeat (8) begin
        accept_age(20);
        tick(shadow_length * BeatsPerCrossing - 1);
      end
      // Start at the first Poisson point after this burst, with the mean chosen so that burst
      // starts average eight accept spacings apart
      burst_gap = 8.0 * shadow_length;
      burst_gap += -8.0 * (mean_spacing - shadow_length) * $ln(
          1.0 - random_range(stimulus_random, 999_999) / 1_000_000.0
      );
      tick(int'(burst_gap - 8.0 * shadow_length) * BeatsPerCrossing);
    end
  endtask

  initial begin
    int seed;
    int first;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // Seed both streams, and the simulator's own generator as well
    void'($urandom(seed));
    stimulus_random = 64'(unsigned'(seed));
    sink_random = {next_random(stimulus_random), next_random(stimulus_random)};
    $display("tb_l1c_readout: seed %0d", seed);

    cfg.valid = 1'b0;
    cfg.write = 1'b0;
    cfg.addr = '0;
    cfg.wdata = '0;
    cfg.bank = 1'b0;
    cfg.quadrant = 2'd2;
    cfg.eta_side = 1'b1;
    cfg.orbit_length = 12'd3564;
    cfg.realign = 1'b0;
    cfg.switch_request = 1'b0;
    fc.l1a = 1'b0;
    fc.l1a_crossing = '0;
    fc.orbit_count = '0;
    fc.event_number = '0;
    fc.resync = 1'b0;
    fc.counter_reset = 1'b0;
    record.valid = 1'b0;
    record.serial = '0;
    record.crossing = '0;
    record.word = '0;
    for (int i = 0; i < HistorySpan; i++) history_serial[i] = -1;

    // Reset and first access
    start_phase("reset");
    reset_block(5, 3400, 0);
    wait_serial(40);
    if (latest_crossing != 3440) fail("record source out of step");

    // Windows of one crossing across the ring and orbit wraps
    start_phase("window 1");
    configure(100, 1, 0, LevelHigh, LevelLow);
    check_levels_loose = 1'b1;
    wait_serial(170);
    for (int target = 161; target <= 166; target++) begin
      accept_age(latest_serial - target);
      tick(3);
    end
    traffic(300, 1, 6);
    wait_serial(520);
    for (int target = 508; target <= 515; target++) begin
      accept_age(latest_serial - target);
      tick(3);
    end
    wait_serial(700);
    traffic(100, 1, 3);
    drain();
    check_counters(0, no_data_sent);

    // Windows of five crossings on a short orbit
    start_phase("window 5");
    configure(128, 5, 2, LevelHigh, LevelLow);
    clear_counters();
    realign(0, 64, 13);
    wait_serial(latest_serial + 40);
    traffic(400, 2, 12);
    first = latest_serial - (latest_serial % RingRecords) + RingRecords + 3;
    wait_serial(first);
    accept_age(1);
    tick(30);
    while (latest_crossing != 1) tick();
    accept_age(0);
    tick(30);
    while (latest_crossing != 2) tick();
    accept_age(0);
    traffic(700, 2, 10);
    drain();
    check_counters(0, no_data_sent);

    // Latency spanning several short orbits
    start_phase("long latency");
    configure(300, 5, 2, LevelHigh, LevelLow);
    clear_counters();
    traffic(400, 2, 12);
    drain();
    check_counters(0, no_data_sent);

    // Windows older than the ring
    start_phase("old windows");
    clear_counters();
    realign(100, 3564, 13);
    wait_serial(latest_serial + 20);
    repeat (6) begin
      accept_age(random_range(stimulus_random, 2000, 520));
      tick(40);
    end
    drain();
    if (no_data_sent != 6) fail($sformatf("%0d no-data events of 6", no_data_sent));
    check_counters(0, no_data_sent);

    // Hysteresis without drops
    start_phase("busy levels");
    check_levels_loose = 1'b0;
    configure(128, 5, 2, HoldHigh, HoldLow);
    clear_counters();
    check_levels_exact = 1'b1;
    check_drained = 1'b1;
    repeat (3) begin
      ready_percent = 0;
      repeat (HoldEvents) begin
        accept_age(random_range(stimulus_random, 40, 0));
        tick(BeatsPerCrossing - 1);
      end
      tick(200);
      if (!fc.busy) fail($sformatf("busy low with %0d events held", HoldEvents));
      ready_percent = 5;
      drain();
    end
    check_levels_exact = 1'b0;
    check_drained = 1'b0;
    check_counters(0, no_data_sent);

    // Drops on a full queue while the sink stalls
    start_phase("drops");
    configure(128, 5, 2, LevelHigh, LevelLow);
    clear_counters();
    ready_percent = 0;
    repeat (StallAccepts) begin
      accept_age(random_range(stimulus_random, 20, 0));
      tick(BeatsPerCrossing - 1);
    end
    tick(100);
    cfg_read_check(RegCntDropped, 32'(StallDrops), "CNT_DROPPED with the sink stalled");
    ready_percent = 50;
    drain();
    if (dropped_seen != StallDrops)
      fail($sformatf("%0d drops seen, expected %0d", dropped_seen, StallDrops));
    check_counters(StallDrops, no_data_sent);

    // Ring lifetime guard
    start_phase("lifetime");
    configure(128, 1, 0, 63, 62);
    clear_counters();
    ready_percent = 0;
    // Fill the derandomizer and leave four events in the queue
    repeat (DerandEvents + 4) begin
      accept_age(0);
      tick(BeatsPerCrossing - 1);
    end
    lifetime_serial = expected_q[DerandEvents].first_serial;
    lifetime_cross  = -1;
    lifetime_done   = 1'b0;
    lifetime_armed  = 1'b1;
    wait_serial(lifetime_serial + 400);
    tick(5);
    if (!lifetime_done) fail("lifetime check did not finish");
    lifetime_armed = 1'b0;
    ready_percent  = 60;
    drain();
    tick(5);
    if (fc.busy) fail("busy still high after draining");
    check_counters(0, no_data_sent);

    // A window past the lifetime at its accept, with the derandomizer full
    start_phase("lifetime at the accept");
    configure(128, 1, 0, 63, 62);
    clear_counters();
    ready_percent = 0;
    repeat (DerandEvents) begin
      accept_age(0);
      tick(BeatsPerCrossing - 1);
    end
    tick(100);
    if (fc.busy) fail("busy set before the window past the lifetime");
    accept_probe_cycle = -1;
    accept_probe_rise  = -1;
    accept_probe_armed = 1'b1;
    accept_age(400);
    tick(80);
    $display("[%0d] busy rose %0d edges after the window reached the readout, at most %0d allowed",
             cycle, accept_probe_rise - accept_probe_cycle, AcceptBusyEdges);
    if (accept_probe_rise < 0 || accept_probe_rise > accept_probe_cycle + AcceptBusyEdges)
      fail("busy late for a window past the lifetime at its accept");
    accept_probe_cycle = -1;
    ready_percent = 60;
    drain();
    tick(5);
    if (fc.busy) fail("busy still high after draining");
    check_counters(0, no_data_sent);

    // A later window past the lifetime behind an older one that waits for its own records
    start_phase("lifetime behind a waiting window");
    configure(128, 1, 0, 63, 62);
    clear_counters();
    ready_percent = 100;
    accept_age(-15);
    tick(30);
    accept_age(400);
    tick(30);
    begin
      int busy_low;
      busy_low = 0;
      while (expected_q.size() > 0 && latest_serial < expected_q[0].first_serial) begin
        tick();
        if (!fc.busy) busy_low++;
      end
      if (busy_low > 0)
        fail($sformatf("busy low for %0d cycles with a later window past the lifetime", busy_low));
    end
    drain();
    tick(5);
    if (fc.busy) fail("busy still high after draining");

    // The same with the later window reaching the lifetime in the queue behind a full
    // derandomizer, while the head of the queue is still recent
    ready_percent = 0;
    repeat (DerandEvents + 1) begin
      accept_age(0);
      tick(BeatsPerCrossing - 1);
    end
    accept_age(300);
    first = expected_q[$].first_serial;
    wait_serial(first + LifetimeRecords + 20, RingRecords * BeatsPerCrossing);
    if (!fc.busy) fail("busy low with a queued window past the lifetime behind a recent one");
    ready_percent = 100;
    drain();
    tick(5);
    if (fc.busy) fail("busy still high after draining");
    check_counters(0, no_data_sent);

    // Orbit length and region changed while events wait, with the readout disabled
    start_phase("settings under pending events");
    configure(128, 5, 0, 63, 62);
    clear_counters();
    realign(950, 3564, 13);
    wait_serial(latest_serial + 10);
    while (latest_crossing < 1000) tick();
    ready_percent = 0;
    repeat (DerandEvents) begin
      accept_age(0);
      tick(BeatsPerCrossing - 1);
    end
    accept_age(latest_crossing - 1004);
    tick(20);
    if (expected_q[$].first_crossing != 1000) fail("window not on crossings 1000 to 1004");
    tick(4);
    cfg.orbit_length <= 12'd200;
    cfg.quadrant <= 2'd1;
    cfg.eta_side <= 1'b0;
    tick(20);
    ready_percent = 100;
    begin
      int sent_without_data;
      sent_without_data = no_data_sent;
      drain();
      if (no_data_sent != sent_without_data)
        fail("a window sent without data after the orbit length changed");
    end
    cfg.orbit_length <= 12'd3564;
    cfg.quadrant <= 2'd2;
    cfg.eta_side <= 1'b1;
    tick(4);
    check_counters(0, 0);

    // Resync during a burst
    start_phase("resync");
    configure(128, 5, 2, LevelHigh, LevelLow);
    clear_counters();
    check_drained = 1'b1;
    ready_percent = 50;
    repeat (4) begin
      accept_age(random_range(stimulus_random, 3, 0));
      tick(2 * BeatsPerCrossing - 1);
    end
    fc.resync <= 1'b1;
    tick();
    fc.resync <= 1'b0;
    realign(7, 64, 15);
    if (fc.drained) fail("drained with a burst pending");
    drain();
    if (!fc.drained) fail("not drained after the resync");
    check_drained = 1'b0;
    check_counters(0, no_data_sent);

    // Counter reset, alone and with an accept
    start_phase("counter reset");
    accept_age(3);
    tick(15);
    fc.counter_reset <= 1'b1;
    control_number = 0;
    tick();
    fc.counter_reset <= 1'b0;
    tick();
    accept_age(2);
    tick(15);
    accept_age(1, 1'b1);
    tick(15);
    accept_age(0);
    drain();

    // Accept model at one accept per 40 crossings
    start_phase("accept model");
    configure(128, 5, 2, LevelHigh, LevelLow);
    clear_counters();
    realign(0, 3564, 13);
    wait_serial(latest_serial + 30);
    ready_percent = 50;
    peak_outstanding = 0;
    check_never_busy = ModelTarget;
    accept_model(20000, 40);
    drain();
    check_never_busy = 1'b0;
    $display("[%0d] accept model: %0d accepts, peak of %0d events outstanding, %0d dropped", cycle,
             accepts, peak_outstanding, dropped_seen);
    check_counters(ModelTarget ? 0 : dropped_seen, no_data_sent);

    // Three bursts starting within 39 crossings of each other
    start_phase("three bursts");
    clear_counters();
    wait_serial(latest_serial + 30);
    peak_outstanding = 0;
    check_never_busy = ModelTarget;
    begin
      int times[$];
      int now;
      for (int burst = 0; burst < 3; burst++) begin
        for (int index = 0; index < 8; index++) times.push_back(13 * burst + 5 * index);
      end
      times.sort();
      now = 0;
      foreach (times[i]) begin
        tick((times[i] - now) * BeatsPerCrossing);
        now = times[i];
        accept_age(20);
      end
    end
    drain();
    check_never_busy = 1'b0;
    $display("[%0d] three bursts: peak of %0d events outstanding", cycle, peak_outstanding);
    if (ModelTarget && peak_outstanding < 12)
      fail("three bursts did not pile up past the old watermark");
    check_counters(ModelTarget ? 0 : dropped_seen, no_data_sent);

    // Sink stalled past the 16-bit serial on an orbit that divides it, so that the records
    // written over the queued windows carry their serials and crossing numbers again
    start_phase("long stall");
    configure(128, 5, 2, 63, 62);
    clear_counters();
    realign(0, 256, 13);
    wait_serial(latest_serial + 30);
    ready_percent = 0;
    repeat (DerandEvents + 4) begin
      accept_age(0);
      tick(BeatsPerCrossing - 1);
    end
    first = expected_q[DerandEvents].first_serial;
    wait_serial(first + LifetimeRecords, RingRecords * BeatsPerCrossing);
    tick(3);
    begin
      int busy_low;
      busy_low = 0;
      while (latest_serial < first + SerialSpan + 100) begin
        tick();
        if (!fc.busy) busy_low++;
      end
      if (busy_low > 0)
        fail($sformatf("busy low for %0d cycles with a queued window past the lifetime", busy_low));
    end
    $display("[%0d] long stall: sink released %0d serials after the first queued window", cycle,
             latest_serial - first);
    ready_percent = 100;
    drain();
    if (no_data_sent < 4)
      fail($sformatf(
           "%0d no-data events, expected at least 4 windows lost in the queue", no_data_sent));
    check_counters(0, no_data_sent);

    // Sink stalled past half the serial range, so that the waiting windows read as ahead
    start_phase("stall past half the serials");
    configure(128, 5, 2, 63, 62);
    clear_counters();
    realign(0, 3564, 13);
    wait_serial(latest_serial + 30);
    ready_percent = 0;
    repeat (DerandEvents + 2) begin
      accept_age(0);
      tick(BeatsPerCrossing - 1);
    end
    first = expected_q[DerandEvents].first_serial;
    wait_serial(first + HalfSerialStall, (HalfSerialStall + 100) * BeatsPerCrossing);
    ready_percent = 100;
    drain(1000 * BeatsPerCrossing);
    if (no_data_sent != 2)
      fail($sformatf("%0d no-data events, expected the 2 windows lost in the queue", no_data_sent));
    check_counters(0, no_data_sent);

    // Serials past sixteen bits
    start_phase("serial wrap");
    reset_block(3, 1000, 65000);
    wait_serial(65020);
    configure(64, 5, 2, LevelHigh, LevelLow);
    traffic(480, 2, 10);
    wait_serial(SerialSpan + 3);
    accept_age(1);
    tick(30);
    accept_age(2);
    traffic(60, 2, 10);

    // Reset in the middle of traffic, with stale records that look valid
    start_phase("reset in traffic");
    ready_percent = 40;
    repeat (10) begin
      random_accept();
      tick(random_range(stimulus_random, 30, 10));
    end
    reset_block(random_range(stimulus_random, 4, 1), (1000 + SerialSpan - 65000) % 3564, 0);
    wait_serial(20);
    configure(64, 3, 1, LevelHigh, LevelLow);
    for (int back = 3; back <= 12; back += 3) begin
      accept_age(latest_serial + back);
      tick(12);
    end
    traffic(600, 1, 5);
    drain();
    check_counters(0, no_data_sent);

    // Accept before the first ring record, with a window that the first records would cover
    start_phase("accept before the first record");
    reset_block(3, 0, 0, 1'b0);
    configure(0, 1, 0, LevelHigh, LevelLow);
    accept_at(5);
    tick(30);
    source_run = 1'b1;
    wait_serial(20);
    drain();
    if (no_data_sent != 1) fail("the window accepted before the first record was sent with data");
    check_counters(0, 1);

    // Accepts on a shorter orbit while the latest record still counts crossings from reset, so
    // that serial 24 holds crossing 24, at or above the new orbit length
    start_phase("latest crossing past a shorter orbit");
    reset_block(3, 0, 0, 1'b0);
    configure(3, 1, 0, LevelHigh, LevelLow);
    cfg.orbit_length <= 12'd22;
    source_run = 1'b1;
    wait_serial(24);
    // Windows of crossing 0 and crossing 2, whose last serials are 22 and 24
    accept_at(3);
    accept_at(5);
    tick(2);
    if (expected_q.size() != 2 || expected_q[0].accept_serial != 24 ||
        expected_q[0].first_serial != 22 || expected_q[1].first_serial != 24)
      fail("windows not at serials 22 and 24");
    drain();
    if (no_data_sent != 2)
      fail($sformatf("%0d no-data events, expected 2 on records of the old orbit", no_data_sent));
    check_counters(0, 2);

    // The same on orbit 20, with the window of crossings 16 to 0 lying ahead at serials 36 to
    // 40, which the alignment at serial 31 numbers as the window expects. The last accept comes
    // at local crossing 30, above the orbit length, and asks for crossings 3 to 7 at serials 23
    // to 27, which still hold the old numbers.
    reset_block(3, 0, 0, 1'b0);
    configure(5, 5, 2, LevelHigh, LevelLow);
    cfg.orbit_length <= 12'd20;
    source_run = 1'b1;
    wait_serial(24);
    accept_at(3);
    accept_at(23);
    accept_at(30);
    tick(2);
    if (expected_q.size() != 3 || expected_q[0].accept_serial != 24 ||
        expected_q[0].first_serial != 36 || expected_q[1].first_serial != 36 ||
        expected_q[2].first_crossing != 3 || expected_q[2].first_serial != 23)
      fail("windows not at serials 36 and 23");
    wait_serial(30);
    realign(11, 20, 0);
    wait_serial(45);
    drain();
    if (no_data_sent != 1)
      fail($sformatf("%0d no-data events, expected 1 of 3 on orbit 20", no_data_sent));
    check_counters(0, 1);

    tick(10);
    $display(
        "coverage: ring wrap %0d/%0d, orbit wrap %0d/%0d (windows of 1/5), ahead %0d, CRC %0d (timing lane %0d), no data %0d, drops %0d, lost in queue %0d",
        cover_ring_wrap[1], cover_ring_wrap[5], cover_orbit_wrap[1], cover_orbit_wrap[5],
        cover_ahead, cover_crc, cover_timing_crc, cover_no_data, cover_drops, cover_lost_in_queue);
    if (cover_ring_wrap[1] == 0 || cover_ring_wrap[5] == 0 || cover_orbit_wrap[1] == 0 ||
        cover_orbit_wrap[5] == 0 || cover_ahead == 0 || cover_crc == 0 || cover_timing_crc == 0 ||
        cover_no_data == 0 || cover_drops == 0 || cover_lost_in_queue < 4)
      fail("a required case was not reached");
    $display("[%0d] %0d events sent in all, %0d with no data, %0d drops", cycle, events_sent,
             cover_no_data, cover_drops);
    $display("schedule: %0d copy edges checked, %0d edges of busy from the ring lifetime alone",
             copy_edges_checked, lifetime_busy_edges);
    if (copy_edges_checked < events_sent) fail("an event sent without a copy edge check");
    if (errors == 0) begin
      $display("PASS");
      $finish(0);
    end else begin
      $display("FAIL: %0d errors", errors);
      $finish(1);
    end
  end

endmodule
