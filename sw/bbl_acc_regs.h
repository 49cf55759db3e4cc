/* Accelerator cache registers */

#ifndef BBL_ACC_REGS_H
#define BBL_ACC_REGS_H

/* Byte offsets from the accelerator cache's APB base */
#define BBL_ACC_CONFIG            0x0u
#define BBL_ACC_CTRL              0x4u
#define BBL_ACC_STATUS            0x8u
#define BBL_ACC_BUILD             0xCu

/* Reset values */
#define BBL_ACC_CONFIG_RESET      0x00000000u
#define BBL_ACC_CTRL_RESET        0x00000008u

/* CONFIG: the accelerator configuration word */
#define BBL_ACC_CONFIG_R_EN             (1u << 0)
#define BBL_ACC_CONFIG_R_OP             (1u << 1)
#define BBL_ACC_CONFIG_R_TYPE_SHIFT     2u
#define BBL_ACC_CONFIG_R_TYPE_MASK      (0x3u << BBL_ACC_CONFIG_R_TYPE_SHIFT)
#define BBL_ACC_CONFIG_R_CID_SHIFT      4u
#define BBL_ACC_CONFIG_R_CID_MASK       (0xFu << BBL_ACC_CONFIG_R_CID_SHIFT)
#define BBL_ACC_CONFIG_W_EN             (1u << 8)
#define BBL_ACC_CONFIG_W_OP             (1u << 9)
#define BBL_ACC_CONFIG_W_TYPE_SHIFT     10u
#define BBL_ACC_CONFIG_W_TYPE_MASK      (0x3u << BBL_ACC_CONFIG_W_TYPE_SHIFT)
#define BBL_ACC_CONFIG_W_CID_SHIFT      12u
#define BBL_ACC_CONFIG_W_CID_MASK       (0xFu << BBL_ACC_CONFIG_W_CID_SHIFT)

/* R_TYPE values */
#define BBL_ACC_RTYPE_V           0u
#define BBL_ACC_RTYPE_ODATA       1u

/* W_TYPE values */
#define BBL_ACC_WTYPE_WT          0u
#define BBL_ACC_WTYPE_WTFWD       1u
#define BBL_ACC_WTYPE_O           2u

/* CTRL */
#define BBL_ACC_CTRL_RETRY_SHIFT  0u
#define BBL_ACC_CTRL_RETRY_MASK   0x000000FFu
#define BBL_ACC_CTRL_FLUSH        (1u << 8)  /* write 1 to flush; reads 1 until done */
#define BBL_ACC_CTRL_CLEAR_ERROR  (1u << 9)  /* write 1 to clear STATUS.WRITE_ERROR */

/* STATUS */
#define BBL_ACC_STATUS_IDLE       (1u << 0)
#define BBL_ACC_STATUS_SWEEP      (1u << 1)
#define BBL_ACC_STATUS_WRITE_ERROR (1u << 2)

/* BUILD: read only, the options and release the cache was built with */
#define BBL_ACC_BUILD_ACC_EN      (1u << 1)  /* reads 1 */
#define BBL_ACC_BUILD_PRED_EN     (1u << 2)
#define BBL_ACC_BUILD_MINOR_SHIFT 8u
#define BBL_ACC_BUILD_MINOR_MASK  (0xFFu << BBL_ACC_BUILD_MINOR_SHIFT)
#define BBL_ACC_BUILD_MAJOR_SHIFT 16u
#define BBL_ACC_BUILD_MAJOR_MASK  (0xFFu << BBL_ACC_BUILD_MAJOR_SHIFT)

#endif
