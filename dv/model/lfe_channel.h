/* looper-FE channel and sampling-clock synthesizer model */
#ifndef LFE_CHANNEL_H
#define LFE_CHANNEL_H

#include <stdint.h>

#define LFE_CHANNEL_BEAT_RATE 96.0e6
#define LFE_CHANNEL_LANES 32
#define LFE_CHANNEL_MAX_LANES 64
#define LFE_CHANNEL_MAX_SAMPLES (2 * LFE_CHANNEL_MAX_LANES)
#define LFE_CHANNEL_MAX_EVENTS 16
#define LFE_CHANNEL_MAX_SKEW 7
#define LFE_CHANNEL_MAX_LATENCY 8
#define LFE_CHANNEL_HISTORY 65536  /* symbols kept for lfe_channel_bit */

/* one code step is 1/256 symbol, the 7-bit code spans one sample period */
#define LFE_CH_STEPS_PER_SYMBOL 256
#define LFE_CODE_MODULUS 128

/* converters, in the order of the beat arrays */
enum {
    LFE_XI = 0,
    LFE_XQ = 1,
    LFE_YI = 2,
    LFE_YQ = 3
};

typedef struct {
    double re;
    double im;
} lfe_complex;

typedef struct lfe_channel lfe_channel;

typedef struct {
    int lanes;                  /* N symbols per beat, 2N samples per converter */
    int dual;                   /* 1: PDM, 0: X tributary only */
    double esn0_db;             /* per tributary, see lfe_channel_noise_sigma */
    int noise;                  /* 0 turns the AWGN off */
    double rolloff;             /* raised-cosine overall response */
    int span;                   /* pulse truncated to +-span/2 symbols */

    double ppm;                 /* symbol rate against half the free-running sample rate */
    double start_symbols;       /* symbol time of sample 0 at code 0 */
    int latency;                /* L, clocks from a code at the port to the beat it samples */

    double freq_hz;             /* carrier offset, both polarizations */
    double carrier_cycles;      /* carrier phase at time 0 */
    double linewidth_hz;        /* Wiener phase noise, sum of both lasers */

    int random_jones;           /* 1: J0 drawn from the seed, else jones[][] */
    lfe_complex jones[2][2];    /* J0, rows are the X and Y outputs */
    double sop_rate_rad_s;      /* Stokes vector turning rate */
    double sop_axis[3];         /* turning axis in Stokes space, normalized on use */

    double rms_lsb;             /* rms per converter of signal plus noise at no fade */
    int skew[4];                /* samples late, 0..7 */
    double dc_lsb[4];

    uint64_t seed;
} lfe_channel_config;

/* the beat of the last clock */
typedef struct {
    int valid;                                  /* 0 for a missing ADC beat */
    int samples;                                /* 2N */
    int64_t clock;
    double x[4][LFE_CHANNEL_MAX_SAMPLES];       /* aligned, no skew, DC or quantization */
    int8_t code[4][LFE_CHANNEL_MAX_SAMPLES];    /* ADC codes as delivered, skewed */
    double time[LFE_CHANNEL_MAX_SAMPLES];       /* symbol time of each aligned sample */
    double fade_db;
    int64_t code_total;                         /* accumulated code steps in use */
} lfe_beat;

double lfe_channel_symbol_rate(int lanes);

void lfe_channel_defaults(lfe_channel_config *cfg);
lfe_channel *lfe_channel_new(const lfe_channel_config *cfg);
void lfe_channel_free(lfe_channel *ch);
const lfe_channel_config *lfe_channel_config_of(const lfe_channel *ch);

/*
 * Events by clock index. A fade ramps the signal amplitude linearly in dB
 * over edge clocks, holds depth_db for length clocks and ramps back over
 * edge clocks; the noise stays. A missing beat is sampled as usual but
 * not delivered. Each returns 0, or -1 when the table is full.
 */
int lfe_channel_add_fade(lfe_channel *ch, int64_t start, double depth_db,
                         int64_t edge, int64_t length);
int lfe_channel_add_missing(lfe_channel *ch, int64_t start, int64_t count);

/*
 * One clock: code is the 7-bit phase code the block presents at this
 * clock, and the beat returned is the one presented at this clock, sampled
 * with the code presented L clocks earlier.
 */
const lfe_beat *lfe_channel_clock(lfe_channel *ch, int code);

/*
 * Truth. A tributary symbol has unit amplitude at its centre and the noise
 * is white at the sample rate, independent per sample and converter with
 * standard deviation sigma, so Es/N0 = 1 / (2 sigma^2) per tributary.
 */
double lfe_channel_noise_sigma(const lfe_channel *ch);
double lfe_channel_expected_power(const lfe_channel *ch);  /* per converter mean square, locked */
double lfe_channel_mid_power(const lfe_channel *ch);       /* sum of p(1/2 - m)^2 */
double lfe_channel_pulse(const lfe_channel *ch, double t); /* overall response at t symbols */
double lfe_channel_scale(const lfe_channel *ch);           /* ADC LSB per unit amplitude */

/* sampling error in code steps, late positive, for a sample of the last beat */
double lfe_channel_error_steps(const lfe_channel *ch, int sample);

/*
 * Unwrapped code that puts the even samples of a beat on the symbol
 * centres, taken at sample N (the even sample nearest the beat centre).
 * The loop's demand phi should equal it modulo 256 for the beat that phi
 * governs.
 */
double lfe_channel_ideal_code(const lfe_channel *ch, int64_t clock);

/* steps per clock the code must move at the configured offset */
double lfe_channel_code_rate(const lfe_channel *ch);

void lfe_channel_jones(const lfe_channel *ch, double t_symbols, lfe_complex j[2][2]);

/* transmitted data by symbol index, tributary 0 (X) or 1 (Y); -1 if not kept */
int lfe_channel_bit(const lfe_channel *ch, int tributary, int64_t symbol);
int lfe_channel_symbol(const lfe_channel *ch, int tributary, int64_t symbol);

/*
 * DPI view (import "DPI-C"): the handle is a chandle, symbol and clock
 * indices are longint, everything else is int or real. Settings apply when
 * made before the first lfe_ch_clock.
 */
void *lfe_ch_new(int lanes, int dual, double esn0_db, double ppm, int seed);
void lfe_ch_free(void *handle);
void lfe_ch_set_noise(void *handle, int on);
void lfe_ch_set_latency(void *handle, int latency);
void lfe_ch_set_start(void *handle, double start_symbols);
void lfe_ch_set_carrier(void *handle, double freq_hz, double linewidth_hz);
void lfe_ch_set_jones(void *handle, int row, int column, double re, double im);
void lfe_ch_set_random_jones(void *handle, int on);
void lfe_ch_set_sop_rate(void *handle, double rate_rad_s, double s1, double s2, double s3);
void lfe_ch_set_rms(void *handle, double rms_lsb);
void lfe_ch_set_converter(void *handle, int converter, int skew, double dc_lsb);
int lfe_ch_add_fade(void *handle, long long start, double depth_db,
                    long long edge, long long length);
int lfe_ch_add_missing(void *handle, long long start, long long count);
void lfe_ch_clock(void *handle, int code);
int lfe_ch_valid(void *handle);
int lfe_ch_code(void *handle, int converter, int sample);
double lfe_ch_error_steps(void *handle, int sample);
double lfe_ch_time(void *handle, int sample);
double lfe_ch_ideal_code(void *handle, long long clock);
int lfe_ch_bit(void *handle, int tributary, long long symbol);
int lfe_ch_symbol(void *handle, int tributary, long long symbol);
double lfe_ch_jones_re(void *handle, double t_symbols, int row, int column);
double lfe_ch_jones_im(void *handle, double t_symbols, int row, int column);

#endif
