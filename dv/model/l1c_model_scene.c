/* Scene generators */
#include <math.h>
#include <string.h>

#include "l1c_model_int.h"

static const char *const scene_names[L1C_SCENE_COUNT] = {
    "pileup", "jet", "egamma", "tau", "plateau", "saturated", "links", "readout", "reconfig",
    "dense", "sums", "ties", "oot"};

int l1c_scene_by_name(const char *name) {
  for (int i = 0; i < L1C_SCENE_COUNT; i++)
    if (strcmp(name, scene_names[i]) == 0) return i;
  return -1;
}

const char *l1c_scene_name(int scene) { return scene_names[scene]; }

/* splitmix64 (Steele, Lea and Flood), the only generator of the model */
uint64_t l1c_splitmix64(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static double uniform(uint64_t *state) {
  return (double)(l1c_splitmix64(state) >> 11) * (1.0 / 9007199254740992.0);
}

static int poisson(uint64_t *state, double mean) {
  double limit = exp(-mean), product = uniform(state);
  int count = 0;
  while (product > limit) {
    product *= uniform(state);
    count++;
  }
  return count;
}

static double exponential(uint64_t *state, double mean) {
  return -mean * log(1.0 - uniform(state));
}

/* Coordinates */
int l1c_global_phi(int quadrant, int row) { return ((18 * quadrant + row - 4) % 72 + 72) % 72; }

int l1c_global_eta(int side, int col) { return side ? col + 24 : 31 - col; }

void l1c_chip_view(const l1c_global_grid grid, int quadrant, int side,
                   uint16_t raw[L1C_ROWS][L1C_COLS]) {
  for (int r = 0; r < L1C_ROWS; r++)
    for (int c = 0; c < L1C_COLS; c++)
      raw[r][c] = grid[l1c_global_phi(quadrant, r)][l1c_global_eta(side, c)];
}

void l1c_chip_timing(const l1c_timing_grid timing, int quadrant, int side,
                     uint8_t bits[L1C_ROWS][L1C_COLS]) {
  for (int r = 0; r < L1C_ROWS; r++)
    for (int c = 0; c < L1C_COLS; c++)
      bits[r][c] = timing[l1c_global_phi(quadrant, r)][l1c_global_eta(side, c)];
}

/* Adds ECAL and HCAL in LSB to a tower given in chip coordinates */
static void deposit(l1c_global_grid grid, const l1c_scene *scene, int row, int col, double ecal,
                    double hcal) {
  int eta = l1c_global_eta(scene->side, col);
  if (eta < 0 || eta >= L1C_GLOBAL_ETA) return;
  uint16_t *tower = &grid[l1c_global_phi(scene->quadrant, row)][eta];
  int e = (*tower & 0xFF) + (int)lround(ecal);
  int h = (*tower >> 8) + (int)lround(hcal);
  if (e > 255) e = 255;
  if (h > 255) h = 255;
  *tower = (uint16_t)(e | h << 8);
}

static double pileup_mean(int kind, int col) {
  double forward = col >= L1C_CORE_COL0 ? (col - L1C_CORE_COL0) / 27.0 : 0.0;
  return kind ? 0.4 + 1.2 * forward : 0.5 + 1.0 * forward;
}

static void add_pileup(l1c_global_grid grid, const l1c_scene *scene, uint64_t *state) {
  for (int r = 0; r < L1C_ROWS; r++)
    for (int c = 0; c < L1C_COLS; c++)
      deposit(grid, scene, r, c, poisson(state, pileup_mean(0, c)), poisson(state, pileup_mean(1, c)));
}

/* Pileup of the previous and next crossings on every tower of the view, half of the out-of-time
 * mean each. Each deposit gets its timing bit when its out-of-time part exceeds its in-time part. The draws come from a stream of
 * their own, so the in-time towers equal those of the pileup scene with the same seed. */
static void add_out_of_time(l1c_global_grid grid, l1c_timing_grid timing, const l1c_scene *scene,
                            uint64_t seq) {
  uint64_t state = scene->seed ^ (seq * 0xD1B54A32D192ED03ull) ^ 0x6F6F742070696C65ull;
  l1c_splitmix64(&state);
  double scale = scene->oot_mean / 200.0;
  for (int r = 0; r < L1C_ROWS; r++)
    for (int c = 0; c < L1C_COLS; c++) {
      int extra[2];
      for (int kind = 0; kind < 2; kind++)
        extra[kind] = poisson(&state, scale * pileup_mean(kind, c)) +
                      poisson(&state, scale * pileup_mean(kind, c));
      int eta = l1c_global_eta(scene->side, c);
      if (eta < 0 || eta >= L1C_GLOBAL_ETA) continue;
      int phi = l1c_global_phi(scene->quadrant, r);
      uint16_t *tower = &grid[phi][eta];
      int in_time[2] = {*tower & 0xFF, *tower >> 8};
      uint8_t bits = 0;
      for (int kind = 0; kind < 2; kind++) {
        if (extra[kind] > in_time[kind]) bits |= (uint8_t)(1u << kind);
        in_time[kind] += extra[kind];
        if (in_time[kind] > 255) in_time[kind] = 255;
      }
      *tower = (uint16_t)(in_time[0] | in_time[1] << 8);
      if (timing) timing[phi][eta] = bits;
    }
}

static void add_jet(l1c_global_grid grid, const l1c_scene *scene, uint64_t *state, int row,
                    int col, double et_gev, int exact) {
  double sigma = exact ? 1.1 : 0.9 + 0.5 * uniform(state);
  double ecal_fraction = exact ? 0.4 : 0.25 + 0.35 * uniform(state);
  double weight[9][9], total = 0;
  for (int dr = -4; dr <= 4; dr++)
    for (int dc = -4; dc <= 4; dc++) {
      double w = exp(-(dr * dr + dc * dc) / (2.0 * sigma * sigma));
      if (!exact) w *= 0.85 + 0.3 * uniform(state);
      weight[dr + 4][dc + 4] = w;
      total += w;
    }
  double lsb = 2.0 * et_gev;
  for (int dr = -4; dr <= 4; dr++)
    for (int dc = -4; dc <= 4; dc++) {
      double tower = lsb * weight[dr + 4][dc + 4] / total;
      deposit(grid, scene, row + dr, col + dc, tower * ecal_fraction, tower * (1 - ecal_fraction));
    }
}

static void add_egamma(l1c_global_grid grid, const l1c_scene *scene, uint64_t *state, int row,
                       int col, double et_gev, int exact) {
  static const double shape[3][3] = {{0.005, 0.07, 0.005}, {0.02, 0.78, 0.02}, {0.005, 0.07, 0.005}};
  double lsb = 2.0 * et_gev;
  double leak = exact ? 0.02 : 0.04 * uniform(state);
  for (int dr = -1; dr <= 1; dr++)
    for (int dc = -1; dc <= 1; dc++) {
      double fraction = shape[dr + 1][dc + 1];
      deposit(grid, scene, row + dr, col + dc, lsb * fraction,
              dr == 0 && dc == 0 ? lsb * leak : 0.0);
    }
}

static void add_tau(l1c_global_grid grid, const l1c_scene *scene, uint64_t *state, int row,
                    int col, double et_gev, int exact) {
  double lsb = 2.0 * et_gev;
  double ecal_fraction = exact ? 0.35 : 0.2 + 0.3 * uniform(state);
  int second = exact ? 1 : (int)(l1c_splitmix64(state) % 8);
  static const int offset[8][2] = {{0, 1}, {1, 0}, {0, -1}, {-1, 0}, {1, 1}, {-1, -1}, {1, -1}, {-1, 1}};
  deposit(grid, scene, row, col, 0.7 * lsb * ecal_fraction, 0.7 * lsb * (1 - ecal_fraction));
  deposit(grid, scene, row + offset[second][0], col + offset[second][1], 0.22 * lsb * ecal_fraction,
          0.22 * lsb * (1 - ecal_fraction));
  for (int dr = -1; dr <= 1; dr++)
    for (int dc = -1; dc <= 1; dc++)
      if (dr || dc) deposit(grid, scene, row + dr, col + dc, 0.0, 0.01 * lsb);
}

typedef void (*object_adder)(l1c_global_grid, const l1c_scene *, uint64_t *, int, int, double, int);

static void add_random(l1c_global_grid grid, const l1c_scene *scene, uint64_t *state,
                       object_adder adder, int count, double floor_gev, double mean_gev) {
  for (int i = 0; i < count; i++) {
    int row = 2 + (int)(l1c_splitmix64(state) % 22);
    int col = 2 + (int)(l1c_splitmix64(state) % 30);
    double et = floor_gev + exponential(state, mean_gev);
    if (et > 400) et = 400;
    adder(grid, scene, state, row, col, et, 0);
  }
}

/* Equal-tower plateaus, 60 LSB ECAL and 6 LSB HCAL, so every class sees them */
#define PLATEAU_VARIANTS 8

static void plateau_tower(l1c_global_grid grid, int phi, int eta) {
  grid[((phi % 72) + 72) % 72][eta] = (uint16_t)(60 | 6 << 8);
}

static void chip_tower(l1c_global_grid grid, const l1c_scene *scene, int row, int col) {
  plateau_tower(grid, l1c_global_phi(scene->quadrant, row), l1c_global_eta(scene->side, col));
}

static void add_plateau(l1c_global_grid grid, const l1c_scene *scene, int variant) {
  switch (variant) {
    case 0:
      for (int r = 21; r <= 22; r++)
        for (int c = 12; c <= 13; c++) chip_tower(grid, scene, r, c);
      break;
    case 1:
      for (int r = 3; r <= 4; r++)
        for (int c = 20; c <= 21; c++) chip_tower(grid, scene, r, c);
      break;
    case 2:
      for (int r = 10; r <= 11; r++)
        for (int c = 3; c <= 4; c++) chip_tower(grid, scene, r, c);
      break;
    case 3:
      for (int c = 16; c <= 17; c++) {
        plateau_tower(grid, 71, l1c_global_eta(scene->side, c));
        plateau_tower(grid, 0, l1c_global_eta(scene->side, c));
      }
      break;
    case 4:
      chip_tower(grid, scene, 19, 9);
      chip_tower(grid, scene, 23, 9);
      break;
    case 5:
      chip_tower(grid, scene, 12, 10);
      chip_tower(grid, scene, 12, 15);
      break;
    case 6:
      chip_tower(grid, scene, 10, 12);
      chip_tower(grid, scene, 9, 13);
      chip_tower(grid, scene, 10, 14);
      break;
    default:
      for (int r = 12; r <= 14; r++)
        for (int c = 15; c <= 17; c++) chip_tower(grid, scene, r, c);
      break;
  }
}

/* Seed lattice of one row group: two seeds per 3 x 2 bin, on the group's first and last rows.
 * A row shift of 2 puts them on the first and last centre rows of one window beat instead, which
 * fills all 28 candidate slots of that beat. */
static void add_dense_group(l1c_global_grid grid, const l1c_scene *scene, uint64_t *state,
                            int group, int bins, int vetoed, int row_shift) {
  int top_switch = (int)(l1c_splitmix64(state) % 15);
  int bottom_switch = (int)(l1c_splitmix64(state) % 15);
  for (int bin = 0; bin < bins; bin++)
    for (int member = 0; member < 2; member++) {
      /* Move a row's seeds to the right bin column only from one bin on, to keep them two apart */
      int row = 3 * group + row_shift + 2 * member;
      int col = L1C_CORE_COL0 + 2 * bin + (bin >= (member ? bottom_switch : top_switch));
      double ecal = 100 + (double)(l1c_splitmix64(state) % 8), hcal = 0;
      if (vetoed && member == 0) {
        ecal = 150 + (double)(l1c_splitmix64(state) % 50);
        hcal = ecal;
      }
      deposit(grid, scene, row, col, ecal, hcal);

      /* Spread a third of the seeds in eta, which fails the shower shape */
      if (l1c_splitmix64(state) % 3 == 0) {
        int side = l1c_splitmix64(state) % 2 ? 1 : -1;
        deposit(grid, scene, row, col + side, 0.3 * ecal, 0.0);
      }
    }
}

static void add_dense(l1c_global_grid grid, const l1c_scene *scene, uint64_t *state,
                      uint64_t seq) {
  int variant = seq % 16 == 15 ? 3 : seq % 16 == 14 ? 4 : (int)(seq % 16 % 3);
  int group = 2 + (int)(l1c_splitmix64(state) % 5);
  if (variant != 3) add_pileup(grid, scene, state);
  switch (variant) {
    case 0:
      add_dense_group(grid, scene, state, group, 14, 0, 0);
      break;
    case 1:
      for (int g = 1; g <= 7; g += 2) add_dense_group(grid, scene, state, g, 14, 0, 0);
      break;
    case 2:
      for (int g = 2; g <= 6; g += 2) add_dense_group(grid, scene, state, g, 14, 1, 0);
      break;
    case 4:
      /* Chip rows 3 (group - 1) + 2 and 3 (group - 1) + 4 stay in the core for groups 2 to 6 */
      add_dense_group(grid, scene, state, group - 1, 14, 0, 2);
      break;
    default:
      add_dense_group(grid, scene, state, group, 5, 1, 0);
      break;
  }
}

/* Energy-sum deposits, variant seq mod SUMS_VARIANTS, at fixed chip positions */
#define SUMS_VARIANTS 12

/* Find ECAL values a and b for two rows so that a t_a + b t_b = 512 mod 1024, which puts the
 * missing-energy value exactly half way between two output steps */
static int half_step_pair(const l1c_scene *scene, int sine, int row_a, int row_b, int *a,
                          int *b) {
  int phi_a = l1c_global_phi(scene->quadrant, row_a);
  int phi_b = l1c_global_phi(scene->quadrant, row_b);
  int t_a = sine ? l1c_sin_table(phi_a) : l1c_cos_table(phi_a);
  int t_b = sine ? l1c_sin_table(phi_b) : l1c_cos_table(phi_b);
  for (*a = 12; *a <= 200; (*a)++)
    for (*b = 12; *b <= 200; (*b)++)
      if ((((*a) * t_a + (*b) * t_b) % 1024 + 1024) % 1024 == 512) return 1;
  return 0;
}

static void add_sums(l1c_global_grid grid, const l1c_scene *scene, uint64_t seq) {
  int variant = (int)(seq % SUMS_VARIANTS);
  int a, b;
  switch (variant) {
    case 0:
      break;
    case 1:
      /* One tower, walking over every core row */
      deposit(grid, scene, L1C_CORE_ROW0 + (int)(seq / SUMS_VARIANTS % L1C_CORE_ROWS), 10, 40, 10);
      break;
    case 2:
      /* Towers just under and exactly at SUM_THR 4 */
      for (int c = 5; c <= 14; c++) deposit(grid, scene, 8, c, 3, 0);
      for (int c = 16; c <= 25; c++) deposit(grid, scene, 8, c, 2, 2);
      break;
    case 3:
      /* Jet in a column left out of ET_MASK, one kept */
      deposit(grid, scene, 12, 9, 100, 0);
      deposit(grid, scene, 15, 22, 60, 20);
      break;
    case 4:
      deposit(grid, scene, 13, 16, 255, 30);
      deposit(grid, scene, 5, 26, 30, 30);
      break;
    case 5:
      /* Saturated tower outside ET_MASK, its jet inside HT_MASK */
      deposit(grid, scene, 6, 24, 20, 255);
      deposit(grid, scene, 17, 12, 50, 0);
      break;
    case 6:
      /* Saturated tower inside ET_MASK, its jet outside HT_MASK */
      deposit(grid, scene, 19, 18, 255, 0);
      deposit(grid, scene, 7, 8, 35, 15);
      break;
    case 7:
      /* Single-tower jets of ET 24 and 25 around HT_THR 25 */
      deposit(grid, scene, 6, 8, 24, 0);
      deposit(grid, scene, 16, 26, 20, 5);
      deposit(grid, scene, 11, 17, 40, 0);
      break;
    case 8:
      if (half_step_pair(scene, 0, 5, 17, &a, &b)) {
        deposit(grid, scene, 5, 12, a, 0);
        deposit(grid, scene, 17, 20, b, 0);
      }
      break;
    case 9:
      if (half_step_pair(scene, 1, 5, 17, &a, &b)) {
        deposit(grid, scene, 5, 12, a, 0);
        deposit(grid, scene, 17, 20, b, 0);
      }
      break;
    case 10:
      /* Largest unsaturated core */
      for (int r = L1C_CORE_ROW0; r < L1C_CORE_ROW0 + L1C_CORE_ROWS; r++)
        for (int c = L1C_CORE_COL0; c < L1C_CORE_COL0 + L1C_CORE_COLS; c++)
          deposit(grid, scene, r, c, 200, 54);
      break;
    default:
      for (int r = L1C_CORE_ROW0; r < L1C_CORE_ROW0 + L1C_CORE_ROWS; r++)
        for (int c = L1C_CORE_COL0; c < L1C_CORE_COL0 + L1C_CORE_COLS; c++)
          deposit(grid, scene, r, c, 255, 255);
      break;
  }
}

/* Tie scene: plateaus whose members also have equal 9 x 9 sums, on every chip of the calorimeter.
 * Every structure keeps at least five towers from the others, so no window sees two of them. */
#define TIES_VARIANTS 8

typedef struct {
  int quadrant, side;
  int row_min, row_max, col_min, col_max;
} tie_area;

static int below(uint64_t *state, int count) { return (int)(l1c_splitmix64(state) % (uint64_t)count); }

static uint16_t *tie_tower(l1c_global_grid grid, const tie_area *area, int row, int col) {
  int eta = l1c_global_eta(area->side, col);
  if (row < area->row_min || row > area->row_max || col < area->col_min || col > area->col_max ||
      eta < 0 || eta >= L1C_GLOBAL_ETA)
    return NULL;
  return &grid[l1c_global_phi(area->quadrant, row)][eta];
}

static int tie_member(const int members[][2], int count, int row, int col) {
  for (int i = 0; i < count; i++)
    if (members[i][0] == row && members[i][1] == col) return 1;
  return 0;
}

/* Put the members at the peak value and shoulders around the first member, each mirrored through
 * the centre of the structure, so that the 9 x 9 sums of mirrored members are equal */
static void add_tie_structure(l1c_global_grid grid, const tie_area *area, uint64_t *state,
                              const int members[][2], int count, int mirrored) {
  int ecal = 24 + below(state, 97);
  int hcal = below(state, ecal / 6 + 1);
  int centre_row = members[0][0] + members[count - 1][0];
  int centre_col = members[0][1] + members[count - 1][1];
  for (int i = 0; i < count; i++) {
    uint16_t *tower = tie_tower(grid, area, members[i][0], members[i][1]);
    if (tower) *tower = (uint16_t)(ecal | hcal << 8);
  }

  int shoulders = 2 + below(state, 4);
  for (int k = 0; k < shoulders; k++) {
    int dr = below(state, 5) - 2, dc = below(state, 5) - 2;
    int row = members[0][0] + dr, col = members[0][1] + dc;
    int mirror_row = centre_row - row, mirror_col = centre_col - col;
    int shoulder = ecal / 4 + below(state, ecal / 2), shoulder_hcal = below(state, hcal + 1);
    uint16_t *tower = tie_tower(grid, area, row, col);
    uint16_t *mirror = mirrored ? tie_tower(grid, area, mirror_row, mirror_col) : NULL;
    if (!tower || tie_member(members, count, row, col) || *tower) continue;
    if (mirrored && (!mirror || tie_member(members, count, mirror_row, mirror_col) || *mirror))
      continue;
    *tower = (uint16_t)(shoulder | shoulder_hcal << 8);
    if (mirror) *mirror = *tower;
  }
}

/* A pair across the phi edge between chip rows 21 and 22 */
static void add_phi_edge_tie(l1c_global_grid grid, uint64_t *state, int quadrant, int side) {
  tie_area area = {quadrant, side, 20, 23, 8, 31};
  int offset = below(state, 2) ? 0 : below(state, 9) - 4;
  int col = 9 + below(state, 22);
  if (col + offset < 9 || col + offset > 30) offset = -offset;
  int members[2][2] = {{21, col}, {22, col + offset}};
  add_tie_structure(grid, &area, state, members, 2, 1);
}

/* A pair across eta = 0, between chip columns 3 and 4 of the side 1 chip */
static void add_eta_edge_tie(l1c_global_grid grid, uint64_t *state, int quadrant) {
  tie_area area = {quadrant, 1, 9, 16, 2, 5};
  int offset = below(state, 2) ? 0 : below(state, 6) - 3;
  int row = 10 + below(state, 6);
  if (row + offset < 10 || row + offset > 15) offset = -offset;
  int members[2][2] = {{row, 3}, {row + offset, 4}};
  add_tie_structure(grid, &area, state, members, 2, 1);
}

/* A structure inside the core, by variant */
static void add_core_tie(l1c_global_grid grid, uint64_t *state, int quadrant, int side) {
  static const int offsets[7][3][2] = {
      {{0, 0}, {1, 0}},         {{0, 0}, {0, 1}},         {{0, 0}, {1, 1}},
      {{0, 0}, {4, 4}},         {{0, 0}, {1, 5}},         {{0, 0}, {2, 2}, {4, 4}},
      {{0, 0}, {1, 0}}};
  tie_area area = {quadrant, side, 9, 16, 9, 31};
  int variant = below(state, 7), flip = below(state, 2) ? 1 : -1;
  int count = variant == 5 ? 3 : 2;
  int members[3][2];
  for (int attempt = 0; attempt < 64; attempt++) {
    int row = 10 + below(state, 6), col = 10 + below(state, 21), inside = 1;
    if (variant == 6) row = 13 + below(state, 2);
    for (int i = 0; i < count; i++) {
      members[i][0] = row + offsets[variant][i][0];
      members[i][1] = col + flip * offsets[variant][i][1];
      if (members[i][0] > 15 || members[i][1] < 10 || members[i][1] > 30) inside = 0;
    }
    if (inside) break;
    if (attempt == 63) return;
  }
  if (variant == 5) {
    /* Mirror through the middle member, which is the centre of the outer two */
    int outer[2][2] = {{members[0][0], members[0][1]}, {members[2][0], members[2][1]}};
    add_tie_structure(grid, &area, state, outer, 2, 1);
    uint16_t *middle = tie_tower(grid, &area, members[1][0], members[1][1]);
    uint16_t *first = tie_tower(grid, &area, members[0][0], members[0][1]);
    if (middle && first) *middle = *first;
    return;
  }
  add_tie_structure(grid, &area, state, members, count, variant != 6);
  if (variant == 6) {
    /* Towers four rows below the lower member, outside the upper member's window */
    uint16_t *first = tie_tower(grid, &area, members[0][0], members[0][1]);
    for (int dc = -1; dc <= 1; dc++) {
      uint16_t *tower = tie_tower(grid, &area, members[0][0] - 4, members[0][1] + dc);
      if (tower && first && below(state, 2)) *tower = (uint16_t)((*first & 0xFF) / 2 | (*first >> 8) << 8);
    }
  }
}

/* Pileup density above a seed's 9 x 9 sum: a low seed whose ET subtracts to zero, and a kept one */
static void add_subtraction(l1c_global_grid grid, uint64_t *state, int quadrant, int side) {
  tie_area area = {quadrant, side, 4, 21, 9, 31};
  int row = 10 + below(state, 6), col = 10 + below(state, 20);
  int total = 10 + below(state, 5);
  uint16_t *seed = tie_tower(grid, &area, row, col);
  if (seed) *seed = (uint16_t)((total - 2) | 2 << 8);
  int rows[4] = {4, 5, 20, 21};
  for (int i = 0; i < 4; i++)
    for (int dc = 0; dc <= 1; dc++) {
      uint16_t *tower = tie_tower(grid, &area, rows[i], col + dc);
      if (tower) *tower = (uint16_t)(3 | 2 << 8);
    }
  int kept_col = col + 5 <= 30 ? col + 5 : col - 5;
  int kept = 30 + below(state, 40);
  uint16_t *other = tie_tower(grid, &area, 10 + below(state, 6), kept_col);
  if (other) *other = (uint16_t)((kept - kept / 4) | (kept / 4) << 8);
}

static void add_ties(l1c_global_grid grid, uint64_t *state, uint64_t seq) {
  for (int q = 0; q < 4; q++)
    for (int s = 0; s < 2; s++) {
      if (seq % TIES_VARIANTS == TIES_VARIANTS - 1) {
        add_subtraction(grid, state, q, s);
        continue;
      }
      add_phi_edge_tie(grid, state, q, s);
      add_core_tie(grid, state, q, s);
      if (s == 1) add_eta_edge_tie(grid, state, q);
    }
}

static void draw_in_time(const l1c_scene *scene, uint64_t seq, l1c_global_grid grid) {
  memset(grid, 0, sizeof(l1c_global_grid));
  uint64_t state = scene->seed ^ (seq * 0xD1B54A32D192ED03ull);
  l1c_splitmix64(&state);
  int hand = scene->eta >= 0 && scene->phi >= 0 && scene->et_gev >= 0;
  int hand_row = scene->phi + L1C_CORE_ROW0, hand_col = scene->eta + L1C_CORE_COL0;

  switch (scene->scene) {
    case L1C_SCENE_SATURATED:
      for (int p = 0; p < L1C_GLOBAL_PHI; p++)
        for (int e = 0; e < L1C_GLOBAL_ETA; e++) grid[p][e] = 0xFFFF;
      return;
    case L1C_SCENE_PLATEAU:
      add_plateau(grid, scene, (int)(seq % PLATEAU_VARIANTS));
      return;
    case L1C_SCENE_DENSE:
      add_dense(grid, scene, &state, seq);
      return;
    case L1C_SCENE_SUMS:
      add_sums(grid, scene, seq);
      return;
    case L1C_SCENE_TIES:
      add_ties(grid, &state, seq);
      return;
    case L1C_SCENE_JET:
      if (hand) {
        add_jet(grid, scene, &state, hand_row, hand_col, scene->et_gev, 1);
        return;
      }
      add_pileup(grid, scene, &state);
      add_random(grid, scene, &state, add_jet, 1 + poisson(&state, 1.0), 30, 60);
      return;
    case L1C_SCENE_EGAMMA:
      if (hand) {
        add_egamma(grid, scene, &state, hand_row, hand_col, scene->et_gev, 1);
        return;
      }
      add_pileup(grid, scene, &state);
      add_random(grid, scene, &state, add_egamma, 1 + poisson(&state, 1.0), 10, 25);
      return;
    case L1C_SCENE_TAU:
      if (hand) {
        add_tau(grid, scene, &state, hand_row, hand_col, scene->et_gev, 1);
        return;
      }
      add_pileup(grid, scene, &state);
      add_random(grid, scene, &state, add_tau, 1 + poisson(&state, 0.7), 15, 20);
      return;
    default:
      add_pileup(grid, scene, &state);
      add_random(grid, scene, &state, add_jet, poisson(&state, 1.5), 20, 40);
      add_random(grid, scene, &state, add_egamma, poisson(&state, 0.8), 10, 20);
      add_random(grid, scene, &state, add_tau, poisson(&state, 0.5), 15, 20);
      if (hand) add_jet(grid, scene, &state, hand_row, hand_col, scene->et_gev, 1);
      return;
  }
}

void l1c_scene_draw(const l1c_scene *scene, uint64_t seq, l1c_global_grid grid) {
  l1c_scene_draw_timing(scene, seq, grid, NULL, NULL);
}

/* Draws the towers and their timing bits. in_time, when given, receives the towers without
 * their out-of-time deposits. */
void l1c_scene_draw_timing(const l1c_scene *scene, uint64_t seq, l1c_global_grid grid,
                           l1c_timing_grid timing, l1c_global_grid in_time) {
  draw_in_time(scene, seq, grid);
  if (timing) memset(timing, 0, sizeof(l1c_timing_grid));
  if (in_time) memcpy(in_time, grid, sizeof(l1c_global_grid));
  if (scene->scene == L1C_SCENE_OOT) add_out_of_time(grid, timing, scene, seq);
}
