/* looper-CR register map: byte offsets from the block's APB base, fields and reset values */

#ifndef LCR_REGS_H
#define LCR_REGS_H

#include <stdint.h>

/* release of the block that this map describes */
#define LCR_RELEASE_MAJOR 1u
#define LCR_RELEASE_MINOR 0u

#define LCR_ID_VALUE 0x4C435201u

/* register offsets */
#define LCR_REG_ID 0x000u
#define LCR_REG_CTRL 0x004u
#define LCR_REG_CMD 0x008u
#define LCR_REG_STATUS 0x00Cu
#define LCR_REG_INT_STATUS 0x010u
#define LCR_REG_INT_ENABLE 0x014u

#define LCR_REG_LOOP_CFG 0x020u
#define LCR_REG_KP_ACQ 0x024u
#define LCR_REG_KI_ACQ 0x028u
#define LCR_REG_KP_TRK 0x02Cu
#define LCR_REG_KI_TRK 0x030u
#define LCR_REG_COMP 0x034u
#define LCR_REG_GEAR_DWELL 0x038u
#define LCR_REG_ACQ_TIMEOUT 0x03Cu
#define LCR_REG_UNLOCK_N 0x040u
#define LCR_REG_AGC_TARGET 0x044u
#define LCR_REG_AGC_LOOP 0x048u
#define LCR_REG_LOCK_CFG 0x04Cu
#define LCR_REG_DECIDE_CFG 0x050u
#define LCR_REG_FADE_CFG 0x054u
#define LCR_REG_FADE_EXIT 0x058u
#define LCR_REG_HOLD_CFG 0x05Cu
#define LCR_REG_FLL_CFG 0x060u
#define LCR_REG_FLL_THRESH 0x064u
#define LCR_REG_FREQ_CLAMP 0x068u

#define LCR_REG_DQ_START_LO 0x080u
#define LCR_REG_DQ_START_HI 0x084u
#define LCR_REG_DQ_FREQ 0x088u
#define LCR_REG_DQ_RATE 0x08Cu

#define LCR_REG_CNT_MISSING 0x0C0u
#define LCR_REG_CNT_DROPPED 0x0C4u
#define LCR_REG_CNT_SLIP_POS 0x0C8u
#define LCR_REG_CNT_SLIP_NEG 0x0CCu
#define LCR_REG_CNT_LOCK_LOSS 0x0D0u
#define LCR_REG_CNT_FADE 0x0D4u
#define LCR_REG_CNT_LATE 0x0D8u

#define LCR_REG_BLK_LO 0x0E0u
#define LCR_REG_BLK_HI 0x0E4u
#define LCR_REG_PPS_LO 0x0E8u
#define LCR_REG_PPS_HI 0x0ECu

#define LCR_REG_OBS_FREQ 0x100u
#define LCR_REG_OBS_NU 0x104u
#define LCR_REG_OBS_FFLL 0x108u
#define LCR_REG_OBS_FEPH 0x10Cu
#define LCR_REG_OBS_GAIN 0x110u
#define LCR_REG_OBS_PHASE 0x114u

/* shadow registers, applied by CMD.COMMIT */
#define LCR_SHADOW_FIRST LCR_REG_LOOP_CFG
#define LCR_SHADOW_LAST LCR_REG_FREQ_CLAMP

/* reset values */
#define LCR_ID_RESET LCR_ID_VALUE
#define LCR_CTRL_RESET 0x00000000u
#define LCR_STATUS_RESET 0x00000000u
#define LCR_INT_STATUS_RESET 0x00000000u
#define LCR_INT_ENABLE_RESET 0x00000000u
#define LCR_LOOP_CFG_RESET 0x00000000u
#define LCR_KP_ACQ_RESET 0x000E0A0Au
#define LCR_KI_ACQ_RESET 0x00140DB5u
#define LCR_KP_TRK_RESET 0x000D0A0Au
#define LCR_KI_TRK_RESET 0x00120DB5u
#define LCR_COMP_RESET 0x00000099u
#define LCR_GEAR_DWELL_RESET 0x00000400u
#define LCR_ACQ_TIMEOUT_RESET 0x00000000u
#define LCR_UNLOCK_N_RESET 0x00000100u
/* AGC_TARGET resets to 64 (12 + log2 N) for N lanes: 0x440 at 32 as here, 0x3C0 at 8 */
#define LCR_AGC_TARGET_RESET 0x00000440u
#define LCR_AGC_LOOP_RESET 0x00403062u
/* LOCK_CFG resets with SLIP_SH 3 + log2 (32 / N) for N lanes: 0x00408038 at 32 as here,
   0x00408048 at 16, 0x00408058 at 8 */
#define LCR_LOCK_CFG_RESET 0x00408038u
#define LCR_DECIDE_CFG_RESET 0x00000080u
#define LCR_FADE_CFG_RESET 0x00F31555u
#define LCR_FADE_EXIT_RESET 0x01000010u
#define LCR_HOLD_CFG_RESET 0x00100000u
#define LCR_FLL_CFG_RESET 0x004021ECu
#define LCR_FLL_THRESH_RESET 0x00155555u
#define LCR_FREQ_CLAMP_RESET 0x21555555u
#define LCR_DQ_RESET 0x00000000u
#define LCR_CNT_RESET 0x00000000u
#define LCR_BLK_RESET 0x00000000u
#define LCR_PPS_RESET 0x00000000u
#define LCR_OBS_RESET 0x00000000u

/* CTRL */
#define LCR_CTRL_ENABLE_POS 0u
#define LCR_CTRL_ENABLE_WIDTH 1u
#define LCR_CTRL_ENABLE_MASK 0x00000001u

/* CMD, each bit acts when written with 1 */
#define LCR_CMD_COMMIT_POS 0u
#define LCR_CMD_COMMIT_WIDTH 1u
#define LCR_CMD_COMMIT_MASK 0x00000001u
#define LCR_CMD_REACQUIRE_POS 1u
#define LCR_CMD_REACQUIRE_WIDTH 1u
#define LCR_CMD_REACQUIRE_MASK 0x00000002u
#define LCR_CMD_DQ_PUSH_POS 2u
#define LCR_CMD_DQ_PUSH_WIDTH 1u
#define LCR_CMD_DQ_PUSH_MASK 0x00000004u
#define LCR_CMD_DQ_FLUSH_POS 3u
#define LCR_CMD_DQ_FLUSH_WIDTH 1u
#define LCR_CMD_DQ_FLUSH_MASK 0x00000008u
#define LCR_CMD_OVF_CLEAR_POS 4u
#define LCR_CMD_OVF_CLEAR_WIDTH 1u
#define LCR_CMD_OVF_CLEAR_MASK 0x00000010u
#define LCR_CMD_ERR_CLEAR_POS 5u
#define LCR_CMD_ERR_CLEAR_WIDTH 1u
#define LCR_CMD_ERR_CLEAR_MASK 0x00000020u
#define LCR_CMD_CNT_CLEAR_POS 6u
#define LCR_CMD_CNT_CLEAR_WIDTH 1u
#define LCR_CMD_CNT_CLEAR_MASK 0x00000040u

/* STATUS */
#define LCR_STATUS_STATE_POS 0u
#define LCR_STATUS_STATE_WIDTH 3u
#define LCR_STATUS_STATE_MASK 0x00000007u
#define LCR_STATUS_LOCKED_POS 3u
#define LCR_STATUS_LOCKED_WIDTH 1u
#define LCR_STATUS_LOCKED_MASK 0x00000008u
#define LCR_STATUS_GEAR_TRK_POS 4u
#define LCR_STATUS_GEAR_TRK_WIDTH 1u
#define LCR_STATUS_GEAR_TRK_MASK 0x00000010u
#define LCR_STATUS_AGC_SETTLED_POS 5u
#define LCR_STATUS_AGC_SETTLED_WIDTH 1u
#define LCR_STATUS_AGC_SETTLED_MASK 0x00000020u
#define LCR_STATUS_COMMIT_BUSY_POS 6u
#define LCR_STATUS_COMMIT_BUSY_WIDTH 1u
#define LCR_STATUS_COMMIT_BUSY_MASK 0x00000040u
#define LCR_STATUS_RUNNING_POS 7u
#define LCR_STATUS_RUNNING_WIDTH 1u
#define LCR_STATUS_RUNNING_MASK 0x00000080u
#define LCR_STATUS_OVERFLOW_POS 8u
#define LCR_STATUS_OVERFLOW_WIDTH 1u
#define LCR_STATUS_OVERFLOW_MASK 0x00000100u
#define LCR_STATUS_HOLDOVER_POS 9u
#define LCR_STATUS_HOLDOVER_WIDTH 1u
#define LCR_STATUS_HOLDOVER_MASK 0x00000200u
#define LCR_STATUS_FADE_POS 10u
#define LCR_STATUS_FADE_WIDTH 1u
#define LCR_STATUS_FADE_MASK 0x00000400u
#define LCR_STATUS_STALE_POS 11u
#define LCR_STATUS_STALE_WIDTH 1u
#define LCR_STATUS_STALE_MASK 0x00000800u
#define LCR_STATUS_DQ_FULL_POS 12u
#define LCR_STATUS_DQ_FULL_WIDTH 1u
#define LCR_STATUS_DQ_FULL_MASK 0x00001000u
#define LCR_STATUS_DQ_EMPTY_POS 13u
#define LCR_STATUS_DQ_EMPTY_WIDTH 1u
#define LCR_STATUS_DQ_EMPTY_MASK 0x00002000u
#define LCR_STATUS_DQ_COUNT_POS 14u
#define LCR_STATUS_DQ_COUNT_WIDTH 4u
#define LCR_STATUS_DQ_COUNT_MASK 0x0003C000u
#define LCR_STATUS_DQ_ERROR_POS 18u
#define LCR_STATUS_DQ_ERROR_WIDTH 1u
#define LCR_STATUS_DQ_ERROR_MASK 0x00040000u

/* sequencer states in STATUS.STATE */
#define LCR_STATE_IDLE 0u
#define LCR_STATE_AGC 1u
#define LCR_STATE_FLL 2u
#define LCR_STATE_PLL_ACQ 3u
#define LCR_STATE_TRACK 4u
#define LCR_STATE_HOLDOVER 5u

/* INT_STATUS and INT_ENABLE */
#define LCR_INT_LOCK_GAINED_POS 0u
#define LCR_INT_LOCK_GAINED_MASK 0x00000001u
#define LCR_INT_LOCK_LOST_POS 1u
#define LCR_INT_LOCK_LOST_MASK 0x00000002u
#define LCR_INT_FADE_START_POS 2u
#define LCR_INT_FADE_START_MASK 0x00000004u
#define LCR_INT_FADE_END_POS 3u
#define LCR_INT_FADE_END_MASK 0x00000008u
#define LCR_INT_MISSING_POS 4u
#define LCR_INT_MISSING_MASK 0x00000010u
#define LCR_INT_OVERFLOW_POS 5u
#define LCR_INT_OVERFLOW_MASK 0x00000020u
#define LCR_INT_DQ_EVENT_POS 6u
#define LCR_INT_DQ_EVENT_MASK 0x00000040u
#define LCR_INT_PPS_POS 7u
#define LCR_INT_PPS_MASK 0x00000080u
#define LCR_INT_COMMIT_DONE_POS 8u
#define LCR_INT_COMMIT_DONE_MASK 0x00000100u
#define LCR_INT_SLIP_POS 9u
#define LCR_INT_SLIP_MASK 0x00000200u
#define LCR_INT_ALL_MASK 0x000003FFu

/* LOOP_CFG */
#define LCR_LOOP_CFG_DET_LINEAR_POS 0u
#define LCR_LOOP_CFG_DET_LINEAR_WIDTH 1u
#define LCR_LOOP_CFG_DET_LINEAR_MASK 0x00000001u
#define LCR_LOOP_CFG_FLL_DISABLE_POS 1u
#define LCR_LOOP_CFG_FLL_DISABLE_WIDTH 1u
#define LCR_LOOP_CFG_FLL_DISABLE_MASK 0x00000002u
#define LCR_LOOP_CFG_GEAR_POS 2u
#define LCR_LOOP_CFG_GEAR_WIDTH 2u
#define LCR_LOOP_CFG_GEAR_MASK 0x0000000Cu

#define LCR_GEAR_AUTO 0u
#define LCR_GEAR_FORCE_ACQ 1u
#define LCR_GEAR_FORCE_TRK 2u

/* KP_ACQ, KI_ACQ, KP_TRK and KI_TRK */
#define LCR_K_MANT_POS 0u
#define LCR_K_MANT_WIDTH 12u
#define LCR_K_MANT_MASK 0x00000FFFu
#define LCR_K_EXP_POS 16u
#define LCR_K_EXP_WIDTH 5u
#define LCR_K_EXP_MASK 0x001F0000u

/* COMP */
#define LCR_COMP_M_POS 0u
#define LCR_COMP_M_WIDTH 10u
#define LCR_COMP_M_MASK 0x000003FFu

/* GEAR_DWELL, ACQ_TIMEOUT, UNLOCK_N and AGC_TARGET */
#define LCR_GEAR_DWELL_POS 0u
#define LCR_GEAR_DWELL_WIDTH 16u
#define LCR_GEAR_DWELL_MASK 0x0000FFFFu
#define LCR_ACQ_TIMEOUT_POS 0u
#define LCR_ACQ_TIMEOUT_WIDTH 24u
#define LCR_ACQ_TIMEOUT_MASK 0x00FFFFFFu
#define LCR_UNLOCK_N_POS 0u
#define LCR_UNLOCK_N_WIDTH 16u
#define LCR_UNLOCK_N_MASK 0x0000FFFFu
#define LCR_AGC_TARGET_POS 0u
#define LCR_AGC_TARGET_WIDTH 12u
#define LCR_AGC_TARGET_MASK 0x00000FFFu

/* AGC_LOOP */
#define LCR_AGC_LOOP_MU_ACQ_POS 0u
#define LCR_AGC_LOOP_MU_ACQ_WIDTH 4u
#define LCR_AGC_LOOP_MU_ACQ_MASK 0x0000000Fu
#define LCR_AGC_LOOP_MU_TRK_POS 4u
#define LCR_AGC_LOOP_MU_TRK_WIDTH 4u
#define LCR_AGC_LOOP_MU_TRK_MASK 0x000000F0u
#define LCR_AGC_LOOP_TOL_POS 8u
#define LCR_AGC_LOOP_TOL_WIDTH 8u
#define LCR_AGC_LOOP_TOL_MASK 0x0000FF00u
#define LCR_AGC_LOOP_SETTLE_N_POS 16u
#define LCR_AGC_LOOP_SETTLE_N_WIDTH 16u
#define LCR_AGC_LOOP_SETTLE_N_MASK 0xFFFF0000u

/* LOCK_CFG */
#define LCR_LOCK_CFG_LOCK_SH_POS 0u
#define LCR_LOCK_CFG_LOCK_SH_WIDTH 4u
#define LCR_LOCK_CFG_LOCK_SH_MASK 0x0000000Fu
#define LCR_LOCK_CFG_SLIP_SH_POS 4u
#define LCR_LOCK_CFG_SLIP_SH_WIDTH 4u
#define LCR_LOCK_CFG_SLIP_SH_MASK 0x000000F0u
#define LCR_LOCK_CFG_LOCK_ON_POS 8u
#define LCR_LOCK_CFG_LOCK_ON_WIDTH 8u
#define LCR_LOCK_CFG_LOCK_ON_MASK 0x0000FF00u
#define LCR_LOCK_CFG_LOCK_OFF_POS 16u
#define LCR_LOCK_CFG_LOCK_OFF_WIDTH 8u
#define LCR_LOCK_CFG_LOCK_OFF_MASK 0x00FF0000u

/* DECIDE_CFG */
#define LCR_DECIDE_CFG_SOFT_SCALE_POS 0u
#define LCR_DECIDE_CFG_SOFT_SCALE_WIDTH 8u
#define LCR_DECIDE_CFG_SOFT_SCALE_MASK 0x000000FFu
#define LCR_DECIDE_CFG_ERASE_THR_POS 8u
#define LCR_DECIDE_CFG_ERASE_THR_WIDTH 4u
#define LCR_DECIDE_CFG_ERASE_THR_MASK 0x00000F00u

/* FADE_CFG, DEPTH and HYST in AGC_TARGET units (6 fraction bits of log2 power) */
#define LCR_FADE_CFG_DEPTH_POS 0u
#define LCR_FADE_CFG_DEPTH_WIDTH 8u
#define LCR_FADE_CFG_DEPTH_MASK 0x000000FFu
#define LCR_FADE_CFG_HYST_POS 8u
#define LCR_FADE_CFG_HYST_WIDTH 8u
#define LCR_FADE_CFG_HYST_MASK 0x0000FF00u
#define LCR_FADE_CFG_AVG_SH_POS 16u
#define LCR_FADE_CFG_AVG_SH_WIDTH 4u
#define LCR_FADE_CFG_AVG_SH_MASK 0x000F0000u
#define LCR_FADE_CFG_REF_SH_POS 20u
#define LCR_FADE_CFG_REF_SH_WIDTH 4u
#define LCR_FADE_CFG_REF_SH_MASK 0x00F00000u

/* FADE_EXIT and HOLD_CFG */
#define LCR_FADE_EXIT_EXIT_N_POS 0u
#define LCR_FADE_EXIT_EXIT_N_WIDTH 16u
#define LCR_FADE_EXIT_EXIT_N_MASK 0x0000FFFFu
#define LCR_FADE_EXIT_GRACE_POS 16u
#define LCR_FADE_EXIT_GRACE_WIDTH 16u
#define LCR_FADE_EXIT_GRACE_MASK 0xFFFF0000u
#define LCR_HOLD_CFG_HOLD_LIMIT_POS 0u
#define LCR_HOLD_CFG_HOLD_LIMIT_WIDTH 24u
#define LCR_HOLD_CFG_HOLD_LIMIT_MASK 0x00FFFFFFu

/* FLL_CFG, windows of 2^WIN symbols */
#define LCR_FLL_CFG_WIN_FIRST_POS 0u
#define LCR_FLL_CFG_WIN_FIRST_WIDTH 4u
#define LCR_FLL_CFG_WIN_FIRST_MASK 0x0000000Fu
#define LCR_FLL_CFG_WIN_POS 4u
#define LCR_FLL_CFG_WIN_WIDTH 4u
#define LCR_FLL_CFG_WIN_MASK 0x000000F0u
#define LCR_FLL_CFG_GAIN_SH_POS 8u
#define LCR_FLL_CFG_GAIN_SH_WIDTH 4u
#define LCR_FLL_CFG_GAIN_SH_MASK 0x00000F00u
#define LCR_FLL_CFG_HANDOFF_N_POS 12u
#define LCR_FLL_CFG_HANDOFF_N_WIDTH 4u
#define LCR_FLL_CFG_HANDOFF_N_MASK 0x0000F000u
#define LCR_FLL_CFG_GATE_POS 16u
#define LCR_FLL_CFG_GATE_WIDTH 8u
#define LCR_FLL_CFG_GATE_MASK 0x00FF0000u

/* BLK_HI, PPS_HI, DQ_START_HI and OBS_GAIN */
#define LCR_HI_VALUE_POS 0u
#define LCR_HI_VALUE_WIDTH 16u
#define LCR_HI_VALUE_MASK 0x0000FFFFu
#define LCR_OBS_GAIN_POS 0u
#define LCR_OBS_GAIN_WIDTH 16u
#define LCR_OBS_GAIN_MASK 0x0000FFFFu

/* fixed-point scales of the observation registers */
#define LCR_OBS_FREQ_FRAC_BITS 32u
#define LCR_OBS_NU_FRAC_BITS 32u
#define LCR_OBS_GAIN_FRAC_BITS 12u
#define LCR_OBS_PHASE_FRAC_BITS 32u
#define LCR_OBS_FFLL_FRAC_BITS 32u
#define LCR_OBS_FEPH_FRAC_BITS 32u
#define LCR_DQ_FREQ_FRAC_BITS 32u
#define LCR_DQ_RATE_FRAC_BITS 52u
#define LCR_AGC_TARGET_FRAC_BITS 6u

#define LCR_COUNTER_MAX 0xFFFFFFFFu

static inline uint32_t lcr_field_get(uint32_t value, uint32_t mask, unsigned pos)
{
    return (value & mask) >> pos;
}

static inline uint32_t lcr_field_set(uint32_t value, uint32_t mask, unsigned pos, uint32_t field)
{
    return (value & ~mask) | ((field << pos) & mask);
}

static inline uint32_t lcr_gain_pack(uint32_t mant, uint32_t exp)
{
    return ((mant << LCR_K_MANT_POS) & LCR_K_MANT_MASK) | ((exp << LCR_K_EXP_POS) & LCR_K_EXP_MASK);
}

static inline uint32_t lcr_agc_loop_pack(uint32_t mu_acq, uint32_t mu_trk, uint32_t tol, uint32_t settle_n)
{
    return ((mu_acq << LCR_AGC_LOOP_MU_ACQ_POS) & LCR_AGC_LOOP_MU_ACQ_MASK) |
           ((mu_trk << LCR_AGC_LOOP_MU_TRK_POS) & LCR_AGC_LOOP_MU_TRK_MASK) |
           ((tol << LCR_AGC_LOOP_TOL_POS) & LCR_AGC_LOOP_TOL_MASK) |
           ((settle_n << LCR_AGC_LOOP_SETTLE_N_POS) & LCR_AGC_LOOP_SETTLE_N_MASK);
}

static inline uint32_t lcr_lock_cfg_pack(uint32_t lock_sh, uint32_t slip_sh, uint32_t lock_on, uint32_t lock_off)
{
    return ((lock_sh << LCR_LOCK_CFG_LOCK_SH_POS) & LCR_LOCK_CFG_LOCK_SH_MASK) |
           ((slip_sh << LCR_LOCK_CFG_SLIP_SH_POS) & LCR_LOCK_CFG_SLIP_SH_MASK) |
           ((lock_on << LCR_LOCK_CFG_LOCK_ON_POS) & LCR_LOCK_CFG_LOCK_ON_MASK) |
           ((lock_off << LCR_LOCK_CFG_LOCK_OFF_POS) & LCR_LOCK_CFG_LOCK_OFF_MASK);
}

static inline uint32_t lcr_decide_cfg_pack(uint32_t soft_scale, uint32_t erase_thr)
{
    return ((soft_scale << LCR_DECIDE_CFG_SOFT_SCALE_POS) & LCR_DECIDE_CFG_SOFT_SCALE_MASK) |
           ((erase_thr << LCR_DECIDE_CFG_ERASE_THR_POS) & LCR_DECIDE_CFG_ERASE_THR_MASK);
}

static inline uint32_t lcr_fll_cfg_pack(uint32_t win_first, uint32_t win, uint32_t gain_sh, uint32_t handoff_n,
                                        uint32_t gate)
{
    return ((win_first << LCR_FLL_CFG_WIN_FIRST_POS) & LCR_FLL_CFG_WIN_FIRST_MASK) |
           ((win << LCR_FLL_CFG_WIN_POS) & LCR_FLL_CFG_WIN_MASK) |
           ((gain_sh << LCR_FLL_CFG_GAIN_SH_POS) & LCR_FLL_CFG_GAIN_SH_MASK) |
           ((handoff_n << LCR_FLL_CFG_HANDOFF_N_POS) & LCR_FLL_CFG_HANDOFF_N_MASK) |
           ((gate << LCR_FLL_CFG_GATE_POS) & LCR_FLL_CFG_GATE_MASK);
}

static inline uint32_t lcr_fade_cfg_pack(uint32_t depth, uint32_t hyst, uint32_t avg_sh, uint32_t ref_sh)
{
    return ((depth << LCR_FADE_CFG_DEPTH_POS) & LCR_FADE_CFG_DEPTH_MASK) |
           ((hyst << LCR_FADE_CFG_HYST_POS) & LCR_FADE_CFG_HYST_MASK) |
           ((avg_sh << LCR_FADE_CFG_AVG_SH_POS) & LCR_FADE_CFG_AVG_SH_MASK) |
           ((ref_sh << LCR_FADE_CFG_REF_SH_POS) & LCR_FADE_CFG_REF_SH_MASK);
}

static inline uint32_t lcr_fade_exit_pack(uint32_t exit_n, uint32_t grace)
{
    return ((exit_n << LCR_FADE_EXIT_EXIT_N_POS) & LCR_FADE_EXIT_EXIT_N_MASK) |
           ((grace << LCR_FADE_EXIT_GRACE_POS) & LCR_FADE_EXIT_GRACE_MASK);
}

static inline uint32_t lcr_status_state(uint32_t status)
{
    return lcr_field_get(status, LCR_STATUS_STATE_MASK, LCR_STATUS_STATE_POS);
}

static inline int lcr_is_shadow(uint32_t offset)
{
    return offset >= LCR_SHADOW_FIRST && offset <= LCR_SHADOW_LAST;
}

/* memory-mapped access, base is the block's APB base address */
static inline uint32_t lcr_read(uintptr_t base, uint32_t offset)
{
    return *(volatile const uint32_t *)(base + offset);
}

static inline void lcr_write(uintptr_t base, uint32_t offset, uint32_t value)
{
    *(volatile uint32_t *)(base + offset) = value;
}

/* The LO read latches the upper half, so LO must be read first. */
static inline uint64_t lcr_read48(uintptr_t base, uint32_t lo_offset)
{
    uint64_t low = lcr_read(base, lo_offset);
    uint64_t high = lcr_read(base, lo_offset + 4u) & LCR_HI_VALUE_MASK;
    return (high << 32) | low;
}

static inline uint64_t lcr_block_count(uintptr_t base)
{
    return lcr_read48(base, LCR_REG_BLK_LO);
}

static inline uint64_t lcr_pps_capture(uintptr_t base)
{
    return lcr_read48(base, LCR_REG_PPS_LO);
}

/* Stages one Doppler segment and pushes it, or returns -1 without a push while the queue
   is full. Only firmware fills the queue, so DQ_FULL cannot rise between the check and the
   push. */
static inline int lcr_dq_push(uintptr_t base, uint64_t start, uint32_t freq, int32_t rate)
{
    if (lcr_read(base, LCR_REG_STATUS) & LCR_STATUS_DQ_FULL_MASK)
        return -1;
    lcr_write(base, LCR_REG_DQ_START_LO, (uint32_t)start);
    lcr_write(base, LCR_REG_DQ_START_HI, (uint32_t)(start >> 32) & LCR_HI_VALUE_MASK);
    lcr_write(base, LCR_REG_DQ_FREQ, freq);
    lcr_write(base, LCR_REG_DQ_RATE, (uint32_t)rate);
    lcr_write(base, LCR_REG_CMD, LCR_CMD_DQ_PUSH_MASK);
    return 0;
}

#endif
