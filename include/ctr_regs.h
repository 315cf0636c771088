/* Cetara-NAV register map */

#ifndef CTR_REGS_H
#define CTR_REGS_H

#include <stdint.h>

/* Pages */
#define CTR_MGMT_BASE                0x0000u
#define CTR_CLIENT_BASE(c)           (0x1000u * ((uint32_t)(c) + 1u))
#define CTR_NUM_CLIENTS              4u
#define CTR_NUM_CHANNELS             24u
#define CTR_NUM_PEAKS                8u

/* Management page, privileged accesses only */
#define CTR_ID                       0x000u
#define CTR_FEATURES                 0x004u
#define CTR_CARRIER_FREQ             0x008u
#define CTR_INPUT_STATUS             0x00Cu
#define CTR_MGMT_IRQ_STATUS          0x010u
#define CTR_MGMT_IRQ_ENABLE          0x014u
#define CTR_SAMPLE_COUNT_LO          0x018u
#define CTR_SAMPLE_COUNT_HI          0x01Cu
#define CTR_PPS_LO                   0x020u
#define CTR_PPS_HI                   0x024u
#define CTR_WEIGHT(c)                (0x040u + 4u * (uint32_t)(c))
#define CTR_BUF_QUOTA(c)             (0x050u + 4u * (uint32_t)(c))
#define CTR_SLOT_QUOTA(c)            (0x060u + 4u * (uint32_t)(c))
#define CTR_BUF_IN_USE(c)            (0x070u + 4u * (uint32_t)(c))
#define CTR_RING_BASE_LO(c)          (0x100u + 16u * (uint32_t)(c))
#define CTR_RING_BASE_HI(c)          (0x104u + 16u * (uint32_t)(c))
#define CTR_RING_SIZE(c)             (0x108u + 16u * (uint32_t)(c))
#define CTR_RING_STATE(c)            (0x10Cu + 16u * (uint32_t)(c))
#define CTR_OWNER(n)                 (0x200u + 4u * (uint32_t)(n))

#define CTR_ID_VALUE                 0x43544E31u
#define CTR_FEATURES_COMBINE         (1u << 0)
#define CTR_FEATURES_CARRIER_PHASE   (1u << 1)
#define CTR_FEATURES_CHANNELS(v)     (((v) >> 8) & 0x1Fu)
#define CTR_FEATURES_CLIENTS(v)      (((v) >> 16) & 0x7u)
#define CTR_FEATURES_ACQ_SLOTS(v)    (((v) >> 24) & 0xFu)
#define CTR_CARRIER_FREQ_MIN         1500000000u
#define CTR_CARRIER_FREQ_MAX         1700000000u
#define CTR_WEIGHT_MIN               1u
#define CTR_WEIGHT_MAX               8u
#define CTR_BUF_QUOTA_TOTAL          64u
#define CTR_BUF_QUOTA_COMBINE_MIN    4u
#define CTR_SLOT_QUOTA_TOTAL         8u
#define CTR_INPUT_STATUS_HELD_OFF    (1u << 0)
#define CTR_MGMT_IRQ_PPS             (1u << 0)
#define CTR_MGMT_IRQ_HELD_OFF        (1u << 1)
#define CTR_PPS_HI_COUNT(v)          ((v) & 0xFFFFu)
#define CTR_PPS_HI_PHASE(v)          (((v) >> 16) & 0xFu)
#define CTR_RING_STATE_IDLE          (1u << 0)
#define CTR_RING_SIZE_LOG2_MIN       4u
#define CTR_RING_SIZE_LOG2_MAX       16u

/* Client page, offsets from CTR_CLIENT_BASE(c) */
#define CTR_RING_HEAD                0x000u
#define CTR_RING_TAIL                0x004u
#define CTR_RING_CTRL                0x008u
#define CTR_RING_STATUS              0x00Cu
#define CTR_IRQ_STATUS               0x010u
#define CTR_IRQ_ENABLE               0x014u
#define CTR_IRQ_THRESHOLD            0x018u
#define CTR_IRQ_TIMEOUT              0x01Cu
#define CTR_DROP_COUNT               0x020u
#define CTR_ERROR_COUNT              0x024u
#define CTR_OFFER_SKIPS              0x028u
#define CTR_OFFER_SKIPS_COUNT(v)     ((v) & 0xFFFFu)
#define CTR_ACQ_STATUS               0x040u
#define CTR_ACQ_HANDOFF_SEQ          0x044u
#define CTR_PEAK_POS(k)              (0x060u + 8u * (uint32_t)(k))
#define CTR_PEAK_VALUE(k)            (0x064u + 8u * (uint32_t)(k))
#define CTR_SET_CMD                  0x100u
#define CTR_SET_RATE                 0x104u
#define CTR_SET_RESULT               0x108u
#define CTR_SET_STATUS(s)            (0x110u + 4u * (uint32_t)(s))
#define CTR_CHAN(n)                  (0x400u + 64u * (uint32_t)(n))
#define CTR_NUM_SETS                 4u
#define CTR_SEARCH_DEPTH             8u

#define CTR_RING_CTRL_ENABLE         (1u << 0)
#define CTR_RING_STATUS_ENABLED      (1u << 0)
#define CTR_RING_STATUS_IDLE         (1u << 1)
#define CTR_RING_STATUS_STOPPED      (1u << 2)
#define CTR_RING_STATUS_FULL         (1u << 3)
#define CTR_IRQ_OCCUPANCY            (1u << 0)
#define CTR_IRQ_TIMEOUT_EVENT        (1u << 1)
#define CTR_IRQ_DROP                 (1u << 2)
#define CTR_IRQ_BUS_ERROR            (1u << 3)
#define CTR_IRQ_ACQ_RESULT           (1u << 4)
#define CTR_IRQ_LOCK_LOST            (1u << 5)
#define CTR_ACQ_STATUS_VALID         (1u << 0)
#define CTR_ACQ_STATUS_FOUND         (1u << 1)
#define CTR_ACQ_STATUS_CHANNEL(v)    (((v) >> 2) & 0x1Fu)
#define CTR_ACQ_STATUS_GENERATION(v) (((v) >> 8) & 0xFu)
#define CTR_ACQ_STATUS_PEAKS(v)      (((v) >> 12) & 0xFu)
#define CTR_ACQ_STATUS_CN0(v)        (((v) >> 16) & 0xFFFFu)
#define CTR_PEAK_POS_ROW(v)          ((v) & 0x3Fu)
#define CTR_PEAK_POS_BIN(v)          (((v) >> 8) & 0xFFu)
#define CTR_PEAK_POS_HYPOTHESIS(v)   (((v) >> 16) & 0x1Fu)

#define CTR_SET_OP_RETAIN            1u
#define CTR_SET_OP_SEARCH            2u
#define CTR_SET_OP_RELEASE           3u
#define CTR_SET_COMMAND(op, set, channel) \
  (((uint32_t)(op) & 0x3u) | (((uint32_t)(set) & 0x3u) << 4) | \
   (((uint32_t)(channel) & 0x1Fu) << 8))
#define CTR_SET_RESULT_SEARCH        (1u << 0)
#define CTR_SET_RESULT_SET(v)        (((v) >> 4) & 0x3u)
#define CTR_SET_STATE(v)             ((v) & 0x3u)
#define CTR_SET_STATE_FREE           0u
#define CTR_SET_STATE_ARMED          1u
#define CTR_SET_STATE_HELD           2u
#define CTR_SET_STATE_RELEASING      3u
#define CTR_SET_STATUS_CHANNEL(v)    (((v) >> 2) & 0x1Fu)
#define CTR_SET_STATUS_BURSTS(v)     (((v) >> 8) & 0x7u)
#define CTR_SET_STATUS_SEARCHES(v)   (((v) >> 12) & 0xFu)
#define CTR_SET_STATUS_DECIM(v)      (((v) >> 16) & 0x1FFu)

/* Channel window, offsets from CTR_CHAN(n) of the owner's page */
#define CTR_CHAN_CTRL                0x00u
#define CTR_CHAN_STATUS              0x04u
#define CTR_CHAN_PREAMBLE_LO         0x08u
#define CTR_CHAN_PREAMBLE_HI         0x0Cu
#define CTR_CHAN_FORMAT              0x10u
#define CTR_CHAN_PERIOD              0x14u
#define CTR_CHAN_START_LO            0x18u
#define CTR_CHAN_START_HI            0x1Cu
#define CTR_CHAN_CENTRE_FREQ         0x20u
#define CTR_CHAN_CENTRE_RATE         0x24u
#define CTR_CHAN_ACQ                 0x28u
#define CTR_CHAN_CFAR_THRESHOLD      0x2Cu
#define CTR_CHAN_LOCK                0x30u
#define CTR_CHAN_GAIN_TIME           0x34u
#define CTR_CHAN_GAIN_FREQ           0x38u
#define CTR_CHAN_GAIN_RATE           0x3Cu

#define CTR_CHAN_CTRL_ENABLE         (1u << 0)
#define CTR_CHAN_CTRL_WARM           (1u << 1)
#define CTR_CHAN_STATUS_LOCK(v)      ((v) & 0x3u)
#define CTR_CHAN_STATUS_GENERATION(v) (((v) >> 4) & 0xFu)
#define CTR_CHAN_STATUS_BUSY         (1u << 8)
#define CTR_CHAN_STATUS_PENDING      (1u << 9)

#define CTR_LOCK_ACQUIRING           0u
#define CTR_LOCK_PULL_IN             1u
#define CTR_LOCK_TRACKING            2u
#define CTR_LOCK_COASTING            3u

#define CTR_FORMAT(preamble_len, decim, offsets) \
  (((uint32_t)(preamble_len) & 0x7Fu) | (((uint32_t)(decim) & 0x1FFu) << 8) | \
   (((uint32_t)(offsets) & 0x7Fu) << 24))
#define CTR_ACQ(bursts, hypotheses, verify, guard, ref_log2) \
  (((uint32_t)(bursts) & 0x7u) | (((uint32_t)(hypotheses) & 0x1Fu) << 8) | \
   (((uint32_t)(verify) & 0x7u) << 16) | (((uint32_t)(guard) & 0x7u) << 20) | \
   (((uint32_t)(ref_log2) & 0x7u) << 24))
#define CTR_LOCK(threshold_8p8, misses) \
  (((uint32_t)(threshold_8p8) & 0xFFFFu) | (((uint32_t)(misses) & 0xFu) << 16))
#define CTR_GAIN_RATE(gain, shift) \
  (((uint32_t)(gain) & 0xFFFFu) | (((uint32_t)(shift) & 0x7u) << 16))
#define CTR_GAIN_JERK(gain, shift) \
  ((((uint32_t)(shift) & 0x1Fu) << 19) | (((uint32_t)(gain) & 0xFFu) << 24))

/* Limits of the channel registers; values outside them are refused */
#define CTR_FORMAT_PREAMBLE_MIN      32u
#define CTR_FORMAT_PREAMBLE_MAX      64u
#define CTR_FORMAT_DECIM_MIN         64u
#define CTR_FORMAT_DECIM_MAX         256u
#define CTR_FORMAT_OFFSETS_MIN       10u
#define CTR_FORMAT_OFFSETS_MAX       64u
#define CTR_PERIOD_MIN               32768u
#define CTR_PERIOD_MAX               28124000u
#define CTR_ACQ_BURSTS_MAX           4u
#define CTR_ACQ_HYPOTHESES_MAX       17u
#define CTR_ACQ_VERIFY_MAX           4u
#define CTR_ACQ_REF_LOG2_MAX         6u
#define CTR_LOCK_MISSES_MIN          1u
#define CTR_LOCK_MISSES_MAX          15u
#define CTR_GAIN_RATE_SHIFT_MAX      7u
#define CTR_GAIN_JERK_SHIFT_MAX      31u

/* Reset values */
#define CTR_CARRIER_FREQ_RESET       1600000000u
#define CTR_WEIGHT_RESET             1u
#define CTR_BUF_QUOTA_RESET          16u
#define CTR_SLOT_QUOTA_RESET         2u
#define CTR_RING_SIZE_RESET          4u
#define CTR_IRQ_THRESHOLD_RESET      1u
#define CTR_CHAN_FORMAT_RESET        0x40004020u
#define CTR_CHAN_PERIOD_RESET        281250u
#define CTR_CHAN_ACQ_RESET           0x03210101u
#define CTR_CHAN_CFAR_RESET          0x6000u
#define CTR_CHAN_LOCK_RESET          0x41E00u
#define CTR_CHAN_GAIN_TIME_RESET     0x4000u
#define CTR_CHAN_GAIN_FREQ_RESET     0x4000u
#define CTR_CHAN_GAIN_RATE_RESET     0x80501000u

/* Record layout, 32 bytes, word 0 first */
typedef struct {
  uint64_t word[4];
} ctr_record_t;

#define CTR_RECORD_TOA(r)            ((r)->word[0] & ((1ull << 54) - 1u))
#define CTR_RECORD_CHANNEL(r)        ((unsigned)(((r)->word[0] >> 54) & 0x1Fu))
#define CTR_RECORD_LOCK(r)           ((unsigned)(((r)->word[0] >> 59) & 0x3u))
#define CTR_RECORD_MISS(r)           ((unsigned)(((r)->word[0] >> 61) & 0x7u))
#define CTR_RECORD_DOPPLER(r)        ((int32_t)(uint32_t)((r)->word[1]))
#define CTR_RECORD_DOPPLER_RATE(r)   ((int32_t)(uint32_t)((r)->word[1] >> 32))
#define CTR_RECORD_CN0(r)            ((unsigned)(((r)->word[2] >> 48) & 0xFFFFu))
#define CTR_RECORD_SEQ(r)            ((uint32_t)((r)->word[3]))
#define CTR_RECORD_FLAGS(r)          ((unsigned)(((r)->word[3] >> 32) & 0xFFu))
#define CTR_RECORD_MISSES(r)         ((unsigned)(((r)->word[3] >> 40) & 0xFFu))

/* Carrier phase, signed 32.16 cycles in word 2 [47:0] */
static inline int64_t ctr_record_carrier_phase(const ctr_record_t *record)
{
  uint64_t raw = record->word[2] & ((1ull << 48) - 1u);
  if (raw & (1ull << 47)) {
    raw |= ~((1ull << 48) - 1u);
  }
  return (int64_t)raw;
}

#define CTR_FLAG_MEASURED            (1u << 0)
#define CTR_FLAG_EDGE                (1u << 1)
#define CTR_FLAG_PHASE_VALID         (1u << 2)
#define CTR_FLAG_HANDOFF             (1u << 3)
#define CTR_FLAG_RETUNED             (1u << 4)

#endif /* CTR_REGS_H */
