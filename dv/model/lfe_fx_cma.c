/* lfe_cma: tap accumulators, CMA gradient, mode rules, monitor, convergence and gate */
#include <string.h>

#include "lfe_fx_int.h"

enum { TAP_A = 0, TAP_B, TAP_C, TAP_D };
enum { ROW_X = 0, ROW_Y = 1 };
enum { SAMPLE_PREVIOUS = 0, SAMPLE_CURRENT = 1 };

int32_t lfe_fx_acc_load(int tap)
{
    if (tap < -2047)
        tap = -2047;
    return tap * (1 << LFE_FX_ACC_FRAC) + (1 << (LFE_FX_ACC_FRAC - 1));
}

int32_t lfe_fx_acc_add(int32_t acc, int64_t delta)
{
    int64_t sum = (int64_t)acc + delta;

    return (int32_t)(sum < LFE_FX_ACC_MIN ? LFE_FX_ACC_MIN : (sum > LFE_FX_ACC_MAX ? LFE_FX_ACC_MAX : sum));
}

int lfe_fx_cma_mode(uint32_t mode_cfg)
{
    int mode = (int)lfe_fx_field(mode_cfg, 0, 2);

    return mode == 3 ? LFE_FX_MODE_FROZEN : mode;
}

void lfe_fx_cma_reset(lfe_fx_cma_t *cma)
{
    memset(cma, 0, sizeof(*cma));
    for (int t = 0; t < 4; t++)
        for (int part = 0; part < 2; part++)
            cma->acc[t][part] = lfe_fx_acc_load(0);
    cma->mode_cfg = lfe_fx_cfg_reset[LFE_FX_CFG_MODE];
    cma->cma_cfg_mu = lfe_fx_cfg_reset[LFE_FX_CFG_CMA];
    cma->sing_frac = lfe_fx_cfg_reset[LFE_FX_CFG_SING];
    cma->sing_count = lfe_fx_cfg_reset[LFE_FX_CFG_SING];
    cma->cma_cfg_avg = lfe_fx_cfg_reset[LFE_FX_CFG_CMA];
    cma->conv_cfg = lfe_fx_cfg_reset[LFE_FX_CFG_CONV];
}

static lfe_fx_tap_t acc_tap(const int32_t *acc)
{
    lfe_fx_tap_t t;

    t.i = (int)lfe_fx_asr(acc[0], LFE_FX_ACC_FRAC);
    t.q = (int)lfe_fx_asr(acc[1], LFE_FX_ACC_FRAC);
    return t;
}

/* c = -conj(b), d = conj(a) */
static void complement(lfe_fx_tap_t a, lfe_fx_tap_t b, lfe_fx_tap_t *c, lfe_fx_tap_t *d)
{
    c->i = -b.i;
    c->q = b.q;
    d->i = a.i;
    d->q = -a.q;
}

void lfe_fx_cma_present(const lfe_fx_cma_t *cma, uint32_t *taps)
{
    lfe_fx_tap_t t[4];

    for (int k = 0; k < 4; k++)
        t[k] = acc_tap(cma->acc[k]);
    if (lfe_fx_cma_mode(cma->mode_cfg) == LFE_FX_MODE_SINGLE)
        complement(t[TAP_A], t[TAP_B], &t[TAP_C], &t[TAP_D]);
    for (int k = 0; k < 4; k++)
        taps[k] = lfe_fx_tap_pack(t[k]);
}

void lfe_fx_cma_monitor(const uint32_t *taps, int64_t *m, int64_t *pp)
{
    lfe_fx_tap_t a = lfe_fx_tap_unpack(taps[TAP_A]);
    lfe_fx_tap_t b = lfe_fx_tap_unpack(taps[TAP_B]);
    lfe_fx_tap_t c = lfe_fx_tap_unpack(taps[TAP_C]);
    lfe_fx_tap_t d = lfe_fx_tap_unpack(taps[TAP_D]);
    int64_t det_i = (int64_t)a.i * d.i - (int64_t)a.q * d.q - ((int64_t)b.i * c.i - (int64_t)b.q * c.q);
    int64_t det_q = (int64_t)a.i * d.q + (int64_t)a.q * d.i - ((int64_t)b.i * c.q + (int64_t)b.q * c.i);
    int64_t det_i8 = lfe_fx_asr(det_i, 8);
    int64_t det_q8 = lfe_fx_asr(det_q, 8);
    int64_t power_x = lfe_fx_asr((int64_t)a.i * a.i + (int64_t)a.q * a.q + (int64_t)b.i * b.i + (int64_t)b.q * b.q, 8);
    int64_t power_y = lfe_fx_asr((int64_t)c.i * c.i + (int64_t)c.q * c.q + (int64_t)d.i * d.i + (int64_t)d.q * d.q, 8);

    *m = det_i8 * det_i8 + det_q8 * det_q8;
    *pp = power_x * power_y;
}

static lfe_fx_cplx_t on_time(const lfe_fx_obs_t *w, int pol, int lane)
{
    lfe_fx_cplx_t v;

    v.re = w->ing_smp_s2[2 * pol][2 * lane];
    v.im = w->ing_smp_s2[2 * pol + 1][2 * lane];
    return v;
}

static lfe_fx_cplx_t scaled(lfe_fx_cplx_t v, int mant)
{
    lfe_fx_cplx_t s;

    s.re = lfe_fx_asr(mant * v.re, 7);
    s.im = lfe_fx_asr(mant * v.im, 7);
    return s;
}

static lfe_fx_cplx_t lane_z(const lfe_fx_lanes_t *z, int lane)
{
    lfe_fx_cplx_t v;

    v.re = z->i[lane];
    v.im = z->q[lane];
    return v;
}

/* samples of the four pairs at edge 3, scaled with the M of this block */
static void take_samples(const lfe_fx_t *fx, const lfe_fx_obs_t *w, const lfe_fx_cma_t *cur,
                         uint32_t cma_cfg, lfe_fx_cma_t *cma)
{
    lfe_fx_cma_early_t *early = &cma->s3;
    int lanes = fx->lanes;
    int mant = w->lvl_norm_mant & 0x3FF;
    int exp = w->lvl_norm_exp & 0xF;
    int mu = (int)lfe_fx_field(cma_cfg, w->cma_converged ? 4 : 0, 4);

    for (int j = 0; j < LFE_FX_CMA_PAIRS; j++) {
        int lane = j * lanes / 4;
        lfe_fx_cplx_t prev_x = j == 0 ? cur->tail_x : on_time(w, 0, lane - 1);
        lfe_fx_cplx_t prev_y = j == 0 ? cur->tail_y : on_time(w, 1, lane - 1);

        early->x[j][SAMPLE_PREVIOUS] = scaled(prev_x, mant);
        early->y[j][SAMPLE_PREVIOUS] = scaled(prev_y, mant);
        early->x[j][SAMPLE_CURRENT] = scaled(on_time(w, 0, lane), mant);
        early->y[j][SAMPLE_CURRENT] = scaled(on_time(w, 1, lane), mant);
    }
    early->shift = mu + exp;
    early->commit = w->ing_commit_s2;
    lfe_fx_cma_monitor(w->cma_taps, &early->monitor_m, &early->monitor_pp);

    cma->tail_x = on_time(w, 0, lanes - 1);
    cma->tail_y = on_time(w, 1, lanes - 1);
}

/* errors and sample products of the usable pairs at edge 6 */
static void gradient(const lfe_fx_t *fx, const lfe_fx_obs_t *w, const lfe_fx_cma_t *cur,
                     lfe_fx_cma_t *cma)
{
    const lfe_fx_cma_early_t *early = &cur->s5;
    lfe_fx_cma_late_t *late = &cma->s6;
    int lanes = fx->lanes;

    memset(late, 0, sizeof(*late));
    late->valid = w->pol_valid_s5;
    late->prev_valid = w->pol_prev_valid_s5;
    late->shift = early->shift;
    late->monitor_m = early->monitor_m;
    late->monitor_pp = early->monitor_pp;
    late->commit = early->commit;

    for (int j = 0; j < LFE_FX_CMA_PAIRS; j++) {
        int lane = j * lanes / 4;
        int usable = w->pol_valid_s5 && (w->pol_prev_valid_s5 || lane >= 5);

        if (!usable)
            continue;
        late->usable = 1;
        for (int row = 0; row < 2; row++) {
            const lfe_fx_lanes_t *z_row = row == ROW_X ? &w->pol_zx_s5 : &w->pol_zy_s5;
            lfe_fx_cplx_t tail = row == ROW_X ? cur->tail_zx : cur->tail_zy;

            for (int sample = 0; sample < 2; sample++) {
                lfe_fx_cplx_t z = sample == SAMPLE_CURRENT ? lane_z(z_row, lane)
                                : (j == 0 ? tail : lane_z(z_row, lane - 1));
                int64_t power = z.re * z.re + z.im * z.im;
                int64_t s = lfe_fx_asr(((int64_t)1 << LFE_FX_CMA_R_LOG2) - power, 4);

                for (int v = 0; v < 2; v++) {
                    lfe_fx_cplx_t ref = v == 0 ? early->x[j][sample] : early->y[j][sample];
                    int64_t w_re = z.re * ref.re + z.im * ref.im;
                    int64_t w_im = z.im * ref.re - z.re * ref.im;

                    late->grad[row][v].re += s * w_re;
                    late->grad[row][v].im += s * w_im;
                }
                late->sum_s2[row] += s * s;
            }
        }
    }

    cma->tail_zx = lane_z(&w->pol_zx_s5, lanes - 1);
    cma->tail_zy = lane_z(&w->pol_zy_s5, lanes - 1);
}

static int64_t tap_step(int64_t g, int shift)
{
    return lfe_fx_rnd(g * (1 << LFE_FX_ACC_FRAC), shift);
}

static void add_row(lfe_fx_cma_t *cma, const lfe_fx_cma_t *cur, int row,
                    const lfe_fx_cma_late_t *late)
{
    for (int v = 0; v < 2; v++) {
        int tap = 2 * row + v;

        cma->acc[tap][0] = lfe_fx_acc_add(cur->acc[tap][0], tap_step(late->grad[row][v].re, late->shift));
        cma->acc[tap][1] = lfe_fx_acc_add(cur->acc[tap][1], tap_step(late->grad[row][v].im, late->shift));
    }
}

static void load_tap(lfe_fx_cma_t *cma, int tap, lfe_fx_tap_t value)
{
    cma->acc[tap][0] = lfe_fx_acc_load(value.i);
    cma->acc[tap][1] = lfe_fx_acc_load(value.q);
}

void lfe_fx_cma_clock(const lfe_fx_t *fx, const lfe_fx_obs_t *w, lfe_fx_state_t *next)
{
    const lfe_fx_cma_t *cur = &fx->cur.cma;
    lfe_fx_cma_t *cma = &next->cma;
    const uint32_t *shadow = w->csr_cfg;
    const lfe_fx_cma_late_t *late = &cur->s7;
    int shadow_frozen = lfe_fx_cma_mode(shadow[LFE_FX_CFG_MODE]) == LFE_FX_MODE_FROZEN;
    int active_mode = lfe_fx_cma_mode(cur->mode_cfg);
    int mode;
    uint32_t cma_cfg_mu;
    uint32_t sing_frac;
    uint32_t sing_count;
    uint32_t cma_cfg_avg;
    int clear_rule;
    int load_rule;
    int lands;
    int fire = 0;
    int discarded;

    /* active copies, MODE_CFG and the steps at edge 3, FRAC at edge 7, the rest at 8 */
    cma->mode_cfg = w->ing_commit_s2 ? shadow[LFE_FX_CFG_MODE] : cur->mode_cfg;
    mode = lfe_fx_cma_mode(cma->mode_cfg);
    cma_cfg_mu = w->ing_commit_s2 ? shadow[LFE_FX_CFG_CMA] : cur->cma_cfg_mu;
    cma->cma_cfg_mu = cma_cfg_mu;
    sing_frac = cur->s6.commit ? shadow[LFE_FX_CFG_SING] : cur->sing_frac;
    cma->sing_frac = sing_frac;
    sing_count = late->commit ? shadow[LFE_FX_CFG_SING] : cur->sing_count;
    cma->sing_count = sing_count;
    cma_cfg_avg = late->commit ? shadow[LFE_FX_CFG_CMA] : cur->cma_cfg_avg;
    cma->cma_cfg_avg = cma_cfg_avg;
    cma->conv_cfg = late->commit ? shadow[LFE_FX_CFG_CONV] : cur->conv_cfg;

    /* block pipeline, edges 3 to 7 */
    take_samples(fx, w, cur, cma_cfg_mu, cma);
    cma->s4 = cur->s3;
    cma->s5 = cur->s4;
    gradient(fx, w, cur, cma);
    cma->s7 = cur->s6;
    cma->s7.below = cur->s6.monitor_m * 256 <
                    (int64_t)lfe_fx_field(sing_frac, 0, 8) * cur->s6.monitor_pp;

    /* monitor count at edge 8 */
    clear_rule = w->seq_state == LFE_FX_ST_IDLE || w->seq_tap_init;
    load_rule = w->ing_commit_s2 && shadow_frozen;
    lands = late->valid && late->usable && w->seq_cma_run && !w->seq_hold;
    discarded = cur->discard > 0;
    cma->discard = discarded ? cur->discard - 1 : 0;
    if (clear_rule || load_rule || mode != LFE_FX_MODE_DUAL) {
        cma->count = 0;
    } else if (late->valid && w->seq_cma_run && !w->seq_hold && !discarded) {
        uint32_t limit = lfe_fx_field(sing_count, 16, 16);

        if (!late->below) {
            cma->count = 0;
        } else if (cur->count + 1 >= limit) {
            fire = 1;
            cma->count = 0;
            cma->discard = LFE_FX_CMA_DISCARD;
        } else {
            cma->count = cur->count + 1;
        }
    }
    cma->singular = fire;

    /* taps at edge 8, first rule that applies */
    if (w->seq_state == LFE_FX_ST_IDLE) {
        for (int t = 0; t < 4; t++)
            for (int part = 0; part < 2; part++)
                cma->acc[t][part] = lfe_fx_acc_load(0);
    } else if (w->seq_tap_init) {
        lfe_fx_tap_t zero = {0, 0};
        lfe_fx_tap_t start = {w->lvl_tap0 & 0xFFF, 0};
        int swapped = w->lvl_y_gt_x != 0;

        load_tap(cma, TAP_A, swapped ? zero : start);
        load_tap(cma, TAP_B, swapped ? start : zero);
        load_tap(cma, TAP_C, swapped ? start : zero);
        load_tap(cma, TAP_D, swapped ? zero : start);
    } else if (load_rule) {
        for (int t = 0; t < 4; t++)
            load_tap(cma, t, lfe_fx_tap_unpack(w->csr_taps[t]));
    } else {
        lfe_fx_tap_t a = lfe_fx_tap_unpack(w->cma_taps[TAP_A]);
        lfe_fx_tap_t b = lfe_fx_tap_unpack(w->cma_taps[TAP_B]);
        lfe_fx_tap_t c;
        lfe_fx_tap_t d;

        if (lands && (mode == LFE_FX_MODE_SINGLE || mode == LFE_FX_MODE_DUAL))
            add_row(cma, cur, ROW_X, late);
        if (active_mode == LFE_FX_MODE_SINGLE || fire) {
            complement(a, b, &c, &d);
            load_tap(cma, TAP_C, c);
            load_tap(cma, TAP_D, d);
        } else if (lands && mode == LFE_FX_MODE_DUAL) {
            add_row(cma, cur, ROW_Y, late);
        }
    }

    /* dispersion average at edge 8 */
    cma->updated = 0;
    if (clear_rule) {
        cma->avg_disp = 0;
        cma->primed = 0;
    } else if (late->valid && late->prev_valid && w->seq_cma_run && !w->seq_hold) {
        int64_t block = mode == LFE_FX_MODE_DUAL
                      ? lfe_fx_asr(late->sum_s2[ROW_X] + late->sum_s2[ROW_Y], 4)
                      : lfe_fx_asr(late->sum_s2[ROW_X], 3);
        int conv_shift = (int)lfe_fx_field(cma_cfg_avg, 16, 4);

        cma->avg_disp = cur->primed ? cur->avg_disp + lfe_fx_asr(block * 256 - cur->avg_disp, conv_shift)
                                    : block * 256;
        cma->primed = 1;
        cma->updated = 1;
    }

    /* convergence flag at edge 9, from the active CONV_CFG and mode */
    cma->converged_rise = 0;
    if (clear_rule) {
        cma->converged = 0;
    } else if (cur->updated) {
        int64_t on_level = (int64_t)lfe_fx_field(cur->conv_cfg, 0, 8) << 14;
        int64_t off_level = (int64_t)lfe_fx_field(cur->conv_cfg, 8, 8) << 14;

        if (!cur->converged && cur->avg_disp < on_level) {
            cma->converged = 1;
            cma->converged_rise = 1;
        } else if (cur->converged && cur->avg_disp > off_level) {
            cma->converged = 0;
        }
    }

    /* output gate */
    if (w->seq_gate_clear)
        cma->gate_open = 0;
    else if (w->tim_locked && w->seq_state == LFE_FX_ST_T_TRACK &&
             (!lfe_fx_field(cur->mode_cfg, 2, 1) || w->cma_converged))
        cma->gate_open = 1;
}

void lfe_fx_cma_observe(const lfe_fx_t *fx, lfe_fx_obs_t *w)
{
    const lfe_fx_cma_t *cma = &fx->cur.cma;

    lfe_fx_cma_present(cma, w->cma_taps);
    w->cma_mode = lfe_fx_cma_mode(cma->mode_cfg);
    w->cma_converged = cma->converged;
    w->cma_converged_rise = cma->converged_rise;
    w->cma_gate_open = cma->gate_open;
    w->cma_singular = cma->singular;
}
