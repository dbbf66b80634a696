// Link receiver unit testbench

module tb_l1c_link_rx;
  import l1c_pkg::*;

  localparam int Lanes = InputLanes;
  localparam logic [Lanes-1:0] AllLanes = '1;

  // Tower lanes, then the three timing lanes, which reset masked
  localparam int TowerLaneCount = 3 * Columns / 4;
  localparam int LaneColumns = Columns / 4;
  localparam logic [Lanes-1:0] TowerLaneSet = Lanes'((64'd1 << TowerLaneCount) - 1);
  localparam logic [Lanes-1:0] TimingLaneSet = AllLanes & ~TowerLaneSet;
  localparam logic [63:0] TimingWordBits = (2 * Columns == 64) ? '1 : (64'd1 << (2 * Columns)) - 1;
  localparam int Orbit = 64;
  localparam int History = 256;
  // The saturation of CNT_ALIGNMENT takes about 500,000 edges with the nine lanes of the reduced
  // geometry
  localparam int WatchdogEdges = 1000000;
  localparam int QuietEdges = 16;
  localparam int WindowEdges = 16;
  localparam int OnTimeSpan = 27;
  localparam int NoEdge = -1000000;
  localparam logic [31:0] LockConfigReset = 32'h0100_0304;

  // Receiver model states
  localparam int RxHunt = 0;
  localparam int RxVerify = 1;
  localparam int RxLocked = 2;

  // Alignment model states
  localparam int AlWait = 0;
  localparam int AlSearch = 1;
  localparam int AlWindow = 2;
  localparam int AlSwitch = 3;
  localparam int AlDone = 4;

  // Counter kinds
  localparam int KindCrc = 0;
  localparam int KindHeader = 1;
  localparam int KindLockLoss = 2;
  localparam int KindLate = 3;

  // Clock, reset and ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   edge_count = 0;

  always #1 clk = ~clk;

  always @(posedge clk) edge_count <= edge_count + 1;

  logic [       Lanes-1:0]                    rx_valid;
  logic [       Lanes-1:0]                    rx_ctrl;
  logic [       Lanes-1:0][LaneWordWidth-1:0] rx_data;
  logic [CfgDataWidth-1:0]                    cfg_rdata;

  l1c_cfg_if cfg ();
  l1c_raw_if raw ();
  l1c_link_status_if status ();
  l1c_spy_if spy ();

  l1c_link_rx dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rx_valid_i (rx_valid),
      .rx_ctrl_i  (rx_ctrl),
      .rx_data_i  (rx_data),
      .cfg        (cfg.unit),
      .cfg_rdata_o(cfg_rdata),
      .raw        (raw.source),
      .status     (status.source),
      .spy        (spy.source)
  );

  // Scenario drives for the next edge
  bit          drive_reset = 1'b1;
  bit          drive_valid = 1'b0;
  bit          drive_write = 1'b0;
  logic [15:0] drive_addr = '0;
  logic [31:0] drive_wdata = '0;
  bit          drive_realign = 1'b0;
  bit          drive_switch = 1'b0;
  int          drive_orbit = Orbit;

  int          errors = 0;
  int          checks = 0;
  int          now_edge = 0;
  logic [31:0] last_rdata;

  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $display("[%0d] ERROR %s", now_edge, text);
  endfunction

  // CRC-32/BZIP2, one byte at a time
  function automatic logic [31:0] crc_bytes(input byte unsigned data[]);
    logic [31:0] value;
    value = 32'hFFFF_FFFF;
    foreach (data[index]) begin
      value = value ^ {data[index], 24'h0};
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (value[31]) value = {value[30:0], 1'b0} ^ 32'h04C1_1DB7;
        else value = {value[30:0], 1'b0};
      end
    end
    return ~value;
  endfunction

  function automatic logic [31:0] crc_words(input logic [63:0] words[9]);
    byte unsigned data[];
    data = new[72];
    for (int word = 0; word < 9; word++) begin
      for (int index = 0; index < 8; index++) begin
        data[8*word+index] = words[word][63-8*index-:8];
      end
    end
    return crc_bytes(data);
  endfunction

  // Lane sources
  int unsigned seed = 1;
  int          src_base          [Lanes];
  bit          src_on            [Lanes];
  int          src_drop_from     [Lanes];
  int          src_drop_to       [Lanes];
  int          src_bad_crc       [Lanes];
  bit          src_wrong         [Lanes];
  int          src_hole          [Lanes];
  int          src_stray         [Lanes];
  int          src_bad_id        [Lanes];
  int          src_orbit = Orbit;

  function automatic logic [63:0] mix(input logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  // Row of its group that a lane carries
  function automatic int group_row(int lane);
    return (lane < TowerLaneCount) ? lane / LaneColumns : lane - TowerLaneCount;
  endfunction

  function automatic bit timing_lane(int lane);
    return lane >= TowerLaneCount;
  endfunction

  // Send zero in word 9 of the tower lanes of row 26. The last timing lane sends a nonzero word
  // there, which the receiver must drop.
  function automatic logic [63:0] payload(int lane, int frame, int word);
    if (group_row(lane) == 2 && word == RowGroups && !timing_lane(lane)) return '0;
    return mix({16'(seed), 16'(lane), 24'(frame), 8'(word)});
  endfunction

  function automatic logic [31:0] frame_crc(int lane, int frame);
    logic [63:0] words[9];
    for (int word = 0; word < 9; word++) words[word] = payload(lane, frame, word + 1);
    return crc_words(words);
  endfunction

  function automatic void source_word(input int lane, input int at, output bit valid,
                                      output bit ctrl, output logic [63:0] data);
    int rel;
    int frame;
    int word;
    logic [31:0] crc;
    logic [11:0] crossing;
    valid = 1'b0;
    ctrl  = 1'b0;
    data  = '0;
    if (!src_on[lane] || at < src_base[lane]) return;
    if (at >= src_drop_from[lane] && at < src_drop_to[lane]) return;
    rel = at - src_base[lane];
    if (at == src_hole[lane]) begin
      data = payload(lane, rel / 10, rel % 10);
      return;
    end
    frame = rel / 10;
    word  = rel % 10;
    valid = 1'b1;
    if (word == 0) begin
      crc = frame_crc(lane, frame - 1);
      if (frame == src_bad_crc[lane]) crc = crc ^ 32'h0000_0100;
      crossing = src_wrong[lane] ? 12'd100 : 12'(frame % src_orbit);
      ctrl = 1'b1;
      data = {crc, 4'h0, crossing, 8'(lane), 8'hBC};
      if (at == src_bad_id[lane]) data[15:8] = 8'(lane) ^ 8'h01;
    end else begin
      data = payload(lane, frame, word);
      ctrl = at == src_stray[lane];
    end
  endfunction

  // Port history seen by the model
  bit               hist_valid    [  Lanes] [History];
  bit               hist_ctrl     [  Lanes] [History];
  logic [     63:0] hist_data     [  Lanes] [History];

  // Register model
  logic [Lanes-1:0] m_mask;
  logic [     31:0] m_lock_config;
  logic [Lanes-1:0] mask_hist     [History];
  int               timeout_hist  [History];
  int               orbit_hist    [History];
  logic [Lanes-1:0] locked_hist   [History];
  logic [Lanes-1:0] arrival_hist  [History];
  bit               aligned_hist  [History];
  bit               switch_hist   [History];

  // Counter model: event edges since the last clear
  int               ev_lane       [  Lanes] [      4] [$];
  int               ev_alignment  [      $];

  // Receiver model
  typedef struct {
    int p;
    int crossing;
    bit done;
    bit ok;
  } record_t;

  int                  rx_state            [Lanes];
  int                  rx_phase            [Lanes];
  int                  rx_count            [Lanes];
  int                  rx_last             [Lanes];
  bit                  rx_pend             [Lanes];
  record_t             records             [Lanes] [$];
  int                  lock_edge           [Lanes];

  // Alignment model
  int                  al_state;
  int                  al_start;
  int                  al_search;
  int                  al_quiet;
  bit                  al_wait_by_lock;
  int                  al_w0;
  int                  al_p;
  logic    [Lanes-1:0] al_set;
  logic    [Lanes-1:0] m_lane_aligned;
  bit                  m_aligned;
  int                  orbit_eff;
  int                  orbit_load_at;
  int                  align_count;
  int                  last_w0;
  int                  last_p;
  int                  last_start;

  // Timebase model
  int                  r0;
  bit                  in_reset;
  int                  next_r;
  int                  cur_r;
  int                  cur_crossing;
  int                  cur_serial;
  bit                  cur_bank;
  bit                  cur_aligned;
  bit                  cur_count_en        [Lanes];
  int                  sel_p               [Lanes];
  bit                  have_crossing;
  bit                  sw_pending;
  bit                  sw_realigned;
  int                  sw_r;
  int                  sw_k;
  bit                  m_bank;
  int                  lane_run            [Lanes];
  bit                  sticky;
  int                  crossings_read;
  longint              timing_bits_seen;
  int                  late_resumes;

  // Expected status sent with the current header beat
  bit                  exp_status_valid;
  int                  exp_status_serial;
  int                  exp_status_crossing;
  bit                  exp_status_missing  [Lanes];
  bit                  exp_status_crc      [Lanes];
  bit                  exp_status_aligned;
  bit                  exp_status_realign;
  bit                  exp_status_bank;
  bit                  exp_flip;
  bit                  check_realign;

  function automatic void model_reset();
    for (int lane = 0; lane < Lanes; lane++) begin
      rx_state[lane] = RxHunt;
      rx_phase[lane] = 0;
      rx_count[lane] = 0;
      rx_last[lane]  = 0;
      rx_pend[lane]  = 0;
      records[lane].delete();
      lock_edge[lane] = NoEdge;
      lane_run[lane] = 0;
      sel_p[lane] = -1;
      cur_count_en[lane] = 0;
      for (int kind = 0; kind < 4; kind++) ev_lane[lane][kind].delete();
    end
    ev_alignment.delete();
    m_mask = TimingLaneSet;
    m_lock_config = LockConfigReset;
    al_state = AlWait;
    al_start = NoEdge;
    al_search = NoEdge;
    al_quiet = 0;
    al_set = '0;
    m_lane_aligned = '0;
    m_aligned = 0;
    orbit_eff = OrbitLengthDefault;
    orbit_load_at = NoEdge;
    have_crossing = 0;
    sw_pending = 0;
    sw_realigned = 0;
    m_bank = 0;
    sticky = 0;
    cur_crossing = OrbitLengthDefault - 1;
    cur_serial = -1;
    cur_r = NoEdge;
  endfunction

  function automatic int lock_verify();
    return (m_lock_config[3:0] == 0) ? 1 : int'(m_lock_config[3:0]);
  endfunction

  function automatic int lock_loss();
    return (m_lock_config[11:8] == 0) ? 1 : int'(m_lock_config[11:8]);
  endfunction

  // Follow the frame lock of one lane for port edge `at`
  function automatic bit receive(int lane, int at);
    bit valid;
    bit ctrl;
    logic [63:0] data;
    bit good;
    int crossing;
    bit slot;
    bit rec;
    int expected;
    valid = hist_valid[lane][at%History];
    ctrl = hist_ctrl[lane][at%History];
    data = hist_data[lane][at%History];
    good = valid && ctrl && data[7:0] == 8'hBC && data[15:8] == 8'(lane);
    crossing = int'(data[27:16]);
    slot = rx_phase[lane] == 0;
    rec = 0;
    case (rx_state[lane])
      RxHunt: begin
        if (good) begin
          rx_phase[lane] = 0;
          if (lock_verify() == 1) begin
            rx_state[lane] = RxLocked;
            rec = 1;
          end else begin
            rx_state[lane] = RxVerify;
            rx_count[lane] = 1;
          end
        end
      end
      RxVerify: begin
        if (slot) begin
          if (good) begin
            rx_count[lane]++;
            if (rx_count[lane] >= lock_verify()) begin
              rx_state[lane] = RxLocked;
              rec = 1;
            end
          end else begin
            rx_state[lane] = RxHunt;
          end
        end
      end
      default: begin
        if (slot) begin
          if (rx_pend[lane]) begin
            record_t last;
            logic [63:0] words[9];
            bit all_valid;
            all_valid = 1;
            last = records[lane][$];
            for (int word = 0; word < 9; word++) begin
              words[word] = hist_data[lane][(last.p+1+word)%History];
              all_valid &= hist_valid[lane][(last.p+1+word)%History];
            end
            last.done = 1;
            last.ok = good && all_valid && data[63:32] == crc_words(words);
            records[lane][$] = last;
          end
          if (good) begin
            rec = 1;
            expected = (rx_last[lane] + 1 >= int'(cfg.orbit_length)) ? 0 : rx_last[lane] + 1;
            if (crossing != expected) ev_lane[lane][KindHeader].push_back(at);
            rx_count[lane] = 0;
          end else begin
            if (valid) ev_lane[lane][KindHeader].push_back(at);
            rx_count[lane]++;
            if (rx_count[lane] >= lock_loss()) begin
              rx_state[lane]  = RxHunt;
              rx_count[lane]  = 0;
              lock_edge[lane] = NoEdge;
              ev_lane[lane][KindLockLoss].push_back(at);
            end
          end
          rx_pend[lane] = 0;
        end else if (valid && ctrl) begin
          ev_lane[lane][KindHeader].push_back(at);
        end
      end
    endcase
    rx_phase[lane] = (rx_phase[lane] + 1) % 10;
    if (rec) begin
      record_t entry;
      if (lock_edge[lane] == NoEdge) lock_edge[lane] = at;
      entry.p = at;
      entry.crossing = crossing;
      entry.done = 0;
      entry.ok = 0;
      records[lane].push_back(entry);
      if (records[lane].size() > 8) void'(records[lane].pop_front());
      rx_last[lane]  = crossing;
      rx_pend[lane]  = 1;
      rx_count[lane] = 0;
    end
    return rec && crossing == 0;
  endfunction

  function automatic bit lane_locked(int lane, int at);
    // Locked after the header word sampled at port edge `at`
    return locked_hist[at%History][lane];
  endfunction

  function automatic int count_events(ref int events[$], input int last_edge);
    int total;
    total = 0;
    foreach (events[index]) if (events[index] <= last_edge) total++;
    return total;
  endfunction

  // Compute the status of the crossing being left
  function automatic void close_crossing();
    bit stale;
    stale = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      bit missing;
      bit bad;
      missing = sel_p[lane] < 0;
      bad = 0;
      if (!missing) begin
        bit found;
        found = 0;
        foreach (records[lane][index]) begin
          if (records[lane][index].p == sel_p[lane]) begin
            found = 1;
            if (!records[lane][index].done) fail($sformatf("lane %0d verdict not ready", lane));
            bad = !records[lane][index].ok;
          end
        end
        if (!found) fail($sformatf("lane %0d record of edge %0d lost", lane, sel_p[lane]));
      end
      exp_status_missing[lane] = missing;
      exp_status_crc[lane] = bad;
      if (cur_count_en[lane] && missing) ev_lane[lane][KindLate].push_back(cur_r);
      if (bad) ev_lane[lane][KindCrc].push_back(cur_r);
      if (cur_count_en[lane] && missing)
        lane_run[lane] = (lane_run[lane] < 16) ? lane_run[lane] + 1 : 16;
      else lane_run[lane] = 0;
      if (lane_run[lane] >= 16) stale = 1;
    end
    exp_status_valid = 1;
    exp_status_serial = cur_serial;
    exp_status_crossing = cur_crossing;
    exp_status_aligned = cur_aligned;
    exp_status_bank = cur_bank;
    exp_status_realign = sticky || stale;
    sticky = sticky || stale;
  endfunction

  // Start a read crossing at header beat edge `at`
  function automatic void begin_crossing(int at);
    int crossing;
    bit aligned;
    bit switched;
    switched = sw_pending && at == sw_r;
    // Headers follow each other by one frame, or by less than two at an alignment
    if (have_crossing && (at - cur_r < 10 || at - cur_r > 19)) begin
      fail($sformatf("model: header beat at %0d, %0d edges after the previous", at, at - cur_r));
    end
    if (have_crossing) close_crossing();
    else exp_status_valid = 0;
    if (switched) begin
      crossing = sw_k;
      aligned = 1;
      orbit_load_at = at + 10;
      if (!sw_realigned) begin
        m_aligned = 1;
        al_state  = AlDone;
      end
      sw_pending = 0;
      sw_realigned = 0;
      sticky = 0;
      for (int lane = 0; lane < Lanes; lane++) lane_run[lane] = 0;
      last_start = at;
      align_count++;
      $display("[%0d] model: alignment %0d, w0 %0d, P %0d, first header beat %0d crossing %0d", at,
               align_count, al_w0, al_p, at, crossing);
    end else begin
      crossing = (cur_crossing + 1 >= orbit_eff) ? 0 : cur_crossing + 1;
      aligned  = aligned_hist[(at-3)%History];
    end
    exp_flip = switch_hist[(at-2)%History] && crossing == 0;
    if (exp_flip) m_bank = !m_bank;
    // Fixed phase: crossing n of the aligned timebase leaves at P + 4 + 10 n
    if (aligned && ((at - last_p - 4) % 10 != 0 || at < last_p + 4 ||
                    crossing != ((at - last_p - 4) / 10) % orbit_eff)) begin
      fail($sformatf("crossing %0d header beat at %0d, P %0d", crossing, at, last_p));
    end
    cur_r = at;
    cur_crossing = crossing;
    cur_serial = (cur_serial + 1) % 65536;
    cur_bank = m_bank;
    cur_aligned = aligned;
    have_crossing = 1;
    crossings_read++;
    // Find each lane's on-time frame, newest first
    for (int lane = 0; lane < Lanes; lane++) begin
      cur_count_en[lane] = aligned && !mask_hist[(at-3)%History][lane];
      sel_p[lane] = -1;
      if (cur_count_en[lane]) begin
        foreach (records[lane][index]) begin
          if (records[lane][index].crossing == crossing &&
              records[lane][index].p >= at - 4 - OnTimeSpan && records[lane][index].p <= at - 4)
            sel_p[lane] = records[lane][index].p;
        end
      end
    end
    next_r = sw_pending ? sw_r : at + 10;
  endfunction

  // Plan the switch to the new read timebase once the window has closed
  function automatic void plan_switch(int at);
    int last_old;
    int k;
    last_old = (next_r <= al_w0 + 18) ? next_r : cur_r;
    k = 0;
    while (al_p + 4 + 10 * k < last_old + 10) k++;
    sw_pending = 1;
    sw_r = al_p + 4 + 10 * k;
    sw_k = k;
    if (next_r > al_w0 + 18) next_r = sw_r;
    last_w0 = al_w0;
    last_p  = al_p;
  endfunction

  // Model one edge
  function automatic void model_edge(int at, bit request, bit write, logic [15:0] addr,
                                     logic [31:0] wdata, bit realign);
    logic [Lanes-1:0] arrivals;
    int state_now;
    int port;
    if (in_reset) begin
      r0 = at;
      in_reset = 0;
      next_r = r0 + 10;
      al_start = at;
      $display("[%0d] model: reset released, R0 %0d", at, r0);
    end

    // Register writes
    if (request && write) begin
      logic [15:0] word_addr;
      word_addr = {addr[15:2], 2'b00};
      if (word_addr == RegLaneMask) m_mask = wdata[Lanes-1:0];
      if (word_addr == RegLockConfig) m_lock_config = wdata & 32'hFFFF_0F0F;
      if (word_addr == RegCntAlignment) ev_alignment.delete();
      if (word_addr >= RegLaneCounters && word_addr < RegLaneCounters + 16 * Lanes) begin
        ev_lane[(word_addr-RegLaneCounters)/16][word_addr[3:2]].delete();
      end
    end
    mask_hist[at%History]    = m_mask;
    timeout_hist[at%History] = int'(m_lock_config[31:16]);
    orbit_hist[at%History]   = int'(cfg.orbit_length);
    switch_hist[at%History]  = drive_switch;

    // Both timebases take the orbit length at one edge, P + 14 + 10 k in port edges
    if (at == orbit_load_at) begin
      orbit_eff = orbit_hist[at%History];
      $display("[%0d] model: orbit length %0d taken", at, orbit_eff);
    end

    // Lanes
    arrivals = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (receive(lane, at) && !m_mask[lane]) arrivals[lane] = 1;
      locked_hist[at%History][lane] = rx_state[lane] == RxLocked;
    end
    arrival_hist[at%History] = arrivals;

    // A realignment given at this edge starts one port edge earlier, at A = at - 1, and the
    // alignment below judges that port edge
    port = at - 1;
    if (realign) begin
      al_state  = AlWait;
      al_start  = port;
      m_aligned = 0;
    end

    // Drop a switch still waiting, keeping the old count and starting at once if its slot passed
    if (realign && sw_pending && at <= sw_r - 2) begin
      sw_pending = 0;
      if (next_r == sw_r) next_r = (cur_r + 10 > at + 2) ? cur_r + 10 : at + 2;
      if (next_r > cur_r + 10) late_resumes++;
    end

    // Keep a switch that has already started, but clear aligned after its first crossing
    if (realign && sw_pending && at > sw_r - 2) sw_realigned = 1;

    aligned_hist[at%History] = m_aligned;
    if (port < r0) begin
      state_now = AlDone;
      arrivals  = '0;
    end else begin
      state_now = al_state;
      arrivals  = arrival_hist[port%History];
    end

    // End the lock wait at E, which is the first edge of the search
    if (state_now == AlWait) begin
      bit all_locked;
      all_locked = 1;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (!mask_hist[port%History][lane] && !lane_locked(lane, port)) all_locked = 0;
      end
      if (all_locked || port - al_start >= 10 * timeout_hist[port%History]) begin
        al_wait_by_lock = all_locked;
        al_state = AlSearch;
        al_search = port;
        al_quiet = (arrivals != 0) ? 0 : 1;
        $display("[%0d] model: lock wait from %0d ends at port edge %0d", at, al_start, port);
      end
    end

    // Search and window, at the judged port edge
    if (state_now == AlSearch) begin
      if (arrivals != 0) begin
        if (al_quiet >= QuietEdges) begin
          if (port < al_search + QuietEdges) fail("model: window before sixteen search edges");
          al_state = AlWindow;
          al_w0 = port;
          al_p = port;
          al_set = arrivals;
          $display("[%0d] model: window opens", at);
        end else begin
          al_quiet = 0;
        end
      end else if (al_quiet < QuietEdges) begin
        al_quiet++;
      end
    end else if (state_now == AlWindow) begin
      if (arrivals != 0) begin
        al_p = port;
        al_set |= arrivals;
      end
      if (port == al_w0 + WindowEdges) begin
        logic [Lanes-1:0] outside;
        m_lane_aligned = al_set;
        outside = '0;
        for (int lane = 0; lane < Lanes; lane++) begin
          if (lane_locked(lane, port) && !mask_hist[port%History][lane] && !al_set[lane]) begin
            outside[lane] = 1;
            ev_alignment.push_back(port);
          end
        end
        al_state = AlSwitch;
        plan_switch(at);
        $display("[%0d] model: window closes, P %0d, aligned %06h, outside %06h, switch at %0d",
                 at, al_p, al_set, outside, sw_r);
      end
    end

    // Read timebase
    exp_flip = 0;
    if (at == next_r) begin
      begin_crossing(at);
    end else begin
      exp_status_valid = 0;
    end
  endfunction

  // Compare the outputs sampled at this edge
  function automatic void check_edge(int at);
    tag_t exp_tag;
    int   beat;
    exp_tag = '0;
    beat = at - cur_r;
    if (have_crossing && beat >= 0 && beat < BeatsPerCrossing) begin
      exp_tag.valid = 1;
      exp_tag.beat = beat_t'(beat);
      exp_tag.crossing = crossing_t'(cur_crossing);
      exp_tag.serial = serial_t'(cur_serial);
      exp_tag.bank = cur_bank;
      exp_tag.first = cur_crossing == 0;
      exp_tag.aligned = cur_aligned;
    end
    checks++;
    if (raw.tag.valid !== exp_tag.valid || (exp_tag.valid && raw.tag !== exp_tag)) begin
      fail($sformatf("tag %p, expected %p", raw.tag, exp_tag));
    end
    if (spy.tag.valid !== exp_tag.valid || (exp_tag.valid && spy.tag !== exp_tag)) begin
      fail($sformatf("spy tag %p, expected %p", spy.tag, exp_tag));
    end
    if (exp_tag.valid) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        logic [63:0] expected;
        logic [63:0] seen;
        expected = '0;
        if (beat > 0 && sel_p[lane] >= 0) begin
          if (hist_valid[lane][(sel_p[lane]+beat)%History]) begin
            expected = hist_data[lane][(sel_p[lane]+beat)%History];
          end
          if (group_row(lane) == 2 && beat == RowGroups) expected = '0;
        end
        seen = '0;
        if (timing_lane(lane)) begin
          for (int column = 0; column < Columns; column++) begin
            seen[2*column]   = raw.out_of_time[group_row(lane)][column].ecal;
            seen[2*column+1] = raw.out_of_time[group_row(lane)][column].hcal;
          end
          timing_bits_seen += $countones(seen);
        end else begin
          for (int index = 0; index < 4; index++) begin
            seen[16*index+:16] = raw.tower[group_row(lane)][4*(lane%LaneColumns)+index];
          end
        end
        if (seen !== (timing_lane(lane) ? expected & TimingWordBits : expected)) begin
          fail($sformatf(
               "serial %0d beat %0d lane %0d word %016h, expected %016h",
               cur_serial,
               beat,
               lane,
               seen,
               expected
               ));
        end

        // The spy port carries the same words and the header word on the header beat
        if (beat == 0 && sel_p[lane] >= 0) expected = hist_data[lane][sel_p[lane]%History];
        if (spy.word[lane] !== expected) begin
          fail($sformatf(
               "spy serial %0d beat %0d lane %0d word %016h, expected %016h",
               cur_serial,
               beat,
               lane,
               spy.word[lane],
               expected
               ));
        end
      end
    end

    // Link status
    if (status.valid !== exp_status_valid) begin
      fail($sformatf("status valid %0b, expected %0b", status.valid, exp_status_valid));
    end else if (exp_status_valid) begin
      if (status.serial !== serial_t'(exp_status_serial) ||
          status.crossing !== crossing_t'(exp_status_crossing) ||
          status.aligned !== exp_status_aligned || status.bank !== exp_status_bank) begin
        fail($sformatf(
             "status serial %0d crossing %0d aligned %0b bank %0b, expected %0d %0d %0b %0b",
             status.serial,
             status.crossing,
             status.aligned,
             status.bank,
             exp_status_serial,
             exp_status_crossing,
             exp_status_aligned,
             exp_status_bank
             ));
      end
      if (check_realign && status.realign_needed !== exp_status_realign) begin
        fail($sformatf(
             "status serial %0d realign_needed %0b, expected %0b",
             status.serial,
             status.realign_needed,
             exp_status_realign
             ));
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        if (status.lane[lane].missing !== exp_status_missing[lane] ||
            status.lane[lane].crc_error !== exp_status_crc[lane]) begin
          fail($sformatf(
               "status serial %0d lane %0d missing %0b crc %0b, expected %0b %0b",
               status.serial,
               lane,
               status.lane[lane].missing,
               status.lane[lane].crc_error,
               exp_status_missing[lane],
               exp_status_crc[lane]
               ));
        end
      end
    end
    if (status.bank_flip !== exp_flip) begin
      fail($sformatf("bank_flip %0b, expected %0b", status.bank_flip, exp_flip));
    end
  endfunction

  // Drive, model and check every edge, half a cycle before it
  always @(negedge clk) begin
    now_edge = edge_count + 1;
    if (now_edge > WatchdogEdges) begin
      $display("[%0d] ERROR watchdog expired", now_edge);
      $display("FAIL tb_l1c_link_rx");
      $fatal(1);
    end
    last_rdata = cfg_rdata;
    rst_n = !drive_reset;
    cfg.valid = drive_valid;
    cfg.write = drive_write;
    cfg.addr = drive_addr;
    cfg.wdata = drive_wdata;
    cfg.realign = drive_realign;
    cfg.switch_request = drive_switch;
    cfg.orbit_length = crossing_t'(drive_orbit);
    for (int lane = 0; lane < Lanes; lane++) begin
      bit valid;
      bit ctrl;
      logic [63:0] data;
      source_word(lane, now_edge, valid, ctrl, data);
      rx_valid[lane] = valid;
      rx_ctrl[lane] = ctrl;
      rx_data[lane] = (valid || now_edge == src_hole[lane]) ? data : mix(64'(now_edge));
      hist_valid[lane][now_edge%History] = valid;
      hist_ctrl[lane][now_edge%History] = ctrl;
      hist_data[lane][now_edge%History] = rx_data[lane];
    end
    if (drive_reset) begin
      model_reset();
      in_reset = 1;
    end else begin
      model_edge(now_edge, drive_valid, drive_write, drive_addr, drive_wdata, drive_realign);
      check_edge(now_edge);
    end
    if (status.bank_flip === 1'b1) drive_switch = 1'b0;
    drive_valid   = 1'b0;
    drive_realign = 1'b0;
  end

  // Scenario steps end just after the edge that was prepared
  task automatic step();
    @(posedge clk);
  endtask

  task automatic run(int edges);
    for (int index = 0; index < edges; index++) step();
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    drive_valid = 1'b1;
    drive_write = 1'b1;
    drive_addr  = addr;
    drive_wdata = data;
    step();
  endtask

  // Read a register, returning the data and the request edge
  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data, output int at);
    drive_valid = 1'b1;
    drive_write = 1'b0;
    drive_addr  = addr;
    step();
    at = now_edge;
    step();
    data = last_rdata;
  endtask

  task automatic expect_reg(logic [15:0] addr, logic [31:0] expected, string name);
    logic [31:0] data;
    int at;
    reg_read(addr, data, at);
    if (data !== expected) fail($sformatf("%s read %08h, expected %08h", name, data, expected));
    else $display("[%0d] %s = %08h", now_edge, name, data);
  endtask

  // Counters may lag their events by a few edges, and they saturate at 0xFFFF
  function automatic int counted(int lane, int kind, int last_edge);
    int total;
    if (lane < 0) total = count_events(ev_alignment, last_edge);
    else total = count_events(ev_lane[lane][kind], last_edge);
    return (total > 16'hFFFF) ? 16'hFFFF : total;
  endfunction

  task automatic expect_counter(int lane, int kind, string name);
    logic [31:0] data;
    int at;
    int low;
    int high;
    logic [15:0] addr;
    addr = (lane < 0) ? RegCntAlignment : RegLaneCounters + 16'(16 * lane + 4 * kind);
    reg_read(addr, data, at);
    low  = counted(lane, kind, at - 25);
    high = counted(lane, kind, at);
    if (int'(data) < low || int'(data) > high) begin
      fail($sformatf("%s read %0d, expected %0d to %0d", name, data, low, high));
    end else begin
      $display("[%0d] %s = %0d (model %0d..%0d)", now_edge, name, data, low, high);
    end
  endtask

  task automatic check_lane_counters();
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int kind = 0; kind < 4; kind++) begin
        logic [31:0] data;
        int at;
        int low;
        int high;
        reg_read(RegLaneCounters + 16'(16 * lane + 4 * kind), data, at);
        low  = counted(lane, kind, at - 25);
        high = counted(lane, kind, at);
        if (int'(data) < low || int'(data) > high) begin
          fail($sformatf(
               "lane %0d counter %0d read %0d, expected %0d to %0d", lane, kind, data, low, high));
        end
      end
    end
    $display("[%0d] lane counters checked", now_edge);
  endtask

  function automatic int total_events(int kind);
    int total;
    total = 0;
    for (int lane = 0; lane < Lanes; lane++) total += ev_lane[lane][kind].size();
    return total;
  endfunction

  // Start every lane at `base` plus its own skew
  function automatic void lanes_start(int base, int skew[Lanes]);
    for (int lane = 0; lane < Lanes; lane++) begin
      src_base[lane] = base + skew[lane];
      src_on[lane] = 1;
      src_drop_from[lane] = NoEdge;
      src_drop_to[lane] = NoEdge;
      src_bad_crc[lane] = -1;
      src_wrong[lane] = 0;
      src_hole[lane] = NoEdge;
      src_stray[lane] = NoEdge;
      src_bad_id[lane] = NoEdge;
    end
  endfunction

  // Header edge of a lane's frame for source crossing `frame`
  function automatic int header_edge(int lane, int frame);
    return src_base[lane] + 10 * frame;
  endfunction

  function automatic int frame_at(int lane, int at);
    return (at - src_base[lane]) / 10;
  endfunction

  // Wait until the read timebase reaches a given alignment count
  task automatic wait_alignment(int count, int limit);
    int start;
    start = now_edge;
    while (align_count < count && now_edge - start < limit) step();
    if (align_count < count) fail($sformatf("no alignment within %0d edges", limit));
  endtask

  // Stop at the edge before the model closes the window of the running alignment, which it
  // does one edge after the last window edge
  task automatic wait_window_close(int limit);
    int start;
    start = now_edge;
    while (!(al_state == AlWindow && now_edge == al_w0 + WindowEdges) &&
           now_edge - start < limit) begin
      step();
    end
    if (now_edge - start >= limit) fail($sformatf("no window closing within %0d edges", limit));
  endtask

  // Wait until the model has aligned again
  task automatic wait_aligned(int limit);
    int start;
    start = now_edge;
    while (!(m_aligned && al_state == AlDone) && now_edge - start < limit) step();
    if (now_edge - start >= limit) fail($sformatf("not aligned within %0d edges", limit));
  endtask

  task automatic expect_phase();
    // Fixed phase: header beats of aligned crossings sit at P + 4 + 10 k
    if (m_aligned && ((cur_r - last_p - 4) % 10 != 0 || cur_r < last_p + 4)) begin
      fail($sformatf("header beat %0d off the grid of P %0d", cur_r, last_p));
    end
  endtask

  // Link status watch of the timing lane cases
  bit                 watch_on = 0;
  int                 watch_lane;
  int                 watch_from;
  int                 watch_unmask;
  logic   [Lanes-1:0] watch_masked;
  int                 watch_header;
  int                 watch_late;
  int                 watch_read;
  longint             watch_bits   [Lanes];

  function automatic void watch_start(int lane, logic [Lanes-1:0] masked);
    watch_lane   = lane;
    watch_from   = cur_r;
    watch_header = cur_r;
    watch_unmask = (masked != 0) ? 32'h7FFF_FFFF : NoEdge;
    watch_masked = masked;
    watch_late   = 0;
    watch_read   = 0;
    for (int index = 0; index < Lanes; index++) watch_bits[index] = 0;
    watch_on = 1;
  endfunction

  function automatic bit watch_missing(int lane, int header);
    return (header < watch_unmask && watch_masked[lane]) || lane == watch_lane;
  endfunction

  // Check the link status of the crossing read from edge watch_header
  function automatic void watch_close();
    bit late;
    bit raised;
    if (status.valid !== 1'b1 || status.aligned !== 1'b1) begin
      fail($sformatf(
           "watch: crossing from %0d has status valid %0b aligned %0b",
           watch_header,
           status.valid,
           status.aligned
           ));
      return;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      bit missing;
      missing = watch_missing(lane, watch_header);
      if (status.lane[lane].missing !== missing || status.lane[lane].crc_error !== 1'b0) begin
        fail($sformatf(
             "watch: crossing from %0d lane %0d missing %0b crc %0b, expected %0b 0",
             watch_header,
             lane,
             status.lane[lane].missing,
             status.lane[lane].crc_error,
             missing
             ));
      end
    end

    // Every unmasked crossing of the late lane is missing, and the 16th raises realign_needed
    late = watch_lane >= 0 && !(watch_header < watch_unmask && watch_masked[watch_lane]);
    if (late) watch_late++;
    raised = watch_late >= 16;
    if (status.realign_needed !== raised) begin
      fail($sformatf(
           "watch: crossing from %0d, late crossing %0d, realign_needed %0b, expected %0b",
           watch_header,
           watch_late,
           status.realign_needed,
           raised
           ));
    end
    watch_read++;
  endfunction

  // Count the out-of-time bits of each timing lane, which must be zero while it is missing
  function automatic void watch_beat();
    for (int lane = TowerLaneCount; lane < Lanes; lane++) begin
      int ones;
      ones = 0;
      for (int column = 0; column < Columns; column++) begin
        ones += int'(raw.out_of_time[group_row(lane)][column].ecal) +
            int'(raw.out_of_time[group_row(lane)][column].hcal);
      end
      if (ones != 0 && watch_missing(lane, watch_header)) begin
        fail($sformatf(
             "watch: crossing from %0d beat %0d lane %0d has %0d bits while missing",
             watch_header,
             raw.tag.beat,
             lane,
             ones
             ));
      end
      watch_bits[lane] += ones;
    end
  endfunction

  // Follow every crossing read while the watch runs
  always @(negedge clk) begin
    if (watch_on && !drive_reset && raw.tag.valid === 1'b1) begin
      if (raw.tag.beat == 0) begin
        if (watch_header >= watch_from) watch_close();
        watch_header = edge_count + 1;
      end else if (watch_header >= watch_from) begin
        watch_beat();
      end
    end
  end

  // Stop the watch, checking that every timing lane read has sent bits
  task automatic watch_stop(string name);
    watch_on = 0;
    for (int lane = TowerLaneCount; lane < Lanes; lane++) begin
      if (lane != watch_lane && watch_bits[lane] == 0)
        fail($sformatf("%s: lane %0d sent no bit", name, lane));
    end
    $display("[%0d] %s: %0d crossings watched, %0d late", now_edge, name, watch_read, watch_late);
  endtask

  // Read every tower lane counter, which must stay at zero
  task automatic expect_quiet_towers(string name);
    for (int lane = 0; lane < TowerLaneCount; lane++) begin
      for (int kind = 0; kind < 4; kind++) begin
        logic [31:0] data;
        int at;
        reg_read(RegLaneCounters + 16'(16 * lane + 4 * kind), data, at);
        if (data !== 32'h0)
          fail($sformatf("%s: lane %0d counter %0d read %0d", name, lane, kind, data));
        if (counted(lane, kind, at) != 0)
          fail($sformatf("model: %s: lane %0d counted", name, lane));
      end
    end
    $display("[%0d] %s: tower lane counters at zero", now_edge, name);
  endtask

  // Clear the counters of the timing lanes, the late count of `first` before the others
  task automatic clear_timing_counters(int first);
    reg_write(RegLaneCounters + 16'(16 * first + 4 * KindLate), 32'h0);
    for (int lane = TowerLaneCount; lane < Lanes; lane++) begin
      for (int kind = 0; kind < 4; kind++) begin
        if (lane != first || kind != KindLate)
          reg_write(RegLaneCounters + 16'(16 * lane + 4 * kind), 32'h0);
      end
    end
  endtask

  // Read the counters of every timing lane. The late lane's count is read at beat 5, where it
  // holds exactly the late crossings closed so far, and every other count must be zero.
  task automatic expect_timing_counters(int lane_x, string name);
    logic [31:0] data;
    int at;
    int expected;
    while ((now_edge - cur_r) != 4) step();
    expected = watch_late;
    reg_read(RegLaneCounters + 16'(16 * lane_x + 4 * KindLate), data, at);
    if (data !== 32'(expected))
      fail($sformatf("%s: LANE_LATE read %0d, expected %0d", name, data, expected));
    else $display("[%0d] %s: LANE_LATE = %0d", now_edge, name, data);
    if (counted(lane_x, KindLate, at) != expected) begin
      fail($sformatf("model: %s: late crossings differ from the %0d watched", name, expected));
    end
    for (int lane = TowerLaneCount; lane < Lanes; lane++) begin
      for (int kind = 0; kind < 4; kind++) begin
        if (lane != lane_x || kind != KindLate) begin
          reg_read(RegLaneCounters + 16'(16 * lane + 4 * kind), data, at);
          if (data !== 32'h0) begin
            fail($sformatf("%s: lane %0d counter %0d read %0d", name, lane, kind, data));
          end
          if (counted(lane, kind, at) != 0)
            fail($sformatf("model: %s: lane %0d counted", name, lane));
        end
      end
    end
  endtask

  // Scenario
  int skew[Lanes];
  int skew_max;
  initial begin
    logic [31:0] data;
    int at;
    int base;
    int frame;
    int edge_z;
    int lane_crc;
    int lane_lost;
    int lane_late;
    int lane_wrong;
    int lane_masked;
    int lane_early;
    int lane_hole;
    int lane_glitch;
    int lane_too_early;
    int lane_behind;
    int offset;
    int last_old;
    int target;
    int count;
    int lane_x;
    int lock_at;
    int wait_end;
    int load_at;
    int windows;
    int lane_peer;
    int lane_limit;
    int tower_base;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_l1c_link_rx: seed %0d", seed);

    // Reference CRC
    begin
      byte unsigned check[];
      check = new[9];
      foreach (check[index]) check[index] = byte'("1" + index);
      if (crc_bytes(check) !== 32'hFC89_1918) fail("CRC reference function");
    end

    for (int lane = 0; lane < Lanes; lane++) begin
      src_on[lane] = 0;
      src_base[lane] = 0;
      src_drop_from[lane] = NoEdge;
      src_drop_to[lane] = NoEdge;
      src_bad_crc[lane] = -1;
      src_wrong[lane] = 0;
      src_hole[lane] = NoEdge;
      src_stray[lane] = NoEdge;
      src_bad_id[lane] = NoEdge;
    end
    cfg.bank = 1'b0;
    cfg.quadrant = '0;
    cfg.eta_side = 1'b0;
    cfg.orbit_length = crossing_t'(Orbit);
    drive_orbit = Orbit;
    check_realign = 1;
    model_reset();
    in_reset = 1;
    crossings_read = 0;
    late_resumes = 0;
    align_count = 0;

    // Reset, then a register access in the first cycle after it
    $display("== reset and first-cycle register access");
    drive_reset = 1;
    run(4);
    drive_reset = 0;
    expect_reg(RegLockConfig, LockConfigReset, "LOCK_CONFIG after reset");
    if (r0 != now_edge - 1) fail($sformatf("first access not at R0 (%0d, %0d)", r0, now_edge));
    reg_write(RegLockConfig, 32'h0028_0303);
    expect_reg(RegLockConfig, 32'h0028_0303, "LOCK_CONFIG");
    expect_reg(RegLaneMask, 32'(TimingLaneSet), "LANE_MASK");
    if (LaneMaskReset !== TimingLaneSet) fail("package LaneMaskReset is not the timing lanes");
    run(60);
    if (cur_r != r0 + 10 + 10 * cur_serial) fail("free-running timebase off R0 + 10 + 10 j");

    // Skewed tower lanes, alignment with the timing links absent and masked from reset
    $display("== skewed tower lanes, timing lanes absent, first alignment");
    skew_max = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      skew[lane] = $urandom_range(0, 16);
      if (skew[lane] > skew_max) skew_max = skew[lane];
    end
    skew[$urandom_range(0, TowerLaneCount-1)] = 0;
    skew[$urandom_range(0, TowerLaneCount-1)] = 16;
    base = now_edge + 37;
    lanes_start(base, skew);
    for (int lane = TowerLaneCount; lane < Lanes; lane++) src_on[lane] = 0;
    wait_alignment(1, 12 * Orbit * 10);
    if (!al_wait_by_lock) fail("model: lock wait ran to its timeout with the timing lanes absent");
    run(3 * Orbit * 10);
    expect_phase();
    expect_reg(RegLaneLocked, 32'(TowerLaneSet), "LANE_LOCKED");
    expect_reg(RegLaneAligned, 32'(m_lane_aligned), "LANE_ALIGNED");
    if (m_lane_aligned != TowerLaneSet) fail("model: not every tower lane aligned");
    expect_counter(-1, 0, "CNT_ALIGNMENT");
    if (ev_alignment.size() != 0) fail("model: absent timing lanes counted out of alignment");
    if (sticky) fail("model: absent timing lanes raised realign_needed");
    check_lane_counters();
    for (int lane = TowerLaneCount; lane < Lanes; lane++) begin
      for (int kind = 0; kind < 4; kind++) begin
        if (ev_lane[lane][kind].size() != 0) fail($sformatf("model: lane %0d counted", lane));
      end
      if (!exp_status_missing[lane]) fail($sformatf("model: lane %0d not missing", lane));
    end

    // Bring the timing lanes up at the largest skew, unmask them and resync
    $display("== timing lanes unmasked, realigned at the largest skew");
    for (int lane = 0; lane < Lanes; lane++) begin
      skew[lane] = timing_lane(lane) ? 16 : $urandom_range(0, 16);
    end
    skew[$urandom_range(0, TowerLaneCount-1)] = 0;
    base = now_edge + 25;
    lanes_start(base, skew);
    run(4 * 10);
    reg_write(RegLaneMask, 32'h0);
    expect_reg(RegLaneMask, 32'h0, "LANE_MASK");
    drive_realign = 1;
    step();
    wait_alignment(align_count + 1, 6 * Orbit * 10);
    run(2 * Orbit * 10);
    expect_phase();
    expect_reg(RegLaneLocked, 32'(AllLanes), "LANE_LOCKED");
    expect_reg(RegLaneAligned, 32'(m_lane_aligned), "LANE_ALIGNED");
    if (m_lane_aligned != AllLanes) fail("model: not every lane aligned");
    expect_counter(-1, 0, "CNT_ALIGNMENT");
    check_lane_counters();
    if (timing_bits_seen == 0) fail("no timing bit seen");
    $display("[%0d] %0d timing bits seen", now_edge, timing_bits_seen);

    // A timing lane with a CRC error keeps its bits, a masked or lost one reads as zero
    $display("== timing lane CRC error, mask and loss");
    lane_x = TowerLaneCount + $urandom_range(0, 2);
    frame = frame_at(lane_x, now_edge) + 3;
    src_bad_crc[lane_x] = frame;
    run(8 * 10);
    if (ev_lane[lane_x][KindCrc].size() != 1) fail("model: timing lane CRC error not seen");
    expect_counter(lane_x, KindCrc, "LANE_CRC timing lane");
    lane_x = TowerLaneCount + (lane_x - TowerLaneCount + 1) % 3;
    while ((now_edge - cur_r) != 2) step();
    reg_write(RegLaneMask, 32'(1 << lane_x));
    run(2 * 10);
    if (sel_p[lane_x] >= 0 || !exp_status_missing[lane_x]) fail("model: masked timing lane read");
    run(4 * 10);
    while ((now_edge - cur_r) != 2) step();
    reg_write(RegLaneMask, 32'h0);
    run(4 * 10);
    if (sel_p[lane_x] < 0) fail("model: timing lane not read after the mask");
    lane_x = TowerLaneCount + (lane_x - TowerLaneCount + 1) % 3;
    frame = frame_at(lane_x, now_edge) + 2;
    src_drop_from[lane_x] = header_edge(lane_x, frame) + 3;
    src_drop_to[lane_x] = header_edge(lane_x, frame + 3);
    run(8 * 10);
    expect_counter(lane_x, KindLate, "LANE_LATE lost timing lane");
    expect_counter(lane_x, KindCrc, "LANE_CRC lost timing lane");
    if (ev_lane[lane_x][KindLate].size() == 0) fail("model: lost timing lane not late");
    run(Orbit * 10);
    check_lane_counters();

    // Clear every lane counter
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int kind = 0; kind < 4; kind++) begin
        reg_write(RegLaneCounters + 16'(16 * lane + 4 * kind), 32'hDEAD_BEEF);
      end
    end
    check_lane_counters();

    // CRC error on one frame
    $display("== CRC error");
    lane_crc = $urandom_range(0, Lanes - 1);
    frame = frame_at(lane_crc, now_edge) + 5;
    src_bad_crc[lane_crc] = frame;
    run(20 * 10);
    if (ev_lane[lane_crc][KindCrc].size() != 1) begin
      fail($sformatf(
           "model: lane %0d has %0d CRC errors", lane_crc, ev_lane[lane_crc][KindCrc].size()));
    end
    expect_counter(lane_crc, KindCrc, "LANE_CRC");
    if (total_events(KindCrc) != 1) fail("model: CRC errors on other lanes");

    // One payload word not received, with a correct CRC
    $display("== payload word not received");
    lane_hole = (lane_crc + 3) % Lanes;
    frame = frame_at(lane_hole, now_edge) + 4;
    src_hole[lane_hole] = header_edge(lane_hole, frame) + 6;
    run(10 * 10);
    if (ev_lane[lane_hole][KindCrc].size() != 1) fail("model: hole not flagged once");
    expect_counter(lane_hole, KindCrc, "LANE_CRC lane with a hole");

    // A control flag on a payload word, and a header with another lane's id
    $display("== header errors");
    lane_glitch = (lane_crc + 11) % Lanes;
    frame = frame_at(lane_glitch, now_edge) + 3;
    src_stray[lane_glitch] = header_edge(lane_glitch, frame) + 4;
    src_bad_id[lane_glitch] = header_edge(lane_glitch, frame + 4);
    run(12 * 10);
    // The header after the bad one skips a crossing, which counts as well
    if (ev_lane[lane_glitch][KindHeader].size() != 3) fail("model: header errors not seen");
    if (ev_lane[lane_glitch][KindCrc].size() != 1)
      fail("model: frame before the bad id not flagged");
    expect_counter(lane_glitch, KindHeader, "LANE_HEADER glitch lane");
    expect_counter(lane_glitch, KindCrc, "LANE_CRC glitch lane");
    expect_counter(lane_glitch, KindLate, "LANE_LATE glitch lane");

    // Lane lost in mid-frame, then back
    $display("== lane lost in mid-frame");
    lane_lost = (lane_crc + 7) % Lanes;
    frame = frame_at(lane_lost, now_edge) + 3;
    src_drop_from[lane_lost] = header_edge(lane_lost, frame) + 5;
    src_drop_to[lane_lost] = header_edge(lane_lost, frame + 25) + 3;
    run(45 * 10);
    expect_counter(lane_lost, KindHeader, "LANE_HEADER lost lane");
    expect_counter(lane_lost, KindLockLoss, "LANE_LOCK_LOSS lost lane");
    expect_counter(lane_lost, KindLate, "LANE_LATE lost lane");
    expect_counter(lane_lost, KindCrc, "LANE_CRC lost lane");
    if (ev_lane[lane_lost][KindCrc].size() != 1) fail("model: lost lane not flagged once");
    if (ev_lane[lane_lost][KindLockLoss].size() != 1) fail("model: lost lane lock loss");
    if (!sticky) fail("model: realign_needed not raised by the lost lane");
    if (sel_p[lane_lost] < 0) fail("model: lost lane did not rejoin");

    // Masked lane
    $display("== masked lane");
    lane_masked = (lane_lost + 5) % Lanes;
    while ((now_edge - cur_r) != 2) step();
    reg_write(RegLaneMask, 32'(1 << lane_masked));
    run(10 * 10);
    if (!status.lane[lane_masked].missing && status.valid) fail("masked lane not missing");
    while ((now_edge - cur_r) != 2) step();
    reg_write(RegLaneMask, 32'h0);
    run(10 * 10);
    expect_counter(lane_masked, KindLate, "LANE_LATE masked lane");

    // Bank switch at the next crossing 0
    $display("== bank switch");
    while (cur_crossing != 30) step();
    drive_switch = 1;
    run(Orbit * 10 + 20);
    if (drive_switch) fail("bank did not flip");
    if (!m_bank) fail("model: bank not flipped");

    // On-time limits: lanes kept out of the alignment by the mask, then unmasked
    $display("== on-time limits");
    lane_early = $urandom_range(0, Lanes - 1);
    lane_too_early = (lane_early + 1) % Lanes;
    lane_behind = (lane_early + 2) % Lanes;
    for (int lane = 0; lane < Lanes; lane++) skew[lane] = 30 + $urandom_range(0, 16);
    skew[(lane_early+3)%Lanes] = 30;
    skew[(lane_early+4)%Lanes] = 46;
    skew[lane_early] = 46 - OnTimeSpan;
    skew[lane_too_early] = 46 - OnTimeSpan - 1;
    skew[lane_behind] = 47;
    base = now_edge + 5;
    lanes_start(base, skew);
    reg_write(RegLaneMask, 32'((1 << lane_early) | (1 << lane_too_early) | (1 << lane_behind)));
    run(10 * 10);
    drive_realign = 1;
    step();
    wait_alignment(align_count + 1, 6 * Orbit * 10);
    if (last_p != header_edge((lane_early + 4) % Lanes, frame_at((lane_early + 4) % Lanes, last_p)))
      fail("model: P not at the latest lane");

    // Clear the early lane's late count, which an earlier case on the same lane may have raised
    reg_write(RegLaneCounters + 16'(16 * lane_early + 4 * KindLate), 32'h0);
    while ((now_edge - cur_r) != 2) step();
    reg_write(RegLaneMask, 32'h0);
    run(4 * 10);
    if (sel_p[lane_early] != cur_r - 4 - OnTimeSpan) fail("model: lane at P - 27 not read");
    if (sel_p[lane_too_early] >= 0) fail("model: lane at P - 28 read");
    if (sel_p[lane_behind] >= 0) fail("model: lane at P + 1 read");
    run(Orbit * 10);
    expect_counter(lane_too_early, KindLate, "LANE_LATE lane at P - 28");
    expect_counter(lane_behind, KindLate, "LANE_LATE lane at P + 1");
    expect_counter(lane_early, KindLate, "LANE_LATE lane at P - 27");
    if (ev_lane[lane_early][KindLate].size() != 0) fail("model: lane at P - 27 counted late");
    for (int lane = 0; lane < Lanes; lane++) skew[lane] = $urandom_range(0, 16);
    base = now_edge + 5;
    lanes_start(base, skew);
    run(20 * 10);

    // Realign with a lane locking late and a lane with wrong crossing numbers
    $display("== realign, late lane and wrong crossing numbers");
    lane_late  = (lane_masked + 3) % Lanes;
    lane_wrong = (lane_late + 4) % Lanes;

    // Move the late lane back to the latest lane that stays aligned. With few lanes it can
    // otherwise come after P and never be read.
    skew_max   = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (lane != lane_late && lane != lane_wrong && skew[lane] > skew_max) skew_max = skew[lane];
    end
    if (skew[lane_late] > skew_max) begin
      skew[lane_late] = skew_max;
      src_base[lane_late] = base + skew_max;
    end
    src_on[lane_late] = 0;
    src_wrong[lane_wrong] = 1;
    run(20 * 10);
    drive_realign = 1;
    step();
    wait_alignment(align_count + 1, 6 * Orbit * 10);
    if (m_lane_aligned[lane_late] || m_lane_aligned[lane_wrong]) fail("model: bad lanes aligned");
    if ((m_lane_aligned | (1 << lane_late) | (1 << lane_wrong)) != AllLanes) begin
      fail("model: good lanes not aligned");
    end
    run(30 * 10);
    src_on[lane_late] = 1;
    run(Orbit * 10);
    expect_phase();
    expect_reg(RegLaneAligned, 32'(m_lane_aligned), "LANE_ALIGNED");
    expect_counter(-1, 0, "CNT_ALIGNMENT");
    if (ev_alignment.size() != 1) fail("model: CNT_ALIGNMENT should count the wrong lane only");
    expect_counter(lane_late, KindLate, "LANE_LATE late lane");
    expect_counter(lane_wrong, KindHeader, "LANE_HEADER wrong lane");
    expect_counter(lane_wrong, KindLate, "LANE_LATE wrong lane");
    if (sel_p[lane_late] < 0) fail("model: late lane did not rejoin");
    if (sel_p[lane_wrong] >= 0) fail("model: wrong lane read");
    if (ev_lane[lane_late][KindLate].size() == 0) fail("model: late lane not counted");
    check_lane_counters();
    src_wrong[lane_wrong] = 0;

    // Quiet rule: half the lanes 16 edges after the others, search from edge 6
    $display("== quiet rule");
    for (int lane = 0; lane < Lanes; lane++) skew[lane] = (lane < Lanes / 2) ? 0 : 16;
    base = now_edge + 20;
    lanes_start(base, skew);
    run(4 * Orbit * 10);
    edge_z = header_edge(0, ((now_edge - base) / (Orbit * 10) + 1) * Orbit);
    while (now_edge < edge_z + 7 - 1) step();
    drive_realign = 1;
    step();
    if (now_edge != edge_z + 7) fail("realign not at Z + 7");
    wait_alignment(align_count + 1, 3 * Orbit * 10);
    if (last_w0 != edge_z + Orbit * 10)
      fail($sformatf("window at %0d, expected %0d", last_w0, edge_z + Orbit * 10));
    if (last_p != edge_z + Orbit * 10 + 16) fail("P not at the late half");
    if (m_lane_aligned != AllLanes) fail("model: quiet case not fully aligned");
    run(2 * Orbit * 10);
    expect_reg(RegLaneAligned, 32'(AllLanes), "LANE_ALIGNED quiet case");
    expect_phase();

    // Sixteen quiet edges open the window, fifteen do not
    for (int quiet = 16; quiet >= 15; quiet--) begin
      $display("== quiet rule, %0d quiet edges", quiet);
      edge_z = header_edge(0, ((now_edge - base) / (Orbit * 10) + 1) * Orbit);
      while (now_edge < edge_z - quiet) step();
      drive_realign = 1;
      step();
      wait_alignment(align_count + 1, 3 * Orbit * 10);
      if (last_w0 != edge_z + ((quiet == 16) ? 0 : Orbit * 10)) begin
        fail($sformatf(
             "window at %0d, expected %0d", last_w0, edge_z + ((quiet == 16) ? 0 : Orbit * 10)));
      end
      run(Orbit * 10);
    end

    // Reset in mid-traffic, with an access in the first cycle after it
    $display("== reset in mid-traffic");
    while ((now_edge - cur_r) != 6) step();
    drive_reset = 1;
    run(3);
    drive_reset = 0;
    expect_reg(RegLaneMask, 32'(TimingLaneSet), "LANE_MASK first cycle after reset");
    reg_write(RegLockConfig, 32'h0028_0101);
    wait_alignment(align_count + 1, 12 * Orbit * 10);
    run(3 * Orbit * 10);
    expect_phase();
    check_lane_counters();
    expect_reg(RegLaneAligned, 32'(m_lane_aligned), "LANE_ALIGNED after reset");
    if (m_lane_aligned != TowerLaneSet) fail("model: timing lanes aligned while masked");

    // Unmask the running timing lanes and resync
    reg_write(RegLaneMask, 32'h0);
    drive_realign = 1;
    step();
    wait_alignment(align_count + 1, 6 * Orbit * 10);
    run(2 * Orbit * 10);
    expect_phase();
    expect_reg(RegLaneAligned, 32'(m_lane_aligned), "LANE_ALIGNED after unmasking");
    if (m_lane_aligned != AllLanes) fail("model: not every lane aligned after unmasking");

    // With a loss setting of one the lane unlocks before its last frame is read
    $display("== lane lost in mid-frame, loss 1");
    lane_lost = (lane_lost + 9) % Lanes;
    frame = frame_at(lane_lost, now_edge) + 3;
    src_drop_from[lane_lost] = header_edge(lane_lost, frame) + 5;
    src_drop_to[lane_lost] = header_edge(lane_lost, frame + 4);
    run(10 * 10);
    if (ev_lane[lane_lost][KindCrc].size() != 1) fail("model: lost frame not flagged");
    if (ev_lane[lane_lost][KindLockLoss].size() != 1) fail("model: loss 1 lock loss");
    if (sel_p[lane_lost] < 0) fail("model: lane did not relock at once");
    expect_counter(lane_lost, KindCrc, "LANE_CRC lost lane");
    expect_counter(lane_lost, KindLockLoss, "LANE_LOCK_LOSS lost lane");
    expect_counter(lane_lost, KindLate, "LANE_LATE lost lane");
    check_lane_counters();

    // Realign at the window close, in the idle time of the switch and just after it, for every
    // offset between the old read grid and the new one
    $display("== realign during the switch wait");
    for (offset = 0; offset < 10; offset++) begin
      for (int choice = 0; choice < 5; choice++) begin
        base = cur_r + 20 + offset;
        lanes_start(base, skew);
        run(10);
        drive_realign = 1;
        step();
        wait_window_close(3 * Orbit * 10);
        step();
        last_old = (next_r != sw_r) ? next_r : cur_r;
        case (choice)
          0: target = now_edge + 1;
          1: target = last_old + 8;
          2: target = (last_old + 8 + sw_r - 2) / 2;
          3: target = sw_r - 2;
          default: target = sw_r - 1;
        endcase
        if (target <= now_edge) target = now_edge + 1;
        count = align_count + ((target > sw_r - 2) ? 2 : 1);
        while (now_edge < target - 1) step();
        drive_realign = 1;
        step();
        $display("[%0d] offset %0d: realign %0d edges after the window close, switch at %0d",
                 now_edge, offset, now_edge - (al_w0 + WindowEdges), sw_r);
        wait_aligned(3 * Orbit * 10);
        if (align_count != count) begin
          fail($sformatf("alignment count %0d, expected %0d", align_count, count));
        end
        run(3 * 10);
        expect_phase();
      end
    end
    if (late_resumes == 0) fail("model: no realignment landed in the idle time of a switch");
    $display("%0d realignments restarted the old count late", late_resumes);

    // End the lock wait 16 and 15 edges before a crossing-zero header on a 16-crossing orbit: by
    // the lock of the last lane, by the timeout, and at once with a timeout of 0
    $display("== lock wait on a 16-crossing orbit");
    src_orbit   = 16;
    drive_orbit = 16;
    for (int lane = 0; lane < Lanes; lane++) skew[lane] = 0;
    base = cur_r + 20;
    lanes_start(base, skew);
    reg_write(RegLockConfig, 32'h0028_0303);
    drive_realign = 1;
    step();
    wait_alignment(align_count + 1, 6 * 16 * 10);
    run(2 * 16 * 10);
    lane_x = 5;
    for (int mode = 0; mode < 3; mode++) begin
      for (int lead = 16; lead >= 15; lead--) begin
        edge_z   = header_edge(0, (frame_at(0, now_edge) / 16 + 3) * 16);
        wait_end = edge_z - lead;
        lanes_start(base, skew);
        // Silence lane x from now on, so that it loses its lock
        src_drop_from[lane_x] = now_edge + 2;
        src_drop_to[lane_x]   = edge_z + 4 * 16 * 10;
        if (mode == 0) begin
          // Bring it back on a grid whose third good header, crossing 3, lands on the wait end
          lock_at = wait_end;
          src_base[lane_x] = lock_at - 10 * (16 * 8 + 3);
          src_drop_to[lane_x] = lock_at - 20;
          reg_write(RegLockConfig, 32'h0028_0303);
          while (now_edge < wait_end - 101) step();
        end else if (mode == 1) begin
          reg_write(RegLockConfig, 32'h0005_0303);
          while (now_edge < wait_end - 50) step();
        end else begin
          reg_write(RegLockConfig, 32'h0000_0303);
          while (now_edge < wait_end) step();
        end
        if (rx_state[lane_x] == RxLocked) fail("lane x still locked at the realignment");
        drive_realign = 1;
        step();
        $display("[%0d] mode %0d: realignment from %0d, wait end %0d, crossing zero at %0d",
                 now_edge, mode, now_edge - 1, wait_end, edge_z);
        while (now_edge < edge_z + 2) step();
        if (al_search != wait_end) begin
          fail($sformatf("model: lock wait ended at %0d, expected %0d", al_search, wait_end));
        end
        wait_window_close(3 * 16 * 10);
        // Missing the first crossing zero, the window opens at the next one, which is lane x's own
        // when it is back
        if (lead == 16) target = edge_z;
        else if (mode == 0) target = lock_at + 10 * (16 - 3);
        else target = edge_z + 16 * 10;
        if (al_w0 != target) fail($sformatf("window at %0d, expected %0d", al_w0, target));
        wait_aligned(3 * 16 * 10);
        run(16 * 10);
        expect_phase();
        check_lane_counters();
        expect_reg(RegLaneAligned, 32'(m_lane_aligned), "LANE_ALIGNED after the lock wait");
      end
    end

    // Write an orbit length on the edge at which both timebases take it, and one edge later
    $display("== orbit length at the switch");
    lanes_start(base, skew);
    reg_write(RegLockConfig, 32'h0028_0303);
    run(6 * 10);
    for (int late = 0; late < 2; late++) begin
      drive_realign = 1;
      step();
      wait_window_close(3 * 16 * 10);
      step();
      load_at = sw_r + 10;
      while (now_edge < load_at - 1 + late) step();
      drive_orbit = 20;
      step();
      if (now_edge != load_at + late) fail("orbit length written on the wrong edge");
      run(2);
      if (orbit_eff != ((late == 0) ? 20 : 16)) begin
        fail($sformatf("model: orbit %0d taken with the write %0d edges late", orbit_eff, late));
      end
      // Let both wraps show in the tags before the lanes' orbit is restored
      run(22 * 10);
      drive_orbit = 16;
      run(2 * 10);
    end
    drive_realign = 1;
    step();
    wait_aligned(3 * 16 * 10);
    run(16 * 10);
    if (orbit_eff != 16) fail("model: orbit length not restored");
    expect_phase();

    // Realign with the latest arrival 5 and 15 edges after the window opens, on every offset of
    // the old read grid, so that on one offset the new schedule starts on the last window edge.
    // The lanes relock with a verify setting of zero. The specification gives the field as 1 to
    // 15, and the header found in hunt always counts, so the test expects a lane to lock on its
    // first header, as with a setting of one.
    $display("== new schedule on the last window edge, verify 0");
    reg_write(RegLockConfig, 32'h0028_0300);
    for (int spread = 5; spread <= 15; spread += 10) begin
      for (int lane = 0; lane < Lanes; lane++) skew[lane] = $urandom_range(0, spread);
      skew[0] = 0;
      skew[Lanes-1] = spread;
      for (offset = 0; offset < 10; offset++) begin
        base = cur_r + 20 + offset;
        lanes_start(base, skew);
        run(8 * 10);
        drive_realign = 1;
        step();
        wait_aligned(4 * 16 * 10);
        $display("[%0d] spread %0d offset %0d: window at %0d, P %0d", now_edge, spread, offset,
                 al_w0, last_p);
        run(2 * 10);
        expect_phase();
        if (last_p - al_w0 != spread) fail("model: spread not reached");
        expect_reg(RegLaneAligned, 32'(m_lane_aligned), "LANE_ALIGNED");
      end
    end
    reg_write(RegLockConfig, 32'h0028_0303);

    // Clear the alignment counter by a write after a lane with wrong crossing numbers is counted
    $display("== CNT_ALIGNMENT cleared by a write");
    lane_wrong = $urandom_range(0, Lanes - 1);
    src_wrong[lane_wrong] = 1;
    run(20 * 10);
    drive_realign = 1;
    step();
    wait_alignment(align_count + 1, 6 * 16 * 10);
    run(2 * 10);
    expect_counter(-1, 0, "CNT_ALIGNMENT");
    if (ev_alignment.size() == 0) fail("model: no lane out of alignment");
    reg_write(RegCntAlignment, 32'hFFFF_FFFF);
    expect_counter(-1, 0, "CNT_ALIGNMENT after a write");
    if (ev_alignment.size() != 0) fail("model: CNT_ALIGNMENT not cleared");
    src_wrong[lane_wrong] = 0;

    // Count lanes out of alignment until CNT_ALIGNMENT saturates. Four groups of lanes arrive 40
    // edges apart on the 16-crossing orbit, and a realignment after every window cancels its
    // switch, so each window aligns one group and counts the others.
    $display("== CNT_ALIGNMENT saturated");
    for (int lane = 0; lane < Lanes; lane++) skew[lane] = 40 * (lane % 4);
    base = cur_r + 20;
    lanes_start(base, skew);
    run(8 * 10);
    reg_write(RegCntAlignment, 32'h0);
    windows = 0;
    while (ev_alignment.size() < 16'hFFFF + 2 * Lanes && windows < 40000) begin
      drive_realign = 1;
      step();
      wait_window_close(4 * 16 * 10);
      step();
      windows++;
      if (windows % 1000 == 0) begin
        $display("[%0d] %0d windows, %0d lanes out of alignment", now_edge, windows,
                 ev_alignment.size());
      end
    end
    $display("[%0d] %0d windows, %0d lanes out of alignment", now_edge, windows,
             ev_alignment.size());
    expect_reg(RegCntAlignment, 32'h0000_FFFF, "CNT_ALIGNMENT saturated");
    drive_realign = 1;
    step();
    wait_window_close(4 * 16 * 10);
    run(2 * 10);
    expect_reg(RegCntAlignment, 32'h0000_FFFF, "CNT_ALIGNMENT held at saturation");
    reg_write(RegCntAlignment, 32'h0);
    expect_counter(-1, 0, "CNT_ALIGNMENT after a write");

    // Align every lane again
    for (int lane = 0; lane < Lanes; lane++) skew[lane] = 0;
    lanes_start(base, skew);
    run(8 * 10);
    drive_realign = 1;
    step();
    wait_aligned(6 * 16 * 10);
    run(16 * 10);
    expect_phase();
    expect_reg(RegLaneAligned, 32'(AllLanes), "LANE_ALIGNED at the end");

    // Aim the late and out-of-window cases at each timing lane in turn, leaving the tower lanes
    // running at skew 0 on the 16-crossing orbit
    $display("== timing lane cases, counters cleared");
    tower_base = src_base[0];
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int kind = 0; kind < 4; kind++) begin
        reg_write(RegLaneCounters + 16'(16 * lane + 4 * kind), 32'h0);
      end
    end
    for (int timing = 0; timing < Lanes - TowerLaneCount; timing++) begin
      lane_x = TowerLaneCount + timing;
      lane_peer = TowerLaneCount + (timing + 1) % (Lanes - TowerLaneCount);
      lane_limit = TowerLaneCount + (timing + 2) % (Lanes - TowerLaneCount);

      // Align on the tower lanes alone, then unmask the timing lanes with lane x one edge after
      // P, one lane at P and one at P - 27
      $display("== timing lane %0d one edge behind the latest tower lane", lane_x);
      reg_write(RegLaneMask, 32'(TimingLaneSet));
      src_base[lane_x] = tower_base + 1;
      src_base[lane_peer] = tower_base;
      src_base[lane_limit] = tower_base - OnTimeSpan;
      run(10 * 10);
      reg_write(RegCntAlignment, 32'h0);
      drive_realign = 1;
      step();
      wait_alignment(align_count + 1, 6 * 16 * 10);
      watch_start(lane_x, TimingLaneSet);
      if (last_p != last_w0 || (last_p - tower_base) % (16 * 10) != 0) begin
        fail("model: P not at the crossing-zero header of the tower lanes");
      end
      clear_timing_counters(lane_x);
      while ((now_edge - cur_r) != 2) step();
      reg_write(RegLaneMask, 32'h0);
      watch_unmask = now_edge + 3;
      while (watch_late < 18) step();
      expect_timing_counters(lane_x, "timing lane behind");
      expect_reg(RegLaneLocked, 32'(AllLanes), "LANE_LOCKED");
      expect_reg(RegLaneAligned, 32'(TowerLaneSet), "LANE_ALIGNED");
      expect_reg(RegCntAlignment, 32'h0, "CNT_ALIGNMENT");
      expect_quiet_towers("timing lane behind");
      watch_stop("timing lane behind");
      expect_phase();

      // Open the window with the tower lanes and one timing lane, close it with another timing
      // lane 16 edges later, and send lane x one edge after that
      $display("== timing lane %0d one edge beyond the alignment window", lane_x);
      src_base[lane_x] = tower_base + WindowEdges + 1;
      src_base[lane_peer] = tower_base;
      src_base[lane_limit] = tower_base + WindowEdges;
      run(10 * 10);
      reg_write(RegCntAlignment, 32'h0);
      drive_realign = 1;
      step();
      wait_alignment(align_count + 1, 6 * 16 * 10);
      watch_start(lane_x, '0);
      if ((last_w0 - tower_base) % (16 * 10) != 0 || last_p != last_w0 + WindowEdges) begin
        fail("model: window not from the tower lanes to the last timing lane");
      end
      if (ev_alignment.size() != 1) fail("model: CNT_ALIGNMENT should count lane x alone");
      clear_timing_counters(lane_x);
      while (watch_late < 18) step();
      expect_timing_counters(lane_x, "timing lane beyond the window");
      expect_reg(RegLaneLocked, 32'(AllLanes), "LANE_LOCKED");
      expect_reg(RegLaneAligned, 32'(AllLanes & ~(1 << lane_x)), "LANE_ALIGNED");
      expect_reg(RegCntAlignment, 32'h1, "CNT_ALIGNMENT");
      expect_quiet_towers("timing lane beyond the window");
      watch_stop("timing lane beyond the window");
      expect_phase();
    end

    // Bring the timing lanes back beside the tower lanes, which clears realign_needed
    $display("== timing lanes back at skew 0");
    for (int lane = TowerLaneCount; lane < Lanes; lane++) src_base[lane] = tower_base;
    run(10 * 10);
    drive_realign = 1;
    step();
    wait_alignment(align_count + 1, 6 * 16 * 10);
    watch_start(-1, '0);
    while (watch_read < 4) step();
    watch_stop("timing lanes back");
    expect_phase();
    expect_reg(RegLaneAligned, 32'(AllLanes), "LANE_ALIGNED with the timing lanes back");
    check_lane_counters();

    $display("tb_l1c_link_rx: %0d edges, %0d crossings read, %0d alignments, %0d errors", now_edge,
             crossings_read, align_count, errors);
    if (errors == 0) begin
      $display("PASS tb_l1c_link_rx");
      $finish;
    end else begin
      $display("FAIL tb_l1c_link_rx");
      $fatal(1);
    end
  end

  // Report progress
  always @(posedge clk) begin
    if (edge_count % 5000 == 0 && edge_count > 0) begin
      $display("[%0d] progress: %0d crossings read, %0d alignments, %0d errors", edge_count,
               crossings_read, align_count, errors);
    end
  end

endmodule
