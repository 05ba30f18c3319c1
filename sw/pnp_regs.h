/* Polder-NPU registers and descriptor layout */

#ifndef PNP_REGS_H
#define PNP_REGS_H

#include <stdint.h>

/* Register offsets in bytes from the APB base */
#define PNP_REG_ID           0x000u
#define PNP_REG_CTRL         0x004u
#define PNP_REG_STATUS       0x008u
#define PNP_REG_RING_BASE_LO 0x00Cu
#define PNP_REG_RING_BASE_HI 0x010u
#define PNP_REG_RING_SIZE    0x014u
#define PNP_REG_PROD_IDX     0x018u
#define PNP_REG_CONS_IDX     0x01Cu
#define PNP_REG_IRQ_STATUS   0x020u
#define PNP_REG_IRQ_ENABLE   0x024u
#define PNP_REG_EVENT        0x028u
#define PNP_REG_EVENT_SET    0x02Cu
#define PNP_REG_EVENT_CLR    0x030u
#define PNP_REG_ERR_CODE     0x040u
#define PNP_REG_ERR_INDEX    0x044u
#define PNP_REG_ERR_ADDR_LO  0x048u
#define PNP_REG_ERR_ADDR_HI  0x04Cu
#define PNP_REG_CYCLE_LO     0x050u
#define PNP_REG_CYCLE_HI     0x054u
#define PNP_REG_MAC_BUSY_LO  0x058u
#define PNP_REG_MAC_BUSY_HI  0x05Cu
#define PNP_REG_STALL_LOAD   0x060u
#define PNP_REG_STALL_STORE  0x064u
#define PNP_REG_STALL_AR     0x068u
#define PNP_REG_STALL_W      0x06Cu

#define PNP_ID_VALUE 0x504E5031u

/* CTRL */
#define PNP_CTRL_ENABLE    (1u << 0)
#define PNP_CTRL_ABORT     (1u << 1)
#define PNP_CTRL_ERR_CLEAR (1u << 2)
#define PNP_CTRL_CNT_CLEAR (1u << 3)

/* STATUS */
#define PNP_STATUS_BUSY       (1u << 0)
#define PNP_STATUS_HALTED     (1u << 1)
#define PNP_STATUS_ABORTING   (1u << 2)
#define PNP_STATUS_FENCE_WAIT (1u << 3)
#define PNP_STATUS_EVENT_WAIT (1u << 4)

/* RING_BASE_LO keeps address bits 31:7, RING_BASE_HI bits 39:32 */
#define PNP_RING_BASE_LO_MASK 0xFFFFFF80u
#define PNP_RING_BASE_HI_MASK 0x000000FFu

/* RING_SIZE holds log2 of the entry count */
#define PNP_RING_SIZE_MASK 0xFu
#define PNP_RING_SIZE_MAX  12u

/* PROD_IDX, CONS_IDX and ERR_INDEX */
#define PNP_IDX_MASK 0xFFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define PNP_IRQ_DONE       (1u << 0)
#define PNP_IRQ_ERROR      (1u << 1)
#define PNP_IRQ_ABORT_DONE (1u << 2)

/* EVENT, EVENT_SET and EVENT_CLR */
#define PNP_EVENT_MASK 0xFFu

/* ERR_CODE */
#define PNP_ERR_CODE_MASK   0x0000000Fu
#define PNP_ERR_CODE_SHIFT  0u
#define PNP_ERR_CHECK_MASK  0x0000FF00u
#define PNP_ERR_CHECK_SHIFT 8u
#define PNP_ERR_ADDR_HI_MASK 0x000000FFu

/* Error codes */
#define PNP_ERR_NONE        0u
#define PNP_ERR_RD_SLVERR   1u
#define PNP_ERR_RD_DECERR   2u
#define PNP_ERR_WR_SLVERR   3u
#define PNP_ERR_WR_DECERR   4u
#define PNP_ERR_FETCH_SLV   5u
#define PNP_ERR_FETCH_DEC   6u
#define PNP_ERR_INVALID     7u

/* Failed checks of an invalid descriptor, in ERR_CODE[15:8] */
#define PNP_INV_MODE        1u
#define PNP_INV_FMT_MODE    2u
#define PNP_INV_STRIDE_MODE 3u
#define PNP_INV_PAD_MODE    4u
#define PNP_INV_POOL        5u
#define PNP_INV_SIZE        6u
#define PNP_INV_CHANNELS    7u
#define PNP_INV_BAND        8u
#define PNP_INV_BLOCKS      9u
#define PNP_INV_REGION_FIT  10u
#define PNP_INV_OVERLAP     11u
#define PNP_INV_GROUP_FIT   12u
#define PNP_INV_PITCH       13u
#define PNP_INV_STRIP       14u

/* Descriptor: 32 little-endian 32-bit words, 128 bytes */
#define PNP_DESC_BYTES 128u
#define PNP_DESC_WORDS 32u

/* Word offsets */
#define PNP_DESC_W_FLAGS           0u
#define PNP_DESC_W_IN_SIZE         1u
#define PNP_DESC_W_CHANNELS        2u
#define PNP_DESC_W_BLOCKING        3u
#define PNP_DESC_W_IN_ADDR_LO      4u
#define PNP_DESC_W_IN_ADDR_HI      5u
#define PNP_DESC_W_IN_ROW_PITCH    6u
#define PNP_DESC_W_IN_PLANE_PITCH  7u
#define PNP_DESC_W_OUT_ADDR_LO     8u
#define PNP_DESC_W_OUT_ADDR_HI     9u
#define PNP_DESC_W_OUT_ROW_PITCH   10u
#define PNP_DESC_W_OUT_PLANE_PITCH 11u
#define PNP_DESC_W_RES_ADDR_LO     12u
#define PNP_DESC_W_RES_ADDR_HI     13u
#define PNP_DESC_W_RES_ROW_PITCH   14u
#define PNP_DESC_W_RES_PLANE_PITCH 15u
#define PNP_DESC_W_WGT_ADDR_LO     16u
#define PNP_DESC_W_WGT_ADDR_HI     17u
#define PNP_DESC_W_PAR_ADDR_LO     18u
#define PNP_DESC_W_PAR_ADDR_HI     19u
#define PNP_DESC_W_ZERO_POINTS     20u
#define PNP_DESC_W_RES_MULT        21u
#define PNP_DESC_W_SHIFTS          22u
#define PNP_DESC_W_RELU6           23u
#define PNP_DESC_W_FP_LEAKY        24u
#define PNP_DESC_W_FP_RES_SCALE    25u
#define PNP_DESC_W_IN_BASE         26u
#define PNP_DESC_W_IN_PITCH        27u
#define PNP_DESC_W_RES_BASE        28u
#define PNP_DESC_W_RES_PITCH       29u
#define PNP_DESC_W_OUT_BASE        30u
#define PNP_DESC_W_OUT_PITCH       31u

/* Word 0 */
#define PNP_DESC_MODE_SHIFT     0u
#define PNP_DESC_MODE_MASK      0x0000000Fu
#define PNP_DESC_FMT_SHIFT      4u
#define PNP_DESC_FMT_MASK       0x00000010u
#define PNP_DESC_STRIDE2_SHIFT  5u
#define PNP_DESC_STRIDE2_MASK   0x00000020u
#define PNP_DESC_PAD_SHIFT      6u
#define PNP_DESC_PAD_MASK       0x00000040u
#define PNP_DESC_KEEP_SHIFT     7u
#define PNP_DESC_KEEP_MASK      0x00000080u
#define PNP_DESC_ACT_SHIFT      8u
#define PNP_DESC_ACT_MASK       0x00000300u
#define PNP_DESC_POOL_SHIFT     10u
#define PNP_DESC_POOL_MASK      0x00000C00u
#define PNP_DESC_RES_SHIFT      12u
#define PNP_DESC_RES_MASK       0x00001000u
#define PNP_DESC_STREAM_SHIFT   13u
#define PNP_DESC_STREAM_MASK    0x00002000u
#define PNP_DESC_SRC_SPAD_SHIFT 14u
#define PNP_DESC_SRC_SPAD_MASK  0x00004000u
#define PNP_DESC_DST_SPAD_SHIFT 15u
#define PNP_DESC_DST_SPAD_MASK  0x00008000u
#define PNP_DESC_IRQ_SHIFT      16u
#define PNP_DESC_IRQ_MASK       0x00010000u
#define PNP_DESC_FENCE_SHIFT    17u
#define PNP_DESC_FENCE_MASK     0x00020000u
#define PNP_DESC_SPARSE_SHIFT   18u
#define PNP_DESC_SPARSE_MASK    0x00040000u

/* MODE values */
#define PNP_MODE_DIRECT 0u
#define PNP_MODE_WINO2  1u
#define PNP_MODE_WINO4  2u
#define PNP_MODE_DW     3u
#define PNP_MODE_CONV1  4u
#define PNP_MODE_MATMUL 5u

/* Sparse set of one output block and one pair of input blocks */
#define PNP_SPARSE_SET_BYTES    1664u
#define PNP_SPARSE_SEL_OFFSET   0u
#define PNP_SPARSE_VALUE_OFFSET 128u
#define PNP_SPARSE_POS_BYTES    96u

/* ACT and POOL values */
#define PNP_ACT_NONE  0u
#define PNP_ACT_RELU  1u
#define PNP_ACT_RELU6 2u
#define PNP_ACT_LEAKY 3u
#define PNP_POOL_NONE 0u
#define PNP_POOL_MAX  1u
#define PNP_POOL_AVG  2u

/* Words 1 and 2 */
#define PNP_DESC_IN_W_SHIFT  0u
#define PNP_DESC_IN_W_MASK   0x0000FFFFu
#define PNP_DESC_IN_H_SHIFT  16u
#define PNP_DESC_IN_H_MASK   0xFFFF0000u
#define PNP_DESC_IN_C_SHIFT  0u
#define PNP_DESC_IN_C_MASK   0x0000FFFFu
#define PNP_DESC_OUT_C_SHIFT 16u
#define PNP_DESC_OUT_C_MASK  0xFFFF0000u

/* Word 3 */
#define PNP_DESC_BAND_ROWS_SHIFT  0u
#define PNP_DESC_BAND_ROWS_MASK   0x000000FFu
#define PNP_DESC_BLOCKS_SHIFT     8u
#define PNP_DESC_BLOCKS_MASK      0x0000FF00u
#define PNP_DESC_EVENT_WAIT_SHIFT 16u
#define PNP_DESC_EVENT_WAIT_MASK  0x00FF0000u
#define PNP_DESC_EVENT_SET_SHIFT  24u
#define PNP_DESC_EVENT_SET_MASK   0xFF000000u

/* Upper address words hold address bits 39:32 */
#define PNP_DESC_ADDR_HI_MASK 0x000000FFu

/* Word 20 */
#define PNP_DESC_ZP_IN_SHIFT  0u
#define PNP_DESC_ZP_IN_MASK   0x000000FFu
#define PNP_DESC_ZP_OUT_SHIFT 8u
#define PNP_DESC_ZP_OUT_MASK  0x0000FF00u
#define PNP_DESC_ZP_RES_SHIFT 16u
#define PNP_DESC_ZP_RES_MASK  0x00FF0000u

/* Word 22 */
#define PNP_DESC_RES_SHIFT_SHIFT   0u
#define PNP_DESC_RES_SHIFT_MASK    0x0000003Fu
#define PNP_DESC_LEAKY_SHIFT_SHIFT 8u
#define PNP_DESC_LEAKY_SHIFT_MASK  0x00003F00u
#define PNP_DESC_LEAKY_MULT_SHIFT  16u
#define PNP_DESC_LEAKY_MULT_MASK   0xFFFF0000u

/* Word 23 */
#define PNP_DESC_RELU6_MAX_SHIFT 0u
#define PNP_DESC_RELU6_MAX_MASK  0x0000FFFFu
#define PNP_DESC_STRIP_TILES_SHIFT 16u
#define PNP_DESC_STRIP_TILES_MASK  0xFFFF0000u

/* Words 26 to 31: two bases, or row and plane pitch, in scratchpad words */
#define PNP_DESC_BASE0_SHIFT 0u
#define PNP_DESC_BASE0_MASK  0x0000FFFFu
#define PNP_DESC_BASE1_SHIFT 16u
#define PNP_DESC_BASE1_MASK  0xFFFF0000u
#define PNP_DESC_RP_SHIFT    0u
#define PNP_DESC_RP_MASK     0x0000FFFFu
#define PNP_DESC_PP_SHIFT    16u
#define PNP_DESC_PP_MASK     0xFFFF0000u

/* Place a value into a field, or read it back */
#define PNP_FIELD_SET(name, value) (((uint32_t)(value) << name##_SHIFT) & name##_MASK)
#define PNP_FIELD_GET(name, word)  (((uint32_t)(word) & name##_MASK) >> name##_SHIFT)

#endif /* PNP_REGS_H */
