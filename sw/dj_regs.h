#ifndef DJ_REGS_H
#define DJ_REGS_H

#include <stdint.h>

/* register offsets */
#define DJ_REG_ID             0x000u
#define DJ_REG_BUILD          0x004u
#define DJ_REG_CTRL           0x008u
#define DJ_REG_STATUS         0x00Cu
#define DJ_REG_ERR_STATUS     0x010u
#define DJ_REG_IRQ_EN         0x014u
#define DJ_REG_IRQ_STATUS     0x018u
#define DJ_REG_ITER_LIMIT     0x01Cu
#define DJ_REG_SQ_PUSH        0x020u
#define DJ_REG_Q_STATUS       0x024u
#define DJ_REG_CQ_HEAD0       0x028u
#define DJ_REG_CQ_HEAD1       0x02Cu
#define DJ_REG_CQ_POP         0x030u
#define DJ_REG_TAB_ADDR       0x040u
#define DJ_REG_TAB_DATA       0x044u
#define DJ_REG_TAB_COMMIT     0x048u
#define DJ_REG_TAB_STATUS     0x04Cu
#define DJ_REG_STAT_FRAMES    0x080u
#define DJ_REG_STAT_FAILS     0x084u
#define DJ_REG_STAT_REJECTS   0x088u
#define DJ_REG_STAT_CORRECTED 0x08Cu
#define DJ_REG_STAT_HIST(n)   (0x100u + 4u * (uint32_t)(n))
#define DJ_STAT_HIST_BINS     32u

#define DJ_ID_VALUE 0x444A0101u

/* BUILD */
#define DJ_BUILD_LANES_SHIFT 0
#define DJ_BUILD_LANES_MASK  0xFFu
#define DJ_BUILD_PARTS_SHIFT 8
#define DJ_BUILD_PARTS_MASK  0xFu
#define DJ_BUILD_MSG_SHIFT   12
#define DJ_BUILD_MSG_MASK    0xFu
#define DJ_BUILD_HD_SHIFT    16
#define DJ_BUILD_HD_MASK     0xFu
#define DJ_BUILD_CODES_SHIFT 20
#define DJ_BUILD_CODES_MASK  0xFu

/* CTRL and STATUS */
#define DJ_CTRL_STATS_CLEAR (1u << 0)
#define DJ_STATUS_IDLE      (1u << 0)

/* ERR_STATUS bits, also bits 10:0 of IRQ_EN and IRQ_STATUS */
#define DJ_ERR_SQ_FULL   (1u << 0)
#define DJ_ERR_REJECT    (1u << 1)
#define DJ_ERR_LLR_LEN   (1u << 2)
#define DJ_ERR_LLR_STRAY (1u << 3)
#define DJ_ERR_TAB_WRITE (1u << 4)
#define DJ_ERR_COMMIT    (1u << 5)
#define DJ_ERR_CQ_EMPTY  (1u << 6)
#define DJ_ERR_ENC_LEN   (1u << 7)
#define DJ_ERR_ENC_CODE  (1u << 8)
#define DJ_ERR_ITER_ARG  (1u << 9)
#define DJ_ERR_ENC_STRAY (1u << 10)
#define DJ_ERR_ALL       0x7FFu

#define DJ_IRQ_CQ (1u << 16)

/* ITER_LIMIT */
#define DJ_ITER_LIMIT_MASK    0x1Fu
#define DJ_ITER_LIMIT_DEFAULT 8u

/* Q_STATUS */
#define DJ_Q_SQ_COUNT_SHIFT 0
#define DJ_Q_SQ_COUNT_MASK  0xFFu
#define DJ_Q_CQ_COUNT_SHIFT 8
#define DJ_Q_CQ_COUNT_MASK  0xFFu
#define DJ_SQ_DEPTH         32u
#define DJ_CQ_DEPTH         32u

/* TAB_ADDR */
#define DJ_TAB_ADDR_INDEX_SHIFT  0
#define DJ_TAB_ADDR_INDEX_MASK   0xFFFu
#define DJ_TAB_ADDR_REGION_SHIFT 12
#define DJ_TAB_ADDR_REGION_MASK  0x7u
#define DJ_TAB_ADDR_SLOT_SHIFT   16
#define DJ_TAB_ADDR_SLOT_MASK    0x7u
#define DJ_TAB_ADDR(slot, region, index)                                     \
  ((((uint32_t)(slot) & DJ_TAB_ADDR_SLOT_MASK) << DJ_TAB_ADDR_SLOT_SHIFT) |       \
   (((uint32_t)(region) & DJ_TAB_ADDR_REGION_MASK) << DJ_TAB_ADDR_REGION_SHIFT) | \
   ((uint32_t)(index) & DJ_TAB_ADDR_INDEX_MASK))

/* TAB_STATUS, per code slot */
#define DJ_TAB_STATUS_VALID(slot)  (1u << (4u * (uint32_t)(slot)))
#define DJ_TAB_STATUS_ACTIVE(slot) (1u << (4u * (uint32_t)(slot) + 1u))
#define DJ_TAB_STATUS_BUSY(slot)   (1u << (4u * (uint32_t)(slot) + 2u))

/* table regions */
#define DJ_REGION_PARAM 0u
#define DJ_REGION_SHIFT 1u
#define DJ_REGION_GEN   2u
#define DJ_REGION_DENSE 3u
#define DJ_CODE_SLOTS       8u

/* parameter region indices and fields */
#define DJ_PARAM_SHAPE  0u
#define DJ_PARAM_DECODE 1u
#define DJ_PARAM_LENGTH 2u
#define DJ_PARAM_NFIX   3u
#define DJ_PARAM_CHECK  4u
#define DJ_PARAM_FPOS(f) (8u + (uint32_t)(f))

#define DJ_PARAM_Z_SHIFT         0
#define DJ_PARAM_Z_MASK          0x7Fu
#define DJ_PARAM_NB_SHIFT        8
#define DJ_PARAM_NB_MASK         0x7Fu
#define DJ_PARAM_MB_SHIFT        16
#define DJ_PARAM_MB_MASK         0x7u
#define DJ_PARAM_K_SPLIT_SHIFT   0
#define DJ_PARAM_K_SPLIT_MASK    0xFu
#define DJ_PARAM_K_FULL_SHIFT    4
#define DJ_PARAM_K_FULL_MASK     0xFu
#define DJ_PARAM_FULL_DEFAULT    (1u << 8)
#define DJ_PARAM_LLR_SHIFT_SHIFT 12
#define DJ_PARAM_LLR_SHIFT_MASK  0x7u
#define DJ_PARAM_NSHORT_SHIFT    0
#define DJ_PARAM_NSHORT_MASK     0x1FFFu
#define DJ_PARAM_Q_SHIFT         16
#define DJ_PARAM_Q_MASK          0x7Fu
#define DJ_PARAM_NFIX_MASK       0xFu
#define DJ_PARAM_FPOS_LANE_SHIFT 0
#define DJ_PARAM_FPOS_LANE_MASK  0x7Fu
#define DJ_PARAM_FPOS_COL_SHIFT  8
#define DJ_PARAM_FPOS_COL_MASK   0x7u
#define DJ_PARAM_D_SPLIT_SHIFT   0
#define DJ_PARAM_D_SPLIT_MASK    0x1Fu
#define DJ_PARAM_D_FULL_SHIFT    8
#define DJ_PARAM_D_FULL_MASK     0x1Fu
#define DJ_PARAM_APPROX_DEFAULT  (1u << 16)
#define DJ_NFIX_MAX              8u

/* shift, generator and dense-row region indices */
#define DJ_SHIFT_INDEX(i, j)      (128u * (uint32_t)(i) + (uint32_t)(j))
#define DJ_SHIFT_MASK             0x7Fu
#define DJ_GEN_INDEX(t, w)        (16u * (uint32_t)(t) + (uint32_t)(w))
#define DJ_GEN_WORDS              14u
#define DJ_DENSE_INDEX(f, m, w)   (32u * (uint32_t)(f) + 4u * (uint32_t)(m) + (uint32_t)(w))
#define DJ_DENSE_WORDS            3u

/* descriptor written to SQ_PUSH */
#define DJ_DESC_CODE_SHIFT  0
#define DJ_DESC_CODE_MASK   0x7u
#define DJ_DESC_LIMIT_SHIFT 3
#define DJ_DESC_LIMIT_MASK  0x1Fu
#define DJ_DESC_MODE_SHIFT  8
#define DJ_DESC_MODE_MASK   0x3u
#define DJ_DESC_ET          (1u << 10)
#define DJ_DESC_CPL         (1u << 11)
#define DJ_DESC_CHECK_SHIFT 12
#define DJ_DESC_CHECK_MASK  0x3u
#define DJ_DESC_TAG_SHIFT   16
#define DJ_DESC_TAG_MASK    0xFFFFu

#define DJ_MODE_DEFAULT 0u
#define DJ_MODE_SPLIT   1u
#define DJ_MODE_FULL    2u

#define DJ_CHECK_DEFAULT 0u
#define DJ_CHECK_EXACT   1u
#define DJ_CHECK_APPROX  2u

#define DJ_DESC(code, limit, mode, flags, tag)                            \
  ((((uint32_t)(code) & DJ_DESC_CODE_MASK) << DJ_DESC_CODE_SHIFT) |       \
   (((uint32_t)(limit) & DJ_DESC_LIMIT_MASK) << DJ_DESC_LIMIT_SHIFT) |    \
   (((uint32_t)(mode) & DJ_DESC_MODE_MASK) << DJ_DESC_MODE_SHIFT) |       \
   ((uint32_t)(flags) & (DJ_DESC_ET | DJ_DESC_CPL)) |                     \
   (((uint32_t)(tag) & DJ_DESC_TAG_MASK) << DJ_DESC_TAG_SHIFT))

/* check-node field, ORed into a DJ_DESC word (without it the slot default applies) */
#define DJ_DESC_CHECK(check) (((uint32_t)(check) & DJ_DESC_CHECK_MASK) << DJ_DESC_CHECK_SHIFT)

/* completion entry: CQ_HEAD0 holds bits 31:0, CQ_HEAD1 bits 47:32; also the decoded stream TUSER */
#define DJ_CPL_ITERS_SHIFT 0
#define DJ_CPL_ITERS_MASK  0x1Fu
#define DJ_CPL_PASS        (1u << 6)
#define DJ_CPL_REJECT      (1u << 7)
#define DJ_CPL_SHORT       (1u << 8)
#define DJ_CPL_LONG        (1u << 9)
#define DJ_CPL_TAG_SHIFT   16
#define DJ_CPL_TAG_MASK    0xFFFFu
#define DJ_CPL_FLIPS_MASK  0xFFFFu

#endif
