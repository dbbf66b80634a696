// Window engine testbench

module tb_l1c_window;
  import l1c_pkg::*;

  localparam int Latency = 4;
  localparam int GridRows = 27;
  localparam int ChipRows = 26;
  localparam int ChipColumns = Columns;
  localparam int HistoryDepth = 16;
  localparam int SceneModes = 8;
  localparam int MaxErrorsShown = 100000;

  // Tower scene of one crossing; row 26 is the unused slot of the last group
  class scene_c;
    int ecal[GridRows][ChipColumns];
    int hcal[GridRows][ChipColumns];
    bit ecal_sat[GridRows][ChipColumns];
    bit hcal_sat[GridRows][ChipColumns];
    int quadrant;
    int eta_side;
    int mode;
  endclass

  typedef struct {
    int t_centre;
    int e_centre;
    int t3;
    int t5;
    int t9;
    int e3;
    int h3;
    int strip;
    int t9_strict;
    int t9_loose;
    int e3_strict;
    int e3_loose;
    int t3_strict;
    int t3_loose;
    bit t9_sat;
    bit t3_sat;
    bit e3_sat;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  l1c_cfg_if cfg_bus ();
  l1c_tower_if tower_bus ();
  l1c_site_if site_bus ();

  l1c_window u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cfg   (cfg_bus),
      .tower (tower_bus),
      .site  (site_bus)
  );

  always #1 clk = ~clk;

  int crossings = 400;
  int watchdog_cycles;
  int cycle = 0;
  int checks = 0;
  int errors = 0;
  int sites_checked = 0;
  int mode_count[SceneModes];
  int region_count[8];
  int tie_sites = 0;
  int cut_crossings = 0;
  tag_t tag_history[HistoryDepth];
  scene_c scenes[int];

  // Tower values read from the specification's grid, zero outside it
  function automatic int tower_total(scene_c s, int row, int column);
    if (row < 0 || row >= ChipRows || column < 0 || column >= ChipColumns) return 0;
    return s.ecal[row][column] + s.hcal[row][column];
  endfunction

  function automatic int tower_ecal(scene_c s, int row, int column);
    if (row < 0 || row >= ChipRows || column < 0 || column >= ChipColumns) return 0;
    return s.ecal[row][column];
  endfunction

  function automatic int tower_hcal(scene_c s, int row, int column);
    if (row < 0 || row >= ChipRows || column < 0 || column >= ChipColumns) return 0;
    return s.hcal[row][column];
  endfunction

  function automatic bit tower_sat(scene_c s, int row, int column);
    if (row < 0 || row >= ChipRows || column < 0 || column >= ChipColumns) return 0;
    return s.ecal_sat[row][column] || s.hcal_sat[row][column];
  endfunction

  function automatic bit tower_ecal_sat(scene_c s, int row, int column);
    if (row < 0 || row >= ChipRows || column < 0 || column >= ChipColumns) return 0;
    return s.ecal_sat[row][column];
  endfunction

  // Global order of tower positions
  function automatic int phi_key(int quadrant_value, int row);
    int key;
    key = (18 * quadrant_value + row - 4) % 72;
    if (key < 0) key += 72;
    return key;
  endfunction

  function automatic int eta_key(int side, int column);
    return side ? column : ChipColumns + 3 - column;
  endfunction

  function automatic bit in_upper_half(scene_c s, int row, int column, int other_row,
                                       int other_column);
    int centre_phi;
    int other_phi;
    centre_phi = phi_key(s.quadrant, row);
    other_phi  = phi_key(s.quadrant, other_row);
    if (other_phi != centre_phi) return other_phi > centre_phi;
    return eta_key(s.eta_side, other_column) > eta_key(s.eta_side, column);
  endfunction

  function automatic int max_int(int a, int b);
    return a > b ? a : b;
  endfunction

  // Direct evaluation of one site
  function automatic expect_t evaluate_site(scene_c s, int row, int column);
    expect_t result;
    result = '{default: 0};
    result.t_centre = tower_total(s, row, column);
    result.e_centre = tower_ecal(s, row, column);
    for (int other_row = row - 4; other_row <= row + 4; other_row++) begin
      for (int other_column = column - 4; other_column <= column + 4; other_column++) begin
        int total;
        int distance;
        bit upper;
        total = tower_total(s, other_row, other_column);
        distance = max_int(
            other_row > row ? other_row - row : row - other_row,
            other_column > column ? other_column - column : column - other_column
        );
        result.t9 += total;
        result.t9_sat |= tower_sat(s, other_row, other_column);
        if (distance <= 2) result.t5 += total;
        if (distance <= 1) begin
          result.t3 += total;
          result.e3 += tower_ecal(s, other_row, other_column);
          result.h3 += tower_hcal(s, other_row, other_column);
          result.t3_sat |= tower_sat(s, other_row, other_column);
          result.e3_sat |= tower_ecal_sat(s, other_row, other_column);
          if (other_column == column) result.strip += tower_ecal(s, other_row, other_column);
        end
        if (distance != 0) begin
          upper = in_upper_half(s, row, column, other_row, other_column);
          if (upper) result.t9_strict = max_int(result.t9_strict, total);
          else result.t9_loose = max_int(result.t9_loose, total);
          if (distance <= 1) begin
            if (upper) begin
              result.t3_strict = max_int(result.t3_strict, total);
              result.e3_strict = max_int(result.e3_strict, tower_ecal(s, other_row, other_column));
            end else begin
              result.t3_loose = max_int(result.t3_loose, total);
              result.e3_loose = max_int(result.e3_loose, tower_ecal(s, other_row, other_column));
            end
          end
        end
      end
    end
    return result;
  endfunction

  // Scene generation
  function automatic int pick(int first, int second, int third, int fourth);
    case ($urandom_range(
        3
    ))
      0: return first;
      1: return second;
      2: return third;
      default: return fourth;
    endcase
  endfunction

  function automatic int edge_or_any(int low_edge, int high_edge, int limit);
    case ($urandom_range(
        2
    ))
      0: return low_edge + int'($urandom_range(3)) - 2;
      1: return high_edge + int'($urandom_range(3)) - 2;
      default: return int'($urandom_range(limit));
    endcase
  endfunction

  function automatic scene_c make_scene(int index);
    scene_c s;
    int plateau;
    int first_row;
    int last_row;
    int first_column;
    int last_column;
    s = new();
    s.mode = int'($urandom_range(SceneModes - 1));
    s.quadrant = index % 4;
    s.eta_side = (index / 4) % 2;
    for (int row = 0; row < GridRows; row++) begin
      for (int column = 0; column < ChipColumns; column++) begin
        case (s.mode)
          0: begin
            s.ecal[row][column] = int'($urandom_range(16'hFFFF));
            s.hcal[row][column] = int'($urandom_range(16'hFFFF));
          end
          1: begin
            s.ecal[row][column] = pick(0, 128, 256, 128);
            s.hcal[row][column] = pick(0, 128, 0, 128);
          end
          2, 3: begin
            s.ecal[row][column] = int'($urandom_range(300));
            s.hcal[row][column] = 0;
          end
          4: begin
            s.ecal[row][column] = 16'hFFFF;
            s.hcal[row][column] = 16'hFFFF;
          end
          5: begin
            s.ecal[row][column] = ($urandom_range(30) == 0) ? pick(500, 500, 700, 500) : 0;
            s.hcal[row][column] = 0;
          end
          6: begin
            s.ecal[row][column] = 640;
            s.hcal[row][column] = 128;
          end
          default: begin
            s.ecal[row][column] = pick(0, 1, 2, 16'hFFFF);
            s.hcal[row][column] = pick(0, 1, 16'hFFFF, 0);
          end
        endcase
        if (s.mode == 4) begin
          s.ecal_sat[row][column] = 1'b1;
          s.hcal_sat[row][column] = 1'b1;
        end else begin
          s.ecal_sat[row][column] = $urandom_range(40) == 0;
          s.hcal_sat[row][column] = $urandom_range(40) == 0;
        end
      end
    end

    // Plateaus across the core and halo boundaries
    if (s.mode == 2 || s.mode == 3) begin
      int regions;
      regions = (s.mode == 2) ? 1 : int'($urandom_range(2, 4));
      for (int region = 0; region < regions; region++) begin
        plateau   = pick(1000, 1000, 2000, 1000);
        first_row = edge_or_any(2, 20, ChipRows - 1);
        if (first_row < 0) first_row = 0;
        last_row = first_row + int'($urandom_range(4));
        first_column = edge_or_any(2, ChipColumns - 3, ChipColumns - 1);
        if (first_column < 0) first_column = 0;
        last_column = first_column + int'($urandom_range(4));
        for (int row = first_row; row <= last_row && row < ChipRows; row++) begin
          for (
              int column = first_column; column <= last_column && column < ChipColumns; column++
          ) begin
            s.ecal[row][column] = plateau;
            s.hcal[row][column] = 0;
          end
        end
      end
    end

    // Junk in the slot of row 26
    for (int column = 0; column < ChipColumns; column++) begin
      s.ecal[ChipRows][column] = int'($urandom_range(16'hFFFF));
      s.hcal[ChipRows][column] = int'($urandom_range(16'hFFFF));
      s.ecal_sat[ChipRows][column] = $urandom_range(1);
      s.hcal_sat[ChipRows][column] = $urandom_range(1);
    end
    return s;
  endfunction

  // Compare one site field
  task automatic compare_field(string name, int got, int want, int serial, int row, int column);
    checks++;
    if (got != want) begin
      errors++;
      if (errors <= MaxErrorsShown) begin
        $display("ERROR serial %0d row %0d column %0d %s: got %0d, expected %0d", serial, row,
                 column, name, got, want);
      end
    end
  endtask

  // Check the sites leaving this cycle
  task automatic check_sites();
    tag_t expected_tag;
    scene_c s;
    int group;
    if (cycle < Latency) return;
    expected_tag = tag_history[(cycle-Latency)%HistoryDepth];
    checks++;
    if (site_bus.tag !== expected_tag) begin
      errors++;
      if (errors <= MaxErrorsShown) begin
        $display("ERROR cycle %0d: site tag %h, expected %h", cycle, site_bus.tag, expected_tag);
      end
    end
    if (!expected_tag.valid || expected_tag.beat < 1 || expected_tag.beat > RowGroups) return;
    if (!scenes.exists(int'(expected_tag.serial))) return;
    s = scenes[int'(expected_tag.serial)];
    group = int'(expected_tag.beat) - 1;
    for (int centre = 0; centre < RowsPerGroup; centre++) begin
      int row;
      row = RowsPerGroup * group - 4 + centre;
      // Check core centre rows only, because a halo site's window reaches rows outside the
      // crossing, which the window engine leaves undefined
      if (row < int'(CoreRowFirst) || row > int'(CoreRowLast)) continue;
      for (int column = int'(CoreColumnFirst); column < ChipColumns; column++) begin
        expect_t want;
        int index;
        int serial;
        index  = CoreColumns * centre + column - int'(CoreColumnFirst);
        serial = int'(expected_tag.serial);
        want   = evaluate_site(s, row, column);
        sites_checked++;
        if (want.t_centre == want.t9_strict || want.t_centre == want.t9_loose) tie_sites++;
        compare_field("t_centre", int'(site_bus.t_centre[index]), want.t_centre, serial, row,
                      column);
        compare_field("e_centre", int'(site_bus.e_centre[index]), want.e_centre, serial, row,
                      column);
        compare_field("t_3x3", int'(site_bus.t_3x3[index]), want.t3, serial, row, column);
        compare_field("t_5x5", int'(site_bus.t_5x5[index]), want.t5, serial, row, column);
        compare_field("t_9x9", int'(site_bus.t_9x9[index]), want.t9, serial, row, column);
        compare_field("e_3x3", int'(site_bus.e_3x3[index]), want.e3, serial, row, column);
        compare_field("h_3x3", int'(site_bus.h_3x3[index]), want.h3, serial, row, column);
        compare_field("e_strip", int'(site_bus.e_strip[index]), want.strip, serial, row, column);
        compare_field("t9_max_strict", int'(site_bus.t9_max_strict[index]), want.t9_strict, serial,
                      row, column);
        compare_field("t9_max_loose", int'(site_bus.t9_max_loose[index]), want.t9_loose, serial,
                      row, column);
        compare_field("e3_max_strict", int'(site_bus.e3_max_strict[index]), want.e3_strict, serial,
                      row, column);
        compare_field("e3_max_loose", int'(site_bus.e3_max_loose[index]), want.e3_loose, serial,
                      row, column);
        compare_field("t3_max_strict", int'(site_bus.t3_max_strict[index]), want.t3_strict, serial,
                      row, column);
        compare_field("t3_max_loose", int'(site_bus.t3_max_loose[index]), want.t3_loose, serial,
                      row, column);
        compare_field("t9_sat", int'(site_bus.t9_sat[index]), int'(want.t9_sat), serial, row,
                      column);
        compare_field("t3_sat", int'(site_bus.t3_sat[index]), int'(want.t3_sat), serial, row,
                      column);
        compare_field("e3_sat", int'(site_bus.e3_sat[index]), int'(want.e3_sat), serial, row,
                      column);
      end
    end
  endtask

  // One clock cycle: check what leaves, then drive the next beat
  task automatic step(tag_t tag, cal_tower_t [RowsPerGroup-1:0][Columns-1:0] towers,
                      int quadrant_value = -1, int eta_side_value = -1);
    @(negedge clk);
    check_sites();
    if (quadrant_value >= 0) cfg_bus.quadrant = 2'(quadrant_value);
    if (eta_side_value >= 0) cfg_bus.eta_side = eta_side_value[0];
    tower_bus.tag = tag;
    tower_bus.tower = towers;
    tag_history[cycle%HistoryDepth] = tag;
    cycle++;
    if (cycle > watchdog_cycles) begin
      $display("FAIL: watchdog expired after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  endtask

  function automatic cal_tower_t [RowsPerGroup-1:0][Columns-1:0] junk_towers();
    cal_tower_t [RowsPerGroup-1:0][Columns-1:0] towers;
    for (int row = 0; row < RowsPerGroup; row++) begin
      for (int column = 0; column < Columns; column++) begin
        towers[row][column] = cal_tower_t'({$urandom, $urandom});
      end
    end
    return towers;
  endfunction

  task automatic drive_scene(scene_c s, int serial, int beats);
    tag_t tag;
    cal_tower_t [RowsPerGroup-1:0][Columns-1:0] towers;
    for (int beat = 0; beat < beats; beat++) begin
      tag = '0;
      tag.valid = 1'b1;
      tag.beat = beat_t'(beat);
      tag.serial = serial_t'(serial);
      tag.crossing = crossing_t'(serial);
      tag.first = serial == 0;
      tag.aligned = 1'b1;
      if (beat == 0) begin
        towers = junk_towers();
      end else begin
        for (int row = 0; row < RowsPerGroup; row++) begin
          for (int column = 0; column < Columns; column++) begin
            int chip_row;
            chip_row = RowsPerGroup * (beat - 1) + row;
            towers[row][column].ecal = CalWidth'(s.ecal[chip_row][column]);
            towers[row][column].hcal = CalWidth'(s.hcal[chip_row][column]);
            towers[row][column].ecal_sat = s.ecal_sat[chip_row][column];
            towers[row][column].hcal_sat = s.hcal_sat[chip_row][column];
          end
        end
      end
      step(tag, towers, s.quadrant, s.eta_side);
    end
  endtask

  task automatic drive_gap(int cycles);
    tag_t tag;
    for (int index = 0; index < cycles; index++) begin
      tag = tag_t'({$urandom, $urandom});
      tag.valid = 1'b0;
      step(tag, junk_towers());
    end
  endtask

  initial begin
    scene_c s;
    int seed;
    int beats;
    int errors_before = 0;
    void'($value$plusargs("crossings=%d", crossings));
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    watchdog_cycles = crossings * 20 + 200;
    $display("tb_l1c_window: %0d crossings", crossings);
    cfg_bus.valid = 1'b0;
    cfg_bus.write = 1'b0;
    cfg_bus.addr = '0;
    cfg_bus.wdata = '0;
    cfg_bus.bank = 1'b0;
    cfg_bus.quadrant = '0;
    cfg_bus.eta_side = 1'b0;
    cfg_bus.orbit_length = '0;
    cfg_bus.realign = 1'b0;
    cfg_bus.switch_request = 1'b0;
    tower_bus.tag = '0;
    tower_bus.tower = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    drive_gap(3);
    for (int serial = 0; serial < crossings; serial++) begin
      if ($urandom_range(7) == 0) drive_gap(int'($urandom_range(1, 9)));
      s = make_scene(serial);
      scenes[serial] = s;
      mode_count[s.mode]++;
      region_count[4*s.eta_side+s.quadrant]++;

      // Cut a crossing short now and then, so that the next one starts with its rows in the window
      beats = int'(BeatsPerCrossing);
      if ($urandom_range(7) == 0) begin
        beats = int'($urandom_range(2, BeatsPerCrossing - 1));
        cut_crossings++;
      end
      drive_scene(s, serial, beats);
      if (errors != errors_before) begin
        int shown;
        // Name the crossing itself when the errors came before any earlier crossing
        shown = scenes.exists(serial - 1) ? serial - 1 : serial;
        $display("crossing %0d (mode %0d, quadrant %0d, side %0d): %0d errors so far", shown,
                 scenes[shown].mode, scenes[shown].quadrant, scenes[shown].eta_side, errors);
        errors_before = errors;
      end
      if (serial >= 2) scenes.delete(serial - 2);
      if ((serial + 1) % 50 == 0) begin
        $display("tb_l1c_window: %0d crossings, %0d sites, %0d errors", serial + 1, sites_checked,
                 errors);
      end
    end
    drive_gap(Latency + 2);

    // Coverage of the scene kinds and regions
    for (int mode = 0; mode < SceneModes; mode++) begin
      if (mode_count[mode] == 0) begin
        $display("ERROR scene mode %0d never ran", mode);
        errors++;
      end
    end
    for (int region = 0; region < 8; region++) begin
      if (region_count[region] == 0) begin
        $display("ERROR quadrant %0d side %0d never ran", region % 4, region / 4);
        errors++;
      end
    end
    if (sites_checked == 0) begin
      $display("ERROR no site was checked");
      errors++;
    end
    if (cut_crossings == 0) begin
      $display("ERROR no crossing was cut short");
      errors++;
    end
    $display("tb_l1c_window: %0d sites, %0d ties with the centre, %0d crossings cut short",
             sites_checked, tie_sites, cut_crossings);
    $display("tb_l1c_window: %0d passed, %0d failed", checks - errors, errors);
    if (errors == 0) begin
      $display("PASS");
      $finish;
    end else begin
      $display("FAIL");
      $fatal(1, "%0d errors", errors);
    end
  end

endmodule
