// Spy buffer unit testbench

module tb_l1c_spy;
  import l1c_pkg::*;

  localparam int Lanes = InputLanes;
  localparam int Beats = BeatsPerCrossing;
  localparam int Crossings = SpyCrossings;
  localparam int Orbit = 50;
  localparam int WatchdogEdges = 1_500_000;
  localparam int HalfWords = Crossings * Beats * Lanes * 2;

  // SPY_ADDR fields, as wide as the geometry needs
  localparam int LaneBits = $clog2(Lanes);
  localparam int CrossingBits = $clog2(Crossings);
  localparam int LaneLsb = 1;
  localparam int BeatLsb = LaneLsb + LaneBits;
  localparam int CrossingLsb = BeatLsb + BeatWidth;
  localparam int PositionBits = CrossingLsb + CrossingBits;
  localparam logic [15:0] PositionMask = 16'((1 << PositionBits) - 1);

  // Crossings into a capture for the re-arm and reset steps, scaled to the buffer depth
  localparam int RearmFirst = Crossings * 23 / 64;
  localparam int RearmSecond = Crossings * 40 / 64;
  localparam int ResetAfter = Crossings * 31 / 64;

  // Edges on each side of the settling edge that the freeze sweep reads on
  localparam int SweepBefore = 4;
  localparam int SweepAfter = 4;

  // Access spacing at the unit for back-to-back APB transfers with two wait states
  localparam int ReadToRead = 4;
  localparam int WriteToRead = 2;
  localparam int ReadToWrite = 6;
  localparam int WriteToWrite = 4;

  // Register fields
  localparam logic [31:0] ControlArm = 32'h1;
  localparam logic [31:0] ControlAtCrossing = 32'h2;

  typedef enum int {
    MIdle,
    MArmed,
    MCapturing,
    MFrozen
  } m_state_e;

  // Clock, reset and ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   edge_count = 0;

  always #1 clk = ~clk;

  always @(posedge clk) edge_count <= edge_count + 1;

  logic [CfgDataWidth-1:0] cfg_rdata;
  logic                    busy;

  l1c_cfg_if cfg ();
  l1c_spy_if spy ();

  l1c_spy dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg        (cfg.unit),
      .cfg_rdata_o(cfg_rdata),
      .spy        (spy.spy),
      .busy_o     (busy)
  );

  assign cfg.bank = 1'b0;
  assign cfg.quadrant = '0;
  assign cfg.eta_side = 1'b0;
  assign cfg.orbit_length = crossing_t'(Orbit);
  assign cfg.realign = 1'b0;
  assign cfg.switch_request = 1'b0;

  int errors = 0;
  int now_edge = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $display("[%0d] ERROR %s", now_edge, text);
  endfunction

  // Drives for the next edge
  bit          drive_reset = 1'b1;
  bit          drive_valid = 1'b0;
  bit          drive_write = 1'b0;
  logic [15:0] drive_addr = '0;
  logic [31:0] drive_wdata = '0;

  // Lane word source: crossings of ten beats with gaps, jumps and missing lanes
  bit          src_on = 1'b0;
  int          src_beat = 0;
  int          src_gap = 0;
  int          src_crossing = Orbit - 1;
  int          src_serial = 0;
  int          src_gaps = 0;
  int          src_jumps = 0;
  logic [63:0] src_words                [Beats][Lanes];

  function automatic logic [63:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  function automatic void source_step();
    spy.tag = '0;
    for (int lane = 0; lane < Lanes; lane++) spy.word[lane] = random_word();
    if (!src_on) return;
    if (src_gap > 0) begin
      src_gap--;
      return;
    end
    if (src_beat == 0) begin
      if ($urandom_range(29) == 0) begin
        src_crossing = $urandom_range(Orbit - 1);
        src_jumps++;
      end else begin
        src_crossing = (src_crossing + 1) % Orbit;
      end
      src_serial++;
      for (int lane = 0; lane < Lanes; lane++) begin
        bit missing;
        missing = $urandom_range(7) == 0;
        for (int beat = 0; beat < Beats; beat++) begin
          src_words[beat][lane] = missing ? '0 : random_word();
        end
      end
    end
    spy.tag.valid = 1'b1;
    spy.tag.beat = beat_t'(src_beat);
    spy.tag.crossing = crossing_t'(src_crossing);
    spy.tag.serial = serial_t'(src_serial);
    spy.tag.bank = 1'($urandom_range(1));
    spy.tag.first = src_crossing == 0;
    spy.tag.aligned = 1'($urandom_range(1));
    for (int lane = 0; lane < Lanes; lane++) spy.word[lane] = src_words[src_beat][lane];
    src_beat++;
    if (src_beat == Beats) begin
      src_beat = 0;
      if ($urandom_range(9) == 0) begin
        src_gap = 1 + $urandom_range(8);
        src_gaps++;
      end
    end
  endfunction

  // Spy model, from the words driven
  m_state_e        m_state;
  bit              m_at_crossing;
  int              m_start;
  int              m_first;
  logic     [15:0] m_position;
  int              m_index;
  bit              m_contents;
  bit              m_settling;
  int              m_freeze_edge;
  int              m_start_edge;
  logic     [63:0] m_words             [Crossings][Beats][Lanes];

  // Read in flight
  bit              read_pending = 1'b0;
  bit              read_compare;
  logic     [31:0] read_expected;
  logic     [15:0] read_addr;
  logic     [31:0] read_data;
  int              reads_compared = 0;

  function automatic void model_reset();
    m_state = MIdle;
    m_at_crossing = 0;
    m_start = 0;
    m_first = 0;
    m_position = '0;
    m_index = 0;
    m_contents = 0;
    m_settling = 0;
    m_freeze_edge = -1;
    m_start_edge = -1;
  endfunction

  function automatic bit model_busy();
    return m_state == MArmed || m_state == MCapturing;
  endfunction

  function automatic int position_field(logic [15:0] position, int lsb, int bits);
    return int'((position >> lsb) & 16'((1 << bits) - 1));
  endfunction

  function automatic bit position_valid(logic [15:0] position);
    return position_field(position, LaneLsb, LaneBits) < Lanes &&
        position_field(position, BeatLsb, BeatWidth) < Beats;
  endfunction

  function automatic logic [15:0] make_position(int crossing, int beat, int lane, int upper);
    return 16'((crossing << CrossingLsb) | (beat << BeatLsb) | (lane << LaneLsb) | upper);
  endfunction

  function automatic logic [15:0] step_position(logic [15:0] position);
    int upper;
    int lane;
    int beat;
    int crossing;
    upper = position[0];
    lane = position_field(position, LaneLsb, LaneBits);
    beat = position_field(position, BeatLsb, BeatWidth);
    crossing = position_field(position, CrossingLsb, CrossingBits);
    if (upper == 0) return position | 16'h1;
    lane++;
    if (lane == Lanes) begin
      lane = 0;
      beat++;
      if (beat == Beats) begin
        beat = 0;
        crossing = (crossing + 1) % Crossings;
      end
    end
    return make_position(crossing, beat, lane, 0);
  endfunction

  // Model one edge: answer a read from the old state, then capture, then take writes
  function automatic void model_edge();
    logic [15:0] word_addr;
    bit busy_before;
    bit arm;
    bit header;
    word_addr = {cfg.addr[15:2], 2'b00};
    busy_before = model_busy();
    arm = cfg.valid && cfg.write && word_addr == RegSpyControl && cfg.wdata[0];

    if (cfg.valid && !cfg.write) begin
      read_pending  = 1;
      read_compare  = 1;
      read_addr     = word_addr;
      read_expected = '0;
      case (word_addr)
        RegSpyControl: read_expected = {30'b0, m_at_crossing, 1'b0};
        RegSpyStart: read_expected = 32'(m_start);
        RegSpyStatus:
        read_expected = {
          4'b0, 12'(m_first), 13'b0, m_state == MFrozen, m_state == MCapturing, m_state == MArmed
        };
        RegSpyAddr: read_expected = {16'b0, m_position};
        RegSpyData: begin
          if (!busy_before) begin
            logic [63:0] word;
            int crossing;
            int beat;
            int lane;
            crossing = position_field(m_position, CrossingLsb, CrossingBits);
            beat = position_field(m_position, BeatLsb, BeatWidth);
            lane = position_field(m_position, LaneLsb, LaneBits);
            word = m_words[crossing][beat][lane];
            read_expected = m_position[0] ? word[63:32] : word[31:0];
            read_compare = m_contents;
            m_position = step_position(m_position);
          end
        end
        default: read_expected = '0;
      endcase
    end

    header = spy.tag.valid && spy.tag.beat == 0;
    if (arm) begin
      m_state = MArmed;
      m_contents = 0;
      m_settling = 0;
    end else if (m_settling) begin
      m_settling = 0;
      m_state = MFrozen;
      m_contents = 1;
      m_freeze_edge = now_edge;
    end else if (m_state == MArmed && header &&
                 (!m_at_crossing || int'(spy.tag.crossing) == m_start)) begin
      m_state = MCapturing;
      m_index = 0;
      m_first = int'(spy.tag.crossing);
      m_start_edge = now_edge;
      for (int lane = 0; lane < Lanes; lane++) m_words[0][0][lane] = spy.word[lane];
    end else if (m_state == MCapturing && spy.tag.valid) begin
      if (header) m_index++;
      for (int lane = 0; lane < Lanes; lane++)
      m_words[m_index][spy.tag.beat][lane] = spy.word[lane];
      if (spy.tag.beat == beat_t'(Beats - 1) && m_index == Crossings - 1) m_settling = 1;
    end

    if (cfg.valid && cfg.write) begin
      case (word_addr)
        RegSpyControl: m_at_crossing = cfg.wdata[1];
        RegSpyStart: m_start = int'(cfg.wdata[11:0]);
        RegSpyAddr:
        if (position_valid(cfg.wdata[15:0])) m_position = cfg.wdata[15:0] & PositionMask;
        default: ;
      endcase
    end
  endfunction

  // Drive, model and check every edge, half a cycle before it
  bit reset_prev = 1'b1;

  always @(negedge clk) begin
    now_edge = edge_count + 1;
    if (now_edge > WatchdogEdges) begin
      $display("[%0d] ERROR watchdog expired", now_edge);
      $display("FAIL tb_l1c_spy");
      $fatal(1);
    end

    // Outputs of the previous edge
    if (read_pending) begin
      read_pending = 0;
      read_data = cfg_rdata;
      if (read_compare) begin
        reads_compared++;
        if (cfg_rdata !== read_expected) begin
          fail($sformatf("read %h: %h, expected %h", read_addr, cfg_rdata, read_expected));
        end
      end
    end else if (!reset_prev && cfg_rdata !== '0) begin
      fail($sformatf("read data %h without a read", cfg_rdata));
    end
    if (!reset_prev && busy !== model_busy()) begin
      fail($sformatf("busy %0b, expected %0b", busy, model_busy()));
    end

    // Inputs of this edge
    rst_n = !drive_reset;
    cfg.valid = drive_valid;
    cfg.write = drive_write;
    cfg.addr = drive_addr;
    cfg.wdata = drive_wdata;
    source_step();
    if (drive_reset) begin
      model_reset();
      read_pending = 0;
    end else begin
      model_edge();
    end
    reset_prev  = drive_reset;
    drive_valid = 1'b0;
  end

  // Scenario steps end just after the edge that was prepared
  task automatic step();
    @(posedge clk);
  endtask

  task automatic run(int edges);
    repeat (edges) step();
  endtask

  // One access at the next edge, then wait until the next access may start
  task automatic access (bit write, logic [15:0] addr, logic [31:0] data, int spacing);
    drive_valid = 1'b1;
    drive_write = write;
    drive_addr  = addr;
    drive_wdata = data;
    run(spacing);
  endtask

  task automatic cfg_read(logic [15:0] addr, int spacing = ReadToRead);
    access (0, addr, '0, spacing);
  endtask

  task automatic cfg_write(logic [15:0] addr, logic [31:0] data, int spacing = WriteToWrite);
    access (1, addr, data, spacing);
  endtask

  task automatic arm(bit at_crossing, int start);
    cfg_write(RegSpyStart, 32'(start));
    cfg_write(RegSpyControl, ControlArm | (at_crossing ? ControlAtCrossing : 32'h0));
  endtask

  // Poll the status as software would, with a refused data read now and then
  task automatic wait_frozen(int limit);
    int polls;
    polls = 0;
    while (m_state != MFrozen) begin
      cfg_read(RegSpyStatus);
      if (polls % 7 == 3) cfg_read(RegSpyData);
      polls++;
      if (polls > limit) begin
        fail($sformatf("capture not frozen after %0d polls", polls));
        return;
      end
    end
  endtask

  // Read the first word at the earliest edge after the capture ends
  task automatic read_at_freeze();
    while (m_state != MFrozen) step();
    if (now_edge != m_freeze_edge) fail("missed the first edge for a read after the freeze");
    cfg_read(RegSpyData, ReadToWrite);
  endtask

  // Land one read on the given edge relative to the settling edge of a new capture. The last
  // crossing has no gaps, so its header fixes the edge of the last word.
  task automatic read_near_freeze(logic [15:0] addr, int offset);
    int last_edge;
    int target;
    cfg_write(RegSpyAddr, {
              16'b0,
              make_position(
                  int'($urandom_range(
                      Crossings - 1
                  )),
                  int'($urandom_range(
                      Beats - 1
                  )),
                  int'($urandom_range(
                      Lanes - 1
                  )),
                  int'($urandom_range(
                      1))
              )
              });
    arm(0, 0);
    while (!(m_state == MCapturing && m_index == Crossings - 1)) step();
    last_edge = now_edge + Beats - 1;
    target = last_edge + 1 + offset;
    while (now_edge + 1 < target) step();
    if (now_edge + 1 != target)
      fail($sformatf("missed edge %0d for a read near the freeze", target));
    cfg_read(addr);
    cfg_read(RegSpyAddr);
    wait_frozen(100);
    cfg_read(RegSpyData);
    cfg_read(RegSpyData);
  endtask

  // Read SPY_STATUS and SPY_DATA on every edge around the freeze, one capture each
  task automatic sweep_freeze();
    for (int offset = -SweepBefore; offset <= SweepAfter; offset++) begin
      read_near_freeze(RegSpyStatus, offset);
      read_near_freeze(RegSpyData, offset);
    end
  endtask

  // Read the last stored row at the earliest edge, while its write still waits behind the
  // refill, then again from the buffer once it is written
  task automatic read_last_row();
    logic [15:0] position;
    position = make_position(Crossings - 1, Beats - 1, int'($urandom_range(Lanes - 1)), 0);
    cfg_write(RegSpyAddr, {16'b0, position});
    arm(0, 0);
    read_at_freeze();
    cfg_read(RegSpyData);
    cfg_write(RegSpyAddr, {16'b0, position}, WriteToRead);
    cfg_read(RegSpyData);
    cfg_read(RegSpyData);
  endtask

  // Read both halves of every timing lane word of a crossing, each from its own position. The
  // upper half of the last lane steps to lane 0 of the next beat, which is read too.
  task automatic read_timing_lanes(int crossing);
    for (int beat = 0; beat < Beats; beat++) begin
      for (int lane = TowerLanes; lane < Lanes; lane++) begin
        cfg_write(RegSpyAddr, {16'b0, make_position(crossing, beat, lane, 0)}, WriteToRead);
        cfg_read(RegSpyData);
        cfg_read(RegSpyData);
      end
      cfg_read(RegSpyData);
      cfg_read(RegSpyAddr);
    end
  endtask

  // Read every stored word back to back from position 0
  task automatic read_all();
    cfg_write(RegSpyAddr, 32'h0, WriteToRead);
    for (int index = 0; index < HalfWords; index++) cfg_read(RegSpyData);
    cfg_read(RegSpyAddr);
    if (read_data != 32'h0) fail($sformatf("position %h after a full pass", read_data));
  endtask

  // Read from random positions with random spacing, and try positions outside the buffer
  task automatic read_random(int positions);
    for (int count = 0; count < positions; count++) begin
      logic [15:0] position;
      int crossing;
      int beat;
      int lane;
      int upper;
      crossing = int'($urandom_range(Crossings - 1));
      beat = int'($urandom_range(Beats - 1));
      lane = int'($urandom_range(Lanes - 1));
      upper = int'($urandom_range(1));
      position = make_position(crossing, beat, lane, upper);
      if (count % 11 == 5) begin
        logic [15:0] outside;
        if ($urandom_range(1) == 0)
          lane = Lanes + int'($urandom_range((1 << LaneBits) - 1 - Lanes));
        else beat = Beats + int'($urandom_range((1 << BeatWidth) - 1 - Beats));
        outside = make_position(crossing, beat, lane, upper);
        cfg_write(RegSpyAddr, {16'b0, outside}, WriteToRead);
        cfg_read(RegSpyAddr);
      end
      cfg_write(RegSpyAddr, {16'b0, position}, WriteToRead + $urandom_range(3));
      repeat (1 + $urandom_range(5)) cfg_read(RegSpyData, ReadToRead + $urandom_range(2));
    end
  endtask

  task automatic reset_block(int edges);
    drive_reset = 1'b1;
    run(edges);
    drive_reset = 1'b0;
  endtask

  task automatic show(string label);
    $display("[%0d] %s: first crossing %0d, %0d reads compared, %0d gaps, %0d jumps, %0d errors",
             now_edge, label, m_first, reads_compared, src_gaps, src_jumps, errors);
  endtask

  // Test steps
  initial begin
    int start;
    $display("[0] tb_l1c_spy start");
    model_reset();
    reset_block(5);

    // Registers in the first edges after reset
    $display("[%0d] reset values and register access", now_edge);
    cfg_read(RegSpyStatus, 1);
    cfg_read(RegSpyData, 1);
    cfg_read(RegSpyAddr);
    cfg_read(RegSpyControl);
    cfg_read(RegSpyStart);
    cfg_read(RegSpyStatus + 16'h0004);
    cfg_write(RegSpyStart, 32'hFFFF_F123);
    cfg_read(RegSpyStart);
    cfg_write(RegSpyControl, 32'hFFFF_FFFE, WriteToRead);
    cfg_read(RegSpyControl);
    cfg_write(RegSpyControl, 32'h0);
    cfg_write(RegSpyAddr, 32'hFFFF_FFFF, WriteToRead);
    cfg_read(RegSpyAddr);
    cfg_write(RegSpyAddr, 32'h0000_FE2F, WriteToRead);
    cfg_read(RegSpyAddr);
    cfg_write(RegSpyStatus, 32'hFFFF_FFFF, WriteToRead);
    cfg_write(RegSpyData, 32'hFFFF_FFFF, WriteToRead);
    cfg_read(RegSpyStatus);
    cfg_read(RegSpyAddr);

    // Arm at once, read the first word at the earliest edge, then everything
    src_on = 1'b1;
    run(37);
    $display("[%0d] arm at once", now_edge);
    arm(0, 0);
    read_at_freeze();
    show("frozen");
    read_all();
    show("full read back");

    // Read the timing lanes of the first and the last crossing
    $display("[%0d] timing lanes %0d to %0d", now_edge, TowerLanes, Lanes - 1);
    read_timing_lanes(0);
    read_timing_lanes(Crossings - 1);
    show("timing lanes");

    // Read on every edge around the freeze
    $display("[%0d] reads around the freeze, %0d edges before to %0d after", now_edge, SweepBefore,
             SweepAfter);
    sweep_freeze();
    show("freeze sweep");

    // Read the last row before it is written
    $display("[%0d] read the last row at the freeze", now_edge);
    read_last_row();
    show("last row");

    // Arm at a crossing and read from random positions
    start = (src_crossing + 17) % Orbit;
    $display("[%0d] arm at crossing %0d", now_edge, start);
    arm(1, start);
    wait_frozen(4000);
    if (m_first != start) fail($sformatf("capture started at crossing %0d", m_first));
    cfg_read(RegSpyStatus);
    show("frozen");
    read_random(300);
    show("random read back");

    // Re-arm while waiting and while capturing
    $display("[%0d] re-arm while armed and while capturing", now_edge);
    arm(1, (src_crossing + 40) % Orbit);
    run(60);
    arm(0, 0);
    while (m_state != MCapturing) step();
    run(10 * RearmFirst + $urandom_range(9));
    cfg_read(RegSpyStatus);
    arm(1, (src_crossing + 3) % Orbit);
    while (m_state != MCapturing) step();
    run(10 * RearmSecond);
    arm(0, 0);
    wait_frozen(4000);
    show("frozen");
    read_all();
    show("full read back");

    // Reset in mid-capture, then a register access in the first edge after it
    $display("[%0d] reset in mid-capture", now_edge);
    arm(0, 0);
    while (m_state != MCapturing) step();
    run(10 * ResetAfter + 4);
    reset_block(3);
    cfg_read(RegSpyStatus, 1);
    cfg_read(RegSpyData, 1);
    cfg_read(RegSpyAddr);
    arm(1, (src_crossing + 5) % Orbit);
    wait_frozen(4000);
    show("frozen");
    read_random(200);
    show("random read back");

    // Reset while armed, then arm in the first edge after it
    $display("[%0d] reset while armed", now_edge);
    arm(1, (src_crossing + 30) % Orbit);
    run(20);
    reset_block(2);
    arm(0, 0);
    wait_frozen(4000);
    read_random(50);
    show("random read back");

    run(20);
    if (src_gaps == 0 || src_jumps == 0) fail("the source made no gap or no jump");
    if (errors == 0) begin
      $display("[%0d] %0d reads compared", now_edge, reads_compared);
      $display("PASS tb_l1c_spy");
    end else begin
      $display("FAIL tb_l1c_spy, %0d errors", errors);
    end
    $finish;
  end

endmodule
