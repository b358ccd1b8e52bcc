/* Channel model for the looper-FE testbenches and the double model */
#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "lcr_rng.h"
#include "lfe_channel.h"

#define PI 3.141592653589793
#define TWO_PI 6.283185307179586
#define HISTORY_MASK (LFE_CHANNEL_HISTORY - 1)
#define CODE_RING 16

typedef struct {
    int64_t start;
    double depth_db;
    int64_t edge;
    int64_t length;
} fade_event;

typedef struct {
    int64_t start;
    int64_t count;
} missing_event;

struct lfe_channel {
    lfe_channel_config cfg;
    lcr_rng data_rng;
    lcr_rng noise_rng;
    lcr_rng phase_rng;
    lcr_rng sop_rng;

    fade_event fades[LFE_CHANNEL_MAX_EVENTS];
    int fade_count;
    missing_event missing[LFE_CHANNEL_MAX_EVENTS];
    int missing_count;

    /* derived at setup */
    double symbol_rate;
    double sample_spacing;      /* symbols per sample at code 0 */
    double sigma;
    double mid_power;
    double expected_power;
    double scale;
    double axis[3];
    lfe_complex j0[2][2];

    /* synthesizer */
    int presented[CODE_RING];
    int applied_code;
    int64_t code_total;

    /* transmitted symbols */
    int64_t next_symbol;
    int previous_d[2];
    int8_t d[2][LFE_CHANNEL_HISTORY];
    uint8_t b[2][LFE_CHANNEL_HISTORY];

    /* carrier */
    double noise_phase;
    double last_time;
    int have_time;

    /* the last samples of each converter, for the skew */
    int8_t skew_line[4][LFE_CHANNEL_MAX_SKEW + 1];

    int64_t clock;
    lfe_beat beat;
};

double lfe_channel_symbol_rate(int lanes)
{
    return LFE_CHANNEL_BEAT_RATE * lanes;
}

void lfe_channel_defaults(lfe_channel_config *cfg)
{
    memset(cfg, 0, sizeof(*cfg));
    cfg->lanes = LFE_CHANNEL_LANES;
    cfg->dual = 1;
    cfg->esn0_db = 10.0;
    cfg->noise = 1;
    cfg->rolloff = 0.5;
    cfg->span = 16;
    cfg->latency = 8;
    cfg->jones[0][0].re = 1.0;
    cfg->jones[1][1].re = 1.0;
    cfg->sop_axis[2] = 1.0;
    cfg->rms_lsb = 24.0;
    cfg->seed = 1;
}

/* raised cosine, one symbol per unit of t */
static double raised_cosine(double beta, double t)
{
    double x = 2.0 * beta * t;
    double sinc = fabs(t) < 1e-12 ? 1.0 : sin(PI * t) / (PI * t);

    if (fabs(1.0 - x * x) < 1e-9)
        return 0.25 * PI * sin(PI / (2.0 * beta)) / (PI / (2.0 * beta));
    return sinc * cos(PI * beta * t) / (1.0 - x * x);
}

double lfe_channel_pulse(const lfe_channel *ch, double t)
{
    if (fabs(t) > 0.5 * ch->cfg.span)
        return 0.0;
    return raised_cosine(ch->cfg.rolloff, t);
}

static void setup(lfe_channel *ch)
{
    lfe_channel_config *cfg = &ch->cfg;
    double rho = pow(10.0, cfg->esn0_db / 10.0);
    double tributaries = cfg->dual ? 2.0 : 1.0;
    double norm;

    if (cfg->lanes < 1 || cfg->lanes > LFE_CHANNEL_MAX_LANES)
        cfg->lanes = LFE_CHANNEL_LANES;
    if (cfg->latency < 1)
        cfg->latency = 1;
    if (cfg->latency > LFE_CHANNEL_MAX_LATENCY)
        cfg->latency = LFE_CHANNEL_MAX_LATENCY;
    if (cfg->span < 2)
        cfg->span = 2;
    for (int c = 0; c < 4; c++) {
        if (cfg->skew[c] < 0)
            cfg->skew[c] = 0;
        if (cfg->skew[c] > LFE_CHANNEL_MAX_SKEW)
            cfg->skew[c] = LFE_CHANNEL_MAX_SKEW;
    }

    /* separate streams, so a noise or SOP setting never changes the data */
    lcr_rng_seed(&ch->data_rng, cfg->seed * 5 + 0);
    lcr_rng_seed(&ch->noise_rng, cfg->seed * 5 + 1);
    lcr_rng_seed(&ch->phase_rng, cfg->seed * 5 + 2);
    lcr_rng_seed(&ch->sop_rng, cfg->seed * 5 + 3);

    ch->symbol_rate = lfe_channel_symbol_rate(cfg->lanes);
    ch->sample_spacing = 0.5 * (1.0 + 1e-6 * cfg->ppm);
    ch->sigma = cfg->noise ? sqrt(0.5 / rho) : 0.0;

    ch->mid_power = 0.0;
    for (int m = -cfg->span; m <= cfg->span; m++) {
        double p = lfe_channel_pulse(ch, 0.5 - m);

        ch->mid_power += p * p;
    }
    ch->expected_power = 0.25 * tributaries * 0.5 * (1.0 + ch->mid_power)
                       + ch->sigma * ch->sigma;
    ch->scale = cfg->rms_lsb / sqrt(ch->expected_power);

    norm = sqrt(cfg->sop_axis[0] * cfg->sop_axis[0] + cfg->sop_axis[1] * cfg->sop_axis[1]
                + cfg->sop_axis[2] * cfg->sop_axis[2]);
    for (int k = 0; k < 3; k++)
        ch->axis[k] = norm > 0.0 ? cfg->sop_axis[k] / norm : (k == 2);

    /* Haar on U(2): a point on the 3-sphere and a common phase */
    if (cfg->random_jones) {
        double g[4], len = 0.0, alpha, ca, sa;
        lfe_complex a, bb;

        for (int k = 0; k < 4; k++) {
            g[k] = lcr_rng_gauss(&ch->sop_rng);
            len += g[k] * g[k];
        }
        len = sqrt(len);
        a.re = g[0] / len;
        a.im = g[1] / len;
        bb.re = g[2] / len;
        bb.im = g[3] / len;
        alpha = TWO_PI * lcr_rng_uniform(&ch->sop_rng);
        ca = cos(alpha);
        sa = sin(alpha);
        ch->j0[0][0].re = ca * a.re - sa * a.im;
        ch->j0[0][0].im = ca * a.im + sa * a.re;
        ch->j0[0][1].re = ca * bb.re - sa * bb.im;
        ch->j0[0][1].im = ca * bb.im + sa * bb.re;
        ch->j0[1][0].re = -(ca * bb.re + sa * bb.im);
        ch->j0[1][0].im = -(sa * bb.re - ca * bb.im);
        ch->j0[1][1].re = ca * a.re + sa * a.im;
        ch->j0[1][1].im = sa * a.re - ca * a.im;
    } else {
        memcpy(ch->j0, cfg->jones, sizeof(ch->j0));
    }

    memset(ch->presented, 0, sizeof(ch->presented));
    ch->applied_code = 0;
    ch->code_total = 0;
    /*
     * The data start at a fixed index, so a symbol index carries the same
     * bits whatever the initial sampling phase. Open-loop slope runs at
     * +-h steps rely on that.
     */
    ch->next_symbol = -(int64_t)cfg->span - 1088;
    if (cfg->start_symbols < -1024.0)
        ch->next_symbol = (int64_t)floor(cfg->start_symbols) - cfg->span - 64;
    ch->previous_d[0] = 1;
    ch->previous_d[1] = 1;
    ch->noise_phase = 0.0;
    ch->have_time = 0;
    memset(ch->skew_line, 0, sizeof(ch->skew_line));
    ch->clock = 0;
}

lfe_channel *lfe_channel_new(const lfe_channel_config *cfg)
{
    lfe_channel *ch = (lfe_channel *)calloc(1, sizeof(*ch));

    if (!ch)
        return NULL;
    ch->cfg = *cfg;
    setup(ch);
    return ch;
}

void lfe_channel_free(lfe_channel *ch)
{
    free(ch);
}

const lfe_channel_config *lfe_channel_config_of(const lfe_channel *ch)
{
    return &ch->cfg;
}

int lfe_channel_add_fade(lfe_channel *ch, int64_t start, double depth_db,
                         int64_t edge, int64_t length)
{
    fade_event *f;

    if (ch->fade_count >= LFE_CHANNEL_MAX_EVENTS)
        return -1;
    f = &ch->fades[ch->fade_count++];
    f->start = start;
    f->depth_db = fabs(depth_db);
    f->edge = edge > 0 ? edge : 0;
    f->length = length > 0 ? length : 0;
    return 0;
}

int lfe_channel_add_missing(lfe_channel *ch, int64_t start, int64_t count)
{
    if (ch->missing_count >= LFE_CHANNEL_MAX_EVENTS)
        return -1;
    ch->missing[ch->missing_count].start = start;
    ch->missing[ch->missing_count].count = count;
    ch->missing_count++;
    return 0;
}

static double fade_db_at(const lfe_channel *ch, int64_t clock)
{
    double total = 0.0;

    for (int k = 0; k < ch->fade_count; k++) {
        const fade_event *f = &ch->fades[k];
        int64_t t = clock - f->start;

        if (t < 0)
            continue;
        if (t < f->edge) {
            total -= f->depth_db * (double)(t + 1) / (double)f->edge;
            continue;
        }
        t -= f->edge;
        if (t < f->length) {
            total -= f->depth_db;
            continue;
        }
        t -= f->length;
        if (t < f->edge)
            total -= f->depth_db * (1.0 - (double)(t + 1) / (double)f->edge);
    }
    return total;
}

static int beat_missing(const lfe_channel *ch, int64_t clock)
{
    for (int k = 0; k < ch->missing_count; k++)
        if (clock >= ch->missing[k].start && clock < ch->missing[k].start + ch->missing[k].count)
            return 1;
    return 0;
}

static void make_symbols(lfe_channel *ch, int64_t last)
{
    while (ch->next_symbol <= last) {
        uint64_t slot = (uint64_t)ch->next_symbol & HISTORY_MASK;

        for (int t = 0; t < 2; t++) {
            int bit = (int)(lcr_rng_next(&ch->data_rng) >> 63);

            ch->previous_d[t] = bit ? -ch->previous_d[t] : ch->previous_d[t];
            ch->b[t][slot] = (uint8_t)bit;
            ch->d[t][slot] = (int8_t)ch->previous_d[t];
        }
        ch->next_symbol++;
    }
}

static int symbol_kept(const lfe_channel *ch, int64_t symbol)
{
    return symbol < ch->next_symbol && symbol >= ch->next_symbol - LFE_CHANNEL_HISTORY;
}

/*
 * Both tributaries at symbol time t. The pulse is evaluated tap by tap with
 * sin(pi (t - k)) = (-1)^k sin(pi t) and a rotation for cos(pi beta (t - k)),
 * so a sample costs one sin and cos pair instead of one per tap.
 */
static void modulate(lfe_channel *ch, double t, double out[2])
{
    const double beta = ch->cfg.rolloff;
    const double half = 0.5 * ch->cfg.span;
    int64_t first = (int64_t)ceil(t - half);
    int64_t last = (int64_t)floor(t + half);
    double tau = t - (double)first;
    double s_pi = sin(PI * tau);
    double c_beta = cos(PI * beta * tau), s_beta = sin(PI * beta * tau);
    double c_step = cos(PI * beta), s_step = sin(PI * beta);
    double sx = 0.0, sy = 0.0;

    make_symbols(ch, last);
    for (int64_t k = first; k <= last; k++) {
        uint64_t slot = (uint64_t)k & HISTORY_MASK;
        double x = 2.0 * beta * tau, p, c_next;

        if (fabs(1.0 - x * x) < 1e-9)
            p = raised_cosine(beta, tau);
        else if (fabs(tau) < 1e-12)
            p = 1.0;
        else
            p = s_pi / (PI * tau) * c_beta / (1.0 - x * x);
        sx += ch->d[0][slot] * p;
        sy += ch->d[1][slot] * p;

        tau -= 1.0;
        s_pi = -s_pi;
        c_next = c_beta * c_step + s_beta * s_step;
        s_beta = s_beta * c_step - c_beta * s_step;
        c_beta = c_next;
    }
    out[0] = sx;
    out[1] = ch->cfg.dual ? sy : 0.0;
}

void lfe_channel_jones(const lfe_channel *ch, double t_symbols, lfe_complex j[2][2])
{
    double angle, c, s, n1, n2, n3;
    lfe_complex r[2][2];

    if (ch->cfg.sop_rate_rad_s == 0.0) {
        memcpy(j, ch->j0, sizeof(ch->j0));
        return;
    }

    /* R = cos(a/2) I - j sin(a/2) (n . sigma), sigma1 = diag(1, -1) */
    angle = ch->cfg.sop_rate_rad_s * t_symbols / ch->symbol_rate;
    c = cos(0.5 * angle);
    s = sin(0.5 * angle);
    n1 = ch->axis[0];
    n2 = ch->axis[1];
    n3 = ch->axis[2];
    r[0][0].re = c;
    r[0][0].im = -s * n1;
    r[0][1].re = -s * n3;
    r[0][1].im = -s * n2;
    r[1][0].re = s * n3;
    r[1][0].im = -s * n2;
    r[1][1].re = c;
    r[1][1].im = s * n1;

    for (int row = 0; row < 2; row++) {
        for (int col = 0; col < 2; col++) {
            lfe_complex acc = { 0.0, 0.0 };

            for (int k = 0; k < 2; k++) {
                acc.re += r[row][k].re * ch->j0[k][col].re - r[row][k].im * ch->j0[k][col].im;
                acc.im += r[row][k].re * ch->j0[k][col].im + r[row][k].im * ch->j0[k][col].re;
            }
            j[row][col] = acc;
        }
    }
}

static int8_t quantize(double v)
{
    if (v > 127.0)
        v = 127.0;
    if (v < -128.0)
        v = -128.0;
    return (int8_t)lround(v);
}

/* code differences modulo 128 into -64..63 */
static int code_step(int from, int to)
{
    int d = (to - from) & (LFE_CODE_MODULUS - 1);

    return d >= LFE_CODE_MODULUS / 2 ? d - LFE_CODE_MODULUS : d;
}

const lfe_beat *lfe_channel_clock(lfe_channel *ch, int code)
{
    const int samples = 2 * ch->cfg.lanes;
    const int64_t clock = ch->clock;
    lfe_beat *beat = &ch->beat;
    lfe_complex jones[2][2];
    int8_t quantized[4][LFE_CHANNEL_MAX_SAMPLES];
    double gain, amplitude_scale;
    int governing;

    /* synthesizer: the code of clock n - L samples this beat */
    ch->presented[clock % CODE_RING] = code & (LFE_CODE_MODULUS - 1);
    governing = clock >= ch->cfg.latency
              ? ch->presented[(clock - ch->cfg.latency) % CODE_RING] : 0;
    ch->code_total += code_step(ch->applied_code, governing);
    ch->applied_code = governing;

    beat->clock = clock;
    beat->samples = samples;
    beat->valid = !beat_missing(ch, clock);
    beat->code_total = ch->code_total;
    beat->fade_db = ch->fade_count ? fade_db_at(ch, clock) : 0.0;
    gain = pow(10.0, beat->fade_db / 20.0);
    amplitude_scale = ch->scale;

    lfe_channel_jones(ch, ch->cfg.start_symbols + (double)clock * samples * ch->sample_spacing,
                      jones);

    for (int j = 0; j < samples; j++) {
        int64_t m = clock * samples + j;
        double t = ch->cfg.start_symbols + (double)m * ch->sample_spacing
                 - (double)ch->code_total / LFE_CH_STEPS_PER_SYMBOL;
        double s[2], theta, c, sn, field[4];

        modulate(ch, t, s);
        if (ch->cfg.sop_rate_rad_s != 0.0)
            lfe_channel_jones(ch, t, jones);

        /* Wiener phase over the real spacing of the samples */
        if (ch->have_time && ch->cfg.linewidth_hz > 0.0) {
            double dt = (t - ch->last_time) / ch->symbol_rate;

            ch->noise_phase += sqrt(TWO_PI * ch->cfg.linewidth_hz * fabs(dt))
                             * lcr_rng_gauss(&ch->phase_rng);
        }
        ch->last_time = t;
        ch->have_time = 1;

        theta = TWO_PI * (ch->cfg.freq_hz * t / ch->symbol_rate + ch->cfg.carrier_cycles)
              + ch->noise_phase;
        c = cos(theta);
        sn = sin(theta);

        for (int row = 0; row < 2; row++) {
            double re = jones[row][0].re * s[0] + jones[row][1].re * s[1];
            double im = jones[row][0].im * s[0] + jones[row][1].im * s[1];

            field[2 * row] = gain * (re * c - im * sn);
            field[2 * row + 1] = gain * (re * sn + im * c);
        }

        beat->time[j] = t;
        for (int conv = 0; conv < 4; conv++) {
            double x = field[conv] + ch->sigma * lcr_rng_gauss(&ch->noise_rng);

            beat->x[conv][j] = x;
            quantized[conv][j] = quantize(amplitude_scale * x + ch->cfg.dc_lsb[conv]);
        }
    }

    /* converter skew: sample j leaves at position j + skew */
    for (int conv = 0; conv < 4; conv++) {
        int late = ch->cfg.skew[conv];

        for (int j = 0; j < samples; j++) {
            int from = j - late;

            beat->code[conv][j] = from >= 0 ? quantized[conv][from]
                                : ch->skew_line[conv][LFE_CHANNEL_MAX_SKEW + 1 + from];
        }
        for (int k = 0; k <= LFE_CHANNEL_MAX_SKEW; k++) {
            int from = samples - (LFE_CHANNEL_MAX_SKEW + 1) + k;

            ch->skew_line[conv][k] = from >= 0 ? quantized[conv][from]
                                   : ch->skew_line[conv][k + samples];
        }
    }

    ch->clock++;
    return beat;
}

double lfe_channel_noise_sigma(const lfe_channel *ch)
{
    return ch->sigma;
}

double lfe_channel_expected_power(const lfe_channel *ch)
{
    return ch->expected_power;
}

double lfe_channel_mid_power(const lfe_channel *ch)
{
    return ch->mid_power;
}

double lfe_channel_scale(const lfe_channel *ch)
{
    return ch->scale;
}

double lfe_channel_error_steps(const lfe_channel *ch, int sample)
{
    double t, e;

    if (sample < 0 || sample >= ch->beat.samples)
        return 0.0;
    t = ch->beat.time[sample] - 0.5 * (sample & 1);
    e = t - floor(t + 0.5);
    return e * LFE_CH_STEPS_PER_SYMBOL;
}

double lfe_channel_ideal_code(const lfe_channel *ch, int64_t clock)
{
    /* the even sample nearest the centre, sample N for even N */
    const int lanes = ch->cfg.lanes;
    double centre = (double)(clock * 2 * lanes + (lanes & ~1));

    return LFE_CH_STEPS_PER_SYMBOL * (ch->cfg.start_symbols + centre * ch->sample_spacing);
}

double lfe_channel_code_rate(const lfe_channel *ch)
{
    return LFE_CH_STEPS_PER_SYMBOL * ch->cfg.lanes * 1e-6 * ch->cfg.ppm;
}

int lfe_channel_bit(const lfe_channel *ch, int tributary, int64_t symbol)
{
    if (tributary < 0 || tributary > 1 || !symbol_kept(ch, symbol))
        return -1;
    return ch->b[tributary][(uint64_t)symbol & HISTORY_MASK];
}

int lfe_channel_symbol(const lfe_channel *ch, int tributary, int64_t symbol)
{
    if (tributary < 0 || tributary > 1 || !symbol_kept(ch, symbol))
        return 0;
    return ch->d[tributary][(uint64_t)symbol & HISTORY_MASK];
}

/* DPI view */
void *lfe_ch_new(int lanes, int dual, double esn0_db, double ppm, int seed)
{
    lfe_channel_config cfg;

    lfe_channel_defaults(&cfg);
    cfg.lanes = lanes;
    cfg.dual = dual;
    cfg.esn0_db = esn0_db;
    cfg.ppm = ppm;
    cfg.seed = (uint64_t)(uint32_t)seed;
    return lfe_channel_new(&cfg);
}

void lfe_ch_free(void *handle)
{
    lfe_channel_free((lfe_channel *)handle);
}

static lfe_channel_config *settings(void *handle)
{
    return &((lfe_channel *)handle)->cfg;
}

void lfe_ch_set_noise(void *handle, int on)
{
    settings(handle)->noise = on;
    setup((lfe_channel *)handle);
}

void lfe_ch_set_latency(void *handle, int latency)
{
    settings(handle)->latency = latency;
    setup((lfe_channel *)handle);
}

void lfe_ch_set_start(void *handle, double start_symbols)
{
    settings(handle)->start_symbols = start_symbols;
    setup((lfe_channel *)handle);
}

void lfe_ch_set_carrier(void *handle, double freq_hz, double linewidth_hz)
{
    settings(handle)->freq_hz = freq_hz;
    settings(handle)->linewidth_hz = linewidth_hz;
    setup((lfe_channel *)handle);
}

void lfe_ch_set_jones(void *handle, int row, int column, double re, double im)
{
    if (row < 0 || row > 1 || column < 0 || column > 1)
        return;
    settings(handle)->jones[row][column].re = re;
    settings(handle)->jones[row][column].im = im;
    settings(handle)->random_jones = 0;
    setup((lfe_channel *)handle);
}

void lfe_ch_set_random_jones(void *handle, int on)
{
    settings(handle)->random_jones = on;
    setup((lfe_channel *)handle);
}

void lfe_ch_set_sop_rate(void *handle, double rate_rad_s, double s1, double s2, double s3)
{
    lfe_channel_config *cfg = settings(handle);

    cfg->sop_rate_rad_s = rate_rad_s;
    cfg->sop_axis[0] = s1;
    cfg->sop_axis[1] = s2;
    cfg->sop_axis[2] = s3;
    setup((lfe_channel *)handle);
}

void lfe_ch_set_rms(void *handle, double rms_lsb)
{
    settings(handle)->rms_lsb = rms_lsb;
    setup((lfe_channel *)handle);
}

void lfe_ch_set_converter(void *handle, int converter, int skew, double dc_lsb)
{
    if (converter < 0 || converter > 3)
        return;
    settings(handle)->skew[converter] = skew;
    settings(handle)->dc_lsb[converter] = dc_lsb;
    setup((lfe_channel *)handle);
}

int lfe_ch_add_fade(void *handle, long long start, double depth_db,
                    long long edge, long long length)
{
    return lfe_channel_add_fade((lfe_channel *)handle, start, depth_db, edge, length);
}

int lfe_ch_add_missing(void *handle, long long start, long long count)
{
    return lfe_channel_add_missing((lfe_channel *)handle, start, count);
}

void lfe_ch_clock(void *handle, int code)
{
    lfe_channel_clock((lfe_channel *)handle, code);
}

int lfe_ch_valid(void *handle)
{
    return ((lfe_channel *)handle)->beat.valid;
}

int lfe_ch_code(void *handle, int converter, int sample)
{
    const lfe_beat *beat = &((lfe_channel *)handle)->beat;

    if (converter < 0 || converter > 3 || sample < 0 || sample >= beat->samples)
        return 0;
    return beat->code[converter][sample];
}

double lfe_ch_error_steps(void *handle, int sample)
{
    return lfe_channel_error_steps((lfe_channel *)handle, sample);
}

double lfe_ch_time(void *handle, int sample)
{
    const lfe_beat *beat = &((lfe_channel *)handle)->beat;

    return sample >= 0 && sample < beat->samples ? beat->time[sample] : 0.0;
}

double lfe_ch_ideal_code(void *handle, long long clock)
{
    return lfe_channel_ideal_code((lfe_channel *)handle, clock);
}

int lfe_ch_bit(void *handle, int tributary, long long symbol)
{
    return lfe_channel_bit((lfe_channel *)handle, tributary, symbol);
}

int lfe_ch_symbol(void *handle, int tributary, long long symbol)
{
    return lfe_channel_symbol((lfe_channel *)handle, tributary, symbol);
}

double lfe_ch_jones_re(void *handle, double t_symbols, int row, int column)
{
    lfe_complex j[2][2];

    lfe_channel_jones((lfe_channel *)handle, t_symbols, j);
    return j[row & 1][column & 1].re;
}

double lfe_ch_jones_im(void *handle, double t_symbols, int row, int column)
{
    lfe_complex j[2][2];

    lfe_channel_jones((lfe_channel *)handle, t_symbols, j);
    return j[row & 1][column & 1].im;
}
