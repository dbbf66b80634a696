/* Cassis-L1CT model, standalone program */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "l1c_model.h"
#include "l1c_model_int.h"

static int failures;

/* Link quality bits of the timing lanes when masked, as after reset */
#define TIMING_MISSING (1ull << 51 | 1ull << 53 | 1ull << 55)
#define ALL_MISSING (0x555555555555ull | TIMING_MISSING)

static void check(int condition, const char *what) {
  printf("  %-64s %s\n", what, condition ? "ok" : "FAIL");
  if (!condition) failures++;
}

/* Dump */
static void print_objects(const char *name, const l1c_object *list, int count) {
  printf("  %-7s %2d\n", name, count);
  for (int i = 0; i < count; i++)
    printf("    [%2d] et %4d (%6.1f GeV, double %8.2f)  eta %2d  phi %2d  quality 0x%03X\n", i,
           list[i].et, list[i].et * 0.5, list[i].et_double, list[i].eta, list[i].phi,
           list[i].quality);
}

static void print_sum(const char *name, uint32_t word, int is_signed) {
  int32_t value = (int32_t)(word & 0xFFFFFF);
  if (is_signed && (value & 0x800000)) value -= 0x1000000;
  printf(" %s %d%s", name, value, word >> 31 ? " (sat)" : "");
}

static void dump_result(long long seq, const l1c_result *r) {
  printf("crossing %lld\n", seq);
  print_objects("jets", r->jet, r->jet_count);
  print_objects("egamma", r->eg, r->eg_count);
  print_objects("tau", r->tau, r->tau_count);
  printf("  sums   ");
  print_sum("ET", r->sum_word[0], 0);
  print_sum(" HT", r->sum_word[1], 0);
  print_sum(" MEx", r->sum_word[2], 1);
  print_sum(" MEy", r->sum_word[3], 1);
  printf("   (0.5 GeV units)\n");
  printf("  timing  flagged ECAL %d HCAL %d, rejected ECAL %d HCAL %d\n", r->flagged[0], r->flagged[1],
         r->rejected[0], r->rejected[1]);
}

static int load_run_params(const char *cfg, int reject, l1c_params *params) {
  l1c_config config;
  if (l1c_config_load(cfg, &config)) return -1;
  l1c_params_from_bank(config.bank, params);
  if (!reject) params->reject_mask[0] = params->reject_mask[1] = 0;
  return 0;
}

static int run_dump(const char *cfg, const l1c_scene *scene, int count, int reject) {
  l1c_params params;
  if (load_run_params(cfg, reject, &params)) return 1;
  static l1c_global_grid grid;
  static l1c_timing_grid timing_grid;
  static uint16_t raw[L1C_ROWS][L1C_COLS];
  static uint8_t timing[L1C_ROWS][L1C_COLS];
  static l1c_result result;
  printf("scene %s seed %llu quadrant %d side %d config %s\n", l1c_scene_name(scene->scene),
         (unsigned long long)scene->seed, scene->quadrant, scene->side, cfg);
  for (int seq = 0; seq < count; seq++) {
    l1c_scene_draw_timing(scene, (uint64_t)seq, grid, timing_grid, NULL);
    l1c_chip_view(grid, scene->quadrant, scene->side, raw);
    l1c_chip_timing(timing_grid, scene->quadrant, scene->side, timing);
    l1c_evaluate_timing(&params, scene->quadrant, scene->side, raw, timing, &result);
    dump_result(seq, &result);
  }
  return 0;
}

static int run_study(const char *cfg, const l1c_scene *scene, int count) {
  l1c_params params;
  if (load_run_params(cfg, 1, &params)) return 1;
  static l1c_study study;
  memset(&study, 0, sizeof(study));
  printf("scene %s seed %llu quadrant %d side %d config %s out-of-time mean %d%%\n",
         l1c_scene_name(scene->scene), (unsigned long long)scene->seed, scene->quadrant, scene->side,
         cfg, scene->oot_mean);
  for (int seq = 0; seq < count; seq++) {
    l1c_study_crossing(&study, &params, scene, (uint64_t)seq);
    if ((seq + 1) % 5000 == 0) printf("  %d crossings\n", seq + 1);
  }
  l1c_study_print(&study, stdout);
  return 0;
}

/* Global seed finder, written on the global grid as an independent check */
static int global_value(const l1c_global_grid grid, int cls, int phi, int eta) {
  if (eta < 0 || eta >= L1C_GLOBAL_ETA) return 0;
  uint16_t tower = grid[((phi % 72) + 72) % 72][eta];
  return cls == 1 ? 128 * (tower & 0xFF) : 128 * ((tower & 0xFF) + (tower >> 8));
}

static int global_seed(const l1c_global_grid grid, int cls, int phi, int eta, int threshold) {
  int radius = cls == 0 ? 4 : 1;
  int value = global_value(grid, cls, phi, eta);
  if (value < (threshold ? threshold : 1) * 128) return 0;
  for (int dp = -radius; dp <= radius; dp++)
    for (int de = -radius; de <= radius; de++) {
      if (!dp && !de) continue;
      int p = ((phi + dp) % 72 + 72) % 72;
      int neighbour = global_value(grid, cls, p, eta + de);
      int upper = p > phi || (p == phi && eta + de > eta);
      if (upper ? value <= neighbour : value < neighbour) return 0;
    }
  return 1;
}

typedef struct {
  int count;
  int phi[4096], eta[4096];
} seed_list;

static void chip_seeds(const l1c_params *params, const l1c_global_grid grid, seed_list lists[3],
                       l1c_result *last) {
  static uint16_t raw[L1C_ROWS][L1C_COLS];
  static l1c_result result;
  for (int cls = 0; cls < 3; cls++) lists[cls].count = 0;
  for (int q = 0; q < 4; q++)
    for (int s = 0; s < 2; s++) {
      l1c_chip_view(grid, q, s, raw);
      l1c_evaluate(params, q, s, raw, &result);
      for (int cls = 0; cls < 3; cls++)
        for (int k = 0; k < result.seed_count[cls]; k++) {
          seed_list *list = &lists[cls];
          list->phi[list->count] = l1c_global_phi(q, result.seed_row[cls][k]);
          list->eta[list->count] = l1c_global_eta(s, result.seed_col[cls][k]);
          list->count++;
        }
      if (last && q == 3 && s == 1) *last = result;
    }
}

static int seeds_match_global(const l1c_params *params, const l1c_global_grid grid,
                              const seed_list lists[3]) {
  int thresholds[3] = {params->jet_seed_thr, params->eg_seed_thr, params->tau_seed_thr};
  for (int cls = 0; cls < 3; cls++) {
    int expected = 0;
    for (int p = 0; p < 72; p++)
      for (int e = 0; e < L1C_GLOBAL_ETA; e++)
        if (global_seed(grid, cls, p, e, thresholds[cls])) {
          expected++;
          int found = 0;
          for (int k = 0; k < lists[cls].count; k++)
            if (lists[cls].phi[k] == p && lists[cls].eta[k] == e) found = 1;
          if (!found) return 0;
        }
    if (expected != lists[cls].count) return 0;
  }
  return 1;
}

static int jet_seeds_apart(const seed_list *list) {
  for (int i = 0; i < list->count; i++)
    for (int j = i + 1; j < list->count; j++) {
      int dp = abs(list->phi[i] - list->phi[j]);
      if (dp > 36) dp = 72 - dp;
      if (dp <= 4 && abs(list->eta[i] - list->eta[j]) <= 4) return 0;
    }
  return 1;
}

/* Self-tests */
static void test_codes(void) {
  printf("codes\n");
  check(l1c_crc32_bytes((const uint8_t *)"123456789", 9) == 0xFC891918u,
        "CRC-32/BZIP2 check value 0xFC891918");
  int clean = 1, single = 1, dual = 1;
  for (int command = 0; command < 16; command++) {
    int word = l1c_model_fc_encode(command), decoded;
    if (l1c_model_fc_decode(word, &decoded) != 0 || decoded != command) clean = 0;
    for (int a = 0; a < 8; a++) {
      if (l1c_model_fc_decode(word ^ (1 << a), &decoded) != 1 || decoded != command) single = 0;
      for (int b = a + 1; b < 8; b++)
        if (l1c_model_fc_decode(word ^ (1 << a) ^ (1 << b), &decoded) != 2) dual = 0;
    }
  }
  check(clean, "Hamming round trip, 16 commands");
  check(single, "Hamming single errors corrected, 128 cases");
  check(dual, "Hamming double errors detected, 448 cases");
  check(l1c_cos_table(0) == 1023 && l1c_sin_table(0) == 45 && l1c_cos_table(18) == -45 &&
            l1c_sin_table(54) == -1023,
        "cos and sin tables at phi 0, 18 and 54");
}

// Load a configuration file and take the parameters of its bank
static int load_params(const char *cfg, l1c_params *params) {
  l1c_config config;
  if (l1c_config_load(cfg, &config)) {
    check(0, "load configuration");
    return 1;
  }
  l1c_params_from_bank(config.bank, params);
  return 0;
}

static void test_saturated(const char *cfg) {
  printf("saturated\n");
  l1c_params params;
  if (load_params(cfg, &params)) return;
  static l1c_global_grid grid;
  static seed_list lists[3];
  static l1c_result chip;
  l1c_scene scene = {L1C_SCENE_SATURATED, 1, -1, -1, -1, 0, 0, 0};
  l1c_scene_draw(&scene, 0, grid);
  chip_seeds(&params, grid, lists, &chip);
  const char *names[3] = {"jet", "e/gamma", "tau"};
  for (int cls = 0; cls < 3; cls++) {
    char text[128];
    snprintf(text, sizeof(text), "one %s seed in the calorimeter, at quadrant 3 side 1 row 21 col 31",
             names[cls]);
    check(lists[cls].count == 1 && lists[cls].phi[0] == 71 && lists[cls].eta[0] == 55, text);
  }
  check(chip.jet_count == 1 && chip.jet[0].et == 0xFFF && chip.jet[0].quality == 1 &&
            chip.jet[0].phi == 17 && chip.jet[0].eta == 27,
        "jet ET 0xFFF with sat9");
  check(chip.tau_count == 1 && chip.tau[0].et == 0xFFF && (chip.tau[0].quality & 1),
        "tau ET 0xFFF with sat3");
  check(chip.eg_count == (params.eg_hoe >= 128) &&
            (chip.eg_count == 0 || (chip.eg[0].et == 0xFFF && (chip.eg[0].quality & 1))),
        "e/gamma vetoed by H/E unless EG_HOE is at least 1.0");
  int ht_flag = (int)((params.ht_mask >> 27) & 1) && params.ht_thr <= 0xFFF;
  check((chip.sum_word[0] >> 31) && (int)(chip.sum_word[1] >> 31) == ht_flag && (chip.sum_word[2] >> 31) &&
            (chip.sum_word[3] >> 31),
        "sums flagged saturated, HT when HT_MASK keeps the jet column");
}

static void test_sum_fields(void) {
  printf("sum fields (four refusals expected on stderr)\n");
  uint32_t word = 0;
  int ends = l1c_sum_word("ET", 0, 0, 0, &word) == 0 && word == 0 &&
             l1c_sum_word("ET", 0xFFFFFF, 0, 1, &word) == 0 && word == 0x80FFFFFFu &&
             l1c_sum_word("MEx", -0x800000, 1, 0, &word) == 0 && word == 0x00800000u &&
             l1c_sum_word("MEy", 0x7FFFFF, 1, 1, &word) == 0 && word == 0x807FFFFFu;
  check(ends, "sums at both ends of their fields accepted");
  int refused = l1c_sum_word("ET", 0x1000000, 0, 0, &word) < 0 && l1c_sum_word("HT", -1, 0, 0, &word) < 0 &&
                l1c_sum_word("MEx", 0x800000, 1, 0, &word) < 0 &&
                l1c_sum_word("MEy", -0x800001, 1, 0, &word) < 0;
  check(refused, "a sum one past either end of its field refused");
}

static void test_plateaus(const char *cfg) {
  printf("plateaus\n");
  l1c_params params;
  if (load_params(cfg, &params)) return;
  static l1c_global_grid grid;
  static seed_list lists[3];
  int regions[5][2] = {{0, 1}, {3, 1}, {1, 0}, {3, 0}, {0, 0}};
  int all_global = 1, all_single = 1, all_apart = 1;
  for (int r = 0; r < 5; r++)
    for (int variant = 0; variant < 8; variant++) {
      l1c_scene scene = {L1C_SCENE_PLATEAU, 1, -1, -1, -1, regions[r][0], regions[r][1], 0};
      l1c_scene_draw(&scene, (uint64_t)variant, grid);
      chip_seeds(&params, grid, lists, NULL);
      if (!seeds_match_global(&params, grid, lists)) all_global = 0;
      if (!jet_seeds_apart(&lists[0])) all_apart = 0;

      /* Proper plateaus give one seed per class at the highest member */
      if (variant == 4 || variant == 5 || variant == 6) continue;
      int best_phi = -1, best_eta = -1;
      for (int p = 0; p < 72; p++)
        for (int e = 0; e < L1C_GLOBAL_ETA; e++)
          if (grid[p][e] && (p > best_phi || (p == best_phi && e > best_eta))) {
            best_phi = p;
            best_eta = e;
          }
      for (int cls = 0; cls < 3; cls++)
        if (lists[cls].count != 1 || lists[cls].phi[0] != best_phi || lists[cls].eta[0] != best_eta) {
          all_single = 0;
          printf("    region q%d s%d variant %d class %d: %d seeds\n", regions[r][0], regions[r][1],
                 variant, cls, lists[cls].count);
        }
    }
  check(all_global, "chip seeds equal a global evaluation, 5 regions x 8 variants");
  check(all_single, "one seed per plateau per class, at its highest member");
  check(all_apart, "no two jet seeds within four towers");
}

static void test_ties(const char *cfg) {
  printf("ties\n");
  l1c_params params;
  if (load_params(cfg, &params)) return;
  static l1c_global_grid grid;
  static seed_list lists[3];
  static uint16_t raw[L1C_ROWS][L1C_COLS];
  static l1c_result result;
  int all_global = 1, all_apart = 1, dropped = 0, kept = 0;
  for (int seq = 0; seq < 64; seq++) {
    l1c_scene scene = {L1C_SCENE_TIES, 5, -1, -1, -1, 0, 0, 0};
    l1c_scene_draw(&scene, (uint64_t)seq, grid);
    chip_seeds(&params, grid, lists, NULL);
    if (!seeds_match_global(&params, grid, lists)) all_global = 0;
    if (!jet_seeds_apart(&lists[0])) all_apart = 0;
    if (seq % 8 != 7) continue;

    /* Count the seeds that pileup subtraction takes to zero */
    for (int q = 0; q < 4; q++)
      for (int s = 0; s < 2; s++) {
        l1c_chip_view(grid, q, s, raw);
        l1c_evaluate(&params, q, s, raw, &result);
        dropped += result.seed_count[0] - result.jet_count;
        kept += result.jet_count;
      }
  }
  check(all_global, "tie scene seeds equal a global evaluation, 64 crossings");
  check(all_apart, "tie scene jet seeds at least five towers apart");
  check(dropped == 64 && kept == 64, "one jet of ET 0 dropped and one kept per chip");
}

static void test_tie_break(void) {
  printf("tie-break, reset values\n");
  l1c_config config;
  l1c_config_reset(&config);
  l1c_params params;
  l1c_params_from_bank(config.bank, &params);
  static uint16_t raw[L1C_ROWS][L1C_COLS];
  static l1c_result result;
  memset(raw, 0, sizeof(raw));
  int sites[4][2] = {{5 + 4, 10 + 4}, {5 + 4, 3 + 4}, {2 + 4, 20 + 4}, {14 + 4, 0 + 4}};
  for (int i = 0; i < 4; i++) raw[sites[i][0]][sites[i][1]] = 80;
  raw[sites[3][0]][sites[3][1]] = 81;
  l1c_evaluate(&params, 0, 1, raw, &result);
  check(result.eg_count == 4 && result.eg[0].phi == 14 && result.eg[1].phi == 2 &&
            result.eg[2].phi == 5 && result.eg[2].eta == 3 && result.eg[3].eta == 10,
        "e/gamma order: ET, then smaller phi, then smaller eta");
  check(result.jet_count == 4 && result.jet[0].phi == 14 && result.jet[1].phi == 2 &&
            result.jet[2].eta == 3 && result.jet[3].eta == 10 && result.jet[3].et == 80,
        "jet order and ET of lone towers with zero pileup");

  /* Scale one column to zero */
  params.jet_scale[3] = 0;
  l1c_evaluate(&params, 0, 1, raw, &result);
  check(result.jet_count == 3 && result.seed_count[0] == 4 && result.eg_count == 4,
        "jet of output ET 0 dropped, its seed kept");
}

static void test_residuals(const char *cfg) {
  printf("residuals\n");
  l1c_params params;
  if (load_params(cfg, &params)) return;
  static l1c_global_grid grid;
  static uint16_t raw[L1C_ROWS][L1C_COLS];
  static l1c_result result;
  l1c_scene scene = {L1C_SCENE_PILEUP, 11, -1, -1, -1, 1, 1, 0};
  long objects[2] = {0, 0}, within[2] = {0, 0};
  double worst[2] = {0, 0};
  int clashes = 0, close_jets = 0;
  for (int seq = 0; seq < 2000; seq++) {
    l1c_scene_draw(&scene, (uint64_t)seq, grid);
    l1c_chip_view(grid, scene.quadrant, scene.side, raw);
    l1c_evaluate(&params, scene.quadrant, scene.side, raw, &result);
    clashes += result.jet_slot_clash;
    for (int i = 0; i < result.seed_count[0]; i++)
      for (int j = i + 1; j < result.seed_count[0]; j++)
        if (abs(result.seed_row[0][i] - result.seed_row[0][j]) <= 4 &&
            abs(result.seed_col[0][i] - result.seed_col[0][j]) <= 4)
          close_jets++;
    for (int cls = 0; cls < 2; cls++) {
      const l1c_object *list = cls ? result.eg : result.jet;
      int count = cls ? result.eg_count : result.jet_count;
      for (int i = 0; i < count; i++) {
        if (list[i].et <= 40) continue;
        double residual = fabs(list[i].et - list[i].et_double);
        double limit = fmax(1.0, 0.01 * list[i].et_double);
        objects[cls]++;
        if (residual <= limit) within[cls]++;
        if (residual > worst[cls]) worst[cls] = residual;
      }
    }
  }
  printf("    jets above 20 GeV %ld, within %ld, worst %.3f LSB\n", objects[0], within[0], worst[0]);
  printf("    e/gamma above 20 GeV %ld, within %ld, worst %.3f LSB\n", objects[1], within[1], worst[1]);
  check(objects[0] > 500 && within[0] >= 0.995 * objects[0], "jets within max(1 LSB, 1%) of double");
  check(objects[1] > 200 && within[1] >= 0.995 * objects[1], "e/gamma within max(1 LSB, 1%) of double");
  check(worst[1] <= 0.5, "e/gamma residual at most half an LSB");
  check(clashes == 0, "never two jet seeds in one 5 x 5 block");
  check(close_jets == 0, "no two jet seeds within four towers in pileup");
}

/* Model start of the cases that run through the DPI functions */
typedef struct {
  int addr, data;
} reg_write;

// Start a scene, reset at r0 and make the writes three edges apart from r0 + 2
static int start_model(const char *cfg, const char *scene, long long seed, int quadrant, int side,
                       long long r0, const reg_write *writes, int count) {
  if (l1c_model_init(cfg, scene, seed, -1, -1, -1, quadrant, side)) {
    check(0, "init");
    return -1;
  }
  l1c_model_reset(r0);
  int errors = 0;
  for (int i = 0; i < count; i++)
    errors += l1c_model_apb_write(r0 + 2 + 3 * i, writes[i].addr, writes[i].data, 0xF);
  return errors;
}

/* Pipeline test through the DPI functions with ideal and damaged lanes */
typedef struct {
  int skew[L1C_TOWER_LANES];
  int drop_lane, drop_from, drop_to;
  int flip_lane, flip_seq;
  int cut_lane, cut_seq;
} lane_plan;

static void test_pipeline(const char *cfg) {
  printf("pipeline\n");
  const long long r0 = 1000, base = 1200;
  if (start_model(cfg, "pileup", 7, 2, 0, r0, NULL, 0)) return;
  l1c_config config;
  l1c_config_load(cfg, &config);
  l1c_params params;
  l1c_params_from_bank(config.bank, &params);
  int orbit = (int)config.global[L1C_G_ORBIT];

  lane_plan plan;
  memset(&plan, 0, sizeof(plan));
  uint64_t state = 99;
  for (int l = 0; l < L1C_TOWER_LANES; l++) plan.skew[l] = (int)(l1c_splitmix64(&state) % 17);
  plan.skew[5] = 0;
  plan.skew[9] = 16;
  plan.drop_lane = 7;
  plan.drop_from = 300;
  plan.drop_to = 303;
  plan.flip_lane = 3;
  plan.flip_seq = 320;
  plan.cut_lane = 12;
  plan.cut_seq = 330;

  const int crossings = 700, start = orbit - 150;
  int relock = (int)(config.global[L1C_G_LOCK] & 0xF) - 1;
  int apb_index = 0, apb_errors = 0;
  long long next_apb = r0 + 2;

  static uint16_t raw[L1C_ROWS][L1C_COLS];
  static l1c_global_grid grid;
  static l1c_result expected;
  l1c_scene scene = {L1C_SCENE_PILEUP, 7, -1, -1, -1, 2, 0, 0};
  int frames = 0, aligned_frames = 0, edge_errors = 0, content_errors = 0, status_errors = 0;
  int last_crossing = -1, order_errors = 0, bank_one = 0;
  long long made = -1;
  int accept_done = 0, event_checked = 0;
  uint64_t accept_words[5][24];
  long long end = base + 10LL * (crossings - 10) + 50;

  for (long long edge = r0; edge < end; edge++) {
    /* Report lane frames at their header edge */
    long long seq = (edge - base) / 10;
    for (long long s = seq - 2; s <= seq; s++) {
      if (s < 0 || s >= crossings) continue;
      if (s > made) {
        l1c_model_make_crossing(s, (int)((s + start) % orbit));
        made = s;
      }
      for (int l = 0; l < L1C_TOWER_LANES; l++) {
        if (base + 10 * s + plan.skew[l] != edge) continue;
        if (l == plan.drop_lane && s >= plan.drop_from && s <= plan.drop_to) continue;
        int mask = 0x3FF, flip_word = -1, flip_bit = -1;
        if (l == plan.flip_lane && s == plan.flip_seq) {
          flip_word = 4;
          flip_bit = 17;
        }
        if (l == plan.cut_lane && s == plan.cut_seq) mask = 0x01F;
        l1c_model_lane_frame(s, l, edge, mask, 1, (int)((s + start) % orbit), flip_word, flip_bit);
      }
    }

    /* Program the configuration */
    if (apb_index < l1c_model_apb_count() && edge == next_apb) {
      int addr, data;
      l1c_model_apb_get(apb_index++, &addr, &data);
      apb_errors += l1c_model_apb_write(edge, addr, data, 0xF);
      next_apb = edge + 3;
    }

    /* Accept a window of crossings already read */
    if (!accept_done && edge == base + 10 * 450) {
      int latency = (int)config.global[L1C_G_L1A_LATENCY];
      l1c_model_l1a(edge, (400 + start + latency) % orbit, 5, 0, 0);
      accept_done = 1;
    }

    l1c_model_advance(edge);

    /* Compare every frame due at this edge */
    long long frame_edge;
    int crossing, serial;
    while (l1c_model_frames_due(edge) > 0 && l1c_model_next_frame(&frame_edge, &crossing, &serial)) {
      frames++;
      uint64_t status = (uint64_t)l1c_model_frame_word(0, 9);
      if (!((status >> 48) & 1)) continue;
      aligned_frames++;
      if (last_crossing >= 0 && crossing != (last_crossing + 1) % orbit) order_errors++;
      last_crossing = crossing;
      if ((status >> 50) & 1) bank_one++;

      /* Find the input crossing of this frame */
      long long s = ((crossing - start) % orbit + orbit) % orbit;
      while (s + orbit < crossings && base + 10 * (s + orbit) < frame_edge - 60) s += orbit;
      int latest = 0;
      for (int l = 0; l < L1C_TOWER_LANES; l++)
        if (plan.skew[l] > latest) latest = plan.skew[l];
      if (frame_edge != base + 10 * s + latest + 41) edge_errors++;

      /* Expected link status */
      uint64_t expected_status = 1ull << 48 | TIMING_MISSING | (status & (1ull << 50));
      int damaged = 0;
      if (s >= plan.drop_from && s <= plan.drop_to + relock) {
        expected_status |= 1ull << (2 * plan.drop_lane);
        damaged = 1;
      }
      if (s == plan.drop_from - 1) expected_status |= 2ull << (2 * plan.drop_lane);
      if (s == plan.flip_seq) {
        expected_status |= 2ull << (2 * plan.flip_lane);
        damaged = 1;
      }
      if (s == plan.cut_seq) {
        expected_status |= 2ull << (2 * plan.cut_lane);
        damaged = 1;
      }
      if (status != expected_status) {
        status_errors++;
        if (status_errors < 4)
          printf("    crossing %d seq %lld status %012llX expected %012llX\n", crossing, s,
                 (unsigned long long)status, (unsigned long long)expected_status);
      }

      /* Expected objects from the scene itself */
      if (!damaged && ((status >> 50) & 1)) {
        l1c_scene_draw(&scene, (uint64_t)s, grid);
        l1c_chip_view(grid, 2, 0, raw);
        l1c_evaluate(&params, 2, 0, raw, &expected);
        uint64_t word = (uint64_t)l1c_model_frame_word(0, 1);
        uint64_t want = expected.jet_count ? l1c_object_word(&expected.jet[0]) : 0;
        if (expected.jet_count > 1) want |= (uint64_t)l1c_object_word(&expected.jet[1]) << 32;
        uint64_t sums = (uint64_t)expected.sum_word[0] | (uint64_t)expected.sum_word[1] << 32;
        if (word != want || (uint64_t)l1c_model_frame_word(2, 7) != sums) content_errors++;
      }
      for (int i = 0; i < 5; i++)
        if (crossing == (400 + start - 2 + i) % orbit && s >= 390 && s < 420) {
          for (int lane = 0; lane < 3; lane++)
            for (int k = 1; k <= 6; k++)
              accept_words[i][6 * lane + k - 1] = (uint64_t)l1c_model_frame_word(lane, k);
          accept_words[i][18] = (uint64_t)l1c_model_frame_word(0, 7);
          accept_words[i][19] = (uint64_t)l1c_model_frame_word(0, 8);
          accept_words[i][20] = (uint64_t)l1c_model_frame_word(0, 9);
          accept_words[i][21] = (uint64_t)crossing | (uint64_t)(serial & 0xFFFF) << 16;
          accept_words[i][22] = accept_words[i][23] = 0;
        }
    }

    /* Check the event once it can be read */
    if (accept_done && !event_checked && edge == base + 10 * 470) {
      int beats, number;
      int result = l1c_model_next_event(0, &beats, &number);
      int good = result == 0 && beats == 31 && number == 0;
      uint64_t header = (uint64_t)l1c_model_event_word(0, 0);
      good = good && ((header >> 44) & 0xFFF) == (uint64_t)((400 + start - 2) % orbit) &&
             ((header >> 56) & 7) == 5 && !((header >> 59) & 1);
      for (int i = 0; i < 5 && good; i++)
        for (int w = 0; w < 24; w++)
          if ((uint64_t)l1c_model_event_word(1 + i * 6 + w / 4, w % 4) != accept_words[i][w]) good = 0;
      check(good, "event of a five-crossing window carries the frames read");
      event_checked = 1;
    }
  }
  printf("    %d frames, %d aligned\n", frames, aligned_frames);
  check(apb_errors == 0, "configuration writes accepted");
  check(aligned_frames > 500, "alignment found within the run");
  check(edge_errors == 0, "output header at the latest lane's last word + 32");
  check(order_errors == 0, "crossing numbers consecutive after alignment");
  check(status_errors == 0, "link status for dropped, flipped and cut frames");
  check(content_errors == 0, "objects and sums equal a direct evaluation");
  check(bank_one > 0, "file bank active after the first crossing 0");
  printf("    lane %d late %d lock losses %d, lane %d CRC %d, lane %d CRC %d\n", plan.drop_lane,
         l1c_model_counter(0x010C + 16 * plan.drop_lane), l1c_model_counter(0x0108 + 16 * plan.drop_lane),
         plan.flip_lane, l1c_model_counter(0x0100 + 16 * plan.flip_lane), plan.cut_lane,
         l1c_model_counter(0x0100 + 16 * plan.cut_lane));
  check(l1c_model_counter(0x010C + 16 * plan.drop_lane) == plan.drop_to + relock - plan.drop_from + 1 &&
            l1c_model_counter(0x0108 + 16 * plan.drop_lane) == 1,
        "late crossings and one lock loss counted on the dropped lane");
  check(l1c_model_counter(0x0100 + 16 * plan.flip_lane) == 1, "CRC error counted on the flipped lane");
  check(event_checked, "event checked");
}


/* Alignment, resync, masking and readout windows through the DPI functions */
typedef struct {
  long long edge;
  int crossing, serial;
  uint64_t words[3][10];
} kept_frame;

static kept_frame kept[4096];

/* Send the lane frames of a crossing at its header edge, making each crossing once */
static void send_crossing(long long edge, long long base, int crossings, int start, int orbit,
                          long long *made) {
  long long seq = (edge - base) / 10;
  if (seq < 0 || seq >= crossings || edge != base + 10 * seq) return;
  if (seq > *made) {
    *made = seq;
    l1c_model_make_crossing(seq, (int)((seq + start) % orbit));
  }
  for (int l = 0; l < L1C_TOWER_LANES; l++)
    l1c_model_lane_frame(seq, l, edge, 0x3FF, 1, (int)((seq + start) % orbit), -1, -1);
}

/* Latest kept frame whose record is written by this edge */
static const kept_frame *latest_record_kept(int count, long long edge) {
  for (int i = count - 1; i >= 0; i--)
    if (kept[i].edge + 9 <= edge) return &kept[i];
  return NULL;
}

static void test_alignment(const char *cfg) {
  printf("alignment and readout\n");
  const long long r0 = 500, base = 700;
  const int orbit = 64, start = 60, latency = 20, crossings = 420;
  const reg_write setup[] = {{0x0014, orbit}, {0x0028, latency}, {0x002C, 0x13}, {0x0008, 1}};
  int apb_errors = start_model(cfg, "readout", 3, 1, 1, r0, setup, 4);
  if (apb_errors < 0) return;
  int skew[L1C_TOWER_LANES];
  uint64_t state = 5;
  for (int l = 0; l < L1C_TOWER_LANES; l++) skew[l] = (int)(l1c_splitmix64(&state) % 13);
  skew[9] = 12;
  skew[2] = 0;
  int refused_write = l1c_model_apb_write(r0 + 14, 0x0014, 100, 0xF);
  int bad_window = 0;
  l1c_model_apb_write(r0 + 17, 0x0008, 0, 0xF);
  bad_window = l1c_model_apb_write(r0 + 20, 0x002C, 0x33, 0xF);
  l1c_model_apb_write(r0 + 23, 0x0008, 1, 0xF);

  int count = 0, late_at_mask = -1;
  long long made = -1;
  long long accept_edge[5] = {-1, -1, -1, -1, -1};
  int accept_serial[5] = {0}, events_checked = 0, events_good = 0;
  long long end = base + 10LL * crossings;
  long long resync_edge = base + 10 * 150 + 5, mask_edge = base + 10 * 300 + 5;
  const int shift_seq = 110;

  /* Find the window the resync opens */
  long long resync_w0 = -1;
  for (int s = (int)((resync_edge - base) / 10); s < crossings && resync_w0 < 0; s++) {
    if ((s + start) % orbit) continue;
    long long first = -1;
    for (int l = 0; l < L1C_TOWER_LANES; l++) {
      long long arrival = base + 10LL * s + skew[l] + (s >= shift_seq ? 3 : 0);
      if (first < 0 || arrival < first) first = arrival;
    }
    if (first > resync_edge + 17) resync_w0 = first;
  }
  int late_before = -1, late_after = -1;
  for (long long edge = r0; edge < end; edge++) {
    long long seq = (edge - base) / 10;
    for (long long s = seq - 2; s <= seq; s++) {
      if (s < 0 || s >= crossings) continue;
      if (s > made) {
        made++;
        l1c_model_make_crossing(made, (int)((made + start) % orbit));
      }
      for (int l = 0; l < L1C_TOWER_LANES; l++)
        if (base + 10 * s + skew[l] + (s >= shift_seq ? 3 : 0) == edge)
          l1c_model_lane_frame(s, l, edge, 0x3FF, 1, (int)((s + start) % orbit), -1, -1);
    }
    if (edge == resync_edge) l1c_model_resync(edge);
    if (edge == mask_edge) {
      apb_errors += l1c_model_apb_write(edge, 0x001C, 1 << 4, 0xF);
      late_at_mask = l1c_model_counter(0x010C + 16 * 4);
    }

    /* Place the accepts against the frames already read */
    if (count > 0) {
      const kept_frame *latest = NULL;
      for (int i = count - 1; i >= 0 && !latest; i--)
        if (kept[i].edge + 16 < edge) latest = &kept[i];
      int first_aligned = -1;
      for (int i = 0; i < count && first_aligned < 0; i++)
        if ((kept[i].words[0][9] >> 48) & 1) first_aligned = i;
      if (first_aligned >= 0 && accept_edge[0] < 0 && edge == kept[first_aligned].edge + 30) {
        int t = (kept[first_aligned].crossing - 1 + latency) % orbit;
        l1c_model_l1a(edge, t, 1, 0, 0);
        accept_edge[0] = edge;
      }
      if (edge == base + 1200 && latest) {
        int t = ((latest->crossing - 5 - 1 + latency) % orbit + orbit) % orbit;
        l1c_model_l1a(edge, t, 2, 0, 0);
        accept_edge[1] = edge;
        accept_serial[1] = latest->serial - 5;
      }
      if (edge == base + 1250) l1c_model_l1a(edge, 5, 2, 1, 0);
      if (edge == base + 1300 && latest) {
        int t = (latest->crossing + 3 - 1 + latency) % orbit;
        l1c_model_l1a(edge, t, 2, 0, 0);
        accept_edge[2] = edge;
        accept_serial[2] = latest->serial + 3;
      }
      if (edge == base + 1350) l1c_model_l1a(edge, 10, 2, 0, 1);
      if (edge == base + 1360 && latest) {
        l1c_model_l1a(edge, (latest->crossing + latency) % orbit, 2, 0, 0);
        accept_edge[3] = edge;
        accept_serial[3] = latest->serial + 1;
      }
    }

    l1c_model_advance(edge);

    /* Sample the late counts around the realignment */
    if (edge == resync_edge + 20 || edge == resync_w0 + 24) {
      int late = 0;
      for (int l = 0; l < L1C_TOWER_LANES; l++) late += l1c_model_counter(0x010C + 16 * l);
      if (edge == resync_edge + 20) late_before = late;
      else late_after = late;
    }

    long long frame_edge;
    int crossing, serial;
    while (l1c_model_frames_due(edge) > 0 && l1c_model_next_frame(&frame_edge, &crossing, &serial) &&
           count < 4096) {
      kept_frame *f = &kept[count++];
      f->edge = frame_edge;
      f->crossing = crossing;
      f->serial = serial;
      for (int lane = 0; lane < 3; lane++)
        for (int w = 0; w < 10; w++) f->words[lane][w] = (uint64_t)l1c_model_frame_word(lane, w);
    }

    /* Read back each event well after its accept */
    for (int a = 0; a < 4; a++) {
      if (accept_edge[a] < 0 || edge != accept_edge[a] + 400) continue;
      int expected_number = a == 3 ? 4 : a;
      int beats, number;
      int result = l1c_model_next_event(expected_number, &beats, &number);
      uint64_t header = (uint64_t)l1c_model_event_word(0, 0);
      /* The accept taken while busy before event 4 had two events ahead of it, so it cannot
       * have been dropped, and skipping it is an error */
      int good = number == expected_number && result == (a == 3 ? -1 : 0);
      if (a == 0) good = good && beats == 1 && ((header >> 59) & 1);
      if (a > 0) {
        good = good && beats == 19 && !((header >> 59) & 1) && ((header >> 56) & 7) == 3;
        for (int r = 0; r < 3 && good; r++) {
          int serial_wanted = accept_serial[a] - 2 + r;
          const kept_frame *f = NULL;
          for (int i = 0; i < count; i++)
            if (kept[i].serial == serial_wanted) f = &kept[i];
          if (!f) {
            good = 0;
            break;
          }
          for (int lane = 0; lane < 3; lane++)
            for (int k = 1; k <= 6; k++) {
              int w = 6 * lane + k - 1;
              if ((uint64_t)l1c_model_event_word(1 + 6 * r + w / 4, w % 4) != f->words[lane][k]) good = 0;
            }
          if ((uint64_t)l1c_model_event_word(1 + 6 * r + 5, 1) !=
              ((uint64_t)f->crossing | (uint64_t)(f->serial & 0xFFFF) << 16))
            good = 0;
        }
      }
      events_checked++;
      events_good += good;
      if (!good) printf("    event %d: result %d beats %d number %d header %016llX\n", a, result, beats,
                        number, (unsigned long long)header);
    }
  }

  /* The realignment starts two edges after the strobe, and its first aligned crossing follows the
   * window by less than two frame times */
  long long resync_start = resync_edge + 2, realigned_beat = -1;
  for (int i = 0; i < count && realigned_beat < 0; i++)
    if (kept[i].edge - 37 > resync_w0 + 16 && ((kept[i].words[0][9] >> 48) & 1)) realigned_beat = kept[i].edge - 37;

  /* Check the frame stream */
  int pre_good = 1, chain_good = 1, gaps = 0, spacing_good = 1, first_aligned = -1, realign_seen = 0;
  int clean_after = 1, masked_good = 1;
  int resync_frames = 0, resync_clear = 1, aligned_around = 1;
  for (int i = 0; i < count; i++) {
    const kept_frame *f = &kept[i];
    uint64_t status = f->words[0][9];

    /* Realignment after the resync */
    long long beat = f->edge - 37;
    if (beat >= resync_start + 4 && beat < realigned_beat) {
      int empty = (status & ~(3ull << 49)) == ALL_MISSING;
      for (int lane = 0; lane < 3; lane++)
        for (int w = 1; w <= 8; w++)
          if (f->words[lane][w]) empty = 0;
      if (!empty && resync_clear)
        printf("    serial %d read at %lld during the realignment, status %016llX\n", f->serial, beat,
               (unsigned long long)status);
      if (!empty) resync_clear = 0;
      resync_frames++;
    } else if ((beat >= resync_edge - 30 && beat <= resync_start + 3) ||
               (beat >= realigned_beat && beat <= realigned_beat + 60)) {
      if (!((status >> 48) & 1)) aligned_around = 0;
    }

    if (!((status >> 48) & 1)) {
      if (first_aligned < 0 && (f->edge != r0 + 47 + 10LL * i || f->crossing != i % 3564 ||
          (status & ~(1ull << 50)) != ALL_MISSING || f->words[0][1] || f->words[0][7]))
        pre_good = 0;
    } else if (first_aligned < 0) {
      first_aligned = i;
    }
    for (int lane = 0; lane < 3; lane++) {
      uint32_t want = i ? l1c_crc32_words(&kept[i - 1].words[lane][1], 9) : 0;
      if ((f->words[lane][0] >> 32) != want || (f->words[lane][0] & 0xFFFF) != (0xBCu | (unsigned)lane << 8))
        chain_good = 0;
    }
    if (i) {
      long long step = f->edge - kept[i - 1].edge;
      if (step != 10) gaps++;
      if (step < 10 || step > 19) spacing_good = 0;
    }
    if ((status >> 49) & 1) realign_seen = 1;
    long long s_edge = f->edge - 41 - 12;
    if (s_edge > resync_edge + 700 && s_edge < mask_edge - 100 && (status & 0x2FFFFFFFFFFFFull) != 0)
      clean_after = 0;
    if (f->edge - 37 > mask_edge + 10 && (status & 0xFFFFFFFFFFFFull) != 1ull << 8) {
      if (masked_good) printf("    serial %d status %012llX\n", f->serial, (unsigned long long)status);
      masked_good = 0;
    }
  }
  long long first_p = base + 10LL * 68 + 12;
  check(apb_errors == 0 && refused_write == 1 && bad_window == 1, "APB responses, stopped registers and WINDOW rule");
  check(pre_good, "frames before alignment at R0 + 47 + 10 j, all lanes missing, no objects");
  check(chain_good, "output header CRC chained over each lane's previous frame");
  check(first_aligned >= 0 && kept[first_aligned].edge == first_p + 41 + 10LL * kept[first_aligned].crossing &&
            kept[first_aligned].crossing <= 1,
        "quiet rule skips the first orbit, alignment at the second");
  check(gaps == 2 && spacing_good, "one idle gap under a frame time at each alignment");
  check(realign_seen, "realign needed raised while the shifted lanes were late");
  printf("    resync at %lld, window closed at %lld, first aligned read beat %lld, %d frames read between\n",
         resync_edge, resync_w0 + 16, realigned_beat, resync_frames);
  check(resync_w0 > 0 && realigned_beat > resync_w0 + 16 && realigned_beat < resync_w0 + 16 + 20 &&
            resync_frames >= (int)((resync_w0 + 16 - resync_start - 4) / 10) && resync_clear,
        "from the resync start + 4 to the first new crossing: aligned clear, lanes missing, no objects");
  check(aligned_around, "aligned up to the resync start + 3 and from the first new crossing on");
  check(late_before >= 0 && late_after == late_before, "no late crossings counted while realigning");
  check(clean_after, "clean link status after the resync alignment");
  check(masked_good && l1c_model_counter(0x010C + 16 * 4) == late_at_mask, "masked lane missing and not counted late");
  check(events_checked == 4 && events_good == 4,
        "no-data, behind and ahead events, no drop with two events pending");
  check(l1c_model_counter(0x006C) == 1 && l1c_model_counter(0x0064) == 0 && l1c_model_counter(0x0068) == 1,
        "refused, dropped and no-data counters");
}

/* A resync after a window closes and before the new schedule reads its first crossing, while the
 * old schedule still reads its last crossing, while it is idle, and by CONTROL.resync one edge
 * before the old schedule's last read beat at w0 + 18 */
enum { CANCEL_READING, CANCEL_IDLE, CANCEL_BEFORE_BEAT };

static void test_cancel_case(const char *cfg, int mode) {
  int idle = mode == CANCEL_IDLE;

  /* Free-running read beats fall two edges after each window closes, with every lane unskewed */
  const long long r0 = 13, base = 5;
  const int orbit = 64, start = 30, crossings = 300;
  int apb_errors = start_model(cfg, "readout", 4, 0, 0, r0, &(reg_write){0x0014, orbit}, 1);
  if (apb_errors < 0) return;
  long long cancel_edge = -1, window_close = -1, first_close = -1, last_old = -1, first_new = -1;
  long long second_close = -1;
  int made = 0, windows = 0, count = 0;
  for (long long edge = r0; edge < base + 10LL * crossings; edge++) {
    if ((edge - base) % 10 == 0) {
      long long seq = (edge - base) / 10;
      for (; made <= seq; made++) l1c_model_make_crossing(made, (made + start) % orbit);
      for (int l = 0; l < L1C_TOWER_LANES; l++)
        l1c_model_lane_frame(seq, l, edge, 0x3FF, 1, (int)((seq + start) % orbit), -1, -1);
    }
    if (edge == cancel_edge && mode != CANCEL_BEFORE_BEAT) l1c_model_resync(edge);
    l1c_model_advance(edge);

    /* Cancel the first switch four edges after its window closes, or two edges into the idle gap */
    long long close, last, first;
    if (l1c_model_switch_waiting(&close, &last, &first) && close != window_close) {
      window_close = close;
      windows++;
      if (cancel_edge < 0) {
        cancel_edge = idle ? last + 9 : close + 4;
        if (mode == CANCEL_BEFORE_BEAT) {
          cancel_edge = close;
          apb_errors += l1c_model_apb_write(close, 0x0008, 2, 0xF);
        }
        first_close = close;
        last_old = last;
        first_new = first;
      } else {
        second_close = close;
      }
    }

    long long frame_edge;
    int crossing, serial;
    while (l1c_model_frames_due(edge) > 0 && l1c_model_next_frame(&frame_edge, &crossing, &serial) &&
           count < 4096) {
      kept_frame *f = &kept[count++];
      f->edge = frame_edge;
      f->crossing = crossing;
      f->serial = serial;
      f->words[0][9] = (uint64_t)l1c_model_frame_word(0, 9);
    }
  }

  /* The free-running count goes on until the second alignment, at its slots up to the last old
   * crossing and from the later of ten edges after it and three edges after the start on */
  long long realign = mode == CANCEL_BEFORE_BEAT ? cancel_edge + 1 : cancel_edge + 2;
  long long resumed = last_old + 10 > realign + 3 ? last_old + 10 : realign + 3;
  int free_good = 1, first_aligned = -1;
  for (int i = 0; i < count && first_aligned < 0; i++) {
    const kept_frame *f = &kept[i];
    long long beat = r0 + 10 + 10LL * i;
    if (beat > last_old) beat += resumed - last_old - 10;
    if ((f->words[0][9] >> 48) & 1) {
      first_aligned = i;
    } else if (f->edge - 37 != beat || f->crossing != i % 3564) {
      if (free_good) printf("    serial %d crossing %d at edge %lld\n", f->serial, f->crossing, f->edge);
      free_good = 0;
    }
  }
  printf("    %s: window closed at %lld, last old read beat %lld, first new %lld, realignment at %lld, next read beat %lld\n",
         idle ? "idle" : mode == CANCEL_BEFORE_BEAT ? "before the beat" : "reading", first_close, last_old, first_new, realign, resumed);
  if (idle)
    check(apb_errors == 0 && windows == 2 && realign > last_old + 9 && realign <= first_new - 3,
          "resync while idle between the old and the new schedule");
  else if (mode == CANCEL_BEFORE_BEAT)
    check(apb_errors == 0 && windows == 2 && realign == first_close + 1 && last_old == first_close + 2,
          "CONTROL.resync at w0 + 16, realignment at w0 + 17, old schedule's last read beat at w0 + 18");
  else
    check(apb_errors == 0 && windows == 2 && cancel_edge > 0 && realign <= last_old + 9,
          "resync while the last crossing of the old schedule is read");
  check(free_good, idle ? "free-running count kept, next read three edges after the realignment start"
                        : mode == CANCEL_BEFORE_BEAT
                              ? "last old crossing read at its beat after the start, then ten edges on"
                              : "free-running count and slots kept through the cancelled switch");
  check(first_aligned >= 0 && kept[first_aligned].edge - 37 > second_close &&
            kept[first_aligned].crossing == (int)((kept[first_aligned].edge - 37 - base - 4) / 10 + start) % orbit,
        "alignment at the next window with the lanes' crossing numbers");
}

static void test_cancel(const char *cfg) {
  printf("cancelled switch\n");
  test_cancel_case(cfg, CANCEL_READING);
  test_cancel_case(cfg, CANCEL_IDLE);
  test_cancel_case(cfg, CANCEL_BEFORE_BEAT);
}

/* A resync whose realignment starts two edges before the first read beat of a switch keeps the
 * switch, and lasts until the first crossing of the alignment that its own realignment completes */
static void test_kept_switch(const char *cfg) {
  printf("resync on a kept switch\n");
  const long long r0 = 13, base = 5;
  const int orbit = 64, start = 30, crossings = 300;
  int apb_errors = start_model(cfg, "readout", 4, 0, 0, r0, &(reg_write){0x0014, orbit}, 1);
  if (apb_errors < 0) return;
  long long resync_edge = -1, window_close = -1, first_new = -1, second_new = -1;
  long long end_seen = -1;
  int made = 0, windows = 0, active_past_kept = 0, active_at_end = -1, kept_aligned = -1;
  for (long long edge = r0; edge < base + 10LL * crossings; edge++) {
    if ((edge - base) % 10 == 0) {
      long long seq = (edge - base) / 10;
      for (; made <= seq; made++) l1c_model_make_crossing(made, (made + start) % orbit);
      for (int l = 0; l < L1C_TOWER_LANES; l++)
        l1c_model_lane_frame(seq, l, edge, 0x3FF, 1, (int)((seq + start) % orbit), -1, -1);
    }
    if (edge == resync_edge) l1c_model_resync(edge);
    l1c_model_advance(edge);

    /* Resync so that the realignment starts at K - 2 of the first switch */
    long long close, last, first;
    if (l1c_model_switch_waiting(&close, &last, &first) && close != window_close) {
      window_close = close;
      windows++;
      if (windows == 1) {
        first_new = first;
        resync_edge = first - 4;
      } else {
        second_new = first;
      }
    }

    /* Read STATUS set up at each edge after the kept crossing's link status leaves */
    int data, pslverr;
    if (first_new > 0 && edge >= first_new + 10 && (second_new < 0 || edge <= second_new + 10)) {
      l1c_model_apb_read(edge, 0x000C, &data, &pslverr);
      if (edge == first_new + 10) kept_aligned = data & 1;
      if (second_new < 0 && (data >> 7) & 1) active_past_kept++;
      if (second_new > 0 && edge == second_new + 10) active_at_end = (data >> 7) & 1;
    }
    if (end_seen < 0 && l1c_model_resync_end() >= 0) end_seen = l1c_model_resync_end();
  }
  printf("    first new read beat %lld, realignment at %lld, next first read beat %lld, resync ended at %lld\n",
         first_new, resync_edge + 2, second_new, end_seen);
  check(apb_errors == 0 && windows == 2 && kept_aligned == 1 && active_past_kept > 0,
        "the switch kept, STATUS.aligned set by its first crossing, and the resync still active");
  check(end_seen == second_new + 10 && active_at_end == 0,
        "the resync ends with the first crossing of its own alignment");
}

/* Copy forms and busy from the ring lifetime through the DPI functions */
static void test_copy_forms(const char *cfg) {
  printf("copy forms\n");
  const long long r0 = 500, base = 700;
  const int orbit = 1000, start = orbit - 100, crossings = 1300, latency = 128;
  const reg_write setup[] = {{0x0014, orbit}, {0x0008, 1}};
  int apb_errors = start_model(cfg, "readout", 9, 0, 0, r0, setup, 2);
  if (apb_errors < 0) return;

  int count = 0, aligned = 0, latest_index = -1;
  long long made = -1, accept_edge = base + 10 * 700 + 5, overwrite = -1, late_header = -1;
  long long first_serial = -1, old_copy = -1, old_start = -1, copy_edges[3] = {-1, -1, -1};
  int forms[3] = {0, 0, 0}, beats[3] = {0, 0, 0}, behind_old = 0;
  static signed char ring[6000];
  memset(ring, -1, sizeof(ring));
  long long end = base + 10LL * (crossings - 10);
  for (long long edge = r0; edge < end; edge++) {
    send_crossing(edge, base, crossings, start, orbit, &made);

    /* Two accepts of a window five crossings behind the latest record, one of a window 600 behind */
    if (edge == accept_edge || edge == accept_edge + 10 || edge == accept_edge + 20) {
      for (int i = count - 1; i >= 0 && latest_index < 0; i--)
        if (kept[i].edge + 9 <= accept_edge) latest_index = i;
      const kept_frame *latest = &kept[latest_index];
      aligned = (int)((latest->words[0][9] >> 48) & 1);
      int last = edge == accept_edge + 20 ? latest->crossing - 600 : latest->crossing - 5;
      first_serial = latest->serial - 9;
      l1c_model_l1a(edge, ((last - 2 + latency) % orbit + orbit) % orbit, 1, 0, 0);
    }
    l1c_model_advance(edge);
    long long frame_edge;
    int crossing, serial;
    while (l1c_model_frames_due(edge) > 0 && l1c_model_next_frame(&frame_edge, &crossing, &serial) &&
           count < 4096) {
      kept_frame *f = &kept[count++];
      f->edge = frame_edge;
      f->crossing = crossing;
      f->serial = serial;
      f->words[0][9] = (uint64_t)l1c_model_frame_word(0, 9);
      if (first_serial >= 0 && serial == first_serial + 512) overwrite = frame_edge + 9;
    }

    /* Event 0 shown at once, event 1 just after its first record is overwritten, after its copy */
    if (edge == accept_edge + 50) {
      int number;
      long long over, header;
      l1c_model_event_header(edge, 0);
      l1c_model_next_event(0, &beats[0], &number);
      forms[0] = l1c_model_event_forms();
      l1c_model_event_copy_edges(&old_start, &copy_edges[0], &over, &header);
    }
    if (overwrite >= 0 && edge == overwrite + 1) {
      int number;
      long long over, header;
      l1c_model_event_header(edge, 1);
      l1c_model_next_event(1, &beats[1], &number);
      forms[1] = l1c_model_event_forms();
      l1c_model_event_copy_edges(&old_start, &copy_edges[1], &over, &header);
      late_header = edge + 20;
    }

    /* Event 2, its window overwritten before the accept, holds busy through its copy edge + 3 */
    if (late_header >= 0 && edge == late_header) l1c_model_event_header(edge, 2);
    if (edge >= accept_edge + 20 && edge < accept_edge + 20 + 6000)
      ring[edge - accept_edge - 20] = (signed char)l1c_model_busy_ring(edge);
    long long old_copy_start;
    if (old_copy < 0) l1c_model_pending_copy(2, &old_copy_start, &old_copy);
    if (late_header >= 0 && edge == late_header + 4) {
      int number;
      long long over, header;
      l1c_model_next_event(2, &beats[2], &number);
      forms[2] = l1c_model_event_forms();
      behind_old = l1c_model_event_behind();
      l1c_model_event_copy_edges(&old_start, &copy_edges[2], &over, &header);
    }
  }
  long long copy_offset = copy_edges[2] - accept_edge - 20;
  int span_good = copy_edges[2] >= 0 && copy_edges[2] == old_copy && copy_offset + 4 < 6000;
  for (long long k = 0; span_good && k <= copy_offset + 4; k++)
    if (ring[k] != (k >= 14 && k <= copy_offset + 3)) span_good = 0;
  printf("    copy edges %lld %lld %lld after their accepts, event 1 overwritten %lld edges after its copy\n",
         copy_edges[0] - accept_edge, copy_edges[1] - accept_edge - 10, copy_offset,
         overwrite - copy_edges[1]);
  printf("    forms %d %d %d, beats %d %d %d, window 600 behind starts %d serials behind\n", forms[0],
         forms[1], forms[2], beats[0], beats[1], beats[2], behind_old);
  check(apb_errors == 0 && aligned, "aligned before the accepts");
  check(forms[0] == 1 && beats[0] == 31, "event shown before any overwrite goes with data");
  check(forms[1] == 1 && beats[1] == 31 && overwrite > copy_edges[1],
        "event overwritten after its copy edge and before its header goes with data");
  check(forms[2] == 2 && beats[2] == 1 && behind_old >= 512,
        "window overwritten before the accept goes without data");
  check(l1c_model_counter(0x0068) == 1, "CNT_NODATA counts the event without data");
  check(span_good, "busy from the ring lifetime set from the fourteenth edge after the old accept through its copy edge + 3");
}

/* Seventeen accepts into a stalled sink. Event 16 waits for a derandomizer slot, and the last beat
 * of event 0 is taken offset edges from the overwrite of the first crossing of event 16. Returns
 * the form of event 16, with its copy edge less the overwrite in copy and the forms of events 0 and
 * 1 in first and second. */
static int full_derandomizer_form(const char *cfg, int offset, long long *copy, int *first, int *second) {
  const long long r0 = 500, base = 700, accept_edge = base + 10 * 700 + 5;
  const int orbit = 1000, start = orbit - 100, crossings = 1400, latency = 128, events = 17;
  const reg_write setup[] = {{0x0014, orbit}, {0x0008, 1}};
  if (start_model(cfg, "readout", 9, 0, 0, r0, setup, 2)) return -1;
  int count = 0, fetched = 0, forms[17] = {0};
  long long made = -1, next_fetch = -1, overwrite = -1, start_edge = -1, copy_edge = -1;
  long long end = base + 10LL * (crossings - 10);
  for (long long edge = r0; edge < end && fetched < events; edge++) {
    send_crossing(edge, base, crossings, start, orbit, &made);

    /* Accept every crossing, each window five crossings behind the latest record */
    long long k = (edge - accept_edge) / 10;
    if (edge >= accept_edge && (edge - accept_edge) % 10 == 0 && k < events) {
      const kept_frame *latest = latest_record_kept(count, edge);
      if (!latest) return -1;
      l1c_model_l1a(edge, ((latest->crossing - 7 + latency) % orbit + orbit) % orbit, 1, 0, 0);
    }
    l1c_model_advance(edge);
    long long frame_edge;
    int crossing, serial;
    while (l1c_model_frames_due(edge) > 0 && l1c_model_next_frame(&frame_edge, &crossing, &serial) &&
           count < 4096) {
      kept_frame *f = &kept[count++];
      f->edge = frame_edge;
      f->crossing = crossing;
      f->serial = serial;
    }
    if (overwrite < 0 && edge > accept_edge + 10 * (events - 1)) {
      overwrite = l1c_model_window_overwrite(events - 1);
      if (overwrite >= 0) next_fetch = overwrite + offset;
    }

    /* Header of event 0 at once, then every event taken one edge after its header */
    if (edge == accept_edge + 50) l1c_model_event_header(edge, 0);
    if (next_fetch >= 0 && edge == next_fetch) {
      int beats, number;
      long long over, header;
      if (fetched > 0) l1c_model_event_header(edge - 1, fetched);
      l1c_model_next_event(fetched, &beats, &number);
      forms[fetched] = l1c_model_event_forms();
      if (fetched == events - 1) l1c_model_event_copy_edges(&start_edge, &copy_edge, &over, &header);
      fetched++;
      next_fetch = edge + 2;
    }
  }
  *first = forms[0];
  *second = forms[1];
  *copy = copy_edge - overwrite;
  if (start_edge != overwrite + offset + 1) return -1;
  return fetched == events ? forms[events - 1] : -1;
}

static void test_full_derandomizer(const char *cfg) {
  printf("full derandomizer\n");
  int first = 0, second = 0;
  long long before_copy = 0, at_copy = 0;
  int before = full_derandomizer_form(cfg, -8, &before_copy, &first, &second);
  check(before == L1C_MODEL_WITH_DATA && before_copy == -1 && first == L1C_MODEL_WITH_DATA &&
            second == L1C_MODEL_WITH_DATA,
        "last read one edge before the overwrite goes with data");
  int at = full_derandomizer_form(cfg, -7, &at_copy, &first, &second);
  printf("    event 16 form %d with its copy edge %lld from the overwrite, %d with it %lld from it\n",
         before, before_copy, at, at_copy);
  check(at == L1C_MODEL_WITHOUT_DATA && at_copy == 0, "last read at the overwrite goes without data");
}

/* Forty-eight accepts into a stalled sink fill the derandomizer and the descriptor queue. The last
 * beat of event 0 is taken slot_after edges after a 49th accept, which is kept with one edge and
 * dropped with two, and a 50th accept ten edges later goes the other way. Returns the edge of the
 * drop less the strobe of the 49th accept, with the number of skipped accepts and the order of the
 * drained events. */
static long long full_queue_case(const char *cfg, int slot_after, int *skipped_total, int *order_good) {
  const long long r0 = 500, base = 700, accept_edge = base + 10 * 700 + 5;
  const int orbit = 1000, start = orbit - 100, crossings = 900, latency = 128, held = 48;
  const long long release = accept_edge + 10 * (held + 1) + 100;
  const int dropped_number = slot_after == 1 ? held + 1 : held;
  const reg_write setup[] = {{0x0014, orbit}, {0x0008, 1}};
  if (start_model(cfg, "readout", 9, 0, 0, r0, setup, 2)) return -1000;
  int count = 0, number = 0;
  long long made = -1, next_fetch = accept_edge + 10 * held + slot_after, drop_edge = -1;
  long long end = base + 10LL * (crossings - 10);
  *skipped_total = 0;
  *order_good = 1;
  for (long long edge = r0; edge < end; edge++) {
    send_crossing(edge, base, crossings, start, orbit, &made);

    /* One accept per crossing, each window five crossings behind */
    long long k = (edge - accept_edge) / 10;
    if (edge >= accept_edge && (edge - accept_edge) % 10 == 0 && k < held + 2) {
      const kept_frame *latest = latest_record_kept(count, edge);
      if (!latest) return -1000;
      l1c_model_l1a(edge, ((latest->crossing - 7 + latency) % orbit + orbit) % orbit, 1, 0, 1);
    }
    l1c_model_advance(edge);
    long long frame_edge;
    int crossing, serial;
    while (l1c_model_frames_due(edge) > 0 && l1c_model_next_frame(&frame_edge, &crossing, &serial) &&
           count < 4096) {
      kept_frame *f = &kept[count++];
      f->edge = frame_edge;
      f->crossing = crossing;
      f->serial = serial;
    }
    if (drop_edge < 0 && l1c_model_accepts_dropped() > 0) drop_edge = edge;

    /* Event 0 at its chosen edge, the others from the release one edge after their header */
    if (number == dropped_number) number++;
    if (edge == next_fetch && number <= held + 1) {
      int beats, expected;
      l1c_model_event_header(edge - 1, number);
      int skipped = l1c_model_next_event(number, &beats, &expected);
      if (skipped < 0 || expected != number || beats != 31) *order_good = 0;
      if (skipped > 0) *skipped_total += skipped;
      number++;
      next_fetch = edge < release ? release : edge + 2;
    }
  }
  if (number != held + 2 || l1c_model_pending() != 0) *order_good = 0;
  return drop_edge - (accept_edge + 10 * held);
}

static void test_full_queue(const char *cfg) {
  printf("full descriptor queue\n");
  int skipped_kept = 0, skipped_dropped = 0, good_kept = 0, good_dropped = 0;
  long long kept_case = full_queue_case(cfg, 1, &skipped_kept, &good_kept);
  int counted_kept = l1c_model_counter(0x0064);
  long long dropped_case = full_queue_case(cfg, 2, &skipped_dropped, &good_dropped);
  int counted_dropped = l1c_model_counter(0x0064);
  printf("    slot freed one edge after the 49th accept: drop at %lld from its strobe, two edges: %lld\n",
         kept_case, dropped_case);
  printf("    CNT_DROPPED %d and %d, skipped %d and %d, order %d and %d\n", counted_kept, counted_dropped,
         skipped_kept, skipped_dropped, good_kept, good_dropped);
  check(kept_case == 13 && counted_kept == 1 && skipped_kept == 0 && good_kept,
        "49th accept kept with a slot freed at its first edge, the 50th dropped at its third edge");
  check(dropped_case == 3 && counted_dropped == 1 && skipped_dropped == 1 && good_dropped,
        "49th accept dropped at its third edge with a slot freed at its second edge, the 50th kept");
}

/* An event whose one-crossing window lies 15 crossings ahead waits for its record, and the accept
 * after it has a window 400 serials behind. Busy from the ring lifetime is set for the younger
 * window alone from the fourteenth edge after its strobe, and its copy follows the older one. */
static void test_younger_busy(const char *cfg) {
  printf("younger window\n");
  const long long r0 = 500, base = 700, accept_edge = base + 10 * 700 + 5;
  const int orbit = 1000, start = orbit - 100, crossings = 900, latency = 128;
  const reg_write setup[] = {{0x0014, orbit}, {0x002C, 0x01}, {0x0008, 1}};
  int apb_errors = start_model(cfg, "readout", 9, 0, 0, r0, setup, 3);
  if (apb_errors < 0) return;

  int count = 0, ring_good = 1, younger_first = 0, forms[2] = {0, 0}, beats[2] = {0, 0};
  long long made = -1, ahead_serial = -1, copies[2] = {-1, -1}, starts[2] = {-1, -1};
  long long end = base + 10LL * (crossings - 10);
  const long long second = accept_edge + 30;
  for (long long edge = r0; edge < end; edge++) {
    send_crossing(edge, base, crossings, start, orbit, &made);
    if (edge == accept_edge || edge == second) {
      const kept_frame *latest = latest_record_kept(count, edge);
      if (!latest) {
        check(0, "a record in the ring before the accepts");
        return;
      }
      int crossing = edge == accept_edge ? latest->crossing + 15 : latest->crossing - 400;
      if (edge == accept_edge) ahead_serial = latest->serial + 15;
      l1c_model_l1a(edge, ((crossing + latency) % orbit + orbit) % orbit, 1, 0, 0);
    }
    l1c_model_advance(edge);
    long long frame_edge;
    int crossing, serial;
    while (l1c_model_frames_due(edge) > 0 && l1c_model_next_frame(&frame_edge, &crossing, &serial) &&
           count < 4096) {
      kept_frame *f = &kept[count++];
      f->edge = frame_edge;
      f->crossing = crossing;
      f->serial = serial;
    }
    for (int k = 0; k < 2; k++)
      if (copies[k] < 0) l1c_model_pending_copy(k, &starts[k], &copies[k]);

    /* Busy from the ring lifetime, set from A + 14 of the second accept through its G + 3 */
    int ring = l1c_model_busy_ring(edge);
    if (edge >= second && (copies[1] < 0 || edge <= copies[1] + 4)) {
      int expected = edge >= second + 14 && (copies[1] < 0 || edge <= copies[1] + 3);
      if (ring != expected) ring_good = 0;
      if (edge == second + 14) younger_first = l1c_model_busy_ring_younger();
    }

    /* Both events taken after the second copy */
    if (copies[1] >= 0 && edge == copies[1] + 10) {
      int number;
      for (int k = 0; k < 2; k++) {
        l1c_model_event_header(edge + 2 * k, k);
        l1c_model_next_event(k, &beats[k], &number);
        forms[k] = l1c_model_event_forms();
      }
    }
  }
  long long ahead_written = -1;
  for (int i = 0; i < count; i++)
    if (kept[i].serial == ahead_serial) ahead_written = kept[i].edge + 9;
  printf("    ahead window written at %lld, copied from %lld to %lld, the next copied from %lld to %lld\n",
         ahead_written, starts[0], copies[0], starts[1], copies[1]);
  check(apb_errors == 0, "configuration writes accepted");
  check(starts[0] == accept_edge + 13 && ahead_written > starts[0] && copies[0] == ahead_written + 2,
        "window ahead read at the second edge after its record is written");
  check(starts[1] == copies[0] + 2 && copies[1] == starts[1] + 2,
        "next copy two edges after the copy edge before it");
  check(ring_good && younger_first, "busy from the ring lifetime of the younger window alone, A + 14 to G + 3");
  check(forms[0] == 1 && forms[1] == 1 && beats[0] == 7 && beats[1] == 7, "both events with data");
}

/* Busy from reset, a disabled readout, the BC0 wait and a phase error, each at its own edges */
static void test_busy_causes(const char *cfg) {
  printf("busy causes\n");
  const long long r0 = 100, bc0 = r0 + 60, enable = r0 + 103, disable = r0 + 201, again = r0 + 205;
  const long long glitch = r0 + 305, end = r0 + 600;
  if (start_model(cfg, "readout", 11, 0, 0, r0, NULL, 0)) return;
  int bits[700], errors = 0;
  long long cleared = -1;
  for (long long edge = r0; edge < end; edge++) {
    l1c_model_advance(edge);

    /* strobes every ten edges, one of them five edges off its phase */
    long long strobe = edge == glitch ? glitch : (edge - r0) % 10 == 0 && edge > r0 ? edge : -1;
    if (strobe >= 0) {
      int was_error = l1c_model_fc_state(&(int){0}, &(long long){0}) >> 1;
      l1c_model_fc_strobe(edge, l1c_hamming_encode(edge == bc0 ? 1 : 0));
      int now_error = l1c_model_fc_state(&(int){0}, &(long long){0}) >> 1;
      if (was_error && !now_error) cleared = edge;
    }

    /* enable, then disable and enable again four edges later */
    if (edge == enable || edge == again) errors += l1c_model_apb_write(edge, 0x0008, 1, 0xF);
    if (edge == disable) errors += l1c_model_apb_write(edge, 0x0008, 0, 0xF);
    bits[edge - r0] = l1c_model_busy(edge);
  }
#define BIT(edge, mask) ((bits[(edge) - r0] & (mask)) != 0)
  check(!errors, "busy cause writes taken");
  check(BIT(r0, 4) && !BIT(r0 + 1, 4), "reset holds busy through R0");
  check(BIT(bc0 + 2, 64) && !BIT(bc0 + 3, 64), "the BC0 wait holds busy through b + 2");
  check(BIT(enable + 2, 16) && !BIT(enable + 3, 16), "an enabling write holds busy through W + 2");
  check(!BIT(disable + 1, 16) && BIT(disable + 2, 16), "a disabling write sets busy from W + 2");
  check(BIT(again + 2, 16) && !BIT(again + 3, 16) && bits[again + 3 - r0] == 0,
        "busy clear from W + 3 after the second enable");
  check(!BIT(glitch + 2, 32) && BIT(glitch + 3, 32), "a strobe off its phase sets busy from f + 3");
  check(cleared > glitch && BIT(cleared + 2, 32) && !BIT(cleared + 3, 32),
        "the clearing strobe holds busy through f' + 2");
#undef BIT
}

/* Counter width and clearing */
static void test_counters(const char *cfg) {
  printf("counters\n");
  const long long r0 = 100, base = 200;

  /* Keep the block unaligned so that only lane 0 counts */
  int errors = start_model(cfg, "links", 1, 0, 0, r0, &(reg_write){0x001C, 0x7FFFFFF}, 1);
  if (errors < 0) return;

  /* Refused accepts */
  int refused_top = 0;
  for (int i = 0; i < 70000; i++) {
    l1c_model_l1a(r0 + 4, 0, 0, 1, 1);
    if (i == 65533) refused_top = l1c_model_counter(0x006C);
  }
  check(refused_top == 0xFFFE && l1c_model_counter(0x006C) == 0xFFFF,
        "CNT_REFUSED counts to 0xFFFF and holds after 70000 accepts");
  errors += l1c_model_apb_write(r0 + 6, 0x006C, 0x5A5A, 0x1);
  check(l1c_model_counter(0x006C) == 0, "CNT_REFUSED cleared by a write of any data");

  /* Lane 0 locks, then sees nine stray headers per crossing */
  const int crossings = 7400, stray_from = 10;
  int header_mid = -1;
  for (int s = 0; s < crossings; s++) {
    long long edge = base + 10LL * s;
    l1c_model_lane_frame(s, 0, edge, 0x3FF, 1, s % 3564, -1, -1);
    if (s >= stray_from)
      for (int k = 1; k <= 9; k++) l1c_model_lane_frame(s, 0, edge + k, 0x001, 1, s % 3564, -1, -1);
    l1c_model_advance(edge + 9);
    if (s == stray_from + 999) header_mid = l1c_model_counter(0x0104);
  }
  printf("    lane 0 header errors %d after 1000 crossings, %d after %d\n", header_mid,
         l1c_model_counter(0x0104), crossings - stray_from);
  check(header_mid == 9000, "LANE_HEADER counts every stray header");
  check(l1c_model_counter(0x0104) == 0xFFFF, "LANE_HEADER holds at 0xFFFF");
  long long edge = base + 10LL * crossings;
  errors += l1c_model_apb_write(edge, 0x0104, 0, 0xF);
  check(l1c_model_counter(0x0104) == 0 && l1c_model_counter(0x0100) == 0,
        "LANE_HEADER cleared by a write, its neighbours untouched");
  check(errors == 0, "counter and LANE_MASK writes accepted");
}

/* End of the lock wait by a timeout written during it, reported in the testbench's order: the
 * write that ends at an edge before that edge's lane words. Lane 5 stays silent, so only the
 * timeout ends the wait, and the earliest crossing zero falls 15 or 16 edges after its end. */
static void test_lock_wait_case(const char *cfg, int after_end) {
  const long long r0 = 10, base = 20;
  const int orbit = 16, start = 0;
  const reg_write setup[] = {{0x0014, orbit}, {0x0020, 0x00640304}};
  int errors = start_model(cfg, "pileup", 2, 0, 0, r0, setup, 2);
  if (errors < 0) return;
  long long made = -1, write_at = -1;

  /* Realign after the first alignment, then lower the timeout from 100 crossings to one so that
   * the wait ends at the write, after_end edges before a crossing zero */
  long long zero = base + 10LL * orbit * 12, realign = -1;
  write_at = zero - after_end;
  realign = write_at - 40;
  int windows_before = -1;
  for (long long edge = r0; edge < zero + 10LL * orbit * 2; edge++) {
    if ((edge - base) % 10 == 0 && edge >= base) {
      long long seq = (edge - base) / 10;
      for (; made < seq; made++) l1c_model_make_crossing(made + 1, (int)((made + 1 + start) % orbit));
      for (int l = 0; l < L1C_TOWER_LANES; l++)
        if (l != 5 || edge < realign - 100)
          l1c_model_lane_frame(seq, l, edge, 0x3FF, 1, (int)((seq + start) % orbit), -1, -1);
    }
    if (edge == write_at) l1c_model_apb_ending(edge, 0x0020, 0x00010304, 0xF);
    l1c_model_advance(edge);
    if (edge == realign - 1) {
      long long wait_end, first_zero, window_open;
      windows_before = l1c_model_alignment_edges(&wait_end, &first_zero, &window_open);
      errors += l1c_model_apb_write(edge, 0x0008, 2, 0xF);
    }
    if (edge == write_at) errors += l1c_model_apb_write(edge, 0x0020, 0x00010304, 0xF);
  }
  long long wait_end, first_zero, window_open;
  int windows = l1c_model_alignment_edges(&wait_end, &first_zero, &window_open);
  long long window_wanted = after_end >= 16 ? zero : zero + 10LL * orbit;
  printf("    crossing zero %d edges after the write: wait ended at %lld (write at %lld), window at %lld\n",
         after_end, wait_end, write_at, window_open);
  check(errors == 0 && windows_before >= 1 && windows == windows_before + 1 && wait_end == write_at &&
            window_open == window_wanted,
        after_end >= 16 ? "timeout written during the wait ends it at its pready_o, window 16 edges on"
                        : "a crossing zero 15 edges after that end waits for the next orbit");
}

static void test_lock_wait(const char *cfg) {
  printf("lock wait\n");
  test_lock_wait_case(cfg, 16);
  test_lock_wait_case(cfg, 15);
}

/* Rate interval settings written at and next to closing edges, with no lanes */
static int rate_value(long long edge, int addr) {
  int data = -1;
  l1c_model_rate_read(edge, addr, &data);
  return data;
}

static void test_rates(const char *cfg) {
  printf("rate settings\n");

  /* Strobes every ten edges from edge 15, BC0 on every fifth, so an orbit is 50 edges */
  const long long r0 = 10, first = 15;
  const int bc0 = l1c_model_fc_encode(1), plain = l1c_model_fc_encode(0);
  if (start_model(cfg, "pileup", 1, 0, 0, r0, NULL, 0)) return;
  long long close[8];
  int closes = 0, status_before[8], status_after[8], length_read = -1, l1a_at_close = -1;
  for (int i = 0; i < 8; i++) status_before[i] = status_after[i] = -1;
  long long strobe = first;
  for (; strobe < first + 50 * 40 && closes < 4; strobe += 10) {
    int is_bc0 = (strobe - first) % 50 == 40;
    int status = rate_value(strobe, 0x0910);
    l1c_model_fc_strobe(strobe, is_bc0 ? bc0 : plain);
    if (!is_bc0) continue;

    /* Tell the closes from the RATE_STATUS reads set up three and four edges later */
    status_before[closes] = rate_value(strobe + 3, 0x0910);
    status_after[closes] = rate_value(strobe + 4, 0x0910);
    if (status_after[closes] == status + 1) {
      close[closes] = strobe;
      if (closes == 0) l1c_model_rate_write(strobe, 0x0900, 3, 0xF);
      if (closes == 1) {
        l1c_model_rate_write(strobe + 1, 0x0900, 2, 0xF);
        length_read = rate_value(strobe + 1, 0x0900);
      }
      closes++;
    }
  }
  printf("    closes at %lld, %lld, %lld, %lld\n", close[0], close[1], close[2], close[3]);
  check(closes >= 4 && close[1] - close[0] == 150, "a length written at the closing edge applies to the next interval");
  check(closes >= 4 && close[2] - close[1] == 150 && close[3] - close[2] == 100 && length_read == 2,
        "a length written one edge after the closing edge waits one interval");
  check(status_before[0] == 0 && status_after[0] == 1, "RATE_STATUS changes at the fourth edge after the close");

  /* An accept at the closing edge belongs to the closing interval */
  long long c = close[3] + 100;
  for (; strobe < c; strobe += 10) l1c_model_fc_strobe(strobe, (strobe - first) % 50 == 40 ? bc0 : plain);
  int before = rate_value(c, 0x092C);
  l1c_model_fc_strobe(c, bc0);
  l1c_model_l1a(c, 0, 0, 0, 0);
  int still_old = rate_value(c + 3, 0x092C);
  l1a_at_close = rate_value(c + 4, 0x092C);
  check(before == 0 && still_old == 0 && l1a_at_close == 1,
        "an accept at the closing edge counts in the closing interval");
}

/* Rejection rule, counts and pileup on hand-built towers */
static uint16_t tower(int ecal, int hcal) { return (uint16_t)(ecal | hcal << 8); }

static void test_rejection(const char *cfg) {
  printf("rejection\n");
  l1c_params params;
  if (load_params(cfg, &params)) return;
  static uint16_t raw[L1C_ROWS][L1C_COLS];
  static uint8_t timing[L1C_ROWS][L1C_COLS];
  static l1c_result result, plain;
  memset(raw, 0, sizeof(raw));
  memset(timing, 0, sizeof(timing));
  params.reject_mask[0] = params.reject_mask[1] = 0xFFFFFFFFu & ~(1u << 20);
  params.ceiling[0] = 16;
  params.ceiling[1] = 32;

  /* Put single deposits two rows apart in one column each, so no two share a window */
  raw[6][8] = tower(16, 0), timing[6][8] = L1C_TIMING_ECAL;    /* at the ceiling, rejected */
  raw[6][12] = tower(17, 0), timing[6][12] = L1C_TIMING_ECAL;  /* above it, kept */
  raw[6][20] = tower(10, 0), timing[6][20] = L1C_TIMING_ECAL;  /* column not enabled, kept */
  raw[6][24] = tower(20, 30), timing[6][24] = L1C_TIMING_ECAL | L1C_TIMING_HCAL; /* HCAL only */
  raw[12][8] = tower(12, 40), timing[12][8] = L1C_TIMING_ECAL; /* ECAL only */
  raw[12][16] = tower(0, 20), timing[12][16] = 0;              /* no bit, kept */
  raw[2][16] = tower(9, 9), timing[2][16] = L1C_TIMING_ECAL | L1C_TIMING_HCAL; /* halo row */
  l1c_evaluate_timing(&params, 0, 1, raw, timing, &result);
  l1c_evaluate(&params, 0, 1, raw, &plain);
  printf("    flagged %d/%d rejected %d/%d\n", result.flagged[0], result.flagged[1], result.rejected[0],
         result.rejected[1]);
  check(result.flagged[0] == 5 && result.flagged[1] == 1 && result.rejected[0] == 2 &&
            result.rejected[1] == 1,
        "core deposits flagged and rejected, halo left out of the counts");
  check(plain.flagged[0] == 0 && plain.rejected[0] == 0, "no timing bits, nothing flagged");

  /* A saturated deposit stays, by raw 255 or by a clamp */
  memset(raw, 0, sizeof(raw));
  memset(timing, 0, sizeof(timing));
  params.ceiling[0] = params.ceiling[1] = 255;
  raw[8][10] = tower(255, 0), timing[8][10] = L1C_TIMING_ECAL;
  params.cal[1][14][0] = 0xFFFFFFFFu;
  params.cal[1][14][1] = 0xFFFFu;
  params.cal[1][14][2] = 0;
  params.cal[1][14][3] = 0x00FFFFFFu;
  raw[14][14] = tower(0, 200), timing[14][14] = L1C_TIMING_HCAL;
  raw[16][22] = tower(254, 0), timing[16][22] = L1C_TIMING_ECAL;
  l1c_evaluate_timing(&params, 0, 1, raw, timing, &result);
  check(result.flagged[0] == 2 && result.flagged[1] == 1 && result.rejected[0] == 1 &&
            result.rejected[1] == 0,
        "raw 255 and a clamped deposit are never rejected, raw 254 is");
  check(result.sum_word[0] >> 31, "saturated deposits keep their flag in the sums");

  /* Pileup from the towers after rejection: one column of 18 core towers */
  load_params(cfg, &params);
  params.reject_mask[0] = params.reject_mask[1] = 0xFFFFFFFFu;
  params.ceiling[0] = params.ceiling[1] = 32;
  memset(raw, 0, sizeof(raw));
  memset(timing, 0, sizeof(timing));
  int col = 20;
  for (int r = L1C_CORE_ROW0; r < L1C_CORE_ROW0 + L1C_CORE_ROWS; r++) raw[r][col] = tower(2, 1);
  raw[5][col] = tower(20, 40), timing[5][col] = L1C_TIMING_ECAL;  /* T 5120 stays above 768 */
  raw[9][col] = tower(10, 0), timing[9][col] = L1C_TIMING_ECAL;   /* drops below, takes part */
  raw[13][col] = tower(5, 3), timing[13][col] = L1C_TIMING_HCAL;
  l1c_evaluate_timing(&params, 0, 1, raw, timing, &result);
  int64_t sum = 15 * 3 * 128 + 0 + 5 * 128, count = 17;
  int64_t reciprocal = (((int64_t)1 << 23) + count) / (2 * count);
  printf("    rho %lld expected %lld\n", (long long)result.rho[col], (long long)((sum * reciprocal) >> 20));
  check(result.rho[col] == (sum * reciprocal) >> 20,
        "rho from the towers after rejection, a rejected deposit moves its tower across the threshold");
}

/* The oot scene against the pileup scene */
static void test_oot_scene(const char *cfg) {
  printf("out-of-time scene\n");
  static l1c_global_grid grid, in_time, pileup;
  static l1c_timing_grid timing;
  l1c_scene oot = {L1C_SCENE_OOT, 11, -1, -1, -1, 1, 0, L1C_OOT_MEAN_DEFAULT};
  l1c_scene plain = {L1C_SCENE_PILEUP, 11, -1, -1, -1, 1, 0, 0};
  int same = 1, bits_right = 1, zero_same = 1;
  long flagged = 0, towers = 0;
  for (int seq = 0; seq < 50; seq++) {
    l1c_scene_draw_timing(&oot, (uint64_t)seq, grid, timing, in_time);
    l1c_scene_draw(&plain, (uint64_t)seq, pileup);
    if (memcmp(in_time, pileup, sizeof(pileup))) same = 0;
    for (int p = 0; p < L1C_GLOBAL_PHI; p++)
      for (int e = 0; e < L1C_GLOBAL_ETA; e++)
        for (int kind = 0; kind < 2; kind++) {
          int total = kind ? grid[p][e] >> 8 : grid[p][e] & 0xFF;
          int part = kind ? in_time[p][e] >> 8 : in_time[p][e] & 0xFF;
          int bit = (timing[p][e] >> kind) & 1;
          if (total < 255 && bit != (total - part > part)) bits_right = 0;
          flagged += bit;
          towers++;
        }
  }
  oot.oot_mean = 0;
  for (int seq = 0; seq < 10; seq++) {
    l1c_scene_draw_timing(&oot, (uint64_t)seq, grid, timing, NULL);
    l1c_scene_draw(&plain, (uint64_t)seq, pileup);
    if (memcmp(grid, pileup, sizeof(pileup))) zero_same = 0;
    for (int p = 0; p < L1C_GLOBAL_PHI; p++)
      for (int e = 0; e < L1C_GLOBAL_ETA; e++)
        if (timing[p][e]) zero_same = 0;
  }
  printf("    %ld of %ld deposits flagged\n", flagged, towers);
  check(same, "in-time towers equal the pileup scene of the same seed");
  check(bits_right && flagged > 0, "a bit is set where the out-of-time part exceeds the in-time part");
  check(zero_same, "an out-of-time mean of 0 gives the pileup scene without bits");

  /* Residual target and study on the scene, with rejection on and off */
  l1c_params params;
  if (load_params(cfg, &params)) return;
  static l1c_study study;
  memset(&study, 0, sizeof(study));
  oot.oot_mean = L1C_OOT_MEAN_DEFAULT;
  oot.quadrant = 1;
  oot.side = 1;
  for (int seq = 0; seq < 2000; seq++) l1c_study_crossing(&study, &params, &oot, (uint64_t)seq);
  l1c_study_print(&study, stdout);
  for (int on = 0; on < 2; on++)
    for (int cls = 0; cls < 2; cls++) {
      char text[80];
      snprintf(text, sizeof(text), "%s within max(1 LSB, 1%%) of double, rejection %s",
               cls ? "e/gamma" : "jets", on ? "on" : "off");
      check(study.residual_objects[on][cls] > (cls ? 200 : 500) &&
                study.residual_within[on][cls] >= 0.995 * study.residual_objects[on][cls],
            text);
    }
  check(study.residual_worst[1][1] <= 0.5 && study.residual_worst[0][1] <= 0.5,
        "e/gamma residual at most half an LSB with rejection");
  check(study.excess[1][0] / study.matched[1][0] < study.excess[0][0] / study.matched[0][0] &&
            study.excess[1][1] / study.matched[1][1] < study.excess[0][1] / study.matched[0][1],
        "rejection lowers the mean excess of jets and e/gamma over the in-time truth");
}

/* Registers of the timing lanes and the rejection */
static void test_timing_registers(const char *cfg) {
  printf("timing registers\n");
  const long long r0 = 100;
  if (start_model(cfg, "pileup", 1, 0, 0, r0, NULL, 0)) return;
  int data = 0, error = 0, good = 1;
  l1c_model_apb_read(r0 + 1, 0x001C, &data, &error);
  check(data == 0x07000000 && !error, "LANE_MASK resets with the timing lanes masked");
  l1c_model_apb_read(r0 + 4, 0x0004, &data, &error);
  check(data == 0x00010100, "VERSION 0x00010100");
  const int reset[3][2] = {{0x1030, 0}, {0x1034, 0}, {0x1038, 0xFFFF}};
  for (int i = 0; i < 3; i++) {
    l1c_model_apb_read(r0 + 7, reset[i][0], &data, &error);
    good = good && data == reset[i][1] && !error;
    l1c_model_apb_read(r0 + 7, reset[i][0] + 0x2000, &data, &error);
    good = good && data == reset[i][1] && !error;
  }
  check(good, "REJECT_ECAL, REJECT_HCAL and REJECT_CEILING reset, with their mirrors");
  int errors = l1c_model_apb_write(r0 + 10, 0x1038, (int)0xFFFF1234u, 0xF);
  errors += l1c_model_apb_write(r0 + 13, 0x1030, (int)0x80000001u, 0xF);
  errors += l1c_model_apb_write(r0 + 16, 0x001C, -1, 0xF);
  int ceiling = 0, ceiling_mirror = 0, mask = 0, mask_mirror = 0, lanes = 0;
  l1c_model_apb_read(r0 + 19, 0x1038, &ceiling, &error);
  l1c_model_apb_read(r0 + 19, 0x3038, &ceiling_mirror, &error);
  l1c_model_apb_read(r0 + 19, 0x1030, &mask, &error);
  l1c_model_apb_read(r0 + 19, 0x3030, &mask_mirror, &error);
  l1c_model_apb_read(r0 + 19, 0x001C, &lanes, &error);
  check(errors == 0 && ceiling == 0x1234 && ceiling_mirror == 0xFFFF && mask == (int)0x80000001u &&
            mask_mirror == 0,
        "rejection writes reach the shadow bank, 31:16 of REJECT_CEILING read zero");
  check(lanes == 0x07FFFFFF, "LANE_MASK holds 27 bits");
  check(l1c_model_counter(0x02AC) == 0 && l1c_model_counter(0x02B0) == -1,
        "lane counters end with lane 26 at 0x02AC");
  check(l1c_model_rate_read(r0 + 22, 0x093C, &data) == 1 && data == 0 &&
            l1c_model_rate_read(r0 + 22, 0x0940, &data) == 1 && data == 0,
        "RATE_REJECT_ECAL and RATE_REJECT_HCAL predicted, zero after reset");

  /* Knobs: reject 0 clears the masks of the APB list, the ceilings stay */
  int cleared = l1c_model_init("cfg/oot.cfg", "oot", 1, -1, -1, -1, -1, -1) == 0 &&
                l1c_model_oot_knobs(50, 0) == 0 && l1c_model_oot_knobs(50, 2) < 0;
  int writes = 0;
  for (int i = 0; i < l1c_model_apb_count(); i++) {
    int addr, value;
    l1c_model_apb_get(i, &addr, &value);
    int want = addr == 0x1038 ? 0x1010 : 0;
    if (addr == 0x1030 || addr == 0x1034 || addr == 0x1038 || addr == 0x001C) {
      writes++;
      if (value != want) cleared = 0;
    }
  }
  check(cleared && writes == 4, "--reject 0 writes zero rejection masks, a bad knob is refused");
}

/* Timing lanes through the DPI functions: frames, link status, counts, rates */
static void expected_timing(const l1c_scene *scene, long long s, uint16_t raw[L1C_ROWS][L1C_COLS],
                            uint8_t timing[L1C_ROWS][L1C_COLS]) {
  static l1c_global_grid grid;
  static l1c_timing_grid timing_grid;
  l1c_scene_draw_timing(scene, (uint64_t)s, grid, timing_grid, NULL);
  l1c_chip_view(grid, scene->quadrant, scene->side, raw);
  l1c_chip_timing(timing_grid, scene->quadrant, scene->side, timing);
}

static void test_timing_lanes(const char *cfg, int unmasked) {
  printf("timing lanes, %s\n", cfg);
  const long long r0 = 1000, base = 1200;
  if (start_model(cfg, "oot", 5, 1, 1, r0, NULL, 0)) return;
  l1c_config config;
  l1c_config_load(cfg, &config);
  l1c_params params;
  l1c_params_from_bank(config.bank, &params);
  int orbit = (int)config.global[L1C_G_ORBIT];
  int relock = (int)(config.global[L1C_G_LOCK] & 0xF) - 1;
  l1c_scene scene = {L1C_SCENE_OOT, 5, -1, -1, -1, 1, 1, L1C_OOT_MEAN_DEFAULT};

  /* Lane words against the scene */
  static uint16_t raw[L1C_ROWS][L1C_COLS];
  static uint8_t timing[L1C_ROWS][L1C_COLS];
  l1c_model_make_crossing(0, orbit - 150);
  expected_timing(&scene, 0, raw, timing);
  int words_good = 1;
  for (int t = 0; t < L1C_TIMING_LANES; t++)
    for (int g = 0; g < 9; g++) {
      uint64_t want = 0;
      int row = 3 * g + t;
      for (int c = 0; c < L1C_COLS && row < L1C_ROWS; c++) want |= (uint64_t)timing[row][c] << (2 * c);
      if ((uint64_t)l1c_model_lane_word(0, L1C_TOWER_LANES + t, g + 1) != want) words_good = 0;
    }
  uint64_t header = (uint64_t)l1c_model_lane_word(0, 26, 0);
  check(words_good && ((header >> 8) & 0xFF) == 26, "timing lane words: row 3g + t, ECAL bit 2c, HCAL 2c + 1");

  const int crossings = 600, start = orbit - 150, drop_lane = 25, drop_from = 300, drop_to = 303;
  const int flip_lane = 26, flip_seq = 320, flip_word = 3, flip_bit = 10;
  int skew[L1C_LANES];
  uint64_t state = 41;
  for (int l = 0; l < L1C_LANES; l++) skew[l] = (int)(l1c_splitmix64(&state) % 17);
  skew[0] = skew[26] = 16;
  int apb_index = 0, apb_errors = 0;
  long long next_apb = r0 + 2, made = 0;
  int frames = 0, aligned = 0, checked = 0, status_errors = 0, content_errors = 0, count_errors = 0;
  int latency = (int)config.global[L1C_G_L1A_LATENCY], event_good = 0;
  static uint64_t count_words[600][2];
  long long rejected_sum[2] = {0, 0}, flagged_total = 0, end = base + 10LL * crossings + 200;
  static l1c_result expected;
  for (long long edge = r0; edge < end; edge++) {
    long long seq = (edge - base) / 10;
    for (long long s = seq - 2; s <= seq; s++) {
      if (s < 0 || s >= crossings) continue;
      if (s > made) {
        made = s;
        l1c_model_make_crossing(s, (int)((s + start) % orbit));
      }
      for (int l = 0; l < L1C_LANES; l++) {
        if (base + 10 * s + skew[l] != edge) continue;
        if (l == drop_lane && s >= drop_from && s <= drop_to) continue;
        int flipped = l == flip_lane && s == flip_seq;
        l1c_model_lane_frame(s, l, edge, 0x3FF, 1, (int)((s + start) % orbit), flipped ? flip_word : -1,
                             flipped ? flip_bit : -1);
      }
    }
    if (apb_index < l1c_model_apb_count() && edge == next_apb) {
      int addr, data;
      l1c_model_apb_get(apb_index++, &addr, &data);
      apb_errors += l1c_model_apb_write(edge, addr, data, 0xF);
      next_apb = edge + 3;
    }
    /* Accept the window around the flipped crossing once it is read */
    if (edge == base + 10 * (flip_seq + 50))
      l1c_model_l1a(edge, (flip_seq + start + latency) % orbit, 3, 0, 0);
    l1c_model_advance(edge);
    if (edge == base + 10 * (flip_seq + 70)) {
      int beats, number, good = l1c_model_next_event(0, &beats, &number) == 0 && beats == 31;
      uint64_t header = (uint64_t)l1c_model_event_word(0, 0);
      good = good && ((header >> 60) & 1) == (uint64_t)unmasked;
      for (int i = 0; i < 5 && good; i++)
        for (int w = 2; w <= 3; w++)
          if ((uint64_t)l1c_model_event_word(1 + 6 * i + 5, w) != count_words[flip_seq - 2 + i][w - 2]) good = 0;
      event_good = good;
    }

    long long frame_edge;
    int crossing, serial;
    while (l1c_model_frames_due(edge) > 0 && l1c_model_next_frame(&frame_edge, &crossing, &serial)) {
      frames++;
      uint64_t status = (uint64_t)l1c_model_frame_word(0, 9);
      int counts[4];
      l1c_model_frame_timing(&counts[0], &counts[1], &counts[2], &counts[3]);
      if (frame_edge + 9 < end - 20) {
        rejected_sum[0] += counts[2];
        rejected_sum[1] += counts[3];
      }
      flagged_total += counts[0] + counts[1];
      if ((status >> 48) & 1) aligned++;
      if (!((status >> 48) & 1) || !((status >> 50) & 1)) continue;
      /* The last crossing has no next header, so every lane has a CRC error */
      long long s = ((crossing - start) % orbit + orbit) % orbit;
      if (s >= crossings - 1) continue;
      count_words[s][0] = (uint64_t)counts[0] | (uint64_t)counts[1] << 32;
      count_words[s][1] = (uint64_t)counts[2] | (uint64_t)counts[3] << 32;

      /* Expected status and timing bits of the crossing */
      expected_timing(&scene, s, raw, timing);
      uint64_t want = 1ull << 48 | 1ull << 50 | (unmasked ? 0 : TIMING_MISSING);
      if (unmasked && s >= drop_from && s <= drop_to + relock) {
        want |= 1ull << 53;
        for (int g = 0; g < 9; g++)
          if (3 * g + 1 < L1C_ROWS) memset(timing[3 * g + 1], 0, L1C_COLS);
      }
      if (unmasked && s == drop_from - 1) want |= 1ull << 54;
      if (unmasked && s == flip_seq) {
        want |= 1ull << 56;
        timing[3 * (flip_word - 1) + 2][flip_bit / 2] ^= (uint8_t)(1u << (flip_bit % 2));
      }
      if (!unmasked) memset(timing, 0, sizeof(timing));
      if (status != want) {
        if (status_errors++ < 3)
          printf("    seq %lld status %016llX expected %016llX\n", s, (unsigned long long)status,
                 (unsigned long long)want);
      }
      l1c_evaluate_timing(&params, 1, 1, raw, timing, &expected);
      uint64_t jets = expected.jet_count ? l1c_object_word(&expected.jet[0]) : 0;
      if (expected.jet_count > 1) jets |= (uint64_t)l1c_object_word(&expected.jet[1]) << 32;
      uint64_t sums = (uint64_t)expected.sum_word[0] | (uint64_t)expected.sum_word[1] << 32;
      if ((uint64_t)l1c_model_frame_word(0, 1) != jets || (uint64_t)l1c_model_frame_word(2, 7) != sums)
        content_errors++;
      if (counts[0] != expected.flagged[0] || counts[1] != expected.flagged[1] ||
          counts[2] != expected.rejected[0] || counts[3] != expected.rejected[1])
        count_errors++;
      checked++;
    }
  }

  /* One BC0 closes the first rate interval over every frame counted so far */
  long long close = end - 20;
  l1c_model_fc_strobe(close, l1c_model_fc_encode(1));
  int rate_ecal = -1, rate_hcal = -1;
  l1c_model_rate_read(close + 4, 0x093C, &rate_ecal);
  l1c_model_rate_read(close + 4, 0x0940, &rate_hcal);
  printf("    %d frames, %d aligned, %d compared, flagged %lld, rejected %lld ECAL %lld HCAL, rates %d %d\n", frames,
         aligned, checked, flagged_total, rejected_sum[0], rejected_sum[1], rate_ecal, rate_hcal);
  check(apb_errors == 0 && checked > 250, "configuration accepted and frames aligned on the file bank");
  check(status_errors == 0, unmasked ? "link quality bits 51 to 56 for a dropped and a flipped timing lane"
                                     : "masked timing lanes show as missing");
  check(content_errors == 0 && count_errors == 0,
        unmasked ? "objects, sums and counts equal a direct evaluation with the bits that arrived"
                 : "masked timing lanes give zero bits and zero counts");
  check(unmasked ? flagged_total > 0 && rejected_sum[0] > 0 && rejected_sum[1] > 0 : flagged_total == 0,
        unmasked ? "deposits flagged and rejected in both kinds" : "nothing flagged");
  check(rate_ecal == rejected_sum[0] && rate_hcal == rejected_sum[1],
        "RATE_REJECT_ECAL and RATE_REJECT_HCAL sum record word 23 over the interval");
  check(event_good, unmasked ? "event beat 5 carries the counts, a timing lane CRC error sets its CRC flag"
                             : "event beat 5 carries zero counts and no CRC flag");
  if (unmasked) {
    /* The study of the crossings made equals a direct one */
    static l1c_study direct;
    memset(&direct, 0, sizeof(direct));
    for (int seq = 0; seq < crossings; seq++) l1c_study_crossing(&direct, &params, &scene, (uint64_t)seq);
    int truth, matched, extra, good = 1;
    double excess;
    for (int cls = 0; cls < 2; cls++)
      for (int on = 0; on < 2; on++) {
        good = good && l1c_model_study(cls, on, &truth, &matched, &extra, &excess) == crossings &&
               truth == direct.truth[cls] && matched == direct.matched[on][cls] &&
               extra == direct.extra[on][cls] && truth > 0;
      }
    check(good, "l1c_model_study gives the study of the crossings made");
  }
  if (unmasked) {
    /* Lane 0 counts the crossings after the end and the last one, which every lane shares */
    int late = l1c_model_counter(0x010C + 16 * drop_lane) - l1c_model_counter(0x010C);
    int crc = l1c_model_counter(0x0100 + 16 * flip_lane) - l1c_model_counter(0x0100);
    printf("    lane 25 late %d, lane 26 CRC %d, above lane 0\n", late, crc);
    check(late == drop_to + relock - drop_from + 1 && crc == 1,
          "late crossings and CRC errors counted on the timing lanes");
  } else {
    check(l1c_model_counter(0x010C + 16 * drop_lane) == 0 && l1c_model_counter(0x0100 + 16 * flip_lane) == 0,
          "masked timing lanes count nothing");
  }
}

/* Word 9 of lane 26 is ignored like that of lanes 16 to 23 */
static void test_row26(void) {
  printf("row 26\n");
  if (l1c_model_init("cfg/oot.cfg", "oot", 3, -1, -1, -1, 0, 0)) {
    check(0, "init");
    return;
  }
  l1c_model_make_crossing(0, 0);
  int zero = l1c_model_lane_word(0, 26, 9) == 0 && l1c_model_lane_word(0, 23, 9) == 0;
  long long row24 = l1c_model_lane_word(0, 24, 9);
  l1c_model_fill_row26(1);
  l1c_model_make_crossing(1, 1);
  check(zero && l1c_model_lane_word(1, 26, 9) != 0 && l1c_model_lane_word(1, 23, 9) != 0 &&
            l1c_model_lane_word(0, 24, 9) == row24,
        "word 9 of lane 26 zero, filled on request like lanes 16 to 23");
}

static void usage(void) {
  fprintf(stderr,
          "usage: l1c_model --scene NAME --config FILE --dump [--seed N] [--n N]\n"
          "                 [--eta E --phi P --et GEV] [--quadrant Q --side S]\n"
          "       l1c_model --scene oot --config FILE --study [--n N] [--seed N] [--oot-mean PERCENT]\n"
          "       l1c_model --config FILE --apb [--reject 0|1]\n"
          "       l1c_model --selftest [--config FILE]\n");
}

int main(int argc, char **argv) {
  const char *cfg = "cfg/default.cfg", *scene_name = "pileup";
  long long seed = 1;
  int count = 4, dump = 0, selftest = 0, apb = 0, study = 0;
  int oot_mean = L1C_OOT_MEAN_DEFAULT, reject = 1;
  int eta = -1, phi = -1, et = -1, quadrant = -1, side = -1;
  for (int i = 1; i < argc; i++) {
    const char *arg = argv[i];
    const char *value = i + 1 < argc ? argv[i + 1] : NULL;
    if (!strcmp(arg, "--dump")) dump = 1;
    else if (!strcmp(arg, "--selftest")) selftest = 1;
    else if (!strcmp(arg, "--apb")) apb = 1;
    else if (!strcmp(arg, "--study")) study = 1;
    else if (value && !strcmp(arg, "--oot-mean")) oot_mean = atoi(argv[++i]);
    else if (value && !strcmp(arg, "--reject")) reject = atoi(argv[++i]);
    else if (value && !strcmp(arg, "--scene")) scene_name = argv[++i];
    else if (value && !strcmp(arg, "--config")) cfg = argv[++i];
    else if (value && !strcmp(arg, "--seed")) seed = strtoll(argv[++i], NULL, 0);
    else if (value && !strcmp(arg, "--n")) count = atoi(argv[++i]);
    else if (value && !strcmp(arg, "--eta")) eta = atoi(argv[++i]);
    else if (value && !strcmp(arg, "--phi")) phi = atoi(argv[++i]);
    else if (value && !strcmp(arg, "--et")) et = atoi(argv[++i]);
    else if (value && !strcmp(arg, "--quadrant")) quadrant = atoi(argv[++i]);
    else if (value && !strcmp(arg, "--side")) side = atoi(argv[++i]);
    else {
      usage();
      return 2;
    }
  }

  if (selftest) {
    printf("l1c_model self-test with %s\n", cfg);
    test_codes();
    test_saturated(cfg);
    test_sum_fields();
    test_plateaus(cfg);
    test_ties(cfg);
    test_tie_break();
    test_residuals(cfg);
    test_pipeline(cfg);
    test_alignment(cfg);
    test_cancel(cfg);
    test_kept_switch(cfg);
    test_copy_forms(cfg);
    test_full_derandomizer(cfg);
    test_full_queue(cfg);
    test_younger_busy(cfg);
    test_busy_causes(cfg);
    test_counters(cfg);
    test_lock_wait(cfg);
    test_rates(cfg);
    test_rejection(cfg);
    test_oot_scene("cfg/oot.cfg");
    test_timing_registers(cfg);
    test_timing_lanes("cfg/oot.cfg", 1);
    test_timing_lanes(cfg, 0);
    test_row26();
    printf("%s: %d failure%s\n", failures ? "FAIL" : "PASS", failures, failures == 1 ? "" : "s");
    return failures ? 1 : 0;
  }

  if (l1c_model_init(cfg, scene_name, seed, eta, phi, et, quadrant, side)) return 2;
  if (l1c_model_oot_knobs(oot_mean, reject)) return 2;
  if (apb) {
    for (int i = 0; i < l1c_model_apb_count(); i++) {
      int addr, data;
      l1c_model_apb_get(i, &addr, &data);
      printf("0x%04X 0x%08X\n", addr, (unsigned)data);
    }
    return 0;
  }
  if (!dump && !study) {
    usage();
    return 2;
  }
  l1c_config config;
  l1c_config_load(cfg, &config);
  l1c_scene scene = {l1c_scene_by_name(scene_name), (uint64_t)seed, eta, phi, et,
                     quadrant >= 0 ? quadrant : (int)(config.global[L1C_G_REGION] & 3u),
                     side >= 0 ? side : (int)((config.global[L1C_G_REGION] >> 2) & 1u), oot_mean};
  if (study) return run_study(cfg, &scene, count);
  return run_dump(cfg, &scene, count, reject);
}
