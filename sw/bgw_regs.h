/* =============================================================================
 * bgw_regs.h
 * Register map of the self-test and self-repair controller
 * ============================================================================= */

#ifndef BGW_REGS_H
#define BGW_REGS_H

#include <stdint.h>

/* Register offsets, bytes from the block's base */
#define BGW_ID_OFFSET           0x0000u
#define BGW_CTRL_OFFSET         0x0004u
#define BGW_CMD_OFFSET          0x0008u
#define BGW_STATUS_OFFSET       0x000Cu
#define BGW_ERROR_OFFSET        0x0010u
#define BGW_GROUP_MASK_OFFSET   0x0014u
#define BGW_BG_MASK_OFFSET      0x0018u
#define BGW_PROG_LEN_OFFSET     0x001Cu
#define BGW_CYCLES_OFFSET       0x0020u
#define BGW_IRQ_STATUS_OFFSET   0x0024u
#define BGW_IRQ_ENABLE_OFFSET   0x0028u
#define BGW_SUMMARY_OFFSET      0x002Cu
#define BGW_ELEM_OFFSET(e)      (0x0100u + 4u * (e))
#define BGW_WIN_OFFSET(m, k)    (0x2000u + 32u * (m) + 4u * (k))

#define BGW_NUM_ELEMS           16u
#define BGW_NUM_MACROS          136u
#define BGW_NUM_GROUPS          17u
#define BGW_ID_VALUE            0x42475701u

/* CTRL */
#define BGW_CTRL_REPAIR_EN      (1u << 0)

/* CMD */
#define BGW_CMD_RUN             0x1u
#define BGW_CMD_FUSE_LOAD       0x2u
#define BGW_CMD_FUSE_PROGRAM    0x3u
#define BGW_CMD_ABORT           0x4u

/* STATUS */
#define BGW_STATUS_BUSY         (1u << 0)
#define BGW_STATUS_DONE         (1u << 1)
#define BGW_STATUS_PASS         (1u << 2)
#define BGW_STATUS_IMAGE_VALID  (1u << 3)
#define BGW_STATUS_ERROR        (1u << 4)
#define BGW_STATUS_BOOT_DONE    (1u << 5)
#define BGW_STATUS_ABORTED      (1u << 6)
#define BGW_STATUS_GROUP_SHIFT  8u
#define BGW_STATUS_GROUP_MASK   (0x1Fu << BGW_STATUS_GROUP_SHIFT)

/* ERROR */
#define BGW_ERROR_CODE_MASK     0xFu
#define BGW_ERROR_ENTRY_SHIFT   8u
#define BGW_ERROR_ENTRY_MASK    (0xFFu << BGW_ERROR_ENTRY_SHIFT)
#define BGW_ERR_NONE            0x0u
#define BGW_ERR_BUSY            0x1u
#define BGW_ERR_IMAGE_VALID     0x2u
#define BGW_ERR_FUSE_ENTRY      0x3u
#define BGW_ERR_FUSE_FULL       0x4u
#define BGW_ERR_FUSE_VERIFY     0x5u
#define BGW_ERR_CHAIN           0x6u
#define BGW_ERR_BAD_COMMAND     0x7u

/* IRQ_STATUS and IRQ_ENABLE */
#define BGW_IRQ_DONE            (1u << 0)
#define BGW_IRQ_ERROR           (1u << 1)
#define BGW_IRQ_IRREPARABLE     (1u << 2)

/* SUMMARY, outcome of the last run */
#define BGW_SUMMARY_FAULT       (1u << 0)
#define BGW_SUMMARY_REPAIRED    (1u << 1)
#define BGW_SUMMARY_IRREPARABLE (1u << 2)
#define BGW_SUMMARY_RETESTS_SHIFT 8u
#define BGW_SUMMARY_RETESTS_MASK  (0xFFu << BGW_SUMMARY_RETESTS_SHIFT)

/* ELEM */
#define BGW_ELEM_DIR_DOWN       (1u << 0)
#define BGW_ELEM_ORDER_SHIFT    1u
#define BGW_ELEM_ORDER_MASK     (0x3u << BGW_ELEM_ORDER_SHIFT)
#define BGW_ORDER_ROW_FAST      0x0u
#define BGW_ORDER_COL_FAST      0x1u
#define BGW_ORDER_COMPLEMENT    0x2u
#define BGW_ELEM_LAST_OP_SHIFT  3u
#define BGW_ELEM_LAST_OP_MASK   (0x7u << BGW_ELEM_LAST_OP_SHIFT)
#define BGW_ELEM_OPS_SHIFT      8u
#define BGW_OP_WRITE            0x1u
#define BGW_OP_INVERSE          0x2u
#define BGW_ELEM_OP(k, op)      ((uint32_t)(op) << (BGW_ELEM_OPS_SHIFT + 2u * (k)))

/* Repair window, word k of macro m: k 0-3 row slots, k 4-7 I/O slots */
#define BGW_WIN_ADDR_MASK       0x1FFu
#define BGW_WIN_EN              (1u << 16)
#define BGW_WIN_FUSED           (1u << 17)
#define BGW_WIN_STATUS_SHIFT    24u
#define BGW_WIN_STATUS_MASK     (0x7u << BGW_WIN_STATUS_SHIFT)
#define BGW_RES_NOT_RUN         0x0u
#define BGW_RES_NO_FAULT        0x1u
#define BGW_RES_REPAIRED        0x2u
#define BGW_RES_IRR_PARENT      0x3u
#define BGW_RES_IRR_CHILD       0x4u
#define BGW_RES_IRR_MUST        0x5u
#define BGW_RES_IRR_SEARCH      0x6u
#define BGW_RES_ABORTED         0x7u

#endif
