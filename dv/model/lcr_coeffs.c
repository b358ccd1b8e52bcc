/* Loop coefficients, detector slope and register codes */
#include <math.h>

#include "lcr_coeffs.h"

#define PI 3.141592653589793
#define TWO_PI 6.283185307179586

/* Simpson grid over +-12 sigma; the integrands are smooth and bounded */
#define GRID_STEPS 4000
#define GRID_SPAN 12.0

double lcr_signal_amplitude(double esn0_db)
{
    double rho = pow(10.0, esn0_db / 10.0);

    return sqrt(rho / (1.0 + rho));
}

double lcr_noise_sigma(double esn0_db)
{
    double rho = pow(10.0, esn0_db / 10.0);

    return sqrt(0.5 / (1.0 + rho));
}

/* E[tanh(mean + sigma * n)] over a standard normal n */
static double mean_tanh(double mean, double sigma)
{
    double h = 2.0 * GRID_SPAN / GRID_STEPS;
    double sum = 0.0;

    for (int k = 0; k <= GRID_STEPS; k++) {
        double x = -GRID_SPAN + k * h;
        double weight = (k == 0 || k == GRID_STEPS) ? 1.0 : (k & 1) ? 4.0 : 2.0;

        sum += weight * tanh(mean + sigma * x) * exp(-0.5 * x * x);
    }
    return sum * h / 3.0 / sqrt(TWO_PI);
}

/*
 * The rotated sample is d A exp(j phi) plus noise. Q noise is independent
 * of I and zero mean, so E[Q g(I)] = A sin(phi) E[g(A cos(phi) + n)], and
 * the data sign drops out because both detectors are odd in I.
 */
double lcr_detector_mean(int detector, double esn0_db, double phi)
{
    double a = lcr_signal_amplitude(esn0_db);
    double sigma = lcr_noise_sigma(esn0_db);

    if (detector == LCR_DET_LINEAR)
        return a * sin(phi) * a * cos(phi);
    return a * sin(phi) * mean_tanh(a * cos(phi), sigma);
}

double lcr_detector_kd(int detector, double esn0_db)
{
    double a = lcr_signal_amplitude(esn0_db);

    if (detector == LCR_DET_LINEAR)
        return a * a;
    return a * mean_tanh(a, lcr_noise_sigma(esn0_db));
}

double lcr_comp_factor(int detector, double esn0_db)
{
    double a = lcr_signal_amplitude(esn0_db);

    return lcr_detector_kd(detector, esn0_db) / (a * a);
}

int lcr_float_code(double value, int *mantissa, int *exponent)
{
    const double top = (double)(1 << LCR_KMANT_BITS);

    *mantissa = 0;
    *exponent = 0;
    if (!(value > 0.0))
        return value == 0.0 ? 0 : -1;

    for (int e = 0; e <= LCR_KEXP_MAX; e++) {
        double m = nearbyint(value / ldexp(1.0, e - LCR_KMANT_BITS));

        /* below range at e = 0 the mantissa stays unnormalized */
        if (m < top) {
            if (m >= top / 2.0 || e == 0) {
                *mantissa = (int)m;
                *exponent = e;
                return 0;
            }
        }
        if (m < top / 2.0)
            break;
    }
    return -1;
}

double lcr_float_value(int mantissa, int exponent)
{
    return ldexp((double)mantissa, exponent - LCR_KMANT_BITS);
}

/*
 * The datapath forms S_hat = round(S * COMP_M / 2^8) with S in LSB 2^-6 and
 * then round(S_hat * D / 2^17) with D in 2^-22 cycles, giving E LSBs of
 * 2^-8. That product is S * D * COMP_M / 32 in unit error, and it must
 * equal c * S * 2 pi * D, so COMP_M = 64 pi c.
 */
int lcr_comp_code(double comp_factor)
{
    double m = nearbyint(64.0 * PI * comp_factor);

    if (m < 0.0)
        m = 0.0;
    if (m > LCR_COMPM_MAX)
        m = LCR_COMPM_MAX;
    return (int)m;
}

int lcr_coeffs_compute(lcr_coeffs *c, double blt, double xi, double kd,
                       double comp_factor)
{
    c->blt = blt;
    c->xi = xi;
    c->kd = kd;
    c->wnt = 2.0 * blt / (xi + 1.0 / (4.0 * xi));
    c->k1 = 2.0 * xi * c->wnt / kd;
    c->k2 = c->wnt / (2.0 * xi);

    /* theta is in cycles, so the radian gains are divided by 2 pi */
    c->kp = c->k1 / TWO_PI;
    c->ki = c->k1 * c->k2 / TWO_PI;
    c->kp_value = ldexp(c->kp, LCR_PHASE_FRAC - LCR_EPS_FRAC);
    c->ki_value = ldexp(c->ki, LCR_NU_FRAC - LCR_EPS_FRAC);

    c->status = 0;
    if (lcr_float_code(c->kp_value, &c->kp_m, &c->kp_e))
        c->status = -1;
    if (lcr_float_code(c->ki_value, &c->ki_m, &c->ki_e))
        c->status = -1;

    c->comp_factor = comp_factor;
    c->comp_m = lcr_comp_code(comp_factor);
    if (64.0 * PI * comp_factor > LCR_COMPM_MAX + 0.5)
        c->status = -1;
    return c->status;
}
