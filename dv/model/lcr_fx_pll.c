/* lcr_pll: phase detector, compensated loop filter and acquisition sequencer */
#include <math.h>
#include <string.h>

#include "lcr_fx_int.h"

int lcr_fx_tanh[64];

void lcr_fx_pll_tables_init(void)
{
    for (int i = 0; i < 64; i++)
        lcr_fx_tanh[i] = (int)lround(127.0 * tanh(i / 16.0));
}

int lcr_fx_pll_eps(int i, int q, int linear)
{
    int64_t v;
    int mag = i < 0 ? -i : i;

    if (linear)
        return (int)lcr_fx_sat(lcr_fx_rnd((int64_t)q * i, 4), 14);
    mag >>= 2;
    v = (int64_t)q * lcr_fx_tanh[mag > 63 ? 63 : mag];
    return i >= 0 ? (int)lcr_fx_rnd(v, 5) : -(int)lcr_fx_rnd(v, 5);
}

int lcr_fx_pll_sens(int i, int q)
{
    return (int)lcr_fx_rnd((int64_t)i * i - (int64_t)q * q, 6);
}

int lcr_fx_pll_power(int i, int q)
{
    return (int)lcr_fx_rnd((int64_t)i * i + (int64_t)q * q, 6);
}

int lcr_fx_pll_cross(int i, int q)
{
    return (int)lcr_fx_rnd((int64_t)i * q, 5);
}

/* HP or HI, the block sensitivity scaled by COMP_M and the gain mantissa */
int64_t lcr_fx_pll_scaled_sens(int64_t sens_sum, int comp_m, uint32_t gain)
{
    return lcr_fx_rnd(sens_sum * comp_m * (int64_t)lcr_fx_field(gain, 0, 12), 8);
}

/* delta history in 2^-22 cycles plus the phase of the recent integrator steps */
int64_t lcr_fx_pll_dsum(const int32_t *delta, const int64_t *nu_step, int lanes)
{
    int64_t dsum = 0;
    int64_t weighted = 0;

    for (int j = 0; j < LCR_FX_DELTA_HISTORY; j++)
        dsum += lcr_fx_asr(delta[j], 10);
    for (int j = 1; j < LCR_FX_DELTA_HISTORY; j++)
        weighted += j * nu_step[j];
    return dsum + lcr_fx_sat(lcr_fx_asr(lanes * weighted, 26), 24);
}

/* rnd(T 2^e, 29) with T = M E 2^17 - H D, which stays within 61 bits */
int64_t lcr_fx_pll_scaled_error(int64_t error_sum, int64_t scaled_sens, int64_t dsum, uint32_t gain)
{
    int64_t mant = lcr_fx_field(gain, 0, 12);
    int exponent = (int)lcr_fx_field(gain, 16, 5);
    int64_t term = mant * error_sum * ((int64_t)1 << 17) - scaled_sens * dsum;

    if (exponent >= 29)
        return term * ((int64_t)1 << (exponent - 29));
    return lcr_fx_rnd(term, 29 - exponent);
}

void lcr_fx_pll_filter(int64_t error_sum, int64_t sens_sum, int64_t dsum, int comp_m, uint32_t kp,
                       uint32_t ki, int32_t *delta, int64_t *nu_step)
{
    int64_t hp = lcr_fx_pll_scaled_sens(sens_sum, comp_m, kp);
    int64_t hi = lcr_fx_pll_scaled_sens(sens_sum, comp_m, ki);

    *delta = (int32_t)lcr_fx_wrap(lcr_fx_pll_scaled_error(error_sum, hp, dsum, kp), 32);
    *nu_step = lcr_fx_sat(lcr_fx_pll_scaled_error(error_sum, hi, dsum, ki), 48);
}

void lcr_fx_pll_reset(lcr_fx_pll_t *pll)
{
    memset(pll, 0, sizeof(*pll));
    memcpy(pll->s6.cfg.reg, lcr_fx_cfg_reset, sizeof(pll->s6.cfg.reg));
    pll->s7.cfg = pll->s6.cfg;
    pll->state = LCR_FX_ST_IDLE;
    pll->lock_clear = 1;
}

static uint32_t count_up(uint32_t count)
{
    return count < 0xFFFFFFFFu ? count + 1u : count;
}

/* integrator step, checked against the clamp with the registers before the step */
int64_t lcr_fx_pll_nu_step(int64_t nu, int64_t nu_step, int32_t f_fll, uint32_t clamp)
{
    int64_t total = lcr_fx_asr(nu, 16) + f_fll;

    if (total > (int64_t)clamp)
        return lcr_fx_wrap(((int64_t)clamp - f_fll) * 65536, 48);
    if (total < -(int64_t)clamp)
        return lcr_fx_wrap((-(int64_t)clamp - f_fll) * 65536, 48);
    return lcr_fx_wrap(nu + nu_step, 48);
}

/* f_fll and the carried step move into nu, and f_fll is cleared on the same edge */
int64_t lcr_fx_pll_handoff_nu(int64_t nu, int32_t f_fll, int32_t step, uint32_t clamp)
{
    (void)clamp;
    return lcr_fx_wrap(nu + ((int64_t)f_fll + step) * 65536, 48);
}

/* the one combinational signal between units */
int lcr_fx_pll_handoff_ack(const lcr_fx_state_t *st)
{
    const lcr_fx_pll_t *pll = &st->pll;

    if (!st->csr.enable || pll->state != LCR_FX_ST_FLL || !st->fll.handoff_req)
        return 0;
    /* a request still standing at the restart edge belongs to the old frequency */
    if (pll->fll_restart)
        return 0;
    if (st->csr.reacquire || (pll->s7.valid && pll->s7.gap))
        return 0;
    return !st->agc.fade;
}

enum { ENTER_NONE, ENTER_FLL, ENTER_ACQ };

static void pll_sequencer(const lcr_fx_t *fx, lcr_fx_pll_t *pll)
{
    const lcr_fx_pll_t *cur = &fx->cur.pll;
    const uint32_t *cfg = cur->s7.cfg.reg;
    int state = cur->state;
    int next_state = state;
    int enter = ENTER_NONE;
    int valid = cur->s7.valid;
    int gap_cause = valid && cur->s7.gap;
    int locked = fx->cur.dec.locked && !cur->lock_clear;
    int settled = fx->cur.agc.settled && !cur->agc_restart;
    int fade = fx->cur.agc.fade;
    int fll_disabled = (int)lcr_fx_field(cfg[LCR_FX_CFG_LOOP], 1, 1);
    int reacquire_state = fll_disabled ? LCR_FX_ST_PLL_ACQ : LCR_FX_ST_FLL;

    pll->agc_restart = 0;

    if (!fx->cur.csr.enable) {
        next_state = LCR_FX_ST_IDLE;
    } else if (state == LCR_FX_ST_PLL_ACQ || state == LCR_FX_ST_TRACK) {
        int cause = fx->cur.csr.reacquire || gap_cause;
        uint32_t timeout = lcr_fx_field(cfg[LCR_FX_CFG_ACQ_TIMEOUT], 0, 24);
        uint32_t unlock_n = lcr_fx_field(cfg[LCR_FX_CFG_UNLOCK_N], 0, 16);
        uint32_t dwell = lcr_fx_field(cfg[LCR_FX_CFG_GEAR_DWELL], 0, 16);

        if (valid) {
            int grace = cur->grace_left > 0;

            if (grace)
                pll->grace_left = cur->grace_left - 1u;
            if (locked) {
                pll->lock_gained = 1;
                pll->unlock_count = 0;
            } else if (cur->lock_gained) {
                pll->unlock_count = grace ? 0 : count_up(cur->unlock_count);
                if (!grace && pll->unlock_count >= unlock_n)
                    cause = 1;
            } else if (state == LCR_FX_ST_PLL_ACQ) {
                pll->timeout_count = count_up(cur->timeout_count);
                if (timeout != 0 && pll->timeout_count >= timeout)
                    cause = 1;
            }
            if (state == LCR_FX_ST_PLL_ACQ)
                pll->dwell_count = locked ? count_up(cur->dwell_count) : 0;
        }

        if (cause) {
            next_state = reacquire_state;
            enter = fll_disabled ? ENTER_ACQ : ENTER_FLL;
        } else if (fade) {
            next_state = LCR_FX_ST_HOLDOVER;
        } else if (state == LCR_FX_ST_PLL_ACQ && valid && locked && pll->dwell_count >= dwell) {
            next_state = LCR_FX_ST_TRACK;
        }
    } else if (state == LCR_FX_ST_FLL) {
        if (fx->cur.csr.reacquire || gap_cause) {
            next_state = reacquire_state;
            enter = fll_disabled ? ENTER_ACQ : ENTER_FLL;
        } else if (fade) {
            next_state = LCR_FX_ST_HOLDOVER;
        } else if (lcr_fx_pll_handoff_ack(&fx->cur)) {
            next_state = LCR_FX_ST_PLL_ACQ;
            enter = ENTER_ACQ;
        }
    } else if (state == LCR_FX_ST_HOLDOVER) {
        uint32_t limit = lcr_fx_field(cfg[LCR_FX_CFG_HOLD], 0, 24);

        pll->hold_count = count_up(cur->hold_count);
        if (pll->hold_count >= limit) {
            next_state = LCR_FX_ST_AGC;
            pll->stale = 1;
            pll->agc_restart = 1;
        } else {
            /* a reacquire cause waits for the return, which then counts as an entry */
            if (fx->cur.csr.reacquire || gap_cause) {
                pll->remembered = reacquire_state;
                pll->deferred = 1;
            }
            if (!fade) {
                next_state = pll->remembered;
                pll->grace_left = lcr_fx_field(cfg[LCR_FX_CFG_FADE_EXIT], 16, 16);
                if (pll->deferred)
                    enter = next_state == LCR_FX_ST_FLL ? ENTER_FLL : ENTER_ACQ;
                pll->deferred = 0;
            }
        }
    } else if (state == LCR_FX_ST_IDLE) {
        if (fx->cur.ing.running)
            next_state = LCR_FX_ST_AGC;
    } else if (state == LCR_FX_ST_AGC) {
        if (settled) {
            next_state = reacquire_state;
            enter = fll_disabled ? ENTER_ACQ : ENTER_FLL;
        }
    }

    if (next_state == LCR_FX_ST_HOLDOVER && state != LCR_FX_ST_HOLDOVER) {
        pll->remembered = state;
        pll->deferred = 0;
        pll->hold_count = 0;
    }
    if (enter != ENTER_NONE) {
        pll->dwell_count = 0;
        pll->timeout_count = 0;
        pll->unlock_count = 0;
        pll->lock_gained = 0;
        pll->grace_left = 0;
    }
    if (next_state == LCR_FX_ST_IDLE) {
        pll->stale = 0;
        pll->deferred = 0;
        pll->hold_count = 0;
        pll->grace_left = 0;
    } else if (locked && state != LCR_FX_ST_HOLDOVER) {
        pll->stale = 0;
    }
    pll->state = next_state;
    pll->fll_restart = enter == ENTER_FLL;
    pll->lock_clear = next_state == LCR_FX_ST_IDLE || next_state == LCR_FX_ST_AGC ||
                      next_state == LCR_FX_ST_FLL || enter == ENTER_ACQ;
}

void lcr_fx_pll_clock(const lcr_fx_t *fx, lcr_fx_state_t *next)
{
    const lcr_fx_pll_t *cur = &fx->cur.pll;
    const lcr_fx_nco_rot_t *nco = &fx->cur.nco;
    lcr_fx_pll_t *pll = &next->pll;
    int lanes = fx->lanes;

    /* edge 6: lane error, sensitivity and lock detector samples */
    pll->s6 = nco->s5;
    {
        int linear = (int)lcr_fx_field(nco->s5.cfg.reg[LCR_FX_CFG_LOOP], 0, 1);
        for (int k = 0; k < lanes; k++) {
            int i = nco->out_i[k], q = nco->out_q[k];

            pll->eps[k] = lcr_fx_pll_eps(i, q, linear);
            pll->sens[k] = lcr_fx_pll_sens(i, q);
            pll->power[k] = lcr_fx_pll_power(i, q);
            pll->cross[k] = lcr_fx_pll_cross(i, q);
        }
    }

    /* edge 7: block sums. HP and HI are formed with the step below, from the same slot's
       COMP_M and the gear of that step, which gives the values edge 7 registers. */
    pll->s7 = cur->s6;
    {
        int64_t e = 0, s = 0;
        for (int k = 0; k < lanes; k++) {
            e += cur->eps[k];
            s += cur->sens[k];
        }
        pll->error_sum = e;
        pll->sens_sum = s;
    }

    /* edge 8: loop filter with the state before this step */
    {
        const uint32_t *cfg = cur->s7.cfg.reg;
        int gear = (int)lcr_fx_field(cfg[LCR_FX_CFG_LOOP], 2, 2);
        int in_loop = cur->state == LCR_FX_ST_PLL_ACQ || cur->state == LCR_FX_ST_TRACK;
        int trk = gear == 2 || (gear != 1 && cur->state == LCR_FX_ST_TRACK);
        int32_t delta = 0;
        int64_t nu_step = 0;

        if (cur->s7.valid && in_loop) {
            int64_t dsum = lcr_fx_pll_dsum(cur->delta, cur->nu_step, lanes);
            lcr_fx_pll_filter(cur->error_sum, cur->sens_sum, dsum,
                              (int)lcr_fx_field(cfg[LCR_FX_CFG_COMP], 0, 10),
                              cfg[trk ? LCR_FX_CFG_KP_TRK : LCR_FX_CFG_KP_ACQ],
                              cfg[trk ? LCR_FX_CFG_KI_TRK : LCR_FX_CFG_KI_ACQ], &delta, &nu_step);
        }
        /* nu cleared by ENABLE or IDLE is no step, so its dv is 0 */
        if (!fx->cur.csr.enable || cur->state == LCR_FX_ST_IDLE)
            nu_step = 0;
        for (int j = LCR_FX_DELTA_HISTORY - 1; j > 0; j--) {
            pll->delta[j] = cur->delta[j - 1];
            pll->nu_step[j] = cur->nu_step[j - 1];
        }
        pll->delta[0] = delta;
        pll->nu_step[0] = nu_step;
        pll->gear_trk = trk;

        if (!fx->cur.csr.enable || cur->state == LCR_FX_ST_IDLE)
            pll->nu = 0;
        else if (lcr_fx_pll_handoff_ack(&fx->cur))
            pll->nu = lcr_fx_pll_handoff_nu(cur->nu, fx->cur.fll.f_fll, fx->cur.fll.handoff_step,
                                            cfg[LCR_FX_CFG_FREQ_CLAMP]);
        else if (cur->s7.valid && in_loop)
            pll->nu = lcr_fx_pll_nu_step(cur->nu, nu_step, fx->cur.fll.f_fll,
                                         cfg[LCR_FX_CFG_FREQ_CLAMP]);
    }

    pll_sequencer(fx, pll);
}
