/* Double-precision model of the looper-FE timing loop */
#ifndef LFE_DOUBLE_H
#define LFE_DOUBLE_H

#include <stdint.h>

#include "lfe_channel.h"

#define LFE_MAX_DELAY 16

/* pull-in: the sampling error of a beat within this window for the hold */
#define LFE_LOCK_WINDOW_STEPS 16.0
#define LFE_LOCK_HOLD_BLOCKS 1024

typedef struct {
    int lanes;
    double kp;              /* code steps per unit u */
    double ki;              /* code steps per block per unit u */
    int max_step;           /* MAX_STEP, 1..3 */
    int anti_windup;
    int internal_delay;     /* clocks from a beat at the input to its code at the port */
    int level_shift;        /* level average weight 2^-shift */
    int lock_shift;         /* lock statistic average weight 2^-shift */
    int closed;             /* 0 holds the code, for open-loop detector runs */
} lfe_loop_config;

typedef struct {
    lfe_loop_config cfg;
    double phi;             /* demanded phase, code steps */
    double nu;              /* code steps per block */
    int64_t code;           /* port code, unwrapped */
    double u;               /* detector output of the last beat */
    int u_valid;

    double delay_u[LFE_MAX_DELAY];
    int delay_valid[LFE_MAX_DELAY];
    int delay_head;

    double level;
    int level_started;
    double on_power;
    double mid_power;
    int lock_started;

    double previous[4][2];  /* samples 2N-2 and 2N-1 of the last beat */
    int previous_valid;
} lfe_loop;

void lfe_loop_defaults(lfe_loop_config *cfg);
void lfe_loop_init(lfe_loop *loop, const lfe_loop_config *cfg);

/* one clock: detector on the beat, filter, and the code for the next clock */
void lfe_loop_block(lfe_loop *loop, const lfe_beat *beat);

int lfe_loop_port_code(const lfe_loop *loop);               /* 7 bits */
double lfe_loop_lock_statistic(const lfe_loop *loop);       /* (on - mid) / (on + mid) */

/*
 * Mean detector sum per tributary and symbol at a timing offset of tau
 * symbols, late positive, for the channel's pulse and unit symbols. The
 * slope at zero divided by 256 and by the per-converter power gives K_u.
 */
double lfe_detector_curve(const lfe_channel *ch, double tau);
double lfe_detector_ku(const lfe_channel_config *cfg);

typedef struct {
    lfe_channel_config channel;
    lfe_loop_config loop;
    double bl_hz;
    double xi;
    double ku;              /* NAN takes the analytic K_u at the channel's Es/N0 */
    int64_t blocks;         /* measured blocks, or the pull-in limit */
    int seeds;              /* jitter runs split the blocks over seeds */
    int64_t warmup;         /* 0 picks a warm-up from BL */
} lfe_run_config;

void lfe_run_defaults(lfe_run_config *run);

/* gains of a run from its BL, xi and K_u; -1 when a gain has no register code */
int lfe_run_gains(lfe_run_config *run);

typedef struct {
    int64_t lock_block;     /* first block of the hold, -1 if none */
    double start_symbols;
    double final_nu;
    double rate;            /* steps per clock the code must move */
    double worst_backlog;   /* largest round(phi) - code */
} lfe_pullin_result;

/* random initial sampling phase from the channel seed */
void lfe_run_pullin(const lfe_run_config *run, lfe_pullin_result *r);

typedef struct {
    double ku;              /* analytic, per step */
    double ku_measured;     /* from +-4 steps of static offset */
    double su0;             /* u^2 per block */
    double u_mean;          /* at zero offset */
} lfe_detector_stats;

void lfe_measure_detector(const lfe_run_config *run, int64_t blocks, lfe_detector_stats *s);

typedef struct {
    lfe_detector_stats detector;
    double blt;
    double theory;          /* 2 BL Tb S_u(0) / K_u^2, steps^2 */
    double code_term;       /* q^2 / 6 + (s q)^2 / 12 */
    double phi_rms;
    double phi_mean;
    double sample_rms;
    double sample_mean;
    double spread_db;       /* standard error of the phi variance over the seeds */
    int slips;
    int64_t blocks;
    int64_t warmup;
} lfe_jitter_result;

void lfe_run_jitter(const lfe_run_config *run, lfe_jitter_result *r);

typedef struct {
    double locked_mean;
    double locked_min;
    double free_mean;       /* free-running clock at the run's offset */
    double free_max;
    double odd_mean;        /* odd samples on the symbol centres */
} lfe_lock_result;

void lfe_run_lock(const lfe_run_config *run, lfe_lock_result *r);

#endif
