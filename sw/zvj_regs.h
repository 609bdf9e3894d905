#ifndef ZVJ_REGS_H
#define ZVJ_REGS_H

/* GRID, defined before inclusion for the reduced build */
#ifndef ZVJ_N_ETA
#define ZVJ_N_ETA 64
#endif
#ifndef ZVJ_N_PHI
#define ZVJ_N_PHI 72
#endif

/* IDENTIFICATION AND CONTROL */
#define ZVJ_ID 0x000u
#define ZVJ_ID_VALUE 0x5A564A01u

#define ZVJ_CTRL 0x004u
#define ZVJ_CTRL_RESET 0x00000001u
#define ZVJ_CTRL_ENABLE_SHIFT 0u
#define ZVJ_CTRL_ENABLE_MASK 0x00000001u
#define ZVJ_CTRL_CNT_CLEAR_SHIFT 1u
#define ZVJ_CTRL_CNT_CLEAR_MASK 0x00000002u /* reads 0 */

#define ZVJ_STATUS 0x008u
#define ZVJ_STATUS_RESET 0x00000000u
#define ZVJ_STATUS_FRAME_OPEN_SHIFT 0u
#define ZVJ_STATUS_FRAME_OPEN_MASK 0x00000001u
#define ZVJ_STATUS_BUSY_SHIFT 1u
#define ZVJ_STATUS_BUSY_MASK 0x00000002u

#define ZVJ_STICKY 0x00Cu /* write 1 to clear */
#define ZVJ_STICKY_RESET 0x00000000u
#define ZVJ_STICKY_LINK_ERROR_SHIFT 0u
#define ZVJ_STICKY_LINK_ERROR_MASK 0x00000001u
#define ZVJ_STICKY_BX_SPLIT_SHIFT 1u
#define ZVJ_STICKY_BX_SPLIT_MASK 0x00000002u
#define ZVJ_STICKY_DERAND_OVERFLOW_SHIFT 2u
#define ZVJ_STICKY_DERAND_OVERFLOW_MASK 0x00000004u

/* THRESHOLDS, tower and object ET in 0.5 GeV */
#define ZVJ_JET_SEED 0x010u
#define ZVJ_JET_SEED_MASK 0x000003FFu
#define ZVJ_JET_SEED_RESET 10u

#define ZVJ_EG_SEED 0x014u
#define ZVJ_EG_SEED_MASK 0x000001FFu
#define ZVJ_EG_SEED_RESET 4u

#define ZVJ_TAU_SEED 0x018u
#define ZVJ_TAU_SEED_MASK 0x000003FFu
#define ZVJ_TAU_SEED_RESET 8u

#define ZVJ_PU_THRESHOLD 0x01Cu
#define ZVJ_PU_THRESHOLD_MASK 0x000003FFu
#define ZVJ_PU_THRESHOLD_RESET 8u

#define ZVJ_MET_THRESHOLD 0x020u
#define ZVJ_MET_THRESHOLD_MASK 0x000003FFu
#define ZVJ_MET_THRESHOLD_RESET 1u

#define ZVJ_HT_THRESHOLD 0x024u
#define ZVJ_HT_THRESHOLD_MASK 0x0000FFFFu
#define ZVJ_HT_THRESHOLD_RESET 40u

#define ZVJ_BUSY_THRESHOLD 0x028u
#define ZVJ_BUSY_THRESHOLD_MASK 0x0000000Fu
#define ZVJ_BUSY_THRESHOLD_RESET 3u

/* EVENT COUNT, 32 bits, wrapping */
#define ZVJ_EVENT_COUNT 0x02Cu

/* LANE ENABLE, lane l at bit l % 32 of word l / 32 */
#define ZVJ_LANE_ENABLE_BASE 0x030u
#define ZVJ_LANE_ENABLE_STRIDE 4u
#define ZVJ_LANE_ENABLE_WORDS 3u
#define ZVJ_LANE_ENABLE(n) (ZVJ_LANE_ENABLE_BASE + ZVJ_LANE_ENABLE_STRIDE * (unsigned)(n))
#define ZVJ_LANE_ENABLE_MASK(n)                              \
  ((ZVJ_N_PHI >= 32 * ((n) + 1)) ? 0xFFFFFFFFu               \
   : (ZVJ_N_PHI <= 32 * (n))     ? 0u                        \
                                 : ((1u << (ZVJ_N_PHI - 32 * (n))) - 1u))
#define ZVJ_LANE_ENABLE_RESET(n) ZVJ_LANE_ENABLE_MASK(n)

/* VERSION of the block, read only */
#define ZVJ_VERSION 0x03Cu
#define ZVJ_VERSION_RESET 0x00000100u
#define ZVJ_VERSION_MINOR_SHIFT 0u
#define ZVJ_VERSION_MINOR_MASK 0x000000FFu
#define ZVJ_VERSION_MAJOR_SHIFT 8u
#define ZVJ_VERSION_MAJOR_MASK 0x0000FF00u

/* READOUT COUNTERS, 32 bits, saturating */
#define ZVJ_L1A_RECEIVED 0x040u
#define ZVJ_L1A_MATCHED 0x044u
#define ZVJ_L1A_UNMATCHED 0x048u
#define ZVJ_L1A_DUPLICATE 0x04Cu
#define ZVJ_L1A_TOO_OLD 0x050u
#define ZVJ_L1A_OVERFLOW 0x054u
#define ZVJ_RECORDS_SENT 0x058u
#define ZVJ_BUSY_CYCLES 0x05Cu
#define ZVJ_READOUT_COUNT_BASE ZVJ_L1A_RECEIVED
#define ZVJ_READOUT_COUNT_STRIDE 4u
#define ZVJ_READOUT_COUNT_WORDS 8u

/* GAIN TABLE, one word per ring, 10 fractional bits */
#define ZVJ_GAIN_BASE 0x100u
#define ZVJ_GAIN_STRIDE 4u
#define ZVJ_GAIN(e) (ZVJ_GAIN_BASE + ZVJ_GAIN_STRIDE * (unsigned)(e))
#define ZVJ_GAIN_EM_SHIFT 0u
#define ZVJ_GAIN_EM_MASK 0x00000FFFu
#define ZVJ_GAIN_HAD_SHIFT 16u
#define ZVJ_GAIN_HAD_MASK 0x0FFF0000u
#define ZVJ_GAIN_ONE 0x400u
#define ZVJ_GAIN_RESET 0x04000400u

/* TOWER MASK, two words per lane, bit i of word h masks eta 32h + i */
#define ZVJ_TOWER_MASK_BASE 0x400u
#define ZVJ_TOWER_MASK_STRIDE 8u
#define ZVJ_TOWER_MASK(l, h) \
  (ZVJ_TOWER_MASK_BASE + ZVJ_TOWER_MASK_STRIDE * (unsigned)(l) + 4u * (unsigned)(h))
#define ZVJ_TOWER_MASK_MASK(h)                               \
  ((ZVJ_N_ETA >= 32 * ((h) + 1)) ? 0xFFFFFFFFu               \
   : (ZVJ_N_ETA <= 32 * (h))     ? 0u                        \
                                 : ((1u << (ZVJ_N_ETA - 32 * (h))) - 1u))
#define ZVJ_TOWER_MASK_RESET 0u

/* LANE ERROR COUNTERS, 16 bits, saturating */
#define ZVJ_HDR_ERR_COUNT_BASE 0x800u
#define ZVJ_HDR_ERR_COUNT_STRIDE 4u
#define ZVJ_HDR_ERR_COUNT(l) (ZVJ_HDR_ERR_COUNT_BASE + ZVJ_HDR_ERR_COUNT_STRIDE * (unsigned)(l))
#define ZVJ_TRL_ERR_COUNT_BASE 0xA00u
#define ZVJ_TRL_ERR_COUNT_STRIDE 4u
#define ZVJ_TRL_ERR_COUNT(l) (ZVJ_TRL_ERR_COUNT_BASE + ZVJ_TRL_ERR_COUNT_STRIDE * (unsigned)(l))
#define ZVJ_ERR_COUNT_MASK 0x0000FFFFu

/* ISOLATION TABLES, eta bin r = e * 8 / N_ETA, ET bin b */
#define ZVJ_ISO_ETA_BINS 8u
#define ZVJ_ISO_ET_BINS 16u
#define ZVJ_EG_ISO_LUT_BASE 0xC00u
#define ZVJ_TAU_ISO_LUT_BASE 0xE00u
#define ZVJ_ISO_LUT_STRIDE 4u
#define ZVJ_EG_ISO_LUT(r, b) \
  (ZVJ_EG_ISO_LUT_BASE + ZVJ_ISO_LUT_STRIDE * (ZVJ_ISO_ET_BINS * (unsigned)(r) + (unsigned)(b)))
#define ZVJ_TAU_ISO_LUT(r, b) \
  (ZVJ_TAU_ISO_LUT_BASE + ZVJ_ISO_LUT_STRIDE * (ZVJ_ISO_ET_BINS * (unsigned)(r) + (unsigned)(b)))
#define ZVJ_ISO_LUT_MASK 0x0000FFFFu
#define ZVJ_ISO_LUT_RESET 0x0000FFFFu

#endif
