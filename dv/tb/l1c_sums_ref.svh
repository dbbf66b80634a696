// Energy sums from the input towers

class l1c_sums_ref;
  l1c_tb_cfg cfg;
  l1c_tower_store store;

  // Bank 0 holds the reset values, bank 1 the configuration file
  int sum_threshold[2];
  int ht_threshold[2];
  bit [27:0] et_mask[2];
  bit [27:0] ht_mask[2];
  bit [31:0] cal[2][2][32][4];
  int cos_table[72];
  int sin_table[72];
  bit enabled = 1;

  // Results
  int checked = 0;
  int ht_checked = 0;
  int file_bank = 0;
  int errors = 0;
  int flagged[4];
  int flag_clear_nonzero[4];
  int negative[2];
  int positive[2];
  int saturated_masked = 0;

  function new(l1c_tb_cfg cfg, l1c_tower_store store);
    real angle;
    this.cfg   = cfg;
    this.store = store;
    for (int b = 0; b < 2; b++) begin
      sum_threshold[b] = 1;
      ht_threshold[b] = 60;
      et_mask[b] = '1;
      ht_mask[b] = '1;
      for (int k = 0; k < 2; k++)
      for (int c = 0; c < 32; c++) for (int w = 0; w < 4; w++) cal[b][k][c][w] = IdentityTable[w];
    end
    for (int phi = 0; phi < 72; phi++) begin
      angle = (real'(phi) + 0.5) * 2.0 * 3.14159265358979323846 / 72.0;
      cos_table[phi] = round_away(1024.0 * $cos(angle));
      sin_table[phi] = round_away(1024.0 * $sin(angle));
    end
    for (int i = 0; i < 4; i++) begin
      flagged[i] = 0;
      flag_clear_nonzero[i] = 0;
    end
    negative = '{0, 0};
    positive = '{0, 0};
  endfunction

  static function int round_away(real x);
    if (x < 0.0) return -int'($floor(-x + 0.5));
    return int'($floor(x + 0.5));
  endfunction

  // Take the banked values of the configuration file
  function void load(const ref int addr[$], const ref int data[$]);
    foreach (addr[i]) begin
      int a;
      a = addr[i];
      if (a == 'h1020) sum_threshold[1] = data[i] & 'hFF;
      if (a == 'h1024) ht_threshold[1] = data[i] & 'hFFF;
      if (a == 'h1028) et_mask[1] = 28'(data[i]);
      if (a == 'h102C) ht_mask[1] = 28'(data[i]);
      if (a >= 'h1200 && a < 'h1600) cal[1][(a-'h1200)/'h200][(a/16)%32][(a/4)%4] = data[i];
    end
  endfunction

  // Calibrated value with seven fraction bits, and its saturation flag
  static function int calibrate(bit [31:0] table_q[4], int raw, output bit saturated);
    int breakpoint[4];
    int offset[4];
    int segment;
    int value;
    breakpoint = '{0, table_q[3][7:0], table_q[3][15:8], table_q[3][23:16]};
    offset = '{table_q[1][15:0], table_q[1][31:16], table_q[2][15:0], table_q[2][31:16]};
    if (raw < breakpoint[1]) segment = 0;
    else if (raw < breakpoint[2]) segment = 1;
    else if (raw < breakpoint[3]) segment = 2;
    else segment = 3;
    value = offset[segment] + int'(table_q[0][8*segment+:8]) * (raw - breakpoint[segment]);
    saturated = raw == 255;
    if (value > 65535) begin
      value = 65535;
      saturated = 1;
    end
    return value;
  endfunction

  static function bit [31:0] pack_unsigned(longint value, bit saturated);
    if (value > 16777215) begin
      value = 16777215;
      saturated = 1;
    end
    return {saturated, 7'h0, 24'(value)};
  endfunction

  static function bit [31:0] pack_signed(longint value, bit saturated);
    if (value > 8388607) begin
      value = 8388607;
      saturated = 1;
    end else if (value < -8388608) begin
      value = -8388608;
      saturated = 1;
    end
    return {saturated, 7'h0, 24'(value)};
  endfunction

  // Sums of input crossing g, with HT from the jets of the frame
  function bit expected(int bank, int quadrant, longint g, const ref bit [63:0] words[3][10],
                        output bit [31:0] sums[4]);
    longint total;
    longint mex;
    longint mey;
    longint ht;
    bit tower_saturated;
    bit ht_saturated;
    bit all_jets;
    total = 0;
    mex = 0;
    mey = 0;
    tower_saturated = 0;
    for (int r = 4; r < 22; r++) begin
      longint row_sum;
      int phi;
      row_sum = 0;
      for (int c = 4; c < 32; c++) begin
        bit [15:0] tower;
        bit ecal_saturated;
        bit hcal_saturated;
        int t;
        tower = store.tower(g, r, c);
        t = calibrate(cal[bank][0][c], int'(tower[7:0]), ecal_saturated) +
            calibrate(cal[bank][1][c], int'(tower[15:8]), hcal_saturated);
        if (t >= sum_threshold[bank] * 128 && et_mask[bank][c-4]) begin
          row_sum += t;
          tower_saturated |= ecal_saturated | hcal_saturated;
        end else if (ecal_saturated | hcal_saturated) begin
          saturated_masked++;
        end
      end
      phi = (18 * quadrant + r - 4) % 72;
      total += row_sum;
      mex -= longint'(cos_table[phi]) * row_sum;
      mey -= longint'(sin_table[phi]) * row_sum;
    end

    // Sum the jets of the frame, which hold every candidate when fewer than twelve
    ht = 0;
    ht_saturated = 0;
    for (int i = 0; i < 12; i++) begin
      bit [31:0] jet;
      jet = words[0][1+i/2][32*(i%2)+:32];
      if (jet == 0) continue;
      if (int'(jet[11:0]) >= ht_threshold[bank] && ht_mask[bank][jet[16:12]]) begin
        ht += jet[11:0];
        ht_saturated |= jet[22];
      end
    end
    all_jets = words[0][6][63:32] == 0;

    sums[0]  = pack_unsigned((total + 64) >>> 7, tower_saturated);
    sums[1]  = pack_unsigned(ht, ht_saturated);
    sums[2]  = pack_signed((mex + 65536) >>> 17, tower_saturated);
    sums[3]  = pack_signed((mey + 65536) >>> 17, tower_saturated);
    return all_jets;
  endfunction

  // Compare the model's sums of one frame with the towers that were sent
  function void check(int serial, int quadrant, longint g, const ref bit [63:0] words[3][10]);
    bit [31:0] sums[4];
    bit [31:0] model[4];
    bit all_jets;
    int bank;
    string names[4];
    if (!enabled || g < 0) return;
    names = '{"ET", "HT", "MEx", "MEy"};
    bank = int'(words[0][9][50]);
    all_jets = expected(bank, quadrant, g, words, sums);
    model = '{words[0][7][31:0], words[0][7][63:32], words[0][8][31:0], words[0][8][63:32]};
    checked++;
    if (bank == 1) file_bank++;
    if (all_jets) ht_checked++;
    for (int i = 0; i < 4; i++) begin
      if (i == 1 && !all_jets) continue;
      if (sums[i] != model[i]) begin
        errors++;
        if (errors <= 10)
          $display(
              "[sums] ERROR serial %0d input index %0d: model %s %08x, towers give %08x",
              serial,
              g,
              names[i],
              model[i],
              sums[i]
          );
      end
      if (model[i][31]) flagged[i]++;
      else if (model[i][23:0] != 0) flag_clear_nonzero[i]++;
    end
    for (int i = 0; i < 2; i++) begin
      if (model[2+i][23]) negative[i]++;
      else if (model[2+i][22:0] != 0) positive[i]++;
    end
    for (int lane = 1; lane < 3; lane++)
    if (words[lane][7] != words[0][7] || words[lane][8] != words[0][8]) begin
      errors++;
      if (errors <= 10)
        $display(
            "[sums] ERROR serial %0d: model sums of lane %0d differ from lane 0", serial, lane
        );
    end
  endfunction

  // The sums scene must reach every flag, both flag states and a saturated tower left out
  function int coverage_errors();
    int missing;
    missing = 0;
    for (int i = 0; i < 4; i++) if (flagged[i] == 0 || flag_clear_nonzero[i] == 0) missing++;
    if (saturated_masked == 0 || file_bank == 0) missing++;
    if (missing > 0)
      $display("[sums] ERROR: the sums scene missed %0d of its flag and mask cases", missing);
    return missing;
  endfunction

  function void summary();
    $display(
        "[sums] model sums checked against the towers on %0d frames (%0d on the file bank, HT on %0d): %0d errors",
        checked, file_bank, ht_checked, errors);
    $display(
        "[sums] flagged ET %0d HT %0d MEx %0d MEy %0d, unflagged non-zero ET %0d HT %0d MEx %0d MEy %0d",
        flagged[0], flagged[1], flagged[2], flagged[3], flag_clear_nonzero[0],
        flag_clear_nonzero[1], flag_clear_nonzero[2], flag_clear_nonzero[3]);
    $display(
        "[sums] MEx negative %0d positive %0d, MEy negative %0d positive %0d, saturated towers left out %0d",
        negative[0], positive[0], negative[1], positive[1], saturated_masked);
  endfunction
endclass
