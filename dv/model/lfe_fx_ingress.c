/* lfe_ingress: beat register, deskew, DC removal, clip counts and stream flags */
#include <string.h>

#include "lfe_fx_int.h"

void lfe_fx_ingress_reset(lfe_fx_ingress_t *ing)
{
    memset(ing, 0, sizeof(*ing));
    ing->touch_s2 = 1;
    ing->deskew = lfe_fx_cfg_reset[LFE_FX_CFG_DESKEW];
    ing->dc_enable = (int)lfe_fx_field(lfe_fx_cfg_reset[LFE_FX_CFG_DC], 8, 1);
    ing->dc_shift = (int)lfe_fx_field(lfe_fx_cfg_reset[LFE_FX_CFG_DC], 0, 4);
}

/* DC_c plus the rounded step toward the block mean */
int lfe_fx_dc_step(int dc, int block_sum, int lanes, int shift)
{
    int mean_shift = 8 - (lfe_fx_log2_lanes(lanes) + 1);
    int64_t x = mean_shift >= 0 ? (int64_t)block_sum * (1 << mean_shift)
                                : lfe_fx_asr(block_sum, -mean_shift);

    return dc + (int)lfe_fx_rnd(x - dc, shift);
}

int lfe_fx_dc_code(int dc)
{
    return (int)lfe_fx_sat(lfe_fx_rnd(dc, LFE_FX_DC_FRAC), 8);
}

static int skew_of(uint32_t deskew, int c)
{
    return (int)lfe_fx_field(deskew, 4 * c, 3);
}

void lfe_fx_ingress_clock(const lfe_fx_t *fx, const lfe_fx_obs_t *w, lfe_fx_state_t *next)
{
    const lfe_fx_ingress_t *cur = &fx->cur.ing;
    lfe_fx_ingress_t *ing = &next->ing;
    const lfe_fx_in_t *in = &fx->in;
    int samples = 2 * fx->lanes;
    uint32_t deskew;
    int dc_enable;
    int dc_shift;
    int skew_any = 0;

    /* edge 1 */
    ing->running = !w->csr_enable ? 0 : (in->s_axis_tvalid ? 1 : cur->running);
    ing->missing = w->csr_enable && cur->running && !in->s_axis_tvalid;
    ing->valid_s1 = w->csr_enable && in->s_axis_tvalid;
    ing->commit_s1 = w->csr_commit_req;
    if (in->s_axis_tvalid)
        memcpy(ing->beat, in->smp, sizeof(ing->beat));

    /* fields used at edge 2, from the shadow when the marker passes */
    deskew = cur->commit_s1 ? w->csr_cfg[LFE_FX_CFG_DESKEW] : cur->deskew;
    dc_enable = cur->commit_s1 ? (int)lfe_fx_field(w->csr_cfg[LFE_FX_CFG_DC], 8, 1)
                               : cur->dc_enable;
    ing->deskew = deskew;
    ing->dc_enable = dc_enable;

    /* deskew, DC removal, flags, block sums and clip counts at edge 2 */
    for (int c = 0; c < LFE_FX_CONV; c++) {
        int skew = skew_of(deskew, c);
        int sum = 0;
        int clips = 0;

        skew_any |= skew != 0;
        for (int m = 0; m < samples; m++) {
            int d = m >= skew ? cur->beat[c][m - skew]
                              : cur->history[c][LFE_FX_HISTORY + m - skew];
            ing->smp_s2[c][m] = (int8_t)(dc_enable ? lfe_fx_sat(d - cur->dc_code[c], 8) : d);
            sum += cur->beat[c][m];
            clips += cur->beat[c][m] == LFE_FX_SMP_MIN || cur->beat[c][m] == LFE_FX_SMP_MAX;
        }
        ing->block_sum_s2[c] = sum;
        ing->clip_count[c] = cur->valid_s1 ? clips : 0;
        for (int j = 0; j < LFE_FX_HISTORY; j++)
            ing->history[c][j] = cur->valid_s1 ? cur->beat[c][samples - LFE_FX_HISTORY + j] : 0;
    }
    ing->valid_s2 = cur->valid_s1;
    ing->prev_valid_s2 = cur->valid_s2;
    ing->commit_s2 = cur->commit_s1;
    ing->touch_s2 = !cur->valid_s1 || (!cur->valid_s2 && skew_any);

    /* DC estimate at edge 3 */
    dc_shift = cur->commit_s2 ? (int)lfe_fx_field(w->csr_cfg[LFE_FX_CFG_DC], 0, 4) : cur->dc_shift;
    ing->dc_shift = dc_shift;
    for (int c = 0; c < LFE_FX_CONV; c++) {
        if (!w->csr_enable) {
            ing->dc[c] = 0;
            ing->dc_code[c] = 0;
        } else if (cur->valid_s2 && !w->seq_hold) {
            ing->dc[c] = lfe_fx_dc_step(cur->dc[c], cur->block_sum_s2[c], fx->lanes, dc_shift);
            ing->dc_code[c] = lfe_fx_dc_code(ing->dc[c]);
        }
    }
}

void lfe_fx_ingress_observe(const lfe_fx_t *fx, lfe_fx_obs_t *w)
{
    const lfe_fx_ingress_t *ing = &fx->cur.ing;

    w->ing_valid_s2 = ing->valid_s2;
    w->ing_prev_valid_s2 = ing->prev_valid_s2;
    w->ing_touch_s2 = ing->touch_s2;
    w->ing_commit_s2 = ing->commit_s2;
    memcpy(w->ing_smp_s2, ing->smp_s2, sizeof(w->ing_smp_s2));
    w->ing_running = ing->running;
    w->ing_missing = ing->missing;
    for (int c = 0; c < LFE_FX_CONV; c++) {
        w->ing_clip_count[c] = ing->clip_count[c];
        w->ing_dc[c] = ing->dc_code[c];
    }
}
