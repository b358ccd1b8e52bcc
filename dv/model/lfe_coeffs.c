/* Timing loop gains and their register codes */
#include <math.h>

#include "lfe_coeffs.h"

int lfe_gain_code(double value, int *mantissa, int *exponent)
{
    const double low = (double)(1 << (LFE_GAIN_MANT_BITS - 1));
    const double high = (double)(1 << LFE_GAIN_MANT_BITS);

    *mantissa = 0;
    *exponent = 0;
    if (!(value > 0.0))
        return -1;

    for (int e = 0; e <= LFE_GAIN_EXP_MAX; e++) {
        double m = nearbyint(ldexp(value, e));

        if (m >= high)
            return -1;
        if (m >= low) {
            *mantissa = (int)m;
            *exponent = e;
            return 0;
        }
    }
    return -1;
}

double lfe_gain_value(int mantissa, int exponent)
{
    return ldexp((double)mantissa, -exponent);
}

uint32_t lfe_gain_register(int mantissa, int exponent)
{
    return ((uint32_t)mantissa & 0xfffu)
         | (((uint32_t)exponent & 0x1fu) << LFE_GAIN_EXP_SHIFT);
}

/*
 * Second-order loop in code steps, with u = K_u (phase error in steps):
 * Kp K_u = 2 xi wnT and Ki K_u = (wnT)^2, so that
 * BL T = (Kp K_u + Ki / Kp) / 4 = wnT (xi + 1 / (4 xi)) / 2.
 */
int lfe_coeffs_compute(lfe_coeffs *c, double bl_hz, double xi, double ku)
{
    c->bl_hz = bl_hz;
    c->xi = xi;
    c->ku = ku;
    c->blt = bl_hz / LFE_BLOCK_RATE;
    c->wnt = 2.0 * c->blt / (xi + 1.0 / (4.0 * xi));
    c->kp = 2.0 * xi * c->wnt / ku;
    c->ki = c->wnt * c->wnt / ku;

    c->status = 0;
    if (lfe_gain_code(c->kp, &c->kp_mant, &c->kp_exp))
        c->status = -1;
    if (lfe_gain_code(c->ki, &c->ki_mant, &c->ki_exp))
        c->status = -1;
    c->kp_reg = lfe_gain_register(c->kp_mant, c->kp_exp);
    c->ki_reg = lfe_gain_register(c->ki_mant, c->ki_exp);
    return c->status;
}
