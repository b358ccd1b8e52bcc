/* lfe_level: block powers, level and fade averages, log2, normalization and flags */
#include <string.h>

#include "lfe_fx_int.h"

/* round(256 * 2^(i / 64)), as in lcr_gain_rom */
const int lfe_fx_gain_mant[64] = {
    256, 259, 262, 264, 267, 270, 273, 276, 279, 282, 285, 288,
    292, 295, 298, 301, 304, 308, 311, 314, 318, 321, 325, 328,
    332, 336, 339, 343, 347, 350, 354, 358, 362, 366, 370, 374,
    378, 382, 386, 391, 395, 399, 403, 408, 412, 417, 421, 426,
    431, 435, 440, 445, 450, 454, 459, 464, 470, 475, 480, 485,
    490, 496, 501, 506,
};

/* round(64 log2(1 + m / 64)), as in lcr_log2_rom */
const int lfe_fx_log2_frac[64] = {
    0, 1, 3, 4, 6, 7, 8, 10, 11, 12, 13, 15,
    16, 17, 18, 19, 21, 22, 23, 24, 25, 26, 27, 28,
    29, 30, 31, 32, 34, 35, 35, 36, 37, 38, 39, 40,
    41, 42, 43, 44, 45, 46, 47, 47, 48, 49, 50, 51,
    52, 52, 53, 54, 55, 56, 56, 57, 58, 59, 60, 60,
    61, 62, 63, 63,
};

#define AVG_FRAC 16
#define REF_EXTRA 15
#define COUNT_MAX 0xFFFFu

void lfe_fx_level_reset(lfe_fx_level_t *lvl)
{
    memset(lvl, 0, sizeof(*lvl));
    lvl->level_avg = lfe_fx_cfg_reset[LFE_FX_CFG_LEVEL];
    lvl->level_settle = lfe_fx_cfg_reset[LFE_FX_CFG_LEVEL];
    lvl->fade = lfe_fx_cfg_reset[LFE_FX_CFG_FADE];
    lvl->norm_mant = 512;
    lvl->tap0 = 2047;
}

int lfe_fx_level_log(uint32_t value)
{
    int lead = 31;
    int p;

    if (value < (1u << AVG_FRAC))
        return 0;
    while (!((value >> lead) & 1u))
        lead--;
    p = lead - AVG_FRAC;
    return 64 * p + lfe_fx_log2_frac[(value >> (p + 10)) & 63u];
}

int lfe_fx_norm_mant(int log)
{
    int f = log & 63;

    return f == 0 ? 512 : lfe_fx_gain_mant[64 - f];
}

int lfe_fx_tap0(int log)
{
    int u = 896 - ((log + 1) >> 1);
    int64_t t = lfe_fx_rnd((int64_t)lfe_fx_gain_mant[u & 63] << (u >> 6), 8);

    return t > 2047 ? 2047 : (int)t;
}

static uint32_t average_step(uint32_t avg, uint32_t x, int shift)
{
    return (uint32_t)((int64_t)avg + lfe_fx_asr((int64_t)x - (int64_t)avg, shift));
}

static void block_powers(const lfe_fx_t *fx, const lfe_fx_obs_t *w, lfe_fx_level_t *lvl)
{
    uint32_t on = 0;
    uint32_t mid = 0;
    uint32_t pol[2] = {0, 0};

    if (w->ing_valid_s2) {
        for (int c = 0; c < LFE_FX_CONV; c++)
            for (int m = 0; m < 2 * fx->lanes; m++) {
                uint32_t square = (uint32_t)(w->ing_smp_s2[c][m] * w->ing_smp_s2[c][m]);
                if (m & 1)
                    mid += square;
                else
                    on += square;
                pol[c / 2] += square;
            }
    }
    lvl->pow_on[3] = on;
    lvl->pow_mid[3] = mid;
    lvl->pow_x[3] = pol[0];
    lvl->pow_y[3] = pol[1];
}

static void settle_step(const lfe_fx_obs_t *w, const lfe_fx_level_t *cur, uint32_t cfg,
                        lfe_fx_level_t *lvl)
{
    int tol = (int)lfe_fx_field(cfg, 8, 8);
    uint32_t settle = lfe_fx_field(cfg, 16, 16);
    int distance = cur->log - cur->anchor;

    if (w->seq_state == LFE_FX_ST_IDLE) {
        lvl->anchor = 0;
        lvl->count = 0;
        lvl->settled = 0;
        return;
    }
    if (cur->valid[7] && w->seq_state != LFE_FX_ST_HOLDOVER) {
        if (distance > tol || -distance > tol) {
            lvl->anchor = cur->log;
            lvl->count = 0;
        } else if (cur->count < COUNT_MAX) {
            lvl->count = cur->count + 1;
        }
    }
    lvl->settled = lvl->count >= settle;
}

static void fade_step(const lfe_fx_obs_t *w, const lfe_fx_level_t *cur, uint32_t cfg,
                      lfe_fx_level_t *lvl)
{
    int depth = (int)lfe_fx_field(cfg, 0, 8);
    int hyst = (int)lfe_fx_field(cfg, 8, 8);
    int ref_shift = (int)lfe_fx_field(cfg, 16, 4);
    int level = (int)(cur->ref >> REF_EXTRA);
    int enter = level - depth;
    int leave = level - depth + hyst;
    uint32_t target = (uint32_t)cur->fade_log << REF_EXTRA;

    if (w->seq_state == LFE_FX_ST_IDLE || w->seq_state == LFE_FX_ST_LEVEL) {
        lvl->ref_valid = 0;
        lvl->fade_flag = 0;
    } else if (!cur->valid[7]) {
        return;
    } else if (!cur->ref_valid) {
        lvl->ref = target;
        lvl->ref_valid = 1;
    } else if (!cur->fade_flag) {
        lvl->fade_flag = cur->fade_log < enter;
        lvl->ref = average_step(cur->ref, target, ref_shift);
    } else if (cur->fade_log > leave) {
        lvl->fade_flag = 0;
    }
}

void lfe_fx_level_clock(const lfe_fx_t *fx, const lfe_fx_obs_t *w, lfe_fx_state_t *next)
{
    const lfe_fx_level_t *cur = &fx->cur.lvl;
    lfe_fx_level_t *lvl = &next->lvl;
    int k_shift = 16 - (lfe_fx_log2_lanes(fx->lanes) + 3);
    const uint32_t *shadow = w->csr_cfg;
    uint32_t avg_cfg;
    uint32_t settle_cfg;
    uint32_t fade_cfg;

    /* slot flags and power sums, edges 3 to 5 */
    lvl->valid[3] = w->ing_valid_s2;
    lvl->commit[3] = w->ing_commit_s2;
    for (int e = 4; e < 8; e++) {
        lvl->valid[e] = cur->valid[e - 1];
        lvl->commit[e] = cur->commit[e - 1];
    }
    block_powers(fx, w, lvl);
    for (int e = 4; e < 6; e++) {
        lvl->pow_on[e] = cur->pow_on[e - 1];
        lvl->pow_mid[e] = cur->pow_mid[e - 1];
        lvl->pow_x[e] = cur->pow_x[e - 1];
        lvl->pow_y[e] = cur->pow_y[e - 1];
    }

    /* averages at edge 6, with S_{n-2} */
    avg_cfg = cur->commit[5] ? shadow[LFE_FX_CFG_LEVEL] : cur->level_avg;
    lvl->level_avg = avg_cfg;
    if (w->seq_state == LFE_FX_ST_IDLE) {
        lvl->avg_x = 0;
        lvl->avg_y = 0;
        lvl->avg_fade = 0;
    } else if (cur->valid[5]) {
        int fast = (int)lfe_fx_field(avg_cfg, 0, 4);
        int slow = (int)lfe_fx_field(avg_cfg, 4, 4);
        uint32_t x = cur->pow_x[5] << k_shift;
        uint32_t y = cur->pow_y[5] << k_shift;

        if (w->seq_state == LFE_FX_ST_LEVEL) {
            lvl->avg_x = average_step(cur->avg_x, x, fast);
            lvl->avg_y = average_step(cur->avg_y, y, fast);
        } else if (w->seq_state != LFE_FX_ST_HOLDOVER) {
            lvl->avg_x = average_step(cur->avg_x, x, slow);
            lvl->avg_y = average_step(cur->avg_y, y, slow);
        }
        lvl->avg_fade = average_step(cur->avg_fade, x + y, fast);
    }

    /* log2 at edge 7 */
    lvl->log = lfe_fx_level_log(cur->avg_x + cur->avg_y);
    lvl->fade_log = lfe_fx_level_log(cur->avg_fade);
    lvl->y_gt_x = cur->avg_y > cur->avg_x;

    /* normalization, starting tap, settled and fade detectors at edge 8 */
    lvl->norm_exp = cur->log >> 6;
    lvl->norm_mant = lfe_fx_norm_mant(cur->log);
    lvl->tap0 = lfe_fx_tap0(cur->log);

    settle_cfg = cur->commit[7] ? shadow[LFE_FX_CFG_LEVEL] : cur->level_settle;
    fade_cfg = cur->commit[7] ? shadow[LFE_FX_CFG_FADE] : cur->fade;
    lvl->level_settle = settle_cfg;
    lvl->fade = fade_cfg;
    settle_step(w, cur, settle_cfg, lvl);
    fade_step(w, cur, fade_cfg, lvl);
}

void lfe_fx_level_observe(const lfe_fx_t *fx, lfe_fx_obs_t *w)
{
    const lfe_fx_level_t *lvl = &fx->cur.lvl;

    w->lvl_settled = lvl->settled;
    w->lvl_fade = lvl->fade_flag;
    w->lvl_log = lvl->log;
    w->lvl_norm_mant = lvl->norm_mant;
    w->lvl_norm_exp = lvl->norm_exp;
    w->lvl_tap0 = lvl->tap0;
    w->lvl_y_gt_x = lvl->y_gt_x;
    w->lvl_pow_valid_s5 = lvl->valid[5];
    w->lvl_pow_on_s5 = lvl->pow_on[5];
    w->lvl_pow_mid_s5 = lvl->pow_mid[5];
}
