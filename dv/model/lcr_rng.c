/* xoshiro256** seeded through splitmix64 */
#include <math.h>

#include "lcr_rng.h"

static uint64_t rotate_left(uint64_t x, int k)
{
    return (x << k) | (x >> (64 - k));
}

static uint64_t splitmix64(uint64_t *state)
{
    uint64_t z = (*state += 0x9e3779b97f4a7c15ULL);

    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
    return z ^ (z >> 31);
}

void lcr_rng_seed(lcr_rng *rng, uint64_t seed)
{
    uint64_t state = seed;

    for (int k = 0; k < 4; k++)
        rng->s[k] = splitmix64(&state);
    rng->have_spare = 0;
    rng->spare = 0.0;
}

uint64_t lcr_rng_next(lcr_rng *rng)
{
    uint64_t *s = rng->s;
    uint64_t result = rotate_left(s[1] * 5, 7) * 9;
    uint64_t t = s[1] << 17;

    s[2] ^= s[0];
    s[3] ^= s[1];
    s[1] ^= s[2];
    s[0] ^= s[3];
    s[2] ^= t;
    s[3] = rotate_left(s[3], 45);
    return result;
}

double lcr_rng_uniform(lcr_rng *rng)
{
    return (double)(lcr_rng_next(rng) >> 11) * 0x1.0p-53;
}

/* Box-Muller, keeping the second value for the next call */
double lcr_rng_gauss(lcr_rng *rng)
{
    const double two_pi = 6.283185307179586;
    double u1, u2, radius;

    if (rng->have_spare) {
        rng->have_spare = 0;
        return rng->spare;
    }

    u1 = 1.0 - lcr_rng_uniform(rng);
    u2 = lcr_rng_uniform(rng);
    radius = sqrt(-2.0 * log(u1));
    rng->spare = radius * sin(two_pi * u2);
    rng->have_spare = 1;
    return radius * cos(two_pi * u2);
}
