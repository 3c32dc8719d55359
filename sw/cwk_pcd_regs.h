/* ============================================================================
 * cwk_pcd_regs.h : register map of the vectoring precoder
 * ============================================================================ */

#ifndef CWK_PCD_REGS_H
#define CWK_PCD_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Register offsets
 * ------------------------------------------------------------------------- */
#define CWK_PCD_ID                  0x000u
#define CWK_PCD_BUILD               0x004u
#define CWK_PCD_CTRL                0x008u
#define CWK_PCD_COUNTER_CLEAR       0x00Cu
#define CWK_PCD_TONE_COUNT          0x010u
#define CWK_PCD_STATUS              0x014u
#define CWK_PCD_TONE_COUNT_CUR      0x018u
#define CWK_PCD_LINE_ENABLE         0x01Cu
#define CWK_PCD_LINE_EFFECTIVE      0x020u
#define CWK_PCD_EVENT_STATUS        0x040u
#define CWK_PCD_EVENT_ENABLE        0x044u
#define CWK_PCD_HOST_ADDR           0x060u
#define CWK_PCD_HOST_CMD            0x064u
#define CWK_PCD_HOST_STATUS         0x068u
#define CWK_PCD_HOST_RDATA(n)       (0x080u + 4u * (uint32_t)(n))
#define CWK_PCD_SYMBOL_COUNT        0x0A0u
#define CWK_PCD_MALFORMED_COUNT     0x0A4u
#define CWK_PCD_PACKET_COUNT        0x0A8u
#define CWK_PCD_DROP_COUNT          0x0ACu
#define CWK_PCD_COMMIT_COUNT        0x0B0u
#define CWK_PCD_SAT_COUNT           0x0B4u
#define CWK_PCD_FF_BUSY_COUNT       0x0B8u
#define CWK_PCD_FB_BUSY_COUNT       0x0BCu
#define CWK_PCD_CYCLE_COUNT         0x0C0u

#define CWK_PCD_HOST_WORDS          4u

/* ----------------------------------------------------------------------------
 * Reset values
 * ------------------------------------------------------------------------- */
#define CWK_PCD_ID_VALUE            0x50434431u

/* ----------------------------------------------------------------------------
 * Fields
 * ------------------------------------------------------------------------- */
#define CWK_PCD_FIELD(value, shift, mask)  (((uint32_t)(value) >> (shift)) & (mask))

/* BUILD */
#define CWK_PCD_BUILD_NUM_LINES_SHIFT     0u
#define CWK_PCD_BUILD_NUM_LINES_MASK      0x1Fu
#define CWK_PCD_BUILD_MAX_TONES_SHIFT     8u
#define CWK_PCD_BUILD_MAX_TONES_MASK      0x1FFFu

/* CTRL */
#define CWK_PCD_CTRL_LINEAR               0x1u

/* COUNTER_CLEAR */
#define CWK_PCD_COUNTER_CLEAR_ALL         0x1u

/* TONE_COUNT and TONE_COUNT_CUR, 1 to MAX_TONES */
#define CWK_PCD_TONE_COUNT_MASK           0xFFFu

/* STATUS */
#define CWK_PCD_STATUS_FILL_BUSY          0x01u
#define CWK_PCD_STATUS_STAGED_SHIFT       1u
#define CWK_PCD_STATUS_STAGED_MASK        0x3u
#define CWK_PCD_STATUS_COMMIT_PENDING     0x08u
#define CWK_PCD_STATUS_HOST_BUSY          0x10u

/* LINE_ENABLE and LINE_EFFECTIVE, bit i for line i */
#define CWK_PCD_LINE(line)                (1u << (uint32_t)(line))
#define CWK_PCD_LINE_MASK                 0xFFFFu

/* EVENT_STATUS and EVENT_ENABLE */
#define CWK_PCD_EVENT_MALFORMED           0x01u
#define CWK_PCD_EVENT_PACKET_DROP         0x02u
#define CWK_PCD_EVENT_OUTPUT_SAT          0x04u
#define CWK_PCD_EVENT_FILL_DONE           0x08u
#define CWK_PCD_EVENT_HOST_DONE           0x10u
#define CWK_PCD_EVENT_ALL                 0x1Fu

/* HOST_ADDR */
#define CWK_PCD_HOST_ADDR_WORD_MASK       0x1FFFFu
#define CWK_PCD_HOST_ADDR_FF_RAM          0x80000000u

/* HOST_STATUS */
#define CWK_PCD_HOST_STATUS_BUSY          0x1u
#define CWK_PCD_HOST_STATUS_DONE          0x2u

/* ----------------------------------------------------------------------------
 * RAM layout for host reads, L lines
 * ------------------------------------------------------------------------- */
/* Header word and B words of a tone in the feedback RAM, and its stride */
#define CWK_PCD_FB_WORDS(lines)           ((lines) == 16u ? 37u : (lines) == 8u ? 11u : \
                                           (lines) == 4u ? 4u : 2u)
#define CWK_PCD_FB_STRIDE(lines)          ((CWK_PCD_FB_WORDS(lines) + 7u) / 8u * 8u)

/* P words of a tone in the feedforward RAM, and its stride */
#define CWK_PCD_GROUPS(lines)             (((lines) + 3u) / 4u)
#define CWK_PCD_FF_WORDS(lines)           (CWK_PCD_GROUPS(lines) * (4u * CWK_PCD_GROUPS(lines) - 1u))
#define CWK_PCD_FF_STRIDE(lines)          ((lines) == 16u ? 64u : (lines) == 8u ? 16u : 4u)

/* Header word fields, bit positions in the 128-bit word */
#define CWK_PCD_HDR_ORDER_SHIFT(k)        (4u * (uint32_t)(k))
#define CWK_PCD_HDR_ORDER_MASK            0xFu
#define CWK_PCD_HDR_TAG_SHIFT             64u
#define CWK_PCD_HDR_TAG_MASK              0xFFu
#define CWK_PCD_HDR_SCALE_B_SHIFT         72u
#define CWK_PCD_HDR_SCALE_P_SHIFT         76u
#define CWK_PCD_HDR_SCALE_MASK            0x7u
#define CWK_PCD_HDR_TONE_SHIFT            80u
#define CWK_PCD_HDR_TONE_MASK             0xFFFFu

#endif /* CWK_PCD_REGS_H */
