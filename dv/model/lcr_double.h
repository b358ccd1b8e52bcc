/* Double-precision carrier loop, serial and block form */
#ifndef LCR_DOUBLE_H
#define LCR_DOUBLE_H

#include <stdint.h>

#define LCR_LOOP_MAX_LANES 64
#define LCR_LOOP_HISTORY 64

enum {
    LCR_COMP_NONE = 0,
    LCR_COMP_MEASURED = 1,      /* c * sum(I^2 - Q^2), as the RTL does */
    LCR_COMP_EXPECTED = 2,      /* N * Kd in place of the measured sum */
    LCR_COMP_INTEGRATOR = 3     /* measured, plus the integrator's phase */
};

typedef struct {
    int serial;                 /* symbol-rate loop of the DPLL design reference */
    int lanes;
    int loop_delay;             /* blocks from a rotation to the first one using its error */
    int comp;
    int detector;
    double kp;                  /* cycles per unit error */
    double ki;                  /* cycles per symbol per unit error */
    double kd;
    double comp_factor;
    double f_correction;        /* cycles per symbol removed besides nu */
    int hold_nu;                /* integrator steps are summed but never applied */
} lcr_loop_config;

typedef struct {
    lcr_loop_config cfg;
    double theta;
    double nu;
    int64_t block;
    double delta[LCR_LOOP_HISTORY];
    double dnu[LCR_LOOP_HISTORY];
    double held_dnu_sum;
    double lane_phase[LCR_LOOP_MAX_LANES];
    double error;
    double sensitivity;
} lcr_loop;

void lcr_loop_init(lcr_loop *loop, const lcr_loop_config *cfg);

/* one block of cfg.lanes samples; lane_phase holds the phases used */
void lcr_loop_block(lcr_loop *loop, const double i[], const double q[]);

/* frequency the NCO removes now, cycles per symbol */
double lcr_loop_frequency(const lcr_loop *loop);

typedef struct {
    int serial;
    int lanes;
    int loop_delay;
    int comp;
    int detector;
    double blt;
    double xi;
    double esn0_db;
    double gain_esn0_db;        /* Kd and c are taken here */
    double df_hz;
    double linewidth_hz;
    uint64_t seed;
    int64_t nsym;               /* measured symbols (variance, critical) */
    int64_t trace_blocks;       /* 0, or print the NCO frequency this often */
    int match_bandwidth;        /* scale wnT so the linearized loop has the programmed BLT */
} lcr_run_config;

void lcr_run_defaults(lcr_run_config *run);

typedef struct {
    double tp_theory_s;
    double tp_measured_s;       /* negative when the loop did not pull in */
    double run_s;
    double final_error_hz;
    double tolerance_hz;
    double pullout_rad_s;
    double pullout_hz;
    int slips;
} lcr_pullin_result;

typedef struct {
    double measured;            /* rad^2 */
    double theory;
    double diff_db;
    double bound_db;            /* two standard errors from batch means */
    int slips;
} lcr_variance_result;

typedef struct {
    double critical_db;         /* first Es/N0 where lock was lost */
    double last_held_db;
} lcr_critical_result;

/*
 * Noise bandwidth BLT of the linearized loop (Kd 1) with the gains of the
 * nominal design scaled by wnt_scale, from its impulse response.
 */
double lcr_loop_bandwidth(const lcr_run_config *run, double wnt_scale);

/* wnT scale at which lcr_loop_bandwidth equals run->blt */
double lcr_bandwidth_scale(const lcr_run_config *run);

/* fs is the symbol rate, 96 MHz times the lane count */
double lcr_pullin_theory(double blt, double xi, double df_hz, double fs);
double lcr_pullout_rad_s(double blt, double xi, double fs);
double lcr_variance_theory(double blt, double esn0_db);

void lcr_run_pullin(const lcr_run_config *run, lcr_pullin_result *result);
void lcr_run_variance(const lcr_run_config *run, lcr_variance_result *result);
void lcr_run_critical(const lcr_run_config *run, double start_db, double stop_db,
                      double step_db, lcr_critical_result *result);

/* mean integrator drive toward the offset with nu held, Hz per second */
double lcr_run_drive(const lcr_run_config *run);

#endif
