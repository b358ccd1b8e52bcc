/* Double-precision carrier loop, serial and block form */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lcr_channel.h"
#include "lcr_coeffs.h"
#include "lcr_double.h"

#define TWO_PI 6.283185307179586
#define PI 3.141592653589793

static double wrap_cycles(double x)
{
    return x - floor(x);
}

void lcr_loop_init(lcr_loop *loop, const lcr_loop_config *cfg)
{
    memset(loop, 0, sizeof(*loop));
    loop->cfg = *cfg;
    if (loop->cfg.lanes < 1 || loop->cfg.lanes > LCR_LOOP_MAX_LANES)
        loop->cfg.lanes = LCR_CHANNEL_LANES;
    if (loop->cfg.loop_delay < 1)
        loop->cfg.loop_delay = 1;
    if (loop->cfg.loop_delay > LCR_LOOP_HISTORY / 2)
        loop->cfg.loop_delay = LCR_LOOP_HISTORY / 2;
}

double lcr_loop_frequency(const lcr_loop *loop)
{
    return loop->cfg.f_correction + loop->nu;
}

static double detect(int detector, double i, double q)
{
    return detector == LCR_DET_LINEAR ? q * i : q * tanh(i);
}

/* The reference loop: phase step Kp e and integrator step Ki e every symbol. */
static void serial_block(lcr_loop *loop, const double i[], const double q[])
{
    const lcr_loop_config *cfg = &loop->cfg;

    loop->error = 0.0;
    loop->sensitivity = 0.0;
    for (int k = 0; k < cfg->lanes; k++) {
        double c = cos(TWO_PI * loop->theta);
        double s = sin(TWO_PI * loop->theta);
        double yi = i[k] * c + q[k] * s;
        double yq = q[k] * c - i[k] * s;
        double e = detect(cfg->detector, yi, yq);

        loop->lane_phase[k] = loop->theta;
        loop->error += e;
        loop->theta = wrap_cycles(loop->theta + cfg->f_correction + loop->nu + cfg->kp * e);
        if (cfg->hold_nu)
            loop->held_dnu_sum += cfg->ki * e;
        else
            loop->nu += cfg->ki * e;
    }
    loop->block++;
}

static void parallel_block(lcr_loop *loop, const double i[], const double q[])
{
    const lcr_loop_config *cfg = &loop->cfg;
    const int n_lanes = cfg->lanes;
    const int delay = cfg->loop_delay;
    const int64_t m = loop->block;
    double f = lcr_loop_frequency(loop);
    double error = 0.0, sensitivity = 0.0, pending = 0.0, corrected, step, dnu;

    /* rotate and detect */
    for (int k = 0; k < n_lanes; k++) {
        double phase = wrap_cycles(loop->theta + k * f);
        double c = cos(TWO_PI * phase);
        double s = sin(TWO_PI * phase);
        double yi = i[k] * c + q[k] * s;
        double yq = q[k] * c - i[k] * s;

        loop->lane_phase[k] = phase;
        error += detect(cfg->detector, yi, yq);
        sensitivity += yi * yi - yq * yq;
    }

    /* corrections issued after this block was rotated */
    for (int64_t j = m - delay + 1; j < m; j++) {
        if (j < 0)
            continue;
        pending += loop->delta[j % LCR_LOOP_HISTORY];
        if (cfg->comp == LCR_COMP_INTEGRATOR)
            pending += n_lanes * loop->dnu[j % LCR_LOOP_HISTORY] * (double)(m - 1 - j);
    }

    switch (cfg->comp) {
    case LCR_COMP_MEASURED:
    case LCR_COMP_INTEGRATOR:
        corrected = error - cfg->comp_factor * sensitivity * TWO_PI * pending;
        break;
    case LCR_COMP_EXPECTED:
        corrected = error - n_lanes * cfg->kd * TWO_PI * pending;
        break;
    default:
        corrected = error;
        break;
    }

    step = cfg->kp * corrected;
    dnu = cfg->ki * corrected;
    loop->delta[m % LCR_LOOP_HISTORY] = step;
    loop->dnu[m % LCR_LOOP_HISTORY] = cfg->hold_nu ? 0.0 : dnu;
    if (cfg->hold_nu)
        loop->held_dnu_sum += dnu;
    loop->error = error;
    loop->sensitivity = sensitivity;

    /* block m's own steps land in block m + L */
    loop->theta += n_lanes * f;
    if (m - delay + 1 >= 0) {
        int64_t j = (m - delay + 1) % LCR_LOOP_HISTORY;

        loop->theta += loop->delta[j];
        loop->nu += loop->dnu[j];
    }
    loop->theta = wrap_cycles(loop->theta);
    loop->block++;
}

void lcr_loop_block(lcr_loop *loop, const double i[], const double q[])
{
    if (loop->cfg.serial)
        serial_block(loop, i, q);
    else
        parallel_block(loop, i, q);
}

/* Theory */
static double natural_rad_s(double blt, double xi, double fs)
{
    double wnt = 2.0 * blt / (xi + 1.0 / (4.0 * xi));

    return wnt * fs;
}

/* Tp = 8 (pi df)^2 / (xi wn^3), df in Hz and wn in rad/s, as the reference evaluates it */
double lcr_pullin_theory(double blt, double xi, double df_hz, double fs)
{
    double wn = natural_rad_s(blt, xi, fs);

    return 8.0 * (PI * df_hz) * (PI * df_hz) / (xi * wn * wn * wn);
}

double lcr_pullout_rad_s(double blt, double xi, double fs)
{
    return 1.24 * natural_rad_s(blt, xi, fs) * (1.0 / sqrt(2.0) + 0.74 * xi);
}

/* Equation (12) read as a penalty: BLT / rho * (1 + 1 / (2 rho)) */
double lcr_variance_theory(double blt, double esn0_db)
{
    double rho = pow(10.0, esn0_db / 10.0);

    return blt / rho * (1.0 + 1.0 / (2.0 * rho));
}

/* Linearized loop */
double lcr_loop_bandwidth(const lcr_run_config *run, double wnt_scale)
{
    lcr_loop loop;
    lcr_loop_config cfg;
    double wnt = 2.0 * run->blt / (run->xi + 1.0 / (4.0 * run->xi)) * wnt_scale;
    double k1 = 2.0 * run->xi * wnt, k2 = wnt / (2.0 * run->xi);
    int lanes = run->serial ? 1 : run->lanes;
    int64_t blocks = (int64_t)(200.0 / wnt) / lanes + 1000;
    double sum_sq = 0.0;

    memset(&cfg, 0, sizeof(cfg));
    cfg.lanes = lanes;
    cfg.loop_delay = run->serial ? 1 : run->loop_delay;
    cfg.comp = run->serial ? LCR_COMP_NONE : run->comp;
    cfg.kd = 1.0;
    cfg.comp_factor = 1.0;
    cfg.kp = k1 / TWO_PI;
    cfg.ki = k1 * k2 / TWO_PI;
    lcr_loop_init(&loop, &cfg);

    /* unit impulse on the block error, small-angle detector, sensitivity N */
    for (int64_t b = 0; b < blocks; b++) {
        double f = lcr_loop_frequency(&loop);
        double error = 0.0, pending = 0.0, corrected;
        int64_t m = loop.block;

        for (int k = 0; k < lanes; k++) {
            double phase = loop.theta + k * f;

            error -= TWO_PI * phase;
            sum_sq += phase * phase;
        }
        if (b == 0)
            error += 1.0;

        for (int64_t j = m - cfg.loop_delay + 1; j < m; j++) {
            if (j < 0)
                continue;
            pending += loop.delta[j % LCR_LOOP_HISTORY];
            if (cfg.comp == LCR_COMP_INTEGRATOR)
                pending += lanes * loop.dnu[j % LCR_LOOP_HISTORY] * (double)(m - 1 - j);
        }
        corrected = cfg.comp == LCR_COMP_NONE ? error : error - lanes * TWO_PI * pending;

        loop.delta[m % LCR_LOOP_HISTORY] = cfg.kp * corrected;
        loop.dnu[m % LCR_LOOP_HISTORY] = cfg.ki * corrected;
        loop.theta += lanes * f;
        if (m - cfg.loop_delay + 1 >= 0) {
            int64_t j = (m - cfg.loop_delay + 1) % LCR_LOOP_HISTORY;

            loop.theta += loop.delta[j];
            loop.nu += loop.dnu[j];
        }
        loop.block++;
    }

    /* phase variance per unit error variance is 2 BLT in the ideal loop */
    return 0.5 * TWO_PI * TWO_PI * sum_sq;
}

double lcr_bandwidth_scale(const lcr_run_config *run)
{
    double low = 0.3, high = 1.5;

    for (int k = 0; k < 40; k++) {
        double mid = 0.5 * (low + high);

        if (lcr_loop_bandwidth(run, mid) > run->blt)
            high = mid;
        else
            low = mid;
    }
    return 0.5 * (low + high);
}

/* Runs */
void lcr_run_defaults(lcr_run_config *run)
{
    memset(run, 0, sizeof(*run));
    run->lanes = LCR_CHANNEL_LANES;
    run->loop_delay = 6;
    run->comp = LCR_COMP_INTEGRATOR;
    run->detector = LCR_DET_TANH;
    run->blt = 0.001;
    run->xi = 1.0 / sqrt(2.0);
    run->esn0_db = 10.0;
    run->gain_esn0_db = NAN;
    run->seed = 1;
    run->nsym = 1 << 21;
}

static void setup_loop(const lcr_run_config *run, lcr_loop *loop)
{
    lcr_loop_config cfg;
    lcr_coeffs coeffs;
    double gain_db = isnan(run->gain_esn0_db) ? run->esn0_db : run->gain_esn0_db;

    memset(&cfg, 0, sizeof(cfg));
    cfg.serial = run->serial;
    cfg.lanes = run->lanes;
    cfg.loop_delay = run->loop_delay;
    cfg.comp = run->comp;
    cfg.detector = run->detector;
    cfg.kd = lcr_detector_kd(run->detector, gain_db);
    cfg.comp_factor = lcr_comp_factor(run->detector, gain_db);
    lcr_coeffs_compute(&coeffs, run->blt, run->xi, cfg.kd, cfg.comp_factor);
    cfg.kp = coeffs.kp;
    cfg.ki = coeffs.ki;
    if (run->match_bandwidth) {
        double scale = lcr_bandwidth_scale(run);

        cfg.kp *= scale;
        cfg.ki *= scale * scale;
    }
    lcr_loop_init(loop, &cfg);
}

static lcr_channel *setup_channel(const lcr_run_config *run)
{
    lcr_channel_config cfg;

    lcr_channel_defaults(&cfg);
    cfg.lanes = run->lanes;
    cfg.esn0_db = run->esn0_db;
    cfg.freq_hz = run->df_hz;
    cfg.linewidth_hz = run->linewidth_hz;
    cfg.seed = run->seed;
    return lcr_channel_new(&cfg);
}

/*
 * Phase error between the carrier and the NCO, followed continuously. BPSK
 * locks at every half cycle, so a slip is counted once the error has moved
 * 0.375 cycles from its current equilibrium, which leaves hysteresis
 * around the halfway point.
 */
typedef struct {
    int started;
    double unwrapped;
    int64_t equilibrium;
    int slips;
} phase_tracker;

static double track_phase(phase_tracker *t, double error_cycles)
{
    double offset;

    if (!t->started) {
        t->started = 1;
        t->unwrapped = error_cycles;
        t->equilibrium = llround(2.0 * error_cycles);
    } else {
        double d = error_cycles - t->unwrapped;

        t->unwrapped += d - nearbyint(d);
    }

    offset = t->unwrapped - 0.5 * (double)t->equilibrium;
    if (fabs(offset) > 0.375) {
        t->equilibrium = llround(2.0 * t->unwrapped);
        t->slips++;
        offset = t->unwrapped - 0.5 * (double)t->equilibrium;
    }
    return offset;
}

/*
 * Pull-in time, read the way the DPLL design reference reads its Figures 4
 * to 6: the time at which the NCO frequency has settled onto the offset
 * for good. We take the last block at which the frequency error, averaged
 * over one loop time constant (1 / (xi wn)), is outside the tolerance.
 * The tolerance is 2 % of the offset, well below the ripple of a loop
 * that is still slipping cycles and well above the frequency noise in
 * lock at the operating Es/N0. The settled tail must be at least one
 * theoretical pull-in time plus 2^16 symbols long, or the run reports no
 * pull-in.
 */
#define PULLIN_TOLERANCE 0.02

void lcr_run_pullin(const lcr_run_config *run, lcr_pullin_result *result)
{
    lcr_loop loop;
    lcr_channel *ch = setup_channel(run);
    double fs = lcr_channel_symbol_rate(run->lanes);
    double wn = natural_rad_s(run->blt, run->xi, fs);
    double tp = lcr_pullin_theory(run->blt, run->xi, run->df_hz, fs);
    double hold_s = tp + 65536.0 / fs;
    double run_s = 4.0 * tp + hold_s;
    int64_t blocks = (int64_t)ceil(run_s * fs / run->lanes);
    double block_s = run->lanes / fs;
    double alpha = block_s * run->xi * wn;
    double i[LCR_CHANNEL_MAX_LANES], q[LCR_CHANNEL_MAX_LANES];
    double average = run->df_hz, tolerance = PULLIN_TOLERANCE * fabs(run->df_hz);
    int64_t last_outside = 0;
    phase_tracker tracker;

    memset(&tracker, 0, sizeof(tracker));
    setup_loop(run, &loop);
    if (alpha > 1.0)
        alpha = 1.0;

    for (int64_t b = 0; b < blocks; b++) {
        double error_hz;

        lcr_channel_beat_double(ch, i, q, run->lanes);
        lcr_loop_block(&loop, i, q);
        track_phase(&tracker, lcr_channel_phase(ch, 0) - loop.lane_phase[0]);

        error_hz = lcr_channel_frequency(ch, run->lanes - 1)
                 - lcr_loop_frequency(&loop) * fs;
        average += alpha * (error_hz - average);
        if (fabs(average) > tolerance)
            last_outside = b + 1;
        if (run->trace_blocks > 0 && b % run->trace_blocks == 0)
            printf("trace: %.6e %.1f %.1f\n", (b + 1) * block_s, error_hz, average);
    }

    result->tp_theory_s = tp;
    result->run_s = blocks * block_s;
    result->tp_measured_s = last_outside * block_s;
    if (result->tp_measured_s > result->run_s - hold_s)
        result->tp_measured_s = -1.0;
    result->final_error_hz = average;
    result->tolerance_hz = tolerance;
    result->pullout_rad_s = lcr_pullout_rad_s(run->blt, run->xi, fs);
    result->pullout_hz = result->pullout_rad_s / TWO_PI;
    result->slips = tracker.slips;
    lcr_channel_free(ch);
}

#define VARIANCE_BATCHES 32

void lcr_run_variance(const lcr_run_config *run, lcr_variance_result *result)
{
    lcr_loop loop;
    lcr_channel *ch = setup_channel(run);
    double i[LCR_CHANNEL_MAX_LANES], q[LCR_CHANNEL_MAX_LANES];
    double batch_var[VARIANCE_BATCHES];
    double sum = 0.0, sum_sq = 0.0, batch_sum = 0.0, batch_sq = 0.0;
    double mean_var = 0.0, spread = 0.0;
    double wnt = 2.0 * run->blt / (run->xi + 1.0 / (4.0 * run->xi));
    int64_t settle_blocks = (int64_t)(40.0 / (run->xi * wnt)) / run->lanes + 64;
    int64_t blocks = (run->nsym + run->lanes - 1) / run->lanes;
    int64_t per_batch, count = 0, batch_count = 0;
    int batch = 0;
    phase_tracker tracker;

    if (blocks < VARIANCE_BATCHES)
        blocks = VARIANCE_BATCHES;
    per_batch = blocks / VARIANCE_BATCHES;
    blocks = per_batch * VARIANCE_BATCHES;
    memset(&tracker, 0, sizeof(tracker));
    setup_loop(run, &loop);

    /* start in lock and let the loop settle */
    for (int64_t b = 0; b < settle_blocks; b++) {
        lcr_channel_beat_double(ch, i, q, run->lanes);
        lcr_loop_block(&loop, i, q);
        for (int k = 0; k < run->lanes; k++)
            track_phase(&tracker, lcr_channel_phase(ch, k) - loop.lane_phase[k]);
    }
    tracker.slips = 0;

    for (int64_t b = 0; b < blocks; b++) {
        lcr_channel_beat_double(ch, i, q, run->lanes);
        lcr_loop_block(&loop, i, q);
        for (int k = 0; k < run->lanes; k++) {
            double e = TWO_PI * track_phase(&tracker, lcr_channel_phase(ch, k)
                                                      - loop.lane_phase[k]);

            sum += e;
            sum_sq += e * e;
            batch_sum += e;
            batch_sq += e * e;
            count++;
            batch_count++;
        }
        if ((b + 1) % per_batch == 0) {
            double m = batch_sum / batch_count;

            batch_var[batch++] = batch_sq / batch_count - m * m;
            batch_sum = batch_sq = 0.0;
            batch_count = 0;
        }
    }

    for (int k = 0; k < VARIANCE_BATCHES; k++)
        mean_var += batch_var[k] / VARIANCE_BATCHES;
    for (int k = 0; k < VARIANCE_BATCHES; k++)
        spread += (batch_var[k] - mean_var) * (batch_var[k] - mean_var);
    spread = sqrt(spread / (VARIANCE_BATCHES - 1) / VARIANCE_BATCHES);

    result->measured = sum_sq / count - (sum / count) * (sum / count);
    result->theory = lcr_variance_theory(run->blt, run->esn0_db);
    result->diff_db = 10.0 * log10(result->measured / result->theory);
    result->bound_db = 10.0 * log10(1.0 + 2.0 * spread / result->measured);
    result->slips = tracker.slips;
    lcr_channel_free(ch);
}

/* Lock is held at an Es/N0 when a run started in lock has no slip. */
void lcr_run_critical(const lcr_run_config *run, double start_db, double stop_db,
                      double step_db, lcr_critical_result *result)
{
    lcr_run_config point = *run;

    result->critical_db = NAN;
    result->last_held_db = NAN;
    for (double db = start_db; db >= stop_db - 1e-9; db -= step_db) {
        lcr_variance_result v;

        point.esn0_db = db;
        lcr_run_variance(&point, &v);
        printf("critical_scan: esn0_db %.2f variance %.5g theory %.5g slips %d\n",
               db, v.measured, v.theory, v.slips);
        if (v.slips > 0) {
            result->critical_db = db;
            return;
        }
        result->last_held_db = db;
    }
}

/*
 * Integrator drive with nu held at zero against an offset: the mean step
 * the integrator would take, signed so that positive pulls toward the
 * offset.
 */
double lcr_run_drive(const lcr_run_config *run)
{
    lcr_loop loop;
    lcr_channel *ch = setup_channel(run);
    double i[LCR_CHANNEL_MAX_LANES], q[LCR_CHANNEL_MAX_LANES];
    int64_t blocks = (run->nsym + run->lanes - 1) / run->lanes;
    int64_t warm = blocks / 8;
    double fs = lcr_channel_symbol_rate(run->lanes);
    double start = 0.0, drive;

    setup_loop(run, &loop);
    loop.cfg.hold_nu = 1;
    for (int64_t b = 0; b < warm + blocks; b++) {
        if (b == warm)
            start = loop.held_dnu_sum;
        lcr_channel_beat_double(ch, i, q, run->lanes);
        lcr_loop_block(&loop, i, q);
    }

    /* cycles per symbol over seconds, in Hz per second */
    drive = (loop.held_dnu_sum - start) * fs / (blocks * run->lanes / fs);
    lcr_channel_free(ch);
    return run->df_hz < 0.0 ? -drive : drive;
}
