/* Cassis-L1CT model internals */
#ifndef L1C_MODEL_INT_H
#define L1C_MODEL_INT_H

#include <stdint.h>
#include <stdio.h>

/* Geometry */
#define L1C_ROWS 26
#define L1C_COLS 32
#define L1C_WIDE_COLS 36
#define L1C_CORE_ROW0 4
#define L1C_CORE_ROWS 18
#define L1C_CORE_COL0 4
#define L1C_CORE_COLS 28
#define L1C_TOWER_LANES 24
#define L1C_TIMING_LANES 3
#define L1C_LANES 27
#define L1C_LANE_BITS 0x7FFFFFFu
#define L1C_LANE_MASK_RESET 0x07000000u
#define L1C_FRAME_WORDS 10
#define L1C_OUT_LANES 3
#define L1C_MAX_OBJECTS 12
#define L1C_GLOBAL_PHI 72
#define L1C_GLOBAL_ETA 56

/* Register map */
#define L1C_BANK_BASE 0x1000
#define L1C_BANK_WORDS 384
#define L1C_MIRROR_OFFSET 0x2000

enum l1c_reg_kind {
  L1C_REG_RO,
  L1C_REG_RW,
  L1C_REG_CONTROL,
  L1C_REG_SWITCH,
  L1C_REG_COUNTER,
  L1C_REG_BANKED
};

typedef struct {
  const char *name;
  int addr;
  int count_outer;
  int stride_outer;
  int count_inner;
  int stride_inner;
  uint32_t mask;
  uint32_t reset;
  int kind;
} l1c_reg_def;

extern const l1c_reg_def l1c_regs[];
extern const int l1c_reg_count;

/* Global registers, by index into l1c_global */
enum {
  L1C_G_REGION,
  L1C_G_ORBIT,
  L1C_G_LANE_MASK,
  L1C_G_LOCK,
  L1C_G_FC,
  L1C_G_L1A_LATENCY,
  L1C_G_WINDOW,
  L1C_G_BUSY,
  L1C_G_CONTROL,
  L1C_G_COUNT
};

typedef struct {
  uint32_t global[L1C_G_COUNT];
  uint32_t bank[L1C_BANK_WORDS];
} l1c_config;

typedef struct {
  int jet_seed_thr, pileup_thr, eg_seed_thr, tau_seed_thr;
  int eg_hoe, eg_shape, eg_iso_thr, tau_iso_thr;
  int sum_thr, ht_thr;
  uint32_t et_mask, ht_mask;
  int jet_scale[L1C_CORE_COLS];
  uint32_t cal[2][L1C_COLS][4];
  uint32_t reject_mask[2];
  int ceiling[2];
} l1c_params;

/* Timing bits of a tower */
#define L1C_TIMING_ECAL 1u
#define L1C_TIMING_HCAL 2u

/* Algorithm results */
typedef struct {
  int et;
  int eta;
  int phi;
  int quality;
  double et_double;
} l1c_object;

#define L1C_MAX_SEEDS 512

typedef struct {
  l1c_object jet[L1C_MAX_OBJECTS], eg[L1C_MAX_OBJECTS], tau[L1C_MAX_OBJECTS];
  int jet_count, eg_count, tau_count;
  int jet_candidates;
  uint32_t sum_word[4];
  /* seeds in chip coordinates, class 0 jet, 1 e/gamma, 2 tau */
  int seed_count[3];
  int seed_row[3][L1C_MAX_SEEDS];
  int seed_col[3][L1C_MAX_SEEDS];
  int jet_slot_clash;
  /* core deposits with a timing bit and those rejected, index 0 ECAL, 1 HCAL */
  int flagged[2], rejected[2];
  int64_t rho[L1C_COLS];
} l1c_result;

/* Algorithms */
void l1c_params_from_bank(const uint32_t *bank, l1c_params *params);
void l1c_evaluate(const l1c_params *params, int quadrant, int side,
                  const uint16_t raw[L1C_ROWS][L1C_COLS], l1c_result *result);
void l1c_evaluate_timing(const l1c_params *params, int quadrant, int side,
                         const uint16_t raw[L1C_ROWS][L1C_COLS],
                         const uint8_t timing[L1C_ROWS][L1C_COLS], l1c_result *result);
int l1c_lane_missing_bit(int lane);
uint32_t l1c_object_word(const l1c_object *object);
int l1c_sum_word(const char *name, int64_t value, int is_signed, int saturated, uint32_t *word);
uint32_t l1c_crc32_bytes(const uint8_t *bytes, int count);
uint32_t l1c_crc32_words(const uint64_t *words, int count);
int l1c_cos_table(int phi);
int l1c_sin_table(int phi);
int l1c_hamming_encode(int command);
int l1c_hamming_decode(int word, int *command);

/* Configuration */
void l1c_config_reset(l1c_config *config);
int l1c_config_load(const char *path, l1c_config *config);
int l1c_config_writes(const l1c_config *config, int banked_only, int *addr,
                      int *data, int max);
const l1c_reg_def *l1c_reg_find(int addr, int *bank_index);
int l1c_global_index(int addr);
uint32_t l1c_reg_mask(int addr);

/* Scenes */
enum {
  L1C_SCENE_PILEUP,
  L1C_SCENE_JET,
  L1C_SCENE_EGAMMA,
  L1C_SCENE_TAU,
  L1C_SCENE_PLATEAU,
  L1C_SCENE_SATURATED,
  L1C_SCENE_LINKS,
  L1C_SCENE_READOUT,
  L1C_SCENE_RECONFIG,
  L1C_SCENE_DENSE,
  L1C_SCENE_SUMS,
  L1C_SCENE_TIES,
  L1C_SCENE_OOT,
  L1C_SCENE_COUNT
};

typedef struct {
  int scene;
  uint64_t seed;
  int eta, phi, et_gev;
  int quadrant, side;
  int oot_mean;
} l1c_scene;

#define L1C_OOT_MEAN_DEFAULT 100

typedef uint16_t l1c_global_grid[L1C_GLOBAL_PHI][L1C_GLOBAL_ETA];
typedef uint8_t l1c_timing_grid[L1C_GLOBAL_PHI][L1C_GLOBAL_ETA];

int l1c_scene_by_name(const char *name);
const char *l1c_scene_name(int scene);
void l1c_scene_draw(const l1c_scene *scene, uint64_t seq,
                    l1c_global_grid grid);
void l1c_scene_draw_timing(const l1c_scene *scene, uint64_t seq, l1c_global_grid grid,
                           l1c_timing_grid timing, l1c_global_grid in_time);
void l1c_chip_view(const l1c_global_grid grid, int quadrant, int side,
                   uint16_t raw[L1C_ROWS][L1C_COLS]);
void l1c_chip_timing(const l1c_timing_grid timing, int quadrant, int side,
                     uint8_t bits[L1C_ROWS][L1C_COLS]);
int l1c_global_phi(int quadrant, int row);
int l1c_global_eta(int side, int col);
uint64_t l1c_splitmix64(uint64_t *state);

/* Out-of-time study: objects above 20 GeV against the in-time truth, index 0 jets, 1 e/gamma,
 * and in the outer index rejection off (0) and on (1) */
#define L1C_STUDY_MIN_ET 40

typedef struct {
  long crossings;
  long truth[2];
  long matched[2][2], extra[2][2];
  double excess[2][2];
  long residual_objects[2][2], residual_within[2][2];
  double residual_worst[2][2];
} l1c_study;

void l1c_study_crossing(l1c_study *study, const l1c_params *params, const l1c_scene *scene,
                        uint64_t seq);
void l1c_study_print(const l1c_study *study, FILE *out);

#endif
