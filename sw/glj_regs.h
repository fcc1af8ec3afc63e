// ============================================================================
// glj_regs.h
// Gilleleje-PSK register map for software
// ============================================================================

#ifndef GLJ_REGS_H
#define GLJ_REGS_H

#include <stdint.h>

// ============================================================================
// Global registers
// ============================================================================

#define GLJ_REG_ID                  0x000u
#define GLJ_REG_VERSION             0x004u
#define GLJ_REG_BUILD               0x008u
#define GLJ_REG_IRQ_STATUS          0x010u
#define GLJ_REG_IRQ_ENABLE          0x014u
#define GLJ_REG_IRQ_RAW             0x018u
#define GLJ_REG_REC_DROPPED         0x01Cu
#define GLJ_REG_INTERVAL_N          0x020u
#define GLJ_REG_DLL_KP              0x024u
#define GLJ_REG_DLL_KI              0x028u
#define GLJ_REG_FLL_KP_PULLIN       0x02Cu
#define GLJ_REG_FLL_KI_PULLIN       0x030u
#define GLJ_REG_FLL_KP_TRACK        0x034u
#define GLJ_REG_FLL_KI_TRACK        0x038u
#define GLJ_REG_DISC_GAIN           0x03Cu
#define GLJ_REG_LOCK_THRESHOLD      0x040u
#define GLJ_REG_LOCK_CFG            0x044u
#define GLJ_REG_FREQ_LOCK_THRESHOLD 0x048u
#define GLJ_REG_AGC_ENABLE          0x050u
#define GLJ_REG_AGC_SETPOINT        0x054u
#define GLJ_REG_AGC_CFG             0x058u
#define GLJ_REG_AGC_GAINS           0x05Cu
#define GLJ_REG_AGC_SAT             0x060u
#define GLJ_REG_AGC_LIMITS          0x064u
#define GLJ_REG_ACQ_CFG             0x070u
#define GLJ_REG_ACQ_THRESHOLD       0x074u
#define GLJ_REG_ACQ_TIMEOUT         0x078u

// ============================================================================
// Channel bank
// ============================================================================

#define GLJ_REG_CH_BASE             0x800u
#define GLJ_REG_CH_STRIDE           0x040u

#define GLJ_REG_CH_COMMAND          0x00u
#define GLJ_REG_CH_STATUS           0x04u
#define GLJ_REG_CH_POLY_I           0x08u
#define GLJ_REG_CH_POLY_Q           0x0Cu
#define GLJ_REG_CH_SEED_I           0x10u
#define GLJ_REG_CH_SEED_Q           0x14u
#define GLJ_REG_CH_CODE             0x18u
#define GLJ_REG_CH_PERIOD           0x1Cu
#define GLJ_REG_CH_NCO_FREQ         0x20u
#define GLJ_REG_CH_START_INDEX      0x24u
#define GLJ_REG_CH_START_CHIP       0x28u
#define GLJ_REG_CH_START_FRAC       0x2Cu
#define GLJ_REG_CH_SAMPLE_INDEX     0x30u
#define GLJ_REG_CH_AGC_GAIN         0x34u
#define GLJ_REG_CH_AGC_COUNTS       0x38u
#define GLJ_REG_CH_ACQ_WINDOW       0x3Cu

// Offset of a channel register, for example GLJ_CH_REG(3, GLJ_REG_CH_STATUS)
#define GLJ_CH_REG(ch, off) \
  (GLJ_REG_CH_BASE + GLJ_REG_CH_STRIDE * (uint32_t)(ch) + (uint32_t)(off))

// ============================================================================
// Constant and reset values
// ============================================================================

#define GLJ_ID_VALUE                  0x474C4A50u
#define GLJ_VERSION_VALUE             0x00010000u

#define GLJ_INTERVAL_N_RESET          150u
#define GLJ_DLL_KP_RESET              2048u
#define GLJ_DLL_KI_RESET              32768u
#define GLJ_FLL_KP_PULLIN_RESET       4096u
#define GLJ_FLL_KI_PULLIN_RESET       4096u
#define GLJ_FLL_KP_TRACK_RESET        32768u
#define GLJ_FLL_KI_TRACK_RESET        4096u
#define GLJ_DISC_GAIN_RESET           4386u
#define GLJ_LOCK_THRESHOLD_RESET      100u
#define GLJ_LOCK_CFG_RESET            0x04002040u
#define GLJ_FREQ_LOCK_THRESHOLD_RESET 0x00010000u
#define GLJ_AGC_ENABLE_RESET          0x00000000u
#define GLJ_AGC_SETPOINT_RESET        4818u
#define GLJ_AGC_CFG_RESET             0x00000008u
#define GLJ_AGC_GAINS_RESET           0x00000060u
#define GLJ_AGC_SAT_RESET             0x00C00010u
#define GLJ_AGC_LIMITS_RESET          0x7FFF8000u
#define GLJ_ACQ_CFG_RESET             0x00000002u
#define GLJ_ACQ_THRESHOLD_RESET       0x00002940u
#define GLJ_ACQ_TIMEOUT_RESET         0x0000FFFFu
#define GLJ_CH_CODE_RESET             0x00000800u

// ============================================================================
// Field access
// ============================================================================

// Every multi-bit field has _LSB, _WIDTH and an in-place _MASK.
#define GLJ_FIELD_GET(field, word) \
  (((uint32_t)(word) & field##_MASK) >> field##_LSB)
#define GLJ_FIELD_PREP(field, value) \
  (((uint32_t)(value) << field##_LSB) & field##_MASK)

// ============================================================================
// Global register fields
// ============================================================================

// BUILD
#define GLJ_BUILD_NUM_CHANNELS_LSB   0u
#define GLJ_BUILD_NUM_CHANNELS_WIDTH 6u
#define GLJ_BUILD_NUM_CHANNELS_MASK  0x0000003Fu
#define GLJ_BUILD_ACQ_EN_LSB         8u
#define GLJ_BUILD_ACQ_EN_WIDTH       1u
#define GLJ_BUILD_ACQ_EN_MASK        0x00000100u
#define GLJ_BUILD_FLL_EN_LSB         9u
#define GLJ_BUILD_FLL_EN_WIDTH       1u
#define GLJ_BUILD_FLL_EN_MASK        0x00000200u

// INTERVAL_N
#define GLJ_INTERVAL_N_VALUE_LSB   0u
#define GLJ_INTERVAL_N_VALUE_WIDTH 8u
#define GLJ_INTERVAL_N_VALUE_MASK  0x000000FFu
#define GLJ_INTERVAL_N_MIN         1u
#define GLJ_INTERVAL_N_MAX         150u

// DLL_KP, DLL_KI, FLL gains, DISC_GAIN and LOCK_THRESHOLD
#define GLJ_GAIN_VALUE_LSB   0u
#define GLJ_GAIN_VALUE_WIDTH 16u
#define GLJ_GAIN_VALUE_MASK  0x0000FFFFu

// LOCK_CFG
#define GLJ_LOCK_CFG_LOCK_MAX_LSB       0u
#define GLJ_LOCK_CFG_LOCK_MAX_WIDTH     8u
#define GLJ_LOCK_CFG_LOCK_MAX_MASK      0x000000FFu
#define GLJ_LOCK_CFG_LOCK_TRACK_LSB     8u
#define GLJ_LOCK_CFG_LOCK_TRACK_WIDTH   8u
#define GLJ_LOCK_CFG_LOCK_TRACK_MASK    0x0000FF00u
#define GLJ_LOCK_CFG_PULLIN_LIMIT_LSB   16u
#define GLJ_LOCK_CFG_PULLIN_LIMIT_WIDTH 16u
#define GLJ_LOCK_CFG_PULLIN_LIMIT_MASK  0xFFFF0000u

// AGC_SETPOINT and AGC_CFG
#define GLJ_AGC_SETPOINT_VALUE_LSB   0u
#define GLJ_AGC_SETPOINT_VALUE_WIDTH 16u
#define GLJ_AGC_SETPOINT_VALUE_MASK  0x0000FFFFu
#define GLJ_AGC_CFG_BLOCK_LOG2_LSB   0u
#define GLJ_AGC_CFG_BLOCK_LOG2_WIDTH 4u
#define GLJ_AGC_CFG_BLOCK_LOG2_MASK  0x0000000Fu

// AGC_GAINS
#define GLJ_AGC_GAINS_KP_LSB   0u
#define GLJ_AGC_GAINS_KP_WIDTH 16u
#define GLJ_AGC_GAINS_KP_MASK  0x0000FFFFu
#define GLJ_AGC_GAINS_KI_LSB   16u
#define GLJ_AGC_GAINS_KI_WIDTH 16u
#define GLJ_AGC_GAINS_KI_MASK  0xFFFF0000u

// AGC_SAT
#define GLJ_AGC_SAT_LIMIT_LSB         0u
#define GLJ_AGC_SAT_LIMIT_WIDTH       16u
#define GLJ_AGC_SAT_LIMIT_MASK        0x0000FFFFu
#define GLJ_AGC_SAT_ATTACK_STEP_LSB   16u
#define GLJ_AGC_SAT_ATTACK_STEP_WIDTH 16u
#define GLJ_AGC_SAT_ATTACK_STEP_MASK  0xFFFF0000u

// AGC_LIMITS
#define GLJ_AGC_LIMITS_GAIN_MIN_LSB   0u
#define GLJ_AGC_LIMITS_GAIN_MIN_WIDTH 16u
#define GLJ_AGC_LIMITS_GAIN_MIN_MASK  0x0000FFFFu
#define GLJ_AGC_LIMITS_GAIN_MAX_LSB   16u
#define GLJ_AGC_LIMITS_GAIN_MAX_WIDTH 16u
#define GLJ_AGC_LIMITS_GAIN_MAX_MASK  0xFFFF0000u

// ACQ_CFG, ACQ_THRESHOLD and ACQ_TIMEOUT
#define GLJ_ACQ_CFG_RETRIES_LSB         0u
#define GLJ_ACQ_CFG_RETRIES_WIDTH       4u
#define GLJ_ACQ_CFG_RETRIES_MASK        0x0000000Fu
#define GLJ_ACQ_CFG_AUTO_REACQUIRE_BIT  8u
#define GLJ_ACQ_CFG_AUTO_REACQUIRE_MASK 0x00000100u
#define GLJ_ACQ_THRESHOLD_VALUE_LSB     0u
#define GLJ_ACQ_THRESHOLD_VALUE_WIDTH   16u
#define GLJ_ACQ_THRESHOLD_VALUE_MASK    0x0000FFFFu
#define GLJ_ACQ_TIMEOUT_VALUE_LSB       0u
#define GLJ_ACQ_TIMEOUT_VALUE_WIDTH     16u
#define GLJ_ACQ_TIMEOUT_VALUE_MASK      0x0000FFFFu

// ============================================================================
// Channel register fields
// ============================================================================

// CH_COMMAND, write exactly one command bit
#define GLJ_CH_COMMAND_LSB            0u
#define GLJ_CH_COMMAND_WIDTH          3u
#define GLJ_CH_COMMAND_MASK           0x00000007u
#define GLJ_CH_COMMAND_START_AT_BIT   0u
#define GLJ_CH_COMMAND_START_AT_MASK  0x00000001u
#define GLJ_CH_COMMAND_START_ACQ_BIT  1u
#define GLJ_CH_COMMAND_START_ACQ_MASK 0x00000002u
#define GLJ_CH_COMMAND_STOP_BIT       2u
#define GLJ_CH_COMMAND_STOP_MASK      0x00000004u

// CH_STATUS
#define GLJ_CH_STATUS_STATE_LSB        0u
#define GLJ_CH_STATUS_STATE_WIDTH      3u
#define GLJ_CH_STATUS_STATE_MASK       0x00000007u
#define GLJ_CH_STATUS_GENERATION_LSB   4u
#define GLJ_CH_STATUS_GENERATION_WIDTH 4u
#define GLJ_CH_STATUS_GENERATION_MASK  0x000000F0u
#define GLJ_CH_STATUS_LOCK_COUNT_LSB   8u
#define GLJ_CH_STATUS_LOCK_COUNT_WIDTH 8u
#define GLJ_CH_STATUS_LOCK_COUNT_MASK  0x0000FF00u

// CH_POLY_I, CH_POLY_Q, CH_SEED_I, CH_SEED_Q, CH_PERIOD and CH_START_CHIP
#define GLJ_CH_CODE_WORD_LSB   0u
#define GLJ_CH_CODE_WORD_WIDTH 25u
#define GLJ_CH_CODE_WORD_MASK  0x01FFFFFFu

// CH_CODE
#define GLJ_CH_CODE_DEGREE_LSB    0u
#define GLJ_CH_CODE_DEGREE_WIDTH  5u
#define GLJ_CH_CODE_DEGREE_MASK   0x0000001Fu
#define GLJ_CH_CODE_SPACING_LSB   8u
#define GLJ_CH_CODE_SPACING_WIDTH 6u
#define GLJ_CH_CODE_SPACING_MASK  0x00003F00u

// CH_PERIOD and CH_START_FRAC
#define GLJ_CH_PERIOD_MIN        2u
#define GLJ_CH_START_FRAC_LSB    0u
#define GLJ_CH_START_FRAC_WIDTH  16u
#define GLJ_CH_START_FRAC_MASK   0x0000FFFFu

// CH_AGC_GAIN and CH_AGC_COUNTS
#define GLJ_CH_AGC_GAIN_VALUE_LSB        0u
#define GLJ_CH_AGC_GAIN_VALUE_WIDTH      16u
#define GLJ_CH_AGC_GAIN_VALUE_MASK       0x0000FFFFu
#define GLJ_CH_AGC_GAIN_J_SAT_BIT        16u
#define GLJ_CH_AGC_GAIN_J_SAT_MASK       0x00010000u
#define GLJ_CH_AGC_COUNTS_LATE_LSB       0u
#define GLJ_CH_AGC_COUNTS_LATE_WIDTH     16u
#define GLJ_CH_AGC_COUNTS_LATE_MASK      0x0000FFFFu
#define GLJ_CH_AGC_COUNTS_REPLACED_LSB   16u
#define GLJ_CH_AGC_COUNTS_REPLACED_WIDTH 16u
#define GLJ_CH_AGC_COUNTS_REPLACED_MASK  0xFFFF0000u

// CH_ACQ_WINDOW
#define GLJ_CH_ACQ_WINDOW_LSB   0u
#define GLJ_CH_ACQ_WINDOW_WIDTH 13u
#define GLJ_CH_ACQ_WINDOW_MASK  0x00001FFFu
#define GLJ_CH_ACQ_WINDOW_MIN   1u
#define GLJ_CH_ACQ_WINDOW_MAX   4096u

// ============================================================================
// Channel states (CH_STATUS.STATE)
// ============================================================================

#define GLJ_STATE_IDLE     0u
#define GLJ_STATE_STARTING 1u
#define GLJ_STATE_ACQUIRE  2u
#define GLJ_STATE_PULLIN   3u
#define GLJ_STATE_TRACK    4u
#define GLJ_STATE_LOST     5u

// ============================================================================
// Interrupt causes (IRQ_STATUS, IRQ_ENABLE and IRQ_RAW)
// ============================================================================

#define GLJ_IRQ_START_REFUSED_BIT    0u
#define GLJ_IRQ_START_REFUSED_MASK   0x00000001u
#define GLJ_IRQ_LOCK_LOST_BIT        1u
#define GLJ_IRQ_LOCK_LOST_MASK       0x00000002u
#define GLJ_IRQ_REC_DROPPED_BIT      2u
#define GLJ_IRQ_REC_DROPPED_MASK     0x00000004u
#define GLJ_IRQ_GAIN_LATE_BIT        3u
#define GLJ_IRQ_GAIN_LATE_MASK       0x00000008u
#define GLJ_IRQ_SATURATION_BIT       4u
#define GLJ_IRQ_SATURATION_MASK      0x00000010u
#define GLJ_IRQ_ACQ_DONE_BIT         5u
#define GLJ_IRQ_ACQ_DONE_MASK        0x00000020u
#define GLJ_IRQ_ACQ_FAILED_BIT       6u
#define GLJ_IRQ_ACQ_FAILED_MASK      0x00000040u
#define GLJ_IRQ_CAPTURE_ABORTED_BIT  7u
#define GLJ_IRQ_CAPTURE_ABORTED_MASK 0x00000080u

#define GLJ_IRQ_LSB   0u
#define GLJ_IRQ_WIDTH 8u
#define GLJ_IRQ_MASK  0x000000FFu

#endif
