/* Scene generators */
#include <math.h>
#include <string.h>

#include "l1c_model_int.h"

static const char *const scene_names[L1C_SCENE_COUNT] = {
    "pileup", "jet", "egamma", "tau", "plateau", "saturated", "links", "readout", "reconfig",
    "dense", "sums"};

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

static void add_pileup(l1c_global_grid grid, const l1c_scene *scene, uint64_t *state) {
  for (int r = 0; r < L1C_ROWS; r++)
    for (int c = 0; c < L1C_COLS; c++) {
      double forward = c >= L1C_CORE_COL0 ? (c - L1C_CORE_COL0) / 27.0 : 0.0;
      deposit(grid, scene, r, c, poisson(state, 0.5 + 1.0 * forward),
              poisson(state, 0.4 + 1.2 * forward));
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

void l1c_scene_draw(const l1c_scene *scene, uint64_t seq, l1c_global_grid grid) {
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
