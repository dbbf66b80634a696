// Control unit testbench

module tb_l1c_ctrl;
  import l1c_pkg::*;
  import l1c_tb_random_pkg::*;
  import tb_ctrl_pkg::*;

  localparam int CycleLimit = 200000;
  localparam int PulseLatency = 8;
  localparam int StrobeSpacing = 10;

  // Counter order of the model
  localparam int MRefused = 0;
  localparam int MSingle = 1;
  localparam int MDouble = 2;
  localparam int MPhase = 3;
  localparam int MBc0 = 4;
  localparam int ML1a = 5;
  localparam int EventNumberMask = 'hFF_FFFF;

  // Command bits
  localparam logic [3:0] CmdIdle = 4'b0000;
  localparam logic [3:0] CmdBc0 = 4'b0001;
  localparam logic [3:0] CmdL1a = 4'b0010;
  localparam logic [3:0] CmdResync = 4'b0100;
  localparam logic [3:0] CmdCounterReset = 4'b1000;

  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b0;
  logic                                  psel = 1'b0;
  logic                                  penable = 1'b0;
  logic                                  pwrite = 1'b0;
  logic [        15:0]                   paddr = '0;
  logic [        31:0]                   pwdata = '0;
  logic [         3:0]                   pstrb = '0;
  logic [        31:0]                   prdata;
  logic                                  pready;
  logic                                  pslverr;
  logic                                  fc_valid = 1'b0;
  logic [         7:0]                   fc_word = '0;
  logic                                  busy;
  logic [CfgUnits-1:0][CfgDataWidth-1:0] unit_rdata;

  l1c_cfg_if cfg ();
  l1c_fc_if fc ();
  l1c_link_status_if link ();
  l1c_record_if record ();
  logic spy_busy = 1'b0;

  // Clock, cycle count and watchdog
  always #1 clk = ~clk;

  int   cycle = 0;
  int   errors = 0;
  logic rst_sampled = 1'b0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    rst_sampled <= rst_n;
    if (cycle > CycleLimit) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  // Device under test
  l1c_ctrl dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
      .fc_valid_i  (fc_valid),
      .fc_word_i   (fc_word),
      .busy_o      (busy),
      .cfg         (cfg),
      .unit_rdata_i(unit_rdata),
      .fc          (fc),
      .link        (link),
      .record      (record),
      .spy_busy_i  (spy_busy)
  );

  // Stub units on the configuration bus
  logic [CfgDataWidth-1:0] rdata_link;
  logic [CfgDataWidth-1:0] rdata_readout;
  logic [CfgDataWidth-1:0] rdata_jet;
  logic [CfgDataWidth-1:0] rdata_spy;
  logic [CfgDataWidth-1:0] rdata_tower_cal;

  tb_ctrl_stub_unit #(
      .Own(OwnLink)
  ) u_stub_link (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(cfg.valid),
      .write_i(cfg.write),
      .addr_i (cfg.addr),
      .wdata_i(cfg.wdata),
      .bank_i (cfg.bank),
      .rdata_o(rdata_link)
  );

  tb_ctrl_stub_unit #(
      .Own(OwnReadout)
  ) u_stub_readout (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(cfg.valid),
      .write_i(cfg.write),
      .addr_i (cfg.addr),
      .wdata_i(cfg.wdata),
      .bank_i (cfg.bank),
      .rdata_o(rdata_readout)
  );

  tb_ctrl_stub_unit #(
      .Own(OwnJet)
  ) u_stub_jet (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(cfg.valid),
      .write_i(cfg.write),
      .addr_i (cfg.addr),
      .wdata_i(cfg.wdata),
      .bank_i (cfg.bank),
      .rdata_o(rdata_jet)
  );

  tb_ctrl_stub_unit #(
      .Own(OwnSpy)
  ) u_stub_spy (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(cfg.valid),
      .write_i(cfg.write),
      .addr_i (cfg.addr),
      .wdata_i(cfg.wdata),
      .bank_i (cfg.bank),
      .rdata_o(rdata_spy)
  );

  tb_ctrl_stub_unit #(
      .Own(OwnTowerCal)
  ) u_stub_tower_cal (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(cfg.valid),
      .write_i(cfg.write),
      .addr_i (cfg.addr),
      .wdata_i(cfg.wdata),
      .bank_i (cfg.bank),
      .rdata_o(rdata_tower_cal)
  );

  always_comb begin
    unit_rdata = '0;
    unit_rdata[CfgLinkRx] = rdata_link;
    unit_rdata[CfgReadout] = rdata_readout;
    unit_rdata[CfgJetFinder] = rdata_jet;
    unit_rdata[CfgSpy] = rdata_spy;
    unit_rdata[CfgTowerCal] = rdata_tower_cal;
  end

  // Stub receiver and readout state
  logic link_aligned = 1'b0;
  logic link_bank = 1'b0;
  logic link_bank_flip = 1'b0;
  logic link_align_done = 1'b0;
  logic readout_busy = 1'b0;
  logic readout_drained = 1'b1;

  assign link.valid = 1'b0;
  assign link.serial = '0;
  assign link.crossing = '0;
  assign link.lane = '0;
  assign link.aligned = link_aligned;
  assign link.realign_needed = 1'b0;
  assign link.bank = link_bank;
  assign link.bank_flip = link_bank_flip;
  assign link.align_done = link_align_done;
  assign fc.busy = readout_busy;
  assign fc.drained = readout_drained;

  // Stub framer and readout for the rate counters
  logic                                      record_valid = 1'b0;
  logic [RecordWords-1:0][LaneWordWidth-1:0] record_word = '0;
  logic                                      readout_dropped = 1'b0;
  logic                                      readout_event_sent = 1'b0;

  assign record.valid = record_valid;
  assign record.serial = '0;
  assign record.crossing = '0;
  assign record.word = record_word;
  assign fc.dropped = readout_dropped;
  assign fc.event_sent = readout_event_sent;

  // Reference model state
  bit m_learned, m_error;
  int m_phase, m_candidate, m_run, m_last;
  int m_relearn;
  int m_crossing, m_length, m_length_reg;
  int unsigned m_orbit;
  bit m_bc0_seen, m_enable, m_resync, m_resync_next, m_pending, m_active;
  int unsigned m_count[6];
  int m_event;
  logic [2:0] m_region;
  logic [31:0] exp_stub[2][StubEntries];

  typedef struct {
    int          t;
    int          crossing;
    int unsigned orbit;
    int          number;
  } pulse_t;
  pulse_t l1a_expected[$];
  int resync_expected[$];
  int counter_reset_expected[$];

  typedef struct {
    logic        write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic        bank;
  } request_t;
  request_t requests[$];

  // Rate counter model. Each edge is counted four edges later, when every source of it is known.
  localparam int RateLag = 4;
  localparam int RateResults = 9;
  localparam int RateJetWord = 0;
  localparam int RateEgammaWord = 6;
  localparam int RateTauWord = 12;
  localparam int RateRejectedWord = 23;

  typedef struct {
    int t;
    int et[3];
    int rejected[2];
  } rate_record_t;

  typedef struct {
    int t;
    int select;
    int value;
  } rate_write_t;

  int rm_l1a[$];
  int rm_accepts[$];
  int rm_bc0[$];
  int rm_drop[$];
  int rm_event[$];
  int rm_busy[$];
  int drop_labels[$];
  rate_record_t rm_records[$];
  rate_write_t rm_writes[$];
  bit rm_running;
  int rm_r0;
  int rm_pending[4];
  int rm_register[4];
  int rm_length;
  int rm_threshold[3];
  int rm_orbits;
  int unsigned rm_count[RateResults];
  int unsigned rm_result[RateResults];
  int rm_intervals;

  function automatic void rate_model_reset();
    rm_l1a.delete();
    rm_accepts.delete();
    rm_bc0.delete();
    rm_drop.delete();
    rm_event.delete();
    rm_busy.delete();
    drop_labels.delete();
    rm_records.delete();
    rm_writes.delete();
    rm_running = 0;
    rm_r0 = 0;
    rm_pending = '{1, 0, 0, 0};
    rm_register = '{1, 0, 0, 0};
    rm_length = 1;
    rm_threshold = '{0, 0, 0};
    rm_orbits = 0;
    rm_count = '{default: 0};
    rm_result = '{default: 0};
    rm_intervals = 0;
  endfunction

  // Pop the entries up to an edge and count those of that edge
  function automatic int take(ref int queue[$], input int label);
    int found;
    found = 0;
    while (queue.size() > 0 && queue[0] <= label) begin
      if (queue[0] == label) found++;
      void'(queue.pop_front());
    end
    return found;
  endfunction

  function automatic void rate_count(int index, int amount);
    longint unsigned total;
    total = longint'(rm_count[index]) + longint'(amount);
    rm_count[index] = total > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(total);
  endfunction

  function automatic void rate_process(int label);
    while (rm_writes.size() > 0 && rm_writes[0].t <= label) begin
      rm_pending[rm_writes[0].select] = rm_writes[0].value;
      void'(rm_writes.pop_front());
    end
    rate_count(3, take(rm_l1a, label));
    rate_count(4, take(rm_event, label));
    rate_count(5, take(rm_drop, label));
    rate_count(6, take(rm_busy, label));
    while (rm_records.size() > 0 && rm_records[0].t <= label) begin
      if (rm_records[0].t == label) begin
        for (int class_index = 0; class_index < 3; class_index++) begin
          int threshold;
          threshold = rm_threshold[class_index] == 0 ? 1 : rm_threshold[class_index];
          if (rm_records[0].et[class_index] >= threshold) rate_count(class_index, 1);
        end
        rate_count(7, rm_records[0].rejected[0]);
        rate_count(8, rm_records[0].rejected[1]);
      end
      void'(rm_records.pop_front());
    end
    if (take(rm_bc0, label) > 0) begin
      rm_orbits++;
      if (rm_orbits >= (rm_length == 0 ? 1 : rm_length)) begin
        rm_result = rm_count;
        rm_count  = '{default: 0};
        rm_intervals++;
        rm_orbits = 0;
        rm_length = rm_pending[0];
        for (int class_index = 0; class_index < 3; class_index++) begin
          rm_threshold[class_index] = rm_pending[class_index+1];
        end
      end
    end
  endfunction

  task automatic model_reset();
    m_learned = 0;
    m_error = 0;
    m_phase = 0;
    m_candidate = -1;
    m_run = 0;
    m_last = -100;
    m_relearn = 8;
    m_crossing = 0;
    m_length = 3564;
    m_length_reg = 3564;
    m_orbit = 0;
    m_bc0_seen = 0;
    m_enable = 0;
    m_resync = 0;
    m_resync_next = 0;
    m_pending = 0;
    m_active = 0;
    m_region = '0;
    foreach (m_count[i]) m_count[i] = 0;
    m_event = 0;
    for (int entry = 0; entry < StubEntries; entry++) begin
      exp_stub[0][entry] = StubReset[entry];
      exp_stub[1][entry] = StubReset[entry];
    end
    l1a_expected.delete();
    resync_expected.delete();
    counter_reset_expected.delete();
  endtask

  function automatic bit model_busy();
    return m_resync || !m_enable || m_error || !m_bc0_seen || readout_busy;
  endfunction

  // Apply one strobe to the model, at TB cycle t
  task automatic model_strobe(logic [7:0] word, int t);
    int         phase;
    bit         same_run;
    int         run;
    int         limit;
    bit         on_phase;
    bit         decode;
    bit         relearn;
    int         distance;
    logic [3:0] command;
    bit         allowed;
    phase = t % StrobeSpacing;
    decode = 0;
    relearn = 0;
    same_run = phase == m_candidate && t - m_last == StrobeSpacing && m_run > 0;
    run = same_run ? (m_run < 15 ? m_run + 1 : 15) : 1;
    limit = m_relearn == 0 ? 1 : m_relearn;
    on_phase = m_learned && phase == m_phase;
    if (!m_learned) begin
      m_learned = 1;
      m_phase = phase;
      decode = 1;
    end else if (run >= limit && (m_error || !on_phase)) begin
      relearn = !on_phase;
      m_phase = phase;
      m_error = 0;
      decode  = 1;
    end else if (on_phase) begin
      decode = 1;
    end else begin
      m_error = 1;
      m_count[MPhase]++;
    end
    m_candidate = phase;
    m_run = run;
    m_last = t;
    if (!decode) return;

    distance = fc_nearest(word, command);
    if (distance == 1) m_count[MSingle]++;
    if (distance == 2) begin
      m_count[MDouble]++;
      command = '0;
    end
    if (relearn) m_bc0_seen = 0;

    // Timebase
    if (command[0]) rm_bc0.push_back(t);
    if (command[0]) begin
      if (m_bc0_seen && m_crossing != m_length - 1) m_count[MBc0]++;
      m_crossing = 0;
      m_orbit++;
      m_bc0_seen = 1;
    end else begin
      m_crossing = (m_crossing + 1 >= m_length) ? 0 : m_crossing + 1;
    end

    // Accept, then resync, then counter reset
    if (command[1]) begin
      allowed = m_bc0_seen && !m_error && !m_resync && m_enable;
      if (allowed) begin
        m_count[ML1a]++;
        l1a_expected.push_back('{t, m_crossing, m_orbit, m_event});
        m_event = (m_event + 1) & EventNumberMask;
        rm_l1a.push_back(t);
        rm_accepts.push_back(t);
      end else begin
        m_count[MRefused]++;
      end
    end
    if (command[2]) begin
      m_resync_next = 1;
      resync_expected.push_back(t);
    end
    if (command[3]) begin
      m_orbit = 0;
      m_event = 0;
      counter_reset_expected.push_back(t);
    end
  endtask

  // Fast-command source
  bit fc_run = 0;
  int fc_phase = 3;
  int fc_extra_at = -1;
  int fc_skip = 0;
  logic [7:0] fc_queue[$];
  int fc_sent = 0;

  always @(negedge clk) begin
    logic [7:0] word;
    fc_valid = 1'b0;

    // A resync starts at the edge after its strobe
    if (m_resync_next) begin
      m_resync = 1;
      m_resync_next = 0;
    end
    if (rst_n && fc_run && (cycle % StrobeSpacing == fc_phase || cycle == fc_extra_at)) begin
      if (fc_skip > 0 && cycle != fc_extra_at) begin
        fc_skip--;
      end else begin
        word = fc_queue.size() > 0 ? fc_queue.pop_front() : fc_encode(CmdIdle);
        fc_valid = 1'b1;
        fc_word = word;
        fc_sent++;
        model_strobe(word, cycle);
      end
    end
  end

  task automatic fc_send(logic [7:0] word);
    fc_queue.push_back(word);
  endtask

  task automatic fc_wait();
    while (fc_queue.size() > 0) @(negedge clk);
    repeat (PulseLatency + 2) @(negedge clk);
  endtask

  task automatic fc_idle(int strobes);
    repeat (strobes) fc_send(fc_encode(CmdIdle));
    fc_wait();
  endtask

  // Stub receiver: realign on request, flip the bank on a switch request. An alignment completes
  // DoneLead cycles before the status of its first crossing sets aligned. A realignment after the
  // completion keeps that rise, which ends no resync, and clears aligned one crossing later.
  localparam int DoneLead = 13;
  bit auto_realign = 1;
  int realign_drop_at = -1;
  int realign_done_at = -1;
  int realign_rise_at = -1;
  int kept_rise_at = -1;
  int realign_seen_at = -1;
  int done_seen_at = -1;
  int flip_delay = 25;
  int flip_countdown = -1;
  int flip_cycle = -1;

  always @(negedge clk) begin
    link_bank_flip  = 1'b0;
    link_align_done = 1'b0;
    if (!rst_n) begin
      realign_drop_at = -1;
      realign_done_at = -1;
      realign_rise_at = -1;
      kept_rise_at    = -1;
      flip_countdown  = -1;
    end else begin
      if (cfg.realign && auto_realign) begin
        realign_seen_at = cycle;
        kept_rise_at = (realign_done_at < 0 && realign_rise_at > cycle) ? realign_rise_at : -1;
        realign_drop_at = kept_rise_at < 0 ? cycle + 2 : kept_rise_at + StrobeSpacing;
        realign_rise_at = realign_drop_at + 20 > cycle + 30 ? realign_drop_at + 20 : cycle + 30;
        while ((realign_rise_at - fc_phase) % StrobeSpacing != 5) realign_rise_at++;
        realign_done_at = realign_rise_at - DoneLead;
      end
      if (cycle == realign_done_at) begin
        link_align_done = 1'b1;
        done_seen_at = cycle;
        realign_done_at = -1;
      end
      if (cycle == kept_rise_at) begin
        link_aligned = 1'b1;
        m_length = m_length_reg;
      end
      if (cycle == realign_drop_at) link_aligned = 1'b0;
      if (cycle == realign_rise_at) begin
        link_aligned = 1'b1;
        m_length = m_length_reg;
        if (readout_drained) m_resync = 0;
      end
      if (cfg.switch_request && flip_countdown < 0 && flip_delay >= 0) flip_countdown = flip_delay;
      if (flip_countdown == 0) begin
        link_bank_flip = 1'b1;
        link_bank = !link_bank;
        flip_cycle = cycle;
        m_active = !m_active;
        flip_countdown = -1;
      end else if (flip_countdown > 0) begin
        flip_countdown--;
      end
    end
  end

  // Check that pending clears exactly BankDrainCycles after the flip
  logic pending_seen = 1'b0;
  always @(negedge clk) begin
    if (rst_n && rst_sampled) begin
      if (pending_seen && !dut.u_regs.pending_q && flip_cycle >= 0 &&
          cycle != flip_cycle + BankDrainCycles + 1) begin
        fail($sformatf("pending cleared %0d cycles after the flip", cycle - flip_cycle - 1));
      end
      pending_seen = dut.u_regs.pending_q;
    end else begin
      pending_seen = 1'b0;
    end
  end

  // Monitor pulses and configuration requests
  always @(negedge clk) begin
    if (rst_n && rst_sampled) begin
      if (fc.l1a) begin
        if (l1a_expected.size() == 0) begin
          fail($sformatf("unexpected accept at crossing %0d", fc.l1a_crossing));
        end else begin
          pulse_t expected;
          expected = l1a_expected.pop_front();
          if (fc.l1a_crossing != crossing_t'(expected.crossing) ||
              fc.orbit_count != expected.orbit ||
              fc.event_number != EventNumberWidth'(expected.number)) begin
            fail($sformatf(
                 "accept crossing %0d orbit %0d number %0d, expected %0d %0d %0d",
                 fc.l1a_crossing,
                 fc.orbit_count,
                 fc.event_number,
                 expected.crossing,
                 expected.orbit,
                 expected.number
                 ));
          end
        end
      end
      if (fc.resync != cfg.realign) fail("resync and realign differ");
      if (fc.resync) begin
        if (resync_expected.size() == 0) fail("unexpected resync");
        else void'(resync_expected.pop_front());
      end
      if (fc.counter_reset) begin
        if (counter_reset_expected.size() == 0) fail("unexpected counter reset");
        else void'(counter_reset_expected.pop_front());
      end
      if (l1a_expected.size() > 0 && cycle - l1a_expected[0].t > PulseLatency) begin
        fail($sformatf("missing accept of cycle %0d", l1a_expected[0].t));
        void'(l1a_expected.pop_front());
      end
      if (resync_expected.size() > 0 && cycle - resync_expected[0] > PulseLatency) begin
        fail($sformatf("missing resync of cycle %0d", resync_expected[0]));
        void'(resync_expected.pop_front());
      end
      if (counter_reset_expected.size() > 0 &&
          cycle - counter_reset_expected[0] > PulseLatency) begin
        fail($sformatf("missing counter reset of cycle %0d", counter_reset_expected[0]));
        void'(counter_reset_expected.pop_front());
      end
      if (cfg.valid) requests.push_back('{cfg.write, cfg.addr, cfg.wdata, cfg.bank});
    end else if (!rst_sampled) begin
      if (pready) fail("pready in reset");
      if (cfg.valid) fail("configuration request in reset");
    end
  end

  // Collect the rate sources at the edges where the ports see them
  always @(posedge clk) begin
    if (!rst_n) begin
      rate_model_reset();
    end else begin
      if (!rm_running) begin
        rm_running = 1;
        rm_r0 = cycle;
      end
      if (busy) rm_busy.push_back(cycle);
      if (record_valid) begin
        rm_records.push_back('{cycle,
                             '{
                                 int'(record_word[RateJetWord][11:0]),
                                 int'(record_word[RateEgammaWord][11:0]),
                                 int'(record_word[RateTauWord][11:0])
                             },
                             '{
                                 int'(record_word[RateRejectedWord][8:0]),
                                 int'(record_word[RateRejectedWord][40:32])
                             }
                             });
      end
      if (readout_event_sent) rm_event.push_back(cycle - 1);
      if (readout_dropped) begin
        if (drop_labels.size() == 0) fail("drop without an accept");
        else rm_drop.push_back(drop_labels.pop_front());
      end
      if (cycle - RateLag >= rm_r0) rate_process(cycle - RateLag);
    end
  end

  // Random streams
  // The commands and the stub framer and readout draw from streams of their own, both seeded from
  // the seed plusarg. Under this simulator $urandom feeds every process from one generator, and
  // the order of the draws within an edge can change with the build, which would change the
  // commands.
  longint unsigned command_random;
  longint unsigned stub_random;


  // Stub framer and readout: records every ten cycles, sent events, drops and busy
  bit rate_sources = 0;
  bit drop_next = 0;
  int record_phase = 7;

  always @(negedge clk) begin
    record_valid = 1'b0;
    readout_event_sent = 1'b0;
    readout_dropped = 1'b0;
    if (!rst_n) begin
      drop_next = 0;
    end else begin
      if (drop_next) begin
        readout_dropped = 1'b1;
        drop_next = 0;
      end
      if (fc.l1a) begin
        if (rm_accepts.size() == 0) begin
          fail("accept pulse without a model accept");
        end else begin
          int t;
          t = rm_accepts.pop_front();
          if (cycle - 3 != t) fail($sformatf("accept of cycle %0d pulsed at %0d", t, cycle));
          if (rate_sources && random_range(stub_random, 2) == 0) begin
            drop_next = 1;
            drop_labels.push_back(t);
          end
        end
      end
      if (rate_sources) begin
        if (cycle % StrobeSpacing == record_phase) begin
          int offsets[4] = '{-1, 0, 1, 4};
          record_phase = (fc_phase + offsets[random_range(stub_random, 3)] + StrobeSpacing) %
              StrobeSpacing;
          record_valid = 1'b1;
          for (int w = 0; w < RecordWords; w++) begin
            record_word[w] = {next_random(stub_random), next_random(stub_random)};
          end
          record_word[RateJetWord][11:0] = 12'(random_range(stub_random, 120));
          record_word[RateEgammaWord][11:0] = random_range(stub_random, 3) == 0 ? 12'h0 :
              12'(random_range(stub_random, 40));
          record_word[RateTauWord][11:0] = 12'(random_range(stub_random, 300));
        end
        readout_event_sent = random_range(stub_random, 8) == 0;
        if (random_range(stub_random, 40) == 0) readout_busy = !readout_busy;
      end
    end
  end

  // APB driver. A read's expected value is taken from the model at its setup edge, after the
  // strobe of that edge, and a counter reset clears the model at the edge of pready.
  bit apb_abort = 0;
  bit read_data_moves = 0;
  int apb_ready_cycle = 0;
  bit snap_request = 0;
  addr_info_t snap_info;
  bit snap_bank;
  bit snap_busy;
  logic [31:0] snap_value;
  bit clear_at_ready = 0;

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit error,
                     input bit now = 0);
    int waits;
    if (!now) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    requests.delete();
    snap_busy = busy;
    @(posedge clk);
    if (snap_request) begin
      snap_bank  = snap_info.cls == ClsMirror ? m_active : !m_active;
      snap_value = expected_value(snap_info, snap_bank);
    end
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    rdata   = '0;
    error   = 0;
    while (!pready) begin
      waits++;
      if (waits > 6) break;
      @(negedge clk);
      if (apb_abort) return;
      if (!write && read_data_moves && !pready) pwdata = ~pwdata;
    end
    if (waits != 2) fail($sformatf("%0d wait states at %h", waits, addr));
    apb_ready_cycle = cycle;
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    if (clear_at_ready) begin
      m_orbit = 0;
      m_event = 0;
      clear_at_ready = 0;
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Expected value of a register
  function automatic int stub_entry(logic [15:0] addr);
    for (int entry = 0; entry < StubEntries; entry++) begin
      if (StubAddr[entry] == addr) return entry;
    end
    return -1;
  endfunction

  function automatic logic [31:0] expected_value(addr_info_t info, bit bank);
    int entry;
    logic [31:0] value;
    value = '0;
    if (info.ctrl_owned) begin
      case (info.target)
        16'h0000: value = 32'h4C31_4354;
        16'h0004: value = 32'h0001_0100;
        16'h0008: value = {31'b0, m_enable};
        16'h000C:
        value = {
          24'b0, m_resync, m_active, m_pending, m_bc0_seen, snap_busy, m_error, 1'b0, link_aligned
        };
        16'h0010: value = {29'b0, m_region};
        16'h0014: value = 32'(m_length_reg);
        16'h0018: value = {30'b0, m_active, m_pending};
        16'h0024: value = 32'(m_relearn);
        16'h0040: value = m_orbit;
        16'h0044: value = 32'(m_event);
        16'h0048: value = 32'(m_crossing);
        16'h0060: value = m_count[ML1a];
        16'h006C: value = m_count[MRefused];
        16'h0070: value = m_count[MSingle];
        16'h0074: value = m_count[MDouble];
        16'h0078: value = m_count[MPhase];
        16'h007C: value = m_count[MBc0];
        16'h0900: value = 32'(rm_register[0]);
        16'h0904: value = 32'(rm_register[1]);
        16'h0908: value = 32'(rm_register[2]);
        16'h090C: value = 32'(rm_register[3]);
        16'h0910: value = 32'(rm_intervals % 65536);
        16'h0920, 16'h0924, 16'h0928, 16'h092C, 16'h0930, 16'h0934, 16'h0938, 16'h093C, 16'h0940:
        value = rm_result[(info.target-16'h0920)/4];
        default: value = 'x;
      endcase
    end else begin
      entry = stub_entry(info.target);
      if (entry >= 0) value = exp_stub[StubBanked[entry]?int'(bank) : 0][entry];
    end
    return value;
  endfunction

  function automatic bit expected_error(addr_info_t info, bit write, logic [31:0] merged);
    if (info.cls == ClsUnmapped) return 1;
    if (!write) return info.spy_data && spy_busy;
    if (info.cls == ClsRo || info.cls == ClsMirror) return 1;
    if (info.cls == ClsBanked && m_pending) return 1;
    if (info.run_locked && m_enable) return 1;
    if (info.window && (merged[2:0] < 1 || merged[2:0] > 5 || merged[6:4] >= merged[2:0])) return 1;
    if (info.orbit && merged[11:0] < 16) return 1;
    if (info.spy_addr && (merged[5:1] > 26 || merged[9:6] > 9)) return 1;
    if (info.target == 16'h0030 && (merged[5:0] > 32 || merged[13:8] >= merged[5:0])) return 1;
    return 0;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return result;
  endfunction

  // Settings read back at once and apply in edge order
  function automatic void rate_write(int select, int value);
    rm_register[select] = value;
    rm_writes.push_back('{apb_ready_cycle, select, value});
  endfunction

  // Write a register and check the response, the bus requests and the effect
  task automatic reg_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    addr_info_t        info;
    bit                bank;
    logic       [31:0] old;
    logic       [31:0] merged;
    bit                error_expected;
    logic       [31:0] rdata;
    bit                error;
    int                writes;
    int                entry;
    info = classify(addr);
    bank = !m_active;
    old = expected_value(info, bank);
    merged = merge(old, data, strb);
    error_expected = expected_error(info, 1, merged);
    if (!error_expected && info.ctrl_owned && info.target == 16'h0008) begin
      if (merged[1]) begin
        m_resync = 1;
        resync_expected.push_back(cycle + 5);
      end
      if (merged[2]) begin
        clear_at_ready = 1;
        counter_reset_expected.push_back(cycle + 5);
      end
    end
    apb(1, addr, data, strb, rdata, error);
    repeat (2) @(negedge clk);
    if (error != error_expected) begin
      fail($sformatf(
           "write %h data %h strobes %b: pslverr %0d, expected %0d",
           addr,
           data,
           strb,
           error,
           error_expected
           ));
    end
    writes = 0;
    foreach (requests[i]) begin
      if (!requests[i].write) continue;
      writes++;
      if (requests[i].addr != info.target)
        fail($sformatf("write %h went to %h", addr, requests[i].addr));
      if (info.cls == ClsBanked && requests[i].bank != bank)
        fail($sformatf("write %h to the active bank", addr));
      if (info.cls != ClsCounter && requests[i].wdata != merged) begin
        fail($sformatf("write %h carried %h, expected %h", addr, requests[i].wdata, merged));
      end
    end
    if (writes != ((error_expected || info.ctrl_owned) ? 0 : 1)) begin
      fail($sformatf("write %h made %0d bus writes", addr, writes));
    end
    if (info.ctrl_owned && requests.size() != 0) fail($sformatf("write %h used the bus", addr));
    if (error_expected) return;

    // Update the model
    if (info.ctrl_owned) begin
      case (info.target)
        16'h0008: m_enable = merged[0];
        16'h0010: m_region = merged[2:0];
        16'h0014: m_length_reg = int'(merged[11:0]);
        16'h0018: if (merged[0] && !m_pending) m_pending = 1;
        16'h0024: m_relearn = int'(merged[3:0]);
        16'h0060: m_count[ML1a] = 0;
        16'h006C: m_count[MRefused] = 0;
        16'h0070: m_count[MSingle] = 0;
        16'h0074: m_count[MDouble] = 0;
        16'h0078: m_count[MPhase] = 0;
        16'h007C: m_count[MBc0] = 0;
        16'h0900: rate_write(0, int'(merged[15:0]));
        16'h0904: rate_write(1, int'(merged[11:0]));
        16'h0908: rate_write(2, int'(merged[11:0]));
        16'h090C: rate_write(3, int'(merged[11:0]));
        default:  ;
      endcase
    end else begin
      entry = stub_entry(info.target);
      if (entry >= 0) begin
        exp_stub[StubBanked[entry]?int'(bank) : 0][entry] = StubCounter[entry] ? '0 : merged;
      end
    end
  endtask

  // Read a register and compare with the model
  task automatic reg_read(logic [15:0] addr, bit compare = 1);
    addr_info_t        info;
    bit                bank;
    logic       [31:0] value;
    bit                error_expected;
    logic       [31:0] rdata;
    bit                error;
    info = classify(addr);
    error_expected = expected_error(info, 0, '0);
    snap_info = info;
    snap_request = 1;
    apb(0, addr, '0, '0, rdata, error);
    snap_request = 0;
    bank = snap_bank;
    value = error_expected ? '0 : snap_value;
    if (error != error_expected) fail($sformatf("read %h: pslverr %0d", addr, error));
    if (compare && rdata !== value) fail($sformatf("read %h: %h, expected %h", addr, rdata, value));
    if (error_expected && requests.size() != 0) fail($sformatf("read %h used the bus", addr));
    if (!error_expected && !info.ctrl_owned) begin
      if (requests.size() != 1 || requests[0].write || requests[0].addr != info.target ||
          ((info.cls == ClsBanked || info.cls == ClsMirror) && requests[0].bank != bank)) begin
        fail($sformatf("read %h: wrong bus request", addr));
      end
    end
  endtask

  // Check every counter and the timebase while the strobes are paused
  task automatic check_state(string label);
    fc_wait();
    fc_run = 0;
    repeat (4) @(negedge clk);
    reg_read(16'h000C);
    reg_read(16'h0040);
    reg_read(16'h0048);
    reg_read(16'h0044);
    reg_read(16'h0060);
    for (int addr = 'h6C; addr <= 'h7C; addr += 4) reg_read(16'(addr));
    if (busy != model_busy()) fail($sformatf("busy %0d, expected %0d", busy, model_busy()));
    $display(
        "[%0d] %s: crossing %0d orbit %0d events %0d accepts %0d refused %0d single %0d double %0d phase %0d bc0 %0d",
        cycle, label, m_crossing, m_orbit, m_event, m_count[ML1a], m_count[MRefused],
        m_count[MSingle], m_count[MDouble], m_count[MPhase], m_count[MBc0]);
    fc_run = 1;
  endtask

  // Start the fast commands at a phase
  task automatic fc_start(int phase);
    fc_phase = phase;
    fc_run   = 1;
  endtask

  // Reset the block, optionally with an access set up in the first cycle after it
  task automatic do_reset();
    fc_run = 0;
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    link_aligned = 1'b0;
    link_bank = 1'b0;
    readout_busy = 1'b0;
    readout_drained = 1'b1;
    repeat (3) @(negedge clk);
    if (!busy) fail("busy low in reset");
    if (pready) fail("pready high in reset");
    model_reset();
  endtask

  task automatic release_with_read();
    logic [31:0] rdata;
    bit          error;
    rst_n = 1'b1;
    apb(0, 16'h0000, '0, '0, rdata, error, 1);
    if (error || rdata != 32'h4C31_4354) fail($sformatf("first access after reset read %h", rdata));
  endtask

  // Test steps
  task automatic test_reset_values();
    $display("[%0d] reset values", cycle);
    for (int addr = 0; addr <= 'h80; addr += 4) begin
      if (classify(16'(addr)).cls != ClsUnmapped) reg_read(16'(addr));
    end
    reg_read(16'h0130);
    reg_read(16'h027C);
    reg_read(16'h0280);
    reg_read(16'h02AC);
    reg_read(16'h1000);
    reg_read(16'h3000);
    for (int addr = 'h1030; addr <= 'h1038; addr += 4) begin
      reg_read(16'(addr));
      reg_read(16'(addr + 'h2000));
    end
    reg_read(16'h116C);
    reg_read(16'h15FC);
    reg_read(16'h35FC);
    reg_read(16'h1100);
    reg_read(16'h0003);
    for (int addr = 'h800; addr <= 'h810; addr += 4) reg_read(16'(addr));
    for (int addr = 'h900; addr <= 'h940; addr += 4) begin
      if (classify(16'(addr)).cls != ClsUnmapped) reg_read(16'(addr));
    end
    if (cfg.orbit_length != 12'd3564) fail("orbit length output");
  endtask

  // Reads whose write data bus changes in their wait states
  task automatic test_read_data_moves();
    $display("[%0d] reads with changing write data", cycle);
    read_data_moves = 1;
    reg_read(16'h0000);
    reg_read(16'h000C);
    reg_read(16'h001C);
    read_data_moves = 0;
  endtask

  task automatic test_access_errors();
    logic [15:0] unmapped[] = '{
        16'h0034,
        16'h0038,
        16'h003C,
        16'h0054,
        16'h005C,
        16'h0084,
        16'h00FC,
        16'h02B0,
        16'h07FC,
        16'h0814,
        16'h08FC,
        16'h0914,
        16'h091C,
        16'h0944,
        16'h0ABC,
        16'h0FFC,
        16'h103C,
        16'h10FC,
        16'h1170,
        16'h11FC,
        16'h1600,
        16'h1FFC,
        16'h2000,
        16'h2FFC,
        16'h303C,
        16'h3170,
        16'h3600,
        16'h8000,
        16'hFFFC
    };
    logic [15:0] read_only[] = '{
        16'h0000,
        16'h0004,
        16'h000C,
        16'h0040,
        16'h0044,
        16'h0048,
        16'h004C,
        16'h0050,
        16'h0808,
        16'h0810,
        16'h0910,
        16'h0920,
        16'h0924,
        16'h0928,
        16'h092C,
        16'h0930,
        16'h0934,
        16'h0938,
        16'h093C,
        16'h0940
    };
    logic [31:0] windows[] = '{32'h00, 32'h06, 32'h07, 32'h11, 32'h33, 32'h45, 32'h05, 32'h13};
    $display("[%0d] access errors", cycle);
    foreach (unmapped[i]) begin
      reg_read(unmapped[i]);
      reg_write(unmapped[i], 32'hFFFF_FFFF);
    end
    foreach (read_only[i]) reg_write(read_only[i], 32'h0);
    reg_write(16'h3000, 32'h1);
    reg_write(16'h35FC, 32'h1, 4'h1);
    reg_write(16'h3030, 32'h1);
    reg_write(16'h3038, 32'h0000_0100, 4'b0010);

    // Orbit length limits and merging
    reg_write(16'h0014, 32'd15);
    reg_write(16'h0014, 32'h1000);
    reg_write(16'h0014, 32'd16);
    reg_write(16'h0014, 32'h0000_0A00, 4'b0010);
    reg_read(16'h0014);
    reg_write(16'h0014, 32'h0000_0000, 4'b0010);
    reg_write(16'h0014, 32'h0000_0005, 4'b0001);
    reg_read(16'h0014);
    if (cfg.orbit_length != crossing_t'(m_length_reg)) fail("orbit length output");

    // Window limits, with full and partial strobes
    foreach (windows[i]) reg_write(16'h002C, windows[i]);
    reg_write(16'h002C, 32'h0000_0050, 4'b0001);
    reg_write(16'h002C, 32'h0000_FF00, 4'b0010);
    reg_read(16'h002C);
    reg_write(16'h002C, 32'h25);

    // Busy levels limited by the descriptor queue
    reg_write(16'h0030, 32'h0000_1821);
    reg_write(16'h0030, 32'h0000_2020);
    reg_write(16'h0030, 32'h0000_2120);
    reg_write(16'h0030, 32'h0000_0000);
    reg_write(16'h0030, 32'h0000_1F20);
    reg_write(16'h0030, 32'h0000_1820);

    // Region and the outputs it drives
    reg_write(16'h0010, 32'hFFFF_FF07, 4'b0001);
    if (cfg.quadrant != 2'd3 || !cfg.eta_side) fail("region outputs");
    reg_write(16'h0010, 32'h0, 4'b0000);
    reg_read(16'h0010);
    reg_write(16'h0010, 32'h2);
    if (cfg.quadrant != 2'd2 || cfg.eta_side) fail("region outputs");

    // Partial writes to a unit register
    reg_write(16'h001C, 32'h00AB_CDEF);
    reg_write(16'h001C, 32'h1200_0000, 4'b1000);
    reg_read(16'h001C);
    reg_write(16'h0020, 32'h0000_0A00, 4'b0010);
    reg_read(16'h0020);

    // Counters clear on any write
    reg_read(16'h0060);
    reg_write(16'h0060, 32'h0, 4'b0000);
    reg_read(16'h0060);
    reg_read(16'h0130);
    reg_write(16'h0130, 32'h1234_5678, 4'b0100);
    reg_read(16'h0130);
    reg_read(16'h02AC);
    reg_write(16'h02AC, 32'h0, 4'b0001);
    reg_read(16'h02AC);

    // Pulse bits need their byte
    reg_write(16'h0008, 32'h0000_0006, 4'b0010);
    reg_write(16'h0024, 32'h0000_0004);
    reg_read(16'h0024);

    // Run-time locks
    reg_write(16'h0008, 32'h1);
    reg_write(16'h0010, 32'h1);
    reg_write(16'h0014, 32'd100);
    reg_write(16'h0028, 32'd100);
    reg_write(16'h002C, 32'h13);
    reg_write(16'h0030, 32'h1010);
    reg_write(16'h001C, 32'h5);
    reg_write(16'h0024, 32'h3);
    reg_write(16'h0060, 32'h0);
    reg_read(16'h0008);
    reg_write(16'h0008, 32'h0, 4'b0001);
    reg_write(16'h0028, 32'd100);
    reg_write(16'h0024, 32'h4);
    reg_read(16'h0028);
  endtask

  task automatic test_bank_switch();
    logic [31:0] rdata;
    bit          error;
    int          clear_seen;
    $display("[%0d] bank switch", cycle);
    reg_write(16'h1000, 32'h55);
    reg_write(16'h116C, 32'h0000_0300, 4'b0010);
    reg_write(16'h1030, 32'hF0F0_000F);
    reg_write(16'h1034, 32'h8000_0001);
    reg_write(16'h1038, 32'h0000_1000, 4'b0010);
    reg_read(16'h1000);
    reg_read(16'h3000);
    for (int addr = 'h1030; addr <= 'h1038; addr += 4) begin
      reg_read(16'(addr));
      reg_read(16'(addr + 'h2000));
    end
    reg_read(16'h116C);
    reg_read(16'h316C);
    flip_delay = 40;
    reg_write(16'h0018, 32'h1);
    if (!cfg.switch_request) fail("no switch request");
    reg_read(16'h0018);
    reg_read(16'h000C, 0);
    reg_write(16'h1000, 32'h66);
    reg_write(16'h15FC, 32'h66, 4'b0001);
    reg_write(16'h0018, 32'h1);
    reg_read(16'h3000);
    while (flip_cycle < 0) @(negedge clk);
    @(negedge clk);
    if (cfg.switch_request) fail("switch request held after the flip");
    reg_read(16'h0018);
    reg_read(16'h3000);
    reg_read(16'h1000);

    // Poll until pending clears, 64 cycles after the flip
    clear_seen = -1;
    while (clear_seen < 0 && cycle < flip_cycle + 200) begin
      int start;
      start = cycle;
      apb(0, 16'h0018, '0, '0, rdata, error);
      if (!rdata[0]) clear_seen = start;
      else if (cycle > flip_cycle + BankDrainCycles + 4) fail("pending held too long");
    end
    if (clear_seen < flip_cycle + BankDrainCycles - 6) begin
      fail($sformatf("pending cleared early, %0d cycles after the flip", clear_seen - flip_cycle));
    end
    if (rdata != 32'h2) fail($sformatf("bank switch reads %h after the drain", rdata));
    m_pending = 0;
    reg_write(16'h1000, 32'h77);
    reg_read(16'h1000);
    reg_read(16'h3000);
    reg_read(16'h316C);
    reg_write(16'h1038, 32'h0000_0010, 4'b0001);
    for (int addr = 'h1030; addr <= 'h1038; addr += 4) begin
      reg_read(16'(addr));
      reg_read(16'(addr + 'h2000));
    end

    // Switch back to bank 0
    flip_cycle = -1;
    flip_delay = 3;
    reg_write(16'h0018, 32'h0);
    reg_write(16'h0018, 32'h0000_0001);
    while (flip_cycle < 0) @(negedge clk);
    repeat (BankDrainCycles + 4) @(negedge clk);
    m_pending = 0;
    reg_read(16'h0018);
    reg_read(16'h000C);
    reg_read(16'h3000);
    reg_read(16'h1000);
  endtask

  // Spy buffer registers on the bus, with the checks made in the control unit
  task automatic test_spy_decode();
    logic [31:0] rdata;
    bit          error;
    $display("[%0d] spy decode", cycle);
    spy_busy = 1'b0;
    reg_read(16'h0810);
    reg_read(16'h0808);
    reg_write(16'h0800, 32'h3);
    reg_write(16'h0804, 32'hFFFF_F5A5);
    reg_read(16'h0804);

    // Read positions inside and outside the buffer, with byte strobes
    reg_write(16'h080C, 32'h0000_FE6F);
    reg_read(16'h080C);
    reg_write(16'h080C, 32'h0000_FE71);
    reg_write(16'h080C, 32'h0000_0030);
    reg_write(16'h080C, 32'h0000_0280);
    reg_write(16'h080C, 32'h0000_03C0);
    reg_write(16'h080C, 32'h0000_0040, 4'b0001);
    reg_write(16'h080C, 32'h0000_0002, 4'b0010);
    reg_write(16'h080C, 32'h0000_0032, 4'b0001);
    reg_read(16'h080C);
    reg_write(16'h080C, 32'h0000_0100, 4'b0010);
    reg_write(16'h080C, 32'hFFFF_0000, 4'b1100);
    reg_read(16'h080C);

    // The last lane, a timing lane, and the lanes above it
    reg_write(16'h080C, 32'h0000_0275);
    reg_read(16'h080C);
    reg_write(16'h080C, 32'h0000_0036);
    reg_write(16'h080C, 32'h0000_003F, 4'b0001);
    reg_write(16'h080C, 32'h0000_0034, 4'b0001);
    reg_read(16'h080C);

    // Data reads are refused while the spy buffer is busy, and never reach it
    spy_busy = 1'b1;
    reg_read(16'h0810);
    reg_read(16'h0808);
    reg_write(16'h080C, 32'h0000_0002);
    reg_write(16'h0810, 32'h0);
    reg_read(16'h0810);

    // Busy is taken in the setup phase
    fork
      apb(0, 16'h0810, '0, '0, rdata, error);
      begin
        @(negedge clk);
        @(negedge clk);
        spy_busy = 1'b0;
      end
    join
    if (!error || rdata != '0 || requests.size() != 0) fail("data read that started while busy");
    spy_busy = 1'b1;
    fork
      apb(0, 16'h0810, '0, '0, rdata, error);
      begin
        @(negedge clk);
        @(negedge clk);
        spy_busy = 1'b1;
      end
    join
    spy_busy = 1'b0;
    reg_read(16'h0810);
    reg_read(16'h080C);
  endtask

  // Rate counters over several intervals, with settings written in mid-interval
  task automatic check_rates(string label);
    fc_wait();
    fc_run = 0;
    repeat (12) @(negedge clk);
    for (int addr = 'h900; addr <= 'h940; addr += 4) begin
      if (classify(16'(addr)).cls != ClsUnmapped) reg_read(16'(addr));
    end
    $display(
        "[%0d] %s: %0d intervals, jet %0d egamma %0d tau %0d l1a %0d events %0d dropped %0d busy %0d rejected ECAL %0d HCAL %0d",
        cycle, label, rm_intervals, rm_result[0], rm_result[1], rm_result[2], rm_result[3],
        rm_result[4], rm_result[5], rm_result[6], rm_result[7], rm_result[8]);
    fc_run = 1;
  endtask

  task automatic rate_orbits(int orbits, int crossings);
    for (int orbit = 0; orbit < orbits; orbit++) begin
      for (int i = 0; i < crossings - 1; i++) begin
        fc_send(fc_encode(random_range(command_random, 2) == 0 ? CmdL1a : CmdIdle));
      end
      fc_send(fc_encode(random_range(command_random, 4) == 0 ? (CmdBc0 | CmdL1a) : CmdBc0));
    end
  endtask

  // Finish a write delta edges from the port edge of a BC0
  task automatic write_at_bc0(logic [15:0] addr, logic [31:0] data, int delta);
    int bc0_cycle;
    fc_wait();
    while (cycle % StrobeSpacing != (fc_phase + 5) % StrobeSpacing) @(negedge clk);
    bc0_cycle = cycle + 5;
    fc_send(fc_encode(CmdBc0));
    repeat (1 + delta) @(negedge clk);
    reg_write(addr, data);
    if (apb_ready_cycle != bc0_cycle + delta) begin
      fail($sformatf("write done at %0d, BC0 at %0d", apb_ready_cycle, bc0_cycle));
    end
  endtask

  task automatic test_rates();
    int intervals;
    $display("[%0d] rate counters", cycle);
    check_rates("before the rate test");
    intervals = rm_intervals;
    rate_sources = 1;
    reg_write(16'h0008, 32'h1);
    reg_write(16'h0900, 32'h2);
    reg_write(16'h0904, 32'd50);
    reg_write(16'h090C, 32'd200);
    rate_orbits(3, 20);
    check_rates("interval of one orbit, then two");
    rate_orbits(4, 20);
    check_rates("two orbits");

    // Settings written in mid-interval wait for its end
    rate_orbits(1, 20);
    rate_orbits(1, 9);
    fc_wait();
    reg_write(16'h0900, 32'h3);
    reg_write(16'h0908, 32'd10);
    reg_write(16'h0904, 32'h0000_0700, 4'b0010);
    reg_write(16'h090C, 32'd0);
    reg_read(16'h0900);
    reg_read(16'h0904);
    rate_orbits(1, 20);
    check_rates("settings written");
    rate_orbits(6, 20);
    check_rates("three orbits");
    reg_write(16'h0900, 32'h0);
    reg_write(16'h0904, 32'd60);
    rate_orbits(3, 25);
    check_rates("zero acting as one");
    rate_orbits(2, 20);
    check_rates("one orbit");

    // Settings written at the edges around a closing BC0
    reg_write(16'h0900, 32'h1);
    rate_orbits(1, 20);
    for (int delta = -1; delta <= 1; delta++) begin
      write_at_bc0(16'h0904, 32'(20 + 30 * (delta + 1)), delta);
      rate_orbits(1, 20);
      check_rates($sformatf("jet threshold written %0d edges from a BC0", delta));
      write_at_bc0(16'h0900, 32'h2, delta);
      rate_orbits(1, 20);
      check_rates($sformatf("interval written %0d edges from a BC0", delta));
      reg_write(16'h0900, 32'h1);
      rate_orbits(2, 20);
    end

    // Counter reset does not touch the rates, and results are read-only
    reg_write(16'h0008, 32'h5);
    reg_write(16'h0920, 32'h0);
    reg_write(16'h0910, 32'h0);
    rate_orbits(2, 20);
    fc_wait();
    rate_sources = 0;
    readout_busy = 1'b0;
    check_rates("after counter reset");
    if (rm_intervals - intervals < 20)
      fail($sformatf("only %0d intervals", rm_intervals - intervals));
  endtask

  // Send every command with no, one and two bit errors
  task automatic test_hamming();
    $display("[%0d] hamming sweep", cycle);
    for (int command = 0; command < 16; command++) begin
      logic [7:0] word;
      word = fc_encode(4'(command));
      fc_send(word);
      for (int position = 0; position < 8; position++) begin
        fc_send(word ^ (8'h1 << position));
        fc_send(fc_encode(CmdL1a));
      end
      for (int first = 0; first < 8; first++) begin
        for (int second = first + 1; second < 8; second++) begin
          fc_send(word ^ (8'h1 << first) ^ (8'h1 << second));
        end
      end
      fc_send(fc_encode(CmdL1a));
      check_state($sformatf("command %0d", command));
    end
  endtask

  // Counter reads and clears at every offset from a counting strobe, judged by the checker
  task automatic test_counter_edges();
    logic [15:0] counters[] = '{16'h0044, 16'h0060, 16'h006C, 16'h0070};
    $display("[%0d] counter reads and clears next to strobes", cycle);
    for (int word = 0; word < 200; word++) begin
      fc_send(word % 2 == 0 ? fc_encode(CmdL1a) : fc_encode(CmdIdle) ^ 8'h10);
    end
    foreach (counters[index]) begin
      for (int offset = 0; offset < StrobeSpacing; offset++) begin
        while ((cycle - fc_phase) % StrobeSpacing != offset) @(negedge clk);
        reg_read(counters[index], 0);
        if (counters[index] == 16'h0044) continue;
        while ((cycle - fc_phase) % StrobeSpacing != offset) @(negedge clk);
        reg_write(counters[index], '0);
      end
    end

    // Clear again with the strobes paused, so the model follows
    fc_wait();
    fc_run = 0;
    repeat (4) @(negedge clk);
    foreach (counters[index]) if (counters[index] != 16'h0044) reg_write(counters[index], '0);
    fc_run = 1;
    check_state("counter edges");
  endtask

  // Timebase, status and event reads set up at every offset from a strobe, each compared with
  // the model as it stands after the setup edge
  task automatic test_register_edges();
    logic [15:0] registers[] = '{16'h0048, 16'h0040, 16'h000C, 16'h0044, 16'h0060};
    $display("[%0d] timebase and status reads next to strobes", cycle);
    for (int word = 0; word < 160; word++) begin
      fc_send(fc_encode(word % 7 == 6 ? (CmdBc0 | CmdL1a) : word % 2 == 0 ? CmdL1a : CmdIdle));
    end
    foreach (registers[index]) begin
      for (int offset = 0; offset < StrobeSpacing; offset++) begin
        while ((cycle - fc_phase) % StrobeSpacing != offset) @(negedge clk);
        reg_read(registers[index]);
      end
    end
    check_state("timebase reads");

    // Stray strobes one edge before, at and after the setup edge raise the phase error
    for (int delta = -1; delta <= 1; delta++) begin
      fc_wait();
      while (cycle % StrobeSpacing != (fc_phase + 3) % StrobeSpacing) @(negedge clk);
      fc_extra_at = cycle + 2 + delta;
      @(negedge clk);
      reg_read(16'h000C);
      fc_extra_at = -1;
      fc_idle(m_relearn + 2);
      check_state($sformatf("stray strobe %0d edges from a status read", delta));
    end

    // Resync strobes one edge before, at and after the setup edge
    for (int delta = -1; delta <= 1; delta++) begin
      fc_wait();
      while (cycle % StrobeSpacing != (fc_phase + StrobeSpacing - 3) % StrobeSpacing) begin
        @(negedge clk);
      end
      fc_send(fc_encode(CmdResync));
      while (cycle % StrobeSpacing != (fc_phase + StrobeSpacing - 1 - delta) % StrobeSpacing) begin
        @(negedge clk);
      end
      reg_read(16'h000C);
      fc_idle(6);
      check_state($sformatf("resync strobe %0d edges from a status read", delta));
    end

    // Counter reset whose pready is sampled one edge before, at and after an accept strobe
    for (int delta = -1; delta <= 1; delta++) begin
      fc_wait();
      while (cycle % StrobeSpacing != (fc_phase + StrobeSpacing - 4 + delta) % StrobeSpacing) begin
        @(negedge clk);
      end
      fc_send(fc_encode(CmdL1a));
      reg_write(16'h0008, 32'h5);
      if ((apb_ready_cycle - delta - fc_phase + StrobeSpacing) % StrobeSpacing != 0) begin
        fail($sformatf("counter reset ready at %0d, strobe phase %0d", apb_ready_cycle, fc_phase));
      end
      reg_read(16'h0044);
      reg_read(16'h0040);
      fc_send(fc_encode(CmdL1a));
      check_state($sformatf("counter reset %0d edges from an accept", delta));
    end
  endtask

  // Status, bank switch and mirror reads set up one edge before, at and after a bank flip
  task automatic test_flip_edges();
    $display("[%0d] reads next to a bank flip", cycle);
    for (int delta = -1; delta <= 1; delta++) begin
      int target;
      flip_cycle = -1;
      flip_delay = 12;
      reg_write(16'h0018, 32'h1);
      target = delta < 0 ? 1 : 0;
      if (delta <= 0) begin
        @(posedge clk);
        while (flip_countdown != target) @(posedge clk);
      end else begin
        while (flip_cycle < 0) @(posedge clk);
      end
      reg_read(16'h000C);
      reg_read(16'h0018);
      reg_read(16'h3000);
      repeat (BankDrainCycles + 4) @(negedge clk);
      m_pending = 0;
      reg_read(16'h0018);
    end
  endtask

  task automatic fc_mid_slot();
    @(negedge clk);
    while ((cycle - fc_phase) % StrobeSpacing != 5) @(negedge clk);
  endtask

  task automatic test_timebase();
    int idles;
    $display("[%0d] timebase", cycle);

    // Accepts before the first BC0 are refused
    reg_write(16'h0014, 32'd20);
    reg_write(16'h0008, 32'h1);
    fc_start(3);
    fc_idle(3);
    fc_send(fc_encode(CmdL1a));
    check_state("before BC0");

    // Orbit length takes effect at alignment, with a greater-or-equal wrap
    fc_send(fc_encode(CmdBc0));
    fc_idle(25);
    check_state("long orbit");
    fc_mid_slot();
    link_aligned = 1'b1;
    m_length = m_length_reg;
    fc_idle(3);
    check_state("after alignment");

    // Accepts with readout disabled, then enabled
    reg_write(16'h0008, 32'h0);
    fc_idle(2);
    fc_send(fc_encode(CmdL1a));
    fc_wait();
    reg_write(16'h0008, 32'h1);
    fc_idle(2);
    for (int i = 0; i < 45; i++) fc_send(fc_encode(i % 3 == 0 ? CmdL1a : CmdIdle));
    check_state("accepts");

    // BC0 at the right and at a wrong count
    fc_mid_slot();
    idles = (m_length - 1 - m_crossing + m_length) % m_length;
    repeat (idles) fc_send(fc_encode(CmdIdle));
    fc_send(fc_encode(CmdBc0 | CmdL1a));
    repeat (5) fc_send(fc_encode(CmdIdle));
    fc_send(fc_encode(CmdBc0));
    fc_idle(2);
    check_state("BC0 counts");
    if (m_count[MBc0] != 1) fail("BC0 scenario did not produce exactly one wrong BC0");

    // Counter reset with an accept in one word
    fc_send(fc_encode(CmdBc0));
    fc_send(fc_encode(CmdCounterReset | CmdL1a));
    fc_send(fc_encode(CmdL1a));
    check_state("counter reset");
    reg_write(16'h0008, 32'h5);
    fc_idle(2);
    check_state("register counter reset");
  endtask

  task automatic test_resync();
    $display("[%0d] resync", cycle);

    // Accept and resync in one word: the accept is taken first
    fc_send(fc_encode(CmdResync | CmdL1a));
    fc_send(fc_encode(CmdL1a));
    fc_idle(6);
    check_state("resync from a command");

    // Register resync held by a readout that has not drained
    readout_drained = 1'b0;
    reg_write(16'h0008, 32'h3);
    fc_idle(6);
    reg_read(16'h000C);
    if (!link_aligned) fail("stub receiver did not realign");
    if (!dut.resync_active) fail("resync ended before the readout drained");
    fc_send(fc_encode(CmdL1a));
    fc_wait();
    fc_mid_slot();
    readout_drained = 1'b1;
    m_resync = 0;
    fc_idle(2);
    fc_send(fc_encode(CmdL1a));
    check_state("resync from a register");

    // Readout busy raises busy
    readout_busy = 1'b1;
    repeat (3) @(negedge clk);
    if (!busy) fail("busy does not follow the readout");
    readout_busy = 1'b0;
    repeat (3) @(negedge clk);
    if (busy) fail("busy stuck");
  endtask

  // A second resync whose realignment starts after the first alignment has completed, and before
  // the status of its first crossing sets aligned, lasts until its own alignment
  task automatic test_resync_after_completion();
    int latency;
    int call;
    int done_at;
    $display("[%0d] resync after a completed alignment", cycle);
    for (int delta = 1; delta < DoneLead; delta++) begin
      fc_wait();

      // Start the first resync just after a strobe, with an accept on every strobe from here
      repeat (16) fc_send(fc_encode(CmdL1a));
      @(negedge clk);
      while ((cycle - fc_phase + StrobeSpacing) % StrobeSpacing != 1) @(negedge clk);
      call = cycle;
      reg_write(16'h0008, 32'h3);
      latency = realign_seen_at - call;
      done_at = realign_done_at;

      // Time the second one against the completion of the first alignment
      while (cycle != done_at + delta - latency) @(negedge clk);
      reg_write(16'h0008, 32'h3);
      if (realign_seen_at - done_seen_at != delta || kept_rise_at < 0) begin
        fail($sformatf("second realignment %0d cycles after the completion, expected %0d",
                       realign_seen_at - done_seen_at, delta));
      end
      check_state($sformatf("second resync %0d cycles after the completion", delta));
    end
  endtask

  task automatic test_phase();
    int phase_before;
    $display("[%0d] phase change", cycle);
    phase_before = m_count[MPhase];
    reg_write(16'h0024, 32'h4);

    // Move the source to another phase under traffic
    fc_send(fc_encode(CmdL1a));
    fc_wait();
    fc_phase = 7;
    for (int i = 0; i < 6; i++) fc_send(fc_encode(CmdL1a));
    check_state("after relearn");
    if (m_count[MPhase] - phase_before != 3) fail("relearn took the wrong number of strobes");
    fc_send(fc_encode(CmdBc0));
    fc_send(fc_encode(CmdL1a));
    check_state("after BC0");

    // One stray strobe, then the old phase again
    fc_send(fc_encode(CmdL1a));
    fc_wait();
    while (cycle % StrobeSpacing != 1) @(negedge clk);
    fc_extra_at = cycle + 1;
    fc_send(fc_encode(CmdL1a));
    for (int i = 0; i < 6; i++) fc_send(fc_encode(CmdL1a));
    check_state("after a stray strobe");

    // A missed strobe restarts the run on a new phase
    fc_phase = 1;
    fc_send(fc_encode(CmdIdle));
    fc_send(fc_encode(CmdIdle));
    fc_wait();
    fc_skip = 1;
    for (int i = 0; i < 5; i++) fc_send(fc_encode(CmdL1a));
    check_state("after a gap");
    fc_send(fc_encode(CmdBc0));
    fc_send(fc_encode(CmdL1a));
    check_state("final phase");
  endtask

  task automatic test_reset_in_transfer();
    logic [31:0] rdata;
    bit          error;
    $display("[%0d] reset in mid-transfer", cycle);
    fc_run = 0;
    repeat (12) @(negedge clk);
    fork
      apb(1, 16'h001C, 32'hDEAD_BEEF, 4'hF, rdata, error);
      begin
        repeat (3) @(negedge clk);
        rst_n = 1'b0;
        apb_abort = 1;
      end
    join
    if (requests.size() != 0) fail("interrupted write reached the bus");
    apb_abort = 0;
    do_reset();
    release_with_read();
    reg_read(16'h001C);
    reg_read(16'h000C);
    reg_read(16'h0014);

    // Reset in the access phase of a read
    fork
      apb(0, 16'h0060, '0, '0, rdata, error);
      begin
        repeat (2) @(negedge clk);
        rst_n = 1'b0;
        apb_abort = 1;
      end
    join
    apb_abort = 0;
    do_reset();
    release_with_read();
    reg_read(16'h0060);

    // A master that holds its access phase through reset is answered afterwards
    begin
      int waits;
      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b1;
      paddr = 16'h0010;
      pwdata = 32'h5;
      pstrb = 4'hF;
      @(negedge clk);
      penable = 1'b1;
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      if (pready) fail("pready high in reset");
      model_reset();
      link_aligned = 1'b0;
      rst_n = 1'b1;
      waits = 0;
      do begin
        @(negedge clk);
        waits++;
      end while (!pready && waits < 10);
      if (waits != 3 || pslverr) fail($sformatf("held transfer answered after %0d cycles", waits));
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      m_region = 3'd5;
      reg_read(16'h0010);
    end
  endtask

  // Run the test
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    command_random = 64'(unsigned'(seed));
    stub_random = {next_random(command_random), next_random(command_random)};
    $display("[0] tb_l1c_ctrl start, seed %0d", seed);
    model_reset();
    do_reset();
    release_with_read();
    test_reset_values();
    test_access_errors();
    test_read_data_moves();
    test_bank_switch();
    test_flip_edges();
    test_timebase();
    test_resync();
    test_resync_after_completion();
    test_hamming();
    test_counter_edges();
    test_register_edges();
    test_phase();
    test_spy_decode();
    test_rates();
    test_reset_in_transfer();
    check_rates("after resets");
    repeat (20) @(negedge clk);
    $display("[%0d] strobes sent %0d", cycle, fc_sent);
    if (errors == 0) begin
      $display("PASS: tb_l1c_ctrl");
      $finish;
    end else begin
      $display("FAIL: tb_l1c_ctrl with %0d errors", errors);
      $fatal(1, "test failed");
    end
  end

endmodule
