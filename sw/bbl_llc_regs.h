/* Babbler-LLC registers */

#ifndef BBL_LLC_REGS_H
#define BBL_LLC_REGS_H

/* Global registers, byte offsets from the APB base */
#define BBL_LLC_ID                0x000u
#define BBL_LLC_CTRL              0x004u
#define BBL_LLC_CLASS_MAP         0x008u
#define BBL_LLC_WEIGHTS           0x00Cu
#define BBL_LLC_QUOTAS            0x010u
#define BBL_LLC_WAYS_CPU          0x014u
#define BBL_LLC_WAYS_CU           0x018u
#define BBL_LLC_WAYS_ACC          0x01Cu
#define BBL_LLC_IRQ_STATUS        0x020u
#define BBL_LLC_ERR_INJECT        0x024u
#define BBL_LLC_IRQ_ENABLE        0x028u
#define BBL_LLC_CNT_CTRL          0x02Cu
#define BBL_LLC_MAINT_BASE_L      0x030u
#define BBL_LLC_MAINT_BASE_H      0x034u
#define BBL_LLC_MAINT_LAST_L      0x038u
#define BBL_LLC_MAINT_LAST_H      0x03Cu
#define BBL_LLC_MAINT_CMD         0x040u
#define BBL_LLC_MAINT_STATUS      0x044u
#define BBL_LLC_BUILD             0x048u

/* Per-slice blocks */
#define BBL_LLC_SLICES            4u
#define BBL_LLC_SLICE_BASE        0x100u
#define BBL_LLC_SLICE_STRIDE      0x100u
#define BBL_LLC_SLICE(s)          (BBL_LLC_SLICE_BASE + (s) * BBL_LLC_SLICE_STRIDE)
#define BBL_LLC_STATUS(s)         (BBL_LLC_SLICE(s) + 0x00u)
#define BBL_LLC_ERR_ADDR_LO(s)    (BBL_LLC_SLICE(s) + 0x04u)
#define BBL_LLC_ERR_ADDR_HI(s)    (BBL_LLC_SLICE(s) + 0x08u)
#define BBL_LLC_ERR_INFO(s)       (BBL_LLC_SLICE(s) + 0x0Cu)
#define BBL_LLC_CE_COUNT(s)       (BBL_LLC_SLICE(s) + 0x10u)
#define BBL_LLC_UE_COUNT(s)       (BBL_LLC_SLICE(s) + 0x14u)
#define BBL_LLC_ILLEGAL_COUNT(s)  (BBL_LLC_SLICE(s) + 0x18u)
#define BBL_LLC_IRQ_CAUSE(s)      (BBL_LLC_SLICE(s) + 0x1Cu)
#define BBL_LLC_ERR_LOC(s)        (BBL_LLC_SLICE(s) + 0x20u)

/* Per-class counter k of class c in slice s */
#define BBL_LLC_COUNTER(s, c, k)  (BBL_LLC_SLICE(s) + 0x40u + 0x20u * (c) + 4u * (k))
#define BBL_LLC_CNT_LOOKUPS       0u
#define BBL_LLC_CNT_HITS          1u
#define BBL_LLC_CNT_MISSES        2u
#define BBL_LLC_CNT_FORWARDS      3u
#define BBL_LLC_CNT_RETRIES       4u
#define BBL_LLC_CNT_ERRORS        5u
#define BBL_LLC_CNT_EVENTS        6u

/* Reset values */
#define BBL_LLC_ID_VALUE          0xBB110100u
#define BBL_LLC_CTRL_RESET        0x00000001u
#define BBL_LLC_CLASS_MAP_RESET   0xAA555500u
#define BBL_LLC_WEIGHTS_RESET     0x00040804u
#define BBL_LLC_QUOTAS_RESET      0x000C0C0Cu
#define BBL_LLC_WAYS_RESET        0x0000FFFFu
#define BBL_LLC_IRQ_STATUS_RESET  0x00000000u
#define BBL_LLC_IRQ_ENABLE_RESET  0x0000001Eu

/* CTRL */
#define BBL_LLC_CTRL_IRQ_EN       (1u << 0)

/* Requester classes, as in CLASS_MAP, WEIGHTS and QUOTAS */
#define BBL_LLC_CLASS_CPU         0u
#define BBL_LLC_CLASS_CU          1u
#define BBL_LLC_CLASS_ACC         2u
#define BBL_LLC_CLASSES           3u

/* CLASS_MAP: two bits per agent */
#define BBL_LLC_CLASS_MAP_SHIFT(a)  (2u * (a))
#define BBL_LLC_CLASS_MAP_MASK(a)   (0x3u << BBL_LLC_CLASS_MAP_SHIFT(a))

/* WEIGHTS: one byte per class */
#define BBL_LLC_WEIGHT_SHIFT(c)   (8u * (c))
#define BBL_LLC_WEIGHT_MASK(c)    (0xFFu << BBL_LLC_WEIGHT_SHIFT(c))

/* QUOTAS: six bits per class, one byte apart */
#define BBL_LLC_QUOTA_SHIFT(c)    (8u * (c))
#define BBL_LLC_QUOTA_MASK(c)     (0x3Fu << BBL_LLC_QUOTA_SHIFT(c))
#define BBL_LLC_QUOTA_MAX         28u

/* WAYS_CPU, WAYS_CU, WAYS_ACC; zero acts as all ways */
#define BBL_LLC_WAYS_MASK         0x0000FFFFu

/* IRQ_STATUS: read only, slice s has an enabled cause in its IRQ_CAUSE */
#define BBL_LLC_IRQ_SLICE(s)      (1u << (s))
#define BBL_LLC_IRQ_STATUS_MASK   0x0000000Fu

/* IRQ_ENABLE and IRQ_CAUSE bits; write one to IRQ_CAUSE to clear */
#define BBL_LLC_IRQ_CORRECTED      (1u << 0)
#define BBL_LLC_IRQ_UNCORRECTABLE  (1u << 1)
#define BBL_LLC_IRQ_FATAL          (1u << 2)
#define BBL_LLC_IRQ_AXI            (1u << 3)
#define BBL_LLC_IRQ_MAINT_DONE     (1u << 4)
#define BBL_LLC_IRQ_CAUSE_MASK     0x0000001Fu

/* ERR_INJECT */
#define BBL_LLC_INJ_SLICE_SHIFT   0u
#define BBL_LLC_INJ_SLICE_MASK    (0x3u << BBL_LLC_INJ_SLICE_SHIFT)
#define BBL_LLC_INJ_ARRAY_SHIFT   2u
#define BBL_LLC_INJ_ARRAY_MASK    (0x3u << BBL_LLC_INJ_ARRAY_SHIFT)
#define BBL_LLC_INJ_DOUBLE        (1u << 4)
#define BBL_LLC_INJ_ARMED         (1u << 5)
#define BBL_LLC_INJ_BIT_SHIFT     8u
#define BBL_LLC_INJ_BIT_MASK      (0x7Fu << BBL_LLC_INJ_BIT_SHIFT)
#define BBL_LLC_INJ_WORD_SHIFT    16u
#define BBL_LLC_INJ_WORD_MASK     (0xFu << BBL_LLC_INJ_WORD_SHIFT)

/* CNT_CTRL; CLEAR reads as zero */
#define BBL_LLC_CNT_FREEZE        (1u << 0)
#define BBL_LLC_CNT_CLEAR         (1u << 1)

/* MAINT_BASE_H and MAINT_LAST_H hold byte address bits 39:32 */
#define BBL_LLC_MAINT_ADDR_HI_MASK  0x000000FFu

/* MAINT_CMD */
#define BBL_LLC_MAINT_OP_SHIFT      0u
#define BBL_LLC_MAINT_OP_MASK       (0x3u << BBL_LLC_MAINT_OP_SHIFT)
#define BBL_LLC_MAINT_OP_FLUSH      1u
#define BBL_LLC_MAINT_OP_INVALIDATE 2u
#define BBL_LLC_MAINT_SLICES_SHIFT  4u
#define BBL_LLC_MAINT_SLICES_MASK   (0xFu << BBL_LLC_MAINT_SLICES_SHIFT)

/* MAINT_STATUS */
#define BBL_LLC_MAINT_BUSY(s)       (1u << (s))
#define BBL_LLC_MAINT_DONE(s)       (1u << (4u + (s)))

/* BUILD: read only, the options and release the block was built with */
#define BBL_LLC_BUILD_AMO_EN         (1u << 0)
#define BBL_LLC_BUILD_ACC_EN         (1u << 1)
#define BBL_LLC_BUILD_PRED_EN        (1u << 2)
#define BBL_LLC_BUILD_MINOR_SHIFT    8u
#define BBL_LLC_BUILD_MINOR_MASK     (0xFFu << BBL_LLC_BUILD_MINOR_SHIFT)
#define BBL_LLC_BUILD_MAJOR_SHIFT    16u
#define BBL_LLC_BUILD_MAJOR_MASK     (0xFFu << BBL_LLC_BUILD_MAJOR_SHIFT)
#define BBL_LLC_RELEASE_MAJOR        1u
#define BBL_LLC_RELEASE_MINOR        0u

/* Directory code word for ERR_INJECT BIT and the ERR_INFO syndrome */
#define BBL_LLC_DIR_CODE_BITS(acc_en)     ((acc_en) ? 108u : 30u)
#define BBL_LLC_DIR_SYNDROME_PARITY(acc_en) ((acc_en) ? (1u << 7) : (1u << 5))

/* STATUS */
#define BBL_LLC_STATUS_TSB_BUSY_SHIFT  0u
#define BBL_LLC_STATUS_TSB_BUSY_MASK   0x0000003Fu

/* ERR_ADDR_HI holds byte address bits 39:32 */
#define BBL_LLC_ERR_ADDR_HI_MASK  0x000000FFu

/* ERR_INFO; write one to VALID to clear VALID and OVERFLOW */
#define BBL_LLC_ERR_INFO_VALID           (1u << 0)
#define BBL_LLC_ERR_INFO_OVERFLOW        (1u << 1)
#define BBL_LLC_ERR_INFO_ARRAY_SHIFT     2u
#define BBL_LLC_ERR_INFO_ARRAY_MASK      (0x3u << BBL_LLC_ERR_INFO_ARRAY_SHIFT)
#define BBL_LLC_ERR_INFO_UNCORRECTABLE   (1u << 4)
#define BBL_LLC_ERR_INFO_FATAL           (1u << 5)
#define BBL_LLC_ERR_INFO_SYNDROME_SHIFT  8u
#define BBL_LLC_ERR_INFO_SYNDROME_MASK   (0xFFu << BBL_LLC_ERR_INFO_SYNDROME_SHIFT)
#define BBL_LLC_ERR_INFO_WORD_SHIFT      16u
#define BBL_LLC_ERR_INFO_WORD_MASK       (0xFu << BBL_LLC_ERR_INFO_WORD_SHIFT)

/* ERR_LOC */
#define BBL_LLC_ERR_LOC_SET_SHIFT   0u
#define BBL_LLC_ERR_LOC_SET_MASK    (0xFFFFu << BBL_LLC_ERR_LOC_SET_SHIFT)
#define BBL_LLC_ERR_LOC_WAY_SHIFT   16u
#define BBL_LLC_ERR_LOC_WAY_MASK    (0xFu << BBL_LLC_ERR_LOC_WAY_SHIFT)

/* Arrays named by ERR_INFO and ERR_INJECT */
#define BBL_LLC_ERR_ARRAY_DATA    0u
#define BBL_LLC_ERR_ARRAY_TAG     1u
#define BBL_LLC_ERR_ARRAY_DIR     2u
#define BBL_LLC_ERR_ARRAY_AXI     3u

#endif
