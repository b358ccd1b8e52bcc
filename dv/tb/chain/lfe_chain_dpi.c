/* DPI glue of the chain testbench: closed-loop channel, carrier tracker and register maps */
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "lcr_coeffs.h"
#include "lcr_regs.h"
#include "lfe_regs.h"

#include "lfe_channel.h"

#ifdef __cplusplus
extern "C" {
#endif

#define TWO_PI 6.283185307179586
#define RING 64

/* Channel */

typedef struct {
    int64_t clock;
    int valid;
    int64_t symbol[LFE_CHANNEL_MAX_LANES];
} chain_clock;

typedef struct {
    lfe_channel *ch;
    int lanes;
    int64_t clocks;
    chain_clock ring[RING];
} chain_stream;

/*
 * The sampling phase at time 0 and the SOP come from the seed. The start is
 * spread over one symbol so that every seed begins somewhere else.
 */
void *lfe_chain_open(int lanes, int dual, double esn0_db, double ppm, double freq_hz,
                     int latency, int seed)
{
    chain_stream *s = (chain_stream *)calloc(1, sizeof(*s));
    uint32_t mix = (uint32_t)seed * 2654435761u;

    if (!s)
        return NULL;
    s->ch = (lfe_channel *)lfe_ch_new(lanes, dual, esn0_db, ppm, seed);
    if (!s->ch) {
        free(s);
        return NULL;
    }
    s->lanes = lanes;
    lfe_ch_set_random_jones(s->ch, 1);
    lfe_ch_set_latency(s->ch, latency);
    lfe_ch_set_start(s->ch, (double)(mix >> 8) / 16777216.0);
    lfe_ch_set_carrier(s->ch, freq_hz, 0.0);
    for (int k = 0; k < RING; k++)
        s->ring[k].clock = -1;
    return s;
}

/* One clock with the code the front end presents in it; returns the clock index. */
long long lfe_chain_clock(void *handle, int code, svBitVecVal *tdata)
{
    chain_stream *s = (chain_stream *)handle;
    const int samples = 2 * s->lanes;
    int64_t clock = s->clocks++;
    chain_clock *slot = &s->ring[clock % RING];
    int words = 64 * s->lanes / 32;

    lfe_ch_clock(s->ch, code);
    memset(tdata, 0, sizeof(svBitVecVal) * (size_t)words);
    for (int c = 0; c < 4; c++) {
        for (int m = 0; m < samples; m++) {
            int byte = c * samples + m;
            uint32_t value = (uint32_t)(uint8_t)lfe_ch_code(s->ch, c, m);

            tdata[byte / 4] |= value << (8 * (byte % 4));
        }
    }

    slot->clock = clock;
    slot->valid = lfe_ch_valid(s->ch);
    for (int k = 0; k < s->lanes; k++)
        slot->symbol[k] = (int64_t)llround(lfe_ch_time(s->ch, 2 * k));
    return clock;
}

int lfe_chain_valid(void *handle)
{
    return lfe_ch_valid(((chain_stream *)handle)->ch);
}

static const chain_clock *clock_of(const chain_stream *s, int64_t clock)
{
    const chain_clock *slot;

    if (clock < 0)
        return NULL;
    slot = &s->ring[clock % RING];
    return slot->clock == clock ? slot : NULL;
}

/* data bits of the symbols on the on-time samples of a clock's beat, lane k in bit k */
int lfe_chain_bits(void *handle, long long clock, int tributary, svBitVecVal *bits)
{
    chain_stream *s = (chain_stream *)handle;
    const chain_clock *slot = clock_of(s, clock);

    bits[0] = 0;
    bits[1] = 0;
    if (!slot)
        return -1;
    for (int k = 0; k < s->lanes; k++) {
        int b = lfe_ch_bit(s->ch, tributary, slot->symbol[k]);

        if (b < 0)
            return -1;
        if (b)
            bits[k / 32] |= 1u << (k % 32);
    }
    return 0;
}

/* sampling error of the on-time sample of lane 0 in the last beat, code steps */
double lfe_chain_error_steps(void *handle)
{
    return lfe_ch_error_steps(((chain_stream *)handle)->ch, 0);
}

/* Carrier tracker of one looper-CR instance */

/*
 * Each valid input beat of looper-CR is correlated with the transmitted
 * symbols of both tributaries after the rotation by the NCO lane phases, so
 * what is left is the phase error of the loop. The sums are averaged over
 * about 256 symbols, because one beat at -5 dB and 8 lanes is too noisy to
 * place the error on the right side of a slip threshold.
 */
typedef struct {
    chain_stream *stream;
    double alpha;
    double avg_re[2], avg_im[2];
    int64_t beats;

    int started;
    int paused;
    int reseat;
    int tributary;
    double unwrapped;
    int64_t equilibrium;
    int slips[2];
    double last_offset;
    double max_abs;
    double sum_sq;
    int64_t count;
} chain_tracker;

void *lfe_chain_tracker_new(void *stream)
{
    chain_tracker *t = (chain_tracker *)calloc(1, sizeof(*t));
    chain_stream *s = (chain_stream *)stream;

    if (!t)
        return NULL;
    t->stream = s;
    t->alpha = (double)s->lanes / 256.0;
    return t;
}

/*
 * tdata is looper-CR's input beat, which the front end formed from the ADC
 * beat of the given clock. theta and freq are the NCO's lane-phase terms for
 * that beat (cycles and cycles per symbol, LSB 2^-32). Returns -1 when the
 * clock is no longer kept.
 */
int lfe_chain_tracker_step(void *handle, long long clock, const svBitVecVal *tdata, int theta,
                           int freq)
{
    chain_tracker *t = (chain_tracker *)handle;
    chain_stream *s = t->stream;
    const chain_clock *slot = clock_of(s, clock);
    double g_re[2] = { 0.0, 0.0 }, g_im[2] = { 0.0, 0.0 };

    if (!slot)
        return -1;
    for (int k = 0; k < s->lanes; k++) {
        uint32_t word = tdata[k / 2] >> (16 * (k % 2));
        double i = (double)(int8_t)(word & 0xFF);
        double q = (double)(int8_t)((word >> 8) & 0xFF);
        uint32_t phi = (uint32_t)theta + (uint32_t)k * (uint32_t)freq;
        double angle = TWO_PI * ldexp((double)phi, -32);
        double c = cos(angle), sn = sin(angle);
        double re = i * c + q * sn;
        double im = q * c - i * sn;

        for (int trib = 0; trib < 2; trib++) {
            int d = lfe_ch_symbol(s->ch, trib, slot->symbol[k]);

            g_re[trib] += d * re;
            g_im[trib] += d * im;
        }
    }

    for (int trib = 0; trib < 2; trib++) {
        t->avg_re[trib] += t->alpha * (g_re[trib] - t->avg_re[trib]);
        t->avg_im[trib] += t->alpha * (g_im[trib] - t->avg_im[trib]);
    }
    t->beats++;

    if (t->started && !t->paused) {
        int trib = t->tributary;
        double error = atan2(t->avg_im[trib], t->avg_re[trib]) / TWO_PI;
        double d = error - t->unwrapped;
        double offset;

        if (t->reseat) {
            t->reseat = 0;
            t->unwrapped = error;
            t->equilibrium = llround(2.0 * error);
            d = 0.0;
        }
        t->unwrapped += d - nearbyint(d);
        offset = t->unwrapped - 0.5 * (double)t->equilibrium;
        if (fabs(offset) > 0.375) {
            int64_t next = llround(2.0 * t->unwrapped);

            t->slips[next > t->equilibrium ? 0 : 1]++;
            t->equilibrium = next;
            offset = t->unwrapped - 0.5 * (double)t->equilibrium;
        }
        t->last_offset = offset;
        if (fabs(offset) > t->max_abs)
            t->max_abs = fabs(offset);
        t->sum_sq += offset * offset;
        t->count++;
    }
    return 0;
}

/* Takes the tributary with the stronger correlation and starts counting slips. */
int lfe_chain_tracker_start(void *handle)
{
    chain_tracker *t = (chain_tracker *)handle;
    double p0 = t->avg_re[0] * t->avg_re[0] + t->avg_im[0] * t->avg_im[0];
    double p1 = t->avg_re[1] * t->avg_re[1] + t->avg_im[1] * t->avg_im[1];
    double error;

    t->tributary = p1 > p0 ? 1 : 0;
    error = atan2(t->avg_im[t->tributary], t->avg_re[t->tributary]) / TWO_PI;
    t->started = 1;
    t->paused = 0;
    t->reseat = 0;
    t->unwrapped = error;
    t->equilibrium = llround(2.0 * error);
    t->slips[0] = 0;
    t->slips[1] = 0;
    t->max_abs = 0.0;
    t->sum_sq = 0.0;
    t->count = 0;
    return t->tributary;
}

/*
 * While looper-CR is unlocked its loop may settle on either BPSK point, and
 * looper-CR counts no slip, so the tracker stops and takes the point it
 * finds when lock returns.
 */
void lfe_chain_tracker_pause(void *handle, int pause)
{
    chain_tracker *t = (chain_tracker *)handle;

    if (t->paused && !pause)
        t->reseat = 1;
    t->paused = pause;
}

/* share of the averaged correlation power in the chosen tributary, 0.5 to 1 */
double lfe_chain_tracker_purity(void *handle)
{
    chain_tracker *t = (chain_tracker *)handle;
    double p0 = t->avg_re[0] * t->avg_re[0] + t->avg_im[0] * t->avg_im[0];
    double p1 = t->avg_re[1] * t->avg_re[1] + t->avg_im[1] * t->avg_im[1];

    return p0 + p1 > 0.0 ? (t->tributary ? p1 : p0) / (p0 + p1) : 0.0;
}

int lfe_chain_tracker_slips(void *handle, int negative)
{
    return ((chain_tracker *)handle)->slips[negative ? 1 : 0];
}

double lfe_chain_tracker_offset(void *handle)
{
    return ((chain_tracker *)handle)->last_offset;
}

double lfe_chain_tracker_max(void *handle)
{
    return ((chain_tracker *)handle)->max_abs;
}

double lfe_chain_tracker_rms(void *handle)
{
    chain_tracker *t = (chain_tracker *)handle;

    return t->count ? sqrt(t->sum_sq / (double)t->count) : 0.0;
}

/* Loop gains of looper-CR for the tanh detector, as register values */
int lfe_chain_lcr_gains(double blt, double esn0_db, int *kp, int *ki, int *comp)
{
    lcr_coeffs c;
    double kd = lcr_detector_kd(LCR_DET_TANH, esn0_db);
    int status = lcr_coeffs_compute(&c, blt, 1.0 / sqrt(2.0), kd,
                                    lcr_comp_factor(LCR_DET_TANH, esn0_db));

    *kp = (int)(((uint32_t)c.kp_e << 16) | (uint32_t)c.kp_m);
    *ki = (int)(((uint32_t)c.ki_e << 16) | (uint32_t)c.ki_m);
    *comp = c.comp_m;
    return status;
}

/* Register maps, from the software headers so that a wrong address there fails a run */

typedef struct {
    const char *name;
    uint32_t value;
} named;

static const named lcr_names[] = {
    { "CTRL", LCR_REG_CTRL },
    { "CMD", LCR_REG_CMD },
    { "STATUS", LCR_REG_STATUS },
    { "INT_STATUS", LCR_REG_INT_STATUS },
    { "INT_ENABLE", LCR_REG_INT_ENABLE },
    { "LOOP_CFG", LCR_REG_LOOP_CFG },
    { "KP_ACQ", LCR_REG_KP_ACQ },
    { "KI_ACQ", LCR_REG_KI_ACQ },
    { "KP_TRK", LCR_REG_KP_TRK },
    { "KI_TRK", LCR_REG_KI_TRK },
    { "COMP", LCR_REG_COMP },
    { "AGC_LOOP", LCR_REG_AGC_LOOP },
    { "LOCK_CFG", LCR_REG_LOCK_CFG },
    { "CNT_MISSING", LCR_REG_CNT_MISSING },
    { "CNT_DROPPED", LCR_REG_CNT_DROPPED },
    { "CNT_SLIP_POS", LCR_REG_CNT_SLIP_POS },
    { "CNT_SLIP_NEG", LCR_REG_CNT_SLIP_NEG },
    { "CNT_LOCK_LOSS", LCR_REG_CNT_LOCK_LOSS },
    { "CTRL_ENABLE", LCR_CTRL_ENABLE_MASK },
    { "CMD_COMMIT", LCR_CMD_COMMIT_MASK },
    { "STATUS_STATE", LCR_STATUS_STATE_MASK },
    { "STATUS_LOCKED", LCR_STATUS_LOCKED_MASK },
    { "STATUS_AGC_SETTLED", LCR_STATUS_AGC_SETTLED_MASK },
    { "STATUS_COMMIT_BUSY", LCR_STATUS_COMMIT_BUSY_MASK },
    { "INT_ALL", LCR_INT_ALL_MASK },
    { "LOOP_FLL_DISABLE", LCR_LOOP_CFG_FLL_DISABLE_MASK },
    { "AGC_TOL", LCR_AGC_LOOP_TOL_MASK },
    { "LOCK_ON", LCR_LOCK_CFG_LOCK_ON_MASK },
    { "LOCK_OFF", LCR_LOCK_CFG_LOCK_OFF_MASK },
    { "AGC_LOOP_RESET", LCR_AGC_LOOP_RESET },
    { NULL, 0 }
};

static const named lfe_names[] = {
    { "CTRL", LFE_REG_CTRL },
    { "CMD", LFE_REG_CMD },
    { "STATUS", LFE_REG_STATUS },
    { "INT_STATUS", LFE_REG_INT_STATUS },
    { "INT_ENABLE", LFE_REG_INT_ENABLE },
    { "MODE_CFG", LFE_REG_MODE_CFG },
    { "TLOCK_CFG", LFE_REG_TLOCK_CFG },
    { "CNT_MISSING", LFE_REG_CNT_MISSING },
    { "CNT_LOCK_LOSS", LFE_REG_CNT_LOCK_LOSS },
    { "CNT_FADE", LFE_REG_CNT_FADE },
    { "CNT_SINGULAR", LFE_REG_CNT_SINGULAR },
    { "CTRL_ENABLE", LFE_CTRL_ENABLE_MASK },
    { "CMD_COMMIT", LFE_CMD_COMMIT_MASK },
    { "STATUS_STATE", LFE_STATUS_STATE_MASK },
    { "STATUS_T_LOCKED", LFE_STATUS_T_LOCKED_MASK },
    { "STATUS_CONVERGED", LFE_STATUS_CONVERGED_MASK },
    { "STATUS_GATE_OPEN", LFE_STATUS_GATE_OPEN_MASK },
    { "STATUS_LEVEL_SETTLED", LFE_STATUS_LEVEL_SETTLED_MASK },
    { "STATUS_COMMIT_BUSY", LFE_STATUS_COMMIT_BUSY_MASK },
    { "STATUS_MODE", LFE_STATUS_MODE_MASK },
    { "INT_ALL", LFE_INT_ALL_MASK },
    { "MODE_MODE", LFE_MODE_MASK },
    { "MODE_CFG_RESET", LFE_MODE_CFG_RESET },
    { "TLOCK_SH", LFE_TLOCK_SH_MASK },
    { "TLOCK_CFG_RESET", LFE_TLOCK_CFG_RESET },
    { NULL, 0 }
};

static int lookup(const named *table, const char *name)
{
    for (int k = 0; table[k].name; k++)
        if (strcmp(table[k].name, name) == 0)
            return (int)table[k].value;
    return -1;
}

/* block 0 is looper-CR, 1 looper-FE; -1 for a name the table lacks */
int lfe_chain_name(int block, const char *name)
{
    return lookup(block ? lfe_names : lcr_names, name);
}

#ifdef __cplusplus
}
#endif
