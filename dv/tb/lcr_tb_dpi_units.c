/* Model ids of the FLL, Doppler, fade and holdover boundary signals, in the order of lcr_tb_compare */
#include "lcr_fx.h"

static const int unit_ids[] = {
    LCR_FX_DOP_F_EPH,
    LCR_FX_DOP_APPLIED,
    LCR_FX_DOP_LATE,
    LCR_FX_DOP_COUNT,
    LCR_FX_DOP_FULL,
    LCR_FX_DOP_EMPTY,
    LCR_FX_FLL_F_FLL,
    LCR_FX_FLL_HANDOFF_REQ,
    LCR_FX_FLL_HANDOFF_STEP,
    LCR_FX_FLL_ESTIMATE,
    LCR_FX_FLL_UPDATE,
    LCR_FX_PLL_HANDOFF_ACK,
    LCR_FX_PLL_HOLD,
    LCR_FX_PLL_STALE,
    LCR_FX_PLL_AGC_RESTART,
    LCR_FX_PLL_FLL_RESTART,
    LCR_FX_AGC_FADE,
    LCR_FX_AGC_FADE_START,
    LCR_FX_AGC_FADE_END,
};

int lcr_tb_model_unit_count(void)
{
    return (int)(sizeof(unit_ids) / sizeof(unit_ids[0]));
}

int lcr_tb_model_unit_id(int k)
{
    return k >= 0 && k < lcr_tb_model_unit_count() ? unit_ids[k] : -1;
}
