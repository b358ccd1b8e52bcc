/* Channel model for the looper-CR testbenches and the double model */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "lcr_channel.h"
#include "lcr_rng.h"

#define TWO_PI 6.283185307179586

typedef struct {
    int64_t symbol;
    double rate_hz_s;
} rate_change;

typedef struct {
    int64_t start;
    double depth_db;
    int64_t onset;
    int64_t duration;
    int64_t recovery;
} fade_event;

typedef struct {
    int64_t symbol;
    double cycles;
} phase_jump;

struct lcr_channel {
    lcr_channel_config cfg;
    lcr_rng data_rng;
    lcr_rng noise_rng;
    lcr_rng phase_rng;

    rate_change rates[LCR_CHANNEL_MAX_EVENTS];
    int rate_count;
    fade_event fades[LCR_CHANNEL_MAX_EVENTS];
    int fade_count;
    phase_jump jumps[LCR_CHANNEL_MAX_EVENTS];
    int jump_count;

    /* running state at the next symbol */
    int64_t symbol;
    int64_t turns;
    double fraction;
    int previous_d;
    int64_t segment_start;
    double segment_freq;
    double segment_rate;

    /* last beat */
    int lanes_made;
    int64_t first_symbol;
    double phase[LCR_CHANNEL_MAX_LANES];
    double frequency[LCR_CHANNEL_MAX_LANES];
    double fade_db[LCR_CHANNEL_MAX_LANES];
    int bit[LCR_CHANNEL_MAX_LANES];
    int d[LCR_CHANNEL_MAX_LANES];
    double sample_i[LCR_CHANNEL_MAX_LANES];
    double sample_q[LCR_CHANNEL_MAX_LANES];
    int8_t code_i[LCR_CHANNEL_MAX_LANES];
    int8_t code_q[LCR_CHANNEL_MAX_LANES];
};

double lcr_channel_symbol_rate(int lanes)
{
    return LCR_CHANNEL_BEAT_RATE * lanes;
}

void lcr_channel_defaults(lcr_channel_config *cfg)
{
    memset(cfg, 0, sizeof(*cfg));
    cfg->lanes = LCR_CHANNEL_LANES;
    cfg->esn0_db = 10.0;
    cfg->noise = 1;
    cfg->scale_lsb = 24.0;
    cfg->seed = 1;
}

lcr_channel *lcr_channel_new(const lcr_channel_config *cfg)
{
    lcr_channel *ch = calloc(1, sizeof(*ch));
    double start;

    if (!ch)
        return NULL;
    ch->cfg = *cfg;
    if (ch->cfg.lanes < 1 || ch->cfg.lanes > LCR_CHANNEL_MAX_LANES)
        ch->cfg.lanes = LCR_CHANNEL_LANES;

    /* separate streams, so a noise setting never changes the data */
    lcr_rng_seed(&ch->data_rng, cfg->seed * 3 + 0);
    lcr_rng_seed(&ch->noise_rng, cfg->seed * 3 + 1);
    lcr_rng_seed(&ch->phase_rng, cfg->seed * 3 + 2);

    start = cfg->phase_cycles - floor(cfg->phase_cycles);
    ch->turns = (int64_t)floor(cfg->phase_cycles);
    ch->fraction = start;
    ch->previous_d = 1;
    ch->segment_freq = cfg->freq_hz;
    ch->segment_rate = cfg->rate_hz_s;
    return ch;
}

void lcr_channel_free(lcr_channel *ch)
{
    free(ch);
}

int lcr_channel_add_rate(lcr_channel *ch, int64_t symbol, double rate_hz_s)
{
    int k;

    if (ch->rate_count >= LCR_CHANNEL_MAX_EVENTS)
        return -1;

    /* keep the table sorted by symbol */
    k = ch->rate_count++;
    while (k > 0 && ch->rates[k - 1].symbol > symbol) {
        ch->rates[k] = ch->rates[k - 1];
        k--;
    }
    ch->rates[k].symbol = symbol;
    ch->rates[k].rate_hz_s = rate_hz_s;
    return 0;
}

int lcr_channel_add_fade(lcr_channel *ch, int64_t start, double depth_db,
                         int64_t onset, int64_t duration, int64_t recovery)
{
    fade_event *fade;

    if (ch->fade_count >= LCR_CHANNEL_MAX_EVENTS)
        return -1;
    fade = &ch->fades[ch->fade_count++];
    fade->start = start;
    fade->depth_db = fabs(depth_db);
    fade->onset = onset > 0 ? onset : 0;
    fade->duration = duration > 0 ? duration : 0;
    fade->recovery = recovery > 0 ? recovery : 0;
    return 0;
}

int lcr_channel_add_phase_jump(lcr_channel *ch, int64_t symbol, double cycles)
{
    if (ch->jump_count >= LCR_CHANNEL_MAX_EVENTS)
        return -1;
    ch->jumps[ch->jump_count].symbol = symbol;
    ch->jumps[ch->jump_count].cycles = cycles;
    ch->jump_count++;
    return 0;
}

static double fade_gain_db(const lcr_channel *ch, int64_t n)
{
    double total = 0.0;

    for (int k = 0; k < ch->fade_count; k++) {
        const fade_event *f = &ch->fades[k];
        int64_t t = n - f->start;

        if (t < 0)
            continue;
        if (t < f->onset) {
            total -= f->depth_db * (double)(t + 1) / (double)f->onset;
            continue;
        }
        t -= f->onset;
        if (t < f->duration) {
            total -= f->depth_db;
            continue;
        }
        t -= f->duration;
        if (t < f->recovery)
            total -= f->depth_db * (1.0 - (double)(t + 1) / (double)f->recovery);
    }
    return total;
}

static double frequency_at(const lcr_channel *ch, int64_t n)
{
    return ch->segment_freq
         + ch->segment_rate * (double)(n - ch->segment_start)
         / lcr_channel_symbol_rate(ch->cfg.lanes);
}

static void make_beat(lcr_channel *ch, int lanes)
{
    const double rho = pow(10.0, ch->cfg.esn0_db / 10.0);
    const double fs = lcr_channel_symbol_rate(ch->cfg.lanes);
    double amplitude, sigma;

    if (lanes < 1)
        lanes = 1;
    if (lanes > LCR_CHANNEL_MAX_LANES)
        lanes = LCR_CHANNEL_MAX_LANES;

    /* unit total power at zero fade */
    if (ch->cfg.noise) {
        amplitude = sqrt(rho / (1.0 + rho));
        sigma = sqrt(0.5 / (1.0 + rho));
    } else {
        amplitude = 1.0;
        sigma = 0.0;
    }

    ch->lanes_made = lanes;
    ch->first_symbol = ch->symbol;

    for (int k = 0; k < lanes; k++) {
        int64_t n = ch->symbol;
        double f_now, f_next, step, carrier, gain_db, gain, c, s, noise_i, noise_q;
        int b;

        /* rate changes keep the frequency continuous */
        for (int r = 0; r < ch->rate_count; r++) {
            if (ch->rates[r].symbol == n) {
                ch->segment_freq = frequency_at(ch, n);
                ch->segment_start = n;
                ch->segment_rate = ch->rates[r].rate_hz_s;
            }
        }
        for (int j = 0; j < ch->jump_count; j++)
            if (ch->jumps[j].symbol == n)
                ch->fraction += ch->jumps[j].cycles;

        /* data */
        b = (int)(lcr_rng_next(&ch->data_rng) >> 63);
        ch->previous_d = b ? -ch->previous_d : ch->previous_d;

        /* carrier */
        carrier = (double)ch->turns + ch->fraction;
        f_now = frequency_at(ch, n);
        gain_db = fade_gain_db(ch, n);
        gain = ch->fade_count ? pow(10.0, gain_db / 20.0) : 1.0;
        c = cos(TWO_PI * ch->fraction);
        s = sin(TWO_PI * ch->fraction);
        noise_i = sigma * lcr_rng_gauss(&ch->noise_rng);
        noise_q = sigma * lcr_rng_gauss(&ch->noise_rng);

        ch->bit[k] = b;
        ch->d[k] = ch->previous_d;
        ch->phase[k] = carrier;
        ch->frequency[k] = f_now;
        ch->fade_db[k] = gain_db;
        ch->sample_i[k] = amplitude * gain * ch->previous_d * c + noise_i;
        ch->sample_q[k] = amplitude * gain * ch->previous_d * s + noise_q;

        /* advance; trapezoid is exact for a linear frequency */
        f_next = frequency_at(ch, n + 1);
        step = 0.5 * (f_now + f_next) / fs;
        if (ch->cfg.linewidth_hz > 0.0)
            step += sqrt(ch->cfg.linewidth_hz / (TWO_PI * fs))
                  * lcr_rng_gauss(&ch->phase_rng);
        ch->fraction += step;
        if (ch->fraction >= 1.0 || ch->fraction < 0.0) {
            double whole = floor(ch->fraction);

            ch->turns += (int64_t)whole;
            ch->fraction -= whole;
        }
        ch->symbol++;
    }
}

static int8_t quantize(double x, double scale)
{
    double v = x * scale;

    if (v > 127.0)
        v = 127.0;
    if (v < -128.0)
        v = -128.0;
    return (int8_t)lround(v);
}

void lcr_channel_beat(lcr_channel *ch, int8_t i[], int8_t q[], int lanes)
{
    make_beat(ch, lanes);
    for (int k = 0; k < ch->lanes_made; k++) {
        ch->code_i[k] = quantize(ch->sample_i[k], ch->cfg.scale_lsb);
        ch->code_q[k] = quantize(ch->sample_q[k], ch->cfg.scale_lsb);
        if (i)
            i[k] = ch->code_i[k];
        if (q)
            q[k] = ch->code_q[k];
    }
}

void lcr_channel_beat_double(lcr_channel *ch, double i[], double q[], int lanes)
{
    make_beat(ch, lanes);
    for (int k = 0; k < ch->lanes_made; k++) {
        i[k] = ch->sample_i[k];
        q[k] = ch->sample_q[k];
    }
}

static int lane_ok(const lcr_channel *ch, int lane)
{
    return lane >= 0 && lane < ch->lanes_made;
}

double lcr_channel_phase(const lcr_channel *ch, int lane)
{
    return lane_ok(ch, lane) ? ch->phase[lane] : 0.0;
}

double lcr_channel_frequency(const lcr_channel *ch, int lane)
{
    return lane_ok(ch, lane) ? ch->frequency[lane] : 0.0;
}

int lcr_channel_bit(const lcr_channel *ch, int lane)
{
    return lane_ok(ch, lane) ? ch->bit[lane] : 0;
}

int lcr_channel_symbol(const lcr_channel *ch, int lane)
{
    return lane_ok(ch, lane) ? ch->d[lane] : 1;
}

double lcr_channel_fade_db(const lcr_channel *ch, int lane)
{
    return lane_ok(ch, lane) ? ch->fade_db[lane] : 0.0;
}

int64_t lcr_channel_first_symbol(const lcr_channel *ch)
{
    return ch->first_symbol;
}

double lcr_channel_signal_amplitude(const lcr_channel *ch)
{
    double rho = pow(10.0, ch->cfg.esn0_db / 10.0);

    return ch->cfg.noise ? sqrt(rho / (1.0 + rho)) : 1.0;
}

/* DPI view */
void *lcr_ch_new(double esn0_db, double freq_hz, int seed)
{
    lcr_channel_config cfg;

    lcr_channel_defaults(&cfg);
    cfg.esn0_db = esn0_db;
    cfg.freq_hz = freq_hz;
    cfg.seed = (uint64_t)(uint32_t)seed;
    return lcr_channel_new(&cfg);
}

void lcr_ch_free(void *handle)
{
    lcr_channel_free(handle);
}

/* Settings made before the first beat apply from symbol 0. */
void lcr_ch_set_noise(void *handle, int on)
{
    ((lcr_channel *)handle)->cfg.noise = on;
}

void lcr_ch_set_linewidth(void *handle, double linewidth_hz)
{
    ((lcr_channel *)handle)->cfg.linewidth_hz = linewidth_hz;
}

void lcr_ch_set_scale(void *handle, double scale_lsb)
{
    ((lcr_channel *)handle)->cfg.scale_lsb = scale_lsb;
}

void lcr_ch_set_phase(void *handle, double phase_cycles)
{
    lcr_channel *ch = handle;

    ch->turns = (int64_t)floor(phase_cycles);
    ch->fraction = phase_cycles - floor(phase_cycles);
}

void lcr_ch_set_lanes(void *handle, int lanes)
{
    if (lanes >= 1 && lanes <= LCR_CHANNEL_MAX_LANES)
        ((lcr_channel *)handle)->cfg.lanes = lanes;
}

int lcr_ch_add_rate(void *handle, long long symbol, double rate_hz_s)
{
    return lcr_channel_add_rate(handle, symbol, rate_hz_s);
}

int lcr_ch_add_fade(void *handle, long long start, double depth_db,
                    long long onset, long long duration, long long recovery)
{
    return lcr_channel_add_fade(handle, start, depth_db, onset, duration, recovery);
}

int lcr_ch_add_phase_jump(void *handle, long long symbol, double cycles)
{
    return lcr_channel_add_phase_jump(handle, symbol, cycles);
}

void lcr_ch_beat(void *handle)
{
    lcr_channel *ch = handle;

    lcr_channel_beat(ch, NULL, NULL, ch->cfg.lanes);
}

int lcr_ch_i(void *handle, int lane)
{
    lcr_channel *ch = handle;

    return lane_ok(ch, lane) ? ch->code_i[lane] : 0;
}

int lcr_ch_q(void *handle, int lane)
{
    lcr_channel *ch = handle;

    return lane_ok(ch, lane) ? ch->code_q[lane] : 0;
}

int lcr_ch_bit(void *handle, int lane)
{
    return lcr_channel_bit(handle, lane);
}

int lcr_ch_symbol(void *handle, int lane)
{
    return lcr_channel_symbol(handle, lane);
}

double lcr_ch_phase(void *handle, int lane)
{
    return lcr_channel_phase(handle, lane);
}

double lcr_ch_frequency(void *handle, int lane)
{
    return lcr_channel_frequency(handle, lane);
}

long long lcr_ch_first_symbol(void *handle)
{
    return lcr_channel_first_symbol(handle);
}
