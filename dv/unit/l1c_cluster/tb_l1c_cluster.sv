// Clustering testbench

module tb_l1c_cluster;
  import l1c_pkg::*;

  localparam int Latency = 2;
  localparam int DefaultCrossings = 600;
  localparam int DefaultSeed = 7;
  localparam int SceneModes = 8;
  localparam int ReportEvery = 100;
  localparam int MaxShown = 40;
  localparam int WriteGuard = 3;
  localparam int TowerMax = 65535;
  localparam int EtLimit = 4095;
  localparam int CalScale = 128;
  localparam int OutsideColumns = 4;
  localparam int BinColumns = 2;
  localparam int Bins = CoreColumns / BinColumns;
  localparam logic [CfgAddrWidth-1:0] MirrorOffset = RegMirrorOffset;

  // Banked registers from EG_SEED_THR on, one word apart
  localparam int RegCount = 6;
  localparam int EgSeedThr = 0;
  localparam int TauSeedThr = 1;
  localparam int EgHoe = 2;
  localparam int EgShape = 3;
  localparam int EgIsoThr = 4;
  localparam int TauIsoThr = 5;
  localparam int RegResetValue[RegCount] = '{4, 6, 32, 204, 8, 10};

  // Resets in mid-traffic
  localparam int Resets = 2;
  localparam int ResetCrossing[Resets] = '{211, 433};
  localparam int ResetBeat[Resets] = '{4, 7};
  localparam int ResetCycles[Resets] = '{1, 3};

  typedef cluster_cand_t [ClusterSlots-1:0] slots_t;

  typedef struct {
    longint unsigned edge_no;
    tag_t tag;
    int eg_iso;
    int tau_iso;
    slots_t eg;
    slots_t tau;
  } expect_t;

  typedef struct {
    int t_centre;
    int e_centre;
    int t3;
    int t5;
    int e3;
    int h3;
    int strip;
    int e3_strict;
    int e3_loose;
    int t3_strict;
    int t3_loose;
    bit t3_sat;
    bit e3_sat;
  } site_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic checking = 1'b0;
  longint unsigned edge_count = 0;
  longint unsigned cycle = 0;

  l1c_cfg_if cfg_bus ();
  l1c_site_if site_bus ();
  l1c_cluster_if egamma_bus ();
  l1c_cluster_if tau_bus ();
  logic [CfgDataWidth-1:0] cfg_rdata;

  l1c_cluster u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cfg(cfg_bus),
      .cfg_rdata_o(cfg_rdata),
      .site(site_bus),
      .egamma(egamma_bus),
      .tau(tau_bus)
  );

  always #1 clk = ~clk;

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
  end

  // Tower scene of the crossing being driven
  int ecal[Rows][Columns];
  int hcal[Rows][Columns];
  bit ecal_sat[Rows][Columns];
  bit hcal_sat[Rows][Columns];
  int quadrant;
  int eta_side;
  int scene_mode;

  // Register model and expected results
  int regs[2][RegCount];
  longint unsigned last_use[2];
  slots_t eg_plan[BeatsPerCrossing];
  slots_t tau_plan[BeatsPerCrossing];
  expect_t expect_q[$];
  logic [CfgDataWidth-1:0] read_at[longint unsigned];

  // Results
  int errors = 0;
  int beats_checked = 0;
  int reads_checked = 0;
  int crossings_driven = 0;
  int eg_seeds = 0;
  int eg_cands = 0;
  int eg_hoe_dropped = 0;
  int eg_hoe_equal = 0;
  int eg_shape_pass = 0;
  int eg_shape_equal = 0;
  int eg_sat = 0;
  int eg_full_scale = 0;
  int tau_seeds = 0;
  int tau_cands = 0;
  int tau_sat = 0;
  int seeds_at_level = 0;
  int pair_bins = 0;
  int bank_changes = 0;
  int writes_done = 0;
  int mode_count[SceneModes];

  function automatic void fail(string text);
    errors++;
    if (errors <= MaxShown) begin
      $display("tb_l1c_cluster: ERROR %s", text);
    end
  endfunction

  // Towers outside the grid read as zero
  function automatic bit on_grid(int row, int column);
    return row >= 0 && row < int'(Rows) && column >= 0 && column < int'(Columns);
  endfunction

  function automatic int tower_ecal(int row, int column);
    return on_grid(row, column) ? ecal[row][column] : 0;
  endfunction

  function automatic int tower_hcal(int row, int column);
    return on_grid(row, column) ? hcal[row][column] : 0;
  endfunction

  function automatic int tower_total(int row, int column);
    return tower_ecal(row, column) + tower_hcal(row, column);
  endfunction

  function automatic bit tower_sat(int row, int column);
    return on_grid(row, column) && (ecal_sat[row][column] || hcal_sat[row][column]);
  endfunction

  function automatic bit tower_ecal_sat(int row, int column);
    return on_grid(row, column) && ecal_sat[row][column];
  endfunction

  // Global order of positions
  function automatic int phi_key(int row);
    int key;
    key = (18 * quadrant + row - 4) % 72;
    return key < 0 ? key + 72 : key;
  endfunction

  function automatic int eta_key(int column);
    return eta_side != 0 ? column : 35 - column;
  endfunction

  function automatic bit in_upper_half(int row, int column, int other_row, int other_column);
    if (phi_key(other_row) != phi_key(row)) return phi_key(other_row) > phi_key(row);
    return eta_key(other_column) > eta_key(column);
  endfunction

  function automatic int max_int(int a, int b);
    return a > b ? a : b;
  endfunction

  // Site bus fields of one core site
  function automatic site_t site_fields(int row, int column);
    site_t result;
    result = '{default: 0};
    result.t_centre = tower_total(row, column);
    result.e_centre = tower_ecal(row, column);
    for (int other_row = row - 2; other_row <= row + 2; other_row++) begin
      for (int other_column = column - 2; other_column <= column + 2; other_column++) begin
        bit near;
        bit centre;
        near = other_row >= row - 1 && other_row <= row + 1 && other_column >= column - 1 &&
            other_column <= column + 1;
        centre = other_row == row && other_column == column;
        result.t5 += tower_total(other_row, other_column);
        if (near) begin
          result.t3 += tower_total(other_row, other_column);
          result.e3 += tower_ecal(other_row, other_column);
          result.h3 += tower_hcal(other_row, other_column);
          result.t3_sat |= tower_sat(other_row, other_column);
          result.e3_sat |= tower_ecal_sat(other_row, other_column);
          if (other_column == column) result.strip += tower_ecal(other_row, other_column);
        end
        if (near && !centre) begin
          if (in_upper_half(row, column, other_row, other_column)) begin
            result.e3_strict = max_int(result.e3_strict, tower_ecal(other_row, other_column));
            result.t3_strict = max_int(result.t3_strict, tower_total(other_row, other_column));
          end else begin
            result.e3_loose = max_int(result.e3_loose, tower_ecal(other_row, other_column));
            result.t3_loose = max_int(result.t3_loose, tower_total(other_row, other_column));
          end
        end
      end
    end
    return result;
  endfunction

  // Seed test straight from the towers
  function automatic bit is_seed(int row, int column, bit total, int threshold);
    int value;
    int other;
    value = total ? tower_total(row, column) : tower_ecal(row, column);
    if (value < (threshold == 0 ? 1 : threshold) * CalScale) return 1'b0;
    for (int other_row = row - 1; other_row <= row + 1; other_row++) begin
      for (int other_column = column - 1; other_column <= column + 1; other_column++) begin
        if (other_row == row && other_column == column) continue;
        other = total ? tower_total(other_row, other_column) : tower_ecal(other_row, other_column);
        if (in_upper_half(row, column, other_row, other_column)) begin
          if (value <= other) return 1'b0;
        end else if (value < other) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic int output_et(longint sum, bit sat);
    longint rounded;
    if (sat) return EtLimit;
    rounded = (sum + 64) / 128;
    return rounded > EtLimit ? EtLimit : int'(rounded);
  endfunction

  // Candidates of one seed, zero when dropped
  function automatic cluster_cand_t eg_candidate(int row, int column, int bank);
    cluster_cand_t cand;
    site_t f;
    longint hoe_side;
    longint shape_side;
    int et;
    cand = '0;
    f = site_fields(row, column);
    hoe_side = longint'(regs[bank][EgHoe]) * f.e3;
    shape_side = longint'(regs[bank][EgShape]) * f.e3;
    et = output_et(f.e3, f.e3_sat);
    eg_seeds++;
    if (longint'(f.h3) * 128 == hoe_side) eg_hoe_equal++;
    if (longint'(f.strip) * 256 == shape_side) eg_shape_equal++;
    if (f.e_centre == (regs[bank][EgSeedThr] == 0 ? 1 : regs[bank][EgSeedThr]) * CalScale) begin
      seeds_at_level++;
    end
    if (longint'(f.h3) * 128 > hoe_side) begin
      eg_hoe_dropped++;
      return cand;
    end
    if (et == 0) return cand;
    cand.valid = 1'b1;
    cand.et = EtWidth'(et);
    cand.phi = 5'(row - int'(CoreRowFirst));
    cand.eta = 5'(column - int'(CoreColumnFirst));
    cand.sat = f.e3_sat;
    cand.shape = longint'(f.strip) * 256 >= shape_side;
    cand.iso_raw = IsoRawWidth'(f.t5 - f.t3);
    eg_cands++;
    if (cand.shape) eg_shape_pass++;
    if (cand.sat) eg_sat++;
    if (et == EtLimit) eg_full_scale++;
    return cand;
  endfunction

  function automatic cluster_cand_t tau_candidate(int row, int column);
    cluster_cand_t cand;
    site_t f;
    int et;
    cand = '0;
    f = site_fields(row, column);
    et = output_et(f.t3, f.t3_sat);
    tau_seeds++;
    if (et == 0) return cand;
    cand.valid = 1'b1;
    cand.et = EtWidth'(et);
    cand.phi = 5'(row - int'(CoreRowFirst));
    cand.eta = 5'(column - int'(CoreColumnFirst));
    cand.sat = f.t3_sat;
    cand.iso_raw = IsoRawWidth'(f.t5 - f.t3);
    tau_cands++;
    if (cand.sat) tau_sat++;
    return cand;
  endfunction

  // Expected slots of every beat of the crossing
  function automatic void plan_crossing(int bank);
    int eg_count  [BeatsPerCrossing][Bins];
    int tau_count [BeatsPerCrossing][Bins];
    int all_seeds;
    for (int beat = 0; beat < int'(BeatsPerCrossing); beat++) begin
      eg_plan[beat]  = '0;
      tau_plan[beat] = '0;
      for (int bin = 0; bin < Bins; bin++) begin
        eg_count[beat][bin]  = 0;
        tau_count[beat][bin] = 0;
      end
    end
    all_seeds = 0;

    // Rows ascending, then columns, gives row-major order within a bin
    for (int row = int'(CoreRowFirst); row <= int'(CoreRowLast); row++) begin
      int beat;
      beat = (row + 4) / int'(RowsPerGroup) + 1;
      for (int column = int'(CoreColumnFirst); column < int'(Columns); column++) begin
        int bin;
        bin = (column - int'(CoreColumnFirst)) / BinColumns;
        if (is_seed(row, column, 1'b0, regs[bank][EgSeedThr])) begin
          all_seeds++;
          if (eg_count[beat][bin] >= 2) begin
            fail($sformatf("three e/g seeds in beat %0d bin %0d", beat, bin));
          end else begin
            eg_plan[beat][2*bin+eg_count[beat][bin]] = eg_candidate(row, column, bank);
            if (eg_count[beat][bin] == 1) pair_bins++;
          end
          eg_count[beat][bin]++;
        end
        if (is_seed(row, column, 1'b1, regs[bank][TauSeedThr])) begin
          all_seeds++;
          if (tau_count[beat][bin] >= 2) begin
            fail($sformatf("three tau seeds in beat %0d bin %0d", beat, bin));
          end else begin
            tau_plan[beat][2*bin+tau_count[beat][bin]] = tau_candidate(row, column);
            if (tau_count[beat][bin] == 1) pair_bins++;
          end
          tau_count[beat][bin]++;
        end
      end
    end

    // A saturated calorimeter seeds once per class, at the last core tower of quadrant 3 side 1
    if (scene_mode == 7) begin
      int wanted;
      wanted = (quadrant == 3 && eta_side == 1) ? 2 : 0;
      if (all_seeds != wanted) begin
        fail($sformatf(
             "saturated scene of quadrant %0d side %0d has %0d seeds", quadrant, eta_side, all_seeds
             ));
      end
    end
  endfunction

  // Scene generation
  function automatic int level_of(int threshold);
    return (threshold == 0 ? 1 : threshold) * CalScale;
  endfunction

  function automatic int clip(int value);
    return value < 0 ? 0 : (value > TowerMax ? TowerMax : value);
  endfunction

  function automatic void make_scene(int bank);
    int eg_level;
    int tau_level;
    int scale;
    int plateaus;
    int tweaks;
    eg_level   = level_of(regs[bank][EgSeedThr]);
    tau_level  = level_of(regs[bank][TauSeedThr]);
    scene_mode = $urandom_range(0, SceneModes - 1);
    if (scene_mode == 7 && $urandom_range(0, 1) == 0) scene_mode = 1;
    mode_count[scene_mode]++;
    quadrant = $urandom_range(0, 3);
    eta_side = $urandom_range(0, 1);
    scale = $urandom_range(6, 16);

    for (int row = 0; row < int'(Rows); row++) begin
      for (int column = 0; column < int'(Columns); column++) begin
        ecal_sat[row][column] = $urandom_range(0, 199) == 0;
        hcal_sat[row][column] = $urandom_range(0, 199) == 0;
        case (scene_mode)
          0: begin
            ecal[row][column] = $urandom_range(0, 7) == 0 ? $urandom_range(0, 2 * eg_level) : 0;
            hcal[row][column] = $urandom_range(0, 3) == 0 ? $urandom_range(0, eg_level) : 0;
          end
          1: begin
            ecal[row][column] = $urandom_range(0, (1 << scale) - 1);
            hcal[row][column] = $urandom_range(0, (1 << scale) - 1);
          end
          2: begin
            ecal[row][column] = $urandom_range(0, eg_level / 2);
            hcal[row][column] = $urandom_range(0, 20);
          end
          3: begin
            ecal[row][column] = $urandom_range(0, 9) == 0 ? TowerMax :
                $urandom_range(0, (1 << scale) - 1);
            hcal[row][column] = $urandom_range(0, 9) == 0 ? TowerMax :
                $urandom_range(0, (1 << scale) - 1);
            ecal_sat[row][column] = ecal[row][column] == TowerMax || $urandom_range(0, 19) == 0;
            hcal_sat[row][column] = hcal[row][column] == TowerMax || $urandom_range(0, 19) == 0;
          end
          4: begin
            ecal[row][column] = clip(eg_level + int'($urandom_range(0, 6)) - 3);
            hcal[row][column] =
                clip(tau_level - ecal[row][column] + int'($urandom_range(0, 6)) - 3);
          end
          5: begin
            ecal[row][column] = $urandom_range(50000, TowerMax);
            hcal[row][column] = $urandom_range(0, 3) == 0 ? $urandom_range(0, TowerMax) : 0;
          end
          6: begin
            ecal[row][column] = $urandom_range(0, 40);
            hcal[row][column] = $urandom_range(0, 40);
          end
          default: begin
            ecal[row][column] = TowerMax;
            hcal[row][column] = TowerMax;
            ecal_sat[row][column] = 1'b1;
            hcal_sat[row][column] = 1'b1;
          end
        endcase
      end
    end
    if (scene_mode == 7) return;

    // Plateaus of equal E and equal T, some across the core edge
    plateaus = scene_mode == 2 ? $urandom_range(2, 8) : $urandom_range(0, 2);
    for (int index = 0; index < plateaus; index++) begin
      int first_row;
      int first_column;
      int height;
      int width;
      int ecal_value;
      int hcal_value;
      first_row = $urandom_range(1, int'(Rows) - 3);
      first_column = $urandom_range(1, int'(Columns) - 2);
      height = $urandom_range(1, 3);
      width = $urandom_range(1, 3);
      ecal_value = clip(max_int(eg_level, tau_level) + $urandom_range(0, 3000));
      hcal_value = $urandom_range(0, 2) == 0 ? 0 : $urandom_range(0, ecal_value);
      for (int row = first_row; row < first_row + height && row < int'(Rows); row++) begin
        for (
            int column = first_column;
            column < first_column + width && column < int'(Columns);
            column++
        ) begin
          ecal[row][column] = ecal_value;
          hcal[row][column] = hcal_value;
        end
      end
    end

    // Peaks set on the H/E and shower shape boundaries
    tweaks = $urandom_range(0, 4);
    for (int index = 0; index < tweaks; index++) begin
      int row;
      int column;
      int peak;
      int step;
      bit hoe_edge;
      site_t f;
      row = $urandom_range(CoreRowFirst, CoreRowLast);
      column = $urandom_range(CoreColumnFirst, Columns - 1);
      hoe_edge = $urandom_range(0, 1) == 0 || regs[bank][EgShape] == 0;
      peak = eg_level;
      for (int other_row = row - 1; other_row <= row + 1; other_row++) begin
        for (int other_column = column - 1; other_column <= column + 1; other_column++) begin
          if (other_row != row || other_column != column) begin
            peak = max_int(peak, tower_ecal(other_row, other_column) + 1);
          end
        end
      end

      // Round E3 or the strip up to a multiple that makes the boundary exact
      ecal[row][column] = clip(peak);
      f = site_fields(row, column);
      step = hoe_edge ? (128 - f.e3 % 128) % 128 :
          (regs[bank][EgShape] - f.strip % regs[bank][EgShape]) % regs[bank][EgShape];
      ecal[row][column] = clip(peak + step);
      f = site_fields(row, column);

      if (hoe_edge) begin
        longint hcal_sum;
        hcal_sum = longint'(regs[bank][EgHoe]) * f.e3 / 128 + longint'($urandom_range(0, 1));
        hcal_sum -= f.h3 - hcal[row][column];
        if (hcal_sum >= 0 && hcal_sum <= TowerMax) hcal[row][column] = int'(hcal_sum);
      end else begin
        int side_column;
        int side_row;
        longint rest;
        longint side_value;
        side_column = column == int'(Columns) - 1 ? column - 1 : column + 1;
        side_row = row + int'($urandom_range(0, 2)) - 1;
        rest = f.e3 - f.strip - tower_ecal(side_row, side_column);
        side_value = longint'(256 - regs[bank][EgShape]) * f.strip -
            longint'(regs[bank][EgShape]) * rest;
        if (side_value >= 0) begin
          side_value = side_value / regs[bank][EgShape] + longint'($urandom_range(0, 1));
          if (side_value <= TowerMax) ecal[side_row][side_column] = int'(side_value);
        end
      end
    end
  endfunction

  // Register accesses
  function automatic int reg_of(int addr);
    int word;
    word = addr & ~int'(MirrorOffset);
    if (word >= int'(RegEgSeedThr) && word <= int'(RegTauIsoThr) && word % 4 == 0) begin
      return (word - int'(RegEgSeedThr)) / 4;
    end
    return -1;
  endfunction

  task automatic access (bit write, int addr, bit bank, logic [CfgDataWidth-1:0] data);
    int index;
    cfg_bus.valid <= 1'b1;
    cfg_bus.write <= write;
    cfg_bus.addr  <= CfgAddrWidth'(addr);
    cfg_bus.bank  <= bank;
    cfg_bus.wdata <= data;
    index = reg_of(addr);
    if (write) begin
      regs[bank][index] = int'(data[7:0]);
      writes_done++;
    end else begin
      read_at[edge_count+2] = index < 0 ? '0 : CfgDataWidth'(regs[bank][index]);
    end
  endtask

  function automatic logic [CfgDataWidth-1:0] write_data(int index);
    logic [CfgDataWidth-1:0] data;
    data = $urandom();
    case (index)
      EgSeedThr, TauSeedThr: begin
        case ($urandom_range(
            0, 3
        ))
          0: data[7:0] = 8'($urandom_range(0, 1));
          1: data[7:0] = 8'($urandom_range(0, 255));
          default: data[7:0] = 8'($urandom_range(2, 40));
        endcase
      end
      EgHoe, EgShape: begin
        case ($urandom_range(
            0, 7
        ))
          0: data[7:0] = $urandom_range(0, 1) ? 8'd0 : 8'd255;
          1: data[7:0] = 8'(64 * $urandom_range(1, 3));
          default: ;
        endcase
      end
      default: ;
    endcase
    return data;
  endfunction

  function automatic bit may_write(int bank, int busy_bank);
    return bank != busy_bank && cycle > last_use[bank] + WriteGuard;
  endfunction

  task automatic random_access(int busy_bank);
    int pick;
    int bank;
    int index;
    int addr;
    pick  = $urandom_range(0, 9);
    bank  = $urandom_range(0, 1);
    index = $urandom_range(0, RegCount - 1);
    if (pick < 4) begin
      if (may_write(bank, busy_bank)) begin
        access (1'b1, int'(RegEgSeedThr) + 4 * index, bank[0], write_data(index));
      end
    end else if (pick < 8) begin
      addr = int'(RegEgSeedThr) + 4 * index + ($urandom_range(0, 1) ? int'(MirrorOffset) : 0);
      access (1'b0, addr, bank[0], '0);
    end else if (pick < 9) begin
      case ($urandom_range(
          0, 3
      ))
        0: addr = int'(RegJetSeedThr);
        1: addr = int'(RegPileupThr);
        2: addr = int'(RegSumThr);
        default: addr = int'(RegJetScale) + 4 * $urandom_range(0, 27);
      endcase
      access (1'b0, addr, bank[0], '0);
    end else begin
      access (1'b0, 4 * $urandom_range(0, 16'h0FFF), bank[0], '0);
    end
  endtask

  // Site bus drive
  function automatic logic [31:0] junk(int width);
    return $urandom() & ((32'd1 << width) - 1);
  endfunction

  // Build whole vectors and drive each with one assignment
  task automatic drive_sites(int beat, bit valid);
    logic [SitesPerBeat-1:0][TowerSumWidth-1:0] t_centre;
    logic [SitesPerBeat-1:0][CalWidth-1:0] e_centre;
    logic [SitesPerBeat-1:0][Sum3Width-1:0] t_3x3;
    logic [SitesPerBeat-1:0][Sum5Width-1:0] t_5x5;
    logic [SitesPerBeat-1:0][Sum9Width-1:0] t_9x9;
    logic [SitesPerBeat-1:0][Ecal3Width-1:0] e_3x3;
    logic [SitesPerBeat-1:0][Hcal3Width-1:0] h_3x3;
    logic [SitesPerBeat-1:0][StripWidth-1:0] e_strip;
    logic [SitesPerBeat-1:0][TowerSumWidth-1:0] t9_max_strict;
    logic [SitesPerBeat-1:0][TowerSumWidth-1:0] t9_max_loose;
    logic [SitesPerBeat-1:0][CalWidth-1:0] e3_max_strict;
    logic [SitesPerBeat-1:0][CalWidth-1:0] e3_max_loose;
    logic [SitesPerBeat-1:0][TowerSumWidth-1:0] t3_max_strict;
    logic [SitesPerBeat-1:0][TowerSumWidth-1:0] t3_max_loose;
    logic [SitesPerBeat-1:0] t9_sat;
    logic [SitesPerBeat-1:0] t3_sat;
    logic [SitesPerBeat-1:0] e3_sat;
    for (int index = 0; index < int'(SitesPerBeat); index++) begin
      int row;
      int column;
      row = int'(RowsPerGroup) * (beat - 1) - 4 + index / int'(CoreColumns);
      column = int'(CoreColumnFirst) + index % int'(CoreColumns);
      t_9x9[index] = Sum9Width'(junk(Sum9Width));
      t9_max_strict[index] = TowerSumWidth'(junk(TowerSumWidth));
      t9_max_loose[index] = TowerSumWidth'(junk(TowerSumWidth));
      t9_sat[index] = junk(1) != 0;
      if (valid && row >= int'(CoreRowFirst) && row <= int'(CoreRowLast)) begin
        site_t f;
        f = site_fields(row, column);
        t_centre[index] = TowerSumWidth'(f.t_centre);
        e_centre[index] = CalWidth'(f.e_centre);
        t_3x3[index] = Sum3Width'(f.t3);
        t_5x5[index] = Sum5Width'(f.t5);
        e_3x3[index] = Ecal3Width'(f.e3);
        h_3x3[index] = Hcal3Width'(f.h3);
        e_strip[index] = StripWidth'(f.strip);
        e3_max_strict[index] = CalWidth'(f.e3_strict);
        e3_max_loose[index] = CalWidth'(f.e3_loose);
        t3_max_strict[index] = TowerSumWidth'(f.t3_strict);
        t3_max_loose[index] = TowerSumWidth'(f.t3_loose);
        t3_sat[index] = f.t3_sat;
        e3_sat[index] = f.e3_sat;
      end else begin
        // Sites that must be ignored mostly look like strong seeds
        bit seed_like;
        seed_like = $urandom_range(0, 3) != 0;
        t_centre[index] = TowerSumWidth'(seed_like ? 17'h1FFFF : junk(TowerSumWidth));
        e_centre[index] = CalWidth'(seed_like ? 16'hFFFF : junk(CalWidth));
        t_3x3[index] = Sum3Width'(junk(Sum3Width));
        t_5x5[index] = Sum5Width'(junk(Sum5Width));
        e_3x3[index] = Ecal3Width'(junk(Ecal3Width));
        h_3x3[index] = seed_like ? '0 : Hcal3Width'(junk(Hcal3Width));
        e_strip[index] = StripWidth'(junk(StripWidth));
        e3_max_strict[index] = seed_like ? '0 : CalWidth'(junk(CalWidth));
        e3_max_loose[index] = seed_like ? '0 : CalWidth'(junk(CalWidth));
        t3_max_strict[index] = seed_like ? '0 : TowerSumWidth'(junk(TowerSumWidth));
        t3_max_loose[index] = seed_like ? '0 : TowerSumWidth'(junk(TowerSumWidth));
        t3_sat[index] = junk(1) != 0;
        e3_sat[index] = junk(1) != 0;
      end
    end
    site_bus.t_centre <= t_centre;
    site_bus.e_centre <= e_centre;
    site_bus.t_3x3 <= t_3x3;
    site_bus.t_5x5 <= t_5x5;
    site_bus.t_9x9 <= t_9x9;
    site_bus.e_3x3 <= e_3x3;
    site_bus.h_3x3 <= h_3x3;
    site_bus.e_strip <= e_strip;
    site_bus.t9_max_strict <= t9_max_strict;
    site_bus.t9_max_loose <= t9_max_loose;
    site_bus.e3_max_strict <= e3_max_strict;
    site_bus.e3_max_loose <= e3_max_loose;
    site_bus.t3_max_strict <= t3_max_strict;
    site_bus.t3_max_loose <= t3_max_loose;
    site_bus.t9_sat <= t9_sat;
    site_bus.t3_sat <= t3_sat;
    site_bus.e3_sat <= e3_sat;
  endtask

  // One cycle: a beat or an idle slot, and maybe a register access
  task automatic drive_cycle(bit valid, int beat, int serial, int bank, bit aligned,
                             bit accesses = 1'b1);
    tag_t tag;
    bit   released;
    @(posedge clk);
    cycle++;
    released = !rst_n;
    rst_n <= 1'b1;
    cfg_bus.valid <= 1'b0;
    cfg_bus.write <= 1'b0;

    tag = tag_t'({$urandom(), $urandom()});
    tag.valid = valid;
    if (valid) begin
      tag.beat = beat_t'(beat);
      tag.serial = serial_t'(serial);
      tag.crossing = crossing_t'(serial % int'(OrbitLengthDefault));
      tag.bank = bank[0];
      tag.first = serial % int'(OrbitLengthDefault) == 0;
      tag.aligned = aligned;
      last_use[bank] = cycle;
    end
    site_bus.tag <= tag;
    drive_sites(beat, valid);

    if (valid) begin
      expect_t entry;
      entry.edge_no = edge_count + 1 + Latency;
      entry.tag = tag;
      entry.eg_iso = regs[bank][EgIsoThr];
      entry.tau_iso = regs[bank][TauIsoThr];
      entry.eg = eg_plan[beat];
      entry.tau = tau_plan[beat];
      expect_q.push_back(entry);
    end

    // Access in the first cycle out of reset, otherwise now and then
    if (!accesses) begin
      return;
    end else if (released) begin
      int index;
      index = $urandom_range(0, RegCount - 1);
      if (valid && $urandom_range(0, 1) == 0) begin
        access (1'b1, int'(RegEgSeedThr) + 4 * index, !bank[0], write_data(index));
      end else begin
        access (1'b0, int'(RegEgSeedThr) + 4 * index, $urandom_range(0, 1), '0);
      end
    end else if ($urandom_range(0, 2) == 0) begin
      random_access(valid ? bank : -1);
    end
  endtask

  // Reset in mid-traffic: what is in flight is lost and both banks return to their reset values
  task automatic pulse_reset(int cycles);
    @(posedge clk);
    cycle++;
    rst_n <= 1'b0;
    cfg_bus.valid <= 1'b0;
    site_bus.tag.valid <= 1'b0;
    while (expect_q.size() != 0 && expect_q[$].edge_no >= edge_count + 2) begin
      void'(expect_q.pop_back());
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < RegCount; index++) regs[bank][index] = RegResetValue[index];
      last_use[bank] = 0;
    end
    repeat (cycles - 1) begin
      @(posedge clk);
      cycle++;
    end
    $display("tb_l1c_cluster: reset for %0d cycles at edge %0d", cycles, edge_count);
  endtask

  // Compare what leaves the unit
  function automatic void compare_slots(string name, slots_t got, slots_t want, tag_t tag);
    for (int slot = 0; slot < int'(ClusterSlots); slot++) begin
      if (got[slot] != want[slot]) begin
        fail($sformatf(
             "%s serial %0d beat %0d slot %0d is %h, expected %h",
             name,
             tag.serial,
             tag.beat,
             slot,
             got[slot],
             want[slot]
             ));
      end
    end
  endfunction

  always @(negedge clk) begin
    if (checking) begin
      if (expect_q.size() != 0 && expect_q[0].edge_no == edge_count) begin
        expect_t entry;
        entry = expect_q.pop_front();
        if (egamma_bus.tag != entry.tag || tau_bus.tag != entry.tag) begin
          fail($sformatf(
               "tag %h and %h at edge %0d, expected %h",
               egamma_bus.tag,
               tau_bus.tag,
               edge_count,
               entry.tag
               ));
        end
        if (int'(egamma_bus.iso_thr) != entry.eg_iso || int'(tau_bus.iso_thr) != entry.tau_iso) begin
          fail($sformatf(
               "isolation thresholds %0d and %0d, expected %0d and %0d",
               egamma_bus.iso_thr,
               tau_bus.iso_thr,
               entry.eg_iso,
               entry.tau_iso
               ));
        end
        compare_slots("e/g", egamma_bus.cand, entry.eg, entry.tag);
        compare_slots("tau", tau_bus.cand, entry.tau, entry.tag);
        beats_checked++;
      end else if (egamma_bus.tag.valid || tau_bus.tag.valid) begin
        fail($sformatf("valid tag at edge %0d outside the plan", edge_count));
      end
      for (int slot = 0; slot < int'(ClusterSlots); slot++) begin
        if ((!egamma_bus.tag.valid && egamma_bus.cand[slot].valid) ||
            (!tau_bus.tag.valid && tau_bus.cand[slot].valid)) begin
          fail($sformatf("slot %0d valid without a valid tag at edge %0d", slot, edge_count));
        end
      end
      if (read_at.exists(edge_count)) begin
        if (cfg_rdata != read_at[edge_count]) begin
          fail($sformatf(
               "read data %h at edge %0d, expected %h", cfg_rdata, edge_count, read_at[edge_count]
               ));
        end
        read_at.delete(edge_count);
        reads_checked++;
      end else if (cfg_rdata != '0) begin
        fail($sformatf("read data %h at edge %0d without a read", cfg_rdata, edge_count));
      end
    end
  end

  int crossings = DefaultCrossings;

  initial begin
    int seed;
    int serial;
    int bank;
    int next_reset;
    seed = DefaultSeed;
    void'($value$plusargs("crossings=%d", crossings));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_l1c_cluster: %0d crossings, seed %0d", crossings, seed);

    site_bus.tag = '0;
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
    for (int index = 0; index < 2; index++) begin
      for (int reg_index = 0; reg_index < RegCount; reg_index++) begin
        regs[index][reg_index] = RegResetValue[reg_index];
      end
      last_use[index] = 0;
    end
    drive_sites(0, 1'b0);
    repeat (4) @(posedge clk);
    checking <= 1'b1;

    // Reset values of both banks, mirror included
    for (int index = 0; index < 4 * RegCount; index++) begin
      drive_cycle(1'b0, 0, 0, 0, 1'b0, 1'b0);
      access (1'b0,
              int'(RegEgSeedThr) + 4 * (index % RegCount) +
             (index / RegCount % 2 == 1 ? int'(MirrorOffset) : 0),
              index / (2 * RegCount) == 1, '0);
    end
    $display("tb_l1c_cluster: reset values read back");

    // Crossings, mostly back to back, with bank changes between them
    serial = 0;
    bank = 0;
    next_reset = 0;
    for (int crossing = 0; crossing < crossings; crossing++) begin
      bit aligned;
      if ($urandom_range(0, 4) == 0) begin
        repeat ($urandom_range(1, 3)) drive_cycle(1'b0, $urandom_range(0, 15), 0, 0, 1'b0);
      end
      if ($urandom_range(0, 2) == 0) begin
        bank = 1 - bank;
        bank_changes++;
      end
      aligned = $urandom_range(0, 7) != 0;
      make_scene(bank);
      plan_crossing(bank);
      for (int beat = 0; beat < int'(BeatsPerCrossing); beat++) begin
        if (next_reset < Resets && crossing == ResetCrossing[next_reset] &&
            beat == ResetBeat[next_reset]) begin
          pulse_reset(ResetCycles[next_reset]);
          next_reset++;
          break;
        end
        drive_cycle(1'b1, beat, serial, bank, aligned);
      end
      serial++;
      crossings_driven++;
      if (crossings_driven % ReportEvery == 0) begin
        $display("tb_l1c_cluster: %0d crossings, %0d beats and %0d reads checked, %0d errors",
                 crossings_driven, beats_checked, reads_checked, errors);
      end
    end
    repeat (Latency + 3) drive_cycle(1'b0, 0, 0, 0, 1'b0, 1'b0);

    // Coverage of the cases that matter
    if (expect_q.size() != 0) fail($sformatf("%0d beats never left", expect_q.size()));
    if (read_at.size() != 0) fail($sformatf("%0d reads never answered", read_at.size()));
    for (int mode = 0; mode < SceneModes; mode++) begin
      if (mode_count[mode] == 0) fail($sformatf("scene mode %0d never ran", mode));
    end
    if (eg_hoe_dropped == 0 || eg_hoe_equal == 0) fail("H/E drop or boundary never reached");
    if (eg_shape_pass == 0 || eg_shape_pass == eg_cands || eg_shape_equal == 0) begin
      fail("shower shape pass, fail or boundary never reached");
    end
    if (eg_full_scale == 0 || eg_sat == 0 || tau_sat == 0) fail("saturation never reached");
    if (seeds_at_level == 0 || pair_bins == 0)
      fail("seed level or two seeds in a bin never reached");
    if (next_reset != Resets) fail("a reset in mid-traffic never ran");

    $display("tb_l1c_cluster: e/g %0d seeds, %0d candidates, %0d dropped by H/E (%0d on the edge)",
             eg_seeds, eg_cands, eg_hoe_dropped, eg_hoe_equal);
    $display(
        "tb_l1c_cluster: e/g shape passed %0d (%0d on the edge), saturated %0d, full scale %0d",
        eg_shape_pass, eg_shape_equal, eg_sat, eg_full_scale);
    $display("tb_l1c_cluster: tau %0d seeds, %0d candidates, %0d saturated", tau_seeds, tau_cands,
             tau_sat);
    $display("tb_l1c_cluster: %0d e/g seeds at the level, %0d bins with two seeds", seeds_at_level,
             pair_bins);
    $display("tb_l1c_cluster: %0d bank changes, %0d writes, %0d reads, %0d beats checked",
             bank_changes, writes_done, reads_checked, beats_checked);
    if (errors == 0) begin
      $display("PASS tb_l1c_cluster");
      $finish;
    end else begin
      $display("FAIL tb_l1c_cluster: %0d errors", errors);
      $fatal(1);
    end
  end

  // End a hung run
  always @(posedge clk) begin
    if (edge_count > 64'(crossings * 20 + 5000)) begin
      $display("FAIL tb_l1c_cluster: watchdog after %0d edges", edge_count);
      $fatal(1);
    end
  end

endmodule
