/* DPI side of the lcr_fll unit testbench */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lcr_channel.h"
#include "lcr_fx_int.h"
#include "lcr_rng.h"

#ifdef __cplusplus
extern "C" {
#endif

#define PI 3.14159265358979323846
#define UNIT 64.0
#define LSB_HZ (LCR_CHANNEL_FS / 4294967296.0)
#define MHZ 1e6

#define WIN_MIN 8
#define WIN_MAX 14
#define WIN_COUNT (WIN_MAX - WIN_MIN + 1)
#define SNR_COUNT 2
#define STAT_OFFSETS 8
#define SETTLE_CLOCKS 8
#define COMMIT_CLOCK 2
#define COMMIT_FLIGHT 8
#define COMMIT_PER_MILLE 8
#define QUEUE 4
#define TAIL_CLOCKS 4
#define MAX_REPORTS 10

/* figures the statistics are held to */
#define PLAN_SIGMA_HZ 72.6e6
#define BIAS_LIMIT 0.25
#define SPREAD_LIMIT 0.20
#define DEFAULT_GATE 64

static const double stat_snr_db[SNR_COUNT] = {10.0, 0.0};

enum { SOURCE_CHANNEL, SOURCE_NOISE_ONLY };
enum { SEGMENT_STATS, SEGMENT_CLEAN, SEGMENT_NOISE, SEGMENT_ZERO_SIGNAL, SEGMENT_CONTROL };

typedef struct {
    int kind;
    int source;
    double esn0_db;
    int noise;
    double offset_hz;
    uint32_t fll_cfg;
    uint32_t thresh;
    uint32_t clamp;
    int windows;            /* due edges before the segment ends */
    int clocks;             /* control segments end on a clock count instead */
    int bucket;             /* W and Es/N0 cell of the statistics, or -1 */
} segment_t;

/* inputs of lcr_fll in one cycle */
typedef struct {
    int rst_n;
    int valid;
    int gap;
    int commit;
    int state;
    int ack;
    int restart;
    int64_t nu;
    int in_i[LCR_FX_MAX_LANES];
    int in_q[LCR_FX_MAX_LANES];
    double x_i[LCR_FX_MAX_LANES];
    double x_q[LCR_FX_MAX_LANES];
    uint32_t fll_cfg;
    uint32_t thresh;
    uint32_t clamp;
} stimulus_t;

/* double-precision squared differential detector, aligned with the FLL's stages */
typedef struct {
    double last_i;
    double last_q;
    int last_valid;
    double slot_re_s6;
    double slot_im_s6;
    double slot_re_s7;
    double slot_im_s7;
    double win_re;
    double win_im;
    double queue[QUEUE];
    int queued;
} detector_t;

typedef struct {
    int windows;
    int count;
    double sum_fixed;
    double sum2_fixed;
    int count_double;
    double sum_double;
    double sum2_double;
} bucket_t;

typedef struct {
    int lanes;
    int seed;
    lcr_rng rng;
    lcr_fx_t *model;
    lcr_fx_state_t next;
    stimulus_t in;
    detector_t det;

    segment_t *segment;
    int segments;
    int index;
    int clock_in_segment;
    int settle_left;
    int due_count;
    int tail_left;
    int observed;           /* segment of the edge being checked */
    lcr_channel *channel;
    lcr_rng noise_rng;

    /* driving sequencer, whose registers become the inputs of the next cycle */
    int restart;
    int state;
    int remembered;
    int state_left;
    int req_seen;
    int64_t nu;
    int prev_valid;
    int valid_percent;
    int commit_wait;
    int commit_quiet;

    /* results */
    int cycle;
    int due;                /* the last edge was the update edge of a window */
    double due_double;
    int mismatches;
    bucket_t bucket[WIN_COUNT * SNR_COUNT];
    int clean_windows;
    int clean_counted;
    int noise_windows;
    int noise_counted;
    double noise_worst_ratio;
    int zero_windows;
    int zero_counted;
    long handoffs;
    long clamped;
    long restarts;
    long discarded;
    long holdovers;
    long gaps;
    long commits;
    long commits_in_solve;
    long commits_at_update;
    int control_segments;
} bench_t;

static bench_t bench;

static uint32_t draw(uint32_t n)
{
    return n ? (uint32_t)(lcr_rng_next(&bench.rng) % n) : 0u;
}

static int chance_per_mille(int per_mille)
{
    return (int)draw(1000) < per_mille;
}

static uint32_t fll_config(int win_first, int win, int gain_sh, int handoff_n, int gate)
{
    return (uint32_t)win_first | ((uint32_t)win << 4) | ((uint32_t)gain_sh << 8)
           | ((uint32_t)handoff_n << 12) | ((uint32_t)gate << 16);
}

static double hz(int32_t cycles_per_symbol)
{
    return cycles_per_symbol * LSB_HZ;
}

/* Segments */

static segment_t *add_segment(void)
{
    segment_t *s;

    bench.segment = (segment_t *)realloc(bench.segment,
                                         (size_t)(bench.segments + 1) * sizeof(segment_t));
    s = &bench.segment[bench.segments++];
    memset(s, 0, sizeof(*s));
    s->noise = 1;
    s->fll_cfg = lcr_fx_cfg_reset[LCR_FX_CFG_FLL];
    s->thresh = lcr_fx_cfg_reset[LCR_FX_CFG_FLL_THRESH];
    s->clamp = lcr_fx_cfg_reset[LCR_FX_CFG_FREQ_CLAMP];
    s->bucket = -1;
    return s;
}

static void plan_statistics(int windows_per_offset)
{
    for (int w = WIN_MIN; w <= WIN_MAX; w++) {
        for (int n = 0; n < SNR_COUNT; n++) {
            for (int k = 0; k < STAT_OFFSETS; k++) {
                segment_t *s = add_segment();
                double spacing = 600.0 / STAT_OFFSETS;

                /* GATE 0 counts every window, and THRESH 0 keeps the hand-off away */
                s->kind = SEGMENT_STATS;
                s->esn0_db = stat_snr_db[n];
                s->offset_hz = (-300.0 + spacing * (k + lcr_rng_uniform(&bench.rng))) * MHZ;
                s->fll_cfg = fll_config(w, w, 1, 15, 0);
                s->thresh = 0;
                s->windows = windows_per_offset;
                s->bucket = (w - WIN_MIN) * SNR_COUNT + n;
            }
        }
    }
}

static void plan_gate(int windows)
{
    static const double clean_offsets[] = {-280e6, -60e6, 15e6, 130e6, 295e6};

    for (int k = 0; k < 5; k++) {
        segment_t *s = add_segment();
        s->kind = SEGMENT_CLEAN;
        s->noise = 0;
        s->offset_hz = clean_offsets[k];
        s->windows = windows;
    }
    for (int k = 0; k < 2; k++) {
        segment_t *s = add_segment();
        s->kind = SEGMENT_NOISE;
        s->esn0_db = -20.0;
        s->offset_hz = k ? 150e6 : -40e6;
        s->windows = 2 * windows;
    }
    {
        segment_t *s = add_segment();
        s->kind = SEGMENT_ZERO_SIGNAL;
        s->source = SOURCE_NOISE_ONLY;
        s->windows = 2 * windows;
    }
}

/* FLL_CFG, FLL_THRESH and FREQ_CLAMP of a control segment or of a commit in its run */
static void draw_settings(uint32_t *fll_cfg, uint32_t *thresh, uint32_t *clamp)
{
    int win = 5 + (int)draw(10);
    int win_first = draw(3) ? 5 + (int)draw(10) : win;
    int gain_sh = draw(4) ? (int)draw(4) : (int)draw(16);
    int handoff_n = draw(5) ? (int)draw(4) : (int)draw(16);
    int gate = draw(3) ? DEFAULT_GATE : (int)draw(256);

    *fll_cfg = fll_config(win_first, win, gain_sh, handoff_n, gate);
    /* a wide threshold lets open-loop windows hand off */
    *thresh = draw(2) ? (uint32_t)draw(1u << 28) : lcr_fx_cfg_reset[LCR_FX_CFG_FLL_THRESH];
    switch (draw(4)) {
    case 0:
        *clamp = (uint32_t)draw(1u << 25);
        break;
    case 1:
        *clamp = 0x7FFFFFFFu - (uint32_t)draw(1u << 20);
        break;
    default:
        *clamp = lcr_fx_cfg_reset[LCR_FX_CFG_FREQ_CLAMP];
        break;
    }
}

static void plan_control(int count, int clocks)
{
    static const double snr_choice[] = {30.0, 10.0, 10.0, 3.0, 0.0};

    for (int k = 0; k < count; k++) {
        segment_t *s = add_segment();

        s->kind = SEGMENT_CONTROL;
        draw_settings(&s->fll_cfg, &s->thresh, &s->clamp);
        s->esn0_db = snr_choice[draw(5)];
        s->offset_hz = draw(3) ? (lcr_rng_uniform(&bench.rng) - 0.5) * 600e6
                               : (lcr_rng_uniform(&bench.rng) - 0.5) * 4e6;
        s->clocks = clocks;
    }
}

/* Sources */

static void start_source(const segment_t *s)
{
    lcr_channel_config cfg;

    if (bench.channel)
        lcr_channel_free(bench.channel);
    bench.channel = NULL;
    lcr_channel_defaults(&cfg);
    cfg.lanes = bench.lanes;
    cfg.esn0_db = s->esn0_db;
    cfg.noise = s->noise;
    cfg.freq_hz = s->offset_hz;
    cfg.phase_cycles = lcr_rng_uniform(&bench.rng);
    cfg.seed = lcr_rng_next(&bench.rng) >> 1;
    bench.channel = lcr_channel_new(&cfg);
    lcr_rng_seed(&bench.noise_rng, lcr_rng_next(&bench.rng));
}

static int quantize(double x)
{
    long v = lround(x * UNIT);
    return v > 511 ? 511 : (v < -512 ? -512 : (int)v);
}

static void draw_samples(int valid)
{
    stimulus_t *in = &bench.in;
    const segment_t *s = &bench.segment[bench.index];

    if (!valid) {
        /* an invalid slot carries leftovers, which the FLL must ignore */
        for (int k = 0; k < bench.lanes; k++) {
            in->in_i[k] = (int)draw(1024) - 512;
            in->in_q[k] = (int)draw(1024) - 512;
            in->x_i[k] = 0.0;
            in->x_q[k] = 0.0;
        }
        return;
    }
    if (s->source == SOURCE_NOISE_ONLY) {
        for (int k = 0; k < bench.lanes; k++) {
            in->x_i[k] = sqrt(0.5) * lcr_rng_gauss(&bench.noise_rng);
            in->x_q[k] = sqrt(0.5) * lcr_rng_gauss(&bench.noise_rng);
        }
    } else if (bench.channel) {
        lcr_channel_beat_double(bench.channel, in->x_i, in->x_q, bench.lanes);
    }
    for (int k = 0; k < bench.lanes; k++) {
        in->in_i[k] = quantize(in->x_i[k]);
        in->in_q[k] = quantize(in->x_q[k]);
    }
}

/* Driving sequencer */

static int64_t wrap48(int64_t v)
{
    return lcr_fx_wrap(v, 48);
}

/* nu after the hand-off, which is not clamped */
static int64_t handoff_nu(int64_t nu, int32_t f_fll, int32_t step)
{
    return wrap48(nu + ((int64_t)f_fll + step) * 65536);
}

/* integrator step, checked against the clamp before it is taken */
static int64_t loop_nu(int64_t nu, int32_t f_fll, uint32_t clamp)
{
    int64_t total = lcr_fx_asr(nu, 16) + f_fll;
    int64_t dv = (int64_t)draw(1u << 24) - (1 << 23);

    if (draw(50) == 0)
        dv *= 4096;
    if (total > (int64_t)clamp)
        return wrap48(((int64_t)clamp - f_fll) * 65536);
    if (total < -(int64_t)clamp)
        return wrap48((-(int64_t)clamp - f_fll) * 65536);
    return wrap48(nu + dv);
}

static void enter_fll(void)
{
    bench.state = LCR_FX_ST_FLL;
    bench.restart = 1;
    bench.restarts++;
}

/* Statistics and gate segments stay in FLL and take a request at once. */
static void drive_fll_only(const lcr_fx_state_t *cur)
{
    stimulus_t *in = &bench.in;

    if (bench.state == LCR_FX_ST_FLL && cur->fll.handoff_req && bench.req_seen >= 2 && !in->restart) {
        in->ack = 1;
        bench.nu = handoff_nu(bench.nu, cur->fll.f_fll, cur->fll.handoff_step);
        bench.state = LCR_FX_ST_PLL_ACQ;
        bench.state_left = 3;
        bench.handoffs++;
    } else if (bench.state == LCR_FX_ST_PLL_ACQ && --bench.state_left <= 0) {
        enter_fll();
    }
}

/* Control segments walk through the sequencer's states at random. */
static void drive_control(const lcr_fx_state_t *cur)
{
    stimulus_t *in = &bench.in;
    int state = bench.state;
    int loop = state == LCR_FX_ST_PLL_ACQ || state == LCR_FX_ST_TRACK;

    if (state == LCR_FX_ST_IDLE || state == LCR_FX_ST_AGC) {
        if (--bench.state_left <= 0) {
            if (state == LCR_FX_ST_IDLE) {
                bench.state = LCR_FX_ST_AGC;
                bench.state_left = 1 + (int)draw(20);
            } else {
                enter_fll();
            }
        }
        return;
    }

    if (chance_per_mille(1) && draw(4) == 0) {
        bench.state = LCR_FX_ST_IDLE;
        bench.state_left = 1 + (int)draw(10);
        bench.nu = 0;
    } else if (state == LCR_FX_ST_HOLDOVER) {
        if (--bench.state_left <= 0) {
            if (draw(4) == 0) {
                bench.state = LCR_FX_ST_AGC;
                bench.state_left = 1 + (int)draw(30);
            } else if (draw(3) == 0) {
                enter_fll();
            } else {
                bench.state = bench.remembered;
            }
        }
    } else if (state != LCR_FX_ST_FLL && chance_per_mille(2)) {
        enter_fll();
    } else if (state == LCR_FX_ST_FLL && chance_per_mille(1)) {
        enter_fll();
    } else if (chance_per_mille(2)) {
        bench.remembered = state;
        bench.state = LCR_FX_ST_HOLDOVER;
        bench.state_left = 1 + (int)(draw(3) ? draw(60) : draw(1500));
        bench.holdovers++;
    } else if (state == LCR_FX_ST_FLL && cur->fll.handoff_req && bench.req_seen >= 2 && !in->restart) {
        in->ack = 1;
        bench.nu = handoff_nu(bench.nu, cur->fll.f_fll, cur->fll.handoff_step);
        bench.state = LCR_FX_ST_PLL_ACQ;
        bench.handoffs++;
    } else if (state == LCR_FX_ST_PLL_ACQ && chance_per_mille(3)) {
        bench.state = LCR_FX_ST_TRACK;
    }

    if (loop && bench.prev_valid && bench.state == state)
        bench.nu = loop_nu(bench.nu, cur->fll.f_fll, in->clamp);
}

/* New settings in a control run, COMMIT two clocks later, and no shadow write while the
   commit is in flight, as the CSR holds them */
static void drive_commit(void)
{
    stimulus_t *in = &bench.in;

    if (bench.commit_wait > 0) {
        if (--bench.commit_wait == 0) {
            in->commit = 1;
            bench.commit_quiet = COMMIT_FLIGHT;
            bench.commits++;
        }
    } else if (bench.commit_quiet > 0) {
        bench.commit_quiet--;
    } else if (chance_per_mille(COMMIT_PER_MILLE)) {
        draw_settings(&in->fll_cfg, &in->thresh, &in->clamp);
        bench.commit_wait = COMMIT_CLOCK;
    }
}

static void start_segment(void)
{
    const segment_t *s = &bench.segment[bench.index];

    bench.clock_in_segment = 0;
    bench.commit_wait = 0;
    bench.commit_quiet = 0;
    bench.due_count = 0;
    bench.tail_left = TAIL_CLOCKS;
    bench.settle_left = SETTLE_CLOCKS;
    bench.state = LCR_FX_ST_IDLE;
    bench.nu = 0;
    bench.valid_percent = 100;
    if (s->kind == SEGMENT_CONTROL) {
        static const int valid_choice[] = {100, 95, 70, 100, 30};
        bench.valid_percent = valid_choice[bench.index % 5];
        bench.nu = wrap48((int64_t)(lcr_rng_next(&bench.rng) >> 16) >> (draw(16) + 2));
    }
    start_source(s);
}

/* inputs of the next cycle, chosen from the model's registers after the last edge */
static void draw_cycle(void)
{
    const lcr_fx_state_t *cur = &bench.model->cur;
    stimulus_t *in = &bench.in;
    const segment_t *s;

    in->rst_n = bench.cycle >= 3;
    in->ack = 0;
    in->commit = 0;
    in->gap = 0;
    in->state = bench.state;
    in->nu = bench.nu;
    in->restart = bench.restart;
    bench.restart = 0;

    /* the request is taken in the second cycle it is seen */
    bench.req_seen = cur->fll.handoff_req ? bench.req_seen + 1 : 0;

    if (bench.index < bench.segments && in->rst_n) {
        s = &bench.segment[bench.index];
        if (bench.settle_left > 0) {
            /* IDLE clears the FLL, and the new settings commit on a quiet slot */
            if (bench.settle_left == SETTLE_CLOCKS) {
                in->fll_cfg = s->fll_cfg;
                in->thresh = s->thresh;
                in->clamp = s->clamp;
            }
            in->commit = bench.settle_left == SETTLE_CLOCKS - COMMIT_CLOCK;
            if (--bench.settle_left == 0) {
                if (s->kind == SEGMENT_CONTROL) {
                    bench.state = LCR_FX_ST_AGC;
                    bench.state_left = 1 + (int)draw(10);
                } else {
                    enter_fll();
                }
            }
        } else if (s->kind == SEGMENT_CONTROL) {
            drive_control(cur);
            drive_commit();
        } else {
            drive_fll_only(cur);
        }
    }

    in->valid = in->rst_n && (int)draw(100) < bench.valid_percent;
    if (in->valid && !bench.prev_valid && bench.cycle > 3 && draw(2)) {
        in->gap = 1;
        bench.gaps++;
    } else if (in->valid && bench.valid_percent < 100 && draw(400) == 0) {
        in->gap = 1;
        bench.gaps++;
    }
    bench.prev_valid = in->valid;
    draw_samples(in->valid);
}

/* Double-precision detector */

static void detector_reset(detector_t *d)
{
    memset(d, 0, sizeof(*d));
}

static void detector_clock(const lcr_fx_fll_t *cur, const lcr_fx_fll_t *next, int idle)
{
    detector_t *d = &bench.det;
    const stimulus_t *in = &bench.in;
    int restart = bench.model->cur.pll.fll_restart;
    int in_fll = bench.model->cur.pll.state == LCR_FX_ST_FLL;
    int guard_end = cur->phase == LCR_FX_FLL_SOLVE
                    && cur->since_full + 1 == LCR_FX_FLL_SOLVE_CLOCKS + LCR_FX_FLL_GUARD_CLOCKS
                    && next->phase == LCR_FX_FLL_ACCUMULATE;
    int accumulate = restart || cur->phase == LCR_FX_FLL_ACCUMULATE || guard_end;
    int closed = next->phase == LCR_FX_FLL_SOLVE && next->since_full == 0;
    double re = 0.0, im = 0.0;

    bench.due = 0;
    if (idle) {
        d->win_re = d->win_im = 0.0;
        d->queued = 0;
    } else {
        if (restart) {
            d->win_re = d->win_im = 0.0;
            d->queued = 0;
        }
        if (cur->phase == LCR_FX_FLL_SOLVE && next->since_full == LCR_FX_FLL_SOLVE_CLOCKS
            && !restart) {
            bench.due = 1;
            bench.due_double = d->queued ? d->queue[0] : NAN;
            if (d->queued) {
                memmove(d->queue, d->queue + 1, (size_t)(QUEUE - 1) * sizeof(double));
                d->queued--;
            }
            if (!in_fll)
                bench.discarded++;
            if (bench.segment[bench.index].kind == SEGMENT_NOISE
                || bench.segment[bench.index].kind == SEGMENT_ZERO_SIGNAL) {
                double mag = fabs((double)cur->solve_zr) + fabs((double)cur->solve_zi);
                double ratio = cur->solve_zm > 0 ? mag / (double)cur->solve_zm : 0.0;
                if (ratio > bench.noise_worst_ratio)
                    bench.noise_worst_ratio = ratio;
            }
        }
        if (accumulate && in_fll && cur->s7.valid) {
            if (cur->s7.gap)
                d->win_re = d->win_im = 0.0;
            d->win_re += d->slot_re_s7;
            d->win_im += d->slot_im_s7;
            if (closed) {
                if (d->queued < QUEUE)
                    d->queue[d->queued++] = atan2(d->win_im, d->win_re) / (4.0 * PI);
                d->win_re = d->win_im = 0.0;
            }
        }
    }

    /* edges 6 and 7 */
    d->slot_re_s7 = d->slot_re_s6;
    d->slot_im_s7 = d->slot_im_s6;
    {
        double prev_i = d->last_i, prev_q = d->last_q;
        for (int k = 0; k < bench.lanes; k++) {
            double ur = in->x_i[k] * prev_i + in->x_q[k] * prev_q;
            double ui = in->x_q[k] * prev_i - in->x_i[k] * prev_q;
            if (k > 0 || d->last_valid) {
                re += ur * ur - ui * ui;
                im += 2.0 * ur * ui;
            }
            prev_i = in->x_i[k];
            prev_q = in->x_q[k];
        }
        d->last_i = prev_i;
        d->last_q = prev_q;
        d->last_valid = in->valid;
    }
    d->slot_re_s6 = re;
    d->slot_im_s6 = im;
}

/* Model */

static void model_reset(void)
{
    lcr_fx_fll_reset(&bench.model->cur.fll);
    detector_reset(&bench.det);
}

static void model_clock(void)
{
    lcr_fx_t *fx = bench.model;
    lcr_fx_state_t *cur = &fx->cur;
    const stimulus_t *in = &bench.in;
    lcr_fx_tag_t *s5 = &cur->nco.s5;

    if (!in->rst_n) {
        model_reset();
        return;
    }

    memset(s5, 0, sizeof(*s5));
    s5->valid = in->valid;
    s5->gap = in->gap;
    s5->commit = in->commit;
    s5->cfg = cur->fll.s6.cfg;
    if (in->commit) {
        s5->cfg.reg[LCR_FX_CFG_FLL] = in->fll_cfg;
        s5->cfg.reg[LCR_FX_CFG_FLL_THRESH] = in->thresh;
        s5->cfg.reg[LCR_FX_CFG_FREQ_CLAMP] = in->clamp;
    }
    for (int k = 0; k < bench.lanes; k++) {
        cur->nco.out_i[k] = in->in_i[k];
        cur->nco.out_q[k] = in->in_q[k];
    }

    /* The acknowledge is the bench's own input, so the model's other terms are set to agree. */
    cur->csr.enable = 1;
    cur->csr.reacquire = !in->ack;
    cur->agc.fade = 0;
    cur->pll.s7.valid = 0;
    cur->pll.state = in->state;
    cur->pll.nu = in->nu;
    cur->pll.fll_restart = in->restart;

    bench.next.fll = cur->fll;
    lcr_fx_fll_clock(fx, &bench.next);
    if (cur->fll.s7.commit && bench.index < bench.segments
        && bench.segment[bench.index].kind == SEGMENT_CONTROL && bench.settle_left == 0) {
        if (cur->fll.phase == LCR_FX_FLL_SOLVE)
            bench.commits_in_solve++;
        if (cur->fll.phase == LCR_FX_FLL_SOLVE
            && cur->fll.since_full + 1 == LCR_FX_FLL_SOLVE_CLOCKS)
            bench.commits_at_update++;
    }
    detector_clock(&cur->fll, &bench.next.fll, in->state == LCR_FX_ST_IDLE);
    if (bench.next.fll.update && !bench.next.fll.handoff_req) {
        int64_t nu_hi = lcr_fx_asr(in->nu, 16);
        int64_t clamp = cur->fll.s7.cfg.reg[LCR_FX_CFG_FREQ_CLAMP];
        int32_t high = (int32_t)lcr_fx_wrap(clamp - nu_hi, 32);
        int32_t low = (int32_t)lcr_fx_wrap(-clamp - nu_hi, 32);
        if (bench.next.fll.f_fll == high || bench.next.fll.f_fll == low)
            bench.clamped++;
    }
    cur->fll = bench.next.fll;
}

static void segment_progress(void)
{
    const segment_t *s;

    if (bench.index >= bench.segments || bench.settle_left > 0)
        return;
    s = &bench.segment[bench.index];
    bench.clock_in_segment++;
    if (bench.due)
        bench.due_count++;
    if (!s->clocks && bench.due_count >= s->windows && !bench.due && bench.tail_left > 0)
        bench.tail_left--;
    if ((s->clocks && bench.clock_in_segment >= s->clocks)
        || (!s->clocks && bench.due_count >= s->windows && bench.tail_left == 0)) {
        bench.index++;
        if (bench.index < bench.segments)
            start_segment();
    }
}

/* DPI */

int lcr_fll_tb_start(int lanes, int seed, int stats_windows, int control_segments,
                     int control_clocks)
{
    memset(&bench, 0, sizeof(bench));
    bench.lanes = lanes;
    bench.seed = seed;
    lcr_rng_seed(&bench.rng, (uint64_t)seed * 0x9E3779B97F4A7C15ull + 0xF11ull);
    bench.model = lcr_fx_new(lanes);
    if (!bench.model)
        return 0;

    if (stats_windows > 0) {
        plan_statistics(stats_windows);
        plan_gate(8);
    }
    plan_control(control_segments, control_clocks);
    bench.control_segments = control_segments;
    if (bench.segments == 0)
        return 0;

    bench.in.fll_cfg = lcr_fx_cfg_reset[LCR_FX_CFG_FLL];
    bench.in.thresh = lcr_fx_cfg_reset[LCR_FX_CFG_FLL_THRESH];
    bench.in.clamp = lcr_fx_cfg_reset[LCR_FX_CFG_FREQ_CLAMP];
    model_reset();
    start_segment();
    return 1;
}

/* Draws the inputs of the next cycle and steps the model over its edge, 0 at the end. */
int lcr_fll_tb_next(void)
{
    if (bench.index >= bench.segments)
        return 0;
    draw_cycle();
    model_clock();
    bench.observed = bench.index;
    segment_progress();
    bench.cycle++;
    return 1;
}

void lcr_fll_tb_controls(int *rst_n, int *valid, int *gap, int *commit, int *state, int *ack,
                         int *restart)
{
    *rst_n = bench.in.rst_n;
    *valid = bench.in.valid;
    *gap = bench.in.gap;
    *commit = bench.in.commit;
    *state = bench.in.state;
    *ack = bench.in.ack;
    *restart = bench.in.restart;
}

long long lcr_fll_tb_nu(void)
{
    return (long long)((uint64_t)bench.in.nu & 0xFFFFFFFFFFFFull);
}

/* I in the low 10 bits, Q in the high 10 bits */
int lcr_fll_tb_lane(int lane)
{
    return (bench.in.in_i[lane] & 0x3FF) | ((bench.in.in_q[lane] & 0x3FF) << 10);
}

void lcr_fll_tb_config(int *fll_cfg, int *thresh, int *clamp)
{
    *fll_cfg = (int)bench.in.fll_cfg;
    *thresh = (int)bench.in.thresh;
    *clamp = (int)bench.in.clamp;
}

void lcr_fll_tb_expected(int *f_fll, int *req, int *step, int *estimate, int *update)
{
    const lcr_fx_fll_t *fll = &bench.model->cur.fll;

    *f_fll = fll->f_fll;
    *req = fll->handoff_req;
    *step = fll->handoff_step;
    *estimate = fll->estimate;
    *update = fll->update;
}

/* The RTL's outputs after the edge. Its estimates are counted where it reports them, so the
   statistics hold even when its update edges drift from the model's. */
void lcr_fll_tb_observe(int differs, int update, int estimate)
{
    const segment_t *s;

    if (differs)
        bench.mismatches++;
    if (bench.observed >= bench.segments)
        return;
    s = &bench.segment[bench.observed];

    switch (s->kind) {
    case SEGMENT_STATS: {
        bucket_t *b = &bench.bucket[s->bucket];
        double truth = s->offset_hz;

        if (update) {
            double error = hz(estimate) - truth;
            b->count++;
            b->sum_fixed += error;
            b->sum2_fixed += error * error;
        }
        if (bench.due && !isnan(bench.due_double)) {
            double error = bench.due_double * LCR_CHANNEL_FS - truth;
            b->windows++;
            b->count_double++;
            b->sum_double += error;
            b->sum2_double += error * error;
        }
        break;
    }
    case SEGMENT_CLEAN:
        bench.clean_windows += bench.due;
        bench.clean_counted += update;
        break;
    case SEGMENT_NOISE:
        bench.noise_windows += bench.due;
        bench.noise_counted += update;
        break;
    case SEGMENT_ZERO_SIGNAL:
        bench.zero_windows += bench.due;
        bench.zero_counted += update;
        break;
    default:
        break;
    }
}

int lcr_fll_tb_mismatch_budget(void)
{
    return bench.mismatches < MAX_REPORTS;
}

void lcr_fll_tb_explain(void)
{
    const lcr_fx_fll_t *fll = &bench.model->cur.fll;
    const stimulus_t *in = &bench.in;
    const segment_t *s = &bench.segment[bench.index < bench.segments ? bench.index
                                                                     : bench.segments - 1];

    printf("  inputs: valid %d gap %d commit %d state %d ack %d restart %d nu 0x%012llx\n",
           in->valid, in->gap, in->commit, in->state, in->ack, in->restart,
           (unsigned long long)((uint64_t)in->nu & 0xFFFFFFFFFFFFull));
    printf("  segment %d kind %d FLL_CFG 0x%08x THRESH 0x%08x CLAMP 0x%08x offset %.3f MHz\n",
           bench.index, s->kind, s->fll_cfg, s->thresh, s->clamp, s->offset_hz / MHZ);
    printf("  model: phase %d slots %u first %d since_full %d count %d window ZR %lld ZI %lld "
           "ZM %lld\n",
           fll->phase, fll->slots, fll->first, fll->since_full, fll->handoff_count,
           (long long)fll->zr, (long long)fll->zi, (long long)fll->zm);
    printf("  solved: ZR %lld ZI %lld ZM %lld first %d\n", (long long)fll->solve_zr,
           (long long)fll->solve_zi, (long long)fll->solve_zm, fll->solve_first);
}

static int report(int pass, const char *name, const char *detail)
{
    printf("%s %s: %s\n", pass ? "PASS" : "FAIL", name, detail);
    return pass ? 0 : 1;
}

/* Prints the figures and one PASS or FAIL line per check, returns the failures. */
int lcr_fll_tb_finish(int cycles)
{
    char name[64], text[256];
    int failed = 0;
    int stats = 0;

    printf("clocks %d, hand-offs %ld, restarts %ld, holdovers %ld, discarded updates %ld, "
           "clamped updates %ld, gap slots %ld\n",
           cycles, bench.handoffs, bench.restarts, bench.holdovers, bench.discarded,
           bench.clamped, bench.gaps);
    snprintf(text, sizeof(text), "%d clocks, %d differing", cycles, bench.mismatches);
    snprintf(name, sizeof(name), "fll_bitexact_seed%d", bench.seed);
    failed += report(bench.mismatches == 0 && bench.index >= bench.segments, name, text);
    if (bench.control_segments > 0) {
        printf("commits in the run %ld, during a solve %ld, on an update edge %ld\n",
               bench.commits, bench.commits_in_solve, bench.commits_at_update);
        snprintf(name, sizeof(name), "fll_commit_coverage_seed%d", bench.seed);
        snprintf(text, sizeof(text), "%ld commits during a solve, %ld on an update edge",
                 bench.commits_in_solve, bench.commits_at_update);
        failed += report(bench.commits_in_solve > 0 && bench.commits_at_update > 0, name, text);
        snprintf(name, sizeof(name), "fll_control_coverage_seed%d", bench.seed);
        snprintf(text, sizeof(text), "hand-offs, holdovers, discarded and clamped updates, "
                 "gap slots all reached");
        failed += report(bench.handoffs > 0 && bench.holdovers > 0 && bench.discarded > 0
                             && bench.clamped > 0 && bench.gaps > 0,
                         name, text);
    }

    for (int b = 0; b < WIN_COUNT * SNR_COUNT; b++)
        stats += bench.bucket[b].windows;
    if (stats == 0)
        return failed;

    printf("W   Es/N0  windows  bias      (double)  spread    (double)  ratio  plan      (MHz)\n");
    for (int w = WIN_MIN; w <= WIN_MAX; w++) {
        for (int n = 0; n < SNR_COUNT; n++) {
            const bucket_t *b = &bench.bucket[(w - WIN_MIN) * SNR_COUNT + n];
            double count = b->count > 1 ? b->count : 2;
            double count_double = b->count_double > 1 ? b->count_double : 2;
            double bias = b->sum_fixed / count;
            double spread = sqrt((b->sum2_fixed - b->sum_fixed * bias) / (count - 1));
            double mean_double = b->sum_double / count_double;
            double spread_double = sqrt((b->sum2_double - b->sum_double * mean_double)
                                        / (count_double - 1));
            double plan = PLAN_SIGMA_HZ / sqrt(ldexp(1.0, w));
            double ratio = spread / spread_double;
            double sigma = stat_snr_db[n] >= 10.0 ? plan : spread_double;
            int ok = b->count > 1 && b->count == b->windows;

            printf("%-3d %4.0f   %6d  %8.3f  %8.3f  %8.3f  %8.3f  %5.3f  %8.3f\n", w,
                   stat_snr_db[n], b->count, bias / MHZ, mean_double / MHZ, spread / MHZ,
                   spread_double / MHZ, ratio, plan / MHZ);

            snprintf(name, sizeof(name), "fll_bias_w%d_%.0fdb", w, stat_snr_db[n]);
            snprintf(text, sizeof(text), "%.3f MHz, limit %.3f MHz (%d of %d windows)",
                     bias / MHZ, BIAS_LIMIT * sigma / MHZ, b->count, b->windows);
            failed += report(ok && fabs(bias) <= BIAS_LIMIT * sigma, name, text);

            snprintf(name, sizeof(name), "fll_spread_w%d_%.0fdb", w, stat_snr_db[n]);
            snprintf(text, sizeof(text), "%.3f MHz against %.3f MHz of the double detector",
                     spread / MHZ, spread_double / MHZ);
            failed += report(ok && fabs(ratio - 1.0) <= SPREAD_LIMIT, name, text);
        }
    }

    snprintf(text, sizeof(text), "%d of %d windows counted", bench.clean_counted,
             bench.clean_windows);
    failed += report(bench.clean_windows > 0 && bench.clean_counted == bench.clean_windows,
                     "fll_gate_clean", text);
    printf("noise windows: largest (|ZR| + |ZI|) / ZM %.4f, gate at %.4f\n",
           bench.noise_worst_ratio, DEFAULT_GATE / 256.0);
    snprintf(text, sizeof(text), "%d of %d windows counted at -20 dB", bench.noise_counted,
             bench.noise_windows);
    failed += report(bench.noise_windows > 0 && bench.noise_counted == 0, "fll_gate_noise", text);
    snprintf(text, sizeof(text), "%d of %d windows counted", bench.zero_counted,
             bench.zero_windows);
    failed += report(bench.zero_windows > 0 && bench.zero_counted == 0, "fll_gate_zero_signal",
                     text);
    return failed;
}

#ifdef __cplusplus
}
#endif
