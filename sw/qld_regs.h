/* =============================================================================
 * qld_regs.h : register map of the LDPC decode engine
 * ============================================================================= */

#ifndef QLD_REGS_H
#define QLD_REGS_H

#include <stdint.h>

/* Identification */
#define QLD_ID                   0x0000u
#define QLD_ID_VALUE             0x514C4401u
#define QLD_BUILD                0x0004u
#define QLD_BUILD_Z(v)           ((v) & 0x3FFu)
#define QLD_BUILD_NUM_CTX(v)     (((v) >> 10) & 0xFu)
#define QLD_BUILD_MSG_W(v)       (((v) >> 14) & 0x7u)
#define QLD_BUILD_NUM_QUEUES(v)  (((v) >> 17) & 0x1Fu)
#define QLD_BUILD_MAX_ROWS(v)    (((v) >> 22) & 0x1Fu)
#define QLD_CTX_BUSY             0x0008u

/* Queues */
#define QLD_QUEUE_CFG(q)         (0x0100u + 4u * (q))
#define QLD_QUEUE_CFG_ENABLE     (1u << 0)
#define QLD_QUEUE_CFG_LATENCY    (1u << 1)
#define QLD_QUEUE_CFG_WEIGHT(w)  (((uint32_t)(w) & 0xFFu) << 8)
#define QLD_QUEUE_LEVEL(q)       (0x0140u + 4u * (q))

/* LLR tables */
#define QLD_LLR_TABLE(t)         (0x0200u + 4u * (t))
#define QLD_LLR_ENTRY(e, value)  (((uint32_t)(value) & 0xFu) << (4u * (e)))

/* Code slots */
#define QLD_CODE_CTRL(k)         (0x0300u + 32u * (k))
#define QLD_CODE_CTRL_ENABLE     (1u << 0)
#define QLD_CODE_CTRL_FULL_OUT   (1u << 1)
#define QLD_CODE_GEOM(k)         (0x0304u + 32u * (k))
#define QLD_CODE_GEOM_VALUE(rows, cols, data_cols) \
  (((uint32_t)(rows) & 0x1Fu) | (((uint32_t)(cols) & 0xFFu) << 8) | \
   (((uint32_t)(data_cols) & 0xFFu) << 16))
#define QLD_CODE_SLOTS(k)        (0x0308u + 32u * (k))
#define QLD_CODE_SLOTS_MAX       296u
#define QLD_CODE_HOLD_MAX        4u
#define QLD_CODE_SLOTS_VALUE(slots, hold) \
  (((uint32_t)(slots) & 0x1FFu) | (((uint32_t)(hold) & 0x7u) << 16))
#define QLD_CODE_ARITH(k)        (0x030Cu + 32u * (k))
#define QLD_CODE_ARITH_VALUE(offset, limit) \
  (((uint32_t)(offset) & 0x1Fu) | (((uint32_t)(limit) & 0x1Fu) << 8))
#define QLD_CODE_TABLE_STRIDE    0x4000u
#define QLD_CODE_TABLE(k, s, w)  (0x4000u + QLD_CODE_TABLE_STRIDE * (k) + 32u * (s) + 4u * (w))

/* Lane entry of a code-table slot, words 0 to 3 */
#define QLD_LANE_ROW(v)          ((uint32_t)(v) & 0x1Fu)
#define QLD_LANE_SHIFT(v)        (((uint32_t)(v) & 0xFFu) << 5)
#define QLD_LANE_POS(v)          (((uint32_t)(v) & 0xFFu) << 13)
#define QLD_LANE_SADDR(v)        (((uint32_t)(v) & 0xFFu) << 21)
#define QLD_LANE_ROW_LAST        (1u << 29)
#define QLD_LANE_VALID           (1u << 30)

/* Slot header, word 4, whose write stores the slot */
#define QLD_SLOT_COL(v)          ((uint32_t)(v) & 0xFFu)
#define QLD_SLOT_COL_FIRST       (1u << 8)
#define QLD_SLOT_COL_LAST        (1u << 9)

/* Status record fields in the status beat */
enum qld_result {
  QLD_RESULT_CORRECTED     = 0,
  QLD_RESULT_UNCORRECTABLE = 1,
  QLD_RESULT_STALLED       = 2,
  QLD_RESULT_ABORTED       = 3
};

enum qld_reason {
  QLD_REASON_NONE    = 0,
  QLD_REASON_DESC    = 1,
  QLD_REASON_INPUT   = 2,
  QLD_REASON_TIMEOUT = 3,
  QLD_REASON_ABORT   = 4
};

enum qld_sense {
  QLD_SENSE_HARD  = 0,
  QLD_SENSE_SOFT1 = 1,
  QLD_SENSE_SOFT2 = 2,
  QLD_SENSE_SOFT3 = 3
};

#endif
