/* lfe_pol: 2x2 complex butterfly on the on-time samples */
#include <string.h>

#include "lfe_fx_int.h"

void lfe_fx_pol_reset(lfe_fx_pol_t *pol)
{
    memset(pol, 0, sizeof(*pol));
    for (int e = 3; e < 6; e++)
        pol->touch[e] = 1;
}

/* first * x + second * y, rounded and saturated per part, and the number of parts saturated */
int lfe_fx_butterfly(lfe_fx_tap_t first, lfe_fx_tap_t second, int xi, int xq, int yi, int yq,
                     int *zi, int *zq)
{
    int64_t re = (int64_t)first.i * xi - (int64_t)first.q * xq +
                 (int64_t)second.i * yi - (int64_t)second.q * yq;
    int64_t im = (int64_t)first.i * xq + (int64_t)first.q * xi +
                 (int64_t)second.i * yq + (int64_t)second.q * yi;
    int64_t sum_i = lfe_fx_rnd(re, LFE_FX_TAP_FRAC);
    int64_t sum_q = lfe_fx_rnd(im, LFE_FX_TAP_FRAC);

    *zi = (int)lfe_fx_sat(sum_i, 8);
    *zq = (int)lfe_fx_sat(sum_q, 8);
    return (*zi != sum_i) + (*zq != sum_q);
}

void lfe_fx_pol_clock(const lfe_fx_t *fx, const lfe_fx_obs_t *w, lfe_fx_state_t *next)
{
    const lfe_fx_pol_t *cur = &fx->cur.pol;
    lfe_fx_pol_t *pol = &next->pol;
    lfe_fx_tap_t a = lfe_fx_tap_unpack(w->cma_taps[0]);
    lfe_fx_tap_t b = lfe_fx_tap_unpack(w->cma_taps[1]);
    lfe_fx_tap_t c = lfe_fx_tap_unpack(w->cma_taps[2]);
    lfe_fx_tap_t d = lfe_fx_tap_unpack(w->cma_taps[3]);
    int sat_x = 0;
    int sat_y = 0;

    for (int k = 0; k < fx->lanes; k++) {
        int xi = w->ing_smp_s2[LFE_FX_XI][2 * k];
        int xq = w->ing_smp_s2[LFE_FX_XQ][2 * k];
        int yi = w->ing_smp_s2[LFE_FX_YI][2 * k];
        int yq = w->ing_smp_s2[LFE_FX_YQ][2 * k];
        int zi;
        int zq;

        sat_x += lfe_fx_butterfly(a, b, xi, xq, yi, yq, &zi, &zq);
        pol->zx[3].i[k] = (int8_t)zi;
        pol->zx[3].q[k] = (int8_t)zq;
        sat_y += lfe_fx_butterfly(c, d, xi, xq, yi, yq, &zi, &zq);
        pol->zy[3].i[k] = (int8_t)zi;
        pol->zy[3].q[k] = (int8_t)zq;
    }
    pol->valid[3] = w->ing_valid_s2;
    pol->prev_valid[3] = w->ing_prev_valid_s2;
    pol->touch[3] = w->ing_touch_s2;
    pol->sat_x[3] = w->ing_valid_s2 ? sat_x : 0;
    pol->sat_y[3] = w->ing_valid_s2 ? sat_y : 0;

    for (int e = 4; e < 6; e++) {
        pol->valid[e] = cur->valid[e - 1];
        pol->prev_valid[e] = cur->prev_valid[e - 1];
        pol->touch[e] = cur->touch[e - 1];
        pol->zx[e] = cur->zx[e - 1];
        pol->zy[e] = cur->zy[e - 1];
        pol->sat_x[e] = cur->sat_x[e - 1];
        pol->sat_y[e] = cur->sat_y[e - 1];
    }
}

void lfe_fx_pol_observe(const lfe_fx_t *fx, lfe_fx_obs_t *w)
{
    const lfe_fx_pol_t *pol = &fx->cur.pol;

    w->pol_valid_s5 = pol->valid[5];
    w->pol_prev_valid_s5 = pol->prev_valid[5];
    w->pol_touch_s5 = pol->touch[5];
    w->pol_zx_s5 = pol->zx[5];
    w->pol_zy_s5 = pol->zy[5];
    w->pol_sat_x = pol->sat_x[5];
    w->pol_sat_y = pol->sat_y[5];
}
