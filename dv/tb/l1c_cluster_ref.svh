// e/gamma and tau reference

typedef longint l1c_rho_row_t[36];

class l1c_cluster_ref;
  l1c_tower_store store;
  int quadrant = 0;
  int eta_side = 0;

  // Banked values of the crossing: reset values in bank 0, the file's values in bank 1
  int bank = 0;
  int pileup_threshold = 6;
  int seed_threshold[2] = '{4, 6};
  int iso_threshold[2] = '{8, 10};
  int eg_hoe = 32;
  int eg_shape = 204;
  int bank_values[2][7];

  // Towers of the crossing under evaluation, identity calibration, 1/128 LSB
  int ecal[26][36];
  int hcal[26][36];
  int total[26][36];
  bit sat_ecal[26][36];
  bit sat_total[26][36];
  l1c_rho_row_t rho_cache[longint];

  // Result of the last evaluation, class 0 e/gamma, class 1 tau
  bit [31:0] objects[2][12];
  int candidates[2];
  int group_most[2];
  int iso_sensitive[2];
  bit rho_changed;

  function new(l1c_tower_store store);
    this.store = store;
  endfunction

  // Take the file's banked values from the model's write list, which reach the shadow bank
  function void take_config();
    int addr;
    int data;
    bank_values[0] = '{6, 4, 6, 32, 204, 8, 10};
    bank_values[1] = bank_values[0];
    for (int i = 0; i < l1c_model_apb_count(); i++) begin
      void'(l1c_model_apb_get(i, addr, data));
      if (addr >= 'h1004 && addr <= 'h101C) bank_values[1][(addr-'h1004)/4] = data & 'hFF;
    end
    use_bank(0);
  endfunction

  function void use_bank(int index);
    bank = index;
    pileup_threshold = bank_values[index][0];
    seed_threshold = '{bank_values[index][1], bank_values[index][2]};
    eg_hoe = bank_values[index][3];
    eg_shape = bank_values[index][4];
    iso_threshold = '{bank_values[index][5], bank_values[index][6]};
  endfunction

  function int phi_key(int row);
    return (18 * quadrant + row - 4 + 72) % 72;
  endfunction

  function int eta_key(int column);
    return eta_side ? column : 35 - column;
  endfunction

  // Raw tower of crossing index g, zero outside the chip grid
  function bit [15:0] raw_tower(longint g, int row, int column);
    if (row < 0 || row > 25 || column < 0 || column > 31) return '0;
    return store.tower(g, row, column);
  endfunction

  function void load(longint g);
    bit [15:0] tower;
    for (int r = 0; r < 26; r++)
    for (int c = 0; c < 36; c++) begin
      tower = raw_tower(g, r, c);
      ecal[r][c] = 128 * int'(tower[7:0]);
      hcal[r][c] = 128 * int'(tower[15:8]);
      total[r][c] = ecal[r][c] + hcal[r][c];
      sat_ecal[r][c] = tower[7:0] == 8'hFF;
      sat_total[r][c] = tower[7:0] == 8'hFF || tower[15:8] == 8'hFF;
    end
  endfunction

  // Pileup density per column with the reciprocal table
  function void rho_of(longint g, output l1c_rho_row_t rho);
    longint sum;
    longint reciprocal;
    int count;
    int t;
    bit [15:0] tower;
    if (rho_cache.exists(2 * g + bank)) begin
      rho = rho_cache[2*g+bank];
      return;
    end
    for (int c = 0; c < 36; c++) begin
      sum   = 0;
      count = 0;
      for (int r = 4; r <= 21 && c < 32; r++) begin
        tower = raw_tower(g, r, c);
        t = 128 * (int'(tower[7:0]) + int'(tower[15:8]));
        if (t < pileup_threshold * 128) begin
          sum += t;
          count++;
        end
      end
      reciprocal = count > 0 ? ((longint'(1) << 23) + count) / (2 * count) : 0;
      rho[c] = (sum * reciprocal) >>> 20;
    end
    rho_cache[2*g+bank] = rho;
    if (rho_cache.exists(2 * g + bank - 32)) rho_cache.delete(2 * g + bank - 32);
  endfunction

  // Local maximum of the class value under the global order
  function bit seeds(int cls, int row, int column);
    int value;
    int neighbour;
    bit upper;
    value = cls == 0 ? ecal[row][column] : total[row][column];
    if (value < (seed_threshold[cls] > 0 ? seed_threshold[cls] : 1) * 128) return 0;
    for (int dr = -1; dr <= 1; dr++)
    for (int dc = -1; dc <= 1; dc++) begin
      if (dr == 0 && dc == 0) continue;
      neighbour = cls == 0 ? ecal[row+dr][column+dc] : total[row+dr][column+dc];
      upper = phi_key(row + dr) > phi_key(row) ||
          (phi_key(row + dr) == phi_key(row) && eta_key(column + dc) > eta_key(column));
      if (upper ? neighbour >= value : neighbour > value) return 0;
    end
    return 1;
  endfunction

  function bit isolated(int cls, longint ring, l1c_rho_row_t rho, int column);
    longint energy;
    energy = 4 * ring - (5 * rho[column-2] + 2 * rho[column-1] + 2 * rho[column] +
                         2 * rho[column+1] + 5 * rho[column+2]);
    if (energy < 0) energy = 0;
    return energy <= longint'(iso_threshold[cls]) * 512;
  endfunction

  // Sort key order: ET down, then smaller phi, then smaller eta
  function bit ranks_above(bit [31:0] a, bit [31:0] b);
    if (a[11:0] != b[11:0]) return a[11:0] > b[11:0];
    if (a[21:17] != b[21:17]) return a[21:17] < b[21:17];
    return a[16:12] < b[16:12];
  endfunction

  // Candidates of crossing index g
  function void evaluate(longint g);
    l1c_rho_row_t rho;
    l1c_rho_row_t rho_before;
    l1c_rho_row_t rho_after;
    bit [32:0] list[2][$];
    int in_group[2][8];
    load(g);
    rho_of(g, rho);
    rho_of(g - 1, rho_before);
    rho_of(g + 1, rho_after);
    rho_changed = 0;
    for (int c = 0; c < 36; c++) if (rho[c] != rho_before[c]) rho_changed = 1;
    for (int cls = 0; cls < 2; cls++) begin
      candidates[cls] = 0;
      iso_sensitive[cls] = 0;
      group_most[cls] = 0;
      for (int k = 0; k < 8; k++) in_group[cls][k] = 0;
    end

    for (int r = 4; r <= 21; r++)
    for (int c = 4; c <= 31; c++)
    for (int cls = 0; cls < 2; cls++) begin
      longint e3;
      longint h3;
      longint t3;
      longint t5;
      longint strip;
      bit sat3;
      bit esat3;
      int et;
      bit iso;
      bit shape;
      bit sensitive;
      bit [31:0] word;
      if (!seeds(cls, r, c)) continue;

      // Sum the 3x3 and 5x5 windows
      {e3, h3, t3, t5, strip, sat3, esat3} = '0;
      for (int dr = -2; dr <= 2; dr++)
      for (int dc = -2; dc <= 2; dc++) begin
        t5 += total[r+dr][c+dc];
        if (dr < -1 || dr > 1 || dc < -1 || dc > 1) continue;
        t3 += total[r+dr][c+dc];
        e3 += ecal[r+dr][c+dc];
        h3 += hcal[r+dr][c+dc];
        sat3 |= sat_total[r+dr][c+dc];
        esat3 |= sat_ecal[r+dr][c+dc];
        if (dc == 0) strip += ecal[r+dr][c];
      end

      // Build the object word
      if (cls == 0 && h3 * 128 > longint'(eg_hoe) * e3) continue;
      et = int'(((cls == 0 ? e3 : t3) + 64) >>> 7);
      if (et > 'hFFF || (cls == 0 ? esat3 : sat3)) et = 'hFFF;
      if (et == 0) continue;
      iso = isolated(cls, t5 - t3, rho, c);
      shape = cls == 0 && strip * 256 >= longint'(eg_shape) * e3;
      word = {7'h0, iso, shape, cls == 0 ? esat3 : sat3, 5'(r - 4), 5'(c - 4), 12'(et)};
      sensitive = iso != isolated(cls, t5 - t3, rho_before, c) ||
          iso != isolated(cls, t5 - t3, rho_after, c);
      candidates[cls]++;
      in_group[cls][r/3]++;
      list[cls].push_back({sensitive, word});
    end

    // Keep the twelve highest
    for (int cls = 0; cls < 2; cls++) begin
      for (int i = 1; i < list[cls].size(); i++)
      for (int j = i; j > 0 && ranks_above(list[cls][j][31:0], list[cls][j-1][31:0]); j--) begin
        bit [32:0] swap;
        swap = list[cls][j];
        list[cls][j] = list[cls][j-1];
        list[cls][j-1] = swap;
      end
      for (int i = 0; i < 12; i++) begin
        objects[cls][i] = i < list[cls].size() ? list[cls][i][31:0] : '0;
        if (i < list[cls].size() && list[cls][i][32]) iso_sensitive[cls]++;
      end
      for (int k = 0; k < 8; k++)
      if (in_group[cls][k] > group_most[cls]) group_most[cls] = in_group[cls][k];
    end
  endfunction
endclass
