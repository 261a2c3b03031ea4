#ifndef LAO_REGS_H
#define LAO_REGS_H

#include <stdint.h>

/* GLOBAL PAGE */
#define LAO_ID                 0x000u
#define LAO_BUILD              0x004u
#define LAO_CTRL               0x008u
#define LAO_TIME_LO            0x010u
#define LAO_TIME_HI            0x014u
#define LAO_TIME_LOAD_LO       0x018u
#define LAO_TIME_LOAD_HI       0x01Cu
#define LAO_IRQ_STATUS         0x020u
#define LAO_IRQ_ENABLE         0x024u
#define LAO_STICKY             0x028u
#define LAO_DROP_DUMP          0x030u
#define LAO_DROP_MEAS          0x034u
#define LAO_DROP_SYMBOL        0x038u
#define LAO_DROP_EVENT         0x03Cu
#define LAO_DROP_ACQ           0x040u
#define LAO_MEAS_COUNT         0x044u
#define LAO_LATE_CHANNELS      0x048u

#define LAO_ID_VALUE           0x4C414F45u

#define LAO_BUILD_ENGINES(v)   ((v) & 0xFu)
#define LAO_BUILD_ACQ          (1u << 4)
#define LAO_BUILD_DATA_TAPS    (1u << 5)
#define LAO_BUILD_VEVL_TAPS    (1u << 6)
#define LAO_BUILD_CHANNELS(v)  (((v) >> 8) & 0xFFu)
#define LAO_BUILD_VERSION(v)   ((v) >> 16)

#define LAO_CTRL_MEAS          (1u << 0)
#define LAO_CTRL_TIME_LOAD     (1u << 1)

#define LAO_IRQ_COMPLETION     (1u << 0)
#define LAO_IRQ_OVERRUN        (1u << 1)
#define LAO_IRQ_QUEUE_FULL     (1u << 2)
#define LAO_IRQ_RECORD_DROP    (1u << 3)
#define LAO_IRQ_LATE_UPDATE    (1u << 4)
#define LAO_IRQ_LOCK_EVENT     (1u << 5)
#define LAO_IRQ_MEAS_DONE      (1u << 6)
#define LAO_IRQ_HISTOGRAM      (1u << 7)
#define LAO_IRQ_ACQ_RESULT     (1u << 8)

#define LAO_STICKY_OVERRUN     (1u << 0)
#define LAO_STICKY_QUEUE_FULL  (1u << 1)
#define LAO_STICKY_LATE_UPDATE (1u << 2)
#define LAO_STICKY_RECORD_DROP (1u << 3)

/* INTAKE PAGE */
#define LAO_INTAKE_CTRL        0x100u
#define LAO_OVERRUN_COUNT      0x104u
#define LAO_HIST_SEQ           0x108u
#define LAO_DC_EST             0x10Cu
#define LAO_HIST_BIN(n)        (0x110u + 4u * (n))

#define LAO_INTAKE_DC_SHIFT(v)  ((uint32_t)(v) & 0xFu)
#define LAO_INTAKE_RQ_SHIFT(v)  (((uint32_t)(v) & 0x7u) << 8)
#define LAO_INTAKE_HIST_LOG2(v) (((uint32_t)(v) & 0x1Fu) << 16)

/* ACQUISITION PAGE */
#define LAO_ACQ_STATUS         0x200u
#define LAO_ACQ_COUNT          0x204u

/* CHANNEL PAGES */
#define LAO_CH_BASE(c)         (0x1000u + 0x100u * (c))
#define LAO_CH_CODE_LEN        0x00u
#define LAO_CH_SEC_LEN         0x04u
#define LAO_CH_SC_RATIO        0x08u
#define LAO_CH_SC_LEVEL        0x0Cu
#define LAO_CH_SPACING         0x10u
#define LAO_CH_INTEG           0x14u
#define LAO_CH_LOOP(n)         (0x18u + 4u * (n))
#define LAO_CH_REC_EN          0x38u
#define LAO_CH_PULL_IN         0x3Cu
#define LAO_CH_ST_START_LO     0x40u
#define LAO_CH_ST_START_HI     0x44u
#define LAO_CH_ST_CARR_FREQ    0x48u
#define LAO_CH_ST_CARR_PHASE   0x4Cu
#define LAO_CH_ST_CODE_CHIP    0x50u
#define LAO_CH_ST_CODE_FRAC    0x54u
#define LAO_CH_ST_CODE_RATE    0x58u
#define LAO_CH_ST_SEC_PHASE    0x5Cu
#define LAO_CH_ST_FLAGS        0x60u
#define LAO_CH_ST_SLEW         0x64u
#define LAO_CH_ST_ACQ_SEARCH   0x68u
#define LAO_CH_ST_ACQ_START    0x6Cu
#define LAO_CH_ST_ACQ_BIN      0x70u
#define LAO_CH_ST_ACQ_TEST     0x74u
#define LAO_CH_CMD             0x80u
#define LAO_CH_STATE           0x90u
#define LAO_CH_LAST_STATUS     0x94u
#define LAO_CH_CPL_COUNT       0x98u
#define LAO_CH_CN0             0x9Cu

#define LAO_SEC_LEN(ai, aq, bi, bq) \
  ((uint32_t)(ai) | ((uint32_t)(aq) << 8) | ((uint32_t)(bi) << 16) | ((uint32_t)(bq) << 24))
#define LAO_SC_LEVEL(outer, inner) (((uint32_t)(outer) & 7u) | (((uint32_t)(inner) & 7u) << 4))
#define LAO_SPACING(fb, sb, vel) \
  ((uint32_t)(fb) | ((uint32_t)(sb) << 8) | ((uint32_t)(vel) << 16))
#define LAO_INTEG(n_int, n_ext, sync_en, data_en) \
  ((uint32_t)(n_int) | ((uint32_t)(n_ext) << 8) | ((uint32_t)(sync_en) << 16) | \
   ((uint32_t)(data_en) << 17))
#define LAO_SEC_PHASE(ai, aq, bi, bq) \
  ((uint32_t)(ai) | ((uint32_t)(aq) << 8) | ((uint32_t)(bi) << 16) | ((uint32_t)(bq) << 24))

#define LAO_LOOP1(k3, f1)      ((uint32_t)(k3) | ((uint32_t)(f1) << 16))
#define LAO_LOOP4(pth, fth)    ((uint32_t)(pth) | ((uint32_t)(fth) << 16))
#define LAO_LOOP5(cth, spth)   ((uint32_t)(cth) | ((uint32_t)(spth) << 16))

/* reset values of LOOP0 to LOOP5, LOOP6 and LOOP7 reset to 0 */
#define LAO_LOOP0_RESET        0x0BB707D5u
#define LAO_LOOP1_RESET        0x080022C0u
#define LAO_LOOP2_RESET        0x00000512u
#define LAO_LOOP3_RESET        0x50058CA3u
#define LAO_LOOP4_RESET        0x080001B8u
#define LAO_LOOP5_RESET        0x2400599Au

#define LAO_REC_EN_DUMP        (1u << 0)
#define LAO_REC_EN_MEAS        (1u << 1)
#define LAO_REC_EN_SYMBOL      (1u << 2)
#define LAO_REC_EN_EVENT       (1u << 3)

#define LAO_ST_FLAGS_SEC_VALID (1u << 0)

#define LAO_CMD(op, tag)       (((uint32_t)(op) & 0xFu) | (((uint32_t)(tag) & 0xFFu) << 8))

#define LAO_STATE_STATE(v)     ((v) & 3u)
#define LAO_STATE_MODE(v)      (((v) >> 2) & 3u)
#define LAO_STATE_QUEUED(v)    (((v) >> 4) & 7u)
#define LAO_STATE_IN_FLIGHT    (1u << 7)
#define LAO_STATE_GEN(v)       (((v) >> 8) & 0xFFu)
#define LAO_STATE_SEC_WIPE     (1u << 16)
#define LAO_STATE_LOCKED       (1u << 17)
#define LAO_STATE_QUEUE_FULL   (1u << 18)

#define LAO_LAST_TAG(v)        ((v) & 0xFFu)
#define LAO_LAST_OPCODE(v)     (((v) >> 8) & 0xFu)
#define LAO_LAST_COMPLETION(v) (((v) >> 12) & 0xFu)
#define LAO_LAST_REASON(v)     (((v) >> 16) & 0xFu)

/* ENCODINGS */
enum lao_opcode {
  LAO_OP_ACQUIRE = 1,
  LAO_OP_TRACK_JOINT = 2,
  LAO_OP_TRACK_E5A = 3,
  LAO_OP_TRACK_E5B = 4,
  LAO_OP_RETUNE = 5,
  LAO_OP_RELEASE = 6
};

enum lao_state { LAO_IDLE = 0, LAO_ACQUIRING = 1, LAO_PULL_IN = 2, LAO_TRACKING = 3 };

enum lao_completion { LAO_DONE = 0, LAO_REJECTED = 1, LAO_SUPERSEDED = 2, LAO_FAILED = 3 };

enum lao_reason {
  LAO_RSN_NONE = 0,
  LAO_RSN_ILLEGAL = 1,
  LAO_RSN_RESERVED = 2,
  LAO_RSN_RANGE = 3,
  LAO_RSN_NO_DETECTION = 4,
  LAO_RSN_LOSS_OF_LOCK = 5,
  LAO_RSN_NO_ACQ = 6,
  LAO_RSN_TIME_LOAD = 7,
  LAO_RSN_HANDOFF_LATE = 8
};

enum lao_record {
  LAO_REC_DUMP = 1,
  LAO_REC_MEAS = 2,
  LAO_REC_STATUS = 3,
  LAO_REC_ACQ = 4,
  LAO_REC_SYMBOL = 5,
  LAO_REC_EVENT = 6
};

enum lao_event {
  LAO_EVT_LOCK = 1,
  LAO_EVT_LOSS = 2,
  LAO_EVT_SYNC = 3,
  LAO_EVT_SIDE_PEAK = 4,
  LAO_EVT_LATE_UPDATE = 5
};

/* value of a lock or loss event */
#define LAO_LOCK_PHASE         (1u << 0)
#define LAO_LOCK_FREQ          (1u << 1)
#define LAO_LOCK_CODE          (1u << 2)
#define LAO_LOCK_SIDE_PEAK     (1u << 3)

#define LAO_HDR_TYPE(w)        ((unsigned)((w) >> 60) & 0xFu)
#define LAO_HDR_LEN(w)         ((unsigned)((w) >> 48) & 0xFFu)
#define LAO_HDR_CHAN(w)        ((unsigned)((w) >> 40) & 0xFFu)
#define LAO_HDR_GEN(w)         ((unsigned)((w) >> 32) & 0xFFu)
#define LAO_HDR_SEQ(w)         ((uint32_t)(w))

/* CODE MEMORY */
#define LAO_CODE_ADDR(c, k, w) (0x00000u + 0x2000u * (c) + 0x800u * (k) + 8u * (w))
#define LAO_SEC_ADDR(c, k, h)  (0x40000u + 0x40u * (c) + 0x10u * (k) + 8u * (h))

#endif
