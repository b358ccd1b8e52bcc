/* lfe_egress: output registers of the two streams */
#include <string.h>

#include "lfe_fx_int.h"

void lfe_fx_egress_reset(lfe_fx_egress_t *egr)
{
    memset(egr, 0, sizeof(*egr));
}

void lfe_fx_egress_clock(const lfe_fx_t *fx, const lfe_fx_obs_t *w, lfe_fx_state_t *next)
{
    lfe_fx_egress_t *egr = &next->egr;
    int valid = w->csr_enable && w->pol_valid_s5 && !w->pol_touch_s5 && w->cma_gate_open;

    (void)fx;
    egr->x_valid = valid;
    egr->y_valid = valid && w->cma_mode != LFE_FX_MODE_SINGLE;
    egr->x = w->pol_zx_s5;
    egr->y = w->pol_zy_s5;
}

void lfe_fx_egress_present(const lfe_fx_t *fx, lfe_fx_out_t *out)
{
    const lfe_fx_egress_t *egr = &fx->cur.egr;

    out->m_axis_x_tvalid = egr->x_valid;
    out->m_axis_y_tvalid = egr->y_valid;
    out->x = egr->x;
    out->y = egr->y;
}
