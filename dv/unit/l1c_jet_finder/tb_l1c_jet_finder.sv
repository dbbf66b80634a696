// Jet finder testbench

module tb_l1c_jet_finder;
  import l1c_pkg::*;

  localparam int unsigned Epochs = 12;
  localparam int unsigned EpochCrossings = 40;
  localparam int unsigned QuietCrossings = 6;
  localparam int unsigned RhoBeat = 6;
  localparam longint unsigned CandOffset = 13;
  localparam int unsigned SeedAttempts = 40;
  localparam int unsigned ReportEvery = 100;
  localparam int unsigned SeedThrWidth = 8;
  localparam logic [CfgAddrWidth-1:0] MirrorOffset = RegMirrorOffset;

  typedef jet_cand_t [JetSlots-1:0] slots_t;
  typedef logic [SitesPerBeat-1:0][TowerSumWidth-1:0] tower_values_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned edge_count = 0;
  int unsigned errors = 0;
  int unsigned crossings_checked = 0;
  int unsigned seeds_checked = 0;
  int unsigned reads_checked = 0;
  int unsigned seeds_dropped = 0;
  int unsigned seeds_full_scale = 0;

  // Register model, both banks
  logic [1:0][SeedThrWidth-1:0] thr_model;
  logic [1:0][CoreColumns-1:0][JetScaleWidth-1:0] scale_model;

  slots_t expected_cand_q[$];
  longint unsigned expected_edge_q[$];
  serial_t expected_serial_q[$];
  logic [CfgDataWidth-1:0] read_at[longint unsigned];

  l1c_cfg_if cfg_bus ();
  l1c_site_if site_bus ();
  l1c_rho_if rho_bus ();
  l1c_jet_cand_if cand_bus ();
  logic [CfgDataWidth-1:0] cfg_rdata;

  l1c_jet_finder dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg(cfg_bus),
      .cfg_rdata_o(cfg_rdata),
      .site(site_bus),
      .rho(rho_bus),
      .cand(cand_bus)
  );

  always #1 clk = ~clk;

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
  end

  function automatic int band_of(int row);
    if (row >= 4 && row <= 8) return 0;
    if (row >= 9 && row <= 13) return 1;
    if (row >= 14 && row <= 18) return 2;
    return 3;
  endfunction

  function automatic int bin_of(int column);
    int bin;
    bin = (column - int'(CoreColumnFirst)) / int'(JetBlock);
    return bin >= int'(JetBins) ? int'(JetBins) - 1 : bin;
  endfunction

  function automatic int distance(int first, int second);
    return first > second ? first - second : second - first;
  endfunction

  // Calibrated ET straight from the formulas
  function automatic logic [EtWidth-1:0] jet_et(longint t9, longint rho_sum, longint scale,
                                                bit sat);
    longint subtracted;
    longint rounded;
    if (sat) return EtMax;
    subtracted = 4 * t9 - 9 * rho_sum;
    if (subtracted < 0) subtracted = 0;
    rounded = (subtracted * scale + 65536) / 131072;
    return rounded > 4095 ? EtMax : EtWidth'(rounded);
  endfunction

  // Queue a register access and its expected read data
  task automatic access (bit write, logic [CfgAddrWidth-1:0] addr, logic bank,
                         logic [CfgDataWidth-1:0] data, logic [CfgDataWidth-1:0] expected);
    cfg_bus.valid <= 1'b1;
    cfg_bus.write <= write;
    cfg_bus.addr  <= addr;
    cfg_bus.bank  <= bank;
    cfg_bus.wdata <= data;
    if (!write) begin
      read_at[edge_count+2] = expected;
    end
  endtask

  // One random access: writes go to the bank no crossing uses
  task automatic random_access(logic shadow, bit allow_write);
    int unsigned pick;
    int unsigned column;
    logic bank;
    logic [CfgDataWidth-1:0] data;
    logic [CfgAddrWidth-1:0] mirror;
    pick   = $urandom_range(0, 9);
    column = $urandom_range(0, CoreColumns - 1);
    bank   = $urandom_range(0, 1);
    data   = $urandom();
    mirror = $urandom_range(0, 1) ? MirrorOffset : '0;
    if (allow_write && pick < 3) begin
      if ($urandom_range(0, 3) == 0) data[SeedThrWidth-1:0] = 8'($urandom_range(0, 3));
      else data[SeedThrWidth-1:0] = 8'($urandom_range(0, 60));
      access (1'b1, RegJetSeedThr, shadow, data, '0);
      thr_model[shadow] = data[SeedThrWidth-1:0];
    end else if (allow_write && pick < 6) begin
      access (1'b1, RegJetScale + CfgAddrWidth'(4 * column), shadow, data, '0);
      scale_model[shadow][column] = data[JetScaleWidth-1:0];
    end else if (pick < 7) begin
      access (1'b0, RegJetSeedThr | mirror, bank, '0, CfgDataWidth'(thr_model[bank]));
    end else if (pick < 9) begin
      access (1'b0, (RegJetScale + CfgAddrWidth'(4 * column)) | mirror, bank, '0,
              CfgDataWidth'(scale_model[bank][column]));
    end else begin
      access (1'b0, RegPileupThr, bank, '0, '0);
    end
  endtask

  // Drive one crossing and queue its candidates
  task automatic run_crossing(int serial, logic bank, bit allow_write, bit last_write,
                              bit near_zero);
    bit seed_at[Rows][Columns + 4];
    int seed_row[$];
    int seed_column[$];
    longint t9_of[Rows][Columns];
    bit sat_of[Rows][Columns];
    longint rho_of[Columns + 4];
    logic [Columns-1:0][RhoWidth-1:0] rho_word;
    slots_t expected;
    int level;
    int t9_mode;
    int rho_mode;
    longint rho_sum;
    int attempts;
    level = (thr_model[bank] == 0 ? 1 : int'(thr_model[bank])) * 128;
    t9_mode = $urandom_range(0, 3);
    rho_mode = $urandom_range(0, 3);

    // Place seeds more than four towers apart
    attempts = $urandom_range(0, SeedAttempts);
    for (int attempt = 0; attempt < attempts; attempt++) begin
      int row;
      int column;
      bit close;
      row = $urandom_range(CoreRowFirst, CoreRowLast);
      column = $urandom_range(CoreColumnFirst, Columns - 1);
      close = 1'b0;
      foreach (seed_row[index]) begin
        if (distance(row, seed_row[index]) <= 4 && distance(column, seed_column[index]) <= 4) begin
          close = 1'b1;
        end
      end
      if (!close) begin
        seed_row.push_back(row);
        seed_column.push_back(column);
        seed_at[row][column] = 1'b1;
      end
    end

    for (int row = 0; row < Rows; row++) begin
      for (int column = 0; column < Columns; column++) begin
        case (t9_mode)
          0: t9_of[row][column] = $urandom_range(0, 1 << 12);
          1: t9_of[row][column] = $urandom_range(0, 1 << 16);
          2: t9_of[row][column] = $urandom_range(0, 1 << 18);
          default: t9_of[row][column] = {$urandom()} % (1 << Sum9Width);
        endcase
        sat_of[row][column] = $urandom_range(0, 19) == 0;
      end
    end
    for (int column = 0; column < Columns + 4; column++) begin
      case (rho_mode)
        0: rho_of[column] = $urandom_range(0, 1 << 6);
        1: rho_of[column] = $urandom_range(0, 1 << 9);
        2: rho_of[column] = $urandom_range(0, 1 << 14);
        default: rho_of[column] = $urandom_range(0, (1 << RhoWidth) - 1);
      endcase
      if (column >= Columns) rho_of[column] = 0;
      else rho_word[column] = RhoWidth'(rho_of[column]);
    end

    // Expected slots
    expected = '0;
    foreach (seed_row[index]) begin
      int row;
      int column;
      int slot;
      logic [EtWidth-1:0] et;
      row = seed_row[index];
      column = seed_column[index];
      slot = band_of(row) * JetBins + bin_of(column);
      rho_sum = 0;
      for (int near = column - 4; near <= column + 4; near++) rho_sum += rho_of[near];
      et = jet_et(t9_of[row][column], rho_sum, scale_model[bank][column-4], sat_of[row][column]);
      if (et == 0) seeds_dropped++;
      if (et == EtMax) seeds_full_scale++;
      if (et != 0) begin
        expected[slot].valid = 1'b1;
        expected[slot].et = et;
        expected[slot].phi = 5'(row - 4);
        expected[slot].eta = 5'(column - 4);
        expected[slot].sat = sat_of[row][column];
      end
      seeds_checked++;
    end

    // Ten beats of sites
    for (int beat = 0; beat < BeatsPerCrossing; beat++) begin
      tower_values_t centre;
      tower_values_t strict;
      tower_values_t loose;
      logic [SitesPerBeat-1:0][Sum9Width-1:0] t9;
      logic [SitesPerBeat-1:0] sat;
      @(posedge clk);
      if (beat == 0) begin
        expected_cand_q.push_back(expected);
        expected_edge_q.push_back(edge_count + 1 + CandOffset);
        expected_serial_q.push_back(serial_t'(serial));
      end
      for (int site = 0; site < SitesPerBeat; site++) begin
        int row;
        int column;
        int high;
        row = 3 * (beat - 1) - 4 + site / CoreColumns;
        column = CoreColumnFirst + site % CoreColumns;
        high = level + $urandom_range(0, 3000);
        t9[site] = '0;
        sat[site] = 1'b0;
        if (row >= 0 && row < Rows) begin
          t9[site]  = Sum9Width'(t9_of[row][column]);
          sat[site] = sat_of[row][column];
        end
        if (row >= 0 && row < Rows && seed_at[row][column]) begin
          centre[site] = TowerSumWidth'(high);
          strict[site] = TowerSumWidth'($urandom_range(0, high - 1));
          loose[site] = $urandom_range(0, 1) ? TowerSumWidth'(high) :
              TowerSumWidth'($urandom_range(0, high));
        end else if (row < int'(CoreRowFirst) || row > int'(CoreRowLast)) begin
          // Sites outside the core pass the test and must be ignored
          centre[site] = TowerSumWidth'(high);
          strict[site] = '0;
          loose[site]  = '0;
        end else begin
          centre[site] = TowerSumWidth'(high);
          strict[site] = '0;
          loose[site]  = '0;
          case ($urandom_range(
              0, 3
          ))
            0: strict[site] = centre[site];
            1: loose[site] = centre[site] + 1'b1;
            2: centre[site] = TowerSumWidth'(level - 1);
            default: begin
              centre[site] = TowerSumWidth'(high);
              strict[site] = TowerSumWidth'(high + $urandom_range(0, 100));
              loose[site]  = TowerSumWidth'($urandom_range(0, high));
            end
          endcase
        end
      end
      site_bus.tag <= '0;
      site_bus.tag.valid <= 1'b1;
      site_bus.tag.beat <= beat_t'(beat);
      site_bus.tag.serial <= serial_t'(serial);
      site_bus.tag.crossing <= crossing_t'(serial);
      site_bus.tag.bank <= bank;
      site_bus.t_centre <= centre;
      site_bus.t9_max_strict <= strict;
      site_bus.t9_max_loose <= loose;
      site_bus.t_9x9 <= t9;
      site_bus.t9_sat <= sat;
      rho_bus.valid <= beat == RhoBeat;
      rho_bus.serial <= beat == RhoBeat ? serial_t'(serial) : serial_t'($urandom());
      rho_bus.rho <= beat == RhoBeat ? rho_word : {Columns{RhoWidth'($urandom())}};
      cfg_bus.valid <= 1'b0;
      if (last_write && beat == 1) begin
        // Leave the threshold near zero in every other epoch
        thr_model[!bank] = near_zero ? 8'($urandom_range(0, 1)) : 8'($urandom_range(2, 60));
        access (1'b1, RegJetSeedThr, !bank, CfgDataWidth'(thr_model[!bank]), '0);
      end else if (beat % 3 == 1) begin
        random_access(!bank, allow_write);
      end
    end
  endtask

  // Compare candidates and read data
  always @(negedge clk) begin
    if (rst_n) begin
      if (expected_edge_q.size() != 0 && expected_edge_q[0] == edge_count) begin
        slots_t  expected;
        serial_t serial;
        void'(expected_edge_q.pop_front());
        expected = expected_cand_q.pop_front();
        serial   = expected_serial_q.pop_front();
        if (!cand_bus.valid || cand_bus.serial != serial ||
            cand_bus.crossing != crossing_t'(serial)) begin
          $display("tb_l1c_jet_finder: serial %0d candidates missing or mislabelled", serial);
          errors++;
        end
        for (int slot = 0; slot < JetSlots; slot++) begin
          if (cand_bus.cand[slot] != expected[slot]) begin
            if (errors < 30) begin
              $display("tb_l1c_jet_finder: serial %0d slot %0d is %h, expected %h", serial, slot,
                       cand_bus.cand[slot], expected[slot]);
            end
            errors++;
          end
        end
        crossings_checked++;
        if (crossings_checked % ReportEvery == 0) begin
          $display("tb_l1c_jet_finder: %0d crossings checked, %0d errors", crossings_checked,
                   errors);
        end
      end else if (cand_bus.valid) begin
        $display("tb_l1c_jet_finder: candidate pulse at edge %0d outside the plan", edge_count);
        errors++;
      end
      if (read_at.exists(edge_count)) begin
        if (cfg_rdata != read_at[edge_count]) begin
          $display("tb_l1c_jet_finder: read data %h at edge %0d, expected %h", cfg_rdata,
                   edge_count, read_at[edge_count]);
          errors++;
        end
        reads_checked++;
      end else if (cfg_rdata != '0) begin
        $display("tb_l1c_jet_finder: read data %h at edge %0d without a read", cfg_rdata,
                 edge_count);
        errors++;
      end
    end
  end

  initial begin
    int   serial;
    logic bank;
    site_bus.tag = '0;
    site_bus.t_centre = '0;
    site_bus.e_centre = '0;
    site_bus.t_3x3 = '0;
    site_bus.t_5x5 = '0;
    site_bus.t_9x9 = '0;
    site_bus.e_3x3 = '0;
    site_bus.h_3x3 = '0;
    site_bus.e_strip = '0;
    site_bus.t9_max_strict = '0;
    site_bus.t9_max_loose = '0;
    site_bus.e3_max_strict = '0;
    site_bus.e3_max_loose = '0;
    site_bus.t3_max_strict = '0;
    site_bus.t3_max_loose = '0;
    site_bus.t9_sat = '0;
    site_bus.t3_sat = '0;
    site_bus.e3_sat = '0;
    rho_bus.valid = 1'b0;
    rho_bus.serial = '0;
    rho_bus.rho = '0;
    cfg_bus.valid = 1'b0;
    cfg_bus.write = 1'b0;
    cfg_bus.addr = '0;
    cfg_bus.wdata = '0;
    cfg_bus.bank = 1'b0;
    cfg_bus.quadrant = '0;
    cfg_bus.eta_side = 1'b0;
    cfg_bus.orbit_length = 12'(OrbitLengthDefault);
    cfg_bus.realign = 1'b0;
    cfg_bus.switch_request = 1'b0;
    thr_model = {2{8'd10}};
    scale_model = {(2 * CoreColumns) {10'd256}};
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Reset values of both banks, mirror included
    for (int index = 0; index < 2 * (CoreColumns + 1); index++) begin
      @(posedge clk);
      if (index % (CoreColumns + 1) == 0) begin
        access (1'b0, RegJetSeedThr | (index > CoreColumns ? MirrorOffset : '0),
                index > CoreColumns, '0, 32'd10);
      end else begin
        access (1'b0, RegJetScale + CfgAddrWidth'(4 * (index % (CoreColumns + 1) - 1)),
                index > CoreColumns, '0, 32'd256);
      end
      @(posedge clk);
      cfg_bus.valid <= 1'b0;
    end
    $display("tb_l1c_jet_finder: reset values read back");

    // Epochs on one bank while the other is rewritten
    serial = 0;
    bank   = 1'b0;
    for (int epoch = 0; epoch < Epochs; epoch++) begin
      for (int index = 0; index < EpochCrossings; index++) begin
        run_crossing(serial, bank,
                     index >= QuietCrossings && index < EpochCrossings - QuietCrossings,
                     index == EpochCrossings - QuietCrossings - 1, epoch % 2 == 0);
        serial++;
      end
      bank = !bank;
    end
    @(posedge clk);
    site_bus.tag  <= '0;
    rho_bus.valid <= 1'b0;
    cfg_bus.valid <= 1'b0;
    repeat (CandOffset + 4) @(posedge clk);
    if (expected_edge_q.size() != 0 || crossings_checked != Epochs * EpochCrossings) begin
      $display("tb_l1c_jet_finder: %0d crossings checked of %0d", crossings_checked,
               Epochs * EpochCrossings);
      errors++;
    end
    if (errors == 0) begin
      $display("tb_l1c_jet_finder: %0d crossings, %0d seeds and %0d reads match",
               crossings_checked, seeds_checked, reads_checked);
      $display("tb_l1c_jet_finder: %0d seeds dropped at ET 0, %0d at full scale", seeds_dropped,
               seeds_full_scale);
      $display("PASS tb_l1c_jet_finder");
      $finish;
    end else begin
      $display("FAIL tb_l1c_jet_finder: %0d errors", errors);
      $fatal(1);
    end
  end

  // End a hung run
  always @(posedge clk) begin
    if (edge_count > 64'(Epochs * EpochCrossings * BeatsPerCrossing + 1000)) begin
      $display("FAIL tb_l1c_jet_finder: watchdog after %0d edges", edge_count);
      $fatal(1);
    end
  end

endmodule
