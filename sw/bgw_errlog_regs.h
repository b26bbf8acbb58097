/* =============================================================================
 * bgw_errlog_regs.h
 * Register map of the error logger
 * ============================================================================= */

#ifndef BGW_ERRLOG_REGS_H
#define BGW_ERRLOG_REGS_H

#include <stdint.h>

/* Register offsets, bytes from the logger's base */
#define BGW_EL_ID_OFFSET              0x000u
#define BGW_EL_CTRL_OFFSET            0x004u
#define BGW_EL_THRESHOLD_OFFSET       0x008u
#define BGW_EL_WAY_CAP_OFFSET         0x00Cu
#define BGW_EL_LEAK_PERIOD_LO_OFFSET  0x010u
#define BGW_EL_LEAK_PERIOD_HI_OFFSET  0x014u
#define BGW_EL_TIMEOUT_OFFSET         0x018u
#define BGW_EL_STATUS_OFFSET          0x01Cu
#define BGW_EL_IRQ_STATUS_OFFSET      0x020u
#define BGW_EL_IRQ_ENABLE_OFFSET      0x024u
#define BGW_EL_FATAL_OFFSET           0x028u
#define BGW_EL_TIME_LO_OFFSET         0x030u
#define BGW_EL_TIME_HI_OFFSET         0x034u
#define BGW_EL_COUNTER_LO_OFFSET(i)   (0x100u + 8u * (i))
#define BGW_EL_COUNTER_HI_OFFSET(i)   (0x104u + 8u * (i))
#define BGW_EL_UNTRACKED_OFFSET       0x150u
#define BGW_EL_STALE_ACKS_OFFSET      0x154u
#define BGW_EL_LOST_EVENTS_OFFSET     0x158u
#define BGW_EL_FIRST_UE0_OFFSET       0x200u
#define BGW_EL_FIRST_UE1_OFFSET       0x204u
#define BGW_EL_FIRST_CE0_OFFSET       0x208u
#define BGW_EL_FIRST_CE1_OFFSET       0x20Cu
#define BGW_EL_FIRST_CLEAR_OFFSET     0x210u
#define BGW_EL_LOG_STATUS_OFFSET      0x300u
#define BGW_EL_LOG_HEAD0_OFFSET       0x304u
#define BGW_EL_LOG_HEAD1_OFFSET       0x308u
#define BGW_EL_LOG_HEAD2_OFFSET       0x30Cu
#define BGW_EL_LOG_HEAD3_OFFSET       0x310u
#define BGW_EL_LOG_HEAD4_OFFSET       0x314u
#define BGW_EL_LOG_POP_OFFSET         0x318u
#define BGW_EL_INJECT0_OFFSET         0x400u
#define BGW_EL_INJECT1_OFFSET         0x404u
#define BGW_EL_CMD_OFFSET             0x500u
#define BGW_EL_CMD_STATUS_OFFSET      0x504u
#define BGW_EL_TABLE_INDEX_OFFSET     0x600u
#define BGW_EL_TABLE_DATA_OFFSET      0x604u
#define BGW_EL_TRACK_INDEX_OFFSET     0x608u
#define BGW_EL_TRACK_DATA_OFFSET      0x60Cu

#define BGW_EL_ID_VALUE               0x42474C01u

/* Sizes */
#define BGW_EL_NUM_SETS               2048u
#define BGW_EL_NUM_WAYS               16u
#define BGW_EL_NUM_TRACK              32u
#define BGW_EL_NUM_RETIRE             64u
#define BGW_EL_LOG_DEPTH              64u

/* Counters, index i of BGW_EL_COUNTER_*_OFFSET */
#define BGW_EL_NUM_COUNTERS           10u
#define BGW_EL_CNT_CORRECTABLE        0u
#define BGW_EL_CNT_UNCORRECTABLE      1u
#define BGW_EL_CNT_MERGED             2u
#define BGW_EL_CNT_PROCESSED          3u
#define BGW_EL_CNT_LOST               4u
#define BGW_EL_CNT_TAG_BASE           5u
#define BGW_EL_COUNTER_HI_SATURATED   (1u << 31)
#define BGW_EL_HI_VALUE_MASK          0xFFFFu

/* CTRL */
#define BGW_EL_CTRL_DATA_EN           (1u << 0)
#define BGW_EL_CTRL_TAG_EN            (1u << 1)
#define BGW_EL_CTRL_RETIRE_UE         (1u << 2)
#define BGW_EL_CTRL_FATAL_DATA        (1u << 4)
#define BGW_EL_CTRL_FATAL_TAG         (1u << 5)
#define BGW_EL_CTRL_RESET             0x27u

/* Configuration limits and reset values */
#define BGW_EL_THRESHOLD_MIN          1u
#define BGW_EL_THRESHOLD_MAX          15u
#define BGW_EL_THRESHOLD_RESET        4u
#define BGW_EL_WAY_CAP_MIN            1u
#define BGW_EL_WAY_CAP_MAX            15u
#define BGW_EL_WAY_CAP_RESET          2u
#define BGW_EL_LEAK_PERIOD_RESET      600000000u
#define BGW_EL_TIMEOUT_RESET          65536u

/* STATUS */
#define BGW_EL_STATUS_FATAL           (1u << 0)
#define BGW_EL_STATUS_INJECT_BUSY     (1u << 1)
#define BGW_EL_STATUS_CMD_BUSY        (1u << 2)
#define BGW_EL_STATUS_REQUEST         (1u << 3)
#define BGW_EL_STATUS_LOG_EMPTY       (1u << 4)

/* IRQ_STATUS and IRQ_ENABLE */
#define BGW_EL_IRQ_EVENT              (1u << 0)
#define BGW_EL_IRQ_DATA_LOST          (1u << 1)
#define BGW_EL_IRQ_TAG_LOST           (1u << 2)
#define BGW_EL_IRQ_REFUSED            (1u << 3)
#define BGW_EL_IRQ_TIMEOUT            (1u << 4)
#define BGW_EL_IRQ_LOG_DROP           (1u << 5)
#define BGW_EL_IRQ_UNCORRECTABLE      (1u << 6)
#define BGW_EL_IRQ_CMD_DONE           (1u << 7)
#define BGW_EL_IRQ_STALE_ACK          (1u << 8)
#define BGW_EL_IRQ_UNTRACKED          (1u << 9)
#define BGW_EL_IRQ_SATURATED          (1u << 10)
#define BGW_EL_IRQ_ALL                0x7FFu

/* FATAL */
#define BGW_EL_FATAL_FATAL            (1u << 0)

/* Line words: FIRST_*0, LOG_HEAD1, INJECT0, CMD, TABLE_DATA, TRACK_DATA */
#define BGW_EL_SET_SHIFT              16u
#define BGW_EL_SET_MASK               (0x7FFu << BGW_EL_SET_SHIFT)
#define BGW_EL_WAY_SHIFT              12u
#define BGW_EL_WAY_MASK               (0xFu << BGW_EL_WAY_SHIFT)
#define BGW_EL_MACRO_SHIFT            0u
#define BGW_EL_MACRO_MASK             (0xFFu << BGW_EL_MACRO_SHIFT)

/* Bit and word: FIRST_*1, LOG_HEAD2, INJECT1 */
#define BGW_EL_BIT_SHIFT              16u
#define BGW_EL_BIT_MASK               (0xFFu << BGW_EL_BIT_SHIFT)
#define BGW_EL_WORD_SHIFT             0u
#define BGW_EL_WORD_MASK              (0x7FFu << BGW_EL_WORD_SHIFT)

/* FIRST_UE0 and FIRST_CE0 */
#define BGW_EL_FIRST_VALID            (1u << 31)
#define BGW_EL_FIRST_OVERFLOW         (1u << 30)
#define BGW_EL_FIRST_TAG_PORT         (1u << 29)

/* FIRST_CLEAR */
#define BGW_EL_FIRST_CLEAR_UE         (1u << 0)
#define BGW_EL_FIRST_CLEAR_CE         (1u << 1)

/* LOG_STATUS */
#define BGW_EL_LOG_HEAD_VALID         (1u << 31)
#define BGW_EL_LOG_COUNT_MASK         0x7Fu

/* LOG_HEAD0 */
#define BGW_EL_HEAD_VALID             (1u << 31)
#define BGW_EL_HEAD_UNCORRECTABLE     (1u << 20)
#define BGW_EL_HEAD_REPEAT_SHIFT      16u
#define BGW_EL_HEAD_REPEAT_MASK       (0xFu << BGW_EL_HEAD_REPEAT_SHIFT)
#define BGW_EL_HEAD_INDEX_SHIFT       10u
#define BGW_EL_HEAD_INDEX_MASK        (0x3Fu << BGW_EL_HEAD_INDEX_SHIFT)
#define BGW_EL_HEAD_CAUSE_SHIFT       8u
#define BGW_EL_HEAD_CAUSE_MASK        (0x3u << BGW_EL_HEAD_CAUSE_SHIFT)
#define BGW_EL_HEAD_REASON_SHIFT      6u
#define BGW_EL_HEAD_REASON_MASK       (0x3u << BGW_EL_HEAD_REASON_SHIFT)
#define BGW_EL_HEAD_REPLACED          (1u << 5)
#define BGW_EL_HEAD_UNTRACKED         (1u << 4)
#define BGW_EL_HEAD_INJECTED          (1u << 3)
#define BGW_EL_HEAD_TAG_PORT          (1u << 2)
#define BGW_EL_HEAD_KIND_SHIFT        0u
#define BGW_EL_HEAD_KIND_MASK         (0x3u << BGW_EL_HEAD_KIND_SHIFT)

/* Event kind */
#define BGW_EL_EV_ERROR               0x0u
#define BGW_EL_EV_RETIRE              0x1u
#define BGW_EL_EV_REFUSED             0x2u
#define BGW_EL_EV_TIMEOUT             0x3u

/* Reason */
#define BGW_EL_REASON_THRESHOLD       0x0u
#define BGW_EL_REASON_UNCORRECTABLE   0x1u
#define BGW_EL_REASON_SOFTWARE        0x2u

/* Cause of a refusal */
#define BGW_EL_CAUSE_NONE             0x0u
#define BGW_EL_CAUSE_FULL             0x1u
#define BGW_EL_CAUSE_WAY_CAP          0x2u

/* LOG_POP */
#define BGW_EL_LOG_POP_POP            (1u << 0)

/* INJECT0 */
#define BGW_EL_INJECT_UNCORRECTABLE   (1u << 31)
#define BGW_EL_INJECT_TAG_PORT        (1u << 30)

/* CMD */
#define BGW_EL_CMD_OP_MASK            0x3u
#define BGW_EL_OP_INSERT              0x0u
#define BGW_EL_OP_INSERT_EVICT        0x1u
#define BGW_EL_OP_REMOVE              0x2u

/* CMD_STATUS */
#define BGW_EL_CMD_STATUS_BUSY        (1u << 0)
#define BGW_EL_CMD_STATUS_DONE        (1u << 1)
#define BGW_EL_CMD_RESULT_SHIFT       4u
#define BGW_EL_CMD_RESULT_MASK        (0x7u << BGW_EL_CMD_RESULT_SHIFT)
#define BGW_EL_CMD_INDEX_SHIFT        8u
#define BGW_EL_CMD_INDEX_MASK         (0x3Fu << BGW_EL_CMD_INDEX_SHIFT)

/* CMD_STATUS.RESULT */
#define BGW_EL_RESULT_OK              0x0u
#define BGW_EL_RESULT_PRESENT         0x1u
#define BGW_EL_RESULT_FULL            0x2u
#define BGW_EL_RESULT_WAY_CAP         0x3u
#define BGW_EL_RESULT_NOT_FOUND       0x4u

/* TABLE_INDEX and TABLE_DATA */
#define BGW_EL_TABLE_INDEX_MASK       0x3Fu
#define BGW_EL_TABLE_VALID            (1u << 31)
#define BGW_EL_TABLE_OWED             (1u << 30)
#define BGW_EL_TABLE_OUTSTANDING      (1u << 29)
#define BGW_EL_TABLE_UNACKED          (1u << 28)
#define BGW_EL_TABLE_REASON_SHIFT     8u
#define BGW_EL_TABLE_REASON_MASK      (0x3u << BGW_EL_TABLE_REASON_SHIFT)

/* TRACK_INDEX and TRACK_DATA */
#define BGW_EL_TRACK_INDEX_MASK       0x1Fu
#define BGW_EL_TRACK_STATE_SHIFT      28u
#define BGW_EL_TRACK_STATE_MASK       (0x3u << BGW_EL_TRACK_STATE_SHIFT)
#define BGW_EL_TRACK_COUNT_SHIFT      0u
#define BGW_EL_TRACK_COUNT_MASK       (0xFu << BGW_EL_TRACK_COUNT_SHIFT)

/* TRACK_DATA state */
#define BGW_EL_TRACK_FREE             0x0u
#define BGW_EL_TRACK_COUNTING         0x1u
#define BGW_EL_TRACK_PENDING          0x2u
#define BGW_EL_TRACK_PARKED           0x3u

/* Line and report words */
static inline uint32_t bgw_el_line_word(uint32_t set, uint32_t way)
{
    return ((set << BGW_EL_SET_SHIFT) & BGW_EL_SET_MASK) |
           ((way << BGW_EL_WAY_SHIFT) & BGW_EL_WAY_MASK);
}

static inline uint32_t bgw_el_cmd_word(uint32_t op, uint32_t set, uint32_t way)
{
    return bgw_el_line_word(set, way) | (op & BGW_EL_CMD_OP_MASK);
}

/* A 48-bit value from its two words, read low word first so that the high
 * word comes from the snapshot the low-word read took */
static inline uint64_t bgw_el_value48(uint32_t lo, uint32_t hi)
{
    return ((uint64_t)(hi & BGW_EL_HI_VALUE_MASK) << 32) | lo;
}

#endif
