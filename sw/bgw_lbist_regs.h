/* =============================================================================
 * bgw_lbist_regs.h
 * Register map of the logic test subsystem
 * ============================================================================= */

#ifndef BGW_LBIST_REGS_H
#define BGW_LBIST_REGS_H

#include <stdint.h>

/* Register offsets, bytes from the subsystem's base */
#define BGW_LB_ID_OFFSET              0x00u
#define BGW_LB_MODE_OFFSET            0x04u
#define BGW_LB_CMD_OFFSET             0x08u
#define BGW_LB_STATUS_OFFSET          0x0Cu
#define BGW_LB_ERROR_OFFSET           0x10u
#define BGW_LB_SEED_LO_OFFSET         0x14u
#define BGW_LB_SEED_HI_OFFSET         0x18u
#define BGW_LB_PATTERNS_OFFSET        0x1Cu
#define BGW_LB_SHIFT_LEN_OFFSET       0x20u
#define BGW_LB_CLOCKING_OFFSET        0x24u
#define BGW_LB_QUIESCE_TIMEOUT_OFFSET 0x28u
#define BGW_LB_EXPECT_LO_OFFSET       0x2Cu
#define BGW_LB_EXPECT_HI_OFFSET       0x30u
#define BGW_LB_MISR_LO_OFFSET         0x34u
#define BGW_LB_MISR_HI_OFFSET         0x38u
#define BGW_LB_PATTERNS_DONE_OFFSET   0x3Cu
#define BGW_LB_CYCLES_LO_OFFSET       0x40u
#define BGW_LB_CYCLES_HI_OFFSET       0x44u
#define BGW_LB_IRQ_STATUS_OFFSET      0x48u
#define BGW_LB_IRQ_ENABLE_OFFSET      0x4Cu
#define BGW_LB_MASK_OFFSET(k)         (0x50u + 4u * (k))

#define BGW_LB_NUM_MASK_WORDS         8u
#define BGW_LB_ID_VALUE               0x42474C01u

/* MODE */
#define BGW_LB_MODE_FUNCTIONAL        0x0u
#define BGW_LB_MODE_LBIST             0x1u
#define BGW_LB_MODE_COMPRESSED        0x2u
#define BGW_LB_MODE_BYPASS            0x3u

/* CMD */
#define BGW_LB_CMD_START              0x1u
#define BGW_LB_CMD_ABORT              0x2u

/* STATUS */
#define BGW_LB_STATUS_BUSY            (1u << 0)
#define BGW_LB_STATUS_DONE            (1u << 1)
#define BGW_LB_STATUS_PASS            (1u << 2)
#define BGW_LB_STATUS_FAIL            (1u << 3)
#define BGW_LB_STATUS_ABORTED         (1u << 4)
#define BGW_LB_STATUS_ERROR           (1u << 5)
#define BGW_LB_STATUS_TEST_MODE       (1u << 6)
#define BGW_LB_STATUS_BOOT_DONE       (1u << 7)
#define BGW_LB_STATUS_PHASE_SHIFT     8u
#define BGW_LB_STATUS_PHASE_MASK      (0xFu << BGW_LB_STATUS_PHASE_SHIFT)

/* STATUS.PHASE */
#define BGW_LB_PHASE_IDLE             0x0u
#define BGW_LB_PHASE_QUIESCE          0x1u
#define BGW_LB_PHASE_HANDOVER         0x2u
#define BGW_LB_PHASE_INIT             0x3u
#define BGW_LB_PHASE_LOAD             0x4u
#define BGW_LB_PHASE_SETTLE           0x5u
#define BGW_LB_PHASE_CAPTURE          0x6u
#define BGW_LB_PHASE_RELAX            0x7u
#define BGW_LB_PHASE_UNLOAD           0x8u
#define BGW_LB_PHASE_COMPARE          0x9u

/* ERROR */
#define BGW_LB_ERROR_CODE_MASK        0x7u
#define BGW_LB_ERR_NONE               0x0u
#define BGW_LB_ERR_MODE               0x1u
#define BGW_LB_ERR_RANGE              0x2u
#define BGW_LB_ERR_TIMEOUT            0x3u
#define BGW_LB_ERR_SLICE_RESET        0x4u

/* CLOCKING */
#define BGW_LB_CLOCKING_DIVIDER_SHIFT 0u
#define BGW_LB_CLOCKING_DIVIDER_MASK  (0xFu << BGW_LB_CLOCKING_DIVIDER_SHIFT)
#define BGW_LB_CLOCKING_CAPTURE_SHIFT 8u
#define BGW_LB_CLOCKING_CAPTURE_MASK  (0x7u << BGW_LB_CLOCKING_CAPTURE_SHIFT)
#define BGW_LB_CLOCKING_SETTLE_SHIFT  16u
#define BGW_LB_CLOCKING_SETTLE_MASK   (0xFu << BGW_LB_CLOCKING_SETTLE_SHIFT)

/* Field limits */
#define BGW_LB_MAX_PATTERNS           0xFFFFFFu
#define BGW_LB_MAX_SHIFT_LEN          1024u
#define BGW_LB_MAX_CAPTURE            4u
#define BGW_LB_MIN_SETTLE             2u
#define BGW_LB_MAX_SETTLE             15u

/* IRQ_STATUS and IRQ_ENABLE */
#define BGW_LB_IRQ_DONE               (1u << 0)
#define BGW_LB_IRQ_FAIL               (1u << 1)
#define BGW_LB_IRQ_ERROR              (1u << 2)

/* Run length in core cycles from the quiesce acknowledge */
#define BGW_LB_RUN_T0                 4u
#define BGW_LB_RUN_T1                 2u

static inline uint64_t bgw_lb_run_cycles(uint32_t patterns, uint32_t shift_len,
                                         uint32_t divider, uint32_t settle,
                                         uint32_t capture)
{
    uint64_t shift = (uint64_t)shift_len * divider;
    return BGW_LB_RUN_T0 + (uint64_t)patterns * (shift + 2u * settle + capture) + shift +
           BGW_LB_RUN_T1;
}

#endif
