/* Double-precision model of the looper-FE timing loop */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "lcr_rng.h"
#include "lfe_coeffs.h"
#include "lfe_double.h"

#define STEPS LFE_CH_STEPS_PER_SYMBOL

void lfe_loop_defaults(lfe_loop_config *cfg)
{
    memset(cfg, 0, sizeof(*cfg));
    cfg->lanes = LFE_CHANNEL_LANES;
    cfg->max_step = 2;
    cfg->anti_windup = 1;
    cfg->internal_delay = 7;
    cfg->level_shift = 6;
    cfg->lock_shift = 10;
    cfg->closed = 1;
}

void lfe_loop_init(lfe_loop *loop, const lfe_loop_config *cfg)
{
    memset(loop, 0, sizeof(*loop));
    loop->cfg = *cfg;
    if (loop->cfg.internal_delay < 1)
        loop->cfg.internal_delay = 1;
    if (loop->cfg.internal_delay > LFE_MAX_DELAY)
        loop->cfg.internal_delay = LFE_MAX_DELAY;
    if (loop->cfg.max_step < 1)
        loop->cfg.max_step = 1;
}

static double clamp(double x, double low, double high)
{
    return x < low ? low : x > high ? high : x;
}

static double average(double old, double value, int shift)
{
    return old + ldexp(value - old, -shift);
}

/* Gardner term of one polarization: Re{conj(mid) (on - before)} */
static double gardner(double on_i, double on_q, double mid_i, double mid_q,
                      double before_i, double before_q)
{
    return mid_i * (on_i - before_i) + mid_q * (on_q - before_q);
}

void lfe_loop_block(lfe_loop *loop, const lfe_beat *beat)
{
    const lfe_loop_config *cfg = &loop->cfg;
    const int lanes = cfg->lanes;
    const int stages = cfg->internal_delay - 1;
    const double max_step = cfg->max_step;
    double u = 0.0, update_u = 0.0, phi, nu;
    int valid = beat->valid, update_valid;

    /* level, detector and lock statistic */
    if (valid) {
        double power = 0.0, on = 0.0, mid = 0.0, sum = 0.0;

        for (int conv = 0; conv < 4; conv++)
            for (int j = 0; j < 2 * lanes; j++) {
                double p = beat->x[conv][j] * beat->x[conv][j];

                power += p;
                if (j & 1)
                    mid += p;
                else
                    on += p;
            }
        power /= 8.0 * lanes;
        if (!loop->level_started) {
            loop->level = power;
            loop->level_started = 1;
        } else {
            loop->level = average(loop->level, power, cfg->level_shift);
        }
        if (!loop->lock_started) {
            loop->on_power = on;
            loop->mid_power = mid;
            loop->lock_started = 1;
        } else {
            loop->on_power = average(loop->on_power, on, cfg->lock_shift);
            loop->mid_power = average(loop->mid_power, mid, cfg->lock_shift);
        }

        for (int pol = 0; pol < 2; pol++) {
            const double *xi = beat->x[2 * pol], *xq = beat->x[2 * pol + 1];

            /* the first symbol takes its earlier samples from the last beat */
            if (loop->previous_valid)
                sum += gardner(xi[0], xq[0],
                               loop->previous[2 * pol][1], loop->previous[2 * pol + 1][1],
                               loop->previous[2 * pol][0], loop->previous[2 * pol + 1][0]);
            for (int k = 1; k < lanes; k++)
                sum += gardner(xi[2 * k], xq[2 * k], xi[2 * k - 1], xq[2 * k - 1],
                               xi[2 * k - 2], xq[2 * k - 2]);
        }
        u = loop->level > 0.0 ? sum / (lanes * loop->level) : 0.0;

        for (int conv = 0; conv < 4; conv++) {
            loop->previous[conv][0] = beat->x[conv][2 * lanes - 2];
            loop->previous[conv][1] = beat->x[conv][2 * lanes - 1];
        }
    }
    loop->previous_valid = valid;
    loop->u = u;
    loop->u_valid = valid;

    if (!cfg->closed)
        return;

    /* pipeline to the filter */
    if (stages > 0) {
        int slot = loop->delay_head;

        update_u = loop->delay_u[slot];
        update_valid = loop->delay_valid[slot];
        loop->delay_u[slot] = u;
        loop->delay_valid[slot] = valid;
        loop->delay_head = (slot + 1) % stages;
    } else {
        update_u = u;
        update_valid = valid;
    }

    /* a block without valid samples keeps turning at the held rate */
    if (update_valid) {
        phi = loop->phi + cfg->kp * update_u + loop->nu;
        nu = loop->nu + cfg->ki * update_u;
    } else {
        phi = loop->phi + loop->nu;
        nu = loop->nu;
    }

    /* the port code follows round(phi) within MAX_STEP */
    loop->code += (int64_t)clamp((double)llround(phi) - (double)loop->code,
                                 -max_step, max_step);

    if (cfg->anti_windup) {
        phi = clamp(phi, (double)loop->code - max_step, (double)loop->code + max_step);
        nu = clamp(nu, -max_step, max_step);
    }
    loop->phi = phi;
    loop->nu = nu;
}

int lfe_loop_port_code(const lfe_loop *loop)
{
    return (int)(loop->code & (LFE_CODE_MODULUS - 1));
}

double lfe_loop_lock_statistic(const lfe_loop *loop)
{
    double total = loop->on_power + loop->mid_power;

    return total > 0.0 ? (loop->on_power - loop->mid_power) / total : 0.0;
}

double lfe_detector_curve(const lfe_channel *ch, double tau)
{
    const int span = lfe_channel_config_of(ch)->span;
    double sum = 0.0;

    /* E[y(a) y(b)] = sum_m p(a - m) p(b - m) for unit independent symbols */
    for (int m = -span - 2; m <= span + 2; m++) {
        double mid = lfe_channel_pulse(ch, tau - 0.5 - m);

        sum += mid * (lfe_channel_pulse(ch, tau - m) - lfe_channel_pulse(ch, tau - 1.0 - m));
    }
    return sum;
}

double lfe_detector_ku(const lfe_channel_config *cfg)
{
    lfe_channel *ch = lfe_channel_new(cfg);
    const double h = 1e-4;
    double slope, ku;

    if (!ch)
        return NAN;
    slope = (lfe_detector_curve(ch, h) - lfe_detector_curve(ch, -h)) / (2.0 * h);
    ku = (cfg->dual ? 2.0 : 1.0) * slope / (STEPS * lfe_channel_expected_power(ch));
    lfe_channel_free(ch);
    return ku;
}

void lfe_run_defaults(lfe_run_config *run)
{
    memset(run, 0, sizeof(*run));
    lfe_channel_defaults(&run->channel);
    run->channel.random_jones = 1;
    lfe_loop_defaults(&run->loop);
    run->bl_hz = 400e3;
    run->xi = 0.7071;
    run->ku = NAN;
    run->blocks = 1 << 14;
    run->seeds = 1;
}

int lfe_run_gains(lfe_run_config *run)
{
    lfe_coeffs c;
    double ku = isnan(run->ku) ? lfe_detector_ku(&run->channel) : run->ku;
    int status = lfe_coeffs_compute(&c, run->bl_hz, run->xi, ku);

    run->loop.kp = c.kp;
    run->loop.ki = c.ki;
    run->loop.lanes = run->channel.lanes;
    return status;
}

static double wrap_symbol(double steps)
{
    return steps - STEPS * floor(steps / STEPS + 0.5);
}

static double beat_error(const lfe_channel *ch, const lfe_beat *beat)
{
    double sum = 0.0;
    int count = 0;

    for (int j = 0; j < beat->samples; j += 2) {
        sum += lfe_channel_error_steps(ch, j);
        count++;
    }
    return sum / count;
}

void lfe_run_pullin(const lfe_run_config *run, lfe_pullin_result *r)
{
    lfe_run_config local = *run;
    lfe_channel *ch;
    lfe_loop loop;
    lcr_rng rng;
    int64_t held = 0;

    /* the initial phase has its own stream, so the channel data stay put */
    lcr_rng_seed(&rng, run->channel.seed * 7 + 5);
    local.channel.start_symbols = lcr_rng_uniform(&rng);
    lfe_run_gains(&local);

    memset(r, 0, sizeof(*r));
    r->lock_block = -1;
    r->start_symbols = local.channel.start_symbols;

    ch = lfe_channel_new(&local.channel);
    lfe_loop_init(&loop, &local.loop);
    r->rate = lfe_channel_code_rate(ch);

    for (int64_t n = 0; n < local.blocks + LFE_LOCK_HOLD_BLOCKS; n++) {
        const lfe_beat *beat = lfe_channel_clock(ch, lfe_loop_port_code(&loop));
        double backlog;

        lfe_loop_block(&loop, beat);
        backlog = fabs((double)llround(loop.phi) - (double)loop.code);
        if (backlog > r->worst_backlog)
            r->worst_backlog = backlog;

        if (fabs(beat_error(ch, beat)) < LFE_LOCK_WINDOW_STEPS) {
            held++;
            if (held == LFE_LOCK_HOLD_BLOCKS) {
                r->lock_block = n + 1 - LFE_LOCK_HOLD_BLOCKS;
                break;
            }
        } else {
            held = 0;
        }
        if (n + 1 - held >= local.blocks)
            break;
    }
    r->final_nu = loop.nu;
    lfe_channel_free(ch);
}

/*
 * Open loop at a static offset of exactly the given steps, 0 ppm, code held
 * at 0. The detector noise density at zero frequency is the variance of u
 * plus twice its autocovariance over the lags the pulse can reach.
 */
static void open_loop(const lfe_run_config *run, double offset_steps, int64_t blocks,
                      double *mean, double *density)
{
    lfe_run_config local = *run;
    lfe_channel *ch;
    lfe_loop loop;
    int lags = 2 + (local.channel.span + 8) / local.channel.lanes;
    double *history;
    double sum = 0.0, cov[LFE_MAX_DELAY + 1] = { 0.0 };
    int64_t count = 0;

    if (lags > LFE_MAX_DELAY)
        lags = LFE_MAX_DELAY;
    local.channel.ppm = 0.0;
    local.channel.start_symbols = offset_steps / STEPS;
    local.loop.closed = 0;
    local.loop.lanes = local.channel.lanes;

    ch = lfe_channel_new(&local.channel);
    lfe_loop_init(&loop, &local.loop);
    history = (double *)calloc((size_t)blocks, sizeof(double));

    /* settle the level first */
    for (int n = 0; n < 4 << local.loop.level_shift; n++)
        lfe_loop_block(&loop, lfe_channel_clock(ch, 0));
    for (int64_t n = 0; n < blocks; n++) {
        lfe_loop_block(&loop, lfe_channel_clock(ch, 0));
        history[n] = loop.u;
        sum += loop.u;
        count++;
    }
    *mean = sum / (double)count;

    if (density) {
        for (int lag = 0; lag <= lags; lag++) {
            double acc = 0.0;

            for (int64_t n = lag; n < blocks; n++)
                acc += (history[n] - *mean) * (history[n - lag] - *mean);
            cov[lag] = acc / (double)(blocks - lag);
        }
        *density = cov[0];
        for (int lag = 1; lag <= lags; lag++)
            *density += 2.0 * cov[lag];
    }
    free(history);
    lfe_channel_free(ch);
}

void lfe_measure_detector(const lfe_run_config *run, int64_t blocks, lfe_detector_stats *s)
{
    const double h = 4.0;
    double plus, minus;

    s->ku = lfe_detector_ku(&run->channel);
    open_loop(run, 0.0, blocks, &s->u_mean, &s->su0);

    /* common random numbers: the same seed on both sides */
    open_loop(run, h, blocks / 4, &plus, NULL);
    open_loop(run, -h, blocks / 4, &minus, NULL);
    s->ku_measured = (plus - minus) / (2.0 * h);
}

static int64_t warmup_blocks(const lfe_run_config *run)
{
    double blt = run->bl_hz / LFE_BLOCK_RATE;
    int64_t w = (int64_t)(4.0 / blt);

    if (run->warmup > 0)
        return run->warmup;
    return w > 4096 ? w : 4096;
}

/*
 * The loop starts on time with the true rate, so the warm-up only settles
 * the noise. Each seed draws its own static phase within one code step,
 * because at 0 ppm the code dither depends on where the symbol centre
 * falls between two steps.
 */
void lfe_run_jitter(const lfe_run_config *run, lfe_jitter_result *r)
{
    lfe_run_config local = *run;
    const int latency = local.channel.latency;
    const int seeds = local.seeds > 0 ? local.seeds : 1;
    const int64_t per_seed = local.blocks / seeds;
    double phi_sum = 0.0, phi_square = 0.0, sample_sum = 0.0, sample_square = 0.0;
    double seed_variance[64], spread = 0.0, s = 0.0;
    int64_t sample_count = 0;

    memset(r, 0, sizeof(*r));
    lfe_run_gains(&local);
    lfe_measure_detector(&local, 1 << 16, &r->detector);
    r->blt = local.bl_hz / LFE_BLOCK_RATE;
    r->theory = 2.0 * r->blt * r->detector.su0 / (r->detector.ku * r->detector.ku);
    r->warmup = warmup_blocks(&local);
    r->blocks = per_seed * seeds;

    for (int seed = 0; seed < seeds && seed < 64; seed++) {
        lfe_run_config one = local;
        lfe_channel *ch;
        lfe_loop loop;
        lcr_rng rng;
        double previous = 0.0, square = 0.0;

        one.channel.seed = local.channel.seed + (uint64_t)seed;
        lcr_rng_seed(&rng, one.channel.seed * 7 + 5);
        one.channel.start_symbols = lcr_rng_uniform(&rng) / STEPS;
        ch = lfe_channel_new(&one.channel);
        lfe_loop_init(&loop, &one.loop);
        s = lfe_channel_code_rate(ch);
        loop.nu = s;

        for (int64_t n = 0; n < r->warmup + per_seed; n++) {
            const lfe_beat *beat = lfe_channel_clock(ch, lfe_loop_port_code(&loop));
            double phi_error;

            lfe_loop_block(&loop, beat);

            /* phi after clock n sets the code of clock n + 1, which samples beat n + 1 + L */
            phi_error = wrap_symbol(loop.phi - lfe_channel_ideal_code(ch, n + 1 + latency));
            if (n > 0 && fabs(phi_error - previous) > STEPS / 2)
                r->slips += n >= r->warmup;
            previous = phi_error;
            if (n < r->warmup)
                continue;

            phi_sum += phi_error;
            square += phi_error * phi_error;
            for (int j = 0; j < beat->samples; j += 2) {
                double e = lfe_channel_error_steps(ch, j);

                sample_sum += e;
                sample_square += e * e;
                sample_count++;
            }
        }
        phi_square += square;
        seed_variance[seed] = square / (double)per_seed;
        lfe_channel_free(ch);
    }

    r->code_term = 1.0 / 6.0 + s * s / 12.0;
    r->phi_mean = phi_sum / (double)r->blocks;
    r->phi_rms = sqrt(phi_square / (double)r->blocks);
    r->sample_mean = sample_sum / (double)sample_count;
    r->sample_rms = sqrt(sample_square / (double)sample_count);

    /* spread of the per-seed variances, as a standard error in dB */
    if (seeds > 1) {
        double mean = phi_square / (double)r->blocks;

        for (int seed = 0; seed < seeds && seed < 64; seed++)
            spread += (seed_variance[seed] - mean) * (seed_variance[seed] - mean);
        spread = sqrt(spread / (seeds - 1) / seeds);
        r->spread_db = 10.0 * log10(1.0 + spread / mean);
    }
}

static void free_run(const lfe_run_config *run, double start, double ppm, int64_t blocks,
                     double *mean, double *high)
{
    lfe_run_config local = *run;
    lfe_channel *ch;
    lfe_loop loop;
    int64_t settle = 8 << local.loop.lock_shift;
    double sum = 0.0;

    local.channel.start_symbols = start;
    local.channel.ppm = ppm;
    local.loop.closed = 0;
    local.loop.lanes = local.channel.lanes;
    ch = lfe_channel_new(&local.channel);
    lfe_loop_init(&loop, &local.loop);
    *high = -1.0;
    for (int64_t n = 0; n < settle + blocks; n++) {
        double stat;

        lfe_loop_block(&loop, lfe_channel_clock(ch, 0));
        if (n < settle)
            continue;
        stat = lfe_loop_lock_statistic(&loop);
        sum += stat;
        if (stat > *high)
            *high = stat;
    }
    *mean = sum / (double)blocks;
    lfe_channel_free(ch);
}

void lfe_run_lock(const lfe_run_config *run, lfe_lock_result *r)
{
    lfe_run_config local = *run;
    lfe_channel *ch;
    lfe_loop loop;
    int64_t settle = warmup_blocks(&local);
    double sum = 0.0, high;

    memset(r, 0, sizeof(*r));
    lfe_run_gains(&local);

    /* locked: the tracking loop started on time */
    local.channel.start_symbols = 0.0;
    ch = lfe_channel_new(&local.channel);
    lfe_loop_init(&loop, &local.loop);
    loop.nu = lfe_channel_code_rate(ch);
    r->locked_min = 1.0;
    for (int64_t n = 0; n < settle + local.blocks; n++) {
        double stat;

        lfe_loop_block(&loop, lfe_channel_clock(ch, lfe_loop_port_code(&loop)));
        if (n < settle)
            continue;
        stat = lfe_loop_lock_statistic(&loop);
        sum += stat;
        if (stat < r->locked_min)
            r->locked_min = stat;
    }
    r->locked_mean = sum / (double)local.blocks;
    lfe_channel_free(ch);

    free_run(&local, 0.0, local.channel.ppm, local.blocks, &r->free_mean, &r->free_max);
    free_run(&local, 0.5, 0.0, local.blocks / 4, &r->odd_mean, &high);
}
