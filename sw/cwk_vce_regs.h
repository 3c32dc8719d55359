/* ============================================================================
 * cwk_vce_regs.h : register map of the vectoring canceller
 * ============================================================================ */

#ifndef CWK_VCE_REGS_H
#define CWK_VCE_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Register offsets
 * ------------------------------------------------------------------------- */
#define CWK_VCE_ID                  0x000u
#define CWK_VCE_BUILD               0x004u
#define CWK_VCE_CTRL                0x008u
#define CWK_VCE_COUNTER_CLEAR       0x00Cu
#define CWK_VCE_TONE_COUNT          0x010u
#define CWK_VCE_STATUS              0x014u
#define CWK_VCE_TONE_COUNT_CUR      0x018u
#define CWK_VCE_SYNC_PERIOD         0x01Cu
#define CWK_VCE_PILOT_SHIFT         0x020u
#define CWK_VCE_PILOT_SEED          0x024u
#define CWK_VCE_LINE_CMD            0x028u
#define CWK_VCE_LINE_STATE          0x02Cu
#define CWK_VCE_LINE_MASK           0x030u
#define CWK_VCE_LINE_EFFECTIVE      0x034u
#define CWK_VCE_LINE_PENDING        0x038u
#define CWK_VCE_LINE_FOLD           0x03Cu
#define CWK_VCE_EVENT_STATUS        0x040u
#define CWK_VCE_EVENT_ENABLE        0x044u
#define CWK_VCE_HOST_ADDR           0x060u
#define CWK_VCE_HOST_CMD            0x064u
#define CWK_VCE_HOST_STATUS         0x068u
#define CWK_VCE_HOST_WDATA(n)       (0x070u + 4u * (uint32_t)(n))
#define CWK_VCE_HOST_RDATA(n)       (0x080u + 4u * (uint32_t)(n))
#define CWK_VCE_SYMBOL_COUNT        0x0A0u
#define CWK_VCE_MALFORMED_COUNT     0x0A4u
#define CWK_VCE_OVERRUN_COUNT       0x0A8u
#define CWK_VCE_PASS_COUNT          0x0ACu
#define CWK_VCE_LANE_BUSY_COUNT     0x0B0u
#define CWK_VCE_CYCLE_COUNT         0x0B4u
#define CWK_VCE_SAT_COUNT           0x0B8u
#define CWK_VCE_EPOCH               0x0BCu
#define CWK_VCE_STEP_EXP(n)         (0x0C0u + 4u * (uint32_t)(n))
#define CWK_VCE_UPDATE_CTRL         0x0D0u
#define CWK_VCE_CLIP_TRACK          0x0D4u
#define CWK_VCE_CLIP_JOIN           0x0D8u
#define CWK_VCE_GATE                0x0DCu
#define CWK_VCE_COLLAPSE_THRESH     0x0E0u
#define CWK_VCE_TONE_SCALE(n)       (0x100u + 4u * (uint32_t)(n))
#define CWK_VCE_LINE_STATS(line)    (0x200u + 0x20u * (uint32_t)(line))

#define CWK_VCE_HOST_WORDS          4u
#define CWK_VCE_STEP_EXP_REGS       4u
#define CWK_VCE_TONE_SCALE_REGS     16u

/* ----------------------------------------------------------------------------
 * Line statistics, offsets inside a line's block
 * ------------------------------------------------------------------------- */
#define CWK_VCE_STATS_ENERGY_LAST    0x00u
#define CWK_VCE_STATS_ENERGY_AVG     0x04u
#define CWK_VCE_STATS_GATED_COUNT    0x08u
#define CWK_VCE_STATS_ACCEPTED_COUNT 0x0Cu
#define CWK_VCE_STATS_COLLAPSE_COUNT 0x10u
#define CWK_VCE_STATS_POWER_EST      0x14u

/* ----------------------------------------------------------------------------
 * Reset values
 * ------------------------------------------------------------------------- */
#define CWK_VCE_ID_VALUE             0x56434531u
#define CWK_VCE_SYNC_PERIOD_RESET    8u
#define CWK_VCE_PILOT_SHIFT_RESET    12u
#define CWK_VCE_PILOT_SEED_RESET     0x7FFFFFu
#define CWK_VCE_STEP_EXP_RESET       0x14141414u
#define CWK_VCE_UPDATE_CTRL_RESET    0x00080004u
#define CWK_VCE_CLIP_TRACK_RESET     0x0400u
#define CWK_VCE_CLIP_JOIN_RESET      0x3FFFu
#define CWK_VCE_GATE_RESET           0x00000410u
#define CWK_VCE_COLLAPSE_RESET       0x00010000u

/* ----------------------------------------------------------------------------
 * Fields
 * ------------------------------------------------------------------------- */
#define CWK_VCE_FIELD(value, shift, mask)  (((uint32_t)(value) >> (shift)) & (mask))

/* BUILD */
#define CWK_VCE_BUILD_NUM_LINES_SHIFT     0u
#define CWK_VCE_BUILD_NUM_LINES_MASK      0x1Fu
#define CWK_VCE_BUILD_MAX_TONES_SHIFT     8u
#define CWK_VCE_BUILD_MAX_TONES_MASK      0x1FFFu
#define CWK_VCE_BUILD_JOIN_EN_SHIFT       24u
#define CWK_VCE_BUILD_FEQ_TRACK_EN_SHIFT  25u

/* CTRL */
#define CWK_VCE_CTRL_FEQ_EN               0x1u

/* COUNTER_CLEAR */
#define CWK_VCE_COUNTER_CLEAR_ALL         0x1u

/* TONE_COUNT and TONE_COUNT_CUR */
#define CWK_VCE_TONE_COUNT_MASK           0xFFFu

/* STATUS */
#define CWK_VCE_STATUS_ZERO_FILL          0x1u
#define CWK_VCE_STATUS_PASS               0x2u
#define CWK_VCE_STATUS_HOST_BUSY          0x4u
#define CWK_VCE_STATUS_JOIN_BATCH         0x8u

/* SYNC_PERIOD */
#define CWK_VCE_SYNC_LOG2_MASK            0xFu
#define CWK_VCE_SYNC_LOG2_MIN             4u
#define CWK_VCE_SYNC_LOG2_MAX             12u

/* PILOT_SHIFT and PILOT_SEED */
#define CWK_VCE_PILOT_SHIFT_MASK          0xFu
#define CWK_VCE_PILOT_SHIFT_MAX           14u
#define CWK_VCE_PILOT_SEED_MASK           0x7FFFFFu

/* LINE_CMD */
#define CWK_VCE_LINE_CMD_LINES_SHIFT      0u
#define CWK_VCE_LINE_CMD_LINES_MASK       0xFFFFu
#define CWK_VCE_LINE_CMD_OP_SHIFT         16u
#define CWK_VCE_LINE_CMD_OP_MASK          0x7u
#define CWK_VCE_LINE_CMD_VALUE(op, lines) \
  ((((uint32_t)(op) & CWK_VCE_LINE_CMD_OP_MASK) << CWK_VCE_LINE_CMD_OP_SHIFT) | \
   ((uint32_t)(lines) & CWK_VCE_LINE_CMD_LINES_MASK))

/* Line command ops */
#define CWK_VCE_OP_JOIN                   0u
#define CWK_VCE_OP_REJOIN                 1u
#define CWK_VCE_OP_LEAVE                  2u
#define CWK_VCE_OP_MASK                   3u
#define CWK_VCE_OP_UNMASK                 4u

/* LINE_STATE, two bits per line */
#define CWK_VCE_LINE_STATE_SHIFT(line)    (2u * (uint32_t)(line))
#define CWK_VCE_LINE_STATE_MASK           0x3u
#define CWK_VCE_LINE_STATE_OF(value, line) \
  CWK_VCE_FIELD(value, CWK_VCE_LINE_STATE_SHIFT(line), CWK_VCE_LINE_STATE_MASK)

/* Line states */
#define CWK_VCE_LINE_IDLE                 0u
#define CWK_VCE_LINE_JOINING              1u
#define CWK_VCE_LINE_ACTIVE               2u
#define CWK_VCE_LINE_FROZEN               3u

/* EVENT_STATUS and EVENT_ENABLE */
#define CWK_VCE_EVENT_MALFORMED           0x01u
#define CWK_VCE_EVENT_CMD_ERROR           0x02u
#define CWK_VCE_EVENT_SYNC_OVERRUN        0x04u
#define CWK_VCE_EVENT_EPOCH               0x08u
#define CWK_VCE_EVENT_LEAVE_DISORDER      0x10u
#define CWK_VCE_EVENT_JOIN_DONE           0x20u
#define CWK_VCE_EVENT_HOST_DONE           0x40u
#define CWK_VCE_EVENT_OUTPUT_SAT          0x80u
#define CWK_VCE_EVENT_ALL                 0xFFu

/* HOST_ADDR */
#define CWK_VCE_HOST_ADDR_WORD_MASK       0x1FFFFu
#define CWK_VCE_HOST_ADDR_TAP_RAM         0x80000000u

/* HOST_CMD */
#define CWK_VCE_HOST_CMD_READ             0x0u
#define CWK_VCE_HOST_CMD_WRITE            0x1u

/* HOST_STATUS */
#define CWK_VCE_HOST_STATUS_BUSY          0x1u
#define CWK_VCE_HOST_STATUS_DONE          0x2u

/* EPOCH */
#define CWK_VCE_EPOCH_MASK                0xFFu

/* STEP_EXP0-3, line 4n+q in byte q of register n */
#define CWK_VCE_STEP_EXP_REG(line)        ((uint32_t)(line) / 4u)
#define CWK_VCE_STEP_EXP_SHIFT(line)      (8u * ((uint32_t)(line) % 4u))
#define CWK_VCE_STEP_EXP_MASK             0x1Fu

/* UPDATE_CTRL */
#define CWK_VCE_BATCH_SHIFT_SHIFT         0u
#define CWK_VCE_LEAK_SHIFT_SHIFT          8u
#define CWK_VCE_FEQ_MU_SHIFT_SHIFT        16u
#define CWK_VCE_UPDATE_SHIFT_MASK         0xFu

/* CLIP_TRACK and CLIP_JOIN */
#define CWK_VCE_CLIP_MASK                 0x7FFFu

/* GATE */
#define CWK_VCE_GATE_MARGIN_SHIFT         0u
#define CWK_VCE_GATE_MARGIN_MASK          0xFFu
#define CWK_VCE_GATE_PERSIST_SHIFT        8u
#define CWK_VCE_GATE_PERSIST_MASK         0xFu

/* TONE_SCALE0-15, tone group 8n+g in bits [4g+2:4g] of register n */
#define CWK_VCE_TONE_SCALE_REG(group)     ((uint32_t)(group) / 8u)
#define CWK_VCE_TONE_SCALE_SHIFT(group)   (4u * ((uint32_t)(group) % 8u))
#define CWK_VCE_TONE_SCALE_MASK           0x7u
#define CWK_VCE_TONES_PER_SCALE_GROUP     16u

#endif /* CWK_VCE_REGS_H */
