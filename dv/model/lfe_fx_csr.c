/* lfe_csr: APB registers, commit, counters, interrupts and snapshots */
#include <string.h>

#include "lfe_fx_int.h"

const uint32_t lfe_fx_cfg_reset[LFE_FX_CFG_COUNT] = {
    0x00000024u, 0x000D0EB5u, 0x00140A75u, 0x00100EB5u, 0x001A0A75u,
    0x0003040Du, 0x04000200u, 0x00401084u, 0x10081555u, 0x00010000u,
    0x00000000u, 0x0000010Au, 0x000850A7u, 0x1020C090u, 0x00100040u,
};

const uint32_t lfe_fx_cfg_mask[LFE_FX_CFG_COUNT] = {
    0x00000337u, 0x001F0FFFu, 0x001F0FFFu, 0x001F0FFFu, 0x001F0FFFu,
    0x00FFFF0Fu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu, 0x00FFFFFFu,
    0x00007777u, 0x0000010Fu, 0x000FFFFFu, 0xFFFFFFFFu, 0xFFFF00FFu,
};

void lfe_fx_csr_reset(lfe_fx_csr_t *csr)
{
    memset(csr, 0, sizeof(*csr));
    memcpy(csr->shadow, lfe_fx_cfg_reset, sizeof(csr->shadow));
}

static int shadow_index(uint32_t addr)
{
    if (addr >= LFE_FX_REG_MODE_CFG && addr <= LFE_FX_REG_SING_CFG)
        return (int)((addr - LFE_FX_REG_MODE_CFG) >> 2);
    return -1;
}

static int tap_index(uint32_t addr)
{
    if (addr >= LFE_FX_REG_TAP_A && addr <= LFE_FX_REG_TAP_D)
        return (int)((addr - LFE_FX_REG_TAP_A) >> 2);
    return -1;
}

static int counter_index(uint32_t addr)
{
    if (addr >= LFE_FX_REG_CNT_MISSING && addr <= LFE_FX_REG_CNT_SAT_Y)
        return (int)((addr - LFE_FX_REG_CNT_MISSING) >> 2);
    return -1;
}

static int snap_tap_index(uint32_t addr)
{
    if (addr >= LFE_FX_REG_SNAP_TAP_A && addr <= LFE_FX_REG_SNAP_TAP_D)
        return (int)((addr - LFE_FX_REG_SNAP_TAP_A) >> 2);
    return -1;
}

static int is_read_only(uint32_t addr)
{
    switch (addr) {
    case LFE_FX_REG_ID:
    case LFE_FX_REG_STATUS:
    case LFE_FX_REG_SNAP_CODE:
    case LFE_FX_REG_SNAP_NU:
    case LFE_FX_REG_OBS_LEVEL:
    case LFE_FX_REG_OBS_DC:
    case LFE_FX_REG_OBS_CODE:
        return 1;
    default:
        return counter_index(addr) >= 0 || snap_tap_index(addr) >= 0;
    }
}

static int is_mapped(uint32_t addr)
{
    switch (addr) {
    case LFE_FX_REG_CTRL:
    case LFE_FX_REG_CMD:
    case LFE_FX_REG_INT_STATUS:
    case LFE_FX_REG_INT_ENABLE:
        return 1;
    default:
        return is_read_only(addr) || shadow_index(addr) >= 0 || tap_index(addr) >= 0;
    }
}

/* writes that wait for a commit in flight */
static int is_held_target(uint32_t addr)
{
    return shadow_index(addr) >= 0 || tap_index(addr) >= 0 || addr == LFE_FX_REG_CMD;
}

/* MODE 3 is taken as FROZEN here too, as the CMA unit does */
static int shadow_frozen(const lfe_fx_csr_t *csr)
{
    return lfe_fx_field(csr->shadow[LFE_FX_CFG_MODE], 0, 2) >= LFE_FX_MODE_FROZEN;
}

uint32_t lfe_fx_status_word(const lfe_fx_t *fx, const lfe_fx_obs_t *w)
{
    uint32_t v = (uint32_t)w->seq_state & 7u;

    v |= (uint32_t)(w->tim_locked != 0) << 3;
    v |= (uint32_t)(w->cma_converged != 0) << 4;
    v |= (uint32_t)(w->cma_gate_open != 0) << 5;
    v |= (uint32_t)(w->lvl_settled != 0) << 6;
    v |= (uint32_t)(w->lvl_fade != 0) << 7;
    v |= (uint32_t)(fx->cur.csr.busy_count > 0) << 8;
    v |= ((uint32_t)w->cma_mode & 3u) << 9;
    v |= (uint32_t)(w->tim_gear_trk != 0) << 11;
    v |= (uint32_t)(w->ing_running != 0) << 12;
    v |= (uint32_t)(w->seq_stale != 0) << 13;
    return v;
}

static uint32_t obs_dc(const lfe_fx_obs_t *w)
{
    uint32_t v = 0;

    for (int c = 0; c < LFE_FX_CONV; c++)
        v |= ((uint32_t)w->ing_dc[c] & 0xFFu) << (8 * c);
    return v;
}

static uint32_t read_value(const lfe_fx_t *fx, const lfe_fx_obs_t *w, uint32_t addr)
{
    const lfe_fx_csr_t *csr = &fx->cur.csr;
    int index;

    switch (addr) {
    case LFE_FX_REG_ID:
        return LFE_FX_ID_VALUE;
    case LFE_FX_REG_CTRL:
        return (uint32_t)csr->enable;
    case LFE_FX_REG_STATUS:
        return lfe_fx_status_word(fx, w);
    case LFE_FX_REG_INT_STATUS:
        return csr->int_status;
    case LFE_FX_REG_INT_ENABLE:
        return csr->int_enable;
    case LFE_FX_REG_SNAP_CODE:
        return csr->snap_code;
    case LFE_FX_REG_SNAP_NU:
        return csr->snap_nu;
    case LFE_FX_REG_OBS_LEVEL:
        return (uint32_t)w->lvl_log & 0xFFFu;
    case LFE_FX_REG_OBS_DC:
        return obs_dc(w);
    case LFE_FX_REG_OBS_CODE:
        return (uint32_t)w->tim_code & 0x7Fu;
    default:
        break;
    }
    if ((index = shadow_index(addr)) >= 0)
        return csr->shadow[index];
    if ((index = tap_index(addr)) >= 0)
        return lfe_fx_tap_to_reg(csr->taps[index]);
    if ((index = counter_index(addr)) >= 0)
        return csr->counter[index];
    if ((index = snap_tap_index(addr)) >= 0)
        return lfe_fx_tap_to_reg(csr->snap_taps[index]);
    return 0;
}

void lfe_fx_csr_decode(const lfe_fx_t *fx, const lfe_fx_obs_t *w, lfe_fx_apb_t *apb)
{
    const lfe_fx_in_t *in = &fx->in;
    const lfe_fx_csr_t *csr = &fx->cur.csr;
    int held;

    memset(apb, 0, sizeof(*apb));
    apb->access = in->psel && in->penable;
    apb->write = in->pwrite != 0;
    apb->addr = in->paddr & 0xFFCu;
    apb->wdata = in->pwdata;
    for (int b = 0; b < 4; b++)
        if ((in->pstrb >> b) & 1u)
            apb->wmask |= 0xFFu << (8 * b);

    /* a held write lowers pready in its access phase only */
    held = apb->access && in->pwrite && csr->busy_count > 0 && is_held_target(apb->addr);
    apb->pready = csr->ready && !held;
    apb->complete = apb->access && apb->pready;

    if (apb->complete) {
        int refused = !is_mapped(apb->addr) ||
                      (apb->write && is_read_only(apb->addr)) ||
                      (apb->write && tap_index(apb->addr) >= 0 && !shadow_frozen(csr));
        apb->pslverr = refused;
    }
    if (apb->access && !apb->write && is_mapped(apb->addr) && apb->addr != LFE_FX_REG_CMD)
        apb->rdata = read_value(fx, w, apb->addr);
}

static uint32_t merge(uint32_t old, const lfe_fx_apb_t *apb, uint32_t mask)
{
    return ((old & ~apb->wmask) | (apb->wdata & apb->wmask)) & mask;
}

static uint32_t count_up(uint32_t count, uint32_t increment)
{
    uint64_t sum = (uint64_t)count + increment;

    return sum > 0xFFFFFFFFu ? 0xFFFFFFFFu : (uint32_t)sum;
}

void lfe_fx_csr_clock(const lfe_fx_t *fx, const lfe_fx_obs_t *w, const lfe_fx_apb_t *apb,
                      lfe_fx_state_t *next)
{
    const lfe_fx_csr_t *cur = &fx->cur.csr;
    lfe_fx_csr_t *csr = &next->csr;
    int clip_width = lfe_fx_clip_width(fx->lanes);
    uint32_t clip_mask = (1u << clip_width) - 1u;
    uint32_t increment[LFE_FX_COUNTERS];
    uint32_t events = 0;
    uint32_t cmd = 0;
    uint32_t w1c = 0;
    int write = apb->complete && apb->write && !apb->pslverr;
    int index;

    csr->ready = 1;

    /* tap shadows follow the live taps until the shadow mode is FROZEN */
    if (!shadow_frozen(cur))
        for (int t = 0; t < 4; t++)
            csr->taps[t] = w->cma_taps[t] & 0xFFFFFFu;

    /* register writes */
    if (write) {
        switch (apb->addr) {
        case LFE_FX_REG_CTRL:
            csr->enable = (int)(merge((uint32_t)cur->enable, apb, 1u) & 1u);
            break;
        case LFE_FX_REG_CMD:
            cmd = apb->wdata & apb->wmask & 0xFu;
            break;
        case LFE_FX_REG_INT_STATUS:
            w1c = apb->wdata & apb->wmask & LFE_FX_INT_MASK;
            break;
        case LFE_FX_REG_INT_ENABLE:
            csr->int_enable = merge(cur->int_enable, apb, LFE_FX_INT_MASK);
            break;
        default:
            if ((index = shadow_index(apb->addr)) >= 0)
                csr->shadow[index] = merge(cur->shadow[index], apb, lfe_fx_cfg_mask[index]);
            else if ((index = tap_index(apb->addr)) >= 0)
                csr->taps[index] = lfe_fx_tap_from_reg(
                    merge(lfe_fx_tap_to_reg(cur->taps[index]), apb, LFE_FX_TAP_MASK));
            break;
        }
    }

    /* commit and one-clock commands */
    csr->commit_req = (cmd & LFE_FX_CMD_COMMIT) != 0;
    csr->reacquire = (cmd & LFE_FX_CMD_REACQUIRE) != 0;
    if (cmd & LFE_FX_CMD_COMMIT)
        csr->busy_count = LFE_FX_COMMIT_CLOCKS;
    else if (cur->busy_count > 0)
        csr->busy_count = cur->busy_count - 1;

    if (cmd & LFE_FX_CMD_SNAPSHOT) {
        for (int t = 0; t < 4; t++)
            csr->snap_taps[t] = w->cma_taps[t] & 0xFFFFFFu;
        csr->snap_code = (uint32_t)w->tim_code & 0x7Fu;
        csr->snap_nu = w->tim_nu;
    }

    /* counters */
    increment[LFE_FX_CNT_MISSING] = w->ing_missing != 0;
    increment[LFE_FX_CNT_LOCK_LOSS] = w->tim_lock_lost != 0;
    increment[LFE_FX_CNT_FADE] = w->seq_fade_start != 0;
    increment[LFE_FX_CNT_SINGULAR] = w->cma_singular != 0;
    for (int c = 0; c < LFE_FX_CONV; c++)
        increment[LFE_FX_CNT_CLIP_XI + c] = (uint32_t)w->ing_clip_count[c] & clip_mask;
    increment[LFE_FX_CNT_SAT_X] = w->pol_valid_s5 ? ((uint32_t)w->pol_sat_x & clip_mask) : 0;
    increment[LFE_FX_CNT_SAT_Y] = w->pol_valid_s5 ? ((uint32_t)w->pol_sat_y & clip_mask) : 0;
    for (int k = 0; k < LFE_FX_COUNTERS; k++)
        csr->counter[k] = (cmd & LFE_FX_CMD_CNT_CLEAR) ? 0 : count_up(cur->counter[k], increment[k]);

    /* interrupts */
    events |= (uint32_t)(w->tim_lock_gained != 0) << LFE_FX_INT_LOCK_GAINED;
    events |= (uint32_t)(w->tim_lock_lost != 0) << LFE_FX_INT_LOCK_LOST;
    events |= (uint32_t)(w->seq_fade_start != 0) << LFE_FX_INT_FADE_START;
    events |= (uint32_t)(w->seq_fade_end != 0) << LFE_FX_INT_FADE_END;
    events |= (uint32_t)(w->ing_missing != 0) << LFE_FX_INT_MISSING;
    events |= (uint32_t)(w->cma_singular != 0) << LFE_FX_INT_SINGULAR;
    events |= (uint32_t)(w->cma_converged_rise != 0) << LFE_FX_INT_CONVERGED;
    events |= (uint32_t)(cur->busy_count == 1) << LFE_FX_INT_COMMIT_DONE;
    events |= (uint32_t)(w->seq_hold_limit != 0) << LFE_FX_INT_HOLD_LIMIT;
    csr->int_status = (cur->int_status & ~w1c) | events;
}

void lfe_fx_csr_observe(const lfe_fx_t *fx, lfe_fx_obs_t *w)
{
    const lfe_fx_csr_t *csr = &fx->cur.csr;

    w->csr_enable = csr->enable;
    w->csr_commit_req = csr->commit_req;
    w->csr_reacquire = csr->reacquire;
    for (int k = 0; k < LFE_FX_CFG_COUNT; k++)
        w->csr_cfg[k] = csr->shadow[k];
    for (int t = 0; t < 4; t++)
        w->csr_taps[t] = csr->taps[t];
}
