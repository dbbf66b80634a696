// Tower calibration and pileup testbench

module tb_l1c_calo;
  import l1c_pkg::*;

  localparam int CalLatency = 3;
  localparam int RhoLatency = CalLatency + 2;
  localparam int HistoryDepth = 16;
  localparam int GridRows = 27;
  localparam int Banks = 2;
  localparam int Kinds = 2;
  localparam int Words = 4;
  localparam int AddressedColumns = 32;
  localparam int MaxCount = 18;
  localparam int MaxErrorsShown = 30;
  localparam int CountWindow = 16;
  localparam int TimingStyles = 4;
  localparam int CoreDeposits = CoreRows * CoreColumns;

  // Edges after X_n of the receiver's last beat and of the out-of-time counts
  localparam int LastBeatEdge = 4;
`ifdef L1C_GEOMETRY_REDUCED
  localparam int CountEdge = 11;
`else
  localparam int CountEdge = 13;
`endif
  localparam int CountDelay = CountEdge - LastBeatEdge;

  typedef struct packed {
    logic        write;
    logic [15:0] addr;
    logic [31:0] wdata;
    logic        bank;
  } cfg_op_t;

  typedef struct {
    tag_t       tag;
    cal_tower_t towers[RowsPerGroup][Columns];
    bit         read;
    bit         read_cal;
    bit         read_pileup;
    int         read_value;
  } history_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  l1c_cfg_if cfg_bus ();
  l1c_raw_if raw_bus ();
  l1c_tower_if tower_bus ();
  l1c_rho_if rho_bus ();
  l1c_timing_count_if count_bus ();
  logic [CfgDataWidth-1:0] cal_rdata;
  logic [CfgDataWidth-1:0] pileup_rdata;

  l1c_tower_cal u_cal (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg         (cfg_bus),
      .cfg_rdata_o (cal_rdata),
      .raw         (raw_bus),
      .tower       (tower_bus),
      .timing_count(count_bus)
  );

  l1c_pileup u_pileup (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg        (cfg_bus),
      .cfg_rdata_o(pileup_rdata),
      .tower      (tower_bus),
      .rho        (rho_bus)
  );

  always #1 clk = ~clk;

  // Register model
  int cal_words[Banks][Kinds][Columns][Words];
  int threshold[Banks];
  int reject_mask[Banks][Kinds];
  int reject_ceiling[Banks][Kinds];

  int cycle = 0;
  int checks = 0;
  int errors = 0;
  int watchdog_cycles = 200000;
  cfg_op_t cfg_queue[$];
  int cfg_gap = 0;
  history_t history[HistoryDepth];
  int expected_rho[int][Columns];
  int count_seen[MaxCount+1];
  int clamps_seen = 0;
  int raw_max_seen = 0;
  int rho_checked = 0;
  int reads_checked = 0;
  int segment_seen[4];
  timing_counts_t expected_counts[int];
  int counts_checked = 0;
  int rejected_seen = 0;
  int kept_by_mask = 0;
  int kept_by_ceiling = 0;
  int kept_raw_max = 0;
  int kept_clamp = 0;
  int zero_ceiling_rejects = 0;
  int full_ceiling_rejects = 0;
  int all_core_flagged = 0;

  // Addresses that neither unit answers
  logic [15:0] unmapped_addresses[6] = '{
      RegJetSeedThr,
      RegEgSeedThr,
      RegCalEcal - 16'h4,
      RegBankedEnd,
      RegCalEcal + RegMirrorOffset,
      RegPileupThr + RegMirrorOffset
  };

  // Unmapped addresses next to the rejection registers
  logic [15:0] unmapped_reject_addresses[3] = '{
      RegRejectEcal - 16'h4,
      RegRejectCeiling + 16'h4,
      RegRejectEcal + RegMirrorOffset
  };

  task automatic fail(string message);
    errors++;
    if (errors <= MaxErrorsShown) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // Calibration straight from the specification
  function automatic int calibrate(int raw, int words[Words], output bit saturated);
    int slope[4];
    int offset[4];
    int base[4];
    int segment;
    int value;
    for (int index = 0; index < 4; index++) slope[index] = (words[0] >> (8 * index)) & 255;
    offset[0] = words[1] & 16'hFFFF;
    offset[1] = (words[1] >> 16) & 16'hFFFF;
    offset[2] = words[2] & 16'hFFFF;
    offset[3] = (words[2] >> 16) & 16'hFFFF;
    base[0]   = 0;
    base[1]   = words[3] & 255;
    base[2]   = (words[3] >> 8) & 255;
    base[3]   = (words[3] >> 16) & 255;
    if (raw < base[1]) segment = 0;
    else if (base[1] <= raw && raw < base[2]) segment = 1;
    else if (base[2] <= raw && raw < base[3]) segment = 2;
    else segment = 3;
    segment_seen[segment]++;
    value = offset[segment] + slope[segment] * (raw - base[segment]);
    saturated = raw == 255 || value > 16'hFFFF;
    if (value > 16'hFFFF) begin
      value = 16'hFFFF;
      clamps_seen++;
    end
    if (raw == 255) raw_max_seen++;
    return value;
  endfunction

  // Out-of-time rejection of one deposit, after its calibration
  function automatic bit rejected(int raw, bit saturated, bit timing, int bank, int kind,
                                  int column);
    bit enabled;
    enabled = (reject_mask[bank][kind] >> column) & 1;
    if (!timing) return 0;
    if (!enabled) begin
      kept_by_mask++;
      return 0;
    end
    if (raw > reject_ceiling[bank][kind]) begin
      kept_by_ceiling++;
      return 0;
    end
    if (raw == 255) begin
      kept_raw_max++;
      return 0;
    end
    if (saturated) begin
      kept_clamp++;
      return 0;
    end
    rejected_seen++;
    if (reject_ceiling[bank][kind] == 0) zero_ceiling_rejects++;
    if (reject_ceiling[bank][kind] == 255) full_ceiling_rejects++;
    return 1;
  endfunction

  function automatic cal_tower_t calibrate_tower(raw_tower_t raw, tower_timing_t timing, int bank,
                                                 int column, output bit [Kinds-1:0] zeroed);
    cal_tower_t result;
    bit saturated;
    int value;
    value = calibrate(int'(raw.ecal), cal_words[bank][0][column], saturated);
    zeroed[0] = rejected(int'(raw.ecal), saturated, timing.ecal, bank, 0, column);
    result.ecal = zeroed[0] ? '0 : CalWidth'(value);
    result.ecal_sat = saturated;
    value = calibrate(int'(raw.hcal), cal_words[bank][1][column], saturated);
    zeroed[1] = rejected(int'(raw.hcal), saturated, timing.hcal, bank, 1, column);
    result.hcal = zeroed[1] ? '0 : CalWidth'(value);
    result.hcal_sat = saturated;
    return result;
  endfunction

  // Register addresses
  function automatic logic [15:0] cal_address(int kind, int column, int word);
    return 16'(int'(kind == 0 ? RegCalEcal : RegCalHcal) + 16 * column + 4 * word);
  endfunction

  // Keep the mask bits of existing columns
  function automatic int column_bits(logic [31:0] word);
    return (Columns >= 32) ? int'(word) : int'(word & ((32'd1 << Columns) - 1));
  endfunction

  // Register model after reset
  function automatic void reset_model();
    for (int bank = 0; bank < Banks; bank++) begin
      threshold[bank] = 6;
      for (int kind = 0; kind < Kinds; kind++) begin
        reject_mask[bank][kind] = 0;
        reject_ceiling[bank][kind] = 255;
        for (int column = 0; column < Columns; column++) begin
          cal_words[bank][kind][column] = '{
              32'h8080_8080,
              32'h2000_0000,
              32'h6000_4000,
              32'h00C0_8040
          };
        end
      end
    end
  endfunction

  function automatic int read_model(logic [15:0] addr, logic bank, output bit cal_hit,
                                    output bit pileup_hit);
    cal_hit = 0;
    pileup_hit = 0;
    if (addr[15:2] == RegPileupThr[15:2]) begin
      pileup_hit = 1;
      return threshold[bank];
    end
    if (addr[15:2] == RegRejectEcal[15:2]) begin
      cal_hit = 1;
      return reject_mask[bank][0];
    end
    if (addr[15:2] == RegRejectHcal[15:2]) begin
      cal_hit = 1;
      return reject_mask[bank][1];
    end
    if (addr[15:2] == RegRejectCeiling[15:2]) begin
      cal_hit = 1;
      return reject_ceiling[bank][0] | (reject_ceiling[bank][1] << 8);
    end
    for (int kind = 0; kind < Kinds; kind++) begin
      for (int column = 0; column < Columns; column++) begin
        for (int word = 0; word < Words; word++) begin
          if (addr[15:2] == cal_address(kind, column, word) >> 2) begin
            cal_hit = 1;
            return cal_words[bank][kind][column][word];
          end
        end
      end
    end
    return 0;
  endfunction

  function automatic void write_model(cfg_op_t op);
    if (op.addr[15:2] == RegPileupThr[15:2]) threshold[op.bank] = int'(op.wdata[7:0]);
    if (op.addr[15:2] == RegRejectEcal[15:2]) reject_mask[op.bank][0] = column_bits(op.wdata);
    if (op.addr[15:2] == RegRejectHcal[15:2]) reject_mask[op.bank][1] = column_bits(op.wdata);
    if (op.addr[15:2] == RegRejectCeiling[15:2]) begin
      reject_ceiling[op.bank][0] = int'(op.wdata[7:0]);
      reject_ceiling[op.bank][1] = int'(op.wdata[15:8]);
    end
    for (int kind = 0; kind < Kinds; kind++) begin
      for (int column = 0; column < Columns; column++) begin
        for (int word = 0; word < Words; word++) begin
          if (op.addr[15:2] == cal_address(kind, column, word) >> 2) begin
            cal_words[op.bank][kind][column][word] =
                (word == 3) ? int'(op.wdata[23:0]) : int'(op.wdata);
          end
        end
      end
    end
  endfunction

  // Check the outputs of this cycle
  task automatic check_outputs();
    history_t past;
    if (cycle <= reset_cycle + RhoLatency) return;
    if (cycle >= CalLatency) begin
      past = history[(cycle-CalLatency)%HistoryDepth];
      checks++;
      if (tower_bus.tag !== past.tag) begin
        fail($sformatf("tower tag %h, expected %h", tower_bus.tag, past.tag));
      end
      if (past.tag.valid) begin
        for (int row = 0; row < RowsPerGroup; row++) begin
          for (int column = 0; column < Columns; column++) begin
            checks++;
            if (tower_bus.tower[row][column] !== past.towers[row][column]) begin
              fail($sformatf(
                   "serial %0d beat %0d tower %0d/%0d: got %h, expected %h",
                   past.tag.serial,
                   past.tag.beat,
                   row,
                   column,
                   tower_bus.tower[row][column],
                   past.towers[row][column]
                   ));
            end
          end
        end
      end
    end

    if (cycle >= RhoLatency) begin
      past = history[(cycle-RhoLatency)%HistoryDepth];
      checks++;
      if (rho_bus.valid !== (past.tag.valid && past.tag.beat == 8)) begin
        fail($sformatf("rho valid %b at the wrong cycle", rho_bus.valid));
      end else if (rho_bus.valid) begin
        int key;
        key = int'(past.tag.serial);
        rho_checked++;
        checks++;
        if (rho_bus.serial !== past.tag.serial) begin
          fail($sformatf("rho serial %0d, expected %0d", rho_bus.serial, past.tag.serial));
        end
        for (int column = 0; column < Columns; column++) begin
          checks++;
          if (int'(rho_bus.rho[column]) != expected_rho[key][column]) begin
            fail($sformatf(
                 "serial %0d rho[%0d]: got %0d, expected %0d",
                 key,
                 column,
                 rho_bus.rho[column],
                 expected_rho[key][column]
                 ));
          end
        end
        expected_rho.delete(key);
      end
    end

    // Check the counts at their edge
    if (cycle >= CountDelay) begin
      bit due;
      int key;
      past = history[(cycle-CountDelay)%HistoryDepth];
      due = past.tag.valid && past.tag.beat == beat_t'(BeatsPerCrossing - 1);
      key = int'(past.tag.serial);
      checks++;
      if (count_bus.valid !== due) begin
        if (due) begin
          fail($sformatf(
               "timing count valid %b, expected serial %0d, %0d cycles after its last beat",
               count_bus.valid,
               key,
               CountDelay
               ));
        end else begin
          fail($sformatf(
               "timing count valid %b, no crossing has its last beat %0d cycles back",
               count_bus.valid,
               CountDelay
               ));
        end
      end else if (due) begin
        counts_checked++;
        checks += 2;
        if (count_bus.serial !== past.tag.serial) begin
          fail($sformatf("timing count serial %0d, expected %0d", count_bus.serial, key));
        end
        if (!expected_counts.exists(key)) begin
          fail($sformatf("timing counts for serial %0d, which has none due", key));
        end else if (count_bus.counts !== expected_counts[key]) begin
          fail($sformatf(
               "serial %0d flagged %0d/%0d rejected %0d/%0d, expected %0d/%0d %0d/%0d",
               key,
               count_bus.counts.flagged_ecal,
               count_bus.counts.flagged_hcal,
               count_bus.counts.rejected_ecal,
               count_bus.counts.rejected_hcal,
               expected_counts[key].flagged_ecal,
               expected_counts[key].flagged_hcal,
               expected_counts[key].rejected_ecal,
               expected_counts[key].rejected_hcal
               ));
        end
        expected_counts.delete(key);
      end
    end

    if (cycle >= 1) begin
      past = history[(cycle-1)%HistoryDepth];
      checks += 2;
      if (cal_rdata !== ((past.read && past.read_cal) ? past.read_value : 0)) begin
        fail($sformatf(
             "calibration read data %h, expected %h",
             cal_rdata,
             (past.read && past.read_cal) ? past.read_value : 0
             ));
      end
      if (pileup_rdata !== ((past.read && past.read_pileup) ? past.read_value : 0)) begin
        fail($sformatf(
             "pileup read data %h, expected %h",
             pileup_rdata,
             (past.read && past.read_pileup) ? past.read_value : 0
             ));
      end
      if (past.read) reads_checked++;
    end
  endtask

  // Planned stimulus of one cycle
  class crossing_c;
    raw_tower_t    grid   [GridRows][Columns];
    tower_timing_t timing [GridRows][Columns];
    int            bank;
    int            serial;
  endclass

  typedef struct {
    bit                                            reset;
    tag_t                                          tag;
    raw_tower_t [RowsPerGroup-1:0][Columns-1:0]    towers;
    tower_timing_t [RowsPerGroup-1:0][Columns-1:0] timing;
    bit                                            has_op;
    cfg_op_t                                       op;
    crossing_c                                     crossing;
  } item_t;

  item_t plan[$];
  int planned_serial = 0;
  int reset_cycle = 0;
  int crossings_executed = 0;
  int settings_phase = 0;

  // Expected pileup and timing counts of a crossing from the register model in force
  function automatic void expect_crossing(crossing_c crossing);
    timing_counts_t counts;
    counts = '0;
    for (int column = 0; column < Columns; column++) begin
      longint sum;
      int count;
      sum   = 0;
      count = 0;
      for (int row = CoreRowFirst; row <= CoreRowLast; row++) begin
        cal_tower_t tower;
        int total;
        bit [Kinds-1:0] zeroed;
        tower = calibrate_tower(crossing.grid[row][column], crossing.timing[row][column],
                                crossing.bank, column, zeroed);
        total = int'(tower.ecal) + int'(tower.hcal);
        if (column >= CoreColumnFirst) begin
          counts.flagged_ecal += timing_count_t'(crossing.timing[row][column].ecal);
          counts.flagged_hcal += timing_count_t'(crossing.timing[row][column].hcal);
          counts.rejected_ecal += timing_count_t'(zeroed[0]);
          counts.rejected_hcal += timing_count_t'(zeroed[1]);
        end
        if (total < threshold[crossing.bank] * 128) begin
          sum += total;
          count++;
        end
      end
      count_seen[count]++;
      if (count == 0) begin
        expected_rho[crossing.serial][column] = 0;
      end else begin
        longint recip;
        recip = longint'($floor(real'(longint'(1) << 22) / real'(count) + 0.5));
        expected_rho[crossing.serial][column] = int'((sum * recip) >> 20);
      end
    end
    if (counts.flagged_ecal == CoreDeposits && counts.flagged_hcal == CoreDeposits) begin
      all_core_flagged++;
    end
    expected_counts[crossing.serial] = counts;
  endfunction

  // Execute the plan, one item a cycle: check, then drive
  initial begin
    item_t item;
    history_t entry;
    forever begin
      @(negedge clk);
      if (plan.size() == 0) continue;
      item = plan.pop_front();
      check_outputs();
      rst_n = !item.reset;
      if (item.reset) begin
        reset_cycle = cycle;
        reset_model();
      end
      if (item.crossing != null && item.tag.beat == 0) begin
        expect_crossing(item.crossing);
        crossings_executed++;
      end
      raw_bus.tag = item.tag;
      raw_bus.tower = item.towers;
      raw_bus.out_of_time = item.timing;
      entry.tag = item.tag;
      for (int row = 0; row < RowsPerGroup; row++) begin
        for (int column = 0; column < Columns; column++) begin
          bit [Kinds-1:0] zeroed;
          entry.towers[row][column] = calibrate_tower(
              item.towers[row][column],
              item.timing[row][column],
              int'(item.tag.bank),
              column,
              zeroed
          );
        end
      end
      entry.read = 0;
      entry.read_cal = 0;
      entry.read_pileup = 0;
      entry.read_value = 0;
      cfg_bus.valid = 1'b0;
      cfg_bus.write = 1'b0;
      cfg_bus.addr = 16'($urandom);
      cfg_bus.wdata = $urandom;
      cfg_bus.bank = 1'($urandom);
      if (item.has_op) begin
        cfg_bus.valid = 1'b1;
        cfg_bus.write = item.op.write;
        cfg_bus.addr  = item.op.addr;
        cfg_bus.wdata = item.op.wdata;
        cfg_bus.bank  = item.op.bank;
        if (item.op.write) begin
          write_model(item.op);
        end else begin
          entry.read = 1;
          entry.read_value =
              read_model(item.op.addr, item.op.bank, entry.read_cal, entry.read_pileup);
        end
      end
      history[cycle%HistoryDepth] = entry;
      cycle++;
      if (cycle % 2000 == 0) begin
        $display("tb_l1c_calo: cycle %0d, %0d crossings, %0d errors", cycle, crossings_executed,
                 errors);
      end
      if (cycle > watchdog_cycles) begin
        $display("FAIL: watchdog expired after %0d cycles", cycle);
        $fatal(1, "watchdog");
      end
    end
  end

  // Attach the next register access to a planned cycle
  function automatic void add_item(item_t item);
    if (cfg_gap > 0) begin
      cfg_gap--;
    end else if (cfg_queue.size() > 0 && !item.reset) begin
      item.has_op = 1;
      item.op = cfg_queue.pop_front();
      cfg_gap = int'($urandom_range(2));
    end
    plan.push_back(item);
  endfunction

  // Raw scene of one crossing
  function automatic raw_tower_t make_raw(bit low, int style);
    raw_tower_t tower;
    case (style)
      0: begin
        if (low) begin
          tower.ecal = 8'($urandom_range(3));
          tower.hcal = 8'($urandom_range(2));
        end else begin
          tower.ecal = 8'($urandom_range(6, 255));
          tower.hcal = 8'($urandom_range(255));
        end
      end
      1: begin
        tower.ecal = 8'($urandom_range(low ? 40 : 255));
        tower.hcal = 8'($urandom_range(low ? 20 : 255));
      end
      default: begin
        tower.ecal = ($urandom_range(3) == 0) ? 8'hFF : 8'($urandom);
        tower.hcal = ($urandom_range(3) == 0) ? 8'hFF : 8'($urandom);
      end
    endcase
    return tower;
  endfunction

  // Timing bits of one tower: none, sparse, half or every deposit flagged
  function automatic tower_timing_t make_timing(int style);
    tower_timing_t timing;
    case (style)
      0: timing = '0;
      1: timing = '{hcal: $urandom_range(7) == 0, ecal: $urandom_range(7) == 0};
      2: timing = tower_timing_t'($urandom);
      default: timing = '1;
    endcase
    return timing;
  endfunction

  function automatic void plan_crossing(int bank, int style);
    crossing_c crossing;
    item_t item;
    int timing_style;
    crossing = new();
    timing_style = int'($urandom_range(TimingStyles - 1));
    crossing.bank = bank;
    crossing.serial = planned_serial;

    // Choose the towers below threshold in every column
    for (int column = 0; column < Columns; column++) begin
      int target;
      int chosen;
      bit low[GridRows];
      target = (column + planned_serial) % (MaxCount + 1);
      chosen = 0;
      for (int row = 0; row < GridRows; row++) low[row] = 0;
      while (chosen < target) begin
        int row;
        row = int'($urandom_range(CoreRowFirst, CoreRowLast));
        if (!low[row]) begin
          low[row] = 1;
          chosen++;
        end
      end
      for (int row = 0; row < GridRows; row++) begin
        crossing.grid[row][column] =
            make_raw(low[row] || (row < 4 && $urandom_range(1) == 0), style);
        crossing.timing[row][column] = make_timing(timing_style);
      end
    end

    for (int beat = 0; beat < int'(BeatsPerCrossing); beat++) begin
      item = '{default: '0, crossing: crossing};
      item.tag.valid = 1'b1;
      item.tag.beat = beat_t'(beat);
      item.tag.serial = serial_t'(planned_serial);
      item.tag.crossing = crossing_t'(planned_serial);
      item.tag.bank = bank[0];
      item.tag.first = planned_serial == 0;
      item.tag.aligned = 1'b1;
      for (int row = 0; row < RowsPerGroup; row++) begin
        for (int column = 0; column < Columns; column++) begin
          if (beat == 0) begin
            item.towers[row][column] = raw_tower_t'($urandom);
            item.timing[row][column] = tower_timing_t'($urandom);
          end else begin
            item.towers[row][column] = crossing.grid[RowsPerGroup*(beat-1)+row][column];
            item.timing[row][column] = crossing.timing[RowsPerGroup*(beat-1)+row][column];
          end
        end
      end
      add_item(item);
    end
    planned_serial++;
  endfunction

  function automatic void plan_gap(int cycles, bit reset = 0, int bank = -1);
    item_t item;
    for (int index = 0; index < cycles; index++) begin
      item = '{default: '0, crossing: null};
      if (!reset) begin
        item.tag = tag_t'({$urandom, $urandom});
        item.tag.valid = 1'b0;
        if (bank >= 0) item.tag.bank = bank[0];
      end
      item.reset = reset;
      add_item(item);
    end
  endfunction

  // Crossings with a bank policy: -1 random, otherwise that bank
  function automatic void plan_crossings(int count, int bank, int style);
    for (int index = 0; index < count; index++) begin
      int crossing_bank;
      int crossing_style;
      crossing_bank  = (bank < 0) ? int'($urandom_range(1)) : bank;
      crossing_style = (style < 0) ? int'($urandom_range(2)) : style;
      if ($urandom_range(15) == 0) plan_gap(int'($urandom_range(1, 9)));
      plan_crossing(crossing_bank, crossing_style);
    end
  endfunction

  // Queue writes to one bank while the crossings use the other
  function automatic void plan_bank_writes(int bank, int kind_of_table);
    cfg_op_t op;
    plan_crossings(1, 1 - bank, -1);
    for (int kind = 0; kind < Kinds; kind++) begin
      for (int column = 0; column < Columns; column++) begin
        int words[Words];
        case (kind_of_table)
          0: begin
            // Increasing breakpoints, moderate slopes
            int b1;
            int b2;
            int b3;
            b1 = int'($urandom_range(1, 80));
            b2 = b1 + int'($urandom_range(0, 80));
            b3 = b2 + int'($urandom_range(0, 90));
            words[0] = int'($urandom);
            words[1] = int'({16'($urandom_range(0, 16'h4000)), 16'($urandom_range(0, 16'h100))});
            words[2] = int'({16'($urandom_range(0, 16'hC000)), 16'($urandom_range(0, 16'h8000))});
            words[3] = int'({8'($urandom), 8'(b3), 8'(b2), 8'(b1)});
          end
          1: begin
            // Any word, unsorted breakpoints and clamps included
            for (int word = 0; word < Words; word++) words[word] = int'($urandom);
          end
          default: begin
            // Large offsets and slopes, mostly clamped
            words[0] = int'($urandom) | 32'h8080_8080;
            words[1] = int'({16'($urandom_range(16'hC000, 16'hFFFF)), 16'($urandom)});
            words[2] = int'($urandom) | 32'hC000_C000;
            words[3] = int'($urandom);
          end
        endcase
        for (int word = 0; word < Words; word++) begin
          op.write = 1'b1;
          op.addr  = cal_address(kind, column, word);
          op.wdata = words[word];
          op.bank  = bank[0];
          cfg_queue.push_back(op);
        end
      end
    end

    // Write the table columns past a reduced grid, which must change nothing
    for (int kind = 0; kind < Kinds; kind++) begin
      for (int column = Columns; column < AddressedColumns; column++) begin
        op.write = 1'b1;
        op.addr  = cal_address(kind, column, column % Words);
        op.wdata = 32'hFFFF_FFFF;
        op.bank  = bank[0];
        cfg_queue.push_back(op);
      end
    end

    // Rotate the rejection settings
    // Each kind takes a ceiling of 0 under a full mask and a ceiling of 255 once in four
    // writes, so every seed covers both ends.
    for (int kind = 0; kind < Kinds; kind++) begin
      op.write = 1'b1;
      op.addr  = kind == 0 ? RegRejectEcal : RegRejectHcal;
      case ((settings_phase + kind) % 4)
        0: op.wdata = '1;
        2: op.wdata = '0;
        default: op.wdata = $urandom;
      endcase
      op.bank = bank[0];
      cfg_queue.push_back(op);
    end
    op.addr  = RegRejectCeiling;
    op.wdata = $urandom;
    for (int kind = 0; kind < Kinds; kind++) begin
      case ((settings_phase + kind) % 4)
        0: op.wdata[8*kind+:8] = 8'h00;
        1: op.wdata[8*kind+:8] = 8'hFF;
        default: ;
      endcase
    end
    cfg_queue.push_back(op);
    settings_phase++;

    op.write = 1'b1;
    op.addr = RegPileupThr;
    op.wdata = (kind_of_table == 2) ?
        32'hFFFF_FFFF : {$urandom_range(1) ? 24'h0 : 24'($urandom), 8'($urandom_range(4, 255))};
    op.bank = bank[0];
    cfg_queue.push_back(op);
    while (cfg_queue.size() > 0) plan_crossings(1, 1 - bank, -1);
    plan_crossings(1, 1 - bank, -1);
  endfunction

  // Read back every word of both banks and a few other addresses
  function automatic void plan_read_back();
    cfg_op_t op;
    op.write = 1'b0;
    op.wdata = '0;
    for (int bank = 0; bank < Banks; bank++) begin
      op.bank = bank[0];
      for (int kind = 0; kind < Kinds; kind++) begin
        for (int column = 0; column < Columns; column++) begin
          for (int word = 0; word < Words; word++) begin
            op.addr = cal_address(kind, column, word);
            cfg_queue.push_back(op);
          end
        end
      end
      op.addr = RegPileupThr;
      cfg_queue.push_back(op);
      op.addr = RegRejectEcal;
      cfg_queue.push_back(op);
      op.addr = RegRejectHcal;
      cfg_queue.push_back(op);
      op.addr = RegRejectCeiling;
      cfg_queue.push_back(op);
      foreach (unmapped_reject_addresses[index]) begin
        op.addr = unmapped_reject_addresses[index];
        cfg_queue.push_back(op);
      end
      foreach (unmapped_addresses[index]) begin
        op.addr = unmapped_addresses[index];
        cfg_queue.push_back(op);
      end
      for (int kind = 0; kind < Kinds; kind++) begin
        for (int column = Columns; column < AddressedColumns; column++) begin
          op.addr = cal_address(kind, column, column % Words);
          cfg_queue.push_back(op);
        end
      end
    end
  endfunction

  initial begin
    int crossings_per_phase = 40;
    void'($value$plusargs("crossings=%d", crossings_per_phase));
    $display("tb_l1c_calo: %0d crossings per phase", crossings_per_phase);

    // Reset values in the model
    reset_model();

    raw_bus.tag = '0;
    raw_bus.tower = '0;
    raw_bus.out_of_time = '0;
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

    // Reset values and identity calibration
    plan_gap(4, 1);
    plan_read_back();
    plan_crossings(crossings_per_phase, -1, 0);
    plan_gap(4);

    // Moderate, arbitrary and clamping tables in alternate banks
    plan_bank_writes(1, 0);
    plan_read_back();
    plan_crossings(crossings_per_phase, -1, -1);
    plan_bank_writes(0, 1);
    plan_read_back();
    plan_crossings(crossings_per_phase, -1, -1);
    plan_bank_writes(1, 2);
    plan_read_back();
    plan_crossings(crossings_per_phase, -1, -1);
    plan_bank_writes(0, 0);
    plan_read_back();
    plan_crossings(crossings_per_phase, -1, -1);

    // Reset for one edge while the idle tag holds bank 1
    plan_crossings(4, 1, 0);
    plan_gap(CountWindow + 1, 0, 1);
    plan_gap(1, 1);
    plan_gap(RhoLatency + 1);
    plan_read_back();
    plan_crossings(crossings_per_phase / 2, -1, 0);

    // Reset in the middle of traffic
    plan_gap(CountWindow + 1);
    plan_gap(3, 1);
    plan_gap(RhoLatency + 1);
    plan_read_back();
    plan_crossings(crossings_per_phase / 2, -1, 0);
    plan_gap(CountWindow + 2);
    watchdog_cycles = plan.size() + 100;
    $display("tb_l1c_calo: %0d cycles planned", plan.size());
    wait (plan.size() == 0);
    @(negedge clk);

    // Coverage
    for (int count = 0; count <= MaxCount; count++) begin
      if (count_seen[count] == 0) fail($sformatf("count %0d never seen", count));
    end
    for (int segment = 0; segment < 4; segment++) begin
      if (segment_seen[segment] == 0) fail($sformatf("segment %0d never used", segment));
    end
    if (clamps_seen == 0) fail("no clamped tower");
    if (raw_max_seen == 0) fail("no raw 255 tower");
    if (rho_checked != planned_serial) begin
      fail($sformatf("%0d rho results for %0d crossings", rho_checked, planned_serial));
    end
    if (reads_checked == 0) fail("no register read checked");
    if (counts_checked != planned_serial) begin
      fail($sformatf("%0d timing counts for %0d crossings", counts_checked, planned_serial));
    end
    if (rejected_seen == 0) fail("no rejected deposit");
    if (kept_by_mask == 0) fail("no flagged deposit kept by its mask");
    if (kept_by_ceiling == 0) fail("no flagged deposit kept by its ceiling");
    if (kept_raw_max == 0) fail("no flagged raw 255 deposit kept");
    if (kept_clamp == 0) fail("no flagged clamped deposit kept");
    if (zero_ceiling_rejects == 0) fail("no rejection under a ceiling of 0");
    if (full_ceiling_rejects == 0) fail("no rejection under a ceiling of 255");
    if (all_core_flagged == 0) fail("no crossing with every core deposit flagged");
    $display("tb_l1c_calo: %0d crossings, %0d rho, %0d timing counts, %0d reads, %0d clamps",
             planned_serial, rho_checked, counts_checked, reads_checked, clamps_seen);
    $display(
        "tb_l1c_calo: %0d rejected, kept %0d by mask, %0d by ceiling, %0d at raw 255, %0d clamped",
        rejected_seen, kept_by_mask, kept_by_ceiling, kept_raw_max, kept_clamp);
    $display("tb_l1c_calo: %0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
