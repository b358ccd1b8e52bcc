/* lcr_csr: APB registers, commit, counters and interrupt */
#include <string.h>

#include "lcr_fx_int.h"

const uint32_t lcr_fx_cfg_reset[LCR_FX_CFG_COUNT] = {
    0x00000000u, 0x000E0A0Au, 0x00140DB5u, 0x000D0A0Au, 0x00120DB5u,
    0x00000099u, 0x00000400u, 0x00000000u, 0x00000100u, 0x00000440u,
    0x00403062u, 0x00408038u, 0x00000080u, 0x00F31555u, 0x01000010u, 0x00100000u,
    0x004021ECu, 0x00155555u, 0x21555555u,
};

const uint32_t lcr_fx_cfg_mask[LCR_FX_CFG_COUNT] = {
    0x0000000Fu, 0x001F0FFFu, 0x001F0FFFu, 0x001F0FFFu, 0x001F0FFFu,
    0x000003FFu, 0x0000FFFFu, 0x00FFFFFFu, 0x0000FFFFu, 0x00000FFFu,
    0xFFFFFFFFu, 0x00FFFFFFu, 0x00000FFFu, 0x00FFFFFFu, 0xFFFFFFFFu, 0x00FFFFFFu,
    0x00FFFFFFu, 0xFFFFFFFFu, 0xFFFFFFFFu,
};

void lcr_fx_csr_reset(lcr_fx_csr_t *csr)
{
    memset(csr, 0, sizeof(*csr));
    memcpy(csr->shadow.reg, lcr_fx_cfg_reset, sizeof(csr->shadow.reg));
}

static int shadow_index(uint32_t addr)
{
    if (addr >= LCR_FX_REG_LOOP_CFG && addr <= LCR_FX_REG_FREQ_CLAMP)
        return (int)((addr - LCR_FX_REG_LOOP_CFG) >> 2);
    return -1;
}

static int counter_index(uint32_t addr)
{
    if (addr >= LCR_FX_REG_CNT_MISSING && addr <= LCR_FX_REG_CNT_LATE)
        return (int)((addr - LCR_FX_REG_CNT_MISSING) >> 2);
    return -1;
}

static int is_read_only(uint32_t addr)
{
    switch (addr) {
    case LCR_FX_REG_ID:
    case LCR_FX_REG_STATUS:
    case LCR_FX_REG_BLK_LO:
    case LCR_FX_REG_BLK_HI:
    case LCR_FX_REG_PPS_LO:
    case LCR_FX_REG_PPS_HI:
    case LCR_FX_REG_OBS_FREQ:
    case LCR_FX_REG_OBS_NU:
    case LCR_FX_REG_OBS_FFLL:
    case LCR_FX_REG_OBS_FEPH:
    case LCR_FX_REG_OBS_GAIN:
    case LCR_FX_REG_OBS_PHASE:
        return 1;
    default:
        return counter_index(addr) >= 0;
    }
}

static int is_mapped(uint32_t addr)
{
    switch (addr) {
    case LCR_FX_REG_CTRL:
    case LCR_FX_REG_CMD:
    case LCR_FX_REG_INT_STATUS:
    case LCR_FX_REG_INT_ENABLE:
    case LCR_FX_REG_DQ_START_LO:
    case LCR_FX_REG_DQ_START_HI:
    case LCR_FX_REG_DQ_FREQ:
    case LCR_FX_REG_DQ_RATE:
        return 1;
    default:
        return is_read_only(addr) || shadow_index(addr) >= 0;
    }
}

static uint32_t status_word(const lcr_fx_state_t *st)
{
    uint32_t v = (uint32_t)st->pll.state & 7u;

    v |= (uint32_t)(st->dec.locked != 0) << 3;
    v |= (uint32_t)(st->pll.gear_trk != 0) << 4;
    v |= (uint32_t)(st->agc.settled != 0) << 5;
    v |= (uint32_t)(st->csr.busy_count > 0) << 6;
    v |= (uint32_t)(st->ing.running != 0) << 7;
    v |= (uint32_t)(st->dec.overflow != 0) << 8;
    v |= (uint32_t)(st->pll.state == LCR_FX_ST_HOLDOVER) << 9;
    v |= (uint32_t)(st->agc.fade != 0) << 10;
    v |= (uint32_t)(st->pll.stale != 0) << 11;
    v |= (uint32_t)(st->dop.count == LCR_FX_DQ_DEPTH) << 12;
    v |= (uint32_t)(st->dop.count == 0) << 13;
    v |= ((uint32_t)st->dop.count & 15u) << 14;
    v |= (uint32_t)(st->csr.dq_error != 0) << 18;
    return v;
}

static uint32_t read_value(const lcr_fx_state_t *st, uint32_t addr)
{
    int index;

    switch (addr) {
    case LCR_FX_REG_ID:
        return LCR_FX_ID_VALUE;
    case LCR_FX_REG_CTRL:
        return (uint32_t)st->csr.enable;
    case LCR_FX_REG_STATUS:
        return status_word(st);
    case LCR_FX_REG_INT_STATUS:
        return st->csr.int_status;
    case LCR_FX_REG_INT_ENABLE:
        return st->csr.int_enable;
    case LCR_FX_REG_BLK_LO:
        return (uint32_t)st->ing.blkcnt;
    case LCR_FX_REG_BLK_HI:
        return st->csr.blk_snapshot;
    case LCR_FX_REG_PPS_LO:
        return (uint32_t)st->ing.pps_capture;
    case LCR_FX_REG_PPS_HI:
        return st->csr.pps_snapshot;
    case LCR_FX_REG_OBS_FREQ:
        return st->nco.freq;
    case LCR_FX_REG_OBS_NU:
        return (uint32_t)((uint64_t)st->pll.nu >> 16);
    case LCR_FX_REG_OBS_FFLL:
        return (uint32_t)st->fll.f_fll;
    case LCR_FX_REG_OBS_FEPH:
        return lcr_fx_doppler_f_eph(&st->dop);
    case LCR_FX_REG_DQ_START_LO:
        return st->csr.dq_start_lo;
    case LCR_FX_REG_DQ_START_HI:
        return st->csr.dq_start_hi;
    case LCR_FX_REG_DQ_FREQ:
        return st->csr.dq_freq;
    case LCR_FX_REG_DQ_RATE:
        return st->csr.dq_rate;
    case LCR_FX_REG_OBS_GAIN:
        return (uint32_t)st->agc.gain & 0xFFFFu;
    case LCR_FX_REG_OBS_PHASE:
        return st->nco.phase;
    default:
        break;
    }
    if ((index = shadow_index(addr)) >= 0)
        return st->csr.shadow.reg[index];
    if ((index = counter_index(addr)) >= 0)
        return st->csr.counter[index];
    return 0;
}

void lcr_fx_csr_decode(const lcr_fx_t *fx, lcr_fx_apb_t *apb)
{
    const lcr_fx_in_t *in = &fx->in;
    const lcr_fx_state_t *st = &fx->cur;

    memset(apb, 0, sizeof(*apb));
    apb->access = in->psel && in->penable;
    apb->write = in->pwrite != 0;
    apb->addr = in->paddr & 0xFFCu;
    apb->wdata = in->pwdata;
    for (int b = 0; b < 4; b++)
        if ((in->pstrb >> b) & 1u)
            apb->wmask |= 0xFFu << (8 * b);

    apb->pready = st->csr.pready;
    apb->complete = apb->access && apb->pready;
    if (apb->access) {
        int mapped = is_mapped(apb->addr);
        if (apb->complete) {
            uint32_t cmd = apb->wdata & apb->wmask;
            /* a flush in the same write empties the queue before the push */
            apb->refused = apb->write && apb->addr == LCR_FX_REG_CMD &&
                           (cmd & LCR_FX_CMD_DQ_PUSH) && !(cmd & LCR_FX_CMD_DQ_FLUSH) &&
                           st->dop.count == LCR_FX_DQ_DEPTH;
            apb->pslverr = !mapped || (apb->write && is_read_only(apb->addr)) || apb->refused;
        }
        if (!apb->write && mapped)
            apb->rdata = read_value(st, apb->addr);
    }
}

static uint32_t merge(uint32_t old, const lcr_fx_apb_t *apb, uint32_t mask)
{
    return ((old & ~apb->wmask) | (apb->wdata & apb->wmask)) & mask;
}

static uint32_t count_up(uint32_t count, int event)
{
    return event && count != 0xFFFFFFFFu ? count + 1u : count;
}

void lcr_fx_csr_clock(const lcr_fx_t *fx, const lcr_fx_apb_t *apb, lcr_fx_state_t *next)
{
    const lcr_fx_state_t *st = &fx->cur;
    const lcr_fx_csr_t *cur = &st->csr;
    lcr_fx_csr_t *csr = &next->csr;
    uint32_t cmd = 0;
    uint32_t w1c = 0;
    uint32_t events = 0;
    int done = 0;

    csr->commit_request = 0;
    csr->reacquire = 0;
    csr->ovf_clear = 0;
    csr->dq_push = 0;
    csr->dq_flush = 0;

    /* commit window */
    if (cur->busy_count > 0) {
        csr->busy_count = cur->busy_count - 1;
        done = csr->busy_count == 0;
    }

    /* register access */
    if (apb->complete && !apb->pslverr) {
        uint32_t addr = apb->addr;
        int index = shadow_index(addr);

        if (apb->write) {
            if (addr == LCR_FX_REG_CTRL)
                csr->enable = (int)merge((uint32_t)cur->enable, apb, 1u);
            else if (addr == LCR_FX_REG_CMD)
                cmd = apb->wdata & apb->wmask;
            else if (addr == LCR_FX_REG_INT_STATUS)
                w1c = apb->wdata & apb->wmask & LCR_FX_INT_MASK;
            else if (addr == LCR_FX_REG_INT_ENABLE)
                csr->int_enable = merge(cur->int_enable, apb, LCR_FX_INT_MASK);
            else if (addr == LCR_FX_REG_DQ_START_LO)
                csr->dq_start_lo = merge(cur->dq_start_lo, apb, 0xFFFFFFFFu);
            else if (addr == LCR_FX_REG_DQ_START_HI)
                csr->dq_start_hi = merge(cur->dq_start_hi, apb, 0xFFFFu);
            else if (addr == LCR_FX_REG_DQ_FREQ)
                csr->dq_freq = merge(cur->dq_freq, apb, 0xFFFFFFFFu);
            else if (addr == LCR_FX_REG_DQ_RATE)
                csr->dq_rate = merge(cur->dq_rate, apb, 0xFFFFFFFFu);
            else if (index >= 0)
                csr->shadow.reg[index] = merge(cur->shadow.reg[index], apb, lcr_fx_cfg_mask[index]);
        } else if (addr == LCR_FX_REG_BLK_LO) {
            csr->blk_snapshot = (uint32_t)(st->ing.blkcnt >> 32);
        } else if (addr == LCR_FX_REG_PPS_LO) {
            csr->pps_snapshot = (uint32_t)(st->ing.pps_capture >> 32);
        }
    }

    if (cmd & LCR_FX_CMD_COMMIT) {
        csr->busy_count = LCR_FX_COMMIT_CLOCKS;
        csr->commit_request = 1;
    }
    if (cmd & LCR_FX_CMD_REACQUIRE)
        csr->reacquire = 1;
    if (cmd & LCR_FX_CMD_OVF_CLEAR)
        csr->ovf_clear = 1;
    if (cmd & LCR_FX_CMD_DQ_PUSH)
        csr->dq_push = 1;
    if (cmd & LCR_FX_CMD_DQ_FLUSH)
        csr->dq_flush = 1;
    if (cmd & LCR_FX_CMD_ERR_CLEAR)
        csr->dq_error = 0;
    if (apb->refused)
        csr->dq_error = 1;

    /* events from the units' one-clock registers */
    if (st->dec.lock_gained)
        events |= 1u << LCR_FX_INT_LOCK_GAINED;
    if (st->dec.lock_lost)
        events |= 1u << LCR_FX_INT_LOCK_LOST;
    if (st->ing.missing)
        events |= 1u << LCR_FX_INT_MISSING;
    if (st->dec.drop)
        events |= 1u << LCR_FX_INT_OVERFLOW;
    if (st->ing.pps_event)
        events |= 1u << LCR_FX_INT_PPS;
    if (done)
        events |= 1u << LCR_FX_INT_COMMIT_DONE;
    if (st->dec.slip)
        events |= 1u << LCR_FX_INT_SLIP;
    if (st->agc.fade_start)
        events |= 1u << LCR_FX_INT_FADE_START;
    if (st->agc.fade_end)
        events |= 1u << LCR_FX_INT_FADE_END;
    if (st->dop.late || apb->refused)
        events |= 1u << LCR_FX_INT_DQ_EVENT;
    csr->int_status = (cur->int_status & ~w1c) | events;

    csr->counter[LCR_FX_CNT_MISSING] = count_up(cur->counter[LCR_FX_CNT_MISSING], st->ing.missing);
    csr->counter[LCR_FX_CNT_DROPPED] = count_up(cur->counter[LCR_FX_CNT_DROPPED], st->dec.drop);
    csr->counter[LCR_FX_CNT_SLIP_POS] =
        count_up(cur->counter[LCR_FX_CNT_SLIP_POS], st->dec.slip && !st->dec.slip_neg);
    csr->counter[LCR_FX_CNT_SLIP_NEG] =
        count_up(cur->counter[LCR_FX_CNT_SLIP_NEG], st->dec.slip && st->dec.slip_neg);
    csr->counter[LCR_FX_CNT_LOCK_LOSS] =
        count_up(cur->counter[LCR_FX_CNT_LOCK_LOSS], st->dec.lock_lost);
    csr->counter[LCR_FX_CNT_FADE] = count_up(cur->counter[LCR_FX_CNT_FADE], st->agc.fade_start);
    csr->counter[LCR_FX_CNT_LATE] = count_up(cur->counter[LCR_FX_CNT_LATE], st->dop.late);
    if (cmd & LCR_FX_CMD_CNT_CLEAR)
        memset(csr->counter, 0, sizeof(csr->counter));

    /* pready is registered, so a held write is decided one clock ahead from the
       address of the setup or access phase and the busy window after this edge */
    csr->pready = !(fx->in.psel && fx->in.pwrite && csr->busy_count > 0 &&
                    (apb->addr == LCR_FX_REG_CMD || shadow_index(apb->addr) >= 0));
}
