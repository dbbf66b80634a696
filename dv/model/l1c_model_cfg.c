/* Register map and configuration files */
#include <ctype.h>
#include <stdlib.h>
#include <string.h>

#include "l1c_model_int.h"

const l1c_reg_def l1c_regs[] = {
    {"ID", 0x0000, 1, 0, 1, 0, 0xFFFFFFFFu, 0x4C314354u, L1C_REG_RO},
    {"VERSION", 0x0004, 1, 0, 1, 0, 0xFFFFFFFFu, 0x00010100u, L1C_REG_RO},
    {"CONTROL", 0x0008, 1, 0, 1, 0, 0x7u, 0, L1C_REG_CONTROL},
    {"STATUS", 0x000C, 1, 0, 1, 0, 0xFFu, 0x08u, L1C_REG_RO},
    {"REGION", 0x0010, 1, 0, 1, 0, 0x7u, 0, L1C_REG_RW},
    {"ORBIT_LENGTH", 0x0014, 1, 0, 1, 0, 0xFFFu, 3564, L1C_REG_RW},
    {"BANK_SWITCH", 0x0018, 1, 0, 1, 0, 0x3u, 0, L1C_REG_SWITCH},
    {"LANE_MASK", 0x001C, 1, 0, 1, 0, L1C_LANE_BITS, L1C_LANE_MASK_RESET, L1C_REG_RW},
    {"LOCK_CONFIG", 0x0020, 1, 0, 1, 0, 0xFFFF0F0Fu, 0x01000304u, L1C_REG_RW},
    {"FC_CONFIG", 0x0024, 1, 0, 1, 0, 0xFu, 8, L1C_REG_RW},
    {"L1A_LATENCY", 0x0028, 1, 0, 1, 0, 0x1FFu, 128, L1C_REG_RW},
    {"WINDOW", 0x002C, 1, 0, 1, 0, 0x77u, 0x25u, L1C_REG_RW},
    {"BUSY_LEVELS", 0x0030, 1, 0, 1, 0, 0x3F3Fu, 0x1820u, L1C_REG_RW},
    {"ORBIT_COUNT", 0x0040, 1, 0, 1, 0, 0xFFFFFFFFu, 0, L1C_REG_RO},
    {"EVENT_COUNT", 0x0044, 1, 0, 1, 0, 0xFFFFFFu, 0, L1C_REG_RO},
    {"CROSSING", 0x0048, 1, 0, 1, 0, 0xFFFu, 0, L1C_REG_RO},
    {"LANE_LOCKED", 0x004C, 1, 0, 1, 0, L1C_LANE_BITS, 0, L1C_REG_RO},
    {"LANE_ALIGNED", 0x0050, 1, 0, 1, 0, L1C_LANE_BITS, 0, L1C_REG_RO},
    {"CNT_L1A", 0x0060, 1, 0, 1, 0, 0xFFFFFFFFu, 0, L1C_REG_COUNTER},
    {"CNT_DROPPED", 0x0064, 1, 0, 1, 0, 0xFFFFFFFFu, 0, L1C_REG_COUNTER},
    {"CNT_NODATA", 0x0068, 1, 0, 1, 0, 0xFFFFFFFFu, 0, L1C_REG_COUNTER},
    {"CNT_REFUSED", 0x006C, 1, 0, 1, 0, 0xFFFFFFFFu, 0, L1C_REG_COUNTER},
    {"CNT_FC_SINGLE", 0x0070, 1, 0, 1, 0, 0xFFFFFFFFu, 0, L1C_REG_COUNTER},
    {"CNT_FC_DOUBLE", 0x0074, 1, 0, 1, 0, 0xFFFFFFFFu, 0, L1C_REG_COUNTER},
    {"CNT_FC_PHASE", 0x0078, 1, 0, 1, 0, 0xFFFFFFFFu, 0, L1C_REG_COUNTER},
    {"CNT_BC0", 0x007C, 1, 0, 1, 0, 0xFFFFFFFFu, 0, L1C_REG_COUNTER},
    {"CNT_ALIGNMENT", 0x0080, 1, 0, 1, 0, 0xFFFFFFFFu, 0, L1C_REG_COUNTER},
    {"LANE_CRC", 0x0100, L1C_LANES, 16, 1, 0, 0xFFFFu, 0, L1C_REG_COUNTER},
    {"LANE_HEADER", 0x0104, L1C_LANES, 16, 1, 0, 0xFFFFu, 0, L1C_REG_COUNTER},
    {"LANE_LOCK_LOSS", 0x0108, L1C_LANES, 16, 1, 0, 0xFFFFu, 0, L1C_REG_COUNTER},
    {"LANE_LATE", 0x010C, L1C_LANES, 16, 1, 0, 0xFFFFu, 0, L1C_REG_COUNTER},
    {"JET_SEED_THR", 0x1000, 1, 0, 1, 0, 0xFFu, 10, L1C_REG_BANKED},
    {"PILEUP_THR", 0x1004, 1, 0, 1, 0, 0xFFu, 6, L1C_REG_BANKED},
    {"EG_SEED_THR", 0x1008, 1, 0, 1, 0, 0xFFu, 4, L1C_REG_BANKED},
    {"TAU_SEED_THR", 0x100C, 1, 0, 1, 0, 0xFFu, 6, L1C_REG_BANKED},
    {"EG_HOE", 0x1010, 1, 0, 1, 0, 0xFFu, 32, L1C_REG_BANKED},
    {"EG_SHAPE", 0x1014, 1, 0, 1, 0, 0xFFu, 204, L1C_REG_BANKED},
    {"EG_ISO_THR", 0x1018, 1, 0, 1, 0, 0xFFu, 8, L1C_REG_BANKED},
    {"TAU_ISO_THR", 0x101C, 1, 0, 1, 0, 0xFFu, 10, L1C_REG_BANKED},
    {"SUM_THR", 0x1020, 1, 0, 1, 0, 0xFFu, 1, L1C_REG_BANKED},
    {"HT_THR", 0x1024, 1, 0, 1, 0, 0xFFFu, 60, L1C_REG_BANKED},
    {"ET_MASK", 0x1028, 1, 0, 1, 0, 0x0FFFFFFFu, 0x0FFFFFFFu, L1C_REG_BANKED},
    {"HT_MASK", 0x102C, 1, 0, 1, 0, 0x0FFFFFFFu, 0x0FFFFFFFu, L1C_REG_BANKED},
    {"REJECT_ECAL", 0x1030, 1, 0, 1, 0, 0xFFFFFFFFu, 0, L1C_REG_BANKED},
    {"REJECT_HCAL", 0x1034, 1, 0, 1, 0, 0xFFFFFFFFu, 0, L1C_REG_BANKED},
    {"REJECT_CEILING", 0x1038, 1, 0, 1, 0, 0xFFFFu, 0xFFFFu, L1C_REG_BANKED},
    {"JET_SCALE", 0x1100, L1C_CORE_COLS, 4, 1, 0, 0x3FFu, 256, L1C_REG_BANKED},
    {"CAL_ECAL", 0x1200, L1C_COLS, 16, 4, 4, 0xFFFFFFFFu, 0, L1C_REG_BANKED},
    {"CAL_HCAL", 0x1400, L1C_COLS, 16, 4, 4, 0xFFFFFFFFu, 0, L1C_REG_BANKED},
};
const int l1c_reg_count = (int)(sizeof(l1c_regs) / sizeof(l1c_regs[0]));

static const uint32_t identity_cal[4] = {0x80808080u, 0x20000000u, 0x60004000u, 0x00C08040u};

static const int global_addr[L1C_G_COUNT] = {0x0010, 0x0014, 0x001C, 0x0020, 0x0024,
                                             0x0028, 0x002C, 0x0030, 0x0008};

int l1c_global_index(int addr) {
  for (int i = 0; i < L1C_G_COUNT; i++)
    if (global_addr[i] == addr) return i;
  return -1;
}

static uint32_t element_mask(const l1c_reg_def *def, int inner) {
  if (def->count_inner == 4 && inner == 3) return 0x00FFFFFFu;
  return def->mask;
}

static uint32_t element_reset(const l1c_reg_def *def, int inner) {
  if (def->count_inner == 4) return identity_cal[inner];
  return def->reset;
}

/* Find the register of an address, with its element or bank word */
const l1c_reg_def *l1c_reg_find(int addr, int *index) {
  addr &= 0xFFFC;
  for (int i = 0; i < l1c_reg_count; i++) {
    const l1c_reg_def *def = &l1c_regs[i];
    for (int outer = 0; outer < def->count_outer; outer++)
      for (int inner = 0; inner < def->count_inner; inner++)
        if (def->addr + outer * def->stride_outer + inner * def->stride_inner == addr) {
          if (index) *index = def->kind == L1C_REG_BANKED ? (addr - L1C_BANK_BASE) / 4 : outer;
          return def;
        }
  }
  return NULL;
}

uint32_t l1c_reg_mask(int addr) {
  const l1c_reg_def *def = l1c_reg_find(addr, NULL);
  if (!def) return 0;
  int inner = def->count_inner > 1 ? ((addr & 0xFFFC) - def->addr) % def->stride_outer / 4 : 0;
  return element_mask(def, inner);
}

void l1c_config_reset(l1c_config *config) {
  memset(config, 0, sizeof(*config));
  for (int g = 0; g < L1C_G_COUNT; g++) config->global[g] = l1c_reg_find(global_addr[g], NULL)->reset;
  for (int i = 0; i < l1c_reg_count; i++) {
    const l1c_reg_def *def = &l1c_regs[i];
    if (def->kind != L1C_REG_BANKED) continue;
    for (int outer = 0; outer < def->count_outer; outer++)
      for (int inner = 0; inner < def->count_inner; inner++) {
        int addr = def->addr + outer * def->stride_outer + inner * def->stride_inner;
        config->bank[(addr - L1C_BANK_BASE) / 4] = element_reset(def, inner);
      }
  }
}

/* Parses "NAME", "NAME[i]" or "NAME[i][w]", with * for every index */
static int parse_index(const char **text, int *value) {
  const char *p = *text;
  if (*p != '[') return 0;
  p++;
  if (*p == '*') {
    *value = -1;
    p++;
  } else {
    char *end;
    long v = strtol(p, &end, 0);
    if (end == p) return -1;
    *value = (int)v;
    p = end;
  }
  if (*p != ']') return -1;
  *text = p + 1;
  return 1;
}

static int set_element(l1c_config *config, const l1c_reg_def *def, int outer, int inner,
                       uint32_t value) {
  int addr = def->addr + outer * def->stride_outer + inner * def->stride_inner;
  uint32_t mask = element_mask(def, inner);
  if (value & ~mask) return -1;
  if (def->kind == L1C_REG_BANKED) {
    config->bank[(addr - L1C_BANK_BASE) / 4] = value;
  } else {
    config->global[l1c_global_index(addr)] = value;
  }
  return 0;
}

int l1c_config_load(const char *path, l1c_config *config) {
  l1c_config_reset(config);
  FILE *file = fopen(path, "r");
  if (!file) {
    fprintf(stderr, "l1c_model: cannot open configuration %s\n", path);
    return -1;
  }
  char line[512];
  int line_number = 0, errors = 0;
  while (fgets(line, sizeof(line), file)) {
    line_number++;
    char *hash = strchr(line, '#');
    if (hash) *hash = 0;
    char name[128];
    char value_text[128];
    int fields = sscanf(line, "%127s %127s", name, value_text);
    if (fields <= 0) continue;
    if (fields != 2) {
      fprintf(stderr, "%s:%d: expected NAME value\n", path, line_number);
      errors++;
      continue;
    }
    char *end;
    uint32_t value = (uint32_t)strtoul(value_text, &end, 0);
    if (*end) {
      fprintf(stderr, "%s:%d: bad value %s\n", path, line_number, value_text);
      errors++;
      continue;
    }
    const char *index_text = strchr(name, '[');
    size_t base_length = index_text ? (size_t)(index_text - name) : strlen(name);
    const l1c_reg_def *def = NULL;
    for (int i = 0; i < l1c_reg_count; i++)
      if (strlen(l1c_regs[i].name) == base_length &&
          strncmp(l1c_regs[i].name, name, base_length) == 0)
        def = &l1c_regs[i];
    if (!def || !(def->kind == L1C_REG_BANKED || def->kind == L1C_REG_RW ||
                  def->kind == L1C_REG_CONTROL)) {
      fprintf(stderr, "%s:%d: %s is not a configuration register\n", path, line_number, name);
      errors++;
      continue;
    }
    int outer = 0, inner = 0, status = 0;
    const char *p = index_text ? index_text : name + base_length;
    if (def->count_outer > 1) status = parse_index(&p, &outer) == 1 ? 0 : -1;
    if (!status && def->count_inner > 1) status = parse_index(&p, &inner) == 1 ? 0 : -1;
    if (status || *p || outer >= def->count_outer || inner >= def->count_inner) {
      fprintf(stderr, "%s:%d: bad index in %s\n", path, line_number, name);
      errors++;
      continue;
    }
    for (int o = 0; o < def->count_outer; o++)
      for (int n = 0; n < def->count_inner; n++)
        if ((outer < 0 || o == outer) && (inner < 0 || n == inner) &&
            set_element(config, def, o, n, value)) {
          fprintf(stderr, "%s:%d: value 0x%X does not fit %s\n", path, line_number, value, name);
          errors++;
          o = def->count_outer;
          break;
        }
  }
  fclose(file);
  uint32_t window = config->global[L1C_G_WINDOW];
  int length = window & 7, pre = (window >> 4) & 7;
  if (length < 1 || length > 5 || pre >= length) {
    fprintf(stderr, "%s: WINDOW 0x%X is not a legal window\n", path, window);
    errors++;
  }
  if (config->global[L1C_G_ORBIT] < 16) {
    fprintf(stderr, "%s: ORBIT_LENGTH below 16\n", path);
    errors++;
  }
  uint32_t busy = config->global[L1C_G_BUSY];
  if ((busy & 0x3Fu) > 32 || ((busy >> 8) & 0x3Fu) >= (busy & 0x3Fu)) {
    fprintf(stderr, "%s: BUSY_LEVELS 0x%X needs high at most 32 and low below high\n", path, busy);
    errors++;
  }
  if (config->global[L1C_G_CONTROL] & ~1u) {
    fprintf(stderr, "%s: only CONTROL bit 0 (readout_enable) belongs in a file\n", path);
    errors++;
  }
  return errors ? -1 : 0;
}

int l1c_config_writes(const l1c_config *config, int banked_only, int *addr, int *data,
                      int max) {
  int count = 0;
#define L1C_PUSH(a, d)          \
  do {                          \
    if (count < max) {          \
      addr[count] = (a);        \
      data[count] = (int)(d);   \
    }                           \
    count++;                    \
  } while (0)

  /* Write global registers first */
  if (!banked_only)
    for (int g = 0; g < L1C_G_COUNT; g++)
      if (g != L1C_G_CONTROL) L1C_PUSH(global_addr[g], config->global[g]);

  /* Write the shadow bank */
  for (int i = 0; i < l1c_reg_count; i++) {
    const l1c_reg_def *def = &l1c_regs[i];
    if (def->kind != L1C_REG_BANKED) continue;
    for (int outer = 0; outer < def->count_outer; outer++)
      for (int inner = 0; inner < def->count_inner; inner++) {
        int a = def->addr + outer * def->stride_outer + inner * def->stride_inner;
        L1C_PUSH(a, config->bank[(a - L1C_BANK_BASE) / 4]);
      }
  }

  /* Request the switch, then enable readout */
  L1C_PUSH(0x0018, 1);
  if (!banked_only) L1C_PUSH(0x0008, config->global[L1C_G_CONTROL] & 1u);
#undef L1C_PUSH
  return count;
}
