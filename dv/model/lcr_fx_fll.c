/* lcr_fll: squared differential detector, windows, CORDIC solver and hand-off */
#include <math.h>
#include <string.h>

#include "lcr_fx_int.h"

int32_t lcr_fx_fll_atan[LCR_FX_FLL_STEPS];

void lcr_fx_fll_tables_init(void)
{
    const double pi = 3.14159265358979323846;

    for (int i = 0; i < LCR_FX_FLL_STEPS; i++)
        lcr_fx_fll_atan[i] = (int32_t)lround(16777216.0 * atan(ldexp(1.0, -i)) / (2.0 * pi));
}

int lcr_fx_fll_reduce(int x)
{
    return (int)lcr_fx_sat(lcr_fx_rnd(x, 4), 6);
}

void lcr_fx_fll_pair(int re, int im, int prev_re, int prev_im, int *pair_re, int *pair_im)
{
    *pair_re = (int)((int64_t)re * prev_re + (int64_t)im * prev_im);
    *pair_im = (int)((int64_t)im * prev_re - (int64_t)re * prev_im);
}

static int bit_length(int64_t v)
{
    int bits = 0;

    while (v > 0) {
        bits++;
        v >>= 1;
    }
    return bits;
}

/* angle of zr + j zi in 2^-24 cycles */
int32_t lcr_fx_fll_cordic(int64_t zr, int64_t zi)
{
    int64_t mag_r = zr < 0 ? -zr : zr;
    int64_t mag_i = zi < 0 ? -zi : zi;
    int shift = bit_length(mag_r > mag_i ? mag_r : mag_i) - 20;
    int64_t x, y, a = 0;

    if (shift < 0)
        shift = 0;
    x = lcr_fx_asr(zr, shift);
    y = lcr_fx_asr(zi, shift);

    /* left half plane: turn by half a cycle first */
    if (x < 0) {
        a = y >= 0 ? (1 << 23) : -(1 << 23);
        x = -x;
        y = -y;
    }

    for (int i = 0; i < LCR_FX_FLL_STEPS; i++) {
        int64_t xs = lcr_fx_asr(x, i);
        int64_t ys = lcr_fx_asr(y, i);
        if (y >= 0) {
            x += ys;
            y -= xs;
            a += lcr_fx_fll_atan[i];
        } else {
            x -= ys;
            y += xs;
            a -= lcr_fx_fll_atan[i];
        }
    }
    return (int32_t)a;
}

/* the squared detector doubles the step, so 2^-24 cycles of angle are 2^-32 of step times 2^7 */
int32_t lcr_fx_fll_estimate(int64_t zr, int64_t zi)
{
    return (int32_t)lcr_fx_wrap((int64_t)lcr_fx_fll_cordic(zr, zi) * 128, 32);
}

int lcr_fx_fll_gate(int64_t zr, int64_t zi, int64_t zm, uint32_t gate)
{
    int64_t mag = (zr < 0 ? -zr : zr) + (zi < 0 ? -zi : zi);

    return 256 * mag >= (int64_t)gate * zm;
}

/* keep f_fll + nu_hi within the clamp */
int32_t lcr_fx_fll_clamp(int64_t f_fll, int64_t nu, uint32_t clamp)
{
    int64_t nu_hi = lcr_fx_asr(nu, 16);
    int64_t hi = (int64_t)clamp - nu_hi;
    int64_t lo = -(int64_t)clamp - nu_hi;

    if (f_fll > hi)
        f_fll = hi;
    if (f_fll < lo)
        f_fll = lo;
    return (int32_t)lcr_fx_wrap(f_fll, 32);
}

uint32_t lcr_fx_fll_window_slots(int win, int lanes)
{
    uint32_t slots = (UINT32_C(1) << win) / (uint32_t)lanes;

    return slots ? slots : 1u;
}

void lcr_fx_fll_reset(lcr_fx_fll_t *fll)
{
    memset(fll, 0, sizeof(*fll));
    memcpy(fll->s6.cfg.reg, lcr_fx_cfg_reset, sizeof(fll->s6.cfg.reg));
    fll->s7.cfg = fll->s6.cfg;
    fll->first = 1;
}

static void clear_window(lcr_fx_fll_t *fll)
{
    fll->zr = 0;
    fll->zi = 0;
    fll->zm = 0;
    fll->slots = 0;
}

static void clear_control(lcr_fx_fll_t *fll)
{
    clear_window(fll);
    fll->first = 1;
    fll->phase = LCR_FX_FLL_ACCUMULATE;
    fll->since_full = 0;
    fll->solve_first = 0;
    fll->solve_zr = 0;
    fll->solve_zi = 0;
    fll->solve_zm = 0;
    fll->handoff_count = 0;
    fll->f_fll = 0;
    fll->handoff_req = 0;
    fll->handoff_step = 0;
    fll->estimate = 0;
}

static void solve_update(const lcr_fx_t *fx, lcr_fx_fll_t *fll)
{
    const lcr_fx_fll_t *cur = &fx->cur.fll;
    const uint32_t *cfg = cur->s7.cfg.reg;
    uint32_t fll_cfg = cfg[LCR_FX_CFG_FLL];
    int gain_sh = (int)lcr_fx_field(fll_cfg, 8, 4);
    int handoff_n = (int)lcr_fx_field(fll_cfg, 12, 4);
    uint32_t gate = lcr_fx_field(fll_cfg, 16, 8);
    int32_t est, step;
    int64_t mag;

    if (!lcr_fx_fll_gate(cur->solve_zr, cur->solve_zi, cur->solve_zm, gate)) {
        fll->handoff_count = 0;
        return;
    }

    est = lcr_fx_fll_estimate(cur->solve_zr, cur->solve_zi);
    step = (int32_t)lcr_fx_rnd(est, cur->solve_first ? 0 : gain_sh);
    mag = est < 0 ? -(int64_t)est : est;
    if (mag < (int64_t)cfg[LCR_FX_CFG_FLL_THRESH])
        fll->handoff_count = cur->handoff_count < 15 ? cur->handoff_count + 1 : 15;
    else
        fll->handoff_count = 0;
    fll->estimate = est;
    fll->update = 1;

    if (fll->handoff_count >= handoff_n) {
        fll->handoff_req = 1;
        fll->handoff_step = step;
        fll->phase = LCR_FX_FLL_STOPPED;
    } else {
        fll->f_fll = lcr_fx_fll_clamp((int64_t)cur->f_fll + step, fx->cur.pll.nu,
                                      cfg[LCR_FX_CFG_FREQ_CLAMP]);
    }
}

static void window_edge(const lcr_fx_t *fx, lcr_fx_fll_t *fll)
{
    const lcr_fx_fll_t *cur = &fx->cur.fll;
    const lcr_fx_tag_t *tag = &cur->s7;
    int state = fx->cur.pll.state;
    int in_fll = state == LCR_FX_ST_FLL;
    int accumulate = 0;

    fll->update = 0;

    /* IDLE clears the FLL, one clock after the step that enters it */
    if (state == LCR_FX_ST_IDLE) {
        clear_control(fll);
        return;
    }

    if (lcr_fx_pll_handoff_ack(&fx->cur)) {
        fll->f_fll = 0;
        fll->handoff_req = 0;
    }

    if (fx->cur.pll.fll_restart) {
        /* a restart drops a pending request, which belongs to the frequency before it */
        clear_window(fll);
        fll->first = 1;
        fll->handoff_count = 0;
        fll->since_full = 0;
        fll->handoff_req = 0;
        fll->handoff_step = 0;
        fll->phase = LCR_FX_FLL_ACCUMULATE;
        accumulate = 1;
    } else if (cur->phase == LCR_FX_FLL_SOLVE) {
        fll->since_full = cur->since_full + 1;
        if (fll->since_full == LCR_FX_FLL_SOLVE_CLOCKS && in_fll)
            solve_update(fx, fll);
        if (fll->phase == LCR_FX_FLL_SOLVE &&
            fll->since_full == LCR_FX_FLL_SOLVE_CLOCKS + LCR_FX_FLL_GUARD_CLOCKS) {
            clear_window(fll);
            fll->phase = LCR_FX_FLL_ACCUMULATE;
            accumulate = 1;
        }
    } else if (cur->phase == LCR_FX_FLL_ACCUMULATE) {
        accumulate = 1;
    }

    if (!accumulate || !in_fll || !tag->valid)
        return;

    /* a gap slot opens a new window */
    if (tag->gap)
        clear_window(fll);
    fll->zr = lcr_fx_wrap(fll->zr + cur->block_zr, LCR_FX_FLL_ACC_W);
    fll->zi = lcr_fx_wrap(fll->zi + cur->block_zi, LCR_FX_FLL_ACC_W);
    fll->zm = lcr_fx_wrap(fll->zm + cur->block_zm, LCR_FX_FLL_ACC_W);
    fll->slots++;

    {
        uint32_t fll_cfg = tag->cfg.reg[LCR_FX_CFG_FLL];
        int win = (int)lcr_fx_field(fll_cfg, fll->first ? 0 : 4, 4);
        if (fll->slots >= lcr_fx_fll_window_slots(win, fx->lanes)) {
            fll->solve_zr = fll->zr;
            fll->solve_zi = fll->zi;
            fll->solve_zm = fll->zm;
            fll->solve_first = fll->first;
            fll->first = 0;
            fll->since_full = 0;
            fll->phase = LCR_FX_FLL_SOLVE;
            clear_window(fll);
        }
    }
}

void lcr_fx_fll_clock(const lcr_fx_t *fx, lcr_fx_state_t *next)
{
    const lcr_fx_fll_t *cur = &fx->cur.fll;
    const lcr_fx_nco_rot_t *nco = &fx->cur.nco;
    lcr_fx_fll_t *fll = &next->fll;
    int lanes = fx->lanes;

    /* edge 6: reduced samples and lane pairs */
    fll->s6 = nco->s5;
    {
        int prev_re = cur->last_re;
        int prev_im = cur->last_im;
        for (int k = 0; k < lanes; k++) {
            int re = lcr_fx_fll_reduce(nco->out_i[k]);
            int im = lcr_fx_fll_reduce(nco->out_q[k]);
            lcr_fx_fll_pair(re, im, prev_re, prev_im, &fll->pair_re[k], &fll->pair_im[k]);
            prev_re = re;
            prev_im = im;
        }
        if (!cur->last_valid) {
            fll->pair_re[0] = 0;
            fll->pair_im[0] = 0;
        }
        fll->last_re = prev_re;
        fll->last_im = prev_im;
        fll->last_valid = nco->s5.valid;
    }

    /* edge 7: block sums */
    fll->s7 = cur->s6;
    fll->block_zr = 0;
    fll->block_zi = 0;
    fll->block_zm = 0;
    for (int k = 0; k < lanes; k++) {
        int64_t re = cur->pair_re[k];
        int64_t im = cur->pair_im[k];
        fll->block_zr += re * re - im * im;
        fll->block_zi += 2 * re * im;
        fll->block_zm += re * re + im * im;
    }

    /* edge 8: windows, solver and update */
    window_edge(fx, fll);
}
