/* looper-FE register map: byte offsets from the block's APB base, fields and reset values */

#ifndef LFE_REGS_H
#define LFE_REGS_H

#include <stdint.h>

#define LFE_ID_VALUE 0x4C464501u
#define LFE_APB_ADDR_WIDTH 12u

/* register offsets */
#define LFE_REG_ID 0x000u
#define LFE_REG_CTRL 0x004u
#define LFE_REG_CMD 0x008u
#define LFE_REG_STATUS 0x00Cu
#define LFE_REG_INT_STATUS 0x010u
#define LFE_REG_INT_ENABLE 0x014u

#define LFE_REG_MODE_CFG 0x020u
#define LFE_REG_TKP_ACQ 0x024u
#define LFE_REG_TKI_ACQ 0x028u
#define LFE_REG_TKP_TRK 0x02Cu
#define LFE_REG_TKI_TRK 0x030u
#define LFE_REG_TLOCK_CFG 0x034u
#define LFE_REG_TDWELL 0x038u
#define LFE_REG_LEVEL_CFG 0x03Cu
#define LFE_REG_FADE_CFG 0x040u
#define LFE_REG_HOLD_CFG 0x044u
#define LFE_REG_DESKEW 0x048u
#define LFE_REG_DC_CFG 0x04Cu
#define LFE_REG_CMA_CFG 0x050u
#define LFE_REG_CONV_CFG 0x054u
#define LFE_REG_SING_CFG 0x058u

#define LFE_REG_TAP_A 0x060u
#define LFE_REG_TAP_B 0x064u
#define LFE_REG_TAP_C 0x068u
#define LFE_REG_TAP_D 0x06Cu

#define LFE_REG_CNT_MISSING 0x0C0u
#define LFE_REG_CNT_LOCK_LOSS 0x0C4u
#define LFE_REG_CNT_FADE 0x0C8u
#define LFE_REG_CNT_SINGULAR 0x0CCu
#define LFE_REG_CNT_CLIP_XI 0x0D0u
#define LFE_REG_CNT_CLIP_XQ 0x0D4u
#define LFE_REG_CNT_CLIP_YI 0x0D8u
#define LFE_REG_CNT_CLIP_YQ 0x0DCu
#define LFE_REG_CNT_SAT_X 0x0E0u
#define LFE_REG_CNT_SAT_Y 0x0E4u

#define LFE_REG_SNAP_TAP_A 0x100u
#define LFE_REG_SNAP_TAP_B 0x104u
#define LFE_REG_SNAP_TAP_C 0x108u
#define LFE_REG_SNAP_TAP_D 0x10Cu
#define LFE_REG_SNAP_CODE 0x110u
#define LFE_REG_SNAP_NU 0x114u

#define LFE_REG_OBS_LEVEL 0x120u
#define LFE_REG_OBS_DC 0x124u
#define LFE_REG_OBS_CODE 0x128u

/* shadow registers, applied by CMD.COMMIT; the tap shadows take writes only while the
   shadow MODE is FROZEN (or 3) and follow the live taps otherwise */
#define LFE_SHADOW_FIRST LFE_REG_MODE_CFG
#define LFE_SHADOW_LAST LFE_REG_TAP_D
#define LFE_TAP_FIRST LFE_REG_TAP_A
#define LFE_TAP_LAST LFE_REG_TAP_D

/* reset values */
#define LFE_ID_RESET LFE_ID_VALUE
#define LFE_CTRL_RESET 0x00000000u
#define LFE_STATUS_RESET 0x00000000u
#define LFE_INT_STATUS_RESET 0x00000000u
#define LFE_INT_ENABLE_RESET 0x00000000u
#define LFE_MODE_CFG_RESET 0x00000024u
#define LFE_TKP_ACQ_RESET 0x000D0EB5u
#define LFE_TKI_ACQ_RESET 0x00140A75u
#define LFE_TKP_TRK_RESET 0x00100EB5u
#define LFE_TKI_TRK_RESET 0x001A0A75u
#define LFE_TLOCK_CFG_RESET 0x0003040Du
#define LFE_TDWELL_RESET 0x04000200u
#define LFE_LEVEL_CFG_RESET 0x00401084u
#define LFE_FADE_CFG_RESET 0x10081555u
#define LFE_HOLD_CFG_RESET 0x00010000u
#define LFE_DESKEW_RESET 0x00000000u
#define LFE_DC_CFG_RESET 0x0000010Au
#define LFE_CMA_CFG_RESET 0x000850A7u
#define LFE_CONV_CFG_RESET 0x1020C090u
#define LFE_SING_CFG_RESET 0x00100040u
#define LFE_TAP_RESET 0x00000000u
#define LFE_CNT_RESET 0x00000000u
#define LFE_SNAP_RESET 0x00000000u

/* CTRL */
#define LFE_CTRL_ENABLE_POS 0u
#define LFE_CTRL_ENABLE_WIDTH 1u
#define LFE_CTRL_ENABLE_MASK 0x00000001u

/* CMD, each bit acts when written with 1 */
#define LFE_CMD_COMMIT_POS 0u
#define LFE_CMD_COMMIT_WIDTH 1u
#define LFE_CMD_COMMIT_MASK 0x00000001u
#define LFE_CMD_REACQUIRE_POS 1u
#define LFE_CMD_REACQUIRE_WIDTH 1u
#define LFE_CMD_REACQUIRE_MASK 0x00000002u
#define LFE_CMD_CNT_CLEAR_POS 2u
#define LFE_CMD_CNT_CLEAR_WIDTH 1u
#define LFE_CMD_CNT_CLEAR_MASK 0x00000004u
#define LFE_CMD_SNAPSHOT_POS 3u
#define LFE_CMD_SNAPSHOT_WIDTH 1u
#define LFE_CMD_SNAPSHOT_MASK 0x00000008u

/* STATUS */
#define LFE_STATUS_STATE_POS 0u
#define LFE_STATUS_STATE_WIDTH 3u
#define LFE_STATUS_STATE_MASK 0x00000007u
#define LFE_STATUS_T_LOCKED_POS 3u
#define LFE_STATUS_T_LOCKED_WIDTH 1u
#define LFE_STATUS_T_LOCKED_MASK 0x00000008u
#define LFE_STATUS_CONVERGED_POS 4u
#define LFE_STATUS_CONVERGED_WIDTH 1u
#define LFE_STATUS_CONVERGED_MASK 0x00000010u
#define LFE_STATUS_GATE_OPEN_POS 5u
#define LFE_STATUS_GATE_OPEN_WIDTH 1u
#define LFE_STATUS_GATE_OPEN_MASK 0x00000020u
#define LFE_STATUS_LEVEL_SETTLED_POS 6u
#define LFE_STATUS_LEVEL_SETTLED_WIDTH 1u
#define LFE_STATUS_LEVEL_SETTLED_MASK 0x00000040u
#define LFE_STATUS_FADE_POS 7u
#define LFE_STATUS_FADE_WIDTH 1u
#define LFE_STATUS_FADE_MASK 0x00000080u
#define LFE_STATUS_COMMIT_BUSY_POS 8u
#define LFE_STATUS_COMMIT_BUSY_WIDTH 1u
#define LFE_STATUS_COMMIT_BUSY_MASK 0x00000100u
#define LFE_STATUS_MODE_POS 9u
#define LFE_STATUS_MODE_WIDTH 2u
#define LFE_STATUS_MODE_MASK 0x00000600u
#define LFE_STATUS_GEAR_TRK_POS 11u
#define LFE_STATUS_GEAR_TRK_WIDTH 1u
#define LFE_STATUS_GEAR_TRK_MASK 0x00000800u
#define LFE_STATUS_RUNNING_POS 12u
#define LFE_STATUS_RUNNING_WIDTH 1u
#define LFE_STATUS_RUNNING_MASK 0x00001000u
#define LFE_STATUS_STALE_POS 13u
#define LFE_STATUS_STALE_WIDTH 1u
#define LFE_STATUS_STALE_MASK 0x00002000u

/* INT_STATUS and INT_ENABLE */
#define LFE_INT_LOCK_GAINED_POS 0u
#define LFE_INT_LOCK_GAINED_WIDTH 1u
#define LFE_INT_LOCK_GAINED_MASK 0x00000001u
#define LFE_INT_LOCK_LOST_POS 1u
#define LFE_INT_LOCK_LOST_WIDTH 1u
#define LFE_INT_LOCK_LOST_MASK 0x00000002u
#define LFE_INT_FADE_START_POS 2u
#define LFE_INT_FADE_START_WIDTH 1u
#define LFE_INT_FADE_START_MASK 0x00000004u
#define LFE_INT_FADE_END_POS 3u
#define LFE_INT_FADE_END_WIDTH 1u
#define LFE_INT_FADE_END_MASK 0x00000008u
#define LFE_INT_MISSING_POS 4u
#define LFE_INT_MISSING_WIDTH 1u
#define LFE_INT_MISSING_MASK 0x00000010u
#define LFE_INT_SINGULAR_POS 5u
#define LFE_INT_SINGULAR_WIDTH 1u
#define LFE_INT_SINGULAR_MASK 0x00000020u
#define LFE_INT_CONVERGED_POS 6u
#define LFE_INT_CONVERGED_WIDTH 1u
#define LFE_INT_CONVERGED_MASK 0x00000040u
#define LFE_INT_COMMIT_DONE_POS 7u
#define LFE_INT_COMMIT_DONE_WIDTH 1u
#define LFE_INT_COMMIT_DONE_MASK 0x00000080u
#define LFE_INT_HOLD_LIMIT_POS 8u
#define LFE_INT_HOLD_LIMIT_WIDTH 1u
#define LFE_INT_HOLD_LIMIT_MASK 0x00000100u

/* MODE_CFG */
#define LFE_MODE_POS 0u
#define LFE_MODE_WIDTH 2u
#define LFE_MODE_MASK 0x00000003u
#define LFE_MODE_GATE_POL_POS 2u
#define LFE_MODE_GATE_POL_WIDTH 1u
#define LFE_MODE_GATE_POL_MASK 0x00000004u
#define LFE_MODE_MAX_STEP_POS 4u
#define LFE_MODE_MAX_STEP_WIDTH 2u
#define LFE_MODE_MAX_STEP_MASK 0x00000030u
#define LFE_MODE_GEAR_POS 8u
#define LFE_MODE_GEAR_WIDTH 2u
#define LFE_MODE_GEAR_MASK 0x00000300u

/* TKP_ACQ, TKI_ACQ, TKP_TRK and TKI_TRK: gain MANT * 2^-EXP */
#define LFE_K_MANT_POS 0u
#define LFE_K_MANT_WIDTH 12u
#define LFE_K_MANT_MASK 0x00000FFFu
#define LFE_K_EXP_POS 16u
#define LFE_K_EXP_WIDTH 5u
#define LFE_K_EXP_MASK 0x001F0000u

/* TLOCK_CFG: averaging shift, on and off thresholds in 1/256 of the total power */
#define LFE_TLOCK_SH_POS 0u
#define LFE_TLOCK_SH_WIDTH 4u
#define LFE_TLOCK_SH_MASK 0x0000000Fu
#define LFE_TLOCK_ON_POS 8u
#define LFE_TLOCK_ON_WIDTH 8u
#define LFE_TLOCK_ON_MASK 0x0000FF00u
#define LFE_TLOCK_OFF_POS 16u
#define LFE_TLOCK_OFF_WIDTH 8u
#define LFE_TLOCK_OFF_MASK 0x00FF0000u

/* TDWELL, in blocks */
#define LFE_TDWELL_DWELL_POS 0u
#define LFE_TDWELL_DWELL_WIDTH 16u
#define LFE_TDWELL_DWELL_MASK 0x0000FFFFu
#define LFE_TDWELL_UNLOCK_POS 16u
#define LFE_TDWELL_UNLOCK_WIDTH 16u
#define LFE_TDWELL_UNLOCK_MASK 0xFFFF0000u

/* LEVEL_CFG, TOL in log2 units of 2^-6, SETTLE in blocks */
#define LFE_LEVEL_SH_FAST_POS 0u
#define LFE_LEVEL_SH_FAST_WIDTH 4u
#define LFE_LEVEL_SH_FAST_MASK 0x0000000Fu
#define LFE_LEVEL_SH_SLOW_POS 4u
#define LFE_LEVEL_SH_SLOW_WIDTH 4u
#define LFE_LEVEL_SH_SLOW_MASK 0x000000F0u
#define LFE_LEVEL_TOL_POS 8u
#define LFE_LEVEL_TOL_WIDTH 8u
#define LFE_LEVEL_TOL_MASK 0x0000FF00u
#define LFE_LEVEL_SETTLE_POS 16u
#define LFE_LEVEL_SETTLE_WIDTH 16u
#define LFE_LEVEL_SETTLE_MASK 0xFFFF0000u

/* FADE_CFG, DEPTH and HYST in log2 units of 2^-6, GRACE in blocks */
#define LFE_FADE_DEPTH_POS 0u
#define LFE_FADE_DEPTH_WIDTH 8u
#define LFE_FADE_DEPTH_MASK 0x000000FFu
#define LFE_FADE_HYST_POS 8u
#define LFE_FADE_HYST_WIDTH 8u
#define LFE_FADE_HYST_MASK 0x0000FF00u
#define LFE_FADE_REF_SH_POS 16u
#define LFE_FADE_REF_SH_WIDTH 4u
#define LFE_FADE_REF_SH_MASK 0x000F0000u
#define LFE_FADE_GRACE_POS 20u
#define LFE_FADE_GRACE_WIDTH 12u
#define LFE_FADE_GRACE_MASK 0xFFF00000u

/* HOLD_CFG, in blocks */
#define LFE_HOLD_LIMIT_POS 0u
#define LFE_HOLD_LIMIT_WIDTH 24u
#define LFE_HOLD_LIMIT_MASK 0x00FFFFFFu

/* DESKEW, samples of delay per converter */
#define LFE_DESKEW_XI_POS 0u
#define LFE_DESKEW_XI_WIDTH 3u
#define LFE_DESKEW_XI_MASK 0x00000007u
#define LFE_DESKEW_XQ_POS 4u
#define LFE_DESKEW_XQ_WIDTH 3u
#define LFE_DESKEW_XQ_MASK 0x00000070u
#define LFE_DESKEW_YI_POS 8u
#define LFE_DESKEW_YI_WIDTH 3u
#define LFE_DESKEW_YI_MASK 0x00000700u
#define LFE_DESKEW_YQ_POS 12u
#define LFE_DESKEW_YQ_WIDTH 3u
#define LFE_DESKEW_YQ_MASK 0x00007000u

/* DC_CFG */
#define LFE_DC_SH_POS 0u
#define LFE_DC_SH_WIDTH 4u
#define LFE_DC_SH_MASK 0x0000000Fu
#define LFE_DC_ENABLE_POS 8u
#define LFE_DC_ENABLE_WIDTH 1u
#define LFE_DC_ENABLE_MASK 0x00000100u

/* CMA_CFG: step exponents and averaging shifts */
#define LFE_CMA_MU_ACQ_POS 0u
#define LFE_CMA_MU_ACQ_WIDTH 4u
#define LFE_CMA_MU_ACQ_MASK 0x0000000Fu
#define LFE_CMA_MU_TRK_POS 4u
#define LFE_CMA_MU_TRK_WIDTH 4u
#define LFE_CMA_MU_TRK_MASK 0x000000F0u
#define LFE_CMA_MU_SEP_POS 8u
#define LFE_CMA_MU_SEP_WIDTH 4u
#define LFE_CMA_MU_SEP_MASK 0x00000F00u
#define LFE_CMA_SEP_SH_POS 12u
#define LFE_CMA_SEP_SH_WIDTH 4u
#define LFE_CMA_SEP_SH_MASK 0x0000F000u
#define LFE_CMA_CONV_SH_POS 16u
#define LFE_CMA_CONV_SH_WIDTH 4u
#define LFE_CMA_CONV_SH_MASK 0x000F0000u

/* CONV_CFG: dispersion thresholds in 1/256 of R^2, rho thresholds in 1/256 */
#define LFE_CONV_DISP_ON_POS 0u
#define LFE_CONV_DISP_ON_WIDTH 8u
#define LFE_CONV_DISP_ON_MASK 0x000000FFu
#define LFE_CONV_DISP_OFF_POS 8u
#define LFE_CONV_DISP_OFF_WIDTH 8u
#define LFE_CONV_DISP_OFF_MASK 0x0000FF00u
#define LFE_CONV_RHO_ON_POS 16u
#define LFE_CONV_RHO_ON_WIDTH 8u
#define LFE_CONV_RHO_ON_MASK 0x00FF0000u
#define LFE_CONV_RHO_OFF_POS 24u
#define LFE_CONV_RHO_OFF_WIDTH 8u
#define LFE_CONV_RHO_OFF_MASK 0xFF000000u

/* SING_CFG: fraction of the row power product in 1/256, blocks below it */
#define LFE_SING_FRAC_POS 0u
#define LFE_SING_FRAC_WIDTH 8u
#define LFE_SING_FRAC_MASK 0x000000FFu
#define LFE_SING_COUNT_POS 16u
#define LFE_SING_COUNT_WIDTH 16u
#define LFE_SING_COUNT_MASK 0xFFFF0000u

/* TAP_A to TAP_D and SNAP_TAP_A to SNAP_TAP_D, 12-bit two's complement, LSB 2^-9 */
#define LFE_TAP_I_POS 0u
#define LFE_TAP_I_WIDTH 12u
#define LFE_TAP_I_MASK 0x00000FFFu
#define LFE_TAP_Q_POS 16u
#define LFE_TAP_Q_WIDTH 12u
#define LFE_TAP_Q_MASK 0x0FFF0000u

/* OBS_LEVEL, OBS_CODE and SNAP_CODE */
#define LFE_OBS_LEVEL_POS 0u
#define LFE_OBS_LEVEL_WIDTH 12u
#define LFE_OBS_LEVEL_MASK 0x00000FFFu
#define LFE_OBS_CODE_POS 0u
#define LFE_OBS_CODE_WIDTH 7u
#define LFE_OBS_CODE_MASK 0x0000007Fu
#define LFE_SNAP_CODE_POS 0u
#define LFE_SNAP_CODE_WIDTH 7u
#define LFE_SNAP_CODE_MASK 0x0000007Fu

/* OBS_DC, the rounded DC estimate of each converter, 8-bit two's complement */
#define LFE_OBS_DC_XI_POS 0u
#define LFE_OBS_DC_XI_WIDTH 8u
#define LFE_OBS_DC_XI_MASK 0x000000FFu
#define LFE_OBS_DC_XQ_POS 8u
#define LFE_OBS_DC_XQ_WIDTH 8u
#define LFE_OBS_DC_XQ_MASK 0x0000FF00u
#define LFE_OBS_DC_YI_POS 16u
#define LFE_OBS_DC_YI_WIDTH 8u
#define LFE_OBS_DC_YI_MASK 0x00FF0000u
#define LFE_OBS_DC_YQ_POS 24u
#define LFE_OBS_DC_YQ_WIDTH 8u
#define LFE_OBS_DC_YQ_MASK 0xFF000000u
#define LFE_OBS_DC_WIDTH 8u

/* values of MODE_CFG.MODE, STATUS.MODE, MODE_CFG.GEAR and STATUS.STATE */
#define LFE_MODE_SINGLE 0u
#define LFE_MODE_DUAL 1u
#define LFE_MODE_FROZEN 2u

#define LFE_GEAR_AUTO 0u
#define LFE_GEAR_FORCE_ACQ 1u
#define LFE_GEAR_FORCE_TRK 2u

#define LFE_ST_IDLE 0u
#define LFE_ST_LEVEL 1u
#define LFE_ST_T_ACQ 2u
#define LFE_ST_T_TRACK 3u
#define LFE_ST_HOLDOVER 4u

#define LFE_INT_WIDTH 9u
#define LFE_INT_ALL_MASK 0x000001FFu

/* fixed-point scales */
#define LFE_TAP_FRAC_BITS 9u
#define LFE_NU_FRAC_BITS 28u
#define LFE_LOG_FRAC_BITS 6u
#define LFE_CODE_STEPS_PER_SYMBOL 256u

#define LFE_COUNTER_MAX 0xFFFFFFFFu

static inline uint32_t lfe_field_get(uint32_t value, uint32_t mask, unsigned pos)
{
    return (value & mask) >> pos;
}

static inline uint32_t lfe_field_set(uint32_t value, uint32_t mask, unsigned pos, uint32_t field)
{
    return (value & ~mask) | ((field << pos) & mask);
}

static inline uint32_t lfe_gain_pack(uint32_t mant, uint32_t exp)
{
    return ((mant << LFE_K_MANT_POS) & LFE_K_MANT_MASK) | ((exp << LFE_K_EXP_POS) & LFE_K_EXP_MASK);
}

static inline uint32_t lfe_mode_cfg_pack(uint32_t mode, uint32_t gate_pol, uint32_t max_step, uint32_t gear)
{
    return ((mode << LFE_MODE_POS) & LFE_MODE_MASK) | ((gate_pol << LFE_MODE_GATE_POL_POS) & LFE_MODE_GATE_POL_MASK) |
           ((max_step << LFE_MODE_MAX_STEP_POS) & LFE_MODE_MAX_STEP_MASK) |
           ((gear << LFE_MODE_GEAR_POS) & LFE_MODE_GEAR_MASK);
}

/* a complex tap of the butterfly, in units of 2^-9 */
static inline uint32_t lfe_tap_pack(int32_t tap_i, int32_t tap_q)
{
    return (((uint32_t)tap_i << LFE_TAP_I_POS) & LFE_TAP_I_MASK) | (((uint32_t)tap_q << LFE_TAP_Q_POS) & LFE_TAP_Q_MASK);
}

static inline int32_t lfe_tap_i(uint32_t value)
{
    int32_t field = (int32_t)lfe_field_get(value, LFE_TAP_I_MASK, LFE_TAP_I_POS);
    return field >= 2048 ? field - 4096 : field;
}

static inline int32_t lfe_tap_q(uint32_t value)
{
    int32_t field = (int32_t)lfe_field_get(value, LFE_TAP_Q_MASK, LFE_TAP_Q_POS);
    return field >= 2048 ? field - 4096 : field;
}

/* SNAP_NU in code steps per block */
static inline double lfe_nu_steps(uint32_t value)
{
    return (double)(int32_t)value / (double)(1u << LFE_NU_FRAC_BITS);
}

#endif
