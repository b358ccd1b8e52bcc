/* lcr_nco_rot: NCO, lane phases and rotation */
#include <math.h>
#include <string.h>

#include "lcr_fx_int.h"

int lcr_fx_sin_q[256];
int lcr_fx_cos_q[256];

void lcr_fx_nco_rot_tables_init(void)
{
    const double pi = 3.14159265358979323846;

    for (int a = 0; a < 256; a++) {
        lcr_fx_sin_q[a] = (int)lround(256.0 * sin(2.0 * pi * a / 1024.0));
        lcr_fx_cos_q[a] = (int)lround(256.0 * cos(2.0 * pi * a / 1024.0));
    }
}

void lcr_fx_trig(int idx, int *c, int *s)
{
    int a = idx & 255;
    int sn = lcr_fx_sin_q[a];
    int cs = lcr_fx_cos_q[a];

    switch ((idx >> 8) & 3) {
    case 0:
        *c = cs;
        *s = sn;
        break;
    case 1:
        *c = -sn;
        *s = cs;
        break;
    case 2:
        *c = -cs;
        *s = -sn;
        break;
    default:
        *c = sn;
        *s = -cs;
        break;
    }
}

uint32_t lcr_fx_lane_index(uint32_t phase)
{
    return ((phase + (UINT32_C(1) << 21)) >> 22) & 1023u;
}

void lcr_fx_rotate(int xi, int xq, int idx, int *yi, int *yq)
{
    int c, s;

    lcr_fx_trig(idx, &c, &s);
    *yi = (int)lcr_fx_sat(lcr_fx_rnd((int64_t)xi * c + (int64_t)xq * s, 8), 10);
    *yq = (int)lcr_fx_sat(lcr_fx_rnd((int64_t)xq * c - (int64_t)xi * s, 8), 10);
}

void lcr_fx_nco_rot_reset(lcr_fx_nco_rot_t *nco)
{
    memset(nco, 0, sizeof(*nco));
    memcpy(nco->s4.cfg.reg, lcr_fx_cfg_reset, sizeof(nco->s4.cfg.reg));
    nco->s5.cfg = nco->s4.cfg;
}

void lcr_fx_nco_rot_clock(const lcr_fx_t *fx, lcr_fx_state_t *next)
{
    const lcr_fx_nco_rot_t *cur = &fx->cur.nco;
    const lcr_fx_agc_t *agc = &fx->cur.agc;
    lcr_fx_nco_rot_t *nco = &next->nco;
    int lanes = fx->lanes;

    /* edge 3: lane phases, every slot */
    {
        uint32_t nu_high = (uint32_t)((uint64_t)fx->cur.pll.nu >> 16);
        uint32_t freq = lcr_fx_doppler_f_eph(&fx->cur.dop) + (uint32_t)fx->cur.fll.f_fll + nu_high;
        uint32_t theta = cur->phase + (uint32_t)lanes * cur->freq + (uint32_t)fx->cur.pll.delta[0];

        nco->phase = theta;
        nco->freq = freq;
        for (int k = 0; k < lanes; k++)
            nco->idx_s3[k] = (int)lcr_fx_lane_index(theta + (uint32_t)k * freq);
    }

    /* edge 4: table lookup and products */
    nco->s4 = agc->s3;
    for (int k = 0; k < lanes; k++) {
        int c, s;
        int64_t xi = agc->out_i[k];
        int64_t xq = agc->out_q[k];
        lcr_fx_trig(cur->idx_s3[k], &c, &s);
        nco->sum_i[k] = xi * c + xq * s;
        nco->sum_q[k] = xq * c - xi * s;
    }

    /* edge 5: rounded rotated samples */
    nco->s5 = cur->s4;
    for (int k = 0; k < lanes; k++) {
        nco->out_i[k] = (int)lcr_fx_sat(lcr_fx_rnd(cur->sum_i[k], 8), 10);
        nco->out_q[k] = (int)lcr_fx_sat(lcr_fx_rnd(cur->sum_q[k], 8), 10);
    }
}
