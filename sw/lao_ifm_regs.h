#ifndef LAO_IFM_REGS_H
#define LAO_IFM_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define LAO_IFM_ID                  0x000u
#define LAO_IFM_BUILD               0x004u
#define LAO_IFM_CTRL                0x008u
#define LAO_IFM_STATUS              0x00Cu
#define LAO_IFM_IRQ_STATUS          0x010u
#define LAO_IFM_IRQ_ENABLE          0x014u
#define LAO_IFM_STICKY              0x018u
#define LAO_IFM_OVERRUN_COUNT       0x01Cu

#define LAO_IFM_ID_VALUE            0x4C49464Du

#define LAO_IFM_BUILD_NOTCH(v)      ((v) & 0x7u)
#define LAO_IFM_BUILD_LOOKAHEAD(v)  (((v) >> 8) & 0xFFu)
#define LAO_IFM_BUILD_VERSION(v)    ((v) >> 16)

#define LAO_IFM_CTRL_APPLY          (1u << 0)

#define LAO_IFM_STATUS_APPLY_PENDING (1u << 0)
#define LAO_IFM_STATUS_CMD_PENDING  (1u << 1)
#define LAO_IFM_STATUS_DUTY_LIMITED (1u << 2)
#define LAO_IFM_STATUS_ENGAGED(v)   (((v) >> 8) & 0xFu)
#define LAO_IFM_STATUS_FROZEN(v)    (((v) >> 12) & 0xFu)

#define LAO_IFM_IRQ_ENGAGED         (1u << 0)
#define LAO_IFM_IRQ_DISENGAGED      (1u << 1)
#define LAO_IFM_IRQ_DUTY_LIMIT      (1u << 2)
#define LAO_IFM_IRQ_CLIP            (1u << 3)
#define LAO_IFM_IRQ_OVERRUN         (1u << 4)
#define LAO_IFM_IRQ_SATURATION      (1u << 5)
#define LAO_IFM_IRQ_SNAPSHOT        (1u << 6)

#define LAO_IFM_STICKY_OVERRUN      (1u << 0)
#define LAO_IFM_STICKY_SATURATION   (1u << 1)
#define LAO_IFM_STICKY_CLIP         (1u << 2)
#define LAO_IFM_STICKY_DUTY_LIMIT   (1u << 3)

/* SETTINGS */
#define LAO_IFM_NOTCH_CFG           0x040u
#define LAO_IFM_NOTCH_THR           0x044u
#define LAO_IFM_NOTCH_COUNT         0x048u
#define LAO_IFM_SEED_RE             0x04Cu
#define LAO_IFM_SEED_IM             0x050u
#define LAO_IFM_STAGE_CMD           0x054u
#define LAO_IFM_BLANK_CFG           0x060u
#define LAO_IFM_BLANK_THR           0x064u
#define LAO_IFM_BLANK_WIN           0x068u
#define LAO_IFM_DUTY_CFG            0x06Cu
#define LAO_IFM_OUT_GAIN            0x080u
#define LAO_IFM_STAT_CFG            0x084u

#define LAO_IFM_NOTCH_CFG_WORD(pole, step, pulse, stages) \
  (((uint32_t)(pole) & 0xFu) | (((uint32_t)(step) & 0x1Fu) << 8) | \
   (((uint32_t)(pulse) & 0xFu) << 16) | (((uint32_t)(stages) & 0x7u) << 24))
#define LAO_IFM_NOTCH_THR_WORD(on, off) \
  (((uint32_t)(on) & 0xFFFFu) | ((uint32_t)(off) << 16))
#define LAO_IFM_NOTCH_COUNT_WORD(eng, dis) \
  (((uint32_t)(eng) & 0xFFFFu) | ((uint32_t)(dis) << 16))
#define LAO_IFM_SEED_WORD(v)        ((uint32_t)(v) & 0xFFFFFu)
#define LAO_IFM_STAGE_CMD_WORD(stage, op) \
  (((uint32_t)(stage) & 0x3u) | (((uint32_t)(op) & 0x7u) << 4))
#define LAO_IFM_BLANK_CFG_WORD(enable, fixed, floor_shift, ratio) \
  (((uint32_t)(enable) & 1u) | (((uint32_t)(fixed) & 1u) << 1) | \
   (((uint32_t)(floor_shift) & 0x1Fu) << 4) | (((uint32_t)(ratio) & 0xFFu) << 12))
#define LAO_IFM_BLANK_WIN_WORD(pre, post) \
  (((uint32_t)(pre) & 0x7Fu) | (((uint32_t)(post) & 0xFFFu) << 16))
#define LAO_IFM_DUTY_CFG_WORD(shift, max) \
  (((uint32_t)(shift) & 0x1Fu) | (((uint32_t)(max) & 0x1FFFFu) << 8))
#define LAO_IFM_OUT_GAIN_WORD(mant, shift) \
  (((uint32_t)(mant) & 0xFFu) | (((uint32_t)(shift) & 0x1Fu) << 8))

/* reset values, NOTCH_CFG with the build's stage count */
#define LAO_IFM_NOTCH_CFG_RESET(num_notch) (0x00040F06u + ((uint32_t)(num_notch) << 24))
#define LAO_IFM_NOTCH_THR_RESET     0x8000C000u
#define LAO_IFM_NOTCH_COUNT_RESET   0x10000400u
#define LAO_IFM_BLANK_CFG_RESET     0x000500C1u
#define LAO_IFM_BLANK_THR_RESET     0x00001000u
#define LAO_IFM_BLANK_WIN_RESET     0x00700070u
#define LAO_IFM_DUTY_CFG_RESET      0x00400010u
#define LAO_IFM_OUT_GAIN_RESET      0x00000D80u
#define LAO_IFM_STAT_CFG_RESET      0x00000010u

enum lao_ifm_op {
  LAO_IFM_OP_FREEZE = 1,
  LAO_IFM_OP_RELEASE = 2,
  LAO_IFM_OP_SEED = 3,
  LAO_IFM_OP_RESET = 4
};

/* SNAPSHOTS */
#define LAO_IFM_SNAP_SEQ            0x100u
#define LAO_IFM_SNAP_IN_POWER       0x104u
#define LAO_IFM_SNAP_OUT_POWER      0x108u
#define LAO_IFM_SNAP_CLIP           0x10Cu
#define LAO_IFM_SNAP_HITS           0x110u
#define LAO_IFM_SNAP_PULSES         0x114u
#define LAO_IFM_SNAP_BLANKED        0x118u
#define LAO_IFM_SNAP_DUTY           0x11Cu
#define LAO_IFM_SNAP_SAT(k)         (0x120u + 4u * (k))

/* STAGE PAGES */
#define LAO_IFM_STAGE_Z_RE(k)       (0x200u + 0x10u * (k))
#define LAO_IFM_STAGE_Z_IM(k)       (0x204u + 0x10u * (k))
#define LAO_IFM_STAGE_STATUS(k)     (0x208u + 0x10u * (k))

#define LAO_IFM_STAGE_ENGAGED       (1u << 0)
#define LAO_IFM_STAGE_FROZEN        (1u << 1)
#define LAO_IFM_STAGE_ZERO_MAG(v)   ((v) >> 16)

#endif
