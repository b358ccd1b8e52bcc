/* lcr_agc: gain application, block power and log-domain gain loop */
#include <math.h>
#include <string.h>

#include "lcr_fx_int.h"

int lcr_fx_gain_mant[64];
int lcr_fx_log2_frac[64];

void lcr_fx_agc_tables_init(void)
{
    for (int i = 0; i < 64; i++) {
        lcr_fx_gain_mant[i] = (int)lround(256.0 * pow(2.0, i / 64.0));
        lcr_fx_log2_frac[i] = (int)lround(64.0 * log2(1.0 + i / 64.0));
    }
}

static int agc_mant(int gain)
{
    return lcr_fx_gain_mant[(gain >> 6) & 63];
}

static int agc_shift(int gain)
{
    return 8 - (int)lcr_fx_asr(gain, 12);
}

int lcr_fx_agc_apply(int x, int gain)
{
    return (int)lcr_fx_sat(lcr_fx_rnd((int64_t)x * agc_mant(gain), agc_shift(gain)), 10);
}

int lcr_fx_agc_log2(int64_t power)
{
    int p = 63;
    int m;

    if (power <= 0)
        return 0;
    while (!((power >> p) & 1))
        p--;
    m = p >= 6 ? (int)((power >> (p - 6)) & 63) : (int)((power << (6 - p)) & 63);
    return 64 * p + lcr_fx_log2_frac[m];
}

int lcr_fx_agc_step(int gain, int64_t power, uint32_t agc_target, int mu, int *error)
{
    int64_t e = (int64_t)agc_target - lcr_fx_agc_log2(power) - lcr_fx_asr(gain, 5);

    if (error)
        *error = (int)e;
    return (int)lcr_fx_sat(gain + lcr_fx_asr(64 * e, mu), 16);
}

/* fade detector on the pre-gain log power of one slot */
void lcr_fx_fade_step(lcr_fx_agc_t *agc, const lcr_fx_agc_t *cur, int valid, int power_log2,
                     uint32_t fade_cfg, uint32_t exit_cfg, int take)
{
    int64_t depth = lcr_fx_field(fade_cfg, 0, 8);
    int64_t hyst = lcr_fx_field(fade_cfg, 8, 8);
    int avg_sh = (int)lcr_fx_field(fade_cfg, 16, 4);
    int ref_sh = (int)lcr_fx_field(fade_cfg, 20, 4);
    uint32_t exit_n = lcr_fx_field(exit_cfg, 0, 16);
    int64_t fa = cur->fade_avg;

    agc->fade_start = 0;
    agc->fade_end = 0;

    if (valid) {
        /* REF is held with 15 more fraction bits, and the compares use its integer part */
        int64_t ref = lcr_fx_asr(cur->fade_ref, LCR_FX_REF_FRAC);

        fa = lcr_fx_wrap(fa + lcr_fx_asr(16 * (int64_t)power_log2 - fa, avg_sh), LCR_FX_FADE_W);
        agc->fade_avg = fa;

        /* compares use the new FA against REF and the valid flag from before the edge */
        if (cur->ref_valid && !cur->fade) {
            if (fa < ref - 16 * depth) {
                agc->fade = 1;
                agc->fade_start = 1;
                agc->exit_count = 0;
            }
        } else if (cur->ref_valid) {
            uint32_t n = 0;
            if (fa > ref - 16 * (depth - hyst))
                n = cur->exit_count < 0xFFFFu ? cur->exit_count + 1u : cur->exit_count;
            agc->exit_count = n;
            if (n != 0 && n >= exit_n) {
                agc->fade = 0;
                agc->fade_end = 1;
                agc->exit_count = 0;
            }
        }
        if (!cur->fade)
            agc->fade_ref = lcr_fx_wrap(
                cur->fade_ref + lcr_fx_asr(fa * (1 << LCR_FX_REF_FRAC) - cur->fade_ref, ref_sh),
                LCR_FX_FADE_W + LCR_FX_REF_FRAC);
    }
    if (take) {
        agc->fade_ref = fa * (1 << LCR_FX_REF_FRAC);
        agc->ref_valid = 1;
    }
}

void lcr_fx_agc_reset(lcr_fx_agc_t *agc)
{
    memset(agc, 0, sizeof(*agc));
    memcpy(agc->s2.cfg.reg, lcr_fx_cfg_reset, sizeof(agc->s2.cfg.reg));
    agc->s3.cfg = agc->s2.cfg;
}

void lcr_fx_agc_clock(const lcr_fx_t *fx, lcr_fx_state_t *next)
{
    const lcr_fx_agc_t *cur = &fx->cur.agc;
    const lcr_fx_ingress_t *ing = &fx->cur.ing;
    lcr_fx_agc_t *agc = &next->agc;
    int lanes = fx->lanes;

    /* edge 2: mantissa products and lane squares */
    agc->s2 = ing->s1;
    agc->shift_s2 = agc_shift(cur->gain);
    for (int k = 0; k < lanes; k++) {
        int64_t xi = ing->in_i[k];
        int64_t xq = ing->in_q[k];
        agc->prod_i[k] = xi * agc_mant(cur->gain);
        agc->prod_q[k] = xq * agc_mant(cur->gain);
        agc->lane_power[k] = xi * xi + xq * xq;
    }

    /* edge 3: shift, saturate and block power */
    agc->s3 = cur->s2;
    agc->power = 0;
    for (int k = 0; k < lanes; k++) {
        agc->out_i[k] = (int)lcr_fx_sat(lcr_fx_rnd(cur->prod_i[k], cur->shift_s2), 10);
        agc->out_q[k] = (int)lcr_fx_sat(lcr_fx_rnd(cur->prod_q[k], cur->shift_s2), 10);
        agc->power += cur->lane_power[k];
    }

    /* edge 5: fade detector, on the registers of its edge-4 inputs */
    {
        int take = (cur->fade_settled_rise && !cur->ref_valid) || cur->fade_lock_gained;

        lcr_fx_fade_step(agc, cur, cur->fade_valid, cur->fade_log2, cur->fade_cfg,
                         cur->fade_exit_cfg, take);
        if (cur->fade_clear) {
            agc->ref_valid = 0;
            agc->fade = 0;
            agc->exit_count = 0;
            agc->fade_start = 0;
            agc->fade_end = 0;
        }
    }

    /* edge 4: gain loop and settled detector, and the fade detector's inputs */
    {
        const uint32_t *cfg = cur->s3.cfg.reg;
        uint32_t loop = cfg[LCR_FX_CFG_AGC_LOOP];
        int state = fx->cur.pll.state;
        int restart = fx->cur.pll.agc_restart;
        int mu = (int)lcr_fx_field(loop, state == LCR_FX_ST_TRACK ? 4 : 0, 4);
        uint32_t tol = lcr_fx_field(loop, 8, 8);
        uint32_t settle_n = lcr_fx_field(loop, 16, 16);
        uint32_t count = cur->settle_count;
        int valid = cur->s3.valid;

        if (valid && state != LCR_FX_ST_HOLDOVER) {
            int e;
            agc->gain = lcr_fx_agc_step(cur->gain, cur->power, cfg[LCR_FX_CFG_AGC_TARGET], mu, &e);
            if ((e < 0 ? -e : e) <= (int)tol)
                count = count < 0xFFFFu ? count + 1u : count;
            else
                count = 0;
        }
        if (state == LCR_FX_ST_IDLE || restart)
            count = 0;
        agc->settle_count = count;
        agc->settled = count >= settle_n;

        agc->fade_valid = valid;
        agc->fade_log2 = valid ? lcr_fx_agc_log2(cur->power) : 0;
        agc->fade_settled_rise = agc->settled && !cur->settled;
        agc->fade_lock_gained = fx->cur.dec.lock_gained;
        agc->fade_clear = state == LCR_FX_ST_IDLE || restart;
        agc->fade_cfg = cfg[LCR_FX_CFG_FADE];
        agc->fade_exit_cfg = cfg[LCR_FX_CFG_FADE_EXIT];
    }
}
