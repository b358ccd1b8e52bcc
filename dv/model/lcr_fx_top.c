/* lcr_top: reset synchronizer, unit wiring and observation */
#include <stdlib.h>
#include <string.h>

#include "lcr_fx_int.h"

void lcr_fx_tables_init(void)
{
    static int ready;

    if (ready)
        return;
    lcr_fx_agc_tables_init();
    lcr_fx_nco_rot_tables_init();
    lcr_fx_pll_tables_init();
    lcr_fx_fll_tables_init();
    ready = 1;
}

/* AGC_TARGET and LOCK_CFG are the only reset values that depend on N. The unit resets
   copy the 32-lane table, so every copy of both registers is set here. */
static void reset_per_lanes(lcr_fx_state_t *st, int lanes)
{
    lcr_fx_cfg_t *copies[] = {
        &st->csr.shadow, &st->ing.active, &st->ing.s1.cfg, &st->agc.s2.cfg, &st->agc.s3.cfg,
        &st->nco.s4.cfg, &st->nco.s5.cfg, &st->fll.s6.cfg, &st->fll.s7.cfg, &st->pll.s6.cfg,
        &st->pll.s7.cfg, &st->dec.s6.cfg, &st->dec.s7.cfg,
    };
    uint32_t target = lcr_fx_agc_target_reset(lanes);
    uint32_t lock = lcr_fx_lock_cfg_reset(lanes);

    for (size_t c = 0; c < sizeof(copies) / sizeof(copies[0]); c++) {
        copies[c]->reg[LCR_FX_CFG_AGC_TARGET] = target;
        copies[c]->reg[LCR_FX_CFG_LOCK] = lock;
    }
}

static void reset_state(lcr_fx_state_t *st, int lanes)
{
    st->sync0 = 0;
    st->sync1 = 0;
    lcr_fx_ingress_reset(&st->ing);
    lcr_fx_agc_reset(&st->agc);
    lcr_fx_doppler_reset(&st->dop);
    lcr_fx_nco_rot_reset(&st->nco);
    lcr_fx_fll_reset(&st->fll);
    lcr_fx_pll_reset(&st->pll);
    lcr_fx_decide_reset(&st->dec);
    lcr_fx_csr_reset(&st->csr);
    reset_per_lanes(st, lanes);
}

static int log2_floor(int value)
{
    int result = 0;

    while ((1 << (result + 1)) <= value)
        result++;
    return result;
}

uint32_t lcr_fx_agc_target_reset(int lanes)
{
    return (uint32_t)(64 * (12 + log2_floor(lanes)));
}

/* SLIP_SH 3 + log2(32 / N) keeps the slip average at 256 symbols for every N */
uint32_t lcr_fx_lock_cfg_reset(int lanes)
{
    uint32_t slip_sh = (uint32_t)(3 + log2_floor(LCR_FX_MAX_LANES) - log2_floor(lanes));

    return (lcr_fx_cfg_reset[LCR_FX_CFG_LOCK] & ~0xF0u) | (slip_sh << 4);
}

lcr_fx_t *lcr_fx_new(int lanes)
{
    lcr_fx_t *fx;

    if (lanes < 8 || lanes > LCR_FX_MAX_LANES || (lanes & (lanes - 1)))
        return NULL;
    lcr_fx_tables_init();
    fx = (lcr_fx_t *)calloc(1, sizeof(*fx));
    if (!fx)
        return NULL;
    fx->lanes = lanes;
    reset_state(&fx->cur, fx->lanes);
    return fx;
}

void lcr_fx_free(lcr_fx_t *fx)
{
    free(fx);
}

int lcr_fx_lanes(const lcr_fx_t *fx)
{
    return fx->lanes;
}

void lcr_fx_set_inputs(lcr_fx_t *fx, const lcr_fx_in_t *in)
{
    fx->in = *in;
    if (!in->rst_n)
        reset_state(&fx->cur, fx->lanes);
}

static int in_reset(const lcr_fx_t *fx)
{
    return !fx->in.rst_n || !fx->cur.sync1;
}

void lcr_fx_eval(const lcr_fx_t *fx, lcr_fx_out_t *out)
{
    lcr_fx_apb_t apb;

    memset(out, 0, sizeof(*out));
    if (in_reset(fx))
        return;

    lcr_fx_decide_present(fx, out);
    lcr_fx_csr_decode(fx, &apb);
    out->prdata = apb.rdata;
    out->pready = apb.pready;
    out->pslverr = apb.pslverr;
    out->irq = (fx->cur.csr.int_status & fx->cur.csr.int_enable) != 0;
}

void lcr_fx_clock(lcr_fx_t *fx)
{
    lcr_fx_apb_t apb;

    if (!fx->in.rst_n) {
        reset_state(&fx->cur, fx->lanes);
        return;
    }

    /* the logic stays in reset through the second edge after rst_n rises */
    if (!fx->cur.sync1) {
        fx->cur.sync1 = fx->cur.sync0;
        fx->cur.sync0 = 1;
        return;
    }

    fx->next = fx->cur;
    lcr_fx_csr_decode(fx, &apb);
    lcr_fx_ingress_clock(fx, &fx->next);
    lcr_fx_agc_clock(fx, &fx->next);
    lcr_fx_doppler_clock(fx, &fx->next);
    lcr_fx_nco_rot_clock(fx, &fx->next);
    lcr_fx_fll_clock(fx, &fx->next);
    lcr_fx_pll_clock(fx, &fx->next);
    lcr_fx_decide_clock(fx, &fx->next);
    lcr_fx_csr_clock(fx, &apb, &fx->next);
    fx->cur = fx->next;
}

static void observe_slot(const lcr_fx_tag_t *tag, const int *i, const int *q, int lanes,
                         lcr_fx_slot_obs_t *slot)
{
    slot->valid = tag->valid;
    slot->first = tag->first;
    slot->gap = tag->gap;
    slot->commit = tag->commit;
    slot->blk = tag->blk;
    for (int k = 0; k < lanes; k++) {
        slot->i[k] = i[k];
        slot->q[k] = q[k];
    }
}

void lcr_fx_observe(const lcr_fx_t *fx, lcr_fx_obs_t *obs)
{
    const lcr_fx_state_t *st = &fx->cur;
    int lanes = fx->lanes;

    memset(obs, 0, sizeof(*obs));
    observe_slot(&st->ing.s1, st->ing.in_i, st->ing.in_q, lanes, &obs->ing_s1);
    obs->ing_running = st->ing.running;
    obs->ing_missing = st->ing.missing;
    obs->ing_blkcnt = st->ing.blkcnt;
    obs->ing_pps_capture = st->ing.pps_capture;
    obs->ing_pps_event = st->ing.pps_event;

    observe_slot(&st->agc.s3, st->agc.out_i, st->agc.out_q, lanes, &obs->agc_s3);
    obs->agc_settled = st->agc.settled;
    obs->agc_gain = st->agc.gain;

    obs->nco_phase = st->nco.phase;
    obs->nco_freq = st->nco.freq;
    observe_slot(&st->nco.s5, st->nco.out_i, st->nco.out_q, lanes, &obs->rot_s5);

    obs->pll_delta = (uint32_t)st->pll.delta[0];
    for (int k = 0; k < lanes; k++) {
        obs->pll_sens_s6[k] = st->pll.sens[k];
        obs->pll_power_s6[k] = st->pll.power[k];
        obs->pll_cross_s6[k] = st->pll.cross[k];
    }
    obs->pll_sens_sum_s7 = (int)st->pll.sens_sum;
    obs->pll_nu = (uint64_t)st->pll.nu & ((UINT64_C(1) << 48) - 1u);
    obs->pll_state = st->pll.state;
    obs->pll_gear_trk = st->pll.gear_trk;
    obs->pll_lock_clear = st->pll.lock_clear;

    obs->dec_locked = st->dec.locked;
    obs->dec_lock_gained = st->dec.lock_gained;
    obs->dec_lock_lost = st->dec.lock_lost;
    obs->dec_slip = st->dec.slip;
    obs->dec_slip_neg = st->dec.slip_neg;
    obs->dec_drop = st->dec.drop;
    obs->dec_overflow = st->dec.overflow;
    obs->obuf_count = st->dec.obuf_count;
    obs->in_reset = in_reset(fx);
    obs->csr_commit_req = st->csr.commit_request;
    obs->csr_reacquire = st->csr.reacquire;
    obs->csr_ovf_clear = st->csr.ovf_clear;
    obs->obuf_shown = st->dec.shown;

    obs->dop_f_eph = lcr_fx_doppler_f_eph(&st->dop);
    obs->dop_applied = st->dop.applied;
    obs->dop_late = st->dop.late;
    obs->dop_count = st->dop.count;
    obs->dop_full = st->dop.count == LCR_FX_DQ_DEPTH;
    obs->dop_empty = st->dop.count == 0;
    obs->fll_f_fll = (uint32_t)st->fll.f_fll;
    obs->fll_handoff_req = st->fll.handoff_req;
    obs->fll_handoff_step = (uint32_t)st->fll.handoff_step;
    obs->fll_estimate = (uint32_t)st->fll.estimate;
    obs->fll_update = st->fll.update;
    obs->pll_handoff_ack = lcr_fx_pll_handoff_ack(st);
    obs->pll_hold = st->pll.state == LCR_FX_ST_HOLDOVER;
    obs->pll_stale = st->pll.stale;
    obs->pll_agc_restart = st->pll.agc_restart;
    obs->pll_fll_restart = st->pll.fll_restart;
    obs->agc_fade = st->agc.fade;
    obs->agc_fade_start = st->agc.fade_start;
    obs->agc_fade_end = st->agc.fade_end;
}

uint32_t lcr_fx_obs_scalar(const lcr_fx_obs_t *obs, int id)
{
    switch (id) {
    case LCR_FX_ING_VALID_S1: return (uint32_t)obs->ing_s1.valid;
    case LCR_FX_ING_FIRST_S1: return (uint32_t)obs->ing_s1.first;
    case LCR_FX_ING_GAP_S1: return (uint32_t)obs->ing_s1.gap;
    case LCR_FX_ING_COMMIT_S1: return (uint32_t)obs->ing_s1.commit;
    case LCR_FX_ING_BLK_S1_LO: return (uint32_t)obs->ing_s1.blk;
    case LCR_FX_ING_BLK_S1_HI: return (uint32_t)(obs->ing_s1.blk >> 32);
    case LCR_FX_ING_RUNNING: return (uint32_t)obs->ing_running;
    case LCR_FX_ING_MISSING: return (uint32_t)obs->ing_missing;
    case LCR_FX_ING_BLKCNT_LO: return (uint32_t)obs->ing_blkcnt;
    case LCR_FX_ING_BLKCNT_HI: return (uint32_t)(obs->ing_blkcnt >> 32);
    case LCR_FX_ING_PPS_CAPTURE_LO: return (uint32_t)obs->ing_pps_capture;
    case LCR_FX_ING_PPS_CAPTURE_HI: return (uint32_t)(obs->ing_pps_capture >> 32);
    case LCR_FX_ING_PPS_EVENT: return (uint32_t)obs->ing_pps_event;
    case LCR_FX_AGC_VALID_S3: return (uint32_t)obs->agc_s3.valid;
    case LCR_FX_AGC_FIRST_S3: return (uint32_t)obs->agc_s3.first;
    case LCR_FX_AGC_GAP_S3: return (uint32_t)obs->agc_s3.gap;
    case LCR_FX_AGC_COMMIT_S3: return (uint32_t)obs->agc_s3.commit;
    case LCR_FX_AGC_BLK_S3_LO: return (uint32_t)obs->agc_s3.blk;
    case LCR_FX_AGC_BLK_S3_HI: return (uint32_t)(obs->agc_s3.blk >> 32);
    case LCR_FX_AGC_SETTLED: return (uint32_t)obs->agc_settled;
    case LCR_FX_AGC_GAIN: return (uint32_t)obs->agc_gain & 0xFFFFu;
    case LCR_FX_NCO_PHASE: return obs->nco_phase;
    case LCR_FX_NCO_FREQ: return obs->nco_freq;
    case LCR_FX_ROT_VALID_S5: return (uint32_t)obs->rot_s5.valid;
    case LCR_FX_ROT_FIRST_S5: return (uint32_t)obs->rot_s5.first;
    case LCR_FX_ROT_GAP_S5: return (uint32_t)obs->rot_s5.gap;
    case LCR_FX_ROT_COMMIT_S5: return (uint32_t)obs->rot_s5.commit;
    case LCR_FX_ROT_BLK_S5_LO: return (uint32_t)obs->rot_s5.blk;
    case LCR_FX_ROT_BLK_S5_HI: return (uint32_t)(obs->rot_s5.blk >> 32);
    case LCR_FX_PLL_DELTA: return obs->pll_delta;
    case LCR_FX_PLL_NU_LO: return (uint32_t)obs->pll_nu;
    case LCR_FX_PLL_NU_HI: return (uint32_t)(obs->pll_nu >> 32);
    case LCR_FX_PLL_STATE: return (uint32_t)obs->pll_state;
    case LCR_FX_PLL_GEAR_TRK: return (uint32_t)obs->pll_gear_trk;
    case LCR_FX_PLL_LOCK_CLEAR: return (uint32_t)obs->pll_lock_clear;
    case LCR_FX_DEC_LOCKED: return (uint32_t)obs->dec_locked;
    case LCR_FX_DEC_LOCK_GAINED: return (uint32_t)obs->dec_lock_gained;
    case LCR_FX_DEC_LOCK_LOST: return (uint32_t)obs->dec_lock_lost;
    case LCR_FX_DEC_SLIP: return (uint32_t)obs->dec_slip;
    case LCR_FX_DEC_SLIP_NEG: return (uint32_t)obs->dec_slip_neg;
    case LCR_FX_DEC_DROP: return (uint32_t)obs->dec_drop;
    case LCR_FX_DEC_OVERFLOW: return (uint32_t)obs->dec_overflow;
    case LCR_FX_OBUF_COUNT: return (uint32_t)obs->obuf_count;
    case LCR_FX_IN_RESET: return (uint32_t)obs->in_reset;
    case LCR_FX_CSR_COMMIT_REQ: return (uint32_t)obs->csr_commit_req;
    case LCR_FX_CSR_REACQUIRE: return (uint32_t)obs->csr_reacquire;
    case LCR_FX_CSR_OVF_CLEAR: return (uint32_t)obs->csr_ovf_clear;
    case LCR_FX_OBUF_SHOWN: return (uint32_t)obs->obuf_shown;
    case LCR_FX_DOP_F_EPH: return obs->dop_f_eph;
    case LCR_FX_DOP_APPLIED: return (uint32_t)obs->dop_applied;
    case LCR_FX_DOP_LATE: return (uint32_t)obs->dop_late;
    case LCR_FX_DOP_COUNT: return (uint32_t)obs->dop_count;
    case LCR_FX_DOP_FULL: return (uint32_t)obs->dop_full;
    case LCR_FX_DOP_EMPTY: return (uint32_t)obs->dop_empty;
    case LCR_FX_FLL_F_FLL: return obs->fll_f_fll;
    case LCR_FX_FLL_HANDOFF_REQ: return (uint32_t)obs->fll_handoff_req;
    case LCR_FX_FLL_HANDOFF_STEP: return obs->fll_handoff_step;
    case LCR_FX_FLL_ESTIMATE: return obs->fll_estimate;
    case LCR_FX_FLL_UPDATE: return (uint32_t)obs->fll_update;
    case LCR_FX_PLL_HANDOFF_ACK: return (uint32_t)obs->pll_handoff_ack;
    case LCR_FX_PLL_HOLD: return (uint32_t)obs->pll_hold;
    case LCR_FX_PLL_STALE: return (uint32_t)obs->pll_stale;
    case LCR_FX_PLL_AGC_RESTART: return (uint32_t)obs->pll_agc_restart;
    case LCR_FX_PLL_FLL_RESTART: return (uint32_t)obs->pll_fll_restart;
    case LCR_FX_AGC_FADE: return (uint32_t)obs->agc_fade;
    case LCR_FX_AGC_FADE_START: return (uint32_t)obs->agc_fade_start;
    case LCR_FX_AGC_FADE_END: return (uint32_t)obs->agc_fade_end;
    case LCR_FX_PLL_SENS_SUM_S7: return (uint32_t)obs->pll_sens_sum_s7;
    default: return 0;
    }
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

void lcr_fx_pack_tdata(int lanes, const lcr_fx_out_t *out, uint32_t *words)
{
    memset(words, 0, (size_t)((10 * lanes + 31) / 32) * sizeof(uint32_t));
    for (int h = 0; h < out->beats; h++) {
        int base = h * 5 * lanes;
        for (int k = 0; k < lanes; k++) {
            set_bits(words, base + k, 1, out->bit[h][k]);
            set_bits(words, base + lanes + 4 * k, 4, out->soft[h][k]);
        }
    }
}

void lcr_fx_pack_tuser(int lanes, const lcr_fx_out_t *out, uint32_t *words)
{
    memset(words, 0, (size_t)((2 * (lanes + 8) + 31) / 32) * sizeof(uint32_t));
    for (int h = 0; h < out->beats; h++) {
        int base = h * (lanes + 8);
        for (int k = 0; k < lanes; k++)
            set_bits(words, base + k, 1, out->erased[h][k]);
        set_bits(words, base + lanes, 8, out->status[h]);
    }
}

void lcr_fx_pack_slot(int lanes, int sample_bits, const lcr_fx_slot_obs_t *slot,
                      uint32_t *words)
{
    uint32_t mask = (1u << sample_bits) - 1u;

    memset(words, 0, (size_t)((2 * sample_bits * lanes + 31) / 32) * sizeof(uint32_t));
    for (int k = 0; k < lanes; k++) {
        int base = 2 * sample_bits * k;
        set_bits(words, base, sample_bits, (uint32_t)slot->i[k] & mask);
        set_bits(words, base + sample_bits, sample_bits, (uint32_t)slot->q[k] & mask);
    }
}

void lcr_fx_pack_lanes(int lanes, int width, const int *values, uint32_t *words)
{
    uint32_t mask = (1u << width) - 1u;

    memset(words, 0, (size_t)((width * lanes + 31) / 32) * sizeof(uint32_t));
    for (int k = 0; k < lanes; k++)
        set_bits(words, width * k, width, (uint32_t)values[k] & mask);
}

void lcr_fx_unpack_tdata(int lanes, const uint32_t *words, lcr_fx_in_t *in)
{
    for (int k = 0; k < lanes; k++) {
        in->in_i[k] = (int8_t)(uint8_t)get_bits(words, 16 * k, 8);
        in->in_q[k] = (int8_t)(uint8_t)get_bits(words, 16 * k + 8, 8);
    }
}
