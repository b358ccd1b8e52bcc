/* Channel model: differential BPSK, AWGN, carrier offset and Doppler, phase noise, fades */
#ifndef LCR_CHANNEL_H
#define LCR_CHANNEL_H

#include <stdint.h>

#define LCR_CHANNEL_BEAT_RATE 96.0e6
#define LCR_CHANNEL_FS 3.072e9
#define LCR_CHANNEL_LANES 32
#define LCR_CHANNEL_MAX_LANES 64
#define LCR_CHANNEL_MAX_EVENTS 16

typedef struct lcr_channel lcr_channel;

typedef struct {
    int lanes;              /* symbols per beat */
    double esn0_db;         /* symbol energy over total complex noise power */
    int noise;              /* 0 turns the AWGN off */
    double freq_hz;         /* carrier offset at symbol 0 */
    double rate_hz_s;       /* Doppler rate from symbol 0 */
    double phase_cycles;    /* carrier phase at symbol 0 */
    double linewidth_hz;    /* Wiener phase noise, sum of both lasers */
    double scale_lsb;       /* rms of signal plus noise in ADC LSB */
    uint64_t seed;
} lcr_channel_config;

/* symbols per second at one beat of lanes symbols per clock */
double lcr_channel_symbol_rate(int lanes);

void lcr_channel_defaults(lcr_channel_config *cfg);
lcr_channel *lcr_channel_new(const lcr_channel_config *cfg);
void lcr_channel_free(lcr_channel *ch);

/*
 * Events, added before the symbol they act on. A rate change holds the
 * frequency continuous, so two changes make a V profile. A fade ramps the
 * signal amplitude down linearly in dB over onset symbols, holds the depth
 * for duration symbols and ramps back over recovery symbols; the noise
 * power stays put. A phase jump adds to the carrier phase from its symbol
 * on (0.5 cycles is the forced pi jump). Each returns 0, or -1 when the
 * event table is full.
 */
int lcr_channel_add_rate(lcr_channel *ch, int64_t symbol, double rate_hz_s);
int lcr_channel_add_fade(lcr_channel *ch, int64_t start, double depth_db,
                         int64_t onset, int64_t duration, int64_t recovery);
int lcr_channel_add_phase_jump(lcr_channel *ch, int64_t symbol, double cycles);

/* next beat as ADC codes, round(clamp(x * scale_lsb, -128, 127)) */
void lcr_channel_beat(lcr_channel *ch, int8_t i[], int8_t q[], int lanes);

/* next beat unquantized, unit total power without a fade (ideal AGC) */
void lcr_channel_beat_double(lcr_channel *ch, double i[], double q[], int lanes);

/* last beat, per lane */
double lcr_channel_phase(const lcr_channel *ch, int lane);     /* true carrier phase, cycles, unwrapped */
double lcr_channel_frequency(const lcr_channel *ch, int lane); /* Hz, phase noise excluded */
int lcr_channel_bit(const lcr_channel *ch, int lane);          /* b, 0 or 1 */
int lcr_channel_symbol(const lcr_channel *ch, int lane);       /* d, +1 or -1 */
double lcr_channel_fade_db(const lcr_channel *ch, int lane);   /* signal gain, 0 or negative */
int64_t lcr_channel_first_symbol(const lcr_channel *ch);       /* index of lane 0 */

/* signal amplitude at unit total power, sqrt(rho / (1 + rho)) */
double lcr_channel_signal_amplitude(const lcr_channel *ch);

/*
 * DPI view (import "DPI-C"): the handle is a chandle, symbol indices are
 * longint, everything else is int or real. lcr_ch_beat makes one beat of
 * the configured lane count and the getters read it back.
 */
void *lcr_ch_new(double esn0_db, double freq_hz, int seed);
void lcr_ch_free(void *handle);
void lcr_ch_set_noise(void *handle, int on);
void lcr_ch_set_linewidth(void *handle, double linewidth_hz);
void lcr_ch_set_scale(void *handle, double scale_lsb);
void lcr_ch_set_phase(void *handle, double phase_cycles);
void lcr_ch_set_lanes(void *handle, int lanes);
int lcr_ch_add_rate(void *handle, long long symbol, double rate_hz_s);
int lcr_ch_add_fade(void *handle, long long start, double depth_db,
                    long long onset, long long duration, long long recovery);
int lcr_ch_add_phase_jump(void *handle, long long symbol, double cycles);
void lcr_ch_beat(void *handle);
int lcr_ch_i(void *handle, int lane);
int lcr_ch_q(void *handle, int lane);
int lcr_ch_bit(void *handle, int lane);
int lcr_ch_symbol(void *handle, int lane);
double lcr_ch_phase(void *handle, int lane);
double lcr_ch_frequency(void *handle, int lane);
long long lcr_ch_first_symbol(void *handle);

#endif
