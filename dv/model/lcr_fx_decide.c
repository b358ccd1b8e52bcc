/* lcr_decide: decisions, differential decoding, lock and slip detectors, output buffer */
#include <string.h>

#include "lcr_fx_int.h"

void lcr_fx_decide_reset(lcr_fx_decide_t *dec)
{
    memset(dec, 0, sizeof(*dec));
    memcpy(dec->s6.cfg.reg, lcr_fx_cfg_reset, sizeof(dec->s6.cfg.reg));
    dec->s7.cfg = dec->s6.cfg;
}

static void decide_symbols(const lcr_fx_t *fx, lcr_fx_decide_t *dec)
{
    const lcr_fx_nco_rot_t *nco = &fx->cur.nco;
    uint32_t cfg = nco->s5.cfg.reg[LCR_FX_CFG_DECIDE];
    int scale = (int)lcr_fx_field(cfg, 0, 8);
    int threshold = (int)lcr_fx_field(cfg, 8, 4);

    dec->s6 = nco->s5;
    for (int k = 0; k < fx->lanes; k++) {
        int i = nco->out_i[k];
        int mag = i < 0 ? -i : i;
        int r = (mag * scale) >> 10;

        dec->hard[k] = i < 0;
        dec->rel[k] = r > 15 ? 15 : r;
        dec->sym_erased[k] = dec->rel[k] < threshold;
    }
}

static void decide_decode(const lcr_fx_t *fx, lcr_fx_decide_t *dec)
{
    const lcr_fx_decide_t *cur = &fx->cur.dec;
    const lcr_fx_pll_t *pll = &fx->cur.pll;
    const lcr_fx_tag_t *tag = &cur->s6;
    int lanes = fx->lanes;
    int lost = tag->first || tag->gap;
    int all_erased = !cur->locked || fx->cur.pll.state == LCR_FX_ST_HOLDOVER;
    lcr_fx_beat_t *beat = &dec->beat_s7;
    uint8_t status = 0;

    dec->s7 = *tag;
    dec->sum_a = dec->sum_b = dec->sum_c = 0;
    for (int k = 0; k < lanes; k++) {
        int prev_hard = k ? cur->hard[k - 1] : cur->pred_hard;
        int prev_rel = k ? cur->rel[k - 1] : cur->pred_rel;
        int prev_erased = k ? cur->sym_erased[k - 1] : cur->pred_erased;
        int erased = cur->sym_erased[k] || prev_erased || (k == 0 && lost) || all_erased;

        beat->bit[k] = (uint8_t)(cur->hard[k] ^ prev_hard);
        beat->soft[k] = erased ? 0 : (uint8_t)(cur->rel[k] < prev_rel ? cur->rel[k] : prev_rel);
        beat->erased[k] = (uint8_t)erased;
        dec->sum_a += pll->sens[k];
        dec->sum_b += pll->power[k];
        dec->sum_c += pll->cross[k];
    }

    if (cur->locked)
        status |= 1u << LCR_FX_TU_LOCKED;
    if (fx->cur.pll.state == LCR_FX_ST_HOLDOVER)
        status |= 1u << LCR_FX_TU_HOLDOVER;
    if (tag->gap)
        status |= 1u << LCR_FX_TU_GAP_IN;
    if (tag->first)
        status |= 1u << LCR_FX_TU_FIRST;

    /* the next valid slot takes the pending slip; a slip found at this edge waits */
    if (tag->valid) {
        if (cur->slip_pending) {
            status |= 1u << LCR_FX_TU_SLIP;
            if (cur->slip_pending_neg)
                status |= 1u << LCR_FX_TU_SLIP_NEG;
            dec->slip_pending = 0;
            dec->slip_pending_neg = 0;
        }
        dec->pred_hard = cur->hard[lanes - 1];
        dec->pred_rel = cur->rel[lanes - 1];
        dec->pred_erased = cur->sym_erased[lanes - 1];
    }
    beat->status = status;
}

static int64_t average(int64_t acc, int64_t sample, int shift)
{
    return lcr_fx_wrap(acc + lcr_fx_asr(sample - acc, shift), 28);
}

static void decide_detectors(const lcr_fx_t *fx, lcr_fx_decide_t *dec)
{
    const lcr_fx_decide_t *cur = &fx->cur.dec;
    uint32_t cfg = cur->s7.cfg.reg[LCR_FX_CFG_LOCK];
    int lock_sh = (int)lcr_fx_field(cfg, 0, 4);
    int slip_sh = (int)lcr_fx_field(cfg, 4, 4);
    int64_t lock_on = lcr_fx_field(cfg, 8, 8);
    int64_t lock_off = lcr_fx_field(cfg, 16, 8);
    int crossing, crossing_neg, far_side;

    dec->lock_gained = 0;
    dec->lock_lost = 0;
    dec->slip = 0;
    dec->slip_neg = 0;

    if (fx->cur.pll.lock_clear) {
        dec->la = dec->lb = dec->sr = dec->si = 0;
        dec->lock_fill = 0;
        dec->locked = 0;
        dec->slip_arm = 0;
        return;
    }
    if (!cur->s7.valid || fx->cur.pll.state == LCR_FX_ST_HOLDOVER)
        return;

    dec->la = average(cur->la, cur->sum_a * 256, lock_sh);
    dec->lb = average(cur->lb, cur->sum_b * 256, lock_sh);
    dec->sr = average(cur->sr, cur->sum_a * 256, slip_sh);
    dec->si = average(cur->si, cur->sum_c * 256, slip_sh);
    dec->lock_fill = cur->lock_fill < LCR_FX_LOCK_FILL_MAX ? cur->lock_fill + 1 : cur->lock_fill;

    /* no lock until the averages hold 2^LOCK_SH blocks */
    if (cur->locked)
        dec->locked = !(256 * cur->la < lock_off * cur->lb);
    else
        dec->locked = cur->lock_fill >= (1u << lock_sh) && cur->lb > 0 &&
                      256 * cur->la >= lock_on * cur->lb;
    dec->lock_gained = !cur->locked && dec->locked;
    dec->lock_lost = cur->locked && !dec->locked;

    /* slip arm and count */
    crossing = dec->sr < 0 && (cur->si < 0) != (dec->si < 0);
    crossing_neg = cur->si < 0;
    if (!cur->slip_arm) {
        if (crossing && cur->locked && -dec->sr >= lcr_fx_asr(cur->lb, 4)) {
            dec->slip_arm = 1;
            dec->slip_arm_neg = crossing_neg;
        }
    } else if (crossing) {
        if (crossing_neg != cur->slip_arm_neg)
            dec->slip_arm = 0;
    } else if (dec->sr >= 0) {
        dec->slip_arm = 0;
        far_side = (dec->si < 0) != (cur->slip_arm_neg != 0);
        if (far_side) {
            dec->slip = 1;
            dec->slip_neg = cur->slip_arm_neg;
            dec->slip_pending = 1;
            dec->slip_pending_neg = dec->slip_neg;
        }
    }
}

static void decide_buffer(const lcr_fx_t *fx, lcr_fx_decide_t *dec)
{
    const lcr_fx_decide_t *cur = &fx->cur.dec;
    int count = cur->obuf_count;
    int transfer = cur->shown > 0 && fx->in.m_axis_tready;

    /* a transfer takes exactly the beats that were presented */
    if (transfer) {
        for (int j = 0; j + cur->shown < count; j++)
            dec->obuf[j] = cur->obuf[j + cur->shown];
        count -= cur->shown;
    }

    /* write or drop */
    dec->drop = 0;
    if (cur->s7.valid) {
        if (count == LCR_FX_OBUF_DEPTH) {
            dec->drop = 1;
            dec->gap_out_pending = 1;
        } else {
            dec->obuf[count] = cur->beat_s7;
            if (cur->gap_out_pending)
                dec->obuf[count].status |= 1u << LCR_FX_TU_GAP_OUT;
            dec->gap_out_pending = 0;
            count++;
        }
    }
    dec->obuf_count = count;

    /* the presented beats change only after a transfer or from an idle port */
    if (transfer || cur->shown == 0)
        dec->shown = count < 2 ? count : 2;

    if (fx->cur.csr.ovf_clear)
        dec->overflow = 0;
    if (dec->drop)
        dec->overflow = 1;
}

void lcr_fx_decide_clock(const lcr_fx_t *fx, lcr_fx_state_t *next)
{
    lcr_fx_decide_t *dec = &next->dec;

    decide_symbols(fx, dec);
    decide_decode(fx, dec);
    decide_detectors(fx, dec);
    decide_buffer(fx, dec);
}

void lcr_fx_decide_present(const lcr_fx_t *fx, lcr_fx_out_t *out)
{
    const lcr_fx_decide_t *dec = &fx->cur.dec;
    int lanes = fx->lanes;
    int half_keep = lanes * 5 / 8;
    int beats = dec->shown;

    out->beats = beats;
    out->m_axis_tvalid = beats > 0;
    out->tkeep = 0;
    for (int h = 0; h < beats; h++) {
        const lcr_fx_beat_t *beat = &dec->obuf[h];
        memcpy(out->bit[h], beat->bit, (size_t)lanes);
        memcpy(out->soft[h], beat->soft, (size_t)lanes);
        memcpy(out->erased[h], beat->erased, (size_t)lanes);
        out->status[h] = beat->status;
        out->tkeep |= ((UINT64_C(1) << half_keep) - 1u) << (h * half_keep);
    }
}
