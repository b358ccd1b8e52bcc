/* lcr_ingress: slot register, block counter and PPS capture */
#include <string.h>

#include "lcr_fx_int.h"

#define LCR_FX_BLK_MASK ((UINT64_C(1) << 48) - 1u)

void lcr_fx_ingress_reset(lcr_fx_ingress_t *ing)
{
    memset(ing, 0, sizeof(*ing));
    memcpy(ing->active.reg, lcr_fx_cfg_reset, sizeof(ing->active.reg));
    ing->s1.cfg = ing->active;
}

void lcr_fx_ingress_clock(const lcr_fx_t *fx, lcr_fx_state_t *next)
{
    const lcr_fx_ingress_t *cur = &fx->cur.ing;
    lcr_fx_ingress_t *ing = &next->ing;
    const lcr_fx_in_t *in = &fx->in;
    int enable = fx->cur.csr.enable;
    int accept = enable && in->s_axis_tvalid;
    int missing = enable && cur->running && !in->s_axis_tvalid;

    ing->blkcnt = (cur->blkcnt + 1u) & LCR_FX_BLK_MASK;

    /* commit marker loads the shadow copy into the slot stream */
    if (fx->cur.csr.commit_request)
        memcpy(ing->active.reg, fx->cur.csr.shadow.reg, sizeof(ing->active.reg));

    ing->s1.valid = accept;
    ing->s1.first = accept && !cur->running;
    ing->s1.gap = accept && cur->running && cur->gap_pending;
    ing->s1.commit = fx->cur.csr.commit_request;
    ing->s1.blk = cur->blkcnt;
    ing->s1.cfg = ing->active;
    for (int k = 0; k < fx->lanes; k++) {
        ing->in_i[k] = accept ? in->in_i[k] : 0;
        ing->in_q[k] = accept ? in->in_q[k] : 0;
    }

    ing->running = enable && (cur->running || accept);
    ing->missing = missing;
    if (!enable || accept)
        ing->gap_pending = 0;
    else if (missing)
        ing->gap_pending = 1;

    /* PPS synchronizer and rising-edge capture */
    ing->pps_meta = in->pps ? 1 : 0;
    ing->pps_sync = cur->pps_meta;
    ing->pps_last = cur->pps_sync;
    ing->pps_event = cur->pps_sync && !cur->pps_last;
    if (ing->pps_event)
        ing->pps_capture = cur->blkcnt;
}
