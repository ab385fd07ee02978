/* Klatovy-LDPC registers, descriptor and completion record */
#ifndef KLATOVY_LDPC_REGS_H
#define KLATOVY_LDPC_REGS_H

#include <stdint.h>

/* Register offsets */
#define KL_ID               0x000u
#define KL_STATUS           0x004u
#define KL_DEF_ITER         0x008u
#define KL_CNP_OFFSET       0x00Cu
#define KL_IRQ_STATUS       0x010u
#define KL_IRQ_ENABLE       0x014u
#define KL_IRQ_COALESCE     0x018u
#define KL_ABORT            0x01Cu
#define KL_FLUSH            0x020u
#define KL_SLOT_INVALIDATE  0x024u
#define KL_SLOT_VALID       0x028u
#define KL_CODE_VALID       0x02Cu
#define KL_HIST_CTRL        0x030u
#define KL_HIST_CLEAR       0x034u
#define KL_CODE_SEL         0x040u
#define KL_CODE_DIM         0x044u
#define KL_CODE_RM          0x048u
#define KL_CODE_K0_01       0x04Cu
#define KL_CODE_K0_23       0x050u
#define KL_CODE_CTRL        0x054u
#define KL_CODE_STATUS      0x058u
#define KL_CODE_COUNT       0x05Cu
#define KL_CODE_CNP         0x060u
#define KL_CODE_ALIGN       0x064u
/* Entries 0 to 47 sit below the ring registers and 48 to 71 above them */
#define KL_CODE_ENTRY(e)                                  \
  ((uint32_t)(e) < 48u ? 0x100u + 4u * (uint32_t)(e)     \
                       : 0x300u + 4u * ((uint32_t)(e) - 48u))
#define KL_RING_BASE_LO(r)  (0x200u + 0x20u * (uint32_t)(r))
#define KL_RING_BASE_HI(r)  (0x204u + 0x20u * (uint32_t)(r))
#define KL_RING_SIZE(r)     (0x208u + 0x20u * (uint32_t)(r))
#define KL_RING_HEAD(r)     (0x20Cu + 0x20u * (uint32_t)(r))
#define KL_RING_TAIL(r)     (0x210u + 0x20u * (uint32_t)(r))
#define KL_RING_CTRL(r)     (0x214u + 0x20u * (uint32_t)(r))
#define KL_CPL_BASE_LO      0x280u
#define KL_CPL_BASE_HI      0x284u
#define KL_CPL_SIZE         0x288u
#define KL_CPL_HEAD         0x28Cu
#define KL_CPL_TAIL         0x290u
#define KL_CPL_CTRL         0x294u
#define KL_HIST(c, b)       (0x800u + 0x80u * (uint32_t)(c) + 4u * (uint32_t)(b))

/* Sizes */
#define KL_RINGS            4u
#define KL_CODES            16u
#define KL_HARQ_SLOTS       32u
#define KL_CODE_ENTRIES     72u
#define KL_MAX_ITER         30u
#define KL_MAX_E            9216u
#define KL_MAX_COST_E       1536u
#define KL_COST_SYM_BYTES   64u
#define KL_DESC_BYTES       32u
#define KL_CPL_BYTES        16u
#define KL_HIST_BINS        32u

/* ID */
#define KL_ID_VALUE         0x4B4C0104u
#define KL_ID_MAGIC_SHIFT   16u
#define KL_ID_MAGIC_MASK    0xFFFF0000u
#define KL_ID_MAJOR_SHIFT   8u
#define KL_ID_MAJOR_MASK    0x0000FF00u
#define KL_ID_MINOR_SHIFT   0u
#define KL_ID_MINOR_MASK    0x000000FFu

/* STATUS */
#define KL_STATUS_IDLE       0x00000001u
#define KL_STATUS_HIST_BUSY  0x00000002u

/* DEF_ITER and CNP_OFFSET */
#define KL_DEF_ITER_MASK    0x0000001Fu
#define KL_DEF_ITER_RESET   10u
#define KL_CNP_OFFSET_MASK  0x000000FFu
#define KL_CNP_OFFSET_RESET 3u

/* IRQ_STATUS and IRQ_ENABLE */
#define KL_IRQ_CPL            0x00000001u
#define KL_IRQ_CPL_WRITE_ERR  0x00000002u
#define KL_IRQ_DESC_ERR       0x00000004u
#define KL_IRQ_ALL            0x00000007u

/* IRQ_COALESCE */
#define KL_COALESCE_COUNT_SHIFT 0u
#define KL_COALESCE_COUNT_MASK  0x000000FFu
#define KL_COALESCE_TIMER_SHIFT 16u
#define KL_COALESCE_TIMER_MASK  0xFFFF0000u

/* ABORT, FLUSH and SLOT_INVALIDATE */
#define KL_ABORT_TAG_MASK        0x0000FFFFu
#define KL_FLUSH_RING(r)         (1u << (r))
#define KL_SLOT_INVALIDATE_MASK  0x0000001Fu

/* HIST_CTRL */
#define KL_HIST_CTRL_ENABLE        0x00000001u
#define KL_HIST_CTRL_FILTER_SHIFT  1u
#define KL_HIST_CTRL_FILTER_MASK   0x00000006u
#define KL_HIST_CTRL_READ_CLEAR    0x00000008u
#define KL_HIST_FILTER_ALL         0u
#define KL_HIST_FILTER_FIRST       1u
#define KL_HIST_FILTER_COMBINED    2u

/* HIST_CLEAR */
#define KL_HIST_CLEAR_CODE(c)      (1u << (c))
#define KL_HIST_CLEAR_ALL          0x0000FFFFu

/* HIST bins: 1 to 30 count OK decodes by iterations, 31 counts DECODE_FAIL */
#define KL_HIST_BIN_FAIL           31u

/* CODE_DIM */
#define KL_CODE_DIM_Z_SHIFT   0u
#define KL_CODE_DIM_Z_MASK    0x0000007Fu
#define KL_CODE_DIM_NB_SHIFT  8u
#define KL_CODE_DIM_NB_MASK   0x00001F00u
#define KL_CODE_DIM_MB_SHIFT  16u
#define KL_CODE_DIM_MB_MASK   0x000F0000u

/* CODE_RM */
#define KL_CODE_RM_P_SHIFT    0u
#define KL_CODE_RM_P_MASK     0x000001FFu
#define KL_CODE_RM_S_SHIFT    16u
#define KL_CODE_RM_S_MASK     0x01FF0000u

/* CODE_K0_01 and CODE_K0_23, k0[0] and k0[2] low, k0[1] and k0[3] high */
#define KL_CODE_K0_LO_SHIFT   0u
#define KL_CODE_K0_LO_MASK    0x00000FFFu
#define KL_CODE_K0_HI_SHIFT   16u
#define KL_CODE_K0_HI_MASK    0x0FFF0000u

/* CODE_COUNT, 0 stands for 2 nb */
#define KL_CODE_COUNT_MASK    0x0000007Fu

/* CODE_CNP: KIND 0 is EMS (rows of 3 to 12), KIND 1 is T-EMS (rows of 3 to 24) */
#define KL_CODE_CNP_KIND          0x00000001u
#define KL_CODE_CNP_KIND_EMS      0u
#define KL_CODE_CNP_KIND_TEMS     1u
#define KL_CODE_CNP_OFFSET_EN     0x00000100u
#define KL_CODE_CNP_OFFSET_SHIFT  16u
#define KL_CODE_CNP_OFFSET_MASK   0x00FF0000u

/* CODE_CTRL */
#define KL_CODE_CTRL_COMMIT      0x00000001u
#define KL_CODE_CTRL_INVALIDATE  0x00000002u

/* CODE_STATUS */
#define KL_CODE_STATUS_VALID         0x00000001u
#define KL_CODE_STATUS_BUSY          0x00000002u
#define KL_CODE_STATUS_REASON_SHIFT  4u
#define KL_CODE_STATUS_REASON_MASK   0x000000F0u

/* CODE_ALIGN: bit r set when k0[r] of a valid code is a multiple of 6, so OP 2 may use RV r */
#define KL_CODE_ALIGN_MASK      0x0000000Fu
#define KL_CODE_ALIGN_RV(r)     (1u << (uint32_t)(r))

/* Commit refuse reasons */
#define KL_REASON_OK             0u
#define KL_REASON_DIMENSIONS     1u
#define KL_REASON_ORDER          2u
#define KL_REASON_SAME_ROW       3u
#define KL_REASON_COLUMN_WEIGHT  4u
#define KL_REASON_ROW_WEIGHT     5u
#define KL_REASON_ENTRY          6u
#define KL_REASON_PARITY         7u
#define KL_REASON_SINGULAR       8u
#define KL_REASON_RATE_MATCH     9u
#define KL_REASON_BUSY           10u
#define KL_REASON_CHECK_NODE     11u

/* CODE_ENTRY */
#define KL_ENTRY_ROW_SHIFT    0u
#define KL_ENTRY_ROW_MASK     0x0000000Fu
#define KL_ENTRY_COL_SHIFT    8u
#define KL_ENTRY_COL_MASK     0x00001F00u
#define KL_ENTRY_SHIFT_SHIFT  16u
#define KL_ENTRY_SHIFT_MASK   0x003F0000u
#define KL_ENTRY_COEF_SHIFT   24u
#define KL_ENTRY_COEF_MASK    0x3F000000u
#define KL_ENTRY(row, col, shift, coef)                                  \
  ((((uint32_t)(row) << KL_ENTRY_ROW_SHIFT) & KL_ENTRY_ROW_MASK) |       \
   (((uint32_t)(col) << KL_ENTRY_COL_SHIFT) & KL_ENTRY_COL_MASK) |       \
   (((uint32_t)(shift) << KL_ENTRY_SHIFT_SHIFT) & KL_ENTRY_SHIFT_MASK) | \
   (((uint32_t)(coef) << KL_ENTRY_COEF_SHIFT) & KL_ENTRY_COEF_MASK))

/* Rings: base alignment, size, producer and consumer indices, enable */
#define KL_RING_BASE_LO_MASK  0xFFFFFFE0u
#define KL_CPL_BASE_LO_MASK   0xFFFFFFF0u
#define KL_RING_SIZE_MASK     0x0000000Fu
#define KL_RING_INDEX_MASK    0x00007FFFu
#define KL_RING_CTRL_ENABLE   0x00000001u

/* Descriptor word 0 */
#define KL_DESC_TAG_SHIFT      0u
#define KL_DESC_TAG_MASK       0x0000FFFFu
#define KL_DESC_OP_SHIFT       16u
#define KL_DESC_OP_MASK        0x00030000u
#define KL_DESC_CODE_SHIFT     18u
#define KL_DESC_CODE_MASK      0x003C0000u
#define KL_DESC_RV_SHIFT       22u
#define KL_DESC_RV_MASK        0x00C00000u
#define KL_DESC_SLOT_SHIFT     24u
#define KL_DESC_SLOT_MASK      0x1F000000u
#define KL_DESC_COMBINE        0x20000000u

/* Descriptor word 1, E in bits for OP 0 and 1, in received symbols for OP 2 */
#define KL_DESC_ITER_SHIFT     0u
#define KL_DESC_ITER_MASK      0x0000001Fu
#define KL_DESC_E_SHIFT        16u
#define KL_DESC_E_MASK         0xFFFF0000u

#define KL_OP_DECODE  0u
#define KL_OP_ENCODE  1u
#define KL_OP_COSTS   2u

/* Descriptor as it sits in memory, little-endian */
typedef struct {
  uint32_t word0;    /* TAG, OP, CODE, RV, SLOT, COMBINE */
  uint32_t word1;    /* ITER, E */
  uint64_t in_addr;
  uint64_t out_addr;
  uint64_t reserved;
} kl_desc_t;

/* Completion record word 0 */
#define KL_CPL_TAG_SHIFT       0u
#define KL_CPL_TAG_MASK        0x0000FFFFu
#define KL_CPL_RING_SHIFT      16u
#define KL_CPL_RING_MASK       0x00030000u
#define KL_CPL_COMBINED        0x00040000u
#define KL_CPL_STATUS_SHIFT    24u
#define KL_CPL_STATUS_MASK     0xFF000000u

/* Completion record word 1 */
#define KL_CPL_INDEX_SHIFT     0u
#define KL_CPL_INDEX_MASK      0x0000FFFFu
#define KL_CPL_ITERS_SHIFT     16u
#define KL_CPL_ITERS_MASK      0x001F0000u

/* Completion record words 2 and 3 */
#define KL_CPL_WEIGHT_SHIFT    0u
#define KL_CPL_WEIGHT_MASK     0x0000FFFFu
#define KL_CPL_PHASE           0x80000000u

/* Completion record as it sits in memory, little-endian */
typedef struct {
  uint32_t word0;    /* TAG, RING, COMBINED, STATUS */
  uint32_t word1;    /* INDEX, ITERATIONS */
  uint32_t word2;    /* SYNDROME_WEIGHT */
  uint32_t word3;    /* PHASE */
} kl_cpl_t;

/* Completion status */
#define KL_ST_OK           0u
#define KL_ST_DECODE_FAIL  1u
#define KL_ST_BAD_DESC     2u
#define KL_ST_BAD_CODE     3u
#define KL_ST_DESC_ERR     4u
#define KL_ST_READ_ERR     5u
#define KL_ST_WRITE_ERR    6u
#define KL_ST_ABORTED      7u
#define KL_ST_FLUSHED      8u

#endif /* KLATOVY_LDPC_REGS_H */
