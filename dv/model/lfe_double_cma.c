/* Double-precision polarization butterfly and tap adaptation, block rate */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lfe_double_cma.h"

#define TWO_PI 6.283185307179586
#define SQRT_HALF 0.7071067811865476
#define LEVEL_BLOCKS 256
#define MER_WINDOW 2048
#define XT_LIMIT 0.01
#define XT_WINDOW 32

static double norm2(double complex v)
{
    return creal(v) * creal(v) + cimag(v) * cimag(v);
}

static void matmul(double complex out[2][2], double complex a[2][2], double complex b[2][2])
{
    double complex t[2][2];

    for (int r = 0; r < 2; r++)
        for (int c = 0; c < 2; c++)
            t[r][c] = a[r][0] * b[0][c] + a[r][1] * b[1][c];
    memcpy(out, t, sizeof(t));
}

/* Channel */

void lfe_pol_channel_defaults(lfe_pol_channel_config *cfg)
{
    memset(cfg, 0, sizeof(*cfg));
    cfg->pdm = 1;
    cfg->lanes = 32;
    cfg->esn0_db = 10.0;
    cfg->linewidth_hz = 100e3;
    cfg->scale = 24.0;
    cfg->sop = LFE_SOP_RANDOM;
    cfg->seed = 1;
}

/* Haar on U(2): a uniform unit quaternion and a uniform common phase */
static void random_unitary(lcr_rng *rng, double complex u[2][2])
{
    double q[4], n = 0.0;
    double complex alpha, beta, common;

    for (int k = 0; k < 4; k++) {
        q[k] = lcr_rng_gauss(rng);
        n += q[k] * q[k];
    }
    n = sqrt(n);
    alpha = (q[0] + I * q[1]) / n;
    beta = (q[2] + I * q[3]) / n;
    common = cexp(I * TWO_PI * lcr_rng_uniform(rng));
    u[0][0] = common * alpha;
    u[0][1] = -common * conj(beta);
    u[1][0] = common * beta;
    u[1][1] = common * conj(alpha);
}

void lfe_pol_channel_init(lfe_pol_channel *ch, const lfe_pol_channel_config *cfg)
{
    double axis[3], n = 0.0, angle;
    double complex generator[2][2];

    memset(ch, 0, sizeof(*ch));
    ch->cfg = *cfg;
    if (ch->cfg.lanes < 1 || ch->cfg.lanes > LFE_CMA_MAX_LANES)
        ch->cfg.lanes = 32;
    lcr_rng_seed(&ch->rng, cfg->seed * 0x9e3779b97f4a7c15ULL + 0x1fe);

    switch (cfg->sop) {
    case LFE_SOP_EXPLICIT:
        memcpy(ch->jones, cfg->jones, sizeof(ch->jones));
        break;
    case LFE_SOP_J:
        ch->jones[0][0] = SQRT_HALF;
        ch->jones[0][1] = I * SQRT_HALF;
        ch->jones[1][0] = I * SQRT_HALF;
        ch->jones[1][1] = SQRT_HALF;
        break;
    case LFE_SOP_Y:
        ch->jones[0][0] = cos(1.3);
        ch->jones[0][1] = -sin(1.3) * cexp(-0.7 * I);
        ch->jones[1][0] = sin(1.3) * cexp(0.7 * I);
        ch->jones[1][1] = cos(1.3);
        break;
    default:
        random_unitary(&ch->rng, ch->jones);
        break;
    }

    /* rotation about a random Stokes axis, exp(-j w T n.sigma) per symbol */
    for (int k = 0; k < 3; k++) {
        axis[k] = lcr_rng_gauss(&ch->rng);
        n += axis[k] * axis[k];
    }
    n = sqrt(n);
    for (int k = 0; k < 3; k++)
        axis[k] /= n;
    generator[0][0] = axis[0];
    generator[1][1] = -axis[0];
    generator[0][1] = axis[1] - I * axis[2];
    generator[1][0] = axis[1] + I * axis[2];
    angle = cfg->sop_rate / LFE_CMA_BAUD;
    for (int r = 0; r < 2; r++)
        for (int c = 0; c < 2; c++)
            ch->turn[r][c] = (r == c ? cos(angle) : 0.0) - I * sin(angle) * generator[r][c];

    ch->sigma = sqrt(0.5 * pow(10.0, -cfg->esn0_db / 10.0));
    ch->phase = TWO_PI * lcr_rng_uniform(&ch->rng);
}

void lfe_pol_channel_block(lfe_pol_channel *ch, lfe_pol_block *out)
{
    const lfe_pol_channel_config *cfg = &ch->cfg;
    double step = TWO_PI * cfg->df_hz / LFE_CMA_BAUD;
    double wiener = sqrt(TWO_PI * cfg->linewidth_hz / LFE_CMA_BAUD);

    for (int k = 0; k < cfg->lanes; k++) {
        double complex carrier, noise[2], rx[2];
        double s[2];

        /* differential encoding per tributary */
        for (int t = 0; t < 2; t++) {
            ch->bit[t] ^= (int)(lcr_rng_next(&ch->rng) >> 63);
            s[t] = ch->bit[t] ? -1.0 : 1.0;
        }
        if (!cfg->pdm)
            s[1] = 0.0;

        ch->phase += step + wiener * lcr_rng_gauss(&ch->rng);
        if (ch->phase > TWO_PI || ch->phase < -TWO_PI)
            ch->phase = fmod(ch->phase, TWO_PI);
        carrier = cexp(I * ch->phase);

        if (cfg->sop_rate != 0.0)
            matmul(ch->jones, ch->turn, ch->jones);

        for (int p = 0; p < 2; p++) {
            noise[p] = ch->sigma * (lcr_rng_gauss(&ch->rng) + I * lcr_rng_gauss(&ch->rng));
            rx[p] = (ch->jones[p][0] * s[0] + ch->jones[p][1] * s[1]) * carrier + noise[p];
        }

        out->x[k] = cfg->scale * rx[0];
        out->y[k] = cfg->scale * rx[1];
        out->symbol[0][k] = s[0];
        out->symbol[1][k] = s[1];
        out->carrier[k] = carrier;
        for (int t = 0; t < 2; t++)
            out->ideal[t][k] = conj(ch->jones[0][t]) * rx[0] + conj(ch->jones[1][t]) * rx[1];
        ch->symbol++;
    }
    memcpy(out->jones, ch->jones, sizeof(out->jones));
}

/* Adaptation */

void lfe_cma_defaults(lfe_cma_config *cfg)
{
    memset(cfg, 0, sizeof(*cfg));
    cfg->mode = LFE_CMA_DUAL;
    cfg->lanes = 32;
    cfg->delay = 6;
    cfg->r = 2048.0;
    cfg->mu_acq = 7;
    cfg->mu_track = 10;
    cfg->sep_on = 1;
    cfg->sep_ref = LFE_REF_SHIFT;
    cfg->sep_shift = 0;
    cfg->num_avg = 5;
    cfg->disp_avg = 8;
    cfg->sing_frac = 2;
    cfg->sing_count = 16;
    cfg->disp_on = 0.5625;
    cfg->disp_off = 0.75;
    cfg->rho_on = 0.125;
    cfg->rho_off = 0.0625;
    cfg->gear = -1;
}

void lfe_cma_init(lfe_cma *m, const lfe_cma_config *cfg)
{
    memset(m, 0, sizeof(*m));
    m->cfg = *cfg;
    if (m->cfg.lanes < 4 || m->cfg.lanes > LFE_CMA_MAX_LANES || m->cfg.lanes % 4)
        m->cfg.lanes = 32;
    if (m->cfg.delay < 1)
        m->cfg.delay = 1;
    if (m->cfg.delay > LFE_CMA_MAX_DELAY)
        m->cfg.delay = LFE_CMA_MAX_DELAY;
}

static void complement_y(lfe_cma *m)
{
    m->w[1][0] = -conj(m->w[0][1]);
    m->w[1][1] = conj(m->w[0][0]);
}

void lfe_cma_start(lfe_cma *m, double level, double power_x, double power_y)
{
    double outputs = m->cfg.mode == LFE_CMA_DUAL ? 1.0 : 2.0;
    double gain = sqrt(m->cfg.r / (outputs * level));

    m->level = level;
    m->swapped = power_y > power_x;
    memset(m->w, 0, sizeof(m->w));
    memset(m->pipe, 0, sizeof(m->pipe));
    if (m->swapped) {
        m->w[0][1] = gain;
        m->w[1][0] = gain;
    } else {
        m->w[0][0] = gain;
        m->w[1][1] = gain;
    }
    if (m->cfg.mode == LFE_CMA_SINGLE)
        complement_y(m);
    m->num[0] = m->num[1] = 0.0;
    m->flag_num[0] = m->flag_num[1] = 0.0;
    m->flag_den[0] = m->flag_den[1] = m->cfg.r * m->cfg.r;
    m->disp = 1.0;
    m->have_prev = 0;
    m->converged = 0;
    m->low_blocks = 0;
    m->block = 0;
}

double lfe_cma_rho(const lfe_cma *m, int row)
{
    return m->flag_den[row] > 0.0 ? cabs(m->flag_num[row]) / m->flag_den[row] : 0.0;
}

static void update_flag(lfe_cma *m)
{
    const lfe_cma_config *cfg = &m->cfg;
    int dual = cfg->mode == LFE_CMA_DUAL;
    double rho = dual ? fmin(lfe_cma_rho(m, 0), lfe_cma_rho(m, 1)) : 1.0;

    if (!m->converged && m->disp < cfg->disp_on && rho > cfg->rho_on) {
        m->converged = 1;
        m->flag_changes++;
    } else if (m->converged && (m->disp > cfg->disp_off || rho < cfg->rho_off)) {
        m->converged = 0;
        m->flag_changes++;
    }
}

static void check_singular(lfe_cma *m)
{
    const lfe_cma_config *cfg = &m->cfg;
    double det = norm2(m->w[0][0] * m->w[1][1] - m->w[0][1] * m->w[1][0]);
    double px = norm2(m->w[0][0]) + norm2(m->w[0][1]);
    double py = norm2(m->w[1][0]) + norm2(m->w[1][1]);

    if (det < ldexp(px * py, -cfg->sing_frac))
        m->low_blocks++;
    else
        m->low_blocks = 0;
    if (m->low_blocks >= cfg->sing_count) {
        complement_y(m);
        m->low_blocks = 0;
        m->singular_events++;
    }
}

/* gradient of Re(ref sum pair^2) - kappa sum |zc|^2 |zp|^2 on the current and earlier sample */
static void separation_errors(double complex ref, double kappa, double complex zc,
                              double complex zp, double complex *ec, double complex *ep)
{
    double complex t = ref * zc * conj(zp);

    *ec = conj(t) * zp - kappa * norm2(zp) * zc;
    *ep = t * zc - kappa * norm2(zc) * zp;
}

void lfe_cma_block(lfe_cma *m, const double complex x[], const double complex y[],
                   double complex zx[], double complex zy[])
{
    const lfe_cma_config *cfg = &m->cfg;
    const int n = cfg->lanes;
    const int dual = cfg->mode == LFE_CMA_DUAL;
    const int rows = dual ? 2 : 1;
    const int slot = (int)(m->block % cfg->delay);
    const int tracking = cfg->gear < 0 ? m->converged : cfg->gear;
    const double r = cfg->r;
    double mu = ldexp(1.0, -(tracking ? cfg->mu_track : cfg->mu_acq));
    double mu_sep = dual && cfg->sep_on ? ldexp(mu, -cfg->sep_shift) : 0.0;
    double complex grad[2][2] = {{0.0, 0.0}, {0.0, 0.0}};
    double complex ref[2], block_num[2] = {0.0, 0.0};
    double kappa[2];
    double block_den[2] = {0.0, 0.0}, block_disp = 0.0;
    double complex *z[2] = {zx, zy};
    int samples = 0;

    /* gradient of block n - D lands */
    for (int row = 0; row < 2; row++)
        for (int col = 0; col < 2; col++) {
            m->w[row][col] += m->pipe[slot][row][col];
            m->pipe[slot][row][col] = 0.0;
        }
    if (!dual)
        complement_y(m);

    /* butterfly */
    for (int k = 0; k < n; k++) {
        zx[k] = m->w[0][0] * x[k] + m->w[0][1] * y[k];
        zy[k] = m->w[1][0] * x[k] + m->w[1][1] * y[k];
    }

    /* reference for this block from the averaged numerator */
    for (int row = 0; row < 2; row++) {
        double mag = cabs(m->num[row]);

        if (cfg->sep_ref == LFE_REF_UNIT) {
            ref[row] = mag > 0.0 ? conj(m->num[row]) / mag : 0.0;
            kappa[row] = mag / (r * r);
        } else if (cfg->sep_ref == LFE_REF_SHIFT) {
            /* leading one of the larger part, so 0.5 <= max part < 1 */
            double part = fmax(fabs(creal(m->num[row])), fabs(cimag(m->num[row]))) / (r * r);
            int shift = part > 0.0 ? -(int)floor(log2(part)) - 1 : LFE_REF_MAX_SHIFT;

            shift = shift < 0 ? 0 : shift > LFE_REF_MAX_SHIFT ? LFE_REF_MAX_SHIFT : shift;
            ref[row] = ldexp(1.0, shift) * conj(m->num[row]) / (r * r);
            kappa[row] = ldexp(norm2(ref[row]), -shift);
        } else {
            ref[row] = conj(m->num[row]) / (r * r);
            kappa[row] = norm2(ref[row]);
        }
    }

    /* four pairs: lanes 0, N/4, N/2, 3N/4 and the lane before each */
    for (int q = 0; q < 4; q++) {
        int k = q * n / 4;
        double complex vc[2] = {x[k], y[k]}, vp[2];

        if (k == 0 && !m->have_prev)
            continue;
        if (k == 0) {
            vp[0] = m->prev_v[0];
            vp[1] = m->prev_v[1];
        } else {
            vp[0] = x[k - 1];
            vp[1] = y[k - 1];
        }
        samples += 2;

        for (int row = 0; row < rows; row++) {
            double complex zc = z[row][k];
            double complex zp = k == 0 ? m->prev_z[row] : z[row][k - 1];
            double pc = norm2(zc), pp = norm2(zp);
            double complex pair = zc * conj(zp);
            double complex ec = mu * (r - pc) * zc;
            double complex ep = mu * (r - pp) * zp;

            if (mu_sep != 0.0) {
                double complex sc, sp;

                separation_errors(ref[row], kappa[row], zc, zp, &sc, &sp);
                ec += mu_sep * sc;
                ep += mu_sep * sp;
            }
            for (int col = 0; col < 2; col++)
                grad[row][col] += ec * conj(vc[col]) + ep * conj(vp[col]);

            block_num[row] += pair * pair;
            block_den[row] += pc * pp;
            block_disp += (pc - r) * (pc - r) + (pp - r) * (pp - r);
        }
    }

    /* level normalization and delay */
    if (samples) {
        double norm = 1.0 / (r * m->level);

        for (int row = 0; row < rows && !cfg->frozen; row++)
            for (int col = 0; col < 2; col++)
                m->pipe[slot][row][col] = grad[row][col] * norm;

        for (int row = 0; row < rows; row++) {
            double pairs = samples / 2;
            double complex mean = block_num[row] / pairs;

            m->num[row] += (mean - m->num[row]) * ldexp(1.0, -cfg->num_avg);
            m->flag_num[row] += (mean - m->flag_num[row]) * ldexp(1.0, -cfg->disp_avg);
            m->flag_den[row] += ldexp(block_den[row] / pairs - m->flag_den[row], -cfg->disp_avg);
        }
        block_disp /= samples * rows * r * r;
        m->disp += ldexp(block_disp - m->disp, -cfg->disp_avg);
    }

    m->prev_z[0] = zx[n - 1];
    m->prev_z[1] = zy[n - 1];
    m->prev_v[0] = x[n - 1];
    m->prev_v[1] = y[n - 1];
    m->have_prev = 1;

    update_flag(m);
    if (dual && !cfg->frozen)
        check_singular(m);
    m->block++;
}

/* Runs */

typedef struct {
    long blocks;
    long measure_from;          /* first block of the MER window, -1 for half way */
    int trace;                  /* print every trace blocks, 0 none */
    int start_inverse;          /* taps start at the scaled inverse Jones matrix */
    long stats_from;            /* first block of the flag statistics, -1 none */
} run_config;

typedef struct {
    double xt_db;               /* mean of the last quarter */
    long first;                 /* first block of the first window below the limit, -1 none */
    long settle;                /* first block of the windows that stay below the limit, -1 none */
    long flag_block;
    long singular;
    long flag_changes;
    int swapped;
    double mer_db;              /* worst output */
    double ideal_db;
    double disp;
    double rho[2];
    double stat_disp[3];        /* mean, min, max of the averaged statistics */
    double stat_rho[3];
    long stat_count;
} run_result;

typedef struct {
    double complex corr[2];
    double energy;
    double count;
    double signal;
    double error;
} mer_acc;

static double crosstalk(int dual, double complex w[2][2], double complex jones[2][2])
{
    double complex c[2][2];
    double p[2][2], straight, crossed;

    matmul(c, w, jones);
    for (int r = 0; r < 2; r++)
        for (int t = 0; t < 2; t++)
            p[r][t] = norm2(c[r][t]) + 1e-300;
    if (!dual)
        return p[1][0] / p[0][0];
    straight = fmax(p[0][1] / p[0][0], p[1][0] / p[1][1]);
    crossed = fmax(p[0][0] / p[0][1], p[1][1] / p[1][0]);
    return fmin(straight, crossed);
}

static void mer_add(mer_acc *acc, double complex z, const lfe_pol_block *b, int k, int single)
{
    double complex d = z * conj(b->carrier[k]);

    for (int t = 0; t < (single ? 1 : 2); t++)
        acc->corr[t] += d * b->symbol[t][k];
    acc->energy += norm2(d);
    acc->count += 1.0;
}

static void mer_close(mer_acc *acc, int fixed)
{
    int t = fixed >= 0 ? fixed : norm2(acc->corr[1]) > norm2(acc->corr[0]);
    double s = norm2(acc->corr[t]) / acc->count;

    if (acc->count > 0.0) {
        acc->signal += s;
        acc->error += acc->energy - s;
    }
    acc->corr[0] = acc->corr[1] = 0.0;
    acc->energy = 0.0;
    acc->count = 0.0;
}

static double mer_db(const mer_acc *acc)
{
    return acc->error > 0.0 ? 10.0 * log10(acc->signal / acc->error) : 999.0;
}

static void run_case(const lfe_cma_config *cfg, const lfe_pol_channel_config *chcfg,
                     const run_config *run, run_result *res)
{
    static lfe_pol_block b;
    lfe_pol_channel ch;
    lfe_cma m;
    double complex zx[LFE_CMA_MAX_LANES], zy[LFE_CMA_MAX_LANES];
    double px = 0.0, py = 0.0, xt_sum = 0.0, window_xt = 0.0;
    long last_bad = -1, xt_count = 0;
    long from = run->measure_from >= 0 ? run->measure_from : run->blocks / 2;
    int dual = cfg->mode == LFE_CMA_DUAL;
    int window = MER_WINDOW / cfg->lanes;
    mer_acc model[2], ideal[2];

    memset(res, 0, sizeof(*res));
    memset(model, 0, sizeof(model));
    memset(ideal, 0, sizeof(ideal));
    res->flag_block = -1;
    res->first = -1;
    lfe_pol_channel_init(&ch, chcfg);
    lfe_cma_init(&m, cfg);

    for (int blk = 0; blk < LEVEL_BLOCKS; blk++) {
        lfe_pol_channel_block(&ch, &b);
        for (int k = 0; k < cfg->lanes; k++) {
            px += norm2(b.x[k]);
            py += norm2(b.y[k]);
        }
    }
    px /= LEVEL_BLOCKS * cfg->lanes;
    py /= LEVEL_BLOCKS * cfg->lanes;
    lfe_cma_start(&m, 0.5 * (px + py), px, py);
    res->swapped = m.swapped;
    if (run->start_inverse) {
        double gain = cabs(m.w[0][0]) + cabs(m.w[0][1]);

        for (int r = 0; r < 2; r++)
            for (int c = 0; c < 2; c++)
                m.w[r][c] = gain * conj(b.jones[c][r]);
    }
    res->stat_disp[1] = res->stat_rho[1] = 1e300;
    res->stat_disp[2] = res->stat_rho[2] = -1e300;

    for (long blk = 0; blk < run->blocks; blk++) {
        double xt;

        lfe_pol_channel_block(&ch, &b);
        lfe_cma_block(&m, b.x, b.y, zx, zy);

        xt = crosstalk(dual, m.w, b.jones);
        window_xt += xt;
        if ((blk + 1) % XT_WINDOW == 0) {
            if (window_xt >= XT_LIMIT * XT_WINDOW)
                last_bad = blk;
            else if (res->first < 0)
                res->first = blk + 1 - XT_WINDOW;
            window_xt = 0.0;
        }
        if (blk >= run->blocks - run->blocks / 4) {
            xt_sum += xt;
            xt_count++;
        }
        if (m.converged && res->flag_block < 0)
            res->flag_block = blk;
        if (run->stats_from >= 0 && blk >= run->stats_from) {
            double rho = dual ? fmin(lfe_cma_rho(&m, 0), lfe_cma_rho(&m, 1)) : lfe_cma_rho(&m, 0);

            res->stat_disp[0] += m.disp;
            res->stat_disp[1] = fmin(res->stat_disp[1], m.disp);
            res->stat_disp[2] = fmax(res->stat_disp[2], m.disp);
            res->stat_rho[0] += rho;
            res->stat_rho[1] = fmin(res->stat_rho[1], rho);
            res->stat_rho[2] = fmax(res->stat_rho[2], rho);
            res->stat_count++;
        }

        if (blk >= from) {
            for (int k = 0; k < cfg->lanes; k++) {
                mer_add(&model[0], zx[k], &b, k, !dual);
                mer_add(&ideal[0], b.ideal[0][k], &b, k, !dual);
                if (dual) {
                    mer_add(&model[1], zy[k], &b, k, 0);
                    mer_add(&ideal[1], b.ideal[1][k], &b, k, 0);
                }
            }
            if ((blk - from + 1) % window == 0) {
                mer_close(&model[0], dual ? -1 : 0);
                mer_close(&ideal[0], 0);
                if (dual) {
                    mer_close(&model[1], -1);
                    mer_close(&ideal[1], 1);
                }
            }
        }

        if (run->trace && blk % run->trace == 0)
            printf("  block %6ld  xt %7.2f dB  rho %.3f %.3f  disp %.3f  flag %d  gain %.3f\n",
                   blk, 10.0 * log10(xt), lfe_cma_rho(&m, 0), lfe_cma_rho(&m, 1), m.disp,
                   m.converged, sqrt(norm2(m.w[0][0]) + norm2(m.w[0][1])));
    }

    res->xt_db = 10.0 * log10(xt_sum / (xt_count ? xt_count : 1));
    res->settle = last_bad + 1 < run->blocks ? last_bad + 1 : -1;
    res->singular = m.singular_events;
    res->flag_changes = m.flag_changes;
    res->mer_db = mer_db(&model[0]);
    res->ideal_db = mer_db(&ideal[0]);
    if (dual && mer_db(&model[1]) - mer_db(&ideal[1]) < res->mer_db - res->ideal_db) {
        res->mer_db = mer_db(&model[1]);
        res->ideal_db = mer_db(&ideal[1]);
    }
    res->disp = m.disp;
    res->rho[0] = lfe_cma_rho(&m, 0);
    res->rho[1] = lfe_cma_rho(&m, 1);
}

/* Reports */

typedef struct {
    const char *report;
    lfe_cma_config cma;
    lfe_pol_channel_config channel;
    run_config run;
    int seeds;
    uint64_t first_seed;
    double df_mhz;
    int esn0_given;
} report_options;

static void report_usage(void)
{
    fprintf(stderr,
            "usage: lfe_ref --report separation|cma [--mode dual|single] [--esn0 DB]\n"
            "               [--sop rand|j|y] [--seeds N] [--first-seed N] [--lanes N]\n"
            "               [--df-mhz F] [--blocks N] [--delay D] [--sep on|off]\n"
            "               [--ref raw|unit|shift] [--mu-acq S] [--mu-track S] [--sep-shift S]\n"
            "               [--num-avg S] [--disp-avg S] [--rate-krad W] [--linewidth-khz L]\n"
            "               [--gear flag|acq|track] [--measure-from B] [--trace B]\n");
}

static int report_number(const char *text, double *v)
{
    char *end;

    *v = strtod(text, &end);
    if (end == text || *end != '\0') {
        fprintf(stderr, "lfe_ref: bad number '%s'\n", text);
        return -1;
    }
    return 0;
}

static int report_parse(int argc, char **argv, report_options *opt)
{
    memset(opt, 0, sizeof(*opt));
    lfe_cma_defaults(&opt->cma);
    lfe_pol_channel_defaults(&opt->channel);
    opt->run.blocks = 16384;
    opt->run.measure_from = -1;
    opt->run.stats_from = -1;
    opt->seeds = 20;
    opt->first_seed = 1;
    opt->df_mhz = 300.0;

    for (int k = 1; k < argc; k++) {
        const char *a = argv[k];
        const char *val = k + 1 < argc ? argv[k + 1] : NULL;
        double v = 0.0;

        if (!strcmp(a, "--report") && val) {
            opt->report = val;
            k++;
            continue;
        }
        if (!val || !strncmp(val, "--", 2)) {
            fprintf(stderr, "lfe_ref: '%s' wants a value\n", a);
            return -1;
        }
        k++;
        if (!strcmp(a, "--mode")) {
            if (!strcmp(val, "dual"))
                opt->cma.mode = LFE_CMA_DUAL;
            else if (!strcmp(val, "single"))
                opt->cma.mode = LFE_CMA_SINGLE;
            else
                return -1;
            continue;
        }
        if (!strcmp(a, "--sop")) {
            if (!strcmp(val, "rand"))
                opt->channel.sop = LFE_SOP_RANDOM;
            else if (!strcmp(val, "j"))
                opt->channel.sop = LFE_SOP_J;
            else if (!strcmp(val, "y"))
                opt->channel.sop = LFE_SOP_Y;
            else
                return -1;
            continue;
        }
        if (!strcmp(a, "--sep")) {
            opt->cma.sep_on = !strcmp(val, "on");
            continue;
        }
        if (!strcmp(a, "--ref")) {
            opt->cma.sep_ref = !strcmp(val, "unit") ? LFE_REF_UNIT
                               : !strcmp(val, "shift") ? LFE_REF_SHIFT : LFE_REF_RAW;
            continue;
        }
        if (!strcmp(a, "--gear")) {
            opt->cma.gear = !strcmp(val, "acq") ? 0 : !strcmp(val, "track") ? 1 : -1;
            continue;
        }
        if (report_number(val, &v))
            return -1;
        if (!strcmp(a, "--esn0")) {
            opt->channel.esn0_db = v;
            opt->esn0_given = 1;
        } else if (!strcmp(a, "--seeds"))
            opt->seeds = (int)v;
        else if (!strcmp(a, "--first-seed"))
            opt->first_seed = (uint64_t)v;
        else if (!strcmp(a, "--lanes"))
            opt->cma.lanes = opt->channel.lanes = (int)v;
        else if (!strcmp(a, "--df-mhz"))
            opt->df_mhz = v;
        else if (!strcmp(a, "--blocks"))
            opt->run.blocks = (long)v;
        else if (!strcmp(a, "--delay"))
            opt->cma.delay = (int)v;
        else if (!strcmp(a, "--mu-acq"))
            opt->cma.mu_acq = (int)v;
        else if (!strcmp(a, "--mu-track"))
            opt->cma.mu_track = (int)v;
        else if (!strcmp(a, "--sep-shift"))
            opt->cma.sep_shift = (int)v;
        else if (!strcmp(a, "--num-avg"))
            opt->cma.num_avg = (int)v;
        else if (!strcmp(a, "--disp-avg"))
            opt->cma.disp_avg = (int)v;
        else if (!strcmp(a, "--rate-krad"))
            opt->channel.sop_rate = 1e3 * v;
        else if (!strcmp(a, "--linewidth-khz"))
            opt->channel.linewidth_hz = 1e3 * v;
        else if (!strcmp(a, "--measure-from"))
            opt->run.measure_from = (long)v;
        else if (!strcmp(a, "--trace"))
            opt->run.trace = (int)v;
        else {
            fprintf(stderr, "lfe_ref: unknown option '%s'\n", a);
            return -1;
        }
    }
    if (opt->cma.lanes < 4 || opt->cma.lanes > LFE_CMA_MAX_LANES || opt->cma.lanes % 4) {
        fprintf(stderr, "lfe_ref: lanes must be a multiple of 4 up to %d\n", LFE_CMA_MAX_LANES);
        return -1;
    }
    opt->channel.pdm = opt->cma.mode == LFE_CMA_DUAL;
    return opt->report ? 0 : -1;
}

static const char *sop_name(int sop)
{
    return sop == LFE_SOP_J ? "j" : sop == LFE_SOP_Y ? "y" : "rand";
}

static int compare_long(const void *a, const void *b)
{
    long x = *(const long *)a, y = *(const long *)b;

    return (x > y) - (x < y);
}

static int report_separation(report_options *opt)
{
    int dual = opt->cma.mode == LFE_CMA_DUAL;
    long settles[1024], firsts[1024];
    int separated = 0, settled = 0, reached = 0;
    double loss_sum = 0.0, loss_max = -1e300, xt_max = -1e300, mer_sum = 0.0, ideal_sum = 0.0;

    if (opt->seeds < 1 || opt->seeds > 1024)
        return 2;
    printf("separation: mode %s, sop %s, Es/N0 %.1f dB, df +-%.0f MHz, lanes %d, delay %d, "
           "blocks %ld, sep %s, ref %s, mu 2^-%d/2^-%d, sep 2^-%d mu, avg 2^-%d, turn %.0f krad/s\n",
           dual ? "dual" : "single", sop_name(opt->channel.sop), opt->channel.esn0_db, opt->df_mhz,
           opt->cma.lanes, opt->cma.delay, opt->run.blocks, opt->cma.sep_on ? "on" : "off",
           opt->cma.sep_ref == LFE_REF_UNIT ? "unit" : opt->cma.sep_ref == LFE_REF_SHIFT ? "shift" : "raw", opt->cma.mu_acq, opt->cma.mu_track,
           opt->cma.sep_shift, opt->cma.num_avg, opt->channel.sop_rate / 1e3);
    printf("%5s %7s %4s %8s %7s %7s %7s %4s %7s %7s %6s %6s %6s\n", "seed", "df_MHz", "swap",
           "xt_dB", "first", "settle", "flag", "sing", "MER_dB", "ideal", "loss", "rho_x", "rho_y");

    for (int s = 0; s < opt->seeds; s++) {
        lfe_pol_channel_config ch = opt->channel;
        run_result res;
        double loss;

        ch.seed = opt->first_seed + (uint64_t)s;
        ch.df_hz = 1e6 * opt->df_mhz * (s % 2 ? -1.0 : 1.0);
        run_case(&opt->cma, &ch, &opt->run, &res);
        loss = res.ideal_db - res.mer_db;
        printf("%5llu %7.1f %4d %8.2f %7ld %7ld %7ld %4ld %7.2f %7.2f %6.2f %6.3f %6.3f\n",
               (unsigned long long)ch.seed, ch.df_hz / 1e6, res.swapped, res.xt_db, res.first,
               res.settle,
               res.flag_block, res.singular, res.mer_db, res.ideal_db, loss, res.rho[0],
               dual ? res.rho[1] : 0.0);
        if (res.xt_db < -20.0)
            separated++;
        if (res.settle >= 0)
            settles[settled++] = res.settle;
        if (res.first >= 0)
            firsts[reached++] = res.first;
        loss_sum += loss;
        loss_max = fmax(loss_max, loss);
        mer_sum += res.mer_db;
        ideal_sum += res.ideal_db;
        xt_max = fmax(xt_max, res.xt_db);
    }

    qsort(settles, settled, sizeof(settles[0]), compare_long);
    qsort(firsts, reached, sizeof(firsts[0]), compare_long);
    printf("first window below -20 dB: %d/%d", reached, opt->seeds);
    if (reached)
        printf(" (median %ld, max %ld blocks)", firsts[reached / 2], firsts[reached - 1]);
    printf("\n");
    printf("summary: %d/%d below -20 dB (worst %.2f dB), %d/%d settled", separated, opt->seeds,
           xt_max, settled, opt->seeds);
    if (settled)
        printf(" (median %ld, max %ld blocks)", settles[settled / 2], settles[settled - 1]);
    printf(", MER loss mean %.2f dB, max %.2f dB\n", loss_sum / opt->seeds, loss_max);
    printf("MER: mean %.2f dB, ideal receiver %.2f dB\n", mer_sum / opt->seeds,
           ideal_sum / opt->seeds);
    return 0;
}

static void cma_stats_row(report_options *opt, const char *name, int sop, int frozen,
                          int inverse, int sep_on)
{
    double disp[3] = {0.0, 1e300, -1e300}, rho[3] = {0.0, 1e300, -1e300};
    long count = 0;
    lfe_cma_config cma = opt->cma;

    cma.frozen = frozen;
    cma.sep_on = sep_on;
    cma.gear = 1;
    for (int s = 0; s < opt->seeds; s++) {
        lfe_pol_channel_config ch = opt->channel;
        run_config run = opt->run;
        run_result res;

        ch.seed = opt->first_seed + (uint64_t)s;
        ch.sop = sop;
        ch.df_hz = 1e6 * opt->df_mhz * (s % 2 ? -1.0 : 1.0);
        run.start_inverse = inverse;
        run.stats_from = run.blocks / 4;
        run_case(&cma, &ch, &run, &res);
        disp[0] += res.stat_disp[0];
        rho[0] += res.stat_rho[0];
        count += res.stat_count;
        disp[1] = fmin(disp[1], res.stat_disp[1]);
        disp[2] = fmax(disp[2], res.stat_disp[2]);
        rho[1] = fmin(rho[1], res.stat_rho[1]);
        rho[2] = fmax(rho[2], res.stat_rho[2]);
    }
    printf("%6.1f %-10s %8.3f %8.3f %8.3f   %8.4f %8.4f %8.4f\n", opt->channel.esn0_db, name,
           disp[0] / count, disp[1], disp[2], rho[0] / count, rho[1], rho[2]);
}

static int report_cma(report_options *opt)
{
    static const double esn0[] = {-5.0, 0.0, 10.0};
    int dual = opt->cma.mode == LFE_CMA_DUAL;
    int points = opt->esn0_given ? 1 : 3;

    if (opt->seeds < 1)
        return 2;
    printf("cma statistics: mode %s, lanes %d, seeds %d, blocks %ld (statistics from %ld), "
           "disp avg 2^-%d, num avg 2^-%d\n", dual ? "dual" : "single", opt->cma.lanes,
           opt->seeds, opt->run.blocks, opt->run.blocks / 4, opt->cma.disp_avg,
           opt->cma.num_avg);
    printf("%6s %-10s %8s %8s %8s   %8s %8s %8s\n", "EsN0", "case", "disp", "min", "max",
           dual ? "rho_min" : "rho", "min", "max");
    for (int p = 0; p < points; p++) {
        if (!opt->esn0_given)
            opt->channel.esn0_db = esn0[p];
        cma_stats_row(opt, "aligned", LFE_SOP_RANDOM, 0, 1, 1);
        cma_stats_row(opt, "ident-rand", LFE_SOP_RANDOM, 1, 0, 1);
        if (dual) {
            cma_stats_row(opt, "ident-j", LFE_SOP_J, 1, 0, 1);
            cma_stats_row(opt, "cma-only-j", LFE_SOP_J, 0, 0, 0);
        }
    }
    return 0;
}

int lfe_cma_report(int argc, char **argv)
{
    report_options opt;

    if (report_parse(argc, argv, &opt)) {
        report_usage();
        return 2;
    }
    if (!strcmp(opt.report, "separation"))
        return report_separation(&opt);
    if (!strcmp(opt.report, "cma"))
        return report_cma(&opt);
    report_usage();
    return 2;
}

/* Self-check */

static int check(const char *name, int ok, const char *fmt, double a, double b)
{
    printf("%-44s %s  ", name, ok ? "pass" : "FAIL");
    printf(fmt, a, b);
    printf("\n");
    return ok ? 0 : 1;
}

/* objective whose Wirtinger gradient separation_errors() claims to be */
static double separation_objective(double complex ref, double kappa, const double complex w[2],
                                   const double complex v[][2], int pairs)
{
    double complex num = 0.0;
    double den = 0.0;

    for (int k = 1; k <= pairs; k++) {
        double complex zc = w[0] * v[k][0] + w[1] * v[k][1];
        double complex zp = w[0] * v[k - 1][0] + w[1] * v[k - 1][1];
        double complex pair = zc * conj(zp);

        num += pair * pair;
        den += norm2(zc) * norm2(zp);
    }
    return creal(ref * num) - kappa * den;
}

static double gradient_error(void)
{
    enum { PAIRS = 16 };
    double complex v[PAIRS + 1][2], w[2], grad[2] = {0.0, 0.0};
    double complex ref = 0.3 - 0.7 * I;
    double kappa = 0.4, worst = 0.0, h = 1e-6;
    lcr_rng rng;

    lcr_rng_seed(&rng, 77);
    for (int k = 0; k <= PAIRS; k++)
        for (int c = 0; c < 2; c++)
            v[k][c] = lcr_rng_gauss(&rng) + I * lcr_rng_gauss(&rng);
    w[0] = 0.8 + 0.3 * I;
    w[1] = -0.2 + 0.6 * I;

    for (int k = 1; k <= PAIRS; k++) {
        double complex zc = w[0] * v[k][0] + w[1] * v[k][1];
        double complex zp = w[0] * v[k - 1][0] + w[1] * v[k - 1][1];
        double complex ec, ep;

        separation_errors(ref, kappa, zc, zp, &ec, &ep);
        for (int c = 0; c < 2; c++)
            grad[c] += ec * conj(v[k][c]) + ep * conj(v[k - 1][c]);
    }

    /* d/dw* = (d/dRe + j d/dIm) / 2 */
    for (int c = 0; c < 2; c++) {
        double complex plus[2] = {w[0], w[1]}, minus[2] = {w[0], w[1]};
        double dre, dim;

        plus[c] += h;
        minus[c] -= h;
        dre = (separation_objective(ref, kappa, plus, v, PAIRS) -
               separation_objective(ref, kappa, minus, v, PAIRS)) / (2.0 * h);
        plus[c] = w[c] + I * h;
        minus[c] = w[c] - I * h;
        dim = (separation_objective(ref, kappa, plus, v, PAIRS) -
               separation_objective(ref, kappa, minus, v, PAIRS)) / (2.0 * h);
        worst = fmax(worst, cabs(grad[c] - 0.5 * (dre + I * dim)) / cabs(grad[c]));
    }
    return worst;
}

/* frozen identity taps on z_x = (s1 + j r s2) / sqrt(1 + r^2) */
static double mixture_rho(double ratio)
{
    lfe_cma_config cfg;
    lfe_pol_channel_config ch;
    run_config run = {4096, -1, 0, 0, -1};
    run_result res;
    double norm = sqrt(1.0 + ratio * ratio);

    lfe_cma_defaults(&cfg);
    cfg.frozen = 1;
    lfe_pol_channel_defaults(&ch);
    ch.esn0_db = 40.0;
    ch.df_hz = 2.0e8;
    ch.sop = LFE_SOP_EXPLICIT;
    ch.jones[0][0] = 1.0 / norm;
    ch.jones[0][1] = I * ratio / norm;
    ch.jones[1][0] = I * ratio / norm;
    ch.jones[1][1] = 1.0 / norm;
    run_case(&cfg, &ch, &run, &res);
    return res.rho[0];
}

int lfe_cma_self_check(void)
{
    lfe_cma_config cfg;
    lfe_pol_channel_config ch;
    run_config run = {8192, -1, 0, 0, -1};
    run_result res;
    int fails = 0;
    double expect, got;

    got = gradient_error();
    fails += check("separation gradient against differences", got < 1e-6,
                   "relative error %.1e (limit %.0e)", got, 1e-6);

    expect = pow((1.0 - 0.25) / (1.0 + 0.25), 2.0);
    got = mixture_rho(0.5);
    fails += check("rho of the mixture s1 + j s2 / 2", fabs(got - expect) < 0.03,
                   "%.3f (expected %.3f)", got, expect);

    lfe_cma_defaults(&cfg);
    lfe_pol_channel_defaults(&ch);
    ch.sop = LFE_SOP_J;
    ch.df_hz = 300e6;
    run_case(&cfg, &ch, &run, &res);
    fails += check("dual, SOP j, 10 dB, +300 MHz: separates",
                   res.xt_db < -20.0 && res.settle >= 0 && res.settle <= 2048,
                   "crosstalk %.1f dB, settled at block %.0f (limit 2048)", res.xt_db,
                   (double)res.settle);

    cfg.sep_on = 0;
    run.blocks = 16384;
    run_case(&cfg, &ch, &run, &res);
    fails += check("same without the separation term: does not", res.xt_db > -10.0,
                   "crosstalk %.1f dB (must stay above %.0f dB)", res.xt_db, -10.0);

    lfe_cma_defaults(&cfg);
    cfg.mode = LFE_CMA_SINGLE;
    ch.pdm = 0;
    ch.sop = LFE_SOP_Y;
    run.blocks = 8192;
    run_case(&cfg, &ch, &run, &res);
    fails += check("single, signal on Y: swapped start aligns",
                   res.swapped && res.xt_db < -20.0 && res.settle >= 0 && res.settle <= 2048,
                   "leak %.1f dB, settled at block %.0f (limit 2048)", res.xt_db,
                   (double)res.settle);

    lfe_cma_defaults(&cfg);
    lfe_pol_channel_defaults(&ch);
    ch.seed = 2;
    ch.df_hz = -300e6;
    run_case(&cfg, &ch, &run, &res);
    fails += check("dual, random SOP, 10 dB: MER loss", res.ideal_db - res.mer_db < 0.5,
                   "%.2f dB against the ideal receiver's %.2f dB", res.ideal_db - res.mer_db,
                   res.ideal_db);

    printf("lfe_cma self-check: %s\n", fails ? "FAILED" : "passed");
    return fails ? 1 : 0;
}
