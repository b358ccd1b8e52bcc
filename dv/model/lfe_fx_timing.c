/* lfe_timing: Gardner detector, loop filter, lock detector and sequencer */
#include <string.h>

#include "lfe_fx_int.h"

#define STEP_ONE ((int64_t)1 << LFE_FX_NU_FRAC)
#define PHI_BITS 35
#define PHI_MASK ((UINT64_C(1) << PHI_BITS) - 1u)
#define COUNT16_MAX 0xFFFFu
#define COUNT25_MAX 0x1FFFFFFu

void lfe_fx_timing_reset(lfe_fx_timing_t *tim)
{
    memset(tim, 0, sizeof(*tim));
    tim->active.gain[LFE_FX_TIM_TKP_ACQ] = lfe_fx_cfg_reset[LFE_FX_CFG_TKP_ACQ];
    tim->active.gain[LFE_FX_TIM_TKI_ACQ] = lfe_fx_cfg_reset[LFE_FX_CFG_TKI_ACQ];
    tim->active.gain[LFE_FX_TIM_TKP_TRK] = lfe_fx_cfg_reset[LFE_FX_CFG_TKP_TRK];
    tim->active.gain[LFE_FX_TIM_TKI_TRK] = lfe_fx_cfg_reset[LFE_FX_CFG_TKI_TRK];
    tim->active.tlock = lfe_fx_cfg_reset[LFE_FX_CFG_TLOCK];
    tim->active.mode = lfe_fx_cfg_reset[LFE_FX_CFG_MODE];
    tim->active.tdwell = lfe_fx_cfg_reset[LFE_FX_CFG_TDWELL];
    tim->active.fade = lfe_fx_cfg_reset[LFE_FX_CFG_FADE];
    tim->active.hold = lfe_fx_cfg_reset[LFE_FX_CFG_HOLD];
    tim->state = LFE_FX_ST_IDLE;
    tim->remembered = LFE_FX_ST_IDLE;
}

int lfe_fx_log2_lanes(int lanes)
{
    int log2 = 0;

    while ((1 << (log2 + 1)) <= lanes)
        log2++;
    return log2;
}

/* samples 2k - 2, 2k - 1 and 2k of one polarization */
int lfe_fx_gardner_term(const int *i, const int *q)
{
    return i[1] * (i[2] - i[0]) + q[1] * (q[2] - q[0]);
}

int64_t lfe_fx_timing_scale(int64_t sum, uint32_t gain_word, int shift)
{
    int64_t product = sum * (int64_t)gain_word;
    int64_t term;

    if (shift > 0)
        term = lfe_fx_asr(product + ((int64_t)1 << (shift - 1)), shift);
    else
        term = product * ((int64_t)1 << -shift);
    return lfe_fx_sat(term, 32);
}

static int64_t clamp_steps(int64_t v, int max_step)
{
    int64_t limit = (int64_t)max_step * STEP_ONE;

    return v > limit ? limit : (v < -limit ? -limit : v);
}

/* run and coast, the caller handles clear */
void lfe_fx_timing_filter(int max_step, int run, int64_t p, int64_t term_i, int *code,
                          uint64_t *phi, int64_t *nu)
{
    uint64_t base = ((uint64_t)*code << LFE_FX_NU_FRAC) & PHI_MASK;
    int64_t r = lfe_fx_wrap((int64_t)((*phi - base) & PHI_MASK), PHI_BITS);
    int64_t d = r + (run ? p : 0) + *nu;
    int64_t ds = clamp_steps(d, max_step);
    int64_t steps = lfe_fx_asr(ds + (STEP_ONE >> 1), LFE_FX_NU_FRAC);

    *phi = (base + (uint64_t)ds) & PHI_MASK;
    *code = (int)(((int64_t)*code + steps) & 0x7F);
    *nu = clamp_steps(run ? *nu + term_i : *nu, max_step);
}

int64_t lfe_fx_lock_average(int64_t avg, uint32_t power, int shift)
{
    return avg + lfe_fx_asr(((int64_t)power << 16) - avg, shift);
}

int lfe_fx_lock_compare(int64_t avg_on, int64_t avg_mid, int locked, uint32_t tlock)
{
    int64_t threshold = (int64_t)lfe_fx_field(tlock, locked ? 16 : 8, 8);

    return 256 * (avg_on - avg_mid) > threshold * (avg_on + avg_mid);
}

static int max_step_of(uint32_t mode)
{
    int m = (int)lfe_fx_field(mode, 4, 2);

    return m ? m : 1;
}

static void gain_words(const lfe_fx_t *fx, const lfe_fx_obs_t *w, const lfe_fx_timing_t *cur,
                       const uint32_t *gain, lfe_fx_timing_t *tim)
{
    int log2_lanes = lfe_fx_log2_lanes(fx->lanes);
    uint32_t kp = gain[cur->gear_trk ? LFE_FX_TIM_TKP_TRK : LFE_FX_TIM_TKP_ACQ];
    uint32_t ki = gain[cur->gear_trk ? LFE_FX_TIM_TKI_TRK : LFE_FX_TIM_TKI_ACQ];
    uint32_t mant = (uint32_t)w->lvl_norm_mant & 0x3FFu;
    int exp = w->lvl_norm_exp & 0xF;

    tim->gain_p_s5 = mant * lfe_fx_field(kp, 0, 12);
    tim->gain_i_s5 = mant * lfe_fx_field(ki, 0, 12);
    tim->shift_p_s5 = exp + (int)lfe_fx_field(kp, 16, 5) + log2_lanes - 19;
    tim->shift_i_s5 = exp + (int)lfe_fx_field(ki, 16, 5) + log2_lanes - 19;
}

static void detector(const lfe_fx_t *fx, const lfe_fx_obs_t *w, const lfe_fx_timing_t *cur,
                     lfe_fx_timing_t *tim)
{
    int lanes = fx->lanes;

    /* terms at edge 3 */
    for (int pol = 0; pol < 2; pol++) {
        const int8_t *si = w->ing_smp_s2[2 * pol];
        const int8_t *sq = w->ing_smp_s2[2 * pol + 1];

        for (int k = 0; k < lanes; k++) {
            int i[3];
            int q[3];

            for (int j = 0; j < 3; j++) {
                int m = 2 * k - 2 + j;
                i[j] = m >= 0 ? si[m] : cur->tail[2 * pol][m + 2];
                q[j] = m >= 0 ? sq[m] : cur->tail[2 * pol + 1][m + 2];
            }
            tim->term_s3[pol][k] = (k == 0 && !w->ing_prev_valid_s2) ? 0
                                 : lfe_fx_gardner_term(i, q);
        }
    }
    for (int c = 0; c < LFE_FX_CONV; c++) {
        tim->tail[c][0] = w->ing_smp_s2[c][2 * lanes - 2];
        tim->tail[c][1] = w->ing_smp_s2[c][2 * lanes - 1];
    }
    tim->valid_s3 = w->ing_valid_s2;
    tim->commit_s3 = w->ing_commit_s2;

    /* group sums at edge 4, block sum at edge 5 */
    for (int g = 0; g < lanes / 4; g++) {
        int64_t sum = 0;
        for (int k = 4 * g; k < 4 * g + 4; k++)
            sum += cur->term_s3[0][k] + cur->term_s3[1][k];
        tim->group_s4[g] = sum;
    }
    tim->valid_s4 = cur->valid_s3;
    tim->commit_s4 = cur->commit_s3;

    tim->sum_s5 = 0;
    for (int g = 0; g < lanes / 4; g++)
        tim->sum_s5 += cur->group_s4[g];
    tim->valid_s5 = cur->valid_s4;
    tim->commit_s5 = cur->commit_s4;

    /* gain words at edge 5, scaled terms at edge 6 */
    tim->term_p_s6 = lfe_fx_timing_scale(cur->sum_s5, cur->gain_p_s5, cur->shift_p_s5);
    tim->term_i_s6 = lfe_fx_timing_scale(cur->sum_s5, cur->gain_i_s5, cur->shift_i_s5);
    tim->valid_s6 = cur->valid_s5;
    tim->commit_s6 = cur->commit_s5;
}

static void enter_acquisition(lfe_fx_timing_t *tim)
{
    tim->state = LFE_FX_ST_T_ACQ;
    tim->dwell = 0;
    tim->unlock = 0;
    tim->grace = 0;
    tim->gap = 0;
    tim->return_entry = 0;
    tim->gate_clear = 1;
}

static void enter_holdover(lfe_fx_timing_t *tim, int left)
{
    tim->state = LFE_FX_ST_HOLDOVER;
    tim->remembered = left;
    tim->hold = 0;
    tim->gap = 0;
    tim->fade_start = 1;
}

/* one step at edge 7, from S_{n-1} in cur to S_n in tim */
static void sequencer(const lfe_fx_obs_t *w, const lfe_fx_timing_t *cur, uint32_t tdwell,
                      uint32_t fade_cfg, uint32_t hold_cfg, lfe_fx_timing_t *tim)
{
    int s = cur->state;
    int v = cur->valid_s6;
    int fade = w->lvl_fade != 0;
    int reacquire = w->csr_reacquire != 0;
    uint32_t dwell_limit = lfe_fx_field(tdwell, 0, 16);
    uint32_t unlock_limit = lfe_fx_field(tdwell, 16, 16);
    uint32_t hold_limit = lfe_fx_field(hold_cfg, 0, 24);
    int in_grace;

    tim->tap_init = 0;
    tim->gate_clear = 0;
    tim->fade_start = 0;
    tim->fade_end = 0;
    tim->hold_limit = 0;

    /* ENABLE and start-up */
    if (!w->csr_enable) {
        if (s != LFE_FX_ST_IDLE)
            tim->gate_clear = 1;
        tim->state = LFE_FX_ST_IDLE;
        tim->stale = 0;
        tim->return_entry = 0;
        tim->gap = 0;
        return;
    }
    if (s == LFE_FX_ST_IDLE) {
        tim->state = LFE_FX_ST_LEVEL;
        return;
    }
    if (s == LFE_FX_ST_LEVEL) {
        if (v && w->lvl_settled) {
            enter_acquisition(tim);
            tim->tap_init = 1;
        }
        return;
    }

    /* limit, REACQUIRE and fade end in HOLDOVER */
    if (s == LFE_FX_ST_HOLDOVER) {
        int entry = cur->return_entry;

        /* a holdover past HOLD restarts through IDLE, which drops the fade */
        if (cur->hold == hold_limit) {
            tim->stale = 0;
            tim->hold_limit = 1;
            tim->gate_clear = 1;
            tim->return_entry = 0;
            tim->gap = 0;
            tim->state = LFE_FX_ST_IDLE;
            return;
        }
        tim->hold = cur->hold < COUNT25_MAX ? cur->hold + 1 : COUNT25_MAX;
        if (reacquire) {
            tim->gate_clear = 1;
            entry = 1;
        }
        tim->return_entry = entry;
        if (v && !fade) {
            tim->fade_end = 1;
            if (entry) {
                enter_acquisition(tim);
            } else {
                tim->state = cur->remembered;
                tim->grace = lfe_fx_field(fade_cfg, 20, 12);
            }
        }
        return;
    }

    /* T_ACQ and T_TRACK */
    if (reacquire) {
        enter_acquisition(tim);
        return;
    }
    if (!v) {
        if (cur->gap == hold_limit) {
            tim->stale = 1;
            tim->hold_limit = 1;
            tim->return_entry = 1;
        }
        tim->gap = cur->gap < COUNT25_MAX ? cur->gap + 1 : COUNT25_MAX;
        return;
    }
    tim->gap = 0;
    in_grace = cur->grace != 0;
    if (in_grace)
        tim->grace = cur->grace - 1;
    if (fade) {
        enter_holdover(tim, s);
        return;
    }
    if (cur->return_entry) {
        enter_acquisition(tim);
        return;
    }

    /* lock counting, only in steps that keep the state */
    if (s == LFE_FX_ST_T_TRACK) {
        if (cur->locked || in_grace) {
            tim->unlock = 0;
        } else {
            uint32_t count = cur->unlock < COUNT16_MAX ? cur->unlock + 1 : COUNT16_MAX;

            if (count >= unlock_limit)
                enter_acquisition(tim);
            else
                tim->unlock = count;
        }
    } else if (!cur->locked) {
        tim->dwell = 0;
    } else {
        uint32_t count = cur->dwell < COUNT16_MAX ? cur->dwell + 1 : COUNT16_MAX;

        if (count >= dwell_limit)
            tim->state = LFE_FX_ST_T_TRACK;
        else
            tim->dwell = count;
    }
}

void lfe_fx_timing_clock(const lfe_fx_t *fx, const lfe_fx_obs_t *w, lfe_fx_state_t *next)
{
    const lfe_fx_timing_t *cur = &fx->cur.tim;
    lfe_fx_timing_t *tim = &next->tim;
    int log2_lanes = lfe_fx_log2_lanes(fx->lanes);
    uint32_t power_mask = (uint32_t)((UINT64_C(1) << (17 + log2_lanes)) - 1u);
    const uint32_t *shadow = w->csr_cfg;
    uint32_t gain[LFE_FX_TIM_GAINS];
    uint32_t tlock;
    uint32_t mode;
    uint32_t tdwell;
    uint32_t fade_cfg;
    uint32_t hold_cfg;
    int s = cur->state;

    detector(fx, w, cur, tim);

    /* active copies, gains at edge 5, TLOCK_CFG at edge 6, the rest at edge 7 */
    if (cur->commit_s4) {
        gain[LFE_FX_TIM_TKP_ACQ] = shadow[LFE_FX_CFG_TKP_ACQ];
        gain[LFE_FX_TIM_TKI_ACQ] = shadow[LFE_FX_CFG_TKI_ACQ];
        gain[LFE_FX_TIM_TKP_TRK] = shadow[LFE_FX_CFG_TKP_TRK];
        gain[LFE_FX_TIM_TKI_TRK] = shadow[LFE_FX_CFG_TKI_TRK];
    } else {
        memcpy(gain, cur->active.gain, sizeof(gain));
    }
    tlock = cur->commit_s5 ? shadow[LFE_FX_CFG_TLOCK] : cur->active.tlock;
    mode = cur->commit_s6 ? shadow[LFE_FX_CFG_MODE] : cur->active.mode;
    tdwell = cur->commit_s6 ? shadow[LFE_FX_CFG_TDWELL] : cur->active.tdwell;
    fade_cfg = cur->commit_s6 ? shadow[LFE_FX_CFG_FADE] : cur->active.fade;
    hold_cfg = cur->commit_s6 ? shadow[LFE_FX_CFG_HOLD] : cur->active.hold;
    memcpy(tim->active.gain, gain, sizeof(gain));
    tim->active.tlock = tlock;
    tim->active.mode = mode;
    tim->active.tdwell = tdwell;
    tim->active.fade = fade_cfg;
    tim->active.hold = hold_cfg;

    gain_words(fx, w, cur, gain, tim);

    /* lock averages at edge 6, with S_{n-2} */
    if (s == LFE_FX_ST_IDLE) {
        tim->avg_on = 0;
        tim->avg_mid = 0;
    } else if (s != LFE_FX_ST_HOLDOVER && w->lvl_pow_valid_s5) {
        int shift = (int)lfe_fx_field(tlock, 0, 4);
        tim->avg_on = lfe_fx_lock_average(cur->avg_on, w->lvl_pow_on_s5 & power_mask, shift);
        tim->avg_mid = lfe_fx_lock_average(cur->avg_mid, w->lvl_pow_mid_s5 & power_mask, shift);
    }

    /* lock flag at edge 7, ON and OFF from the copy loaded at edge 6 */
    tim->lock_gained = 0;
    tim->lock_lost = 0;
    if (s == LFE_FX_ST_IDLE) {
        tim->locked = 0;
    } else if (s != LFE_FX_ST_HOLDOVER) {
        tim->locked = lfe_fx_lock_compare(cur->avg_on, cur->avg_mid, cur->locked,
                                          cur->active.tlock);
        tim->lock_gained = tim->locked && !cur->locked;
        tim->lock_lost = !tim->locked && cur->locked;
    }

    /* loop filter at edge 7 */
    if (s == LFE_FX_ST_IDLE || s == LFE_FX_ST_LEVEL) {
        tim->code = cur->code;
        tim->phi = ((uint64_t)cur->code << LFE_FX_NU_FRAC) & PHI_MASK;
        tim->nu = 0;
    } else {
        int run = (s == LFE_FX_ST_T_ACQ || s == LFE_FX_ST_T_TRACK) && cur->valid_s6;
        int code = cur->code;
        uint64_t phi = cur->phi;
        int64_t nu = cur->nu;

        lfe_fx_timing_filter(max_step_of(mode), run, cur->term_p_s6, cur->term_i_s6, &code,
                             &phi, &nu);
        tim->code = code;
        tim->phi = phi;
        tim->nu = nu;
    }

    /* sequencer and gear at edge 7 */
    sequencer(w, cur, tdwell, fade_cfg, hold_cfg, tim);
    if (tim->state == LFE_FX_ST_T_TRACK && s != LFE_FX_ST_T_TRACK)
        tim->stale = 0;
    {
        int gear = (int)lfe_fx_field(mode, 8, 2);
        int tracking = tim->state == LFE_FX_ST_T_TRACK ||
                       (tim->state == LFE_FX_ST_HOLDOVER && tim->remembered == LFE_FX_ST_T_TRACK);

        tim->gear_trk = gear == LFE_FX_GEAR_FORCE_TRK ||
                        (gear != LFE_FX_GEAR_FORCE_ACQ && tracking);
    }
}

void lfe_fx_timing_observe(const lfe_fx_t *fx, lfe_fx_obs_t *w)
{
    const lfe_fx_timing_t *tim = &fx->cur.tim;

    w->tim_code = tim->code;
    w->tim_nu = (uint32_t)tim->nu;
    w->tim_locked = tim->locked;
    w->tim_gear_trk = tim->gear_trk;
    w->tim_lock_gained = tim->lock_gained;
    w->tim_lock_lost = tim->lock_lost;
    w->seq_state = tim->state;
    w->seq_hold = tim->state == LFE_FX_ST_HOLDOVER;
    w->seq_stale = tim->stale;
    w->seq_tap_init = tim->tap_init;
    w->seq_cma_run = tim->state == LFE_FX_ST_T_TRACK;
    w->seq_gate_clear = tim->gate_clear;
    w->seq_fade_start = tim->fade_start;
    w->seq_fade_end = tim->fade_end;
    w->seq_hold_limit = tim->hold_limit;
}
