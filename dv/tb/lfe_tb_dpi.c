/* DPI glue of the looper-FE testbench: the closed-loop channel and the decoded-bit check */
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

/* the channel header has no C++ guard of its own */
#ifdef __cplusplus
extern "C" {
#endif

#include "lfe_channel.h"

#define RING 64

/* symbol time of every aligned sample of a recent channel clock */
typedef struct {
    double time[LFE_CHANNEL_MAX_SAMPLES];
} tb_clock;

typedef struct {
    int64_t bits;
    int64_t errors[2];                      /* against tributary 0 and 1 */
    int have_last;
    int64_t last_clock;
    int last_i, last_q;
} tb_decoder;

typedef struct {
    lfe_channel *ch;
    int lanes;
    int64_t clock;
    tb_clock ring[RING];
    tb_decoder decoder[2];
    double turn_cos, turn_sin;              /* carrier turn per symbol, taken out */
    int delay;                              /* samples that the deskew adds to every converter */
} tb_stream;

void *lfe_tb_stream_new(int lanes, int dual, double esn0_db, double ppm, int seed)
{
    tb_stream *s = (tb_stream *)calloc(1, sizeof(*s));

    if (!s)
        return NULL;
    s->ch = (lfe_channel *)lfe_ch_new(lanes, dual, esn0_db, ppm, seed);
    if (!s->ch) {
        free(s);
        return NULL;
    }
    s->lanes = lanes;
    s->turn_cos = 1.0;
    return s;
}

/*
 * The carrier turn from one symbol to the next, in cycles, which the decoder
 * takes out before its decisions. At 300 MHz and 3.072 GBaud it is 35 degrees,
 * which alone would raise the DBPSK error rate at 10 dB eighty times.
 */
void lfe_tb_decode_turn(void *handle, double cycles_per_symbol)
{
    tb_stream *s = (tb_stream *)handle;

    s->turn_cos = cos(6.283185307179586 * cycles_per_symbol);
    s->turn_sin = sin(6.283185307179586 * cycles_per_symbol);
}

/* the deskew delay common to all converters, in samples */
void lfe_tb_decode_delay(void *handle, int samples)
{
    ((tb_stream *)handle)->delay = samples;
}

/* the channel itself, for the lfe_ch_ settings and truth */
void *lfe_tb_stream_channel(void *handle)
{
    return ((tb_stream *)handle)->ch;
}

long long lfe_tb_stream_clocks(void *handle)
{
    return ((tb_stream *)handle)->clock;
}

/*
 * One clock of the closed loop: code is the phase code on the port in this
 * clock, and the beat of this clock goes to tdata in the layout of s_axis.
 * Returns 1 when the channel delivers the beat.
 */
int lfe_tb_stream_clock(void *handle, int code, svBitVecVal *tdata)
{
    tb_stream *s = (tb_stream *)handle;
    const lfe_beat *beat = lfe_channel_clock(s->ch, code & (LFE_CODE_MODULUS - 1));
    const int samples = 2 * s->lanes;
    const int words = 64 * s->lanes / 32;
    tb_clock *slot = &s->ring[s->clock % RING];

    for (int w = 0; w < words; w++)
        tdata[w] = 0;
    for (int conv = 0; conv < 4; conv++) {
        for (int m = 0; m < samples; m++) {
            int bit = 16 * s->lanes * conv + 8 * m;
            uint32_t value = (uint8_t)beat->code[conv][m];

            tdata[bit / 32] |= value << (bit % 32);
        }
    }

    memcpy(slot->time, beat->time, sizeof(double) * (size_t)samples);
    s->clock++;
    return beat->valid;
}

/*
 * Symbol time of sample m of the beat that the block sees at channel clock
 * `clock`, which the deskew has taken `delay` samples back; NAN once it has
 * left the ring.
 */
static double sample_time(const tb_stream *s, int64_t clock, int m)
{
    const int samples = 2 * s->lanes;
    int64_t global = clock * samples + m - s->delay;
    int64_t from = global >= 0 ? global / samples : -1;

    if (from < 0 || from >= s->clock || from < s->clock - RING)
        return NAN;
    return s->ring[from % RING].time[global - from * samples];
}

/* sampling error of on-time sample N of a recent clock, code steps, late positive */
double lfe_tb_stream_error_steps(void *handle, long long clock)
{
    tb_stream *s = (tb_stream *)handle;
    double t = sample_time(s, clock, s->lanes & ~1);

    if (isnan(t))
        return 1000.0;
    return (t - floor(t + 0.5)) * LFE_CH_STEPS_PER_SYMBOL;
}

/*
 * Differential decoding of one output beat (output 0 X, 1 Y) formed from the
 * input beat of channel clock `clock`. Bit k is 1 when
 * Re{z_k conj(z_k-1) e^-jt} < 0, with t the carrier turn per symbol, and it is
 * checked against both tributaries at the symbol that lane k sampled. Lane 0
 * pairs with the last lane of the previous output beat only when that beat
 * came from the clock before. Returns the bits checked.
 */
int lfe_tb_decode(void *handle, int output, long long clock, const svBitVecVal *tdata)
{
    tb_stream *s = (tb_stream *)handle;
    tb_decoder *d = &s->decoder[output & 1];
    int checked = 0;
    int prev_i = d->last_i, prev_q = d->last_q;
    int have_prev = d->have_last && d->last_clock == clock - 1;
    double t = sample_time(s, clock, -2);
    int64_t prev_symbol = isnan(t) ? INT64_MIN : (int64_t)floor(t + 0.5);

    for (int k = 0; k < s->lanes; k++) {
        uint32_t lane = (tdata[k / 2] >> (16 * (k % 2))) & 0xFFFFu;
        int zi = (int8_t)(lane & 0xFFu);
        int zq = (int8_t)(lane >> 8);
        int64_t symbol;

        t = sample_time(s, clock, 2 * k);
        if (isnan(t)) {
            d->have_last = 0;
            return checked;
        }
        symbol = (int64_t)floor(t + 0.5);
        if (k > 0)
            have_prev = 1;
        if (have_prev && prev_symbol != INT64_MIN && symbol == prev_symbol + 1) {
            double dot = (double)(zi * prev_i + zq * prev_q) * s->turn_cos
                       + (double)(zq * prev_i - zi * prev_q) * s->turn_sin;
            int decided = dot < 0.0;

            for (int tributary = 0; tributary < 2; tributary++) {
                int truth = lfe_channel_bit(s->ch, tributary, symbol);

                if (truth >= 0 && truth != decided)
                    d->errors[tributary]++;
            }
            d->bits++;
            checked++;
        }
        prev_i = zi;
        prev_q = zq;
        prev_symbol = symbol;
    }
    d->have_last = 1;
    d->last_clock = clock;
    d->last_i = prev_i;
    d->last_q = prev_q;
    return checked;
}

/* a gap in an output stream restarts its differential decoding */
void lfe_tb_decode_gap(void *handle, int output)
{
    ((tb_stream *)handle)->decoder[output & 1].have_last = 0;
}

void lfe_tb_decode_clear(void *handle)
{
    tb_stream *s = (tb_stream *)handle;

    memset(s->decoder, 0, sizeof(s->decoder));
}

long long lfe_tb_decode_bits(void *handle, int output)
{
    return ((tb_stream *)handle)->decoder[output & 1].bits;
}

long long lfe_tb_decode_errors(void *handle, int output, int tributary)
{
    return ((tb_stream *)handle)->decoder[output & 1].errors[tributary & 1];
}

#ifdef __cplusplus
}
#endif
