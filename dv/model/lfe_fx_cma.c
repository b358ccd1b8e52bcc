/* lfe_cma: tap adaptation with the separation term, modes, monitor, convergence and gate */
#include <string.h>

#include "lfe_fx_int.h"

enum { TAP_A = 0, TAP_B, TAP_C, TAP_D };
enum { ROW_X = 0, ROW_Y = 1 };
enum { COLUMN_X = 0, COLUMN_Y = 1 };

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
    for (int row = 0; row < 2; row++) {
        cma->ref_shift[row] = 12;
        cma->avg_fd[row] = LFE_FX_CMA_FD_RESET;
    }
}

/* tap arithmetic */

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

static void load_tap(lfe_fx_cma_t *cma, int tap, lfe_fx_tap_t value)
{
    cma->acc[tap][0] = lfe_fx_acc_load(value.i);
    cma->acc[tap][1] = lfe_fx_acc_load(value.q);
}

/* monitor */

void lfe_fx_cma_monitor(const uint32_t *taps, int64_t *dm, int64_t *pp)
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

    *dm = det_i8 * det_i8 + det_q8 * det_q8;
    *pp = power_x * power_y;
}

/* separation reference */

static int64_t clamp(int64_t v, int64_t limit)
{
    return v > limit ? limit : (v < -limit ? -limit : v);
}

void lfe_fx_cma_reference(lfe_fx_cplx_t m, int *q_i, int *q_q, int *shift)
{
    uint64_t bits = (uint64_t)(m.re < 0 ? -m.re : m.re) | (uint64_t)(m.im < 0 ? -m.im : m.im);
    int top = -1;

    while (top < 62 && (bits >> (top + 1)) != 0)
        top++;
    *shift = top >= 8 ? 19 - top : 12;
    *q_i = (int)clamp(lfe_fx_rnd(m.re, 12 - *shift), 511);
    *q_q = (int)clamp(lfe_fx_rnd(-m.im, 12 - *shift), 511);
}

void lfe_fx_cma_kexp(int q_i, int q_q, int shift, int *kexp, int *kon)
{
    static const int64_t threshold[5] = {370728, 185364, 92682, 46341, 23171};
    int64_t qm = (int64_t)q_i * q_i + (int64_t)q_q * q_q;
    int level = -2;

    for (int k = 0; k < 5; k++) {
        if (qm >= threshold[k]) {
            level = 3 - k;
            break;
        }
    }
    *kexp = shift - level;
    *kon = qm != 0;
}

/* q v' on a current sample, conj(q) v' on a previous one */
lfe_fx_cplx_t lfe_fx_cma_weight(int q_i, int q_q, lfe_fx_cplx_t v, int previous, int mu_sep)
{
    int64_t w_i = previous ? q_i * v.re + q_q * v.im : q_i * v.re - q_q * v.im;
    int64_t w_q = previous ? q_i * v.im - q_q * v.re : q_i * v.im + q_q * v.re;
    lfe_fx_cplx_t u;

    u.re = lfe_fx_asr(w_i, 8 + mu_sep);
    u.im = lfe_fx_asr(w_q, 8 + mu_sep);
    return u;
}

int64_t lfe_fx_cma_kterm(int64_t power, int shift)
{
    int64_t k = shift >= 0 ? lfe_fx_asr(power, shift) : power * ((int64_t)1 << -shift);

    return k > LFE_FX_CMA_K_MAX ? LFE_FX_CMA_K_MAX : k;
}

/* a conj(b), shifted down */
static lfe_fx_cplx_t times_conj(lfe_fx_cplx_t a, lfe_fx_cplx_t b, int shift)
{
    lfe_fx_cplx_t r;

    r.re = lfe_fx_asr(a.re * b.re + a.im * b.im, shift);
    r.im = lfe_fx_asr(a.im * b.re - a.re * b.im, shift);
    return r;
}

void lfe_fx_cma_pair(const lfe_fx_cma_pair_in_t *in, int k_on, int k_shift,
                     lfe_fx_cma_pair_out_t *out)
{
    const lfe_fx_cplx_t *z = in->z;
    int64_t power[2];
    int64_t error[2];
    int64_t disp[2];

    for (int t = 0; t < 2; t++)
        power[t] = z[t].re * z[t].re + z[t].im * z[t].im;
    for (int t = 0; t < 2; t++) {
        int64_t k = k_on ? lfe_fx_cma_kterm(power[t ^ 1], k_shift) : 0;

        error[t] = lfe_fx_asr((1 << LFE_FX_CMA_R_LOG2) - power[t] - k, 4);
        disp[t] = lfe_fx_asr((1 << LFE_FX_CMA_R_LOG2) - power[t], 4);
    }
    out->p = times_conj(z[LFE_FX_SAMPLE_CURRENT], z[LFE_FX_SAMPLE_PREVIOUS], 4);

    for (int v = 0; v < 2; v++) {
        lfe_fx_cplx_t h = {0, 0};

        for (int t = 0; t < 2; t++) {
            lfe_fx_cplx_t w = times_conj(z[t], in->v[t][v], 6);
            lfe_fx_cplx_t c = times_conj(z[t ^ 1], in->u[t][v], 6);
            int64_t p_q = t == LFE_FX_SAMPLE_CURRENT ? -out->p.im : out->p.im;

            h.re += error[t] * w.re + out->p.re * c.re - p_q * c.im;
            h.im += error[t] * w.im + out->p.re * c.im + p_q * c.re;
        }
        out->h[v] = h;
    }

    out->disp = disp[0] * disp[0] + disp[1] * disp[1];
    out->p_squared.re = out->p.re * out->p.re - out->p.im * out->p.im;
    out->p_squared.im = 2 * out->p.re * out->p.im;
    out->power_product = lfe_fx_asr(power[0], 4) * lfe_fx_asr(power[1], 4);
}

/* block pipeline */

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

/* edges 3 and 4: samples, settings and monitor terms of the block in its s2 clock */
static void take_block(const lfe_fx_t *fx, const lfe_fx_obs_t *w, const lfe_fx_cma_t *cur,
                       uint32_t cma_cfg, int mode, lfe_fx_cma_early_t *early)
{
    int lanes = fx->lanes;
    int mant = w->lvl_norm_mant & 0x3FF;
    int mu = (int)lfe_fx_field(cma_cfg, w->cma_converged ? 4 : 0, 4);

    memset(early, 0, sizeof(*early));
    for (int j = 0; j < LFE_FX_CMA_PAIRS; j++) {
        int lane = j * lanes / 4;

        for (int pol = 0; pol < 2; pol++) {
            lfe_fx_cplx_t previous = j > 0 ? on_time(w, pol, lane - 1)
                                   : (pol == 0 ? cur->tail_x : cur->tail_y);

            early->v[j][LFE_FX_SAMPLE_CURRENT][pol] = scaled(on_time(w, pol, lane), mant);
            early->v[j][LFE_FX_SAMPLE_PREVIOUS][pol] = scaled(previous, mant);
        }
    }
    early->commit = w->ing_commit_s2;
    early->ok = mode != LFE_FX_MODE_FROZEN;
    early->sep = mode == LFE_FX_MODE_DUAL;
    early->mu_sep = (int)lfe_fx_field(cma_cfg, 8, 4);
    early->step = mu + (w->lvl_norm_exp & 0xF) + 1;
    lfe_fx_cma_monitor(w->cma_taps, &early->monitor_dm, &early->monitor_pp);
}

/* edge 5: reference-weighted samples and the monitor threshold */
static void weigh_block(const lfe_fx_cma_t *cur, uint32_t sing_frac, lfe_fx_cma_early_t *early)
{
    for (int row = 0; row < 2; row++)
        for (int j = 0; j < LFE_FX_CMA_PAIRS; j++)
            for (int t = 0; t < 2; t++)
                for (int v = 0; v < 2; v++) {
                    lfe_fx_cplx_t zero = {0, 0};

                    early->u[row][j][t][v] = early->sep
                        ? lfe_fx_cma_weight(cur->ref_q_i[row], cur->ref_q_q[row], early->v[j][t][v],
                                            t == LFE_FX_SAMPLE_PREVIOUS, early->mu_sep)
                        : zero;
                }
    early->monitor_limit = (int64_t)lfe_fx_field(sing_frac, 0, 8) * early->monitor_pp;
}

/* edges 6 and 7: pair terms, row gradients and statistics */
static void pair_block(const lfe_fx_t *fx, const lfe_fx_obs_t *w, const lfe_fx_cma_t *cur,
                       lfe_fx_cma_late_t *late)
{
    const lfe_fx_cma_early_t *early = &cur->s5;
    int lanes = fx->lanes;

    memset(late, 0, sizeof(*late));
    late->valid = w->pol_valid_s5;
    late->prev_valid = w->pol_prev_valid_s5;
    late->commit = early->commit;
    late->ok = early->ok;
    late->step = early->step;
    late->grad_drop = early->grad_drop;
    late->monitor_drop = early->monitor_drop;
    late->below = early->monitor_dm * 256 < early->monitor_limit;

    for (int row = 0; row < 2; row++) {
        const lfe_fx_lanes_t *z_row = row == ROW_X ? &w->pol_zx_s5 : &w->pol_zy_s5;
        lfe_fx_cplx_t tail = row == ROW_X ? cur->tail_zx : cur->tail_zy;
        int k_shift = cur->ref_kexp[row] + early->mu_sep;
        int k_on = early->sep && cur->ref_kon[row] && k_shift <= 15;

        for (int j = 0; j < LFE_FX_CMA_PAIRS; j++) {
            int lane = j * lanes / 4;
            int usable = w->pol_valid_s5 && (w->pol_prev_valid_s5 || lane >= 5);
            lfe_fx_cma_pair_in_t in;
            lfe_fx_cma_pair_out_t out;

            in.z[LFE_FX_SAMPLE_CURRENT] = lane_z(z_row, lane);
            in.z[LFE_FX_SAMPLE_PREVIOUS] = j > 0 ? lane_z(z_row, lane - 1) : tail;
            memcpy(in.v, early->v[j], sizeof(in.v));
            memcpy(in.u, early->u[row][j], sizeof(in.u));
            lfe_fx_cma_pair(&in, k_on, k_shift, &out);

            if (usable) {
                late->usable = 1;
                for (int v = 0; v < 2; v++) {
                    late->grad[row][v].re += out.h[v].re;
                    late->grad[row][v].im += out.h[v].im;
                }
            }
            late->disp[row] += out.disp;
            late->stat_p[row].re += out.p_squared.re;
            late->stat_p[row].im += out.p_squared.im;
            late->stat_power[row] += out.power_product;
        }
    }
}

static void add_row(lfe_fx_cma_t *cma, const lfe_fx_cma_t *cur, int row,
                    const lfe_fx_cma_late_t *late)
{
    for (int v = 0; v < 2; v++) {
        int tap = 2 * row + v;
        int64_t step_i = lfe_fx_rnd(late->grad[row][v].re * 65536, late->step);
        int64_t step_q = lfe_fx_rnd(late->grad[row][v].im * 65536, late->step);

        cma->acc[tap][0] = lfe_fx_acc_add(cur->acc[tap][0], step_i);
        cma->acc[tap][1] = lfe_fx_acc_add(cur->acc[tap][1], step_q);
    }
}

static int64_t average(int64_t avg, int64_t sample, int shift)
{
    return avg + lfe_fx_asr(sample - avg, shift);
}

/* edge 8: the averages and U */
static void update_averages(const lfe_fx_cma_t *cur, const lfe_fx_cma_late_t *late, int mode,
                            uint32_t cma_cfg, lfe_fx_cma_t *cma)
{
    int sep_shift = (int)lfe_fx_field(cma_cfg, 12, 4);
    int conv_shift = (int)lfe_fx_field(cma_cfg, 16, 4);
    int64_t block = mode == LFE_FX_MODE_DUAL ? lfe_fx_asr(late->disp[ROW_X] + late->disp[ROW_Y], 4)
                                             : lfe_fx_asr(late->disp[ROW_X], 3);

    for (int row = 0; row < 2; row++) {
        int64_t s_re = late->stat_p[row].re * 16;
        int64_t s_im = late->stat_p[row].im * 16;

        cma->avg_m[row].re = average(cur->avg_m[row].re, s_re, sep_shift);
        cma->avg_m[row].im = average(cur->avg_m[row].im, s_im, sep_shift);
        cma->avg_f[row].re = average(cur->avg_f[row].re, s_re, conv_shift);
        cma->avg_f[row].im = average(cur->avg_f[row].im, s_im, conv_shift);
        cma->avg_fd[row] = average(cur->avg_fd[row], late->stat_power[row] * 16, conv_shift);
    }
    cma->avg_disp = cur->primed ? average(cur->avg_disp, block * 256, conv_shift) : block * 256;
    cma->primed = 1;
    if (cur->updates < LFE_FX_CMA_UPDATES_MAX)
        cma->updates = cur->updates + 1;
    cma->updated = 1;
}

static void clear_averages(lfe_fx_cma_t *cma)
{
    for (int row = 0; row < 2; row++) {
        cma->avg_m[row].re = cma->avg_m[row].im = 0;
        cma->avg_f[row].re = cma->avg_f[row].im = 0;
        cma->avg_fd[row] = LFE_FX_CMA_FD_RESET;
    }
    cma->avg_disp = 0;
    cma->primed = 0;
    cma->updates = 0;
}

/* edge 9: threshold compares and rho products of every cycle */
static void compare_averages(const lfe_fx_cma_t *cur, lfe_fx_cma_t *cma)
{
    int64_t disp_on = (int64_t)lfe_fx_field(cur->conv_cfg, 0, 8) << 14;
    int64_t disp_off = (int64_t)lfe_fx_field(cur->conv_cfg, 8, 8) << 14;
    int64_t rho_on = lfe_fx_field(cur->conv_cfg, 16, 8);
    int64_t rho_off = lfe_fx_field(cur->conv_cfg, 24, 8);
    int conv_shift = (int)lfe_fx_field(cur->cma_cfg_avg, 16, 4);

    cma->evaluate = cur->updated;
    cma->low = cur->avg_disp < disp_on;
    cma->high = cur->avg_disp > disp_off;
    cma->held = cur->updates >= (1u << conv_shift);
    for (int row = 0; row < 2; row++) {
        int64_t f_re = lfe_fx_sat(lfe_fx_asr(cur->avg_f[row].re, 8), 16);
        int64_t f_im = lfe_fx_sat(lfe_fx_asr(cur->avg_f[row].im, 8), 16);
        int64_t fd = lfe_fx_asr(cur->avg_fd[row], 8);

        if (fd > 65535)
            fd = 65535;
        cma->rho_mag[row] = f_re * f_re + f_im * f_im;
        cma->rho_on[row] = rho_on * fd;
        cma->rho_off[row] = rho_off * fd;
    }
}

/* edge 10: the flag, from the compares of the cycle before */
static int next_flag(const lfe_fx_cma_t *cur)
{
    int dual = lfe_fx_cma_mode(cur->mode_cfg) == LFE_FX_MODE_DUAL;
    int rho_on_both = 1;
    int rho_off_either = 0;

    for (int row = 0; row < 2; row++) {
        rho_on_both &= cur->rho_mag[row] * 65536 > cur->rho_on[row] * cur->rho_on[row];
        rho_off_either |= cur->rho_mag[row] * 65536 < cur->rho_off[row] * cur->rho_off[row];
    }
    if (!cur->converged)
        return cur->held && cur->low && (!dual || rho_on_both);
    return !(cur->high || (dual && rho_off_either));
}

void lfe_fx_cma_clock(const lfe_fx_t *fx, const lfe_fx_obs_t *w, lfe_fx_state_t *next)
{
    const lfe_fx_cma_t *cur = &fx->cur.cma;
    lfe_fx_cma_t *cma = &next->cma;
    const uint32_t *shadow = w->csr_cfg;
    const lfe_fx_cma_late_t *late = &cur->s7;
    int active_mode = lfe_fx_cma_mode(cur->mode_cfg);
    int run = w->seq_cma_run && !w->seq_hold;
    int clear_rule = w->seq_state == LFE_FX_ST_IDLE || w->seq_tap_init;
    int load_rule = w->ing_commit_s2 &&
                    lfe_fx_cma_mode(shadow[LFE_FX_CFG_MODE]) == LFE_FX_MODE_FROZEN;
    int mode;
    int lands;
    int fire = 0;
    uint32_t sing_frac;
    uint32_t sing_count;
    uint32_t cma_cfg_avg;

    /* active copies, each taken by the block whose marker reaches its edge */
    cma->mode_cfg = w->ing_commit_s2 ? shadow[LFE_FX_CFG_MODE] : cur->mode_cfg;
    cma->cma_cfg_mu = w->ing_commit_s2 ? shadow[LFE_FX_CFG_CMA] : cur->cma_cfg_mu;
    mode = lfe_fx_cma_mode(cma->mode_cfg);
    sing_frac = cur->s4.commit ? shadow[LFE_FX_CFG_SING] : cur->sing_frac;
    cma->sing_frac = sing_frac;
    sing_count = late->commit ? shadow[LFE_FX_CFG_SING] : cur->sing_count;
    cma->sing_count = sing_count;
    cma_cfg_avg = late->commit ? shadow[LFE_FX_CFG_CMA] : cur->cma_cfg_avg;
    cma->cma_cfg_avg = cma_cfg_avg;
    cma->conv_cfg = late->commit ? shadow[LFE_FX_CFG_CONV] : cur->conv_cfg;

    /* block pipeline, edges 3 to 7 */
    take_block(fx, w, cur, cma->cma_cfg_mu, mode, &cma->s3);
    cma->s4 = cur->s3;
    cma->s5 = cur->s4;
    weigh_block(cur, sing_frac, &cma->s5);
    pair_block(fx, w, cur, &cma->s6);
    cma->s7 = cur->s6;
    cma->tail_x = on_time(w, 0, fx->lanes - 1);
    cma->tail_y = on_time(w, 1, fx->lanes - 1);
    cma->tail_zx = lane_z(&w->pol_zx_s5, fx->lanes - 1);
    cma->tail_zy = lane_z(&w->pol_zy_s5, fx->lanes - 1);

    /* separation reference from the averages before this edge */
    for (int row = 0; row < 2; row++) {
        lfe_fx_cma_reference(cur->avg_m[row], &cma->ref_q_i[row], &cma->ref_q_q[row],
                             &cma->ref_shift[row]);
        lfe_fx_cma_kexp(cur->ref_q_i[row], cur->ref_q_q[row], cur->ref_shift[row],
                        &cma->ref_kexp[row], &cma->ref_kon[row]);
    }

    /* monitor count at edge 8 */
    if (clear_rule || load_rule || mode != LFE_FX_MODE_DUAL) {
        cma->count = 0;
    } else if (late->valid && !late->monitor_drop && run) {
        if (!late->below) {
            cma->count = 0;
        } else if (cur->count + 1 >= lfe_fx_field(sing_count, 16, 16)) {
            fire = 1;
            cma->count = 0;
        } else {
            cma->count = cur->count + 1;
        }
    }
    cma->singular = fire;

    /* taps, first rule that applies */
    lands = late->valid && late->usable && late->ok && !late->grad_drop && run;
    if (w->seq_state == LFE_FX_ST_IDLE) {
        for (int t = 0; t < 4; t++)
            for (int part = 0; part < 2; part++)
                cma->acc[t][part] = lfe_fx_acc_load(0);
    } else if (w->seq_tap_init) {
        lfe_fx_tap_t zero = {0, 0};
        lfe_fx_tap_t start = {(int)lfe_fx_wrap(w->lvl_tap0 & 0xFFF, 12), 0};
        int swapped = w->lvl_y_gt_x != 0;

        load_tap(cma, TAP_A, swapped ? zero : start);
        load_tap(cma, TAP_B, swapped ? start : zero);
        load_tap(cma, TAP_C, swapped ? start : zero);
        load_tap(cma, TAP_D, swapped ? zero : start);
    } else if (load_rule) {
        for (int t = 0; t < 4; t++)
            load_tap(cma, t, lfe_fx_tap_unpack(w->csr_taps[t]));
    } else {
        lfe_fx_tap_t c;
        lfe_fx_tap_t d;

        if (lands && !fire && (mode == LFE_FX_MODE_SINGLE || mode == LFE_FX_MODE_DUAL))
            add_row(cma, cur, ROW_X, late);
        if (active_mode == LFE_FX_MODE_SINGLE || fire) {
            complement(acc_tap(cur->acc[TAP_A]), acc_tap(cur->acc[TAP_B]), &c, &d);
            load_tap(cma, TAP_C, c);
            load_tap(cma, TAP_D, d);
        } else if (lands && mode == LFE_FX_MODE_DUAL) {
            add_row(cma, cur, ROW_Y, late);
        }
    }

    /* A load or re-init spoils the gradients of the blocks between edges 3 and 7, and a
       re-init also their monitor results, because their taps or products are stale. */
    if (clear_rule || load_rule || fire) {
        cma->s3.grad_drop = cma->s4.grad_drop = cma->s5.grad_drop = 1;
        cma->s6.grad_drop = cma->s7.grad_drop = 1;
    }
    if (fire) {
        cma->s3.monitor_drop = cma->s4.monitor_drop = cma->s5.monitor_drop = 1;
        cma->s6.monitor_drop = cma->s7.monitor_drop = 1;
    }

    /* averages at edge 8 */
    cma->updated = 0;
    if (clear_rule)
        clear_averages(cma);
    else if (late->valid && late->prev_valid && run)
        update_averages(cur, late, mode, cma_cfg_avg, cma);

    /* convergence flag */
    compare_averages(cur, cma);
    cma->converged = clear_rule ? 0 : (cur->evaluate ? next_flag(cur) : cur->converged);
    cma->converged_rise = cma->converged && !cur->converged;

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
