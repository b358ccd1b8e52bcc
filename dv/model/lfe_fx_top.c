/* lfe_top: reset synchronizer, unit wiring and observation */
#include <stdlib.h>
#include <string.h>

#include "lfe_fx_int.h"

static void reset_state(lfe_fx_state_t *st)
{
    st->sync0 = 0;
    st->sync1 = 0;
    lfe_fx_ingress_reset(&st->ing);
    lfe_fx_level_reset(&st->lvl);
    lfe_fx_timing_reset(&st->tim);
    lfe_fx_pol_reset(&st->pol);
    lfe_fx_cma_reset(&st->cma);
    lfe_fx_egress_reset(&st->egr);
    lfe_fx_csr_reset(&st->csr);
}

int lfe_fx_clip_width(int lanes)
{
    int width = 0;

    while ((1 << width) < 2 * lanes)
        width++;
    return width + 1;
}

lfe_fx_t *lfe_fx_new(int lanes)
{
    lfe_fx_t *fx;

    if (lanes != 4 && lanes != 8 && lanes != 16 && lanes != 32)
        return NULL;
    fx = (lfe_fx_t *)calloc(1, sizeof(*fx));
    if (!fx)
        return NULL;
    fx->lanes = lanes;
    reset_state(&fx->cur);
    return fx;
}

void lfe_fx_free(lfe_fx_t *fx)
{
    free(fx);
}

int lfe_fx_lanes(const lfe_fx_t *fx)
{
    return fx->lanes;
}

void lfe_fx_set_inputs(lfe_fx_t *fx, const lfe_fx_in_t *in)
{
    fx->in = *in;
    if (!in->rst_n)
        reset_state(&fx->cur);
}

static int in_reset(const lfe_fx_t *fx)
{
    return !fx->in.rst_n || !fx->cur.sync1;
}

void lfe_fx_observe(const lfe_fx_t *fx, lfe_fx_obs_t *obs)
{
    memset(obs, 0, sizeof(*obs));
    obs->in_reset = in_reset(fx);
    lfe_fx_ingress_observe(fx, obs);
    lfe_fx_level_observe(fx, obs);
    lfe_fx_timing_observe(fx, obs);
    lfe_fx_pol_observe(fx, obs);
    lfe_fx_cma_observe(fx, obs);
    lfe_fx_csr_observe(fx, obs);
}

void lfe_fx_eval(const lfe_fx_t *fx, lfe_fx_out_t *out)
{
    lfe_fx_obs_t w;
    lfe_fx_apb_t apb;

    memset(out, 0, sizeof(*out));
    if (in_reset(fx))
        return;

    lfe_fx_observe(fx, &w);
    lfe_fx_egress_present(fx, out);
    out->phase_code = w.tim_code & 0x7F;
    lfe_fx_csr_decode(fx, &w, &apb);
    out->prdata = apb.rdata;
    out->pready = apb.pready;
    out->pslverr = apb.pslverr;
    out->irq = (fx->cur.csr.int_status & fx->cur.csr.int_enable) != 0;
}

void lfe_fx_clock(lfe_fx_t *fx)
{
    lfe_fx_obs_t w;
    lfe_fx_apb_t apb;

    if (!fx->in.rst_n) {
        reset_state(&fx->cur);
        return;
    }

    /* the logic stays in reset through the second edge after rst_n rises */
    if (!fx->cur.sync1) {
        fx->cur.sync1 = fx->cur.sync0;
        fx->cur.sync0 = 1;
        return;
    }

    lfe_fx_observe(fx, &w);
    lfe_fx_csr_decode(fx, &w, &apb);
    fx->next = fx->cur;
    lfe_fx_ingress_clock(fx, &w, &fx->next);
    lfe_fx_level_clock(fx, &w, &fx->next);
    lfe_fx_timing_clock(fx, &w, &fx->next);
    lfe_fx_pol_clock(fx, &w, &fx->next);
    lfe_fx_cma_clock(fx, &w, &fx->next);
    lfe_fx_egress_clock(fx, &w, &fx->next);
    lfe_fx_csr_clock(fx, &w, &apb, &fx->next);
    fx->cur = fx->next;
}

/* observation table */
typedef struct {
    const char *name;
    int width;          /* 0 for CLIP_W, -1 for 4 CLIP_W */
} obs_info_t;

static const obs_info_t obs_info[LFE_FX_OBS_COUNT] = {
    {"in_reset", 1},
    {"ing_valid_s2", 1},
    {"ing_prev_valid_s2", 1},
    {"ing_touch_s2", 1},
    {"ing_commit_s2", 1},
    {"ing_running", 1},
    {"ing_missing", 1},
    {"ing_clip_count", -1},
    {"ing_dc", 32},
    {"lvl_settled", 1},
    {"lvl_fade", 1},
    {"lvl_log", 12},
    {"lvl_norm_mant", 10},
    {"lvl_norm_exp", 4},
    {"lvl_tap0", 12},
    {"lvl_y_gt_x", 1},
    {"lvl_pow_valid_s5", 1},
    {"lvl_pow_on_s5", 32},
    {"lvl_pow_mid_s5", 32},
    {"tim_code", 7},
    {"tim_nu", 32},
    {"tim_locked", 1},
    {"tim_gear_trk", 1},
    {"tim_lock_gained", 1},
    {"tim_lock_lost", 1},
    {"seq_state", 3},
    {"seq_hold", 1},
    {"seq_stale", 1},
    {"seq_tap_init", 1},
    {"seq_cma_run", 1},
    {"seq_gate_clear", 1},
    {"seq_fade_start", 1},
    {"seq_fade_end", 1},
    {"seq_hold_limit", 1},
    {"pol_valid_s5", 1},
    {"pol_prev_valid_s5", 1},
    {"pol_touch_s5", 1},
    {"pol_sat_x", 0},
    {"pol_sat_y", 0},
    {"cma_taps[23:0]", 24},
    {"cma_taps[47:24]", 24},
    {"cma_taps[71:48]", 24},
    {"cma_taps[95:72]", 24},
    {"cma_mode", 2},
    {"cma_converged", 1},
    {"cma_converged_rise", 1},
    {"cma_gate_open", 1},
    {"cma_singular", 1},
    {"csr_enable", 1},
    {"csr_commit_req", 1},
    {"csr_reacquire", 1},
    {"csr_mode_cfg", 32},
    {"csr_tkp_acq", 32},
    {"csr_tki_acq", 32},
    {"csr_tkp_trk", 32},
    {"csr_tki_trk", 32},
    {"csr_tlock_cfg", 32},
    {"csr_tdwell", 32},
    {"csr_level_cfg", 32},
    {"csr_fade_cfg", 32},
    {"csr_hold_cfg", 32},
    {"csr_deskew", 32},
    {"csr_dc_cfg", 32},
    {"csr_cma_cfg", 32},
    {"csr_conv_cfg", 32},
    {"csr_sing_cfg", 32},
    {"csr_taps[23:0]", 24},
    {"csr_taps[47:24]", 24},
    {"csr_taps[71:48]", 24},
    {"csr_taps[95:72]", 24},
};

const char *lfe_fx_obs_name(int id)
{
    return id >= 0 && id < LFE_FX_OBS_COUNT ? obs_info[id].name : NULL;
}

int lfe_fx_obs_width(int lanes, int id)
{
    if (id < 0 || id >= LFE_FX_OBS_COUNT)
        return 0;
    if (obs_info[id].width == 0)
        return lfe_fx_clip_width(lanes);
    if (obs_info[id].width < 0)
        return 4 * lfe_fx_clip_width(lanes);
    return obs_info[id].width;
}

static uint32_t low_bits(int64_t value, int width)
{
    return width >= 32 ? (uint32_t)value : (uint32_t)value & ((1u << width) - 1u);
}

uint32_t lfe_fx_obs_scalar(const lfe_fx_obs_t *obs, int lanes, int id)
{
    int clip_width = lfe_fx_clip_width(lanes);
    uint32_t packed = 0;
    int64_t value;

    switch (id) {
    case LFE_FX_IN_RESET: value = obs->in_reset; break;
    case LFE_FX_ING_VALID_S2: value = obs->ing_valid_s2; break;
    case LFE_FX_ING_PREV_VALID_S2: value = obs->ing_prev_valid_s2; break;
    case LFE_FX_ING_TOUCH_S2: value = obs->ing_touch_s2; break;
    case LFE_FX_ING_COMMIT_S2: value = obs->ing_commit_s2; break;
    case LFE_FX_ING_RUNNING: value = obs->ing_running; break;
    case LFE_FX_ING_MISSING: value = obs->ing_missing; break;
    case LFE_FX_ING_CLIP_COUNT:
        for (int c = 0; c < LFE_FX_CONV; c++)
            packed |= low_bits(obs->ing_clip_count[c], clip_width) << (clip_width * c);
        return packed;
    case LFE_FX_ING_DC:
        for (int c = 0; c < LFE_FX_CONV; c++)
            packed |= low_bits(obs->ing_dc[c], 8) << (8 * c);
        return packed;
    case LFE_FX_LVL_SETTLED: value = obs->lvl_settled; break;
    case LFE_FX_LVL_FADE: value = obs->lvl_fade; break;
    case LFE_FX_LVL_LOG: value = obs->lvl_log; break;
    case LFE_FX_LVL_NORM_MANT: value = obs->lvl_norm_mant; break;
    case LFE_FX_LVL_NORM_EXP: value = obs->lvl_norm_exp; break;
    case LFE_FX_LVL_TAP0: value = obs->lvl_tap0; break;
    case LFE_FX_LVL_Y_GT_X: value = obs->lvl_y_gt_x; break;
    case LFE_FX_LVL_POW_VALID_S5: value = obs->lvl_pow_valid_s5; break;
    case LFE_FX_LVL_POW_ON_S5: value = obs->lvl_pow_on_s5; break;
    case LFE_FX_LVL_POW_MID_S5: value = obs->lvl_pow_mid_s5; break;
    case LFE_FX_TIM_CODE: value = obs->tim_code; break;
    case LFE_FX_TIM_NU: value = obs->tim_nu; break;
    case LFE_FX_TIM_LOCKED: value = obs->tim_locked; break;
    case LFE_FX_TIM_GEAR_TRK: value = obs->tim_gear_trk; break;
    case LFE_FX_TIM_LOCK_GAINED: value = obs->tim_lock_gained; break;
    case LFE_FX_TIM_LOCK_LOST: value = obs->tim_lock_lost; break;
    case LFE_FX_SEQ_STATE: value = obs->seq_state; break;
    case LFE_FX_SEQ_HOLD: value = obs->seq_hold; break;
    case LFE_FX_SEQ_STALE: value = obs->seq_stale; break;
    case LFE_FX_SEQ_TAP_INIT: value = obs->seq_tap_init; break;
    case LFE_FX_SEQ_CMA_RUN: value = obs->seq_cma_run; break;
    case LFE_FX_SEQ_GATE_CLEAR: value = obs->seq_gate_clear; break;
    case LFE_FX_SEQ_FADE_START: value = obs->seq_fade_start; break;
    case LFE_FX_SEQ_FADE_END: value = obs->seq_fade_end; break;
    case LFE_FX_SEQ_HOLD_LIMIT: value = obs->seq_hold_limit; break;
    case LFE_FX_POL_VALID_S5: value = obs->pol_valid_s5; break;
    case LFE_FX_POL_PREV_VALID_S5: value = obs->pol_prev_valid_s5; break;
    case LFE_FX_POL_TOUCH_S5: value = obs->pol_touch_s5; break;
    case LFE_FX_POL_SAT_X: value = obs->pol_sat_x; break;
    case LFE_FX_POL_SAT_Y: value = obs->pol_sat_y; break;
    case LFE_FX_CMA_TAP_A:
    case LFE_FX_CMA_TAP_B:
    case LFE_FX_CMA_TAP_C:
    case LFE_FX_CMA_TAP_D: value = obs->cma_taps[id - LFE_FX_CMA_TAP_A]; break;
    case LFE_FX_CMA_MODE: value = obs->cma_mode; break;
    case LFE_FX_CMA_CONVERGED: value = obs->cma_converged; break;
    case LFE_FX_CMA_CONVERGED_RISE: value = obs->cma_converged_rise; break;
    case LFE_FX_CMA_GATE_OPEN: value = obs->cma_gate_open; break;
    case LFE_FX_CMA_SINGULAR: value = obs->cma_singular; break;
    case LFE_FX_CSR_ENABLE: value = obs->csr_enable; break;
    case LFE_FX_CSR_COMMIT_REQ: value = obs->csr_commit_req; break;
    case LFE_FX_CSR_REACQUIRE: value = obs->csr_reacquire; break;
    case LFE_FX_CSR_TAP_A:
    case LFE_FX_CSR_TAP_B:
    case LFE_FX_CSR_TAP_C:
    case LFE_FX_CSR_TAP_D: value = obs->csr_taps[id - LFE_FX_CSR_TAP_A]; break;
    default:
        if (id >= LFE_FX_CSR_MODE_CFG && id <= LFE_FX_CSR_SING_CFG) {
            value = obs->csr_cfg[id - LFE_FX_CSR_MODE_CFG];
            break;
        }
        return 0;
    }
    return low_bits(value, lfe_fx_obs_width(lanes, id));
}

/* bit packing */
static void set_bits(uint32_t *words, int lsb, int width, uint32_t value)
{
    for (int b = 0; b < width; b++)
        if ((value >> b) & 1u)
            words[(lsb + b) / 32] |= 1u << ((lsb + b) % 32);
}

static uint32_t get_bits(const uint32_t *words, int lsb, int width)
{
    uint32_t value = 0;

    for (int b = 0; b < width; b++)
        value |= ((words[(lsb + b) / 32] >> ((lsb + b) % 32)) & 1u) << b;
    return value;
}

void lfe_fx_pack_beat(int lanes, const int8_t smp[LFE_FX_CONV][LFE_FX_MAX_SAMPLES],
                      uint32_t *words)
{
    memset(words, 0, (size_t)(2 * lanes) * sizeof(uint32_t));
    for (int c = 0; c < LFE_FX_CONV; c++)
        for (int m = 0; m < 2 * lanes; m++)
            set_bits(words, 16 * lanes * c + 8 * m, 8, (uint8_t)smp[c][m]);
}

void lfe_fx_unpack_beat(int lanes, const uint32_t *words,
                        int8_t smp[LFE_FX_CONV][LFE_FX_MAX_SAMPLES])
{
    for (int c = 0; c < LFE_FX_CONV; c++)
        for (int m = 0; m < 2 * lanes; m++)
            smp[c][m] = (int8_t)(uint8_t)get_bits(words, 16 * lanes * c + 8 * m, 8);
}

void lfe_fx_pack_lanes(int lanes, const lfe_fx_lanes_t *pol, uint32_t *words)
{
    memset(words, 0, (size_t)((16 * lanes + 31) / 32) * sizeof(uint32_t));
    for (int k = 0; k < lanes; k++) {
        set_bits(words, 16 * k, 8, (uint8_t)pol->i[k]);
        set_bits(words, 16 * k + 8, 8, (uint8_t)pol->q[k]);
    }
}

int lfe_fx_obs_vector(const lfe_fx_obs_t *obs, int lanes, int id, uint32_t *words)
{
    switch (id) {
    case LFE_FX_VEC_ING_SMP_S2:
        lfe_fx_pack_beat(lanes, obs->ing_smp_s2, words);
        return 64 * lanes;
    case LFE_FX_VEC_POL_ZX_S5:
        lfe_fx_pack_lanes(lanes, &obs->pol_zx_s5, words);
        return 16 * lanes;
    case LFE_FX_VEC_POL_ZY_S5:
        lfe_fx_pack_lanes(lanes, &obs->pol_zy_s5, words);
        return 16 * lanes;
    default:
        return 0;
    }
}
