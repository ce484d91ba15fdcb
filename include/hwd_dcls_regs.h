// ============================================================================
// hwd_dcls_regs.h  Register map of the lockstep subsystem
// ============================================================================

#ifndef HWD_DCLS_REGS_H
#define HWD_DCLS_REGS_H

// Offsets are byte addresses from the base of the APB window. Every
// register is 32 bits wide and must be written as a whole word. Masks are
// given in place, that is already shifted to the field position.

// ----------------------------------------------------------------------------
// Identification
// ----------------------------------------------------------------------------
#define HWD_ID_OFFSET                       0x000u
#define HWD_ID_RESET                        0x48574443u

#define HWD_VERSION_OFFSET                  0x004u
#define HWD_VERSION_RESET                   0x00010000u

// ----------------------------------------------------------------------------
// Control and status
// ----------------------------------------------------------------------------
#define HWD_CTRL_OFFSET                     0x008u
#define HWD_CTRL_RESET                      0x00000002u
#define HWD_CTRL_CLOSE_REQ_SHIFT            0u
#define HWD_CTRL_CLOSE_REQ_MASK             0x00000001u
#define HWD_CTRL_SCRUB_EN_SHIFT             1u
#define HWD_CTRL_SCRUB_EN_MASK              0x00000002u
#define HWD_CTRL_SPLIT_REQ_SHIFT            2u
#define HWD_CTRL_SPLIT_REQ_MASK             0x00000004u
#define HWD_CTRL_LOCK_SRC_SHIFT             3u
#define HWD_CTRL_LOCK_SRC_MASK              0x00000008u
#define HWD_CTRL_SELFTEST_REQ_SHIFT         4u
#define HWD_CTRL_SELFTEST_REQ_MASK          0x00000010u

#define HWD_STATUS_OFFSET                   0x00Cu
#define HWD_STATUS_RESET                    0x00000000u
#define HWD_STATUS_MODE_SHIFT               0u
#define HWD_STATUS_MODE_MASK                0x00000001u
#define HWD_STATUS_FAILSTOP_SHIFT           1u
#define HWD_STATUS_FAILSTOP_MASK            0x00000002u
#define HWD_STATUS_FENCE_OPEN_SHIFT         2u
#define HWD_STATUS_FENCE_OPEN_MASK          0x00000004u
#define HWD_STATUS_ACTIVE_CKPT_SHIFT        3u
#define HWD_STATUS_ACTIVE_CKPT_MASK         0x00000008u
#define HWD_STATUS_SEQ_STATE_SHIFT          4u
#define HWD_STATUS_SEQ_STATE_MASK           0x000000F0u
#define HWD_STATUS_FAULT_COUNT_SHIFT        8u
#define HWD_STATUS_FAULT_COUNT_MASK         0x00000700u
#define HWD_STATUS_CKPT_WORDS_SHIFT         16u
#define HWD_STATUS_CKPT_WORDS_MASK          0x01FF0000u

// ----------------------------------------------------------------------------
// Epoch and recovery configuration
// ----------------------------------------------------------------------------
#define HWD_SKEW_OFFSET                     0x010u
#define HWD_SKEW_RESET                      0x00000000u
#define HWD_SKEW_SKEW_SHIFT                 0u
#define HWD_SKEW_SKEW_MASK                  0x00000003u

#define HWD_EPOCH_TIMER_OFFSET              0x014u
#define HWD_EPOCH_TIMER_RESET               0x00004E20u
#define HWD_EPOCH_TIMER_CYCLES_SHIFT        0u
#define HWD_EPOCH_TIMER_CYCLES_MASK         0xFFFFFFFFu

#define HWD_FAULT_POLICY_OFFSET             0x018u
#define HWD_FAULT_POLICY_RESET              0x00006404u
#define HWD_FAULT_POLICY_FAIL_COUNT_SHIFT   0u
#define HWD_FAULT_POLICY_FAIL_COUNT_MASK    0x00000007u
#define HWD_FAULT_POLICY_CLEAR_EPOCHS_SHIFT 8u
#define HWD_FAULT_POLICY_CLEAR_EPOCHS_MASK  0x0000FF00u

#define HWD_CBUF_HW_OFFSET                  0x01Cu
#define HWD_CBUF_HW_RESET                   0x01800038u
#define HWD_CBUF_HW_BURSTS_SHIFT            0u
#define HWD_CBUF_HW_BURSTS_MASK             0x0000007Fu
#define HWD_CBUF_HW_BEATS_SHIFT             16u
#define HWD_CBUF_HW_BEATS_MASK              0x03FF0000u

#define HWD_UNDO_HW_OFFSET                  0x020u
#define HWD_UNDO_HW_RESET                   0x000001E0u
#define HWD_UNDO_HW_ENTRIES_SHIFT           0u
#define HWD_UNDO_HW_ENTRIES_MASK            0x000003FFu

#define HWD_SELFTEST_PERIOD_OFFSET          0x024u
#define HWD_SELFTEST_PERIOD_RESET           0x00001000u
#define HWD_SELFTEST_PERIOD_CYCLES_SHIFT    0u
#define HWD_SELFTEST_PERIOD_CYCLES_MASK     0x0000FFFFu

#define HWD_LOCK_OFFSET                     0x028u
#define HWD_LOCK_RESET                      0x00000000u
#define HWD_LOCK_CFG_SHIFT                  0u
#define HWD_LOCK_CFG_MASK                   0x00000001u
#define HWD_LOCK_FCU_SHIFT                  1u
#define HWD_LOCK_FCU_MASK                   0x00000002u

// ----------------------------------------------------------------------------
// Core configuration
// ----------------------------------------------------------------------------
// CORE_STATUS and RESYNC_COUNT read 0 in the 2-core build.
#define HWD_CONFIG_OFFSET                   0x02Cu
#define HWD_CONFIG_RESET                    0x00000002u
#define HWD_CONFIG_RESET_3CORE              0x00000003u
#define HWD_CONFIG_CORES_SHIFT              0u
#define HWD_CONFIG_CORES_MASK               0x00000003u

#define HWD_CORE_STATUS_OFFSET              0x030u
#define HWD_CORE_STATUS_RESET               0x00000000u
#define HWD_CORE_STATUS_MASK_SHIFT          0u
#define HWD_CORE_STATUS_MASK_MASK           0x00000007u
#define HWD_CORE_STATUS_RETIRED_SHIFT       4u
#define HWD_CORE_STATUS_RETIRED_MASK        0x00000070u
#define HWD_CORE_STATUS_FWD_COUNT_SHIFT(n)  (0x8u + 0x4u * (n))
#define HWD_CORE_STATUS_FWD_COUNT_MASK      0x00000007u

// ----------------------------------------------------------------------------
// Non-idempotent regions
// ----------------------------------------------------------------------------
// Base and limit hold address bits 39:12. The limit is inclusive.
#define HWD_REGION_COUNT                    8u

#define HWD_REGION_BASE_OFFSET(n)           (0x040u + 0x4u * (n))
#define HWD_REGION_BASE_RESET               0x00000000u
#define HWD_REGION_BASE_ADDR_SHIFT          0u
#define HWD_REGION_BASE_ADDR_MASK           0x0FFFFFFFu

#define HWD_REGION_LIMIT_OFFSET(n)          (0x060u + 0x4u * (n))
#define HWD_REGION_LIMIT_RESET              0x00000000u
#define HWD_REGION_LIMIT_ADDR_SHIFT         0u
#define HWD_REGION_LIMIT_ADDR_MASK          0x0FFFFFFFu

#define HWD_REGION_EN_OFFSET                0x080u
#define HWD_REGION_EN_RESET                 0x00000000u
#define HWD_REGION_EN_EN_SHIFT              0u
#define HWD_REGION_EN_EN_MASK               0x000000FFu

// ----------------------------------------------------------------------------
// Fault collection and control
// ----------------------------------------------------------------------------
// Source s has its reaction in FCU_REACT(s / 8), field s % 8.
#define HWD_FCU_REACT_COUNT                 8u
#define HWD_FCU_REACT_OFFSET(n)             (0x100u + 0x4u * (n))
#define HWD_FCU_REACT_SRC_SHIFT(k)          (0x0u + 0x4u * (k))
#define HWD_FCU_REACT_SRC_MASK              0x00000007u
#define HWD_FCU_REACT0_RESET                0x43044433u
#define HWD_FCU_REACT1_RESET                0x14444040u
#define HWD_FCU_REACT2_RESET                0x30341424u
#define HWD_FCU_REACT3_RESET                0x00000000u
#define HWD_FCU_REACT3_RESET_3CORE          0x00111000u
#define HWD_FCU_REACT4_RESET                0x11111111u
#define HWD_FCU_REACT5_RESET                0x11111111u
#define HWD_FCU_REACT6_RESET                0x11111111u
#define HWD_FCU_REACT7_RESET                0x11111111u

#define HWD_REACT_LOG                       0u
#define HWD_REACT_IRQ                       1u
#define HWD_REACT_NMI                       2u
#define HWD_REACT_RECOVER                   3u
#define HWD_REACT_FAILSTOP                  4u

#define HWD_FCU_INJECT_LO_OFFSET            0x120u
#define HWD_FCU_INJECT_LO_RESET             0x00000000u
#define HWD_FCU_INJECT_HI_OFFSET            0x124u
#define HWD_FCU_INJECT_HI_RESET             0x00000000u
#define HWD_FCU_STATUS_LO_OFFSET            0x128u
#define HWD_FCU_STATUS_LO_RESET             0x00000000u
#define HWD_FCU_STATUS_HI_OFFSET            0x12Cu
#define HWD_FCU_STATUS_HI_RESET             0x00000000u

#define HWD_FCU_FIRST_OFFSET                0x130u
#define HWD_FCU_FIRST_RESET                 0x00000000u
#define HWD_FCU_FIRST_SOURCE_SHIFT          0u
#define HWD_FCU_FIRST_SOURCE_MASK           0x0000003Fu
#define HWD_FCU_FIRST_VALID_SHIFT           31u
#define HWD_FCU_FIRST_VALID_MASK            0x80000000u

// Fault sources
#define HWD_SRC_CMP0                        0u
#define HWD_SRC_CMP1                        1u
#define HWD_SRC_SELFTEST                    2u
#define HWD_SRC_FENCE                       3u
#define HWD_SRC_RSQ                         4u
#define HWD_SRC_TCM_CE                      5u
#define HWD_SRC_TCM_UE                      6u
#define HWD_SRC_UNDO_UE                     7u
#define HWD_SRC_CKPT_CE                     8u
#define HWD_SRC_CKPT_UE                     9u
#define HWD_SRC_CBUF_CE                     10u
#define HWD_SRC_CBUF_UE                     11u
#define HWD_SRC_PORT_CHK                    12u
#define HWD_SRC_DRAIN                       13u
#define HWD_SRC_REPLAY                      14u
#define HWD_SRC_SYS_WERR                    15u
#define HWD_SRC_REG                         16u
#define HWD_SRC_WDT                         17u
#define HWD_SRC_CLKMON                      18u
#define HWD_SRC_REF_RST                     19u
#define HWD_SRC_REF_STOP                    20u
#define HWD_SRC_TCM_RD                      21u
#define HWD_SRC_MINOR0                      24u
#define HWD_SRC_RETIRE0                     27u
#define HWD_SRC_EXT0                        32u

// ----------------------------------------------------------------------------
// Counters
// ----------------------------------------------------------------------------
#define HWD_EPOCH_COUNT_OFFSET              0x140u
#define HWD_EPOCH_COUNT_RESET               0x00000000u
#define HWD_STALL_CYCLES_OFFSET             0x144u
#define HWD_STALL_CYCLES_RESET              0x00000000u

#define HWD_CLOSE_COUNT_COUNT               5u
#define HWD_CLOSE_COUNT_OFFSET(c)           (0x148u + 0x4u * (c))
#define HWD_CLOSE_COUNT_RESET               0x00000000u
#define HWD_CLOSE_TIMER                     0u
#define HWD_CLOSE_CBUF                      1u
#define HWD_CLOSE_UNDO                      2u
#define HWD_CLOSE_SW                        3u
#define HWD_CLOSE_NI                        4u

#define HWD_SELFTEST_COUNT_OFFSET           0x15Cu
#define HWD_SELFTEST_COUNT_RESET            0x00000000u
#define HWD_RECOVERY_COUNT_OFFSET           0x160u
#define HWD_RECOVERY_COUNT_RESET            0x00000000u
#define HWD_RESYNC_COUNT_OFFSET             0x164u
#define HWD_RESYNC_COUNT_RESET              0x00000000u

// ----------------------------------------------------------------------------
// Watchdog and clock monitor
// ----------------------------------------------------------------------------
// These registers fail with PSLVERR while the reference domain is in reset.
#define HWD_REF_WINDOW_FIRST                0x180u
#define HWD_REF_WINDOW_LAST                 0x1BCu

#define HWD_WDT_CTRL_OFFSET                 0x180u
#define HWD_WDT_CTRL_RESET                  0x00000000u
#define HWD_WDT_CTRL_ENABLE_SHIFT           0u
#define HWD_WDT_CTRL_ENABLE_MASK            0x00000001u

#define HWD_WDT_WINDOW_MIN_OFFSET           0x184u
#define HWD_WDT_WINDOW_MIN_RESET            0x00000000u
#define HWD_WDT_WINDOW_MIN_CYCLES_SHIFT     0u
#define HWD_WDT_WINDOW_MIN_CYCLES_MASK      0x00FFFFFFu

#define HWD_WDT_WINDOW_MAX_OFFSET           0x188u
#define HWD_WDT_WINDOW_MAX_RESET            0x00FFFFFFu
#define HWD_WDT_WINDOW_MAX_CYCLES_SHIFT     0u
#define HWD_WDT_WINDOW_MAX_CYCLES_MASK      0x00FFFFFFu

#define HWD_WDT_KICK_OFFSET                 0x18Cu
#define HWD_WDT_KICK_KEY                    0x0000C0DEu

#define HWD_CLKMON_CTRL_OFFSET              0x190u
#define HWD_CLKMON_CTRL_RESET               0x00000000u
#define HWD_CLKMON_CTRL_ENABLE_SHIFT        0u
#define HWD_CLKMON_CTRL_ENABLE_MASK         0x00000001u

#define HWD_CLKMON_WINDOW_OFFSET            0x194u
#define HWD_CLKMON_WINDOW_RESET             0x000001F4u
#define HWD_CLKMON_WINDOW_CYCLES_SHIFT      0u
#define HWD_CLKMON_WINDOW_CYCLES_MASK       0x0000FFFFu

#define HWD_CLKMON_LOW_OFFSET               0x198u
#define HWD_CLKMON_LOW_RESET                0x00000FA0u
#define HWD_CLKMON_LOW_CYCLES_SHIFT         0u
#define HWD_CLKMON_LOW_CYCLES_MASK          0x00FFFFFFu

#define HWD_CLKMON_HIGH_OFFSET              0x19Cu
#define HWD_CLKMON_HIGH_RESET               0x00001194u
#define HWD_CLKMON_HIGH_CYCLES_SHIFT        0u
#define HWD_CLKMON_HIGH_CYCLES_MASK         0x00FFFFFFu

#define HWD_CLKMON_COUNT_OFFSET             0x1A0u
#define HWD_CLKMON_COUNT_RESET              0x00000000u
#define HWD_CLKMON_COUNT_CYCLES_SHIFT       0u
#define HWD_CLKMON_COUNT_CYCLES_MASK        0x00FFFFFFu

#endif
