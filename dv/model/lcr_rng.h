/* Deterministic random numbers for the models */
#ifndef LCR_RNG_H
#define LCR_RNG_H

#include <stdint.h>

typedef struct {
    uint64_t s[4];
    int have_spare;
    double spare;
} lcr_rng;

void lcr_rng_seed(lcr_rng *rng, uint64_t seed);
uint64_t lcr_rng_next(lcr_rng *rng);

/* uniform on [0, 1) with 53 random bits */
double lcr_rng_uniform(lcr_rng *rng);

/* zero mean, unit variance */
double lcr_rng_gauss(lcr_rng *rng);

#endif
