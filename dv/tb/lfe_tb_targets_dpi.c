/* Figures of the looper-FE target runs, taken over DPI */
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

#include "lcr_rng.h"
#include "lfe_channel.h"

#define RING 64
#define TAP_SCALE 512.0

/*
 * 512 symbols per fitted gain: the fit takes 2 of 1024 real dimensions, which
 * shifts the MER by about 0.01 dB, and the gain, which the taps and a turning
 * SOP change slowly, stays constant within a window.
 */
#define WINDOW_BEATS 16

typedef struct {
    double count;
    double sum;
    double sum_sq;
} moments;

/* one complex gain fitted per window of WINDOW_BEATS beats, per tributary */
typedef struct {
    double corr_re[2], corr_im[2];
    double power;
    double symbols;
    double cross;
    int beats;
    double signal[2];
    double error[2];
    double joint[2];
    double windows;
} mer_meter;

typedef struct {
    int64_t clock;
    int64_t symbol[LFE_CHANNEL_MAX_LANES];
} input_slot;

typedef struct {
    lfe_channel *ch;
    int lanes;
    input_slot ring[RING];

    moments phi;
    moments sample;

    mer_meter output[2];
    mer_meter ideal[2];

    /* ideal receiver: a copy of the channel clocked with code 0 */
    int ideal_on;
    lfe_channel *shadow;
    int64_t shadow_clock;
    double ideal_timing_error;

    double xtalk_sum;
    double xtalk_worst;
    double xtalk_count;
} targets;

static void moments_add(moments *m, double x)
{
    m->count += 1.0;
    m->sum += x;
    m->sum_sq += x * x;
}

static double wrap(double x, double period)
{
    return x - period * floor(x / period + 0.5);
}

static void forget_inputs(targets *t)
{
    for (int k = 0; k < RING; k++)
        t->ring[k].clock = -1;
}

void *lfe_targets_new(void *channel, int lanes)
{
    targets *t = (targets *)calloc(1, sizeof(*t));

    if (!t)
        return NULL;
    t->ch = (lfe_channel *)channel;
    t->lanes = lanes;
    forget_inputs(t);
    return t;
}

/*
 * A new stream for the same measurement: the figures keep accumulating, so
 * runs with different static phases pool into one figure.
 */
void lfe_targets_attach(void *handle, void *channel)
{
    targets *t = (targets *)handle;

    t->ch = (lfe_channel *)channel;
    forget_inputs(t);
    if (t->shadow)
        lfe_channel_free(t->shadow);
    t->shadow = NULL;
    t->ideal_on = 0;
}

void lfe_targets_clear(void *handle)
{
    targets *t = (targets *)handle;

    memset(&t->phi, 0, sizeof(t->phi));
    memset(&t->sample, 0, sizeof(t->sample));
    memset(t->output, 0, sizeof(t->output));
    memset(t->ideal, 0, sizeof(t->ideal));
    t->ideal_timing_error = 0.0;
    t->xtalk_sum = 0.0;
    t->xtalk_worst = 0.0;
    t->xtalk_count = 0.0;
}

/* deterministic draws for the stimulus of a seed, uniform on [0, 1) */
double lfe_targets_uniform(int seed, int index)
{
    lcr_rng rng;
    double u = 0.0;

    lcr_rng_seed(&rng, 0x5EEDull * 1000003ull + (uint64_t)(uint32_t)seed);
    for (int k = 0; k <= index; k++)
        u = lcr_rng_uniform(&rng);
    return u;
}

double lfe_targets_sigma(void *channel)
{
    return lfe_channel_noise_sigma((lfe_channel *)channel);
}

void lfe_targets_sop_turn(void *channel, double rate_rad_s, double s1, double s2, double s3)
{
    lfe_ch_set_sop_rate(channel, rate_rad_s, s1, s2, s3);
}

/* MER windows */

/*
 * The carrier offset turns the outputs from symbol to symbol, so each output
 * is turned back by the channel's carrier phase at its symbol before the fit.
 */
static void derotate(const lfe_channel *ch, int64_t symbol, double *re, double *im)
{
    const lfe_channel_config *cfg = lfe_channel_config_of(ch);
    double cycles = cfg->freq_hz * (double)symbol / lfe_channel_symbol_rate(cfg->lanes)
                  + cfg->carrier_cycles;
    double theta = -6.283185307179586 * (cycles - floor(cycles));
    double c = cos(theta), s = sin(theta), x = *re;

    if (cfg->freq_hz == 0.0 && cfg->carrier_cycles == 0.0)
        return;
    *re = x * c - *im * s;
    *im = x * s + *im * c;
}

static void mer_take(mer_meter *m, double z_re, double z_im, const int d[2])
{
    for (int t = 0; t < 2; t++) {
        m->corr_re[t] += z_re * d[t];
        m->corr_im[t] += z_im * d[t];
    }
    m->power += z_re * z_re + z_im * z_im;
    m->symbols += 1.0;
    m->cross += d[0] * d[1];
}

/*
 * Each tributary alone gives the MER, with the other one as part of the
 * error. The crosstalk takes both gains from one joint fit, because the two
 * data streams alone correlate by about 1 / symbols in power.
 */
static void mer_close(mer_meter *m)
{
    double n = m->symbols, c = m->cross, det = n * n - c * c;

    if (n > 0.0) {
        for (int t = 0; t < 2; t++) {
            double signal = (m->corr_re[t] * m->corr_re[t] + m->corr_im[t] * m->corr_im[t]) / n;

            m->signal[t] += signal;
            m->error[t] += m->power - signal;
        }
        if (det > 0.0) {
            for (int t = 0; t < 2; t++) {
                double re = (n * m->corr_re[t] - c * m->corr_re[1 - t]) / det;
                double im = (n * m->corr_im[t] - c * m->corr_im[1 - t]) / det;

                m->joint[t] += re * re + im * im;
            }
        }
        m->windows += 1.0;
    }
    memset(m->corr_re, 0, sizeof(m->corr_re));
    memset(m->corr_im, 0, sizeof(m->corr_im));
    m->power = 0.0;
    m->symbols = 0.0;
    m->cross = 0.0;
    m->beats = 0;
}

static void mer_beat_done(mer_meter *m)
{
    if (++m->beats >= WINDOW_BEATS)
        mer_close(m);
}

static int mer_tributary(const mer_meter *m)
{
    return m->signal[1] * m->error[0] > m->signal[0] * m->error[1];
}

static double mer_db(const mer_meter *m)
{
    int t = mer_tributary(m);

    if (m->windows < 1.0 || m->error[t] <= 0.0)
        return NAN;
    return 10.0 * log10(m->signal[t] / m->error[t]);
}

/* power of the other tributary in an output against its own */
static double mer_crosstalk_db(const mer_meter *m)
{
    int t = mer_tributary(m);

    if (m->windows < 1.0 || m->joint[t] <= 0.0)
        return NAN;
    return 10.0 * log10(m->joint[1 - t] / m->joint[t]);
}

/* ideal receiver */

static void ideal_step(targets *t, int64_t clock)
{
    const lfe_beat *beat = NULL;
    int dual = lfe_channel_config_of(t->ch)->dual;

    if (!t->shadow) {
        t->shadow = lfe_channel_new(lfe_channel_config_of(t->ch));
        t->shadow_clock = 0;
        if (!t->shadow)
            return;
    }
    if (clock < t->shadow_clock)
        return;
    while (t->shadow_clock <= clock) {
        beat = lfe_channel_clock(t->shadow, 0);
        t->shadow_clock++;
    }
    if (!beat->valid)
        return;

    for (int k = 0; k < t->lanes; k++) {
        int j = 2 * k;
        double time = beat->time[j];
        int64_t symbol = (int64_t)floor(time + 0.5);
        double off = fabs(time - (double)symbol);
        lfe_complex jones[2][2];
        double v_re[2] = { beat->x[LFE_XI][j], beat->x[LFE_YI][j] };
        double v_im[2] = { beat->x[LFE_XQ][j], beat->x[LFE_YQ][j] };
        int d[2];

        if (off > t->ideal_timing_error)
            t->ideal_timing_error = off;
        d[0] = lfe_channel_symbol(t->shadow, 0, symbol);
        d[1] = lfe_channel_symbol(t->shadow, 1, symbol);
        lfe_channel_jones(t->shadow, time, jones);

        /* the Jones matrix is unitary, so its inverse is its conjugate transpose */
        for (int row = 0; row < (dual ? 2 : 1); row++) {
            double z_re = 0.0, z_im = 0.0;

            for (int col = 0; col < 2; col++) {
                double a = jones[col][row].re, b = -jones[col][row].im;

                z_re += a * v_re[col] - b * v_im[col];
                z_im += a * v_im[col] + b * v_re[col];
            }
            derotate(t->shadow, symbol, &z_re, &z_im);
            mer_take(&t->ideal[row], z_re, z_im, d);
        }
    }
    for (int row = 0; row < (dual ? 2 : 1); row++)
        mer_beat_done(&t->ideal[row]);
}

void lfe_targets_ideal(void *handle, int on)
{
    ((targets *)handle)->ideal_on = on;
}

/*
 * The beat of channel clock `clock` has just been produced. Its symbol
 * indices are kept for the output beats formed from it, and its sampling
 * error is taken over every on-time sample when `measure` is set.
 */
void lfe_targets_input(void *handle, long long clock, int measure)
{
    targets *t = (targets *)handle;
    input_slot *slot = &t->ring[clock % RING];

    slot->clock = clock;
    for (int k = 0; k < t->lanes; k++) {
        double time = lfe_ch_time(t->ch, 2 * k);

        slot->symbol[k] = (int64_t)floor(time + 0.5);
        if (measure)
            moments_add(&t->sample, lfe_ch_error_steps(t->ch, 2 * k));
    }
    if (measure && t->ideal_on)
        ideal_step(t, clock);
}

/*
 * The loop's demand phi (code steps, modulo 128) presented with the beat of
 * channel clock `clock` governs the beat L clocks later. The error is taken
 * late positive, as the sampling error is.
 */
void lfe_targets_phi(void *handle, long long clock, double phi_steps)
{
    targets *t = (targets *)handle;
    int latency = lfe_channel_config_of(t->ch)->latency;
    double ideal = lfe_channel_ideal_code(t->ch, clock + latency);

    moments_add(&t->phi, wrap(ideal - phi_steps, LFE_CODE_MODULUS));
}

/* an output beat (0 X, 1 Y) formed from the input beat of channel clock `clock` */
void lfe_targets_output(void *handle, int output, long long clock, const svBitVecVal *tdata)
{
    targets *t = (targets *)handle;
    const input_slot *slot = &t->ring[clock % RING];
    mer_meter *m = &t->output[output & 1];

    if (clock < 0 || slot->clock != clock)
        return;
    for (int k = 0; k < t->lanes; k++) {
        uint32_t lane = (tdata[k / 2] >> (16 * (k % 2))) & 0xFFFFu;
        double z_re = (int8_t)(lane & 0xFFu), z_im = (int8_t)(lane >> 8);
        int d[2];

        d[0] = lfe_channel_symbol(t->ch, 0, slot->symbol[k]);
        d[1] = lfe_channel_symbol(t->ch, 1, slot->symbol[k]);
        derotate(t->ch, slot->symbol[k], &z_re, &z_im);
        mer_take(m, z_re, z_im, d);
    }
    mer_beat_done(m);
}

/* crosstalk */

static double tap_field(const svBitVecVal *taps, int lsb)
{
    int32_t value = 0;

    for (int b = 0; b < 12; b++) {
        int bit = lsb + b;

        value |= (int32_t)((taps[bit / 32] >> (bit % 32)) & 1u) << b;
    }
    if (value & 0x800)
        value -= 0x1000;
    return value / TAP_SCALE;
}

/*
 * The live taps times the channel's Jones matrix at the time of the current
 * input beat give the gain from each tributary to each output. The worse
 * output counts, and two outputs on one tributary count as 0 dB.
 */
void lfe_targets_taps(void *handle, const svBitVecVal *taps)
{
    targets *t = (targets *)handle;
    lfe_complex w[2][2], jones[2][2];
    double power[2][2], worst = 0.0;
    int own[2];

    for (int k = 0; k < 4; k++) {
        w[k / 2][k % 2].re = tap_field(taps, 24 * k);
        w[k / 2][k % 2].im = tap_field(taps, 24 * k + 12);
    }
    lfe_channel_jones(t->ch, lfe_ch_time(t->ch, t->lanes & ~1), jones);

    for (int row = 0; row < 2; row++) {
        for (int col = 0; col < 2; col++) {
            double re = 0.0, im = 0.0;

            for (int k = 0; k < 2; k++) {
                re += w[row][k].re * jones[k][col].re - w[row][k].im * jones[k][col].im;
                im += w[row][k].re * jones[k][col].im + w[row][k].im * jones[k][col].re;
            }
            power[row][col] = re * re + im * im;
        }
        own[row] = power[row][1] > power[row][0];
        if (power[row][own[row]] <= 0.0) {
            worst = 1.0;
            continue;
        }
        if (power[row][1 - own[row]] / power[row][own[row]] > worst)
            worst = power[row][1 - own[row]] / power[row][own[row]];
    }
    if (own[0] == own[1])
        worst = 1.0;

    t->xtalk_sum += worst;
    t->xtalk_count += 1.0;
    if (worst > t->xtalk_worst)
        t->xtalk_worst = worst;
}

/* figures by name, NAN where nothing was measured */

static double rms(const moments *m)
{
    return m->count > 0.0 ? sqrt(m->sum_sq / m->count) : NAN;
}

static double mean(const moments *m)
{
    return m->count > 0.0 ? m->sum / m->count : NAN;
}

static double db(double ratio)
{
    return ratio > 0.0 ? 10.0 * log10(ratio) : -INFINITY;
}

double lfe_targets_figure(void *handle, const char *name)
{
    targets *t = (targets *)handle;

    if (!strcmp(name, "phi_rms"))
        return rms(&t->phi);
    if (!strcmp(name, "phi_mean"))
        return mean(&t->phi);
    if (!strcmp(name, "phi_count"))
        return t->phi.count;
    if (!strcmp(name, "sample_rms"))
        return rms(&t->sample);
    if (!strcmp(name, "sample_mean"))
        return mean(&t->sample);
    if (!strcmp(name, "sample_count"))
        return t->sample.count;
    if (!strcmp(name, "mer_x"))
        return mer_db(&t->output[0]);
    if (!strcmp(name, "mer_y"))
        return mer_db(&t->output[1]);
    if (!strcmp(name, "tributary_x"))
        return t->output[0].windows > 0.0 ? mer_tributary(&t->output[0]) : NAN;
    if (!strcmp(name, "tributary_y"))
        return t->output[1].windows > 0.0 ? mer_tributary(&t->output[1]) : NAN;
    if (!strcmp(name, "windows_x"))
        return t->output[0].windows;
    if (!strcmp(name, "windows_y"))
        return t->output[1].windows;
    if (!strcmp(name, "data_xtalk_x"))
        return mer_crosstalk_db(&t->output[0]);
    if (!strcmp(name, "data_xtalk_y"))
        return mer_crosstalk_db(&t->output[1]);
    if (!strcmp(name, "ideal_x"))
        return mer_db(&t->ideal[0]);
    if (!strcmp(name, "ideal_y"))
        return mer_db(&t->ideal[1]);
    if (!strcmp(name, "ideal_windows"))
        return t->ideal[0].windows;
    if (!strcmp(name, "ideal_timing_error"))
        return t->ideal_timing_error;
    if (!strcmp(name, "xtalk_mean"))
        return t->xtalk_count > 0.0 ? db(t->xtalk_sum / t->xtalk_count) : NAN;
    if (!strcmp(name, "xtalk_worst"))
        return t->xtalk_count > 0.0 ? db(t->xtalk_worst) : NAN;
    if (!strcmp(name, "xtalk_count"))
        return t->xtalk_count;
    return NAN;
}

#ifdef __cplusplus
}
#endif
