/* Trigger algorithms */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "l1c_model_int.h"

/* CRC-32/BZIP2 */
static uint32_t crc_table[256];
static int crc_ready;

static void crc_init(void) {
  for (int i = 0; i < 256; i++) {
    uint32_t value = (uint32_t)i << 24;
    for (int bit = 0; bit < 8; bit++)
      value = (value & 0x80000000u) ? (value << 1) ^ 0x04C11DB7u : value << 1;
    crc_table[i] = value;
  }
  crc_ready = 1;
}

uint32_t l1c_crc32_bytes(const uint8_t *bytes, int count) {
  if (!crc_ready) crc_init();
  uint32_t crc = 0xFFFFFFFFu;
  for (int i = 0; i < count; i++)
    crc = (crc << 8) ^ crc_table[((crc >> 24) ^ bytes[i]) & 0xFF];
  return ~crc;
}

uint32_t l1c_crc32_words(const uint64_t *words, int count) {
  uint8_t bytes[8 * 16];
  for (int w = 0; w < count; w++)
    for (int b = 0; b < 8; b++) bytes[8 * w + b] = (uint8_t)(words[w] >> (56 - 8 * b));
  return l1c_crc32_bytes(bytes, 8 * count);
}

/* Fast-command code */
static int bit_of(int word, int bit) { return (word >> bit) & 1; }

int l1c_hamming_encode(int command) {
  int d0 = command & 1, d1 = (command >> 1) & 1, d2 = (command >> 2) & 1,
      d3 = (command >> 3) & 1;
  int p1 = d0 ^ d1 ^ d3, p2 = d0 ^ d2 ^ d3, p4 = d1 ^ d2 ^ d3;
  int word = p1 | p2 << 1 | d0 << 2 | p4 << 3 | d1 << 4 | d2 << 5 | d3 << 6;
  int parity = 0;
  for (int bit = 0; bit < 7; bit++) parity ^= bit_of(word, bit);
  return word | parity << 7;
}

int l1c_hamming_decode(int word, int *command) {
  int s1 = bit_of(word, 0) ^ bit_of(word, 2) ^ bit_of(word, 4) ^ bit_of(word, 6);
  int s2 = bit_of(word, 1) ^ bit_of(word, 2) ^ bit_of(word, 5) ^ bit_of(word, 6);
  int s4 = bit_of(word, 3) ^ bit_of(word, 4) ^ bit_of(word, 5) ^ bit_of(word, 6);
  int syndrome = s4 << 2 | s2 << 1 | s1;
  int parity = 0;
  for (int bit = 0; bit < 8; bit++) parity ^= bit_of(word, bit);
  int status = 0;
  if (parity) {
    if (syndrome) word ^= 1 << (syndrome - 1);
    status = 1;
  } else if (syndrome) {
    status = 2;
  }
  *command = bit_of(word, 2) | bit_of(word, 4) << 1 | bit_of(word, 5) << 2 |
             bit_of(word, 6) << 3;
  return status;
}

/* Energy-sum tables */
static const double pi = 3.14159265358979323846;

int l1c_cos_table(int phi) {
  return (int)round(1024.0 * cos((phi + 0.5) * 2.0 * pi / 72.0));
}

int l1c_sin_table(int phi) {
  return (int)round(1024.0 * sin((phi + 0.5) * 2.0 * pi / 72.0));
}

/* Bank decode */
void l1c_params_from_bank(const uint32_t *bank, l1c_params *params) {
  params->jet_seed_thr = bank[0] & 0xFF;
  params->pileup_thr = bank[1] & 0xFF;
  params->eg_seed_thr = bank[2] & 0xFF;
  params->tau_seed_thr = bank[3] & 0xFF;
  params->eg_hoe = bank[4] & 0xFF;
  params->eg_shape = bank[5] & 0xFF;
  params->eg_iso_thr = bank[6] & 0xFF;
  params->tau_iso_thr = bank[7] & 0xFF;
  params->sum_thr = bank[8] & 0xFF;
  params->ht_thr = bank[9] & 0xFFF;
  params->et_mask = bank[10] & 0x0FFFFFFF;
  params->ht_mask = bank[11] & 0x0FFFFFFF;
  for (int j = 0; j < L1C_CORE_COLS; j++) params->jet_scale[j] = bank[0x40 + j] & 0x3FF;
  for (int c = 0; c < L1C_COLS; c++)
    for (int w = 0; w < 4; w++) {
      params->cal[0][c][w] = bank[0x80 + 4 * c + w];
      params->cal[1][c][w] = bank[0x100 + 4 * c + w];
    }
  params->reject_mask[0] = bank[12];
  params->reject_mask[1] = bank[13];
  params->ceiling[0] = bank[14] & 0xFF;
  params->ceiling[1] = (bank[14] >> 8) & 0xFF;
}

/* Calibration */
static int calibrate(const uint32_t *table, int raw, int *saturated) {
  int breakpoint[4] = {0, (int)(table[3] & 0xFF), (int)((table[3] >> 8) & 0xFF),
                       (int)((table[3] >> 16) & 0xFF)};
  int offset[4] = {(int)(table[1] & 0xFFFF), (int)(table[1] >> 16),
                   (int)(table[2] & 0xFFFF), (int)(table[2] >> 16)};
  int segment = raw < breakpoint[1] ? 0 : raw < breakpoint[2] ? 1 : raw < breakpoint[3] ? 2 : 3;
  int slope = (int)((table[0] >> (8 * segment)) & 0xFF);
  int value = offset[segment] + slope * (raw - breakpoint[segment]);
  *saturated = raw == 255;
  if (value > 0xFFFF) {
    value = 0xFFFF;
    *saturated = 1;
  }
  return value;
}

/* Same segments in double precision, in LSB, so e/gamma ET has a reference free of integer steps */
static double calibrate_double(const uint32_t *table, int raw) {
  int breakpoint[4] = {0, (int)(table[3] & 0xFF), (int)((table[3] >> 8) & 0xFF),
                       (int)((table[3] >> 16) & 0xFF)};
  double offset[4] = {(table[1] & 0xFFFF) / 128.0, (table[1] >> 16) / 128.0,
                      (table[2] & 0xFFFF) / 128.0, (table[2] >> 16) / 128.0};
  int segment = raw < breakpoint[1] ? 0 : raw < breakpoint[2] ? 1 : raw < breakpoint[3] ? 2 : 3;
  double slope = ((table[0] >> (8 * segment)) & 0xFF) / 128.0;
  double value = offset[segment] + slope * (raw - breakpoint[segment]);
  return value > 0xFFFF / 128.0 ? 0xFFFF / 128.0 : value;
}

/* Per-crossing working state */
typedef struct {
  int e[L1C_ROWS][L1C_WIDE_COLS];
  int h[L1C_ROWS][L1C_WIDE_COLS];
  int t[L1C_ROWS][L1C_WIDE_COLS];
  uint8_t sat_e[L1C_ROWS][L1C_WIDE_COLS];
  uint8_t sat_t[L1C_ROWS][L1C_WIDE_COLS];
  double e_double[L1C_ROWS][L1C_WIDE_COLS];
  int64_t rho[L1C_WIDE_COLS];
  double rho_double[L1C_WIDE_COLS];
  int quadrant, side;
} work_state;

static int phi_key(const work_state *w, int row) {
  return ((18 * w->quadrant + row - 4) % 72 + 72) % 72;
}

static int eta_key(const work_state *w, int col) { return w->side ? col : 35 - col; }

static int seeds_at(const work_state *w, int values[L1C_ROWS][L1C_WIDE_COLS], int row,
                    int col, int radius, int threshold) {
  int value = values[row][col];
  int floor_value = (threshold == 0 ? 1 : threshold) * 128;
  if (value < floor_value) return 0;
  int row_key = phi_key(w, row), col_key = eta_key(w, col);
  for (int dr = -radius; dr <= radius; dr++)
    for (int dc = -radius; dc <= radius; dc++) {
      if (dr == 0 && dc == 0) continue;
      int r = row + dr, c = col + dc;
      int neighbour = (r >= 0 && r < L1C_ROWS && c >= 0 && c < L1C_WIDE_COLS) ? values[r][c] : 0;
      int neighbour_row_key = phi_key(w, r);
      int upper = neighbour_row_key > row_key ||
                  (neighbour_row_key == row_key && eta_key(w, c) > col_key);
      if (upper ? !(value > neighbour) : !(value >= neighbour)) return 0;
    }
  return 1;
}

typedef struct {
  int64_t t3, t5, t9, e3, h3, estrip;
  double e3_double;
  int sat9, sat3, esat3;
} window_sums;

static void sum_window(const work_state *w, int row, int col, window_sums *s) {
  memset(s, 0, sizeof(*s));
  for (int dr = -4; dr <= 4; dr++)
    for (int dc = -4; dc <= 4; dc++) {
      int r = row + dr, c = col + dc;
      if (r < 0 || r >= L1C_ROWS || c < 0 || c >= L1C_WIDE_COLS) continue;
      int adr = abs(dr), adc = abs(dc);
      s->t9 += w->t[r][c];
      s->sat9 |= w->sat_t[r][c];
      if (adr <= 2 && adc <= 2) s->t5 += w->t[r][c];
      if (adr <= 1 && adc <= 1) {
        s->t3 += w->t[r][c];
        s->e3 += w->e[r][c];
        s->e3_double += w->e_double[r][c];
        s->h3 += w->h[r][c];
        s->sat3 |= w->sat_t[r][c];
        s->esat3 |= w->sat_e[r][c];
        if (dc == 0) s->estrip += w->e[r][c];
      }
    }
}

static int64_t isolation(const work_state *w, const window_sums *s, int col) {
  int64_t ring = 5 * w->rho[col - 2] + 2 * w->rho[col - 1] + 2 * w->rho[col] +
                 2 * w->rho[col + 1] + 5 * w->rho[col + 2];
  int64_t value = 4 * (s->t5 - s->t3) - ring;
  return value < 0 ? 0 : value;
}

static int compare_objects(const void *a, const void *b) {
  const l1c_object *x = (const l1c_object *)a, *y = (const l1c_object *)b;
  if (x->et != y->et) return y->et - x->et;
  if (x->phi != y->phi) return x->phi - y->phi;
  return x->eta - y->eta;
}

static int keep_top(l1c_object *all, int count, l1c_object *top) {
  qsort(all, (size_t)count, sizeof(l1c_object), compare_objects);
  int kept = count < L1C_MAX_OBJECTS ? count : L1C_MAX_OBJECTS;
  memcpy(top, all, sizeof(l1c_object) * (size_t)kept);
  return kept;
}

static int64_t floor_shift(int64_t value, int shift) {
  int64_t divisor = (int64_t)1 << shift;
  int64_t quotient = value / divisor;
  if (value % divisor != 0 && value < 0) quotient--;
  return quotient;
}

/* The Energy sums section proves that no sum leaves its 24-bit field, so the model has no clamp.
 * A sum that does not fit means the model and the section disagree, and the model stops. */
int l1c_sum_word(const char *name, int64_t value, int is_signed, int saturated, uint32_t *word) {
  int64_t low = is_signed ? -0x800000 : 0, high = is_signed ? 0x7FFFFF : 0xFFFFFF;
  if (value < low || value > high) {
    fprintf(stderr,
            "l1c_model: ERROR: %s of %lld does not fit its 24-bit field (%lld to %lld), which the "
            "Energy sums section rules out\n",
            name, (long long)value, (long long)low, (long long)high);
    return -1;
  }
  *word = ((uint32_t)value & 0xFFFFFF) | (uint32_t)(saturated != 0) << 31;
  return 0;
}

static uint32_t sum_word_or_stop(const char *name, int64_t value, int is_signed, int saturated) {
  uint32_t word = 0;
  if (l1c_sum_word(name, value, is_signed, saturated, &word) < 0) exit(1);
  return word;
}

uint32_t l1c_object_word(const l1c_object *object) {
  return (uint32_t)object->et | (uint32_t)object->eta << 12 | (uint32_t)object->phi << 17 |
         (uint32_t)object->quality << 22;
}

void l1c_evaluate(const l1c_params *params, int quadrant, int side,
                  const uint16_t raw[L1C_ROWS][L1C_COLS], l1c_result *result) {
  l1c_evaluate_timing(params, quadrant, side, raw, NULL, result);
}

static int is_core(int r, int c) {
  return r >= L1C_CORE_ROW0 && r < L1C_CORE_ROW0 + L1C_CORE_ROWS && c >= L1C_CORE_COL0;
}

void l1c_evaluate_timing(const l1c_params *params, int quadrant, int side,
                         const uint16_t raw[L1C_ROWS][L1C_COLS],
                         const uint8_t timing[L1C_ROWS][L1C_COLS], l1c_result *result) {
  static work_state w;
  memset(&w, 0, sizeof(w));
  memset(result, 0, sizeof(*result));
  w.quadrant = quadrant;
  w.side = side;

  /* Calibrate towers */
  for (int r = 0; r < L1C_ROWS; r++)
    for (int c = 0; c < L1C_COLS; c++) {
      int sat[2], value[2];
      double e_double = calibrate_double(params->cal[0][c], raw[r][c] & 0xFF);
      for (int kind = 0; kind < 2; kind++) {
        int x = kind ? raw[r][c] >> 8 : raw[r][c] & 0xFF;
        value[kind] = calibrate(params->cal[kind][c], x, &sat[kind]);

        /* Reject an out-of-time deposit, never a saturated one */
        int flagged = timing && ((timing[r][c] >> kind) & 1);
        int rejected = flagged && ((params->reject_mask[kind] >> c) & 1) &&
                       x <= params->ceiling[kind] && !sat[kind];
        if (rejected) {
          value[kind] = 0;
          if (!kind) e_double = 0;
        }
        if (is_core(r, c)) {
          result->flagged[kind] += flagged;
          result->rejected[kind] += rejected;
        }
      }
      w.e[r][c] = value[0];
      w.h[r][c] = value[1];
      w.t[r][c] = w.e[r][c] + w.h[r][c];
      w.sat_e[r][c] = (uint8_t)sat[0];
      w.sat_t[r][c] = (uint8_t)(sat[0] | sat[1]);
      w.e_double[r][c] = e_double;
    }

  /* Estimate pileup per column */
  for (int c = 0; c < L1C_COLS; c++) {
    int64_t sum = 0;
    int count = 0;
    for (int r = L1C_CORE_ROW0; r < L1C_CORE_ROW0 + L1C_CORE_ROWS; r++)
      if (w.t[r][c] < params->pileup_thr * 128) {
        sum += w.t[r][c];
        count++;
      }
    if (count) {
      int64_t reciprocal = (((int64_t)1 << 23) + count) / (2 * count);
      w.rho[c] = (sum * reciprocal) >> 20;
      w.rho_double[c] = 4.0 * (double)sum / count;
    }
    result->rho[c] = w.rho[c];
  }

  /* Find seeds and build candidates */
  l1c_object jets[L1C_MAX_SEEDS], egs[L1C_MAX_SEEDS], taus[L1C_MAX_SEEDS];
  int jet_count = 0, eg_count = 0, tau_count = 0;
  int64_t ht = 0;
  int ht_saturated = 0;
  int slot_used[24] = {0};
  for (int r = L1C_CORE_ROW0; r < L1C_CORE_ROW0 + L1C_CORE_ROWS; r++)
    for (int c = L1C_CORE_COL0; c < L1C_CORE_COL0 + L1C_CORE_COLS; c++) {
      int jet_seed = seeds_at(&w, w.t, r, c, 4, params->jet_seed_thr);
      int eg_seed = seeds_at(&w, w.e, r, c, 1, params->eg_seed_thr);
      int tau_seed = seeds_at(&w, w.t, r, c, 1, params->tau_seed_thr);
      if (!jet_seed && !eg_seed && !tau_seed) continue;
      window_sums s;
      sum_window(&w, r, c, &s);
      int core_eta = c - L1C_CORE_COL0, core_phi = r - L1C_CORE_ROW0;

      if (jet_seed) {
        int k = result->seed_count[0]++;
        result->seed_row[0][k] = r;
        result->seed_col[0][k] = c;
        int block_row = r <= 8 ? 0 : r <= 13 ? 1 : r <= 18 ? 2 : 3;
        int slot = block_row * 6 + core_eta / 5;
        if (slot_used[slot]++) result->jet_slot_clash++;
        int64_t rho_sum = 0;
        double rho_sum_double = 0;
        for (int j = c - 4; j <= c + 4; j++) {
          rho_sum += w.rho[j];
          rho_sum_double += w.rho_double[j];
        }
        int64_t d = 4 * s.t9 - 9 * rho_sum;
        if (d < 0) d = 0;
        int scale = params->jet_scale[core_eta];
        int64_t et = (d * scale + 65536) >> 17;
        if (et > 0xFFF) et = 0xFFF;
        double d_double = 4.0 * (double)s.t9 - 9.0 * rho_sum_double;
        if (d_double < 0) d_double = 0;
        double et_double = d_double * scale / 131072.0;
        if (et_double > 4095.0) et_double = 4095.0;
        if (s.sat9) {
          et = 0xFFF;
          et_double = 4095.0;
        }
        result->jet_candidates++;
        if (et >= params->ht_thr && ((params->ht_mask >> core_eta) & 1)) {
          ht += et;
          ht_saturated |= s.sat9;
        }
        if (et > 0) {
          l1c_object *o = &jets[jet_count++];
          o->et = (int)et;
          o->eta = core_eta;
          o->phi = core_phi;
          o->quality = s.sat9;
          o->et_double = et_double;
        }
      }

      if (eg_seed) {
        int k = result->seed_count[1]++;
        result->seed_row[1][k] = r;
        result->seed_col[1][k] = c;
        if (!(s.h3 * 128 > (int64_t)params->eg_hoe * s.e3)) {
          int64_t et = (s.e3 + 64) >> 7;
          if (et > 0xFFF) et = 0xFFF;
          double et_double = s.e3_double;
          if (et_double > 4095.0) et_double = 4095.0;
          if (s.esat3) {
            et = 0xFFF;
            et_double = 4095.0;
          }
          int shape = s.estrip * 256 >= (int64_t)params->eg_shape * s.e3;
          int isolated = isolation(&w, &s, c) <= (int64_t)params->eg_iso_thr * 512;
          if (et > 0) {
            l1c_object *o = &egs[eg_count++];
            o->et = (int)et;
            o->eta = core_eta;
            o->phi = core_phi;
            o->quality = s.esat3 | shape << 1 | isolated << 2;
            o->et_double = et_double;
          }
        }
      }

      if (tau_seed) {
        int k = result->seed_count[2]++;
        result->seed_row[2][k] = r;
        result->seed_col[2][k] = c;
        int64_t et = (s.t3 + 64) >> 7;
        if (et > 0xFFF) et = 0xFFF;
        double et_double = (double)s.t3 / 128.0;
        if (et_double > 4095.0) et_double = 4095.0;
        if (s.sat3) {
          et = 0xFFF;
          et_double = 4095.0;
        }
        int isolated = isolation(&w, &s, c) <= (int64_t)params->tau_iso_thr * 512;
        if (et > 0) {
          l1c_object *o = &taus[tau_count++];
          o->et = (int)et;
          o->eta = core_eta;
          o->phi = core_phi;
          o->quality = s.sat3 | isolated << 2;
          o->et_double = et_double;
        }
      }
    }
  result->jet_count = keep_top(jets, jet_count, result->jet);
  result->eg_count = keep_top(egs, eg_count, result->eg);
  result->tau_count = keep_top(taus, tau_count, result->tau);

  /* Sum energies */
  int64_t total = 0, mex = 0, mey = 0;
  int tower_saturated = 0;
  for (int r = L1C_CORE_ROW0; r < L1C_CORE_ROW0 + L1C_CORE_ROWS; r++) {
    int64_t row_sum = 0;
    for (int c = L1C_CORE_COL0; c < L1C_CORE_COL0 + L1C_CORE_COLS; c++)
      if (w.t[r][c] >= params->sum_thr * 128 && ((params->et_mask >> (c - L1C_CORE_COL0)) & 1)) {
        row_sum += w.t[r][c];
        tower_saturated |= w.sat_t[r][c];
      }
    int phi = phi_key(&w, r);
    total += row_sum;
    mex -= (int64_t)l1c_cos_table(phi) * row_sum;
    mey -= (int64_t)l1c_sin_table(phi) * row_sum;
  }
  result->sum_word[0] = sum_word_or_stop("ET", (total + 64) >> 7, 0, tower_saturated);
  result->sum_word[1] = sum_word_or_stop("HT", ht, 0, ht_saturated);
  result->sum_word[2] = sum_word_or_stop("MEx", floor_shift(mex + 65536, 17), 1, tower_saturated);
  result->sum_word[3] = sum_word_or_stop("MEy", floor_shift(mey + 65536, 17), 1, tower_saturated);
}
