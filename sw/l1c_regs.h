/* Cassis-L1CT register map */

#ifndef L1C_REGS_H
#define L1C_REGS_H

#include <stdint.h>

/* Field helpers */
#define L1C_FIELD_MASK(lsb, width) ((((uint32_t)1u << (width)) - 1u) << (lsb))
#define L1C_FIELD_GET(value, lsb, width) (((uint32_t)(value) >> (lsb)) & (((uint32_t)1u << (width)) - 1u))
#define L1C_FIELD_SET(value, lsb, width) (((uint32_t)(value) << (lsb)) & L1C_FIELD_MASK(lsb, width))

/* Identification */
#define L1C_ID                      0x0000u
#define L1C_ID_VALUE                0x4C314354u
#define L1C_VERSION                 0x0004u
#define L1C_VERSION_VALUE           0x00010100u

/* Control */
#define L1C_CONTROL                 0x0008u
#define L1C_CONTROL_READOUT_ENABLE  (1u << 0)
#define L1C_CONTROL_RESYNC          (1u << 1)
#define L1C_CONTROL_COUNTER_RESET   (1u << 2)

/* Status */
#define L1C_STATUS                  0x000Cu
#define L1C_STATUS_RESET            0x00000008u
#define L1C_STATUS_ALIGNED          (1u << 0)
#define L1C_STATUS_REALIGN_NEEDED   (1u << 1)
#define L1C_STATUS_FC_PHASE_ERROR   (1u << 2)
#define L1C_STATUS_BUSY             (1u << 3)
#define L1C_STATUS_BC0_SEEN         (1u << 4)
#define L1C_STATUS_SWITCH_PENDING   (1u << 5)
#define L1C_STATUS_ACTIVE_BANK      (1u << 6)
#define L1C_STATUS_RESYNC_ACTIVE    (1u << 7)

/* Chip region */
#define L1C_REGION                  0x0010u
#define L1C_REGION_QUADRANT_LSB     0
#define L1C_REGION_QUADRANT_WIDTH   2
#define L1C_REGION_ETA_SIDE         (1u << 2)

/* Orbit length, 16 to 4095 crossings */
#define L1C_ORBIT_LENGTH            0x0014u
#define L1C_ORBIT_LENGTH_RESET      3564u
#define L1C_ORBIT_LENGTH_LSB        0
#define L1C_ORBIT_LENGTH_WIDTH      12
#define L1C_ORBIT_LENGTH_MIN        16u
#define L1C_ORBIT_LENGTH_MAX        4095u

/* Bank switch */
#define L1C_BANK_SWITCH             0x0018u
#define L1C_BANK_SWITCH_REQUEST     (1u << 0)
#define L1C_BANK_SWITCH_PENDING     (1u << 0)
#define L1C_BANK_SWITCH_ACTIVE      (1u << 1)

/* Input lane mask, timing lanes masked at reset */
#define L1C_LANE_MASK               0x001Cu
#define L1C_LANE_MASK_RESET         0x07000000u
#define L1C_LANE_MASK_LSB           0
#define L1C_LANE_MASK_WIDTH         27

/* Lane lock settings */
#define L1C_LOCK_CONFIG             0x0020u
#define L1C_LOCK_CONFIG_RESET       0x01000304u
#define L1C_LOCK_CONFIG_VERIFY_LSB  0
#define L1C_LOCK_CONFIG_VERIFY_WIDTH 4
#define L1C_LOCK_CONFIG_LOSS_LSB    8
#define L1C_LOCK_CONFIG_LOSS_WIDTH  4
#define L1C_LOCK_CONFIG_TIMEOUT_LSB 16
#define L1C_LOCK_CONFIG_TIMEOUT_WIDTH 16

/* Fast-command settings */
#define L1C_FC_CONFIG               0x0024u
#define L1C_FC_CONFIG_RESET         0x00000008u
#define L1C_FC_CONFIG_RELEARN_LSB   0
#define L1C_FC_CONFIG_RELEARN_WIDTH 4

/* Readout settings */
#define L1C_L1A_LATENCY             0x0028u
#define L1C_L1A_LATENCY_RESET       128u
#define L1C_L1A_LATENCY_LSB         0
#define L1C_L1A_LATENCY_WIDTH       9

#define L1C_WINDOW                  0x002Cu
#define L1C_WINDOW_RESET            0x00000025u
#define L1C_WINDOW_LENGTH_LSB       0
#define L1C_WINDOW_LENGTH_WIDTH     3
#define L1C_WINDOW_LENGTH_MIN       1u
#define L1C_WINDOW_LENGTH_MAX       5u
#define L1C_WINDOW_PRE_LSB          4
#define L1C_WINDOW_PRE_WIDTH        3

#define L1C_BUSY_LEVELS             0x0030u
#define L1C_BUSY_LEVELS_RESET       0x00001820u
#define L1C_BUSY_LEVELS_HIGH_LSB    0
#define L1C_BUSY_LEVELS_HIGH_WIDTH  6
#define L1C_BUSY_LEVELS_LOW_LSB     8
#define L1C_BUSY_LEVELS_LOW_WIDTH   6

/* Timebase and readout state, read-only */
#define L1C_ORBIT_COUNT             0x0040u
#define L1C_EVENT_COUNT             0x0044u
#define L1C_EVENT_COUNT_LSB         0
#define L1C_EVENT_COUNT_WIDTH       24
#define L1C_CROSSING                0x0048u
#define L1C_CROSSING_LSB            0
#define L1C_CROSSING_WIDTH          12
#define L1C_LANE_LOCKED             0x004Cu
#define L1C_LANE_LOCKED_LSB         0
#define L1C_LANE_LOCKED_WIDTH       27
#define L1C_LANE_ALIGNED            0x0050u
#define L1C_LANE_ALIGNED_LSB        0
#define L1C_LANE_ALIGNED_WIDTH      27

/* Global counters, any write clears */
#define L1C_CNT_L1A                 0x0060u
#define L1C_CNT_DROPPED             0x0064u
#define L1C_CNT_NODATA              0x0068u
#define L1C_CNT_REFUSED             0x006Cu
#define L1C_CNT_FC_SINGLE           0x0070u
#define L1C_CNT_FC_DOUBLE           0x0074u
#define L1C_CNT_FC_PHASE            0x0078u
#define L1C_CNT_BC0                 0x007Cu
#define L1C_CNT_ALIGNMENT           0x0080u

/* Input lanes: towers on lanes 0 to 23, out-of-time bits on lanes 24 to 26 */
#define L1C_TOWER_LANES             24u
#define L1C_TIMING_LANES            3u
#define L1C_INPUT_LANES             27u
#define L1C_TIMING_LANE(row)        (L1C_TOWER_LANES + (uint32_t)(row) % 3u)
#define L1C_TIMING_WORD(row)        (1u + (uint32_t)(row) / 3u)
#define L1C_TIMING_ECAL_BIT(column) (2u * (uint32_t)(column))
#define L1C_TIMING_HCAL_BIT(column) (2u * (uint32_t)(column) + 1u)

/* Per-lane counters, 16 bits, saturating, any write clears */
#define L1C_LANE_COUNTER_WIDTH      16
#define L1C_LANE_CRC(lane)          (0x0100u + 16u * (uint32_t)(lane))
#define L1C_LANE_HEADER(lane)       (0x0104u + 16u * (uint32_t)(lane))
#define L1C_LANE_LOCK_LOSS(lane)    (0x0108u + 16u * (uint32_t)(lane))
#define L1C_LANE_LATE(lane)         (0x010Cu + 16u * (uint32_t)(lane))

/* Spy buffer: 64 crossings of ten beats of every input lane */
#define L1C_SPY_CROSSINGS           64u
#define L1C_SPY_BEATS               10u
#define L1C_SPY_CONTROL             0x0800u
#define L1C_SPY_CONTROL_ARM         (1u << 0)
#define L1C_SPY_CONTROL_AT_CROSSING (1u << 1)
#define L1C_SPY_START               0x0804u
#define L1C_SPY_START_LSB           0
#define L1C_SPY_START_WIDTH         12
#define L1C_SPY_STATUS              0x0808u
#define L1C_SPY_STATUS_ARMED        (1u << 0)
#define L1C_SPY_STATUS_CAPTURING    (1u << 1)
#define L1C_SPY_STATUS_FROZEN       (1u << 2)
#define L1C_SPY_STATUS_FIRST_LSB    16
#define L1C_SPY_STATUS_FIRST_WIDTH  12
#define L1C_SPY_ADDR                0x080Cu
#define L1C_SPY_ADDR_UPPER          (1u << 0)
#define L1C_SPY_ADDR_LANE_LSB       1
#define L1C_SPY_ADDR_LANE_WIDTH     5
#define L1C_SPY_ADDR_BEAT_LSB       6
#define L1C_SPY_ADDR_BEAT_WIDTH     4
#define L1C_SPY_ADDR_CROSSING_LSB   10
#define L1C_SPY_ADDR_CROSSING_WIDTH 6
#define L1C_SPY_ADDR_OF(crossing, beat, lane, upper) \
  (L1C_FIELD_SET(crossing, L1C_SPY_ADDR_CROSSING_LSB, L1C_SPY_ADDR_CROSSING_WIDTH) | \
   L1C_FIELD_SET(beat, L1C_SPY_ADDR_BEAT_LSB, L1C_SPY_ADDR_BEAT_WIDTH) | \
   L1C_FIELD_SET(lane, L1C_SPY_ADDR_LANE_LSB, L1C_SPY_ADDR_LANE_WIDTH) | ((upper) ? L1C_SPY_ADDR_UPPER : 0u))
#define L1C_SPY_DATA                0x0810u

/* Rate counters: results of the last whole interval, saturating at 0xFFFFFFFF */
#define L1C_RATE_INTERVAL           0x0900u
#define L1C_RATE_INTERVAL_RESET     1u
#define L1C_RATE_INTERVAL_LSB       0
#define L1C_RATE_INTERVAL_WIDTH     16
#define L1C_RATE_JET_THR            0x0904u
#define L1C_RATE_EG_THR             0x0908u
#define L1C_RATE_TAU_THR            0x090Cu
#define L1C_RATE_THR_LSB            0
#define L1C_RATE_THR_WIDTH          12
#define L1C_RATE_STATUS             0x0910u
#define L1C_RATE_STATUS_INTERVALS_LSB 0
#define L1C_RATE_STATUS_INTERVALS_WIDTH 16
#define L1C_RATE_JET                0x0920u
#define L1C_RATE_EGAMMA             0x0924u
#define L1C_RATE_TAU                0x0928u
#define L1C_RATE_L1A                0x092Cu
#define L1C_RATE_EVENTS             0x0930u
#define L1C_RATE_DROPPED            0x0934u
#define L1C_RATE_BUSY               0x0938u
#define L1C_RATE_REJECT_ECAL        0x093Cu
#define L1C_RATE_REJECT_HCAL        0x0940u

/* Banked registers: the shadow bank at these addresses, the active bank at the mirror */
#define L1C_BANKED_BASE             0x1000u
#define L1C_BANKED_END              0x1600u
#define L1C_MIRROR_OFFSET           0x2000u
#define L1C_MIRROR(addr)            ((uint32_t)(addr) + L1C_MIRROR_OFFSET)

#define L1C_THRESHOLD_LSB           0
#define L1C_THRESHOLD_WIDTH         8

#define L1C_JET_SEED_THR            0x1000u
#define L1C_JET_SEED_THR_RESET      10u
#define L1C_PILEUP_THR              0x1004u
#define L1C_PILEUP_THR_RESET        6u
#define L1C_EG_SEED_THR             0x1008u
#define L1C_EG_SEED_THR_RESET       4u
#define L1C_TAU_SEED_THR            0x100Cu
#define L1C_TAU_SEED_THR_RESET      6u
#define L1C_EG_HOE                  0x1010u
#define L1C_EG_HOE_RESET            32u
#define L1C_EG_SHAPE                0x1014u
#define L1C_EG_SHAPE_RESET          204u
#define L1C_EG_ISO_THR              0x1018u
#define L1C_EG_ISO_THR_RESET        8u
#define L1C_TAU_ISO_THR             0x101Cu
#define L1C_TAU_ISO_THR_RESET       10u
#define L1C_SUM_THR                 0x1020u
#define L1C_SUM_THR_RESET           1u
#define L1C_HT_THR                  0x1024u
#define L1C_HT_THR_RESET            60u
#define L1C_HT_THR_LSB              0
#define L1C_HT_THR_WIDTH            12
#define L1C_ET_MASK                 0x1028u
#define L1C_ET_MASK_RESET           0x0FFFFFFFu
#define L1C_HT_MASK                 0x102Cu
#define L1C_HT_MASK_RESET           0x0FFFFFFFu
#define L1C_COLUMN_MASK_LSB         0
#define L1C_COLUMN_MASK_WIDTH       28

/* Out-of-time rejection, one enable bit per chip column */
#define L1C_REJECT_ECAL             0x1030u
#define L1C_REJECT_ECAL_RESET       0x00000000u
#define L1C_REJECT_HCAL             0x1034u
#define L1C_REJECT_HCAL_RESET       0x00000000u
#define L1C_REJECT_COLUMN(column)   (1u << (column))
#define L1C_REJECT_CEILING          0x1038u
#define L1C_REJECT_CEILING_RESET    0x0000FFFFu
#define L1C_REJECT_CEILING_ECAL_LSB 0
#define L1C_REJECT_CEILING_HCAL_LSB 8
#define L1C_REJECT_CEILING_WIDTH    8

/* Jet scale per core column, eight fraction bits */
#define L1C_CORE_COLUMNS            28u
#define L1C_JET_SCALE(column)       (0x1100u + 4u * (uint32_t)(column))
#define L1C_JET_SCALE_RESET         256u
#define L1C_JET_SCALE_LSB           0
#define L1C_JET_SCALE_WIDTH         10

/* Calibration words per chip column */
#define L1C_CHIP_COLUMNS            32u
#define L1C_CAL_ECAL(column, word)  (0x1200u + 16u * (uint32_t)(column) + 4u * (uint32_t)(word))
#define L1C_CAL_HCAL(column, word)  (0x1400u + 16u * (uint32_t)(column) + 4u * (uint32_t)(word))
#define L1C_CAL_WORD_SLOPES         0u
#define L1C_CAL_WORD_OFFSETS_LOW    1u
#define L1C_CAL_WORD_OFFSETS_HIGH   2u
#define L1C_CAL_WORD_BREAKPOINTS    3u

/* Slopes m0 to m3, Q1.7, one byte each */
#define L1C_CAL_SLOPE_LSB(segment)  (8 * (segment))
#define L1C_CAL_SLOPE_WIDTH         8
/* Offsets o0 and o1 in word 1, o2 and o3 in word 2 */
#define L1C_CAL_OFFSET_WORD(segment) (1u + ((uint32_t)(segment) >> 1))
#define L1C_CAL_OFFSET_LSB(segment) (16 * ((segment) & 1))
#define L1C_CAL_OFFSET_WIDTH        16
/* Breakpoints b1 to b3 */
#define L1C_CAL_BREAK_LSB(index)    (8 * ((index) - 1))
#define L1C_CAL_BREAK_WIDTH         8

/* Identity calibration, v = 128 x */
#define L1C_CAL_IDENTITY_SLOPES       0x80808080u
#define L1C_CAL_IDENTITY_OFFSETS_LOW  0x20000000u
#define L1C_CAL_IDENTITY_OFFSETS_HIGH 0x60004000u
#define L1C_CAL_IDENTITY_BREAKPOINTS  0x00C08040u

#endif
