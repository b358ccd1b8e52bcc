/* lcr_doppler: segment queue and ephemeris frequency ramp */
#include <string.h>

#include "lcr_fx_int.h"

#define EPH_ACC_MASK ((UINT64_C(1) << 52) - 1u)

void lcr_fx_doppler_reset(lcr_fx_doppler_t *dop)
{
    memset(dop, 0, sizeof(*dop));
}

uint32_t lcr_fx_doppler_f_eph(const lcr_fx_doppler_t *dop)
{
    return (uint32_t)(dop->acc >> LCR_FX_EPH_FRAC);
}

static void pop_head(lcr_fx_doppler_t *dop)
{
    for (int j = 1; j < dop->count; j++)
        dop->queue[j - 1] = dop->queue[j];
    dop->count--;
}

void lcr_fx_doppler_clock(const lcr_fx_t *fx, lcr_fx_state_t *next)
{
    const lcr_fx_doppler_t *cur = &fx->cur.dop;
    const lcr_fx_csr_t *csr = &fx->cur.csr;
    lcr_fx_doppler_t *dop = &next->dop;
    uint64_t blk = fx->cur.ing.s1.blk;

    dop->applied = 0;
    dop->late = 0;

    /* ramp step or head activation */
    if (cur->count > 0 && cur->queue[0].start <= blk) {
        const lcr_fx_segment_t *head = &cur->queue[0];
        dop->acc = ((uint64_t)head->freq << LCR_FX_EPH_FRAC) & EPH_ACC_MASK;
        dop->rate = head->rate;
        dop->applied = 1;
        dop->late = head->start < blk;
        pop_head(dop);
    } else {
        dop->acc = (cur->acc + (uint64_t)(int64_t)cur->rate) & EPH_ACC_MASK;
    }

    /* the flush empties what is left after an activation, then the push enters */
    if (csr->dq_flush)
        dop->count = 0;
    if (csr->dq_push && dop->count < LCR_FX_DQ_DEPTH) {
        lcr_fx_segment_t *seg = &dop->queue[dop->count++];
        seg->start = ((uint64_t)(csr->dq_start_hi & 0xFFFFu) << 32) | csr->dq_start_lo;
        seg->freq = csr->dq_freq;
        seg->rate = (int32_t)csr->dq_rate;
    }
}
