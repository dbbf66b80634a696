// Energy sums testbench

module tb_l1c_energy_sums;
  import l1c_pkg::*;

  // Edges after X_n, where beat b of crossing n is sampled at X_n - 2 + b
  localparam int BeatEdge = -2;
  localparam int CandidateEdge = 15;
  localparam int SumsEdge = 19;

  localparam int Banks = 2;
  localparam int GridRows = 27;
  localparam int MaskWidth = CoreColumns;
  localparam int MaskAll = (1 << MaskWidth) - 1;
  localparam int PhiPositions = 72;
  localparam int ValueLimit = 1 << 24;
  localparam int SignedLimit = 1 << 23;
  localparam int MaxErrorsShown = 30;
  localparam int ReportEvery = 50;
  localparam logic [15:0] MirrorOffset = RegMirrorOffset;
  localparam real Pi = 3.14159265358979323846;

  localparam int StyleRandom = 0;
  localparam int StyleThreshold = 1;
  localparam int StyleSparse = 2;
  localparam int StyleSaturated = 3;
  localparam int StyleLargest = 4;
  localparam int Styles = 5;

  typedef struct packed {
    logic        write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic        bank;
  } cfg_op_t;

  // Register state of both banks
  typedef struct {
    int sum_thr[Banks];
    int ht_thr[Banks];
    int et_mask[Banks];
    int ht_mask[Banks];
  } regs_t;

  class crossing_c;
    cal_tower_t grid     [GridRows] [Columns];
    jet_cand_t  cands    [JetSlots];
    int         bank;
    int         quadrant;
    int         serial;
    int         start;
    int         style;
    bit         optional;
    bit         dropped;
  endclass

  typedef struct {
    bit                                         reset;
    tag_t                                       tag;
    cal_tower_t [RowsPerGroup-1:0][Columns-1:0] towers;
    logic [1:0]                                 quadrant;
    bit                                         cand_valid;
    serial_t                                    cand_serial;
    jet_cand_t [JetSlots-1:0]                   cand;
    crossing_c                                  cand_of;
    bit                                         has_op;
    cfg_op_t                                    op;
  } item_t;

  typedef struct {
    serial_t          serial;
    logic [3:0][31:0] word;
    bit               optional;
    int               style;
  } expected_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  l1c_cfg_if cfg_bus ();
  l1c_tower_if tower_bus ();
  l1c_jet_cand_if cand_bus ();
  l1c_sums_if sums_bus ();
  logic [CfgDataWidth-1:0] cfg_rdata;

  l1c_energy_sums dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg        (cfg_bus),
      .cfg_rdata_o(cfg_rdata),
      .tower      (tower_bus),
      .jet_cand   (cand_bus),
      .sums       (sums_bus)
  );

  always #1 clk = ~clk;

  // Plan, register models and results
  item_t plan[$];
  crossing_c crossings[$];
  regs_t exec_regs;
  regs_t plan_regs;
  expected_t expected_at[int];
  int silent_at[int];
  int read_expected_at[int];
  int cos_table[PhiPositions];
  int sin_table[PhiPositions];

  int tower_cursor = 0;
  int op_cursor = 0;
  int planned_serial = 0;
  int last_use[Banks] = '{-1, -1};
  int last_write[Banks] = '{-1, -1};

  int exec_index = 0;
  int errors = 0;
  int checks = 0;
  int sums_checked = 0;
  int optional_seen = 0;
  int dropped_checked = 0;
  int dropped_planned = 0;
  int whole_after_reset = 0;
  int reads_checked = 0;
  int clamps = 0;
  int quadrant_seen[4];
  int bank_seen[Banks];
  int style_seen[Styles];
  int towers_at_threshold = 0;
  int towers_below_threshold = 0;
  int towers_masked = 0;
  int towers_saturated = 0;
  int jets_at_threshold = 0;
  int jets_masked = 0;
  int jets_saturated = 0;
  longint largest_et = 0;
  longint largest_ht = 0;
  longint largest_missing = 0;

  task automatic fail(string message);
    errors++;
    if (errors <= MaxErrorsShown) $display("ERROR item %0d: %s", exec_index, message);
  endtask

  // Coefficient tables straight from the formula
  function automatic int round_away(real value);
    if (value >= 0.0) return int'($floor(value + 0.5));
    return -int'($floor(-value + 0.5));
  endfunction

  function automatic void make_tables();
    for (int phi = 0; phi < PhiPositions; phi++) begin
      real angle;
      angle = (real'(phi) + 0.5) * 2.0 * Pi / real'(PhiPositions);
      cos_table[phi] = round_away(1024.0 * $cos(angle));
      sin_table[phi] = round_away(1024.0 * $sin(angle));
    end
  endfunction

  function automatic longint floor_divide(longint value, longint divisor);
    longint quotient;
    quotient = value / divisor;
    if (value % divisor != 0 && value < 0) quotient--;
    return quotient;
  endfunction

  function automatic logic [31:0] unsigned_word(longint value, bit flag);
    if (value >= ValueLimit) begin
      value = ValueLimit - 1;
      flag  = 1;
      clamps++;
    end
    return {flag, 7'b0, 24'(value)};
  endfunction

  function automatic logic [31:0] signed_word(longint value, bit flag);
    if (value >= SignedLimit) begin
      value = SignedLimit - 1;
      flag  = 1;
      clamps++;
    end else if (value < -SignedLimit) begin
      value = -SignedLimit;
      flag  = 1;
      clamps++;
    end
    return {flag, 7'b0, 24'(value)};
  endfunction

  function automatic void reset_regs(ref regs_t regs);
    for (int bank = 0; bank < Banks; bank++) begin
      regs.sum_thr[bank] = 1;
      regs.ht_thr[bank]  = 60;
      regs.et_mask[bank] = MaskAll;
      regs.ht_mask[bank] = MaskAll;
    end
  endfunction

  function automatic void write_regs(ref regs_t regs, cfg_op_t op);
    if (op.addr[15:2] == RegSumThr[15:2]) regs.sum_thr[op.bank] = int'(op.wdata[7:0]);
    if (op.addr[15:2] == RegHtThr[15:2]) regs.ht_thr[op.bank] = int'(op.wdata[11:0]);
    if (op.addr[15:2] == RegEtMask[15:2]) regs.et_mask[op.bank] = int'(op.wdata) & MaskAll;
    if (op.addr[15:2] == RegHtMask[15:2]) regs.ht_mask[op.bank] = int'(op.wdata) & MaskAll;
  endfunction

  // Mirror reads return the bank on the bus
  function automatic int read_regs(regs_t regs, cfg_op_t op);
    logic [15:0] addr;
    addr = op.addr & ~MirrorOffset;
    if (addr[15:2] == RegSumThr[15:2]) return regs.sum_thr[op.bank];
    if (addr[15:2] == RegHtThr[15:2]) return regs.ht_thr[op.bank];
    if (addr[15:2] == RegEtMask[15:2]) return regs.et_mask[op.bank];
    if (addr[15:2] == RegHtMask[15:2]) return regs.ht_mask[op.bank];
    return 0;
  endfunction

  // Expected sums of one crossing
  function automatic expected_t expect_sums(crossing_c crossing);
    expected_t result;
    longint total;
    longint mex;
    longint mey;
    longint ht;
    bit tower_flag;
    bit ht_flag;
    int bank;
    int level;
    bank = crossing.bank;
    level = exec_regs.sum_thr[bank] * 128;
    total = 0;
    mex = 0;
    mey = 0;
    tower_flag = 0;
    for (int row = CoreRowFirst; row <= CoreRowLast; row++) begin
      longint row_sum;
      int phi;
      row_sum = 0;
      for (int column = CoreColumnFirst; column < Columns; column++) begin
        cal_tower_t tower;
        int value;
        bit unmasked;
        tower = crossing.grid[row][column];
        value = int'(tower.ecal) + int'(tower.hcal);
        unmasked = exec_regs.et_mask[bank][column-CoreColumnFirst];
        if (value == level && unmasked) towers_at_threshold++;
        if (value == level - 1 && unmasked) towers_below_threshold++;
        if (value >= level && !unmasked) towers_masked++;
        if (value >= level && unmasked) begin
          row_sum += value;
          if (tower.ecal_sat || tower.hcal_sat) begin
            tower_flag = 1;
            towers_saturated++;
          end
        end
      end
      phi = (18 * crossing.quadrant + row - 4) % PhiPositions;
      total += row_sum;
      mex -= longint'(cos_table[phi]) * row_sum;
      mey -= longint'(sin_table[phi]) * row_sum;
    end

    ht = 0;
    ht_flag = 0;
    for (int slot = 0; slot < JetSlots; slot++) begin
      jet_cand_t jet;
      bit unmasked;
      jet = crossing.cands[slot];
      if (!jet.valid) continue;
      unmasked = jet.eta < MaskWidth && exec_regs.ht_mask[bank][jet.eta];
      if (int'(jet.et) == exec_regs.ht_thr[bank] && unmasked) jets_at_threshold++;
      if (int'(jet.et) >= exec_regs.ht_thr[bank] && !unmasked) jets_masked++;
      if (int'(jet.et) >= exec_regs.ht_thr[bank] && unmasked) begin
        ht += jet.et;
        if (jet.sat) begin
          ht_flag = 1;
          jets_saturated++;
        end
      end
    end

    result.serial = serial_t'(crossing.serial);
    result.optional = crossing.optional;
    result.style = crossing.style;
    result.word[0] = unsigned_word((total + 64) >>> 7, tower_flag);
    result.word[1] = unsigned_word(ht, ht_flag);
    result.word[2] = signed_word(floor_divide(mex + 65536, 131072), tower_flag);
    result.word[3] = signed_word(floor_divide(mey + 65536, 131072), tower_flag);
    if ((total + 64) >>> 7 > largest_et) largest_et = (total + 64) >>> 7;
    if (ht > largest_ht) largest_ht = ht;
    for (int component = 0; component < 2; component++) begin
      longint missing;
      missing = floor_divide((component == 0 ? mex : mey) + 65536, 131072);
      if (missing < 0) missing = -missing;
      if (missing > largest_missing) largest_missing = missing;
    end
    return result;
  endfunction

  // Check what the unit presents at this edge
  task automatic check_outputs(int index);
    checks++;
    if (sums_bus.valid === 1'b1) begin
      if (!expected_at.exists(index)) begin
        fail($sformatf("unexpected sums, serial %0d", sums_bus.serial));
      end else begin
        expected_t want;
        want = expected_at[index];
        if (sums_bus.serial !== want.serial || sums_bus.word !== want.word) begin
          fail($sformatf(
               "serial %0d style %0d: got serial %0d ET %h HT %h MEx %h MEy %h, expected %h %h %h %h",
               want.serial,
               want.style,
               sums_bus.serial,
               sums_bus.word[0],
               sums_bus.word[1],
               sums_bus.word[2],
               sums_bus.word[3],
               want.word[0],
               want.word[1],
               want.word[2],
               want.word[3]
               ));
        end
        if (want.optional) optional_seen++;
        else sums_checked++;
      end
    end else if (sums_bus.valid !== 1'b0) begin
      fail("sums valid is unknown");
    end else if (expected_at.exists(index) && !expected_at[index].optional) begin
      fail($sformatf("no sums for serial %0d", expected_at[index].serial));
    end
    if (expected_at.exists(index)) expected_at.delete(index);

    // A dropped crossing leaves no sums at its own edge either
    if (silent_at.exists(index)) begin
      if (sums_bus.valid === 1'b0) dropped_checked++;
      else fail($sformatf("sums for serial %0d, which reset cut", silent_at[index]));
      silent_at.delete(index);
    end

    checks++;
    if (read_expected_at.exists(index)) begin
      if (cfg_rdata !== read_expected_at[index]) begin
        fail($sformatf("read data %h, expected %h", cfg_rdata, read_expected_at[index]));
      end
      reads_checked++;
      read_expected_at.delete(index);
    end else if (cfg_rdata !== '0) begin
      fail($sformatf("read data %h without a read", cfg_rdata));
    end
  endtask

  // Drive one planned item
  task automatic drive(item_t item, int index);
    rst_n = !item.reset;
    if (item.reset) reset_regs(exec_regs);
    tower_bus.tag = item.tag;
    tower_bus.tower = item.towers;
    cfg_bus.quadrant = item.quadrant;
    cand_bus.valid = item.cand_valid;
    cand_bus.serial = item.cand_serial;
    cand_bus.crossing = crossing_t'($urandom);
    cand_bus.cand = item.cand;

    cfg_bus.valid = 1'b0;
    cfg_bus.write = 1'($urandom);
    cfg_bus.addr = 16'($urandom);
    cfg_bus.wdata = $urandom;
    cfg_bus.bank = 1'($urandom);
    if (item.has_op) begin
      cfg_bus.valid = 1'b1;
      cfg_bus.write = item.op.write;
      cfg_bus.addr  = item.op.addr;
      cfg_bus.wdata = item.op.wdata;
      cfg_bus.bank  = item.op.bank;
      if (!item.reset) begin
        if (item.op.write) begin
          if ((item.op.addr & MirrorOffset) == 0) write_regs(exec_regs, item.op);
        end else begin
          read_expected_at[index+1] = read_regs(exec_regs, item.op);
        end
      end
    end

    // The crossing's registers are stable from its first beat to its jets
    if (item.cand_of != null && !item.reset && item.cand_of.dropped) begin
      silent_at[item.cand_of.start-BeatEdge+SumsEdge] = item.cand_of.serial;
    end else if (item.cand_of != null && !item.reset) begin
      crossing_c crossing;
      crossing = item.cand_of;
      expected_at[crossing.start-BeatEdge+SumsEdge] = expect_sums(crossing);
      if (!crossing.optional) begin
        quadrant_seen[crossing.quadrant]++;
        bank_seen[crossing.bank]++;
        style_seen[crossing.style]++;
      end
    end
  endtask

  // Planned items are created on demand, idle until filled
  function automatic item_t idle_item();
    item_t item;
    item = '{default: '0, cand_of: null};
    item.tag = tag_t'({$urandom, $urandom});
    item.tag.valid = 1'b0;
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < Columns; column++) begin
        item.towers[row][column] = cal_tower_t'({$urandom, $urandom});
      end
    end
    item.quadrant = 2'($urandom);
    for (int slot = 0; slot < JetSlots; slot++) item.cand[slot] = jet_cand_t'($urandom);
    item.cand_serial = serial_t'($urandom);
    return item;
  endfunction

  function automatic void ensure(int index);
    while (plan.size() <= index) plan.push_back(idle_item());
  endfunction

  function automatic void attach_op(cfg_op_t op, int earliest);
    int index;
    index = earliest > op_cursor ? earliest : op_cursor;
    ensure(index);
    while (plan[index].has_op || plan[index].reset) begin
      index++;
      ensure(index);
    end
    plan[index].has_op = 1;
    plan[index].op = op;
    op_cursor = index + 1 + int'($urandom_range(2));
    if (op.write) begin
      if (op.addr[15:2] inside {RegSumThr[15:2], RegHtThr[15:2], RegEtMask[15:2],
                                RegHtMask[15:2]} && last_write[op.bank] < index) begin
        last_write[op.bank] = index;
      end
      if ((op.addr & MirrorOffset) == 0) write_regs(plan_regs, op);
    end
  endfunction

  // Towers of one crossing
  function automatic cal_tower_t make_tower(int style, int level);
    cal_tower_t tower;
    int value;
    tower = cal_tower_t'({$urandom, $urandom});
    tower.ecal_sat = $urandom_range(19) == 0;
    tower.hcal_sat = $urandom_range(19) == 0;
    case (style)
      StyleThreshold: begin
        value = level + int'($urandom_range(4)) - 2;
        if (value < 0) value = 0;
        tower.ecal = 16'($urandom_range(value < 16'hFFFF ? value : 16'hFFFF));
        tower.hcal = 16'(value - int'(tower.ecal));
      end
      StyleSparse: begin
        if ($urandom_range(15) != 0) begin
          tower.ecal = 16'($urandom_range(level > 2 ? level / 2 : 0));
          tower.hcal = 0;
          tower.ecal_sat = 0;
          tower.hcal_sat = 0;
        end
      end
      StyleSaturated: begin
        tower = '{ecal: 16'hFFFF, hcal: 16'hFFFF, ecal_sat: 1'b1, hcal_sat: 1'b1};
      end
      StyleLargest: begin
        tower = '{ecal: 16'hFFFE, hcal: 16'hFFFE, ecal_sat: 1'b0, hcal_sat: 1'b0};
      end
      default: begin
        case ($urandom_range(
            3
        ))
          0: begin
            tower.ecal = 16'($urandom_range(level * 2 + 4));
            tower.hcal = 16'($urandom_range(level + 4));
          end
          1: tower.hcal = 16'($urandom_range(255));
          default: ;
        endcase
      end
    endcase
    return tower;
  endfunction

  function automatic jet_cand_t make_jet(int style, int threshold);
    jet_cand_t jet;
    jet = jet_cand_t'($urandom);
    if (style == StyleSaturated || style == StyleLargest) begin
      jet.valid = 1'b1;
      jet.et = style == StyleSaturated ? EtMax : EtMax - 1;
      jet.sat = style == StyleSaturated;
      jet.eta = 5'($urandom_range(MaskWidth - 1));
      return jet;
    end
    jet.valid = $urandom_range(2) != 0;
    if (!jet.valid) return jet;
    jet.eta = 5'($urandom_range(MaskWidth - 1));
    jet.sat = 1'b0;
    case ($urandom_range(
        5
    ))
      0, 1: jet.et = EtWidth'(threshold + int'($urandom_range(2)) - 1);
      2: begin
        jet.et  = EtMax;
        jet.sat = 1'b1;
      end
      default: jet.et = EtWidth'($urandom_range(1, 400));
    endcase
    if (jet.et == 0) jet.et = 1;
    return jet;
  endfunction

  // Plan one crossing at the tower cursor
  function automatic void plan_crossing(int bank, int style, int quadrant = -1);
    crossing_c crossing;
    int level;
    bit aligned;
    crossing = new();
    crossing.bank = bank;
    crossing.style = style;
    crossing.quadrant = quadrant < 0 ? int'($urandom_range(3)) : quadrant;
    crossing.serial = planned_serial;
    crossing.start = tower_cursor;
    crossing.optional = 0;
    crossing.dropped = 0;
    if (tower_cursor <= last_write[bank]) begin
      $display("FAIL: crossing %0d of bank %0d planned over a write", planned_serial, bank);
      $fatal(1, "plan");
    end
    level   = plan_regs.sum_thr[bank] * 128;
    aligned = $urandom_range(7) != 0;
    for (int row = 0; row < GridRows; row++) begin
      for (int column = 0; column < Columns; column++) begin
        bit core;
        core = row >= CoreRowFirst && row <= CoreRowLast && column >= CoreColumnFirst;
        if (core || style == StyleSaturated || style == StyleLargest) begin
          crossing.grid[row][column] = make_tower(style, level);
        end else begin
          crossing.grid[row][column] = cal_tower_t'({$urandom, $urandom});
        end
      end
    end
    for (int slot = 0; slot < JetSlots; slot++) begin
      crossing.cands[slot] = make_jet(style, plan_regs.ht_thr[bank]);
    end

    ensure(tower_cursor + CandidateEdge - BeatEdge);
    for (int beat = 0; beat < int'(BeatsPerCrossing); beat++) begin
      int index;
      index = tower_cursor + beat;
      plan[index].tag.valid = 1'b1;
      plan[index].tag.beat = beat_t'(beat);
      plan[index].tag.serial = serial_t'(planned_serial);
      plan[index].tag.crossing = crossing_t'(planned_serial % OrbitLengthDefault);
      plan[index].tag.bank = bank[0];
      plan[index].tag.first = planned_serial % OrbitLengthDefault == 0;
      plan[index].tag.aligned = aligned;
      if (beat >= 2 && beat <= 8) plan[index].quadrant = 2'(crossing.quadrant);
      for (int row = 0; row < RowsPerGroup; row++) begin
        for (int column = 0; column < Columns; column++) begin
          if (beat > 0) begin
            plan[index].towers[row][column] = crossing.grid[RowsPerGroup*(beat-1)+row][column];
          end
        end
      end
    end
    begin
      int index;
      index = tower_cursor + CandidateEdge - BeatEdge;
      plan[index].cand_valid = 1'b1;
      plan[index].cand_serial = serial_t'(planned_serial);
      for (int slot = 0; slot < JetSlots; slot++) plan[index].cand[slot] = crossing.cands[slot];
      plan[index].cand_of = crossing;
    end
    if (last_use[bank] < tower_cursor + SumsEdge - BeatEdge) begin
      last_use[bank] = tower_cursor + SumsEdge - BeatEdge;
    end
    crossings.push_back(crossing);
    tower_cursor += BeatsPerCrossing;
    planned_serial++;
  endfunction

  function automatic void plan_gap(int cycles);
    tower_cursor += cycles;
    ensure(tower_cursor);
  endfunction

  // Crossings with a bank and style policy, -1 for random
  function automatic void plan_crossings(int count, int bank, int style);
    for (int index = 0; index < count; index++) begin
      int chosen_bank;
      int chosen_style;
      chosen_bank = bank < 0 ? int'($urandom_range(1)) : bank;
      if (tower_cursor <= last_write[chosen_bank]) chosen_bank = 1 - chosen_bank;
      chosen_style = style < 0 ? int'($urandom_range(StyleSparse)) : style;
      if ($urandom_range(15) == 0) plan_gap(int'($urandom_range(1, 12)));
      plan_crossing(chosen_bank, chosen_style);
    end
  endfunction

  // Reset in the middle of traffic, crossings in flight need not appear
  function automatic void plan_reset(int cycles);
    int first;
    first = tower_cursor - int'($urandom_range(1, BeatsPerCrossing - 1));
    ensure(first + cycles);
    for (int index = first; index < first + cycles; index++) plan[index].reset = 1;
    foreach (crossings[index]) begin
      if (crossings[index].start - BeatEdge + SumsEdge >= first) crossings[index].optional = 1;
    end
    reset_regs(plan_regs);
    for (int bank = 0; bank < Banks; bank++) begin
      last_use[bank]   = first + cycles - 1;
      last_write[bank] = -1;
    end
    if (tower_cursor < first + cycles) tower_cursor = first + cycles;
    op_cursor = first + cycles;
    planned_serial = 0;
  endfunction

  // Reset over beats first_beat to last_beat of the next crossing. The sums of a crossing cover
  // core rows 4 to 21, which arrive on beats 2 to 8, and reset drops the crossings in flight. A
  // crossing whose first core beat is sampled before reset ends has lost rows, so it must leave
  // no sums, while one whose core beats all follow reset is whole and leaves its full sums.
  function automatic void plan_cut(int first_beat, int last_beat);
    int start;
    start = tower_cursor;
    ensure(start + last_beat);
    for (int index = start + first_beat; index <= start + last_beat; index++) begin
      plan[index].reset = 1;
    end
    foreach (crossings[index]) begin
      if (crossings[index].start - BeatEdge + SumsEdge >= start + first_beat) begin
        crossings[index].optional = 1;
      end
    end
    reset_regs(plan_regs);
    for (int bank = 0; bank < Banks; bank++) begin
      last_use[bank]   = start + last_beat;
      last_write[bank] = -1;
    end
    op_cursor = start + last_beat + 1;
    planned_serial = 0;
    plan_crossing(int'($urandom_range(1)), StyleRandom);
    if (last_beat >= int'(CoreRowFirst / RowsPerGroup + 1)) begin
      crossings[$].dropped = 1;
      dropped_planned++;
    end else begin
      whole_after_reset++;
    end
  endfunction

  function automatic cfg_op_t make_op(bit write, logic [15:0] addr, int bank, int data = 0);
    cfg_op_t op;
    op.write = write;
    op.addr  = addr;
    op.bank  = bank[0];
    op.wdata = data;
    return op;
  endfunction

  // Random settings into one bank once no crossing uses it
  function automatic void plan_bank_writes(int bank, bit open);
    cfg_op_t ops[$];
    int sum_thr;
    int ht_thr;
    sum_thr = $urandom_range(3) == 0 ? int'($urandom_range(255)) : int'($urandom_range(6));
    case ($urandom_range(
        4
    ))
      0: ht_thr = 0;
      1: ht_thr = int'($urandom_range(4095));
      default: ht_thr = int'($urandom_range(1, 300));
    endcase
    ops.push_back(make_op(1, RegSumThr, bank, int'({24'($urandom), 8'(sum_thr)})));
    ops.push_back(make_op(1, RegHtThr, bank, int'({20'($urandom), 12'(ht_thr)})));
    if (open) begin
      ops.push_back(make_op(1, RegEtMask, bank, int'($urandom) | MaskAll));
      ops.push_back(make_op(1, RegHtMask, bank, int'($urandom) | MaskAll));
    end else begin
      ops.push_back(make_op(1, RegEtMask, bank, int'($urandom | ($urandom & $urandom))));
      ops.push_back(make_op(1, RegHtMask, bank, int'($urandom | ($urandom & $urandom))));
    end

    // Writes that must not change the registers
    ops.push_back(make_op(1, RegSumThr | MirrorOffset, bank, int'($urandom)));
    ops.push_back(make_op(1, RegTauIsoThr, bank, int'($urandom)));
    ops.push_back(make_op(1, RegHtMask + 16'h4, bank, int'($urandom)));
    ops.shuffle();
    foreach (ops[index]) attach_op(ops[index], last_use[bank] + 1);

    // Cover the writes with crossings of the other bank
    while (tower_cursor <= last_write[bank]) plan_crossings(1, 1 - bank, -1);
  endfunction

  function automatic void plan_read_back();
    logic [15:0] registers[4] = '{RegSumThr, RegHtThr, RegEtMask, RegHtMask};
    logic [15:0] others[4] = '{RegTauIsoThr, RegHtMask + 16'h4, RegJetSeedThr, RegSumThr + 16'h2};
    for (int bank = 0; bank < Banks; bank++) begin
      foreach (registers[index]) attach_op(make_op(0, registers[index], bank), 0);
      foreach (registers[index]) begin
        attach_op(make_op(0, registers[index] | MirrorOffset, bank), 0);
      end
    end
    foreach (others[index]) attach_op(make_op(0, others[index], int'($urandom_range(1))), 0);
  endfunction

  // Execute the plan, one item a cycle: check, then drive
  initial begin
    forever begin
      @(negedge clk);
      if (exec_index >= plan.size()) continue;
      check_outputs(exec_index);
      drive(plan[exec_index], exec_index);
      exec_index++;
      if (exec_index % (ReportEvery * int'(BeatsPerCrossing)) == 0) begin
        $display("tb_l1c_energy_sums: item %0d of %0d, %0d sums checked, %0d errors", exec_index,
                 plan.size(), sums_checked, errors);
      end
    end
  end

  initial begin
    int crossings_per_phase = 60;
    void'($value$plusargs("crossings=%d", crossings_per_phase));
    $display("tb_l1c_energy_sums: %0d crossings per phase", crossings_per_phase);
    make_tables();
    reset_regs(exec_regs);
    reset_regs(plan_regs);

    tower_bus.tag = '0;
    tower_bus.tower = '0;
    cand_bus.valid = 1'b0;
    cand_bus.serial = '0;
    cand_bus.crossing = '0;
    cand_bus.cand = '0;
    cfg_bus.valid = 1'b0;
    cfg_bus.write = 1'b0;
    cfg_bus.addr = '0;
    cfg_bus.wdata = '0;
    cfg_bus.bank = 1'b0;
    cfg_bus.quadrant = '0;
    cfg_bus.eta_side = 1'b0;
    cfg_bus.orbit_length = crossing_t'(OrbitLengthDefault);
    cfg_bus.realign = 1'b0;
    cfg_bus.switch_request = 1'b0;

    // Reset values, with an access in the first cycle after reset
    ensure(3);
    for (int index = 0; index < 4; index++) plan[index].reset = 1;
    tower_cursor = 4;
    op_cursor = 4;
    attach_op(make_op(0, RegEtMask, 1), 4);
    plan_read_back();
    $display("tb_l1c_energy_sums: phase 1, reset values");
    plan_crossings(crossings_per_phase / 2, -1, -1);

    // Random settings in alternate banks, bank changes between crossings
    $display("tb_l1c_energy_sums: phase 2, random settings");
    for (int round = 0; round < 4; round++) begin
      plan_bank_writes(round % 2, 0);
      plan_read_back();
      plan_crossings(crossings_per_phase, -1, -1);
    end

    // Largest sums on every quadrant in both banks
    $display("tb_l1c_energy_sums: phase 3, largest sums");
    plan_bank_writes(1, 1);
    plan_bank_writes(0, 1);
    plan_read_back();
    for (int quadrant = 0; quadrant < 4; quadrant++) begin
      for (int bank = 0; bank < Banks; bank++) begin
        plan_crossing(bank, StyleSaturated, quadrant);
        plan_crossing(bank, StyleLargest, quadrant);
        plan_crossing(bank, StyleRandom, quadrant);
      end
    end
    plan_crossings(crossings_per_phase / 2, -1, StyleThreshold);

    // Reset in mid-traffic, with a write in the first cycle after it
    $display("tb_l1c_energy_sums: phase 4, reset under traffic");
    plan_bank_writes(0, 0);
    plan_crossings(crossings_per_phase / 2, -1, -1);
    plan_reset(3);
    attach_op(make_op(1, RegSumThr, 1, 3), op_cursor);
    plan_read_back();
    plan_crossings(crossings_per_phase / 2, -1, -1);
    plan_bank_writes(1, 0);
    plan_crossings(crossings_per_phase / 2, -1, -1);

    // Reset ends on each beat of a crossing, the first core beat before it or after it
    $display("tb_l1c_energy_sums: phase 5, crossings cut by reset");
    for (int bank = 0; bank < Banks; bank++) begin
      if (tower_cursor <= last_write[bank]) plan_gap(last_write[bank] + 1 - tower_cursor);
    end
    if (tower_cursor < op_cursor) plan_gap(op_cursor - tower_cursor);
    for (int last_beat = 0; last_beat < int'(BeatsPerCrossing) - 1; last_beat++) begin
      plan_cut(last_beat - 2, last_beat);
      plan_crossings(3, -1, -1);
    end
    plan_cut(-6, 3);
    plan_crossings(3, -1, -1);
    plan_cut(3, 4);
    plan_crossings(3, -1, -1);
    plan_cut(5, 5);
    plan_crossings(3, -1, -1);
    plan_gap(SumsEdge - BeatEdge + 2);
    ensure(op_cursor + 2);

    $display("tb_l1c_energy_sums: %0d items planned", plan.size());
    wait (exec_index >= plan.size());
    @(negedge clk);

    // Coverage
    for (int quadrant = 0; quadrant < 4; quadrant++) begin
      if (quadrant_seen[quadrant] == 0) fail($sformatf("quadrant %0d never checked", quadrant));
    end
    for (int bank = 0; bank < Banks; bank++) begin
      if (bank_seen[bank] == 0) fail($sformatf("bank %0d never checked", bank));
    end
    for (int style = 0; style < Styles; style++) begin
      if (style_seen[style] == 0) fail($sformatf("style %0d never checked", style));
    end
    if (towers_at_threshold == 0) fail("no tower exactly at threshold");
    if (towers_below_threshold == 0) fail("no tower one below threshold");
    if (towers_masked == 0) fail("no tower masked");
    if (towers_saturated == 0) fail("no saturated tower contributed");
    if (jets_at_threshold == 0) fail("no jet exactly at threshold");
    if (jets_masked == 0) fail("no jet masked");
    if (jets_saturated == 0) fail("no saturated jet contributed");
    if (reads_checked == 0) fail("no register read checked");
    if (expected_at.size() != 0) fail($sformatf("%0d sums never checked", expected_at.size()));
    if (dropped_checked != dropped_planned) begin
      fail($sformatf("%0d of %0d cut crossings checked", dropped_checked, dropped_planned));
    end

    $display("tb_l1c_energy_sums: %0d crossings, %0d sums checked, %0d optional seen",
             crossings.size(), sums_checked, optional_seen);
    $display("tb_l1c_energy_sums: %0d crossings cut by reset left no sums, %0d whole after reset",
             dropped_checked, whole_after_reset);
    $display(
        "tb_l1c_energy_sums: %0d reads, towers %0d at threshold, %0d below, %0d masked, %0d saturated",
        reads_checked, towers_at_threshold, towers_below_threshold, towers_masked,
        towers_saturated);
    $display("tb_l1c_energy_sums: jets %0d at threshold, %0d masked, %0d saturated",
             jets_at_threshold, jets_masked, jets_saturated);
    $display(
        "tb_l1c_energy_sums: largest ET %0d, HT %0d, missing %0d, clamps %0d (no sum can pass 24 bits)",
        largest_et, largest_ht, largest_missing, clamps);
    $display("tb_l1c_energy_sums: %0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
