// Jet reference and plateau census

typedef enum int {
  TiePhiEdge,
  TieEtaEdge,
  TieCore,
  TiePlaces
} l1c_tie_place_e;

class l1c_jet_ref;
  l1c_cluster_ref cluster;

  // Banked values: reset values in bank 0, the file's values in bank 1
  int bank = 0;
  int seed_threshold[2] = '{10, 10};
  int scale[2][28];

  // Result of the last evaluation
  bit [31:0] jets[12];
  int seeds;
  int dropped;

  // Top members of plateaus by place and outcome (0 lost, 1 seeded), whose 9x9 sum equals that
  // of an equal member, and those whose sums differ
  int ties[TiePlaces][2];
  int uneven_ties;

  function new(l1c_cluster_ref cluster);
    this.cluster = cluster;
    foreach (scale[b, j]) scale[b][j] = 256;
  endfunction

  // Take the file's jet threshold and scales from the model's write list
  function void take_config();
    int addr;
    int data;
    for (int i = 0; i < l1c_model_apb_count(); i++) begin
      void'(l1c_model_apb_get(i, addr, data));
      if (addr == 'h1000) seed_threshold[1] = data & 'hFF;
      if (addr >= 'h1100 && addr < 'h1100 + 4 * 28) scale[1][(addr-'h1100)/4] = data & 'h3FF;
    end
  endfunction

  function int value(int row, int column);
    if (row < 0 || row > 25 || column < 0 || column > 35) return 0;
    return cluster.total[row][column];
  endfunction

  function longint sum9(int row, int column);
    longint sum;
    sum = 0;
    for (int dr = -4; dr <= 4; dr++)
    for (int dc = -4; dc <= 4; dc++) sum += value(row + dr, column + dc);
    return sum;
  endfunction

  function bit saturated9(int row, int column);
    for (int dr = -4; dr <= 4; dr++)
    for (int dc = -4; dc <= 4; dc++) begin
      if (row + dr < 0 || row + dr > 25 || column + dc < 0 || column + dc > 35) continue;
      if (cluster.sat_total[row+dr][column+dc]) return 1;
    end
    return 0;
  endfunction

  // Jets of crossing index g, after cluster.use_bank for the crossing's bank
  function void evaluate(longint g, int bank_used);
    l1c_rho_row_t rho;
    bit [31:0] list[$];
    bank = bank_used;
    cluster.load(g);
    cluster.rho_of(g, rho);
    seeds = 0;
    dropped = 0;
    uneven_ties = 0;
    foreach (ties[p, o]) ties[p][o] = 0;

    for (int r = 4; r <= 21; r++)
    for (int c = 4; c <= 31; c++) begin
      int centre;
      bit seed;
      bit higher;
      bit equal_sum;
      bit has_equal;
      l1c_tie_place_e place;
      centre = value(r, c);
      if (centre < (seed_threshold[bank] > 0 ? seed_threshold[bank] : 1) * 128) continue;

      // Compare with the 80 neighbours under the global order
      seed = 1;
      higher = 0;
      has_equal = 0;
      equal_sum = 0;
      place = TieCore;
      for (int dr = -4; dr <= 4; dr++)
      for (int dc = -4; dc <= 4; dc++) begin
        int neighbour;
        bit upper;
        if (dr == 0 && dc == 0) continue;
        neighbour = value(r + dr, c + dc);
        upper = cluster.phi_key(r + dr) > cluster.phi_key(r) ||
            (cluster.phi_key(r + dr) == cluster.phi_key(r) &&
             cluster.eta_key(c + dc) > cluster.eta_key(c));
        if (upper ? neighbour >= centre : neighbour > centre) seed = 0;
        if (neighbour > centre) higher = 1;
        if (neighbour != centre) continue;
        has_equal = 1;
        if (sum9(r + dr, c + dc) == sum9(r, c)) equal_sum = 1;
        if (r + dr < 4 || r + dr > 21) place = TiePhiEdge;
        else if (place != TiePhiEdge && c + dc < 4) place = TieEtaEdge;
      end

      // Count the top members of plateaus
      if (has_equal && !higher) begin
        if (equal_sum) ties[place][seed]++;
        else uneven_ties++;
      end

      // Subtract pileup and scale
      if (seed) begin
        longint d;
        longint et;
        longint rho_sum;
        bit sat;
        seeds++;
        rho_sum = 0;
        for (int j = c - 4; j <= c + 4; j++) rho_sum += rho[j];
        d = 4 * sum9(r, c) - 9 * rho_sum;
        if (d < 0) d = 0;
        et  = (d * scale[bank][c-4] + 65536) >>> 17;
        sat = saturated9(r, c);
        if (et > 'hFFF || sat) et = 'hFFF;
        if (et == 0) dropped++;
        else list.push_back({9'h0, sat, 5'(r - 4), 5'(c - 4), 12'(et)});
      end
    end

    // Sort and keep the twelve highest
    for (int i = 1; i < list.size(); i++)
    for (int j = i; j > 0 && cluster.ranks_above(list[j], list[j-1]); j--) begin
      bit [31:0] swap;
      swap = list[j];
      list[j] = list[j-1];
      list[j-1] = swap;
    end
    for (int i = 0; i < 12; i++) jets[i] = i < list.size() ? list[i] : '0;
  endfunction
endclass
