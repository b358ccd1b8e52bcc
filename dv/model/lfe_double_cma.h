/* Double-precision polarization butterfly and tap adaptation, block rate */
#ifndef LFE_DOUBLE_CMA_H
#define LFE_DOUBLE_CMA_H

#include <complex.h>
#include <stdint.h>

#include "lcr_rng.h"

#define LFE_CMA_MAX_LANES 64
#define LFE_CMA_MAX_DELAY 6
#define LFE_CMA_BAUD 3.072e9

enum { LFE_CMA_SINGLE = 0, LFE_CMA_DUAL = 1 };

enum {
    LFE_SOP_EXPLICIT = 0,
    LFE_SOP_RANDOM = 1,
    LFE_SOP_J = 2,              /* [[1, j], [j, 1]] / sqrt(2) */
    LFE_SOP_Y = 3               /* 93 % of X onto Y */
};

enum {
    LFE_REF_RAW = 0,            /* conj(num) / R^2, climbs rho^2 */
    LFE_REF_UNIT = 1,           /* conj(num) / abs(num), climbs rho */
    LFE_REF_SHIFT = 2           /* conj(num) / R^2 shifted to a magnitude near 1 */
};

#define LFE_REF_MAX_SHIFT 12

typedef struct {
    int pdm;                    /* 0 sends one tributary, on X before the Jones matrix */
    int lanes;
    double esn0_db;             /* per tributary and polarization */
    double df_hz;
    double linewidth_hz;        /* Wiener, both lasers */
    double scale;               /* ADC LSB per unit tributary amplitude */
    int sop;
    double complex jones[2][2]; /* LFE_SOP_EXPLICIT */
    double sop_rate;            /* rad/s of the Jones rotation, Stokes vector turns 2x */
    uint64_t seed;
} lfe_pol_channel_config;

typedef struct {
    lfe_pol_channel_config cfg;
    lcr_rng rng;
    double complex jones[2][2];
    double complex turn[2][2];  /* per-symbol rotation */
    double phase;
    double sigma;
    int bit[2];
    int64_t symbol;
} lfe_pol_channel;

/* one block of on-time samples and what a genie receiver knows of it */
typedef struct {
    double complex x[LFE_CMA_MAX_LANES];
    double complex y[LFE_CMA_MAX_LANES];
    double symbol[2][LFE_CMA_MAX_LANES];
    double complex carrier[LFE_CMA_MAX_LANES];
    double complex ideal[2][LFE_CMA_MAX_LANES]; /* exact inverse Jones, unscaled */
    double complex jones[2][2];                 /* at the last lane */
} lfe_pol_block;

void lfe_pol_channel_defaults(lfe_pol_channel_config *cfg);
void lfe_pol_channel_init(lfe_pol_channel *ch, const lfe_pol_channel_config *cfg);
void lfe_pol_channel_block(lfe_pol_channel *ch, lfe_pol_block *out);

typedef struct {
    int mode;
    int lanes;
    int delay;                  /* blocks from a gradient to the taps it changes, 1 to 6 */
    double r;                   /* modulus target, output LSB^2 */
    int mu_acq;                 /* step 2^-mu per gear */
    int mu_track;
    int sep_on;
    int sep_ref;
    int sep_shift;              /* separation step 2^-sep_shift times mu */
    int num_avg;                /* reference numerator average, 2^-num_avg per block */
    int disp_avg;               /* flag statistics average */
    int sing_frac;              /* fraction 2^-sing_frac of the row power product */
    int sing_count;
    double disp_on;             /* convergence thresholds, dispersion over R^2 */
    double disp_off;
    double rho_on;
    double rho_off;
    int gear;                   /* -1 follows the flag, 0 acquisition, 1 tracking */
    int frozen;                 /* taps held, statistics kept */
} lfe_cma_config;

typedef struct {
    lfe_cma_config cfg;
    double complex w[2][2];
    double complex pipe[LFE_CMA_MAX_DELAY][2][2];
    double level;
    double complex num[2];      /* separation reference */
    double complex flag_num[2]; /* convergence flag, slower */
    double flag_den[2];
    double disp;
    double complex prev_z[2];
    double complex prev_v[2];
    int have_prev;
    int swapped;
    int converged;
    int low_blocks;
    int64_t block;
    int64_t singular_events;
    int64_t flag_changes;
} lfe_cma;

void lfe_cma_defaults(lfe_cma_config *cfg);
void lfe_cma_init(lfe_cma *m, const lfe_cma_config *cfg);

/* level: mean on-time power per polarization; power_x, power_y pick the swap */
void lfe_cma_start(lfe_cma *m, double level, double power_x, double power_y);
void lfe_cma_block(lfe_cma *m, const double complex x[], const double complex y[],
                   double complex zx[], double complex zy[]);
double lfe_cma_rho(const lfe_cma *m, int row);

int lfe_cma_report(int argc, char **argv);
int lfe_cma_self_check(void);

#endif
