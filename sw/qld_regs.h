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

/* Errors and interrupt */
#define QLD_ERR_STATUS           0x0010u
#define QLD_IRQ_ENABLE           0x0014u
#define QLD_ERR_STRAY            (1u << 0)
#define QLD_ERR_INPUT            (1u << 1)
#define QLD_ERR_TIMEOUT          (1u << 2)
#define QLD_ERR_DESC             (1u << 3)
#define QLD_ERR_QUEUE            (1u << 4)
#define QLD_STRAY_COUNT          0x0018u

/* Scheduling */
#define QLD_QUANTUM              0x0020u
#define QLD_QUANTUM_RESET        8u
#define QLD_BUCKET_RATE          0x0024u
#define QLD_BUCKET_DEPTH         0x0028u
#define QLD_BUCKET_LEVEL         0x002Cu
#define QLD_STALL_PASSES         0x0030u
#define QLD_LOAD_TIMEOUT         0x0034u
#define QLD_LOAD_TIMEOUT_RESET   65536u
#define QLD_SCHED_CTRL           0x0038u
#define QLD_SCHED_CTRL_RESERVE   (1u << 0)
#define QLD_SCHED_STATUS         0x003Cu
#define QLD_SCHED_STATUS_RESERVE (1u << 0)
#define QLD_SHARE_LIMIT          0x0048u
#define QLD_SHARE_LIMIT_VALUE(credit, debt) \
  (((uint32_t)(credit) & 0xFFFFu) | (((uint32_t)(debt) & 0xFFFFu) << 16))
#define QLD_SHARE_LIMIT_RESET    QLD_SHARE_LIMIT_VALUE(640u, 1280u)
#define QLD_SHARE_GRACE          0x004Cu
#define QLD_SHARE_GRACE_RESET    2048u

/* Performance counters, read from the latest snapshot */
#define QLD_PERF_CTRL            0x0800u
#define QLD_PERF_CTRL_SNAPSHOT   (1u << 0)
#define QLD_PERF_CTRL_CLEAR      (1u << 1)
#define QLD_PERF_CYCLES          0x0804u
#define QLD_PERF_ISSUE           0x0808u
#define QLD_PERF_OCC1            0x080Cu
#define QLD_PERF_OCC1_ISS        0x0810u
#define QLD_PERF_OCC2            0x0814u
#define QLD_PERF_OCC2_ISS        0x0818u
#define QLD_PERF_GRANTED         0x081Cu
#define QLD_PERF_FORFEIT         0x0820u
#define QLD_PERF_HELD            0x0824u
#define QLD_PERF_FORGIVEN        0x0828u
#define QLD_PERF_CHARGED(q)      (0x0840u + 4u * (q))
#define QLD_QUEUE_DEFICIT(q)     (0x0880u + 4u * (q))

/* Queue abort */
#define QLD_ABORT                0x0040u
#define QLD_ABORT_STATUS         0x0044u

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
#define QLD_CODE_CTRL_IN_USE     (1u << 8)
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
