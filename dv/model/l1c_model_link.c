/* Lanes, read schedule, frames and readout */
#include <limits.h>
#include <stdlib.h>
#include <string.h>

#include "l1c_model.h"
#include "l1c_model_int.h"

#define STORE_SIZE 1024
#define LANE_QUEUE 64
#define LANE_RECORDS 16
#define LANE_STRAYS 8
#define SLOT_HISTORY 65536
#define ACCEPT_QUEUE 4096
#define APB_LIST_MAX 1024
#define RING_DEPTH 512
#define DEFAULT_ORBIT 3564
#define REALIGN_QUEUE 4
#define RECORD_WORD9 9
#define ACCEPT_RECORD 2
#define BUSY_BEHIND 384

/* Other causes of busy, in the bit order of l1c_model_busy after the levels and the ring */
enum { CAUSE_RESET, CAUSE_RESYNC, CAUSE_DISABLED, CAUSE_PHASE, CAUSE_NO_BC0, BUSY_CAUSES };
#define CAUSE_SPANS 4
#define CAUSE_BEFORE_RESET 1000

/* Edges from the first edge a cause holds to the rise of busy_o, and from its last edge to the
 * last edge of busy_o. A cleared readout_enable shows at e - 2 and e - 3, the STATUS flags at
 * e - 3 and reset at e - 1. */
static const int cause_rise[BUSY_CAUSES] = {1, 3, 2, 3, 3};
static const int cause_fall[BUSY_CAUSES] = {1, 3, 3, 3, 3};

static void cause_clear(void);
static void cause_note(int c, int held, long long edge);
#define DERANDOMIZER 16
#define DESCRIPTORS 32
#define COPY_AFTER_ACCEPT 13
#define LIFETIME_AFTER_ACCEPT 14
#define LIFETIME_AFTER_RECORD 4
#define LIFETIME_AFTER_COPY 3
#define RATE_COPY 4

/* Rate results, in register order from RATE_JET */
enum {
  RATE_JET,
  RATE_EGAMMA,
  RATE_TAU,
  RATE_L1A,
  RATE_EVENTS,
  RATE_DROPPED,
  RATE_BUSY,
  RATE_REJECT_ECAL,
  RATE_REJECT_HCAL,
  RATE_KINDS
};

enum { HUNT, VERIFY, LOCKED };
enum { NEXT_UNKNOWN, NEXT_GOOD, NEXT_BAD };

typedef struct {
  long long seq;
  int crossing;
  uint64_t payload[L1C_LANES][9];
  uint32_t payload_crc[L1C_LANES];
  uint32_t header_crc[L1C_LANES];
  int valid;
} crossing_entry;

typedef struct {
  long long seq, edge;
  int valid_mask, header_ok, header_crossing, flipped_word, flipped_bit;
} lane_frame;

typedef struct {
  lane_frame frame;
  int next;
  long long next_seq;
} lane_record;

typedef struct {
  int state;
  long long expected;
  int good, miss, last_crossing, have_last;
  lane_frame queue[LANE_QUEUE];
  int queue_count;
  lane_record records[LANE_RECORDS];
  long long record_total;
  int missing_run;
  long long stray[LANE_STRAYS];
  int stray_count;
  uint32_t count_crc, count_header, count_lock_loss, count_late;
} lane_state;

typedef struct {
  long long serial, beat, edge, align_start;
  int crossing, bank, aligned, epoch_first, evaluated;
  uint32_t mask;
  int quadrant, side;
  uint64_t words[L1C_OUT_LANES][L1C_FRAME_WORDS];
  uint64_t record[24];
  int residual_valid[2][L1C_MAX_OBJECTS];
  double residual_fixed[2][L1C_MAX_OBJECTS], residual_double[2][L1C_MAX_OBJECTS];
} slot_entry;

typedef struct {
  long long edge, orbit_count, last_serial, latest_serial, header_edge;
  long long copy_start, copy_edge, first_over, lifetime_from;
  int local_crossing, event_number, first_crossing, length, orbit, quadrant, side, latest_crossing;
  int no_record, behind, dropped, window_bad, reads;
} accept_entry;

static struct {
  int initialized, in_run, fill_row26, fill_timing;
  l1c_scene scene;
  l1c_config file_config;
  l1c_params study_params;
  l1c_study study;
  int apb_count;
  int apb_addr[APB_LIST_MAX], apb_data[APB_LIST_MAX];
  crossing_entry store[STORE_SIZE];
  long long last_made;

  /* registers */
  uint32_t global[L1C_G_COUNT];
  uint32_t bank[2][L1C_BANK_WORDS];
  int active_bank;
  int switch_requested;
  long long switch_request_edge, pending_clear_edge;
  uint32_t lane_aligned;
  uint32_t count_l1a, count_dropped, count_nodata, count_refused, count_alignment;

  /* time */
  long long r0, done;
  lane_state lane[L1C_LANES];
  int warned_late_report;

  /* alignment, with LANE_MASK and the lock timeout as they stand after the writes of an edge */
  int align_state;
  long long align_start, search_start, last_zero, window_open, latest_zero;
  int have_last_zero;
  uint32_t window_lanes, align_mask;
  int align_timeout;
  long long window_close;
  long long realign_at[REALIGN_QUEUE];
  int realign_count;

  /* alignment history for the testbench's cover points */
  long long wait_end, first_zero;
  int windows_closed, cancels, idle_cancels;

  /* read timebase */
  long long next_beat, next_serial, last_beat;
  int next_crossing, read_orbit, epoch_aligned, epoch_first_pending;
  int schedule_switch;
  long long switch_after_beat, new_beat, orbit_take_edge;

  /* realignment start of the alignment that the schedule follows, and of the one it switches to */
  long long epoch_align_start, switch_align_start;
  int new_crossing;

  /* crossings read with aligned clear from unaligned_from until the next switch */
  int realign_active, realign_after_switch;
  long long unaligned_from, unaligned_after;

  /* old schedule, kept until the new one reads its first crossing */
  int switch_waiting, old_crossing, old_orbit, old_aligned, cancel_after_beat;
  long long last_old_beat;
  int realign_needed;

  /* frames */
  slot_entry slots[SLOT_HISTORY];
  long long slots_created, slots_evaluated, fetch_serial;
  slot_entry *fetched;
  uint32_t out_crc[L1C_OUT_LANES];
  int out_first;

  /* readout */
  accept_entry accepts[ACCEPT_QUEUE];
  int accept_head, accept_count;
  int event_counter;
  uint64_t event_words[1 + 6 * 5][4];
  int event_beats, event_behind, event_forms, event_latest_crossing;
  long long event_latest_serial;
  long long event_copy_start, event_copy_edge, event_over, event_header_edge;
  int ring_younger_only;

  /* copy edge of the last event copied */
  long long last_copy_edge;

  /* busy from the pending events */
  int pending;

  /* pending count of the Busy and drops section, from the third edge after the accept up to the
   * edge before the last beat, and its hysteresis state at the last two edges */
  int level_count, level_state, level_before;

  /* spans of the other causes of busy, first and last edge held, last -1 while held */
  long long cause_from[BUSY_CAUSES][CAUSE_SPANS], cause_to[BUSY_CAUSES][CAUSE_SPANS];
  int cause_latest[BUSY_CAUSES], cause_open[BUSY_CAUSES];

  /* STATUS: link status of the last crossing that left the receiver, and the resync */
  int status_aligned, status_realign;
  int resync_active, resync_saw_alignment;
  long long resync_start, accept_edge, resync_end;
  int accepts_at_edge;

  /* LANE_MASK as the read takes it, and the last write, which reaches it three edges on */
  uint32_t read_mask, mask_due_value;
  long long mask_due_edge;

  /* write whose pready_o is sampled at the current edge, reported before the strobe */
  long long due_edge;
  int due_addr;
  uint32_t due_value, due_bytes;

  /* drops decided at the third edge after the accept */
  int accepts_dropped;

  /* fast-command decoder and local timebase */
  int fc_have_phase, fc_phase, fc_phase_error;
  int fc_new_phase, fc_new_count, fc_back_count;
  long long fc_new_last, fc_back_last;
  int fc_bc0_seen, fc_crossing;
  uint32_t fc_orbit_count;
  uint32_t count_fc_single, count_fc_double, count_fc_phase, count_bc0;

  /* rate counters: settings as written and those of the open interval, its counts, the last
   * closed interval waiting for its copy edge, and the results */
  uint32_t rate_interval_reg, rate_threshold_reg[3];
  int rate_length, rate_threshold[3], rate_orbits;
  uint64_t rate_count[RATE_KINDS], rate_closed[RATE_KINDS], rate_result[RATE_KINDS];
  uint32_t rate_status;
  long long rate_last_close, rate_copy_edge, rate_counted_serial;
} m;

static void fc_reset(void);
static void rate_reset(void);
static void rate_frames(long long edge);
static void rate_orbit_end(long long edge);
static void pending_change(int amount);
static void level_step(void);
static const slot_entry *latest_record(long long edge);
static int record_written_at(long long edge);

/* Scene store */
static crossing_entry *store_get(long long seq) {
  crossing_entry *entry = &m.store[seq % STORE_SIZE];
  return entry->valid && entry->seq == seq ? entry : NULL;
}

void l1c_model_make_crossing(long long seq, int crossing_number) {
  static l1c_global_grid grid;
  static l1c_timing_grid timing_grid;
  static uint16_t raw[L1C_ROWS][L1C_COLS];
  static uint8_t timing[L1C_ROWS][L1C_COLS];
  crossing_entry *entry = &m.store[seq % STORE_SIZE];
  l1c_scene_draw_timing(&m.scene, (uint64_t)seq, grid, timing_grid, NULL);
  l1c_chip_view(grid, m.scene.quadrant, m.scene.side, raw);
  l1c_chip_timing(timing_grid, m.scene.quadrant, m.scene.side, timing);
  if (m.scene.scene == L1C_SCENE_OOT) l1c_study_crossing(&m.study, &m.study_params, &m.scene, (uint64_t)seq);
  memset(entry, 0, sizeof(*entry));
  entry->seq = seq;
  entry->crossing = crossing_number & 0xFFF;
  for (int lane = 0; lane < L1C_LANES; lane++) {
    for (int g = 0; g < 9; g++) {
      int timing_lane = lane >= L1C_TOWER_LANES;
      int row = timing_lane ? 3 * g + lane - L1C_TOWER_LANES : 3 * g + lane / 8;
      uint64_t word = 0;
      if (row < L1C_ROWS && timing_lane && m.fill_timing) {
        word = ~0ull;
      } else if (row < L1C_ROWS && timing_lane) {
        for (int c = 0; c < L1C_COLS; c++) word |= (uint64_t)(timing[row][c] & 3u) << (2 * c);
      } else if (row < L1C_ROWS) {
        for (int i = 0; i < 4; i++) word |= (uint64_t)raw[row][4 * (lane % 8) + i] << (16 * i);
      } else if (m.fill_row26) {
        uint64_t state = m.scene.seed ^ (uint64_t)seq << 8 ^ (uint64_t)lane;
        word = l1c_splitmix64(&state) | 1;
      }
      entry->payload[lane][g] = word;
    }
    entry->payload_crc[lane] = l1c_crc32_words(entry->payload[lane], 9);
    const crossing_entry *previous = seq > 0 ? store_get(seq - 1) : NULL;
    entry->header_crc[lane] = previous ? previous->payload_crc[lane] : 0;
  }
  entry->valid = 1;
  m.last_made = seq;
}

long long l1c_model_lane_word(long long seq, int lane, int word) {
  const crossing_entry *entry = store_get(seq);
  if (!entry || lane < 0 || lane >= L1C_LANES || word < 0 || word >= L1C_FRAME_WORDS) {
    fprintf(stderr, "l1c_model: lane word %lld/%d/%d not available\n", seq, lane, word);
    return 0;
  }
  if (word == 0)
    return (long long)(0xBCull | (uint64_t)lane << 8 | (uint64_t)entry->crossing << 16 |
                       (uint64_t)entry->header_crc[lane] << 32);
  return (long long)entry->payload[lane][word - 1];
}

/* Register state */
static void registers_reset(void) {
  l1c_config reset_config;
  l1c_config_reset(&reset_config);
  memcpy(m.global, reset_config.global, sizeof(m.global));
  memcpy(m.bank[0], reset_config.bank, sizeof(m.bank[0]));
  memcpy(m.bank[1], reset_config.bank, sizeof(m.bank[1]));
  m.active_bank = 0;
  m.switch_requested = 0;
  m.pending_clear_edge = 0;
  m.lane_aligned = 0;
  m.count_l1a = m.count_dropped = m.count_nodata = m.count_refused = m.count_alignment = 0;
  m.count_fc_single = m.count_fc_double = m.count_fc_phase = m.count_bc0 = 0;
  m.align_mask = m.global[L1C_G_LANE_MASK] & L1C_LANE_BITS;
  m.align_timeout = (int)(m.global[L1C_G_LOCK] >> 16);
  m.read_mask = m.align_mask;
  m.mask_due_edge = -1;
}

static int switch_pending(long long edge) {
  return m.switch_requested || edge < m.pending_clear_edge;
}

/* Every counter is 16 bits and holds at 0xFFFF */
static uint32_t saturating_add(uint32_t value, uint32_t amount) {
  return value + amount < 0xFFFF ? value + amount : 0xFFFF;
}

static uint32_t saturating_increment(uint32_t value) { return saturating_add(value, 1); }

/* Lane receiver, one edge */
static int frame_good(const lane_frame *frame) {
  return (frame->valid_mask & 1) && frame->header_ok;
}

static void lane_record_frame(lane_state *lane, const lane_frame *frame) {
  lane_record *record = &lane->records[lane->record_total % LANE_RECORDS];
  record->frame = *frame;
  record->next = NEXT_UNKNOWN;
  record->next_seq = -1;
  lane->record_total++;
}

static lane_record *lane_last_record(lane_state *lane) {
  if (!lane->record_total) return NULL;
  return &lane->records[(lane->record_total - 1) % LANE_RECORDS];
}

/* Returns 1 when a crossing-zero header was recorded at this edge */
static int lane_step(int index, long long edge) {
  lane_state *lane = &m.lane[index];
  lane_frame frame;
  int have_frame = 0;
  while (lane->queue_count && lane->queue[0].edge <= edge) {
    if (lane->queue[0].edge < edge && !m.warned_late_report) {
      fprintf(stderr, "l1c_model: lane %d frame reported after its header edge %lld\n", index,
              lane->queue[0].edge);
      m.warned_late_report = 1;
    }
    frame = lane->queue[0];
    have_frame = 1;
    memmove(&lane->queue[0], &lane->queue[1], sizeof(lane_frame) * (size_t)(lane->queue_count - 1));
    lane->queue_count--;
  }
  int stray = 0;
  while (lane->stray_count && lane->stray[0] <= edge) {
    stray |= lane->stray[0] == edge;
    memmove(&lane->stray[0], &lane->stray[1], sizeof(long long) * (size_t)(lane->stray_count - 1));
    lane->stray_count--;
  }
  int verify = (int)(m.global[L1C_G_LOCK] & 0xF), loss = (int)((m.global[L1C_G_LOCK] >> 8) & 0xF);
  int orbit = (int)m.global[L1C_G_ORBIT];
  if (verify < 1) verify = 1;
  if (loss < 1) loss = 1;
  int recorded_zero = 0;

  switch (lane->state) {
    case HUNT:
      if (have_frame && frame_good(&frame)) {
        lane->good = 1;
        lane->expected = edge + 10;
        lane->last_crossing = frame.header_crossing;
        lane->have_last = 1;
        lane->state = VERIFY;
        if (lane->good >= verify) {
          lane->state = LOCKED;
          lane->miss = 0;
          lane_record_frame(lane, &frame);
          recorded_zero = frame.header_crossing == 0;
        }
      }
      break;
    case VERIFY:
      if (edge != lane->expected) break;
      if (have_frame && frame_good(&frame)) {
        lane->good++;
        lane->expected += 10;
        lane->last_crossing = frame.header_crossing;
        if (lane->good >= verify) {
          lane->state = LOCKED;
          lane->miss = 0;
          lane_record_frame(lane, &frame);
          recorded_zero = frame.header_crossing == 0;
        }
      } else {
        lane->state = HUNT;
      }
      break;
    default:
      if (edge != lane->expected) {
        if ((have_frame && (frame.valid_mask & 1)) || stray)
          lane->count_header = saturating_increment(lane->count_header);
        break;
      }
      lane->expected += 10;
      lane_record *previous = lane_last_record(lane);
      if (previous && previous->frame.edge != edge - 10) previous = NULL;
      if (have_frame && frame_good(&frame)) {
        if (previous) {
          previous->next = NEXT_GOOD;
          previous->next_seq = frame.seq;
        }
        lane->miss = 0;
        /* A number at or above the orbit length is followed by 0, like orbit length - 1 */
        int expected = lane->last_crossing + 1 >= orbit ? 0 : lane->last_crossing + 1;
        if (lane->have_last && frame.header_crossing != expected)
          lane->count_header = saturating_increment(lane->count_header);
        lane->last_crossing = frame.header_crossing;
        lane->have_last = 1;
        lane_record_frame(lane, &frame);
        recorded_zero = frame.header_crossing == 0;
      } else {
        if (previous) previous->next = NEXT_BAD;
        if (have_frame && (frame.valid_mask & 1)) lane->count_header = saturating_increment(lane->count_header);
        if (++lane->miss >= loss) {
          lane->state = HUNT;
          lane->count_lock_loss = saturating_increment(lane->count_lock_loss);
        }
      }
      break;
  }
  return recorded_zero;
}

/* Alignment and read timebase */
enum { ALIGN_IDLE, ALIGN_WAIT_LOCK, ALIGN_SEARCH, ALIGN_WINDOW };

static void start_alignment(long long edge) {
  m.align_state = ALIGN_WAIT_LOCK;
  m.align_start = edge;
}

static void finish_alignment(long long edge) {
  uint32_t unmasked = ~m.align_mask & L1C_LANE_BITS;
  uint32_t locked = 0;
  for (int l = 0; l < L1C_LANES; l++)
    if (m.lane[l].state == LOCKED) locked |= 1u << l;
  uint32_t outside = locked & unmasked & ~m.window_lanes;
  m.lane_aligned = m.window_lanes;
  m.count_alignment = saturating_add(m.count_alignment, (uint32_t)__builtin_popcount(outside));

  /* Finish the old schedule, then load the new one */
  long long window_open = edge - 16;
  long long last_old = m.next_beat <= window_open + 18 ? m.next_beat : m.next_beat - 10;
  long long first = m.latest_zero + 4;
  while (first < last_old + 10) first += 10;
  m.new_beat = first;
  m.new_crossing = (int)((first - m.latest_zero - 4) / 10);
  m.orbit_take_edge = first + 9;
  m.switch_waiting = 1;
  m.switch_align_start = m.align_start;
  m.last_old_beat = last_old;
  if (m.next_beat > window_open + 18) {
    m.old_crossing = m.next_crossing;
    m.old_orbit = m.read_orbit;
    m.old_aligned = m.epoch_aligned;
    m.next_beat = m.new_beat;
    m.next_crossing = m.new_crossing;
    m.epoch_aligned = 1;
    m.epoch_first_pending = 1;
    m.epoch_align_start = m.switch_align_start;
    m.schedule_switch = 0;
  } else {
    m.schedule_switch = 1;
    m.switch_after_beat = last_old;
  }
  m.align_state = ALIGN_IDLE;
  m.window_close = edge;
  m.windows_closed++;
}

static void alignment_step(long long edge, uint32_t zero_lanes) {
  uint32_t unmasked = ~m.align_mask & L1C_LANE_BITS;
  zero_lanes &= unmasked;
  if (m.align_state == ALIGN_WAIT_LOCK) {
    int all_locked = 1;
    for (int l = 0; l < L1C_LANES; l++)
      if (((unmasked >> l) & 1) && m.lane[l].state != LOCKED) all_locked = 0;
    if (all_locked || edge >= m.align_start + 10LL * m.align_timeout) {
      m.align_state = ALIGN_SEARCH;
      m.search_start = edge;
      m.have_last_zero = 0;
      m.wait_end = edge;
      m.first_zero = -1;
    }
  }
  if (m.align_state == ALIGN_SEARCH && zero_lanes) {
    if (m.first_zero < 0) m.first_zero = edge;
    if (edge - m.search_start >= 16 && (!m.have_last_zero || edge - m.last_zero > 16)) {
      m.align_state = ALIGN_WINDOW;
      m.window_open = edge;
      m.window_lanes = zero_lanes;
      m.latest_zero = edge;
    } else {
      m.have_last_zero = 1;
      m.last_zero = edge;
    }
  } else if (m.align_state == ALIGN_WINDOW && edge > m.window_open) {
    if (zero_lanes) {
      m.window_lanes |= zero_lanes;
      m.latest_zero = edge;
    }
  }
  if (m.align_state == ALIGN_WINDOW && edge == m.window_open + 16) finish_alignment(edge);
}

/* A realignment that starts after the close of a window and up to three edges before the new
 * schedule's first read beat cancels the switch. The old count goes on, its next read beat no earlier than
 * three edges after the start. */
static void cancel_switch(long long edge) {
  m.cancels++;

  /* From B + 7 on the next old crossing is read at once, three edges after the start */
  if (!m.schedule_switch && edge >= m.last_beat + 7) m.idle_cancels++;
  m.switch_waiting = 0;
  m.orbit_take_edge = -1;
  m.epoch_first_pending = 0;
  if (m.schedule_switch) {
    m.schedule_switch = 0;

    /* The old count's last crossing, at w0 + 18 one edge after a start at w0 + 17, is still read
     * at its own beat, and the next one ten edges later */
    if (m.next_beat > edge) return;
  } else {
    m.next_crossing = m.old_crossing;
    m.read_orbit = m.old_orbit;
    m.epoch_aligned = m.old_aligned;
  }
  m.next_beat = m.last_beat + 10 > edge + 3 ? m.last_beat + 10 : edge + 3;
}

/* Start a realignment at edge, before the lane words of that edge */
static void start_realignment(long long edge) {
  if (m.switch_waiting && edge <= m.new_beat - 3 && edge == m.next_beat) {
    m.cancel_after_beat = 1;
  } else if (m.switch_waiting && edge <= m.new_beat - 3) {
    cancel_switch(edge);
  } else if (m.switch_waiting) {
    m.realign_after_switch = 1;
    m.unaligned_after = edge + 4;
  }
  if (!m.realign_active) {
    m.realign_active = 1;
    m.unaligned_from = edge + 4;
  }
  start_alignment(edge);
}

static void schedule_realignment(long long edge) {
  m.resync_active = 1;
  m.resync_saw_alignment = 0;
  m.resync_start = edge - 1;
  if (m.realign_count == REALIGN_QUEUE) {
    fprintf(stderr, "l1c_model: realignment queue full\n");
    return;
  }
  int at = m.realign_count++;
  while (at > 0 && m.realign_at[at - 1] > edge) {
    m.realign_at[at] = m.realign_at[at - 1];
    at--;
  }
  m.realign_at[at] = edge;
}

static void create_slot(long long beat) {
  slot_entry *slot = &m.slots[m.next_serial % SLOT_HISTORY];
  if (m.switch_waiting && beat >= m.new_beat) {
    m.switch_waiting = 0;
    m.realign_active = m.realign_after_switch;
    m.unaligned_from = m.unaligned_after;
    m.realign_after_switch = 0;
  }
  /* The link status of the previous crossing leaves the receiver with this header beat. The
   * first crossing of an alignment that a resync's own realignment started lets the resync end. */
  if (m.next_serial > 0) {
    const slot_entry *previous = &m.slots[(m.next_serial - 1) % SLOT_HISTORY];
    m.status_aligned = (int)((previous->words[0][9] >> 48) & 1);
    m.status_realign = (int)((previous->words[0][9] >> 49) & 1);
    if (m.resync_active && previous->epoch_first && previous->align_start > m.resync_start && m.status_aligned)
      m.resync_saw_alignment = 1;
  }
  memset(slot, 0, sizeof(*slot));
  slot->serial = m.next_serial;
  slot->beat = beat;
  slot->edge = beat + 37;
  slot->crossing = m.next_crossing % m.read_orbit;
  slot->aligned = m.epoch_aligned && !(m.realign_active && beat >= m.unaligned_from);
  slot->epoch_first = m.epoch_first_pending;
  slot->align_start = m.epoch_align_start;
  m.epoch_first_pending = 0;
  if (m.mask_due_edge >= 0 && beat >= m.mask_due_edge + 3) {
    m.read_mask = m.mask_due_value;
    m.mask_due_edge = -1;
  }
  slot->mask = m.read_mask;
  slot->quadrant = (int)(m.global[L1C_G_REGION] & 3u);
  slot->side = (int)((m.global[L1C_G_REGION] >> 2) & 1u);
  if (m.switch_requested && slot->crossing == 0 && beat >= m.switch_request_edge + 3) {
    m.active_bank ^= 1;
    m.switch_requested = 0;
    m.pending_clear_edge = beat + 64;
  }
  slot->bank = m.active_bank;
  m.next_serial++;
  m.slots_created = m.next_serial;
  m.last_beat = beat;

  /* Wrap at the next read, because a new orbit length is taken nine edges after this beat */
  m.next_beat = beat + 10;
  m.next_crossing = slot->crossing + 1;
  if (m.schedule_switch && beat == m.switch_after_beat) {
    m.old_crossing = m.next_crossing;
    m.old_orbit = m.read_orbit;
    m.old_aligned = m.epoch_aligned;
    m.next_beat = m.new_beat;
    m.next_crossing = m.new_crossing;
    m.epoch_aligned = 1;
    m.epoch_first_pending = 1;
    m.epoch_align_start = m.switch_align_start;
    m.schedule_switch = 0;
  }
}

static void readout_slot_written(const slot_entry *slot);

/* Frame evaluation */
static const lane_record *find_on_time(const lane_state *lane, int crossing, long long beat) {
  const lane_record *best = NULL;
  long long count = lane->record_total < LANE_RECORDS ? lane->record_total : LANE_RECORDS;
  for (long long i = 0; i < count; i++) {
    const lane_record *record = &lane->records[(lane->record_total - 1 - i) % LANE_RECORDS];
    long long edge = record->frame.edge;
    if (record->frame.header_crossing == crossing && edge >= beat - 31 && edge <= beat - 4 &&
        (!best || edge > best->frame.edge))
      best = record;
  }
  return best;
}

/* Link quality bit of a lane's missing flag, its CRC error flag is the next bit up */
int l1c_lane_missing_bit(int lane) {
  return lane < L1C_TOWER_LANES ? 2 * lane : 2 * L1C_TOWER_LANES + 3 + 2 * (lane - L1C_TOWER_LANES);
}

static void evaluate_slot(slot_entry *slot) {
  static uint16_t raw[L1C_ROWS][L1C_COLS];
  static uint8_t timing[L1C_ROWS][L1C_COLS];
  static l1c_result result;
  memset(raw, 0, sizeof(raw));
  memset(timing, 0, sizeof(timing));
  uint64_t status = 0;

  if (slot->epoch_first) {
    m.realign_needed = 0;
    for (int l = 0; l < L1C_LANES; l++) m.lane[l].missing_run = 0;
  }

  /* Read every lane */
  for (int l = 0; l < L1C_LANES; l++) {
    lane_state *lane = &m.lane[l];
    int masked = (slot->mask >> l) & 1;
    int missing_bit = l1c_lane_missing_bit(l);
    if (!slot->aligned || masked) {
      status |= 1ull << missing_bit;
      lane->missing_run = 0;
      continue;
    }
    const lane_record *record = find_on_time(lane, slot->crossing, slot->beat);
    const crossing_entry *entry = record ? store_get(record->frame.seq) : NULL;
    if (!record || !entry) {
      if (record) fprintf(stderr, "l1c_model: crossing %lld left the scene store\n", record->frame.seq);
      status |= 1ull << missing_bit;
      lane->count_late = saturating_increment(lane->count_late);
      if (++lane->missing_run >= 16) m.realign_needed = 1;
      continue;
    }
    lane->missing_run = 0;
    uint64_t words[9];
    int incomplete = 0;
    for (int k = 1; k <= 9; k++) {
      words[k - 1] = (record->frame.valid_mask >> k) & 1 ? entry->payload[l][k - 1] : 0;
      if (!((record->frame.valid_mask >> k) & 1)) incomplete = 1;
    }
    if (record->frame.flipped_word >= 1 && record->frame.flipped_word <= 9 &&
        record->frame.flipped_bit >= 0 && record->frame.flipped_bit < 64)
      words[record->frame.flipped_word - 1] ^= 1ull << record->frame.flipped_bit;
    int crc_error = incomplete || record->next != NEXT_GOOD;
    if (!crc_error) {
      const crossing_entry *next = store_get(record->next_seq);
      crc_error = !next || next->header_crc[l] != l1c_crc32_words(words, 9);
    }
    if (crc_error) {
      status |= 2ull << missing_bit;
      lane->count_crc = saturating_increment(lane->count_crc);
    }
    for (int g = 0; g < 9; g++) {
      if (l >= L1C_TOWER_LANES) {
        int row = 3 * g + l - L1C_TOWER_LANES;
        if (row >= L1C_ROWS) continue;
        for (int c = 0; c < L1C_COLS; c++) timing[row][c] = (uint8_t)((words[g] >> (2 * c)) & 3u);
        continue;
      }
      int row = 3 * g + l / 8;
      if (row >= L1C_ROWS) continue;
      for (int i = 0; i < 4; i++) raw[row][4 * (l % 8) + i] = (uint16_t)(words[g] >> (16 * i));
    }
  }
  status |= (uint64_t)slot->aligned << 48 | (uint64_t)m.realign_needed << 49 |
            (uint64_t)slot->bank << 50;

  /* Run the algorithms */
  memset(&result, 0, sizeof(result));
  if (slot->aligned) {
    l1c_params params;
    l1c_params_from_bank(m.bank[slot->bank], &params);
    l1c_evaluate_timing(&params, slot->quadrant, slot->side, raw, timing, &result);
  }

  /* Build the output frames */
  const l1c_object *objects[3] = {result.jet, result.eg, result.tau};
  int counts[3] = {result.jet_count, result.eg_count, result.tau_count};
  for (int lane = 0; lane < L1C_OUT_LANES; lane++) {
    uint64_t *words = slot->words[lane];
    for (int k = 1; k <= 6; k++) {
      int low = 2 * k - 2, high = 2 * k - 1;
      uint64_t low_word = low < counts[lane] ? l1c_object_word(&objects[lane][low]) : 0;
      uint64_t high_word = high < counts[lane] ? l1c_object_word(&objects[lane][high]) : 0;
      words[k] = low_word | high_word << 32;
    }
    words[7] = (uint64_t)result.sum_word[0] | (uint64_t)result.sum_word[1] << 32;
    words[8] = (uint64_t)result.sum_word[2] | (uint64_t)result.sum_word[3] << 32;
    words[9] = status;
    uint32_t crc = m.out_first ? 0 : m.out_crc[lane];
    words[0] = 0xBCull | (uint64_t)lane << 8 | (uint64_t)(slot->crossing & 0xFFF) << 16 |
               (uint64_t)crc << 32;
    m.out_crc[lane] = l1c_crc32_words(&words[1], 9);
  }
  m.out_first = 0;

  /* Build the crossing record */
  for (int lane = 0; lane < L1C_OUT_LANES; lane++)
    for (int k = 1; k <= 6; k++) slot->record[6 * lane + k - 1] = slot->words[lane][k];
  slot->record[18] = slot->words[0][7];
  slot->record[19] = slot->words[0][8];
  slot->record[20] = slot->words[0][9];
  slot->record[21] = (uint64_t)(slot->crossing & 0xFFF) | (uint64_t)(slot->serial & 0xFFFF) << 16;
  slot->record[22] = (uint64_t)result.flagged[0] | (uint64_t)result.flagged[1] << 32;
  slot->record[23] = (uint64_t)result.rejected[0] | (uint64_t)result.rejected[1] << 32;

  /* Keep the residuals */
  for (int cls = 0; cls < 2; cls++)
    for (int i = 0; i < L1C_MAX_OBJECTS; i++) {
      const l1c_object *list = cls ? result.eg : result.jet;
      int count = cls ? result.eg_count : result.jet_count;
      slot->residual_valid[cls][i] = i < count;
      if (i < count) {
        slot->residual_fixed[cls][i] = list[i].et;
        slot->residual_double[cls][i] = list[i].et_double;
      }
    }
  slot->evaluated = 1;
  m.slots_evaluated = slot->serial + 1;
  readout_slot_written(slot);
}

/* The resync ends once the link status of the first crossing of an alignment that its realignment
 * started has set STATUS.aligned, at the first edge with STATUS.aligned set and no event pending.
 * Crossing k of an alignment that began before the start does not end it. Judge the edge before
 * this one, whose reports are all in, leaving out the accepts of this edge. */
static void resync_end_step(long long edge) {
  long long last = edge - 1;
  if (!m.resync_active || last <= m.resync_start) return;
  if (!m.status_aligned || !m.resync_saw_alignment) return;
  int pending = m.pending - (m.accept_edge > last ? m.accepts_at_edge : 0);
  if (pending <= 0) {
    m.resync_active = 0;
    m.resync_end = last;
  }
}

/* An accept is dropped at its third edge when 32 older kept events have not started their copy
 * by the edge before */
static void drop_step(long long edge) {
  int waiting = 0;
  for (int i = 0; i < m.accept_count; i++) {
    accept_entry *a = &m.accepts[(m.accept_head + i) % ACCEPT_QUEUE];
    if (a->dropped) continue;
    if (a->edge + 3 > edge) break;
    if (a->edge + 3 == edge && waiting >= DESCRIPTORS) {
      a->dropped = 1;
      m.accepts_dropped++;
      m.count_dropped = saturating_increment(m.count_dropped);
      pending_change(-1);
      continue;
    }
    if (a->edge + 3 == edge) m.level_count++;
    if (a->copy_start < 0 || a->copy_start >= edge) waiting++;
  }
}

/* Start and read the copy of the oldest kept event not yet copied, one event at a time */
static void copy_step(long long edge) {
  accept_entry *a = NULL;
  int ahead = 0;
  for (int i = 0; i < m.accept_count && !a; i++) {
    accept_entry *entry = &m.accepts[(m.accept_head + i) % ACCEPT_QUEUE];
    if (entry->dropped) continue;
    if (entry->copy_edge < 0) a = entry;
    else ahead++;
  }
  if (!a) return;
  if (a->copy_start < 0) {
    if (edge >= a->edge + COPY_AFTER_ACCEPT && edge >= m.last_copy_edge + 2 && ahead < DERANDOMIZER)
      a->copy_start = edge;
    return;
  }

  /* Skip the edge after each record write, and wait for the last crossing of a window ahead */
  if (edge < a->copy_start + 2 || record_written_at(edge - 1)) return;
  if (!a->no_record) {
    const slot_entry *latest = latest_record(edge - 2);
    if (!latest || latest->serial < a->last_serial) return;
  }
  if (++a->reads < a->length) return;
  a->copy_edge = edge;
  m.last_copy_edge = edge;
}

static void step(long long edge) {
  level_step();
  drop_step(edge);
  copy_step(edge);
  resync_end_step(edge);

  /* The alignment takes LANE_MASK and the lock timeout after a write whose pready_o is at this
   * edge, which the testbench reports as due before the lane words of the edge */
  if (m.due_edge == edge && m.due_addr == 0x001C)
    m.align_mask = ((m.global[L1C_G_LANE_MASK] & ~m.due_bytes) | m.due_value) & L1C_LANE_BITS;
  if (m.due_edge == edge && m.due_addr == 0x0020 && (m.due_bytes & 0xFFFF0000u))
    m.align_timeout = (int)((((m.global[L1C_G_LOCK] & ~m.due_bytes) | m.due_value) & l1c_reg_mask(0x0020)) >> 16);

  /* Take the new orbit length after the writes of the edge of the first new crossing's last beat */
  if (m.orbit_take_edge >= 0 && edge == m.orbit_take_edge + 1) {
    m.read_orbit = (int)m.global[L1C_G_ORBIT];
    m.orbit_take_edge = -1;
  }
  uint32_t zero_lanes = 0;
  for (int l = 0; l < L1C_LANES; l++)
    if (lane_step(l, edge)) zero_lanes |= 1u << l;

  /* The lane words of the start edge belong to the new alignment, so a window that would close
   * at that edge is dropped */
  if (m.realign_count && m.realign_at[0] <= edge) {
    while (m.realign_count && m.realign_at[0] <= edge) {
      memmove(&m.realign_at[0], &m.realign_at[1], sizeof(long long) * (size_t)(m.realign_count - 1));
      m.realign_count--;
    }
    start_realignment(edge);
  }
  if (m.align_state != ALIGN_IDLE) alignment_step(edge, zero_lanes);
  if (edge == m.next_beat) create_slot(edge);

  /* An old read beat at the start edge is still read, and the cancel follows it */
  if (m.cancel_after_beat) {
    m.cancel_after_beat = 0;
    cancel_switch(edge);
  }
  while (m.slots_evaluated < m.slots_created) {
    slot_entry *slot = &m.slots[m.slots_evaluated % SLOT_HISTORY];
    if (edge < slot->beat + 8) break;
    evaluate_slot(slot);
  }
  rate_frames(edge);
}

static void simulate_to(long long edge) {
  if (!m.in_run) return;
  while (m.done < edge - 1) {
    m.done++;
    step(m.done);
  }
}

void l1c_model_advance(long long edge) { simulate_to(edge + 1); }

/* Setup */
int l1c_model_init(const char *cfg_path, const char *scene, long long seed, int eta, int phi,
                   int et, int quadrant, int side) {
  memset(&m, 0, sizeof(m));
  if (l1c_config_load(cfg_path, &m.file_config)) return -1;
  if (quadrant >= 0) m.file_config.global[L1C_G_REGION] = (m.file_config.global[L1C_G_REGION] & 4u) | ((uint32_t)quadrant & 3u);
  if (side >= 0) m.file_config.global[L1C_G_REGION] = (m.file_config.global[L1C_G_REGION] & 3u) | ((uint32_t)(side & 1) << 2);
  int scene_id = l1c_scene_by_name(scene);
  if (scene_id < 0) {
    fprintf(stderr, "l1c_model: unknown scene %s\n", scene);
    return -1;
  }
  m.scene.scene = scene_id;
  m.scene.seed = (uint64_t)seed;
  m.scene.eta = eta;
  m.scene.phi = phi;
  m.scene.et_gev = et;
  m.scene.quadrant = (int)(m.file_config.global[L1C_G_REGION] & 3u);
  m.scene.side = (int)((m.file_config.global[L1C_G_REGION] >> 2) & 1u);
  m.scene.oot_mean = L1C_OOT_MEAN_DEFAULT;
  l1c_params_from_bank(m.file_config.bank, &m.study_params);
  if (eta >= L1C_CORE_COLS || phi >= L1C_CORE_ROWS) {
    fprintf(stderr, "l1c_model: object position eta %d phi %d outside the core\n", eta, phi);
    return -1;
  }
  m.apb_count = l1c_config_writes(&m.file_config, 0, m.apb_addr, m.apb_data, APB_LIST_MAX);
  m.initialized = 1;
  registers_reset();
  return 0;
}

void l1c_model_fill_row26(int on) { m.fill_row26 = on != 0; }
void l1c_model_fill_timing(int on) { m.fill_timing = on != 0; }

int l1c_model_oot_knobs(int oot_mean, int reject) {
  if (oot_mean < 0 || oot_mean > 1000 || (reject != 0 && reject != 1)) {
    fprintf(stderr, "l1c_model: out-of-time mean %d%% or reject %d out of range\n", oot_mean, reject);
    return -1;
  }
  m.scene.oot_mean = oot_mean;

  /* Clear the rejection masks of the file, so the block and the model run without rejection */
  if (!reject) {
    m.file_config.bank[(0x1030 - L1C_BANK_BASE) / 4] = 0;
    m.file_config.bank[(0x1034 - L1C_BANK_BASE) / 4] = 0;
    m.apb_count = l1c_config_writes(&m.file_config, 0, m.apb_addr, m.apb_data, APB_LIST_MAX);
  }
  return 0;
}

int l1c_model_study(int cls, int reject, int *truth, int *matched, int *extra, double *mean_excess) {
  if (cls < 0 || cls > 1 || reject < 0 || reject > 1) return -1;
  long count = m.study.matched[reject][cls];
  *truth = (int)m.study.truth[cls];
  *matched = (int)count;
  *extra = (int)m.study.extra[reject][cls];
  *mean_excess = count ? 0.5 * m.study.excess[reject][cls] / (double)count : 0.0;
  return (int)m.study.crossings;
}

void l1c_model_study_print(void) {
  l1c_study_print(&m.study, stdout);
  fflush(stdout);
}

int l1c_model_load_banked(const char *cfg_path) {
  l1c_config config;
  if (l1c_config_load(cfg_path, &config)) return -1;
  m.apb_count = l1c_config_writes(&config, 1, m.apb_addr, m.apb_data, APB_LIST_MAX);
  return 0;
}

int l1c_model_apb_count(void) { return m.apb_count; }

int l1c_model_apb_get(int index, int *addr, int *data) {
  if (index < 0 || index >= m.apb_count) return -1;
  *addr = m.apb_addr[index];
  *data = m.apb_data[index];
  return 0;
}

void l1c_model_reset(long long edge_r0) {
  registers_reset();
  for (int l = 0; l < L1C_LANES; l++) {
    lane_state *lane = &m.lane[l];
    lane_frame queue[LANE_QUEUE];
    int kept = 0;
    for (int i = 0; i < lane->queue_count; i++)
      if (lane->queue[i].edge >= edge_r0) queue[kept++] = lane->queue[i];
    memset(lane, 0, sizeof(*lane));
    memcpy(lane->queue, queue, sizeof(lane_frame) * (size_t)kept);
    lane->queue_count = kept;
    lane->state = HUNT;
  }
  m.r0 = edge_r0;
  m.done = edge_r0 - 1;
  m.in_run = 1;
  start_alignment(edge_r0);
  m.window_close = edge_r0 - 1;
  m.realign_count = 0;
  m.realign_active = 1;
  m.unaligned_from = edge_r0;
  m.realign_after_switch = 0;
  m.next_beat = edge_r0 + 10;
  m.last_beat = edge_r0;
  m.next_serial = 0;
  m.next_crossing = 0;
  m.read_orbit = DEFAULT_ORBIT;
  m.orbit_take_edge = -1;
  m.epoch_aligned = 0;
  m.epoch_first_pending = 0;
  m.schedule_switch = 0;
  m.switch_waiting = 0;
  m.cancel_after_beat = 0;
  m.realign_needed = 0;
  m.slots_created = m.slots_evaluated = m.fetch_serial = 0;
  m.fetched = NULL;
  m.out_first = 1;
  memset(m.out_crc, 0, sizeof(m.out_crc));
  m.accept_head = m.accept_count = 0;
  m.event_counter = 0;
  m.last_copy_edge = edge_r0 - 100;
  m.pending = 0;
  m.level_count = m.level_state = m.level_before = 0;

  /* Reset, the disabled readout and the missing BC0 hold from before the release */
  cause_clear();
  cause_note(CAUSE_RESET, 1, edge_r0 - CAUSE_BEFORE_RESET);
  cause_note(CAUSE_RESET, 0, edge_r0);
  cause_note(CAUSE_DISABLED, 1, edge_r0 - CAUSE_BEFORE_RESET);
  cause_note(CAUSE_NO_BC0, 1, edge_r0 - CAUSE_BEFORE_RESET);
  m.status_aligned = m.status_realign = 0;
  m.resync_active = m.resync_saw_alignment = 0;
  m.epoch_align_start = m.switch_align_start = edge_r0;
  m.accept_edge = -1;
  m.accepts_at_edge = 0;
  m.resync_end = -1;
  m.due_edge = -1;
  m.accepts_dropped = 0;
  fc_reset();
  rate_reset();
}

/* APB */
static uint32_t byte_mask(int strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++)
    if ((strb >> b) & 1) mask |= 0xFFu << (8 * b);
  return mask;
}

static int is_stopped_register(int addr) {
  return addr == 0x0010 || addr == 0x0014 || addr == 0x0028 || addr == 0x002C || addr == 0x0030;
}

int l1c_model_apb_write(long long edge, int addr, int data, int strb) {
  int a = addr & 0xFFFC;
  uint32_t bytes = byte_mask(strb), value = (uint32_t)data & bytes;

  /* The alignment takes LANE_MASK and the lock timeout after the writes of its edge */
  simulate_to(edge);
  if (a == 0x001C) m.align_mask = ((m.global[L1C_G_LANE_MASK] & ~bytes) | value) & L1C_LANE_BITS;
  if (a == 0x0020 && (bytes & 0xFFFF0000u))
    m.align_timeout = (int)((((m.global[L1C_G_LOCK] & ~bytes) | value) & l1c_reg_mask(a)) >> 16);

  /* Take the counts of this edge first, so that a clear in the same cycle wins */
  simulate_to(edge + 1);
  int index = 0;
  const l1c_reg_def *def = l1c_reg_find(a, &index);
  if (!def || def->kind == L1C_REG_RO) return 1;
  uint32_t mask = l1c_reg_mask(a);

  switch (def->kind) {
    case L1C_REG_COUNTER:
      if (a == 0x0060) m.count_l1a = 0;
      if (a == 0x0064) m.count_dropped = 0;
      if (a == 0x0068) m.count_nodata = 0;
      if (a == 0x006C) m.count_refused = 0;
      if (a == 0x0070) m.count_fc_single = 0;
      if (a == 0x0074) m.count_fc_double = 0;
      if (a == 0x0078) m.count_fc_phase = 0;
      if (a == 0x007C) m.count_bc0 = 0;
      if (a == 0x0080) m.count_alignment = 0;
      if (a >= 0x0100) {
        lane_state *lane = &m.lane[(a - 0x0100) / 16];
        switch (a & 0xC) {
          case 0x0: lane->count_crc = 0; break;
          case 0x4: lane->count_header = 0; break;
          case 0x8: lane->count_lock_loss = 0; break;
          default: lane->count_late = 0; break;
        }
      }
      return 0;
    case L1C_REG_BANKED: {
      /* Judge the pending switch at the setup edge */
      if (switch_pending(edge - 3)) return 1;
      uint32_t *word = &m.bank[m.active_bank ^ 1][index];
      *word = ((*word & ~bytes) | value) & mask;
      return 0;
    }
    case L1C_REG_SWITCH:
      if ((value & 1u) && !switch_pending(edge)) {
        m.switch_requested = 1;
        m.switch_request_edge = edge;
      }
      return 0;
    case L1C_REG_CONTROL:
      if (bytes & 0xFF) m.global[L1C_G_CONTROL] = value & 1u;
      if (value & 2u) schedule_realignment(edge + 1);
      if (value & 4u) l1c_model_counter_reset(edge);
      return 0;
    default: {
      int g = l1c_global_index(a);
      uint32_t merged = ((m.global[g] & ~bytes) | value) & mask;
      if (is_stopped_register(a) && (m.global[L1C_G_CONTROL] & 1u)) return 1;
      if (a == 0x002C && ((merged & 7u) < 1 || (merged & 7u) > 5 || ((merged >> 4) & 7u) >= (merged & 7u)))
        return 1;
      if (a == 0x0014 && merged < 16) return 1;
      if (a == 0x0030 && ((merged & 0x3Fu) > 32 || ((merged >> 8) & 0x3Fu) >= (merged & 0x3Fu)))
        return 1;
      m.global[g] = merged;

      /* The read takes a LANE_MASK write from the first header beat three edges after it */
      if (a == 0x001C) {
        if (m.mask_due_edge >= 0) m.read_mask = m.mask_due_value;
        m.mask_due_edge = edge;
        m.mask_due_value = merged & L1C_LANE_BITS;
      }
      return 0;
    }
  }
}

void l1c_model_apb_ending(long long edge, int addr, int data, int strb) {
  m.due_edge = edge;
  m.due_addr = addr & 0xFFFC;
  m.due_bytes = byte_mask(strb);
  m.due_value = (uint32_t)data & m.due_bytes;
}

int l1c_model_apb_read(long long edge, int addr, int *data, int *pslverr) {
  simulate_to(edge + 1);
  int a = addr & 0xFFFC, index = 0;
  *data = 0;
  *pslverr = 0;
  if (a >= L1C_BANK_BASE + L1C_MIRROR_OFFSET && a < L1C_BANK_BASE + L1C_MIRROR_OFFSET + 0x600) {
    const l1c_reg_def *def = l1c_reg_find(a - L1C_MIRROR_OFFSET, &index);
    if (!def) {
      *pslverr = 1;
      return 1;
    }
    *data = (int)m.bank[m.active_bank][index];
    return 1;
  }
  const l1c_reg_def *def = l1c_reg_find(a, &index);
  if (!def) {
    *pslverr = 1;
    return 1;
  }
  switch (def->kind) {
    case L1C_REG_BANKED:
      *data = (int)m.bank[m.active_bank ^ 1][index];
      return 1;
    case L1C_REG_SWITCH:
      *data = switch_pending(edge) | m.active_bank << 1;
      return 1;
    case L1C_REG_CONTROL:
      *data = (int)(m.global[L1C_G_CONTROL] & 1u);
      return 1;
    case L1C_REG_RW:
      *data = (int)m.global[l1c_global_index(a)];
      return 1;
    default:
      if (a == 0x0000 || a == 0x0004) {
        *data = (int)def->reset;
        return 1;
      }
      if (a == 0x0050) {
        *data = (int)m.lane_aligned;
        return 1;
      }
      if (a == 0x0044) {
        *data = m.event_counter;
        return 1;
      }
      if (a == 0x0040) {
        *data = (int)m.fc_orbit_count;
        return 1;
      }
      if (a == 0x000C) {
        resync_end_step(edge + 1);
        *data = m.status_aligned | m.status_realign << 1 | m.fc_phase_error << 2 | m.fc_bc0_seen << 4 |
                switch_pending(edge) << 5 | m.active_bank << 6 | m.resync_active << 7;
        return 1;
      }
      if (a == 0x0048) {
        *data = m.fc_crossing;
        return 1;
      }
      return 0;
  }
}

void l1c_model_resync(long long edge) {
  simulate_to(edge);
  schedule_realignment(edge + 2);
}

void l1c_model_read_beats(long long *last_beat, long long *next_beat) {
  *last_beat = m.last_beat;
  *next_beat = m.next_beat;
}

int l1c_model_alignment_edges(long long *wait_end, long long *first_zero, long long *window_open) {
  *wait_end = m.wait_end;
  *first_zero = m.first_zero;
  *window_open = m.window_open;
  return m.windows_closed;
}

int l1c_model_cancels(int *idle) {
  *idle = m.idle_cancels;
  return m.cancels;
}

int l1c_model_switch_waiting(long long *window_close, long long *last_old_beat,
                             long long *first_beat) {
  *window_close = m.window_close;
  *last_old_beat = m.last_old_beat;
  *first_beat = m.new_beat;
  return m.switch_waiting;
}

void l1c_model_counter_reset(long long edge) {
  simulate_to(edge);
  m.event_counter = 0;
  m.fc_orbit_count = 0;
}

/* Orbit length of the local crossing counter at a strobe. The strobe at the take edge already
 * wraps at the value that a write of the same edge leaves. */
static int strobe_orbit(long long edge) {
  if (m.orbit_take_edge < 0 || edge < m.orbit_take_edge) return m.read_orbit;
  uint32_t value = m.global[L1C_G_ORBIT];
  if (edge == m.orbit_take_edge && m.due_edge == edge && m.due_addr == 0x0014) {
    uint32_t merged = ((value & ~m.due_bytes) | m.due_value) & l1c_reg_mask(0x0014);
    if (merged >= 16 && !(m.global[L1C_G_CONTROL] & 1u)) value = merged;
  }
  return (int)value;
}

long long l1c_model_resync_end(void) { return m.resync_active ? -2 : m.resync_end; }

int l1c_model_accepts_dropped(void) { return m.accepts_dropped; }

int l1c_model_window_open(long long *window_open) {
  *window_open = m.window_open;
  return m.align_state == ALIGN_WINDOW;
}

/* Fast-command decoder */
static void fc_reset(void) {
  m.fc_have_phase = m.fc_phase = m.fc_phase_error = 0;
  m.fc_new_phase = -1;
  m.fc_new_count = m.fc_back_count = 0;
  m.fc_new_last = m.fc_back_last = 0;
  m.fc_bc0_seen = m.fc_crossing = 0;
  m.fc_orbit_count = 0;
}

int l1c_model_fc_strobe(long long edge, int word) {
  simulate_to(edge);
  int relearn = (int)(m.global[L1C_G_FC] & 0xFu);
  if (relearn < 1) relearn = 1;
  int phase = (int)(((edge - m.r0) % 10 + 10) % 10);

  /* Check the phase, learn a new one after relearn strobes on it */
  if (!m.fc_have_phase) {
    m.fc_have_phase = 1;
    m.fc_phase = phase;
  }
  if (phase != m.fc_phase) {
    if (phase == m.fc_new_phase && edge == m.fc_new_last + 10) m.fc_new_count++;
    else m.fc_new_count = 1;
    m.fc_new_phase = phase;
    m.fc_new_last = edge;
    m.fc_back_count = 0;
    if (m.fc_new_count < relearn) {
      m.fc_phase_error = 1;
      m.count_fc_phase = saturating_increment(m.count_fc_phase);
      return -1;
    }
    m.fc_phase = phase;
    m.fc_phase_error = 0;
    m.fc_bc0_seen = 0;
    m.fc_new_count = 0;
    m.fc_new_phase = -1;
  } else {
    m.fc_new_count = 0;
    m.fc_new_phase = -1;

    /* Strobes back on the learned phase clear the flag and keep the BC0 state */
    if (m.fc_phase_error) {
      if (m.fc_back_count > 0 && edge == m.fc_back_last + 10) m.fc_back_count++;
      else m.fc_back_count = 1;
      m.fc_back_last = edge;
      if (m.fc_back_count >= relearn) {
        m.fc_phase_error = 0;
        m.fc_back_count = 0;
      }
    }
  }

  /* Correct the word, then step the local crossing counter */
  int command = 0;
  int kind = l1c_hamming_decode(word & 0xFF, &command);
  if (kind == 1) m.count_fc_single = saturating_increment(m.count_fc_single);
  int orbit = strobe_orbit(edge);
  int previous = m.fc_crossing;
  m.fc_crossing = m.fc_crossing + 1 >= orbit ? 0 : m.fc_crossing + 1;
  if (kind == 2) {
    m.count_fc_double = saturating_increment(m.count_fc_double);
    return -1;
  }
  if (command & 1) {
    if (m.fc_bc0_seen && previous != orbit - 1) m.count_bc0 = saturating_increment(m.count_bc0);
    m.fc_crossing = 0;
    m.fc_orbit_count++;
    m.fc_bc0_seen = 1;
    rate_orbit_end(edge);
  }
  return command;
}

int l1c_model_fc_orbit(long long edge) {
  simulate_to(edge);
  return strobe_orbit(edge);
}

int l1c_model_fc_state(int *crossing, long long *orbit_count) {
  *crossing = m.fc_crossing;
  *orbit_count = (long long)m.fc_orbit_count;
  return m.fc_bc0_seen | m.fc_phase_error << 1;
}

/* Lane frames */
void l1c_model_lane_frame(long long seq, int lane_index, long long header_edge, int valid_mask,
                          int header_ok, int header_crossing, int flipped_word, int flipped_bit) {
  if (lane_index < 0 || lane_index >= L1C_LANES) return;
  lane_state *lane = &m.lane[lane_index];
  if (lane->queue_count == LANE_QUEUE) {
    fprintf(stderr, "l1c_model: lane %d frame queue full\n", lane_index);
    return;
  }
  lane_frame frame = {seq, header_edge, valid_mask, header_ok, header_crossing & 0xFFF,
                      flipped_word, flipped_bit};
  int at = lane->queue_count;
  while (at > 0 && lane->queue[at - 1].edge > header_edge) {
    lane->queue[at] = lane->queue[at - 1];
    at--;
  }
  lane->queue[at] = frame;
  lane->queue_count++;
}

void l1c_model_lane_control(long long edge, int lane_index) {
  if (lane_index < 0 || lane_index >= L1C_LANES) return;
  lane_state *lane = &m.lane[lane_index];
  if (lane->stray_count == LANE_STRAYS) {
    fprintf(stderr, "l1c_model: lane %d control word queue full\n", lane_index);
    return;
  }
  lane->stray[lane->stray_count++] = edge;
}

/* Output frames */
int l1c_model_next_frame(long long *edge, int *crossing, int *serial) {
  if (m.fetch_serial >= m.slots_evaluated) return 0;
  slot_entry *slot = &m.slots[m.fetch_serial % SLOT_HISTORY];
  m.fetched = slot;
  m.fetch_serial++;
  *edge = slot->edge;
  *crossing = slot->crossing;
  *serial = (int)slot->serial;
  return 1;
}

long long l1c_model_frame_word(int lane, int word) {
  if (!m.fetched || lane < 0 || lane >= L1C_OUT_LANES || word < 0 || word >= L1C_FRAME_WORDS)
    return 0;
  return (long long)m.fetched->words[lane][word];
}

int l1c_model_frames_due(long long edge) {
  simulate_to(edge + 1);
  int due = 0;
  for (long long s = m.fetch_serial; s < m.slots_created; s++)
    if (m.slots[s % SLOT_HISTORY].edge <= edge) due++;
  return due;
}

int l1c_model_frame_timing(int *flagged_ecal, int *flagged_hcal, int *rejected_ecal,
                           int *rejected_hcal) {
  if (!m.fetched) return 0;
  *flagged_ecal = (int)(m.fetched->record[22] & 0x1FF);
  *flagged_hcal = (int)((m.fetched->record[22] >> 32) & 0x1FF);
  *rejected_ecal = (int)(m.fetched->record[23] & 0x1FF);
  *rejected_hcal = (int)((m.fetched->record[23] >> 32) & 0x1FF);
  return 1;
}

int l1c_model_frame_residual(int cls, int index, double *fixed_et, double *double_et) {
  if (!m.fetched || cls < 0 || cls > 1 || index < 0 || index >= L1C_MAX_OBJECTS) return 0;
  if (!m.fetched->residual_valid[cls][index]) return 0;
  *fixed_et = m.fetched->residual_fixed[cls][index];
  *double_et = m.fetched->residual_double[cls][index];
  return 1;
}

/* Readout */

static void pending_change(int amount) {
  m.pending += amount;
  if (m.pending < 0) m.pending = 0;
}

/* Hysteresis state of the pending count at the edge before this one, whose fetches are all in */
static void level_step(void) {
  int high = (int)(m.global[L1C_G_BUSY] & 0x3Fu), low = (int)((m.global[L1C_G_BUSY] >> 8) & 0x3Fu);
  m.level_before = m.level_state;
  if (m.level_count >= high) m.level_state = 1;
  else if (m.level_count <= low) m.level_state = 0;
}

int l1c_model_pending(void) { return m.pending; }

/* Spans of the other causes */
static void cause_clear(void) {
  for (int c = 0; c < BUSY_CAUSES; c++) {
    m.cause_open[c] = 0;
    m.cause_latest[c] = 0;
    for (int i = 0; i < CAUSE_SPANS; i++) m.cause_from[c][i] = m.cause_to[c][i] = LLONG_MIN / 4;
  }
}

static void cause_note(int c, int held, long long edge) {
  if (held && !m.cause_open[c]) {
    m.cause_latest[c] = (m.cause_latest[c] + 1) % CAUSE_SPANS;
    m.cause_from[c][m.cause_latest[c]] = edge;
    m.cause_to[c][m.cause_latest[c]] = -1;
    m.cause_open[c] = 1;
  } else if (!held && m.cause_open[c]) {
    m.cause_to[c][m.cause_latest[c]] = edge - 1;
    m.cause_open[c] = 0;
  }
}

static int cause_busy(int c, long long edge) {
  for (int i = 0; i < CAUSE_SPANS; i++) {
    long long from = m.cause_from[c][i], to = m.cause_to[c][i];
    if (from == LLONG_MIN / 4) continue;
    if (edge >= from + cause_rise[c] && (to == -1 || edge <= to + cause_fall[c])) return 1;
  }
  return 0;
}

/* Causes of busy_o at edge, as bits: the levels, the ring lifetime, then the causes in enum
 * order. Call it once on every edge, after every other report of the edge, because it takes the
 * state of the causes at the end of the edge. */
int l1c_model_busy(long long edge) {
  simulate_to(edge + 1);

  /* judge the end of a resync at this edge, leaving out its accepts */
  resync_end_step(edge + 1);
  int resync = m.resync_active && (edge >= m.resync_start || m.cause_open[CAUSE_RESYNC]);
  cause_note(CAUSE_RESYNC, resync, edge);
  cause_note(CAUSE_DISABLED, !(m.global[L1C_G_CONTROL] & 1u), edge);
  cause_note(CAUSE_PHASE, m.fc_phase_error, edge);
  cause_note(CAUSE_NO_BC0, !m.fc_bc0_seen, edge);

  /* busy_o at edge shows the level state at edge - 2 */
  int bits = m.level_before | l1c_model_busy_ring(edge) << 1;
  for (int c = 0; c < BUSY_CAUSES; c++)
    if (cause_busy(c, edge)) bits |= 1 << (2 + c);
  return bits;
}

/* A record is written, and is the latest, from the edge at which word 9 of its frame is sent */
static long long record_edge(const slot_entry *slot) { return slot->edge + RECORD_WORD9; }

static const slot_entry *latest_record(long long edge) {
  for (long long s = m.slots_evaluated - 1; s >= 0 && s >= m.slots_evaluated - SLOT_HISTORY; s--) {
    const slot_entry *slot = &m.slots[s % SLOT_HISTORY];
    if (record_edge(slot) <= edge) return slot;
  }
  return NULL;
}

static int record_written_at(long long edge) {
  const slot_entry *slot = latest_record(edge);
  return slot && record_edge(slot) == edge;
}

static const slot_entry *slot_of(long long serial) {
  if (serial < 0 || serial >= m.slots_evaluated || serial < m.slots_evaluated - SLOT_HISTORY) return NULL;
  const slot_entry *slot = &m.slots[serial % SLOT_HISTORY];
  return slot->serial == serial ? slot : NULL;
}

/* Check a window's records and note its first overwrite as they are written, because a window
 * can wait longer than the model keeps its records */
static void window_slot(accept_entry *a, const slot_entry *slot) {
  if (a->no_record) return;
  long long first = a->last_serial - (a->length - 1);
  long long i = slot->serial - first;
  if (i >= 0 && i < a->length && slot->crossing != (a->first_crossing + (int)i) % a->orbit)
    a->window_bad = 1;
  if (slot->serial == first + RING_DEPTH && a->first_over < 0) a->first_over = record_edge(slot);
  if (slot->serial == first + BUSY_BEHIND && a->lifetime_from < 0)
    a->lifetime_from = record_edge(slot) + LIFETIME_AFTER_RECORD;
}

static void readout_slot_written(const slot_entry *slot) {
  for (int i = 0; i < m.accept_count; i++) window_slot(&m.accepts[(m.accept_head + i) % ACCEPT_QUEUE], slot);
}

/* An accept is refused from the resync's start edge up to the edge before its end. Judge the end at
 * this edge first, because an accept at the edge at which the resync ends is taken. */
int l1c_model_l1a(long long edge, int local_crossing, long long orbit_count, int refused,
                  int busy) {
  (void)busy;
  simulate_to(edge);
  if (m.resync_active && m.done >= edge) resync_end_step(edge + 1);
  if (m.resync_active && edge >= m.resync_start) refused = 1;
  if (m.due_edge == edge && m.due_addr == 0x0008 && (m.due_value & 2u)) refused = 1;
  if (refused) {
    m.count_refused = saturating_increment(m.count_refused);
    return 1;
  }
  m.count_l1a = saturating_increment(m.count_l1a);

  /* An accept at the closing edge belongs to the closing interval, which its own strobe closed */
  if (edge == m.rate_last_close && m.rate_copy_edge > edge) m.rate_closed[RATE_L1A]++;
  else m.rate_count[RATE_L1A]++;
  if (m.accept_edge != edge) m.accepts_at_edge = 0;
  m.accept_edge = edge;
  m.accepts_at_edge++;
  pending_change(1);
  if (m.accept_count == ACCEPT_QUEUE) {
    fprintf(stderr, "l1c_model: accept queue full\n");
    return 0;
  }
  accept_entry *a = &m.accepts[(m.accept_head + m.accept_count++) % ACCEPT_QUEUE];
  memset(a, 0, sizeof(*a));
  int orbit = (int)m.global[L1C_G_ORBIT];
  int latency = (int)m.global[L1C_G_L1A_LATENCY];
  int length = (int)(m.global[L1C_G_WINDOW] & 7u), pre = (int)((m.global[L1C_G_WINDOW] >> 4) & 7u);
  int accepted = ((local_crossing - latency) % orbit + orbit) % orbit;
  a->edge = edge;
  a->local_crossing = local_crossing & 0xFFF;
  a->orbit_count = orbit_count;
  a->event_number = m.event_counter;
  m.event_counter = (m.event_counter + 1) & 0xFFFFFF;
  a->header_edge = -1;
  a->copy_start = a->copy_edge = -1;
  a->first_over = a->lifetime_from = -1;
  a->first_crossing = ((accepted - pre) % orbit + orbit) % orbit;
  a->length = length;
  a->orbit = orbit;
  a->quadrant = (int)(m.global[L1C_G_REGION] & 3u);
  a->side = (int)((m.global[L1C_G_REGION] >> 2) & 1u);
  /* The latest record at the accept is the one written by the second edge after its strobe */
  const slot_entry *latest = latest_record(edge + ACCEPT_RECORD);
  if (!latest) {
    a->no_record = 1;
    a->behind = L1C_MODEL_NO_RECORD;
    return 0;
  }
  int last_crossing = (a->first_crossing + length - 1) % orbit;
  int d = ((latest->crossing - last_crossing) % orbit + orbit) % orbit;
  a->last_serial = d >= orbit - 16 ? latest->serial + (orbit - d) : latest->serial - d;
  a->latest_serial = latest->serial;
  a->latest_crossing = latest->crossing;
  a->behind = (int)(latest->serial - (a->last_serial - (length - 1)));

  /* Records written before the accept */
  long long first = a->last_serial - (length - 1);
  if (first < 0) a->window_bad = 1;
  for (long long serial = first; serial <= a->last_serial; serial++) {
    const slot_entry *slot = slot_of(serial);
    if (slot) window_slot(a, slot);
  }
  const slot_entry *over = slot_of(first + RING_DEPTH);
  if (over) window_slot(a, over);
  if (first + BUSY_BEHIND <= latest->serial) a->lifetime_from = edge + LIFETIME_AFTER_ACCEPT;
  const slot_entry *behind = slot_of(first + BUSY_BEHIND);
  if (behind) window_slot(a, behind);
  return 0;
}

/* Edge of the first overwrite of a window, or -1 when none is known yet */
static long long first_overwrite(const accept_entry *a) { return a->no_record ? -1 : a->first_over; }

/* Form of an event as the Copy timing section fixes it from its copy edge */
static int event_forms(const accept_entry *a, long long copy_edge) {
  if (a->no_record || a->window_bad) return L1C_MODEL_WITHOUT_DATA;
  if (a->last_serial - (a->length - 1) + RING_DEPTH <= a->latest_serial) return L1C_MODEL_WITHOUT_DATA;
  if (a->first_over >= 0 && a->first_over <= copy_edge) return L1C_MODEL_WITHOUT_DATA;
  return L1C_MODEL_WITH_DATA;
}

static void build_event(const accept_entry *a, int no_data) {
  int crc_flag = 0;
  const slot_entry *records[5];
  for (int i = 0; i < a->length && !no_data; i++) {
    records[i] = slot_of(a->last_serial - (a->length - 1 - i));
    if (!records[i]) {
      fprintf(stderr, "l1c_model: ERROR: records of event %d are no longer kept, so its data is unknown\n",
              a->event_number);
      no_data = 1;
      break;
    }
    for (int l = 0; l < L1C_LANES; l++)
      if ((records[i]->record[20] >> (l1c_lane_missing_bit(l) + 1)) & 1) crc_flag = 1;
  }
  if (no_data) m.count_nodata = saturating_increment(m.count_nodata);
  memset(m.event_words, 0, sizeof(m.event_words));
  m.event_words[0][0] = (uint64_t)(a->event_number & 0xFFFFFF) | (uint64_t)a->local_crossing << 32 |
                        (uint64_t)a->first_crossing << 44 | (uint64_t)a->length << 56 |
                        (uint64_t)no_data << 59 | (uint64_t)crc_flag << 60;
  m.event_words[0][1] = (uint64_t)(a->orbit_count & 0xFFFFFFFFll) | (uint64_t)a->quadrant << 32 |
                        (uint64_t)a->side << 34;
  m.event_beats = 1;
  if (no_data) return;
  for (int i = 0; i < a->length; i++)
    for (int j = 0; j < 6; j++) {
      for (int w = 0; w < 4; w++) m.event_words[m.event_beats][w] = records[i]->record[4 * j + w];
      m.event_beats++;
    }
}

int l1c_model_next_event(int seen_event_number, int *beats, int *event_number) {
  if (!m.accept_count) return -2;
  int found = -1;
  for (int i = 0; i < m.accept_count; i++)
    if (m.accepts[(m.accept_head + i) % ACCEPT_QUEUE].event_number == (seen_event_number & 0xFFFFFF)) {
      found = i;
      break;
    }
  int result = 0;
  if (found < 0) {
    found = 0;
    result = -1;
  }

  /* Skipped accepts must be the ones dropped at their third edge */
  int kept_skipped = 0;
  for (int i = 0; i < found; i++) {
    const accept_entry *skipped = &m.accepts[(m.accept_head + i) % ACCEPT_QUEUE];
    if (skipped->dropped) {
      if (result >= 0) result++;
    } else {
      kept_skipped++;
      result = -1;
    }
  }
  m.accept_head = (m.accept_head + found) % ACCEPT_QUEUE;
  m.accept_count -= found;
  const accept_entry *a = &m.accepts[m.accept_head];
  if (a->dropped) result = -1;
  pending_change(-(kept_skipped + (a->dropped ? 0 : 1)));
  m.level_count -= kept_skipped + (a->dropped ? 0 : 1);
  m.rate_count[RATE_EVENTS]++;

  /* An event taken before the model has copied it is an error, and its form is judged at the fetch */
  m.event_copy_start = a->copy_start;
  m.event_copy_edge = a->copy_edge;
  m.event_over = first_overwrite(a);
  if (a->copy_edge < 0)
    fprintf(stderr, "l1c_model: ERROR: event %d taken at edge %lld before its copy edge\n", a->event_number,
            m.done);
  m.event_forms = event_forms(a, a->copy_edge >= 0 ? a->copy_edge : m.done);
  build_event(a, m.event_forms == L1C_MODEL_WITHOUT_DATA);
  m.event_behind = a->behind;
  m.event_latest_serial = a->no_record ? -1 : a->latest_serial;
  m.event_latest_crossing = a->no_record ? -1 : a->latest_crossing;
  m.event_header_edge = a->header_edge;
  *beats = m.event_beats;
  *event_number = a->event_number;
  m.accept_head = (m.accept_head + 1) % ACCEPT_QUEUE;
  m.accept_count--;
  return result;
}

int l1c_model_event_behind(void) { return m.event_behind; }

long long l1c_model_event_latest(int *crossing) {
  *crossing = m.event_latest_crossing;
  return m.event_latest_serial;
}

int l1c_model_event_forms(void) { return m.event_forms; }

long long l1c_model_window_overwrite(int event_number) {
  for (int i = 0; i < m.accept_count; i++) {
    const accept_entry *a = &m.accepts[(m.accept_head + i) % ACCEPT_QUEUE];
    if (a->event_number == (event_number & 0xFFFFFF)) return first_overwrite(a);
  }
  return -1;
}

int l1c_model_event_copy_edges(long long *copy_start, long long *copy_edge, long long *overwritten,
                               long long *header_edge) {
  *copy_start = m.event_copy_start;
  *copy_edge = m.event_copy_edge;
  *overwritten = m.event_over;
  *header_edge = m.event_header_edge;
  return m.event_over >= 0;
}

int l1c_model_pending_copy(int event_number, long long *copy_start, long long *copy_edge) {
  for (int i = 0; i < m.accept_count; i++) {
    const accept_entry *a = &m.accepts[(m.accept_head + i) % ACCEPT_QUEUE];
    if (a->event_number == (event_number & 0xFFFFFF) && !a->dropped) {
      *copy_start = a->copy_start;
      *copy_edge = a->copy_edge;
      return 1;
    }
  }
  *copy_start = *copy_edge = -1;
  return 0;
}

void l1c_model_event_header(long long edge, int event_number) {
  for (int i = 0; i < m.accept_count; i++) {
    accept_entry *a = &m.accepts[(m.accept_head + i) % ACCEPT_QUEUE];
    if (a->event_number == (event_number & 0xFFFFFF) && !a->dropped) {
      if (a->header_edge < 0) a->header_edge = edge;
      return;
    }
  }
}

/* Whether the ring lifetime of one event sets busy at edge: from the fourteenth edge after its
 * strobe and the fourth after the record that puts its first crossing 384 behind, through the third
 * edge after its copy edge */
static int lifetime_busy(const accept_entry *a, long long edge) {
  if (a->dropped || a->no_record || a->lifetime_from < 0) return 0;
  long long from = a->edge + LIFETIME_AFTER_ACCEPT;
  if (a->lifetime_from > from) from = a->lifetime_from;
  return edge >= from && (a->copy_edge < 0 || edge <= a->copy_edge + LIFETIME_AFTER_COPY);
}

int l1c_model_busy_ring(long long edge) {
  m.ring_younger_only = 0;
  int oldest_waiting = 1, set = 0, by_oldest = 0;
  for (int i = 0; i < m.accept_count; i++) {
    const accept_entry *a = &m.accepts[(m.accept_head + i) % ACCEPT_QUEUE];
    if (a->dropped) continue;
    int waiting = a->copy_edge < 0 || a->copy_edge >= edge;
    if (lifetime_busy(a, edge)) {
      set = 1;
      if (waiting && oldest_waiting) by_oldest = 1;
      if (!waiting) by_oldest = 1;
    }
    if (waiting) oldest_waiting = 0;
  }
  m.ring_younger_only = set && !by_oldest;
  return set;
}

int l1c_model_busy_ring_younger(void) { return m.ring_younger_only; }

long long l1c_model_event_word(int beat, int word) {
  if (beat < 0 || beat >= m.event_beats || word < 0 || word > 3) return 0;
  return (long long)m.event_words[beat][word];
}

/* Counters and fast-command code */
int l1c_model_counter(int addr) {
  int a = addr & 0xFFFC;
  switch (a) {
    case 0x0060: return (int)m.count_l1a;
    case 0x0064: return (int)m.count_dropped;
    case 0x0068: return (int)m.count_nodata;
    case 0x006C: return (int)m.count_refused;
    case 0x0070: return (int)m.count_fc_single;
    case 0x0074: return (int)m.count_fc_double;
    case 0x0078: return (int)m.count_fc_phase;
    case 0x007C: return (int)m.count_bc0;
    case 0x0080: return (int)m.count_alignment;
    default: break;
  }
  if (a >= 0x0100 && a < 0x0100 + 16 * L1C_LANES) {
    const lane_state *lane = &m.lane[(a - 0x0100) / 16];
    switch (a & 0xC) {
      case 0x0: return (int)lane->count_crc;
      case 0x4: return (int)lane->count_header;
      case 0x8: return (int)lane->count_lock_loss;
      default: return (int)lane->count_late;
    }
  }
  return -1;
}

int l1c_model_fc_encode(int command) { return l1c_hamming_encode(command & 0xF); }

int l1c_model_fc_decode(int word, int *command) { return l1c_hamming_decode(word & 0xFF, command); }

/* Rate counters */
static void rate_reset(void) {
  memset(m.rate_threshold_reg, 0, sizeof(m.rate_threshold_reg));
  memset(m.rate_threshold, 0, sizeof(m.rate_threshold));
  memset(m.rate_count, 0, sizeof(m.rate_count));
  memset(m.rate_closed, 0, sizeof(m.rate_closed));
  memset(m.rate_result, 0, sizeof(m.rate_result));
  m.rate_interval_reg = 1;
  m.rate_length = 1;
  m.rate_orbits = 0;
  m.rate_status = 0;
  m.rate_last_close = m.rate_copy_edge = -1;
  m.rate_counted_serial = 0;
}

/* Count each frame at the edge at which its word 9 is sent, with the open interval's thresholds */
static void rate_frames(long long edge) {
  while (m.rate_counted_serial < m.slots_evaluated) {
    const slot_entry *slot = &m.slots[m.rate_counted_serial % SLOT_HISTORY];
    if (record_edge(slot) > edge) break;
    for (int c = 0; c < 3; c++) {
      int threshold = m.rate_threshold[c] > 0 ? m.rate_threshold[c] : 1;
      if ((int)(slot->words[c][1] & 0xFFF) >= threshold) m.rate_count[RATE_JET + c]++;
    }
    m.rate_count[RATE_REJECT_ECAL] += slot->record[23] & 0x1FF;
    m.rate_count[RATE_REJECT_HCAL] += (slot->record[23] >> 32) & 0x1FF;
    m.rate_counted_serial++;
  }
}

/* Results and RATE_STATUS take the closed interval at its copy edge */
static void rate_copy(long long edge) {
  if (m.rate_copy_edge < 0 || edge < m.rate_copy_edge) return;
  memcpy(m.rate_result, m.rate_closed, sizeof(m.rate_result));
  m.rate_status = (m.rate_status + 1) & 0xFFFF;
  m.rate_copy_edge = -1;
}

static void rate_open(void) {
  memset(m.rate_count, 0, sizeof(m.rate_count));
  m.rate_orbits = 0;
  m.rate_length = m.rate_interval_reg ? (int)m.rate_interval_reg : 1;
  for (int c = 0; c < 3; c++) m.rate_threshold[c] = (int)m.rate_threshold_reg[c];
}

/* A decoded BC0 at edge ends an orbit, and the interval when it has its length. The counts of
 * that edge belong to the closing interval. */
static void rate_orbit_end(long long edge) {
  rate_frames(edge);
  rate_copy(edge);
  if (++m.rate_orbits < m.rate_length) return;
  memcpy(m.rate_closed, m.rate_count, sizeof(m.rate_closed));
  m.rate_copy_edge = edge + RATE_COPY;
  m.rate_last_close = edge;
  rate_open();
}

void l1c_model_rate_write(long long edge, int addr, int data, int strb) {
  int a = addr & 0xFFFC;
  uint32_t bytes = byte_mask(strb);
  simulate_to(edge + 1);
  rate_copy(edge);
  if (a == 0x0900) m.rate_interval_reg = ((m.rate_interval_reg & ~bytes) | ((uint32_t)data & bytes)) & 0xFFFF;
  else if (a >= 0x0904 && a <= 0x090C) {
    uint32_t *reg = &m.rate_threshold_reg[(a - 0x0904) / 4];
    *reg = ((*reg & ~bytes) | ((uint32_t)data & bytes)) & 0xFFF;
  } else {
    return;
  }

  /* A write at the closing edge still applies to the interval that opens after it */
  if (edge == m.rate_last_close) {
    m.rate_length = m.rate_interval_reg ? (int)m.rate_interval_reg : 1;
    for (int c = 0; c < 3; c++) m.rate_threshold[c] = (int)m.rate_threshold_reg[c];
  }
}

int l1c_model_rate_read(long long edge, int addr, int *data) {
  int a = addr & 0xFFFC;
  simulate_to(edge + 1);
  rate_copy(edge);
  *data = 0;
  if (a == 0x0900) *data = (int)m.rate_interval_reg;
  else if (a >= 0x0904 && a <= 0x090C) *data = (int)m.rate_threshold_reg[(a - 0x0904) / 4];
  else if (a == 0x0910) *data = (int)m.rate_status;
  else if ((a >= 0x0920 && a <= 0x0930) || a == 0x093C || a == 0x0940) {
    uint64_t value = m.rate_result[(a - 0x0920) / 4];
    *data = (int)(uint32_t)(value > 0xFFFFFFFFull ? 0xFFFFFFFFull : value);
  } else {
    return 0;
  }
  return 1;
}
