/* looper-FE fixed-point model internals, shared by the unit files */
#ifndef LFE_FX_INT_H
#define LFE_FX_INT_H

#include <stdint.h>

#include "lfe_fx.h"

#ifdef __cplusplus
extern "C" {
#endif

/* register map */
#define LFE_FX_ID_VALUE 0x4C464501u

#define LFE_FX_REG_ID 0x000u
#define LFE_FX_REG_CTRL 0x004u
#define LFE_FX_REG_CMD 0x008u
#define LFE_FX_REG_STATUS 0x00Cu
#define LFE_FX_REG_INT_STATUS 0x010u
#define LFE_FX_REG_INT_ENABLE 0x014u
#define LFE_FX_REG_MODE_CFG 0x020u
#define LFE_FX_REG_TKP_ACQ 0x024u
#define LFE_FX_REG_TKI_ACQ 0x028u
#define LFE_FX_REG_TKP_TRK 0x02Cu
#define LFE_FX_REG_TKI_TRK 0x030u
#define LFE_FX_REG_TLOCK_CFG 0x034u
#define LFE_FX_REG_TDWELL 0x038u
#define LFE_FX_REG_LEVEL_CFG 0x03Cu
#define LFE_FX_REG_FADE_CFG 0x040u
#define LFE_FX_REG_HOLD_CFG 0x044u
#define LFE_FX_REG_DESKEW 0x048u
#define LFE_FX_REG_DC_CFG 0x04Cu
#define LFE_FX_REG_CMA_CFG 0x050u
#define LFE_FX_REG_CONV_CFG 0x054u
#define LFE_FX_REG_SING_CFG 0x058u
#define LFE_FX_REG_TAP_A 0x060u
#define LFE_FX_REG_TAP_B 0x064u
#define LFE_FX_REG_TAP_C 0x068u
#define LFE_FX_REG_TAP_D 0x06Cu
#define LFE_FX_REG_CNT_MISSING 0x0C0u
#define LFE_FX_REG_CNT_LOCK_LOSS 0x0C4u
#define LFE_FX_REG_CNT_FADE 0x0C8u
#define LFE_FX_REG_CNT_SINGULAR 0x0CCu
#define LFE_FX_REG_CNT_CLIP_XI 0x0D0u
#define LFE_FX_REG_CNT_SAT_X 0x0E0u
#define LFE_FX_REG_CNT_SAT_Y 0x0E4u
#define LFE_FX_REG_SNAP_TAP_A 0x100u
#define LFE_FX_REG_SNAP_TAP_D 0x10Cu
#define LFE_FX_REG_SNAP_CODE 0x110u
#define LFE_FX_REG_SNAP_NU 0x114u
#define LFE_FX_REG_OBS_LEVEL 0x120u
#define LFE_FX_REG_OBS_DC 0x124u
#define LFE_FX_REG_OBS_CODE 0x128u

#define LFE_FX_CMD_COMMIT 0x1u
#define LFE_FX_CMD_REACQUIRE 0x2u
#define LFE_FX_CMD_CNT_CLEAR 0x4u
#define LFE_FX_CMD_SNAPSHOT 0x8u

enum {
    LFE_FX_INT_LOCK_GAINED = 0,
    LFE_FX_INT_LOCK_LOST,
    LFE_FX_INT_FADE_START,
    LFE_FX_INT_FADE_END,
    LFE_FX_INT_MISSING,
    LFE_FX_INT_SINGULAR,
    LFE_FX_INT_CONVERGED,
    LFE_FX_INT_COMMIT_DONE,
    LFE_FX_INT_HOLD_LIMIT
};
#define LFE_FX_INT_MASK 0x1FFu

#define LFE_FX_COMMIT_CLOCKS 8

/* polarization modes and timing gears */
#define LFE_FX_MODE_SINGLE 0
#define LFE_FX_MODE_DUAL 1
#define LFE_FX_MODE_FROZEN 2
#define LFE_FX_GEAR_AUTO 0
#define LFE_FX_GEAR_FORCE_ACQ 1
#define LFE_FX_GEAR_FORCE_TRK 2

/* formats */
#define LFE_FX_SMP_MAX 127
#define LFE_FX_SMP_MIN (-128)
#define LFE_FX_DC_FRAC 8
#define LFE_FX_NU_FRAC 28
#define LFE_FX_TAP_FRAC 9
#define LFE_FX_CMA_R_LOG2 11

/* shadow registers, in address order from MODE_CFG */
enum {
    LFE_FX_CFG_MODE = 0,
    LFE_FX_CFG_TKP_ACQ,
    LFE_FX_CFG_TKI_ACQ,
    LFE_FX_CFG_TKP_TRK,
    LFE_FX_CFG_TKI_TRK,
    LFE_FX_CFG_TLOCK,
    LFE_FX_CFG_TDWELL,
    LFE_FX_CFG_LEVEL,
    LFE_FX_CFG_FADE,
    LFE_FX_CFG_HOLD,
    LFE_FX_CFG_DESKEW,
    LFE_FX_CFG_DC,
    LFE_FX_CFG_CMA,
    LFE_FX_CFG_CONV,
    LFE_FX_CFG_SING,
    LFE_FX_CFG_COUNT
};

extern const uint32_t lfe_fx_cfg_reset[LFE_FX_CFG_COUNT];
extern const uint32_t lfe_fx_cfg_mask[LFE_FX_CFG_COUNT];
#define LFE_FX_TAP_MASK 0x0FFF0FFFu

enum {
    LFE_FX_CNT_MISSING = 0,
    LFE_FX_CNT_LOCK_LOSS,
    LFE_FX_CNT_FADE,
    LFE_FX_CNT_SINGULAR,
    LFE_FX_CNT_CLIP_XI,
    LFE_FX_CNT_CLIP_XQ,
    LFE_FX_CNT_CLIP_YI,
    LFE_FX_CNT_CLIP_YQ,
    LFE_FX_CNT_SAT_X,
    LFE_FX_CNT_SAT_Y,
    LFE_FX_COUNTERS
};

static inline uint32_t lfe_fx_field(uint32_t value, int lsb, int width)
{
    return (value >> lsb) & ((1u << width) - 1u);
}

/* fixed-point helpers, exact for every value the model forms */
static inline int64_t lfe_fx_asr(int64_t v, int s)
{
    return v >= 0 ? v >> s : -((-(v + 1)) >> s) - 1;
}

static inline int64_t lfe_fx_rnd(int64_t v, int s)
{
    return s <= 0 ? v : lfe_fx_asr(v + ((int64_t)1 << (s - 1)), s);
}

static inline int64_t lfe_fx_sat(int64_t v, int w)
{
    int64_t hi = ((int64_t)1 << (w - 1)) - 1;
    int64_t lo = -((int64_t)1 << (w - 1));
    return v > hi ? hi : (v < lo ? lo : v);
}

static inline int64_t lfe_fx_usat(int64_t v, int w)
{
    int64_t hi = ((int64_t)1 << w) - 1;
    return v > hi ? hi : (v < 0 ? 0 : v);
}

static inline int64_t lfe_fx_wrap(int64_t v, int w)
{
    uint64_t mask = (w >= 64) ? ~(uint64_t)0 : (((uint64_t)1 << w) - 1u);
    uint64_t u = (uint64_t)v & mask;
    if (w < 64 && (u >> (w - 1)) & 1u)
        u |= ~mask;
    return (int64_t)u;
}

/* complex tap, I and Q as 12-bit signed values */
typedef struct {
    int i;
    int q;
} lfe_fx_tap_t;

static inline uint32_t lfe_fx_tap_pack(lfe_fx_tap_t t)
{
    return ((uint32_t)t.i & 0xFFFu) | (((uint32_t)t.q & 0xFFFu) << 12);
}

static inline lfe_fx_tap_t lfe_fx_tap_unpack(uint32_t v)
{
    lfe_fx_tap_t t;
    t.i = (int)lfe_fx_wrap((int64_t)(v & 0xFFFu), 12);
    t.q = (int)lfe_fx_wrap((int64_t)((v >> 12) & 0xFFFu), 12);
    return t;
}

/* register layout of a tap, I [11:0] and Q [27:16] */
static inline uint32_t lfe_fx_tap_to_reg(uint32_t packed)
{
    return (packed & 0xFFFu) | (((packed >> 12) & 0xFFFu) << 16);
}

static inline uint32_t lfe_fx_tap_from_reg(uint32_t reg)
{
    return (reg & 0xFFFu) | (((reg >> 16) & 0xFFFu) << 12);
}

#define LFE_FX_HISTORY 7

typedef struct {
    uint32_t deskew;                    /* active copies */
    int dc_enable;
    int dc_shift;

    int running;
    int missing;
    int valid_s1;
    int commit_s1;
    int8_t beat[LFE_FX_CONV][LFE_FX_MAX_SAMPLES];     /* D, loads on every tvalid */

    int8_t history[LFE_FX_CONV][LFE_FX_HISTORY];
    int valid_s2;
    int prev_valid_s2;
    int commit_s2;
    int touch_s2;
    int8_t smp_s2[LFE_FX_CONV][LFE_FX_MAX_SAMPLES];
    int block_sum_s2[LFE_FX_CONV];
    int clip_count[LFE_FX_CONV];

    int dc[LFE_FX_CONV];                /* LSB 2^-8 */
    int dc_code[LFE_FX_CONV];
} lfe_fx_ingress_t;

typedef struct {
    uint32_t level_avg;                 /* SH_FAST, SH_SLOW at edge 6 */
    uint32_t level_settle;              /* TOL, SETTLE at edge 8 */
    uint32_t fade;                      /* DEPTH, HYST, REF_SH at edge 8 */

    int valid[8];                       /* slot flags by edge, 3 to 7 used */
    int commit[8];
    uint32_t pow_on[6];                 /* sums by edge, 3 to 5 used */
    uint32_t pow_mid[6];
    uint32_t pow_x[6];
    uint32_t pow_y[6];

    uint32_t avg_x;
    uint32_t avg_y;
    uint32_t avg_fade;
    int log;
    int fade_log;
    int y_gt_x;
    int norm_mant;
    int norm_exp;
    int tap0;
    int anchor;
    uint32_t count;
    int settled;
    uint32_t ref;
    int ref_valid;
    int fade_flag;
} lfe_fx_level_t;

/* active copies in the timing unit, loaded as the commit marker passes */
enum {
    LFE_FX_TIM_TKP_ACQ = 0,
    LFE_FX_TIM_TKI_ACQ,
    LFE_FX_TIM_TKP_TRK,
    LFE_FX_TIM_TKI_TRK,
    LFE_FX_TIM_GAINS
};

typedef struct {
    uint32_t gain[LFE_FX_TIM_GAINS];    /* edge 5 */
    uint32_t tlock;                     /* edge 6 */
    uint32_t mode;                      /* edge 7 */
    uint32_t tdwell;
    uint32_t fade;
    uint32_t hold;
} lfe_fx_tim_active_t;

typedef struct {
    lfe_fx_tim_active_t active;
    int8_t tail[LFE_FX_CONV][2];        /* samples 2N - 2 and 2N - 1 of the last slot */

    int valid_s3;
    int commit_s3;
    int term_s3[2][LFE_FX_MAX_LANES];   /* t of each polarization and lane */
    int valid_s4;
    int commit_s4;
    int64_t group_s4[LFE_FX_MAX_LANES / 4];
    int valid_s5;
    int commit_s5;
    int64_t sum_s5;
    uint32_t gain_p_s5;
    uint32_t gain_i_s5;
    int shift_p_s5;
    int shift_i_s5;
    int valid_s6;
    int commit_s6;
    int64_t term_p_s6;                  /* Kp u and Ki u, LSB 2^-28 step */
    int64_t term_i_s6;

    int code;
    uint64_t phi;                       /* 35 bits */
    int64_t nu;

    int64_t avg_on;
    int64_t avg_mid;
    int locked;
    int lock_gained;
    int lock_lost;
    int gear_trk;

    int state;
    int remembered;                     /* state left for HOLDOVER */
    int return_entry;                   /* the next return is an entry to T_ACQ */
    uint32_t dwell;
    uint32_t unlock;
    uint32_t grace;
    uint32_t hold;
    uint32_t gap;
    int stale;
    int tap_init;
    int gate_clear;
    int fade_start;
    int fade_end;
    int hold_limit;
} lfe_fx_timing_t;

/* butterfly results by edge, 3 to 5 used, all arithmetic done at edge 3 */
typedef struct {
    int valid[6];
    int prev_valid[6];
    int touch[6];
    lfe_fx_lanes_t zx[6];
    lfe_fx_lanes_t zy[6];
    int sat_x[6];
    int sat_y[6];
} lfe_fx_pol_t;

/* tap accumulators of 22 bits, 10 of them below the tap LSB */
#define LFE_FX_ACC_FRAC 10
#define LFE_FX_ACC_MIN (-2047 * 1024)
#define LFE_FX_ACC_MAX (2048 * 1024 - 1)
#define LFE_FX_CMA_PAIRS 4
#define LFE_FX_CMA_K_MAX 131071
#define LFE_FX_CMA_FD_RESET (1 << 20)
#define LFE_FX_CMA_UPDATES_MAX (1 << 15)

/* complex value of two integer components */
typedef struct {
    int64_t re;
    int64_t im;
} lfe_fx_cplx_t;

/* samples of a pair, t = 2j + sample */
enum { LFE_FX_SAMPLE_CURRENT = 0, LFE_FX_SAMPLE_PREVIOUS = 1 };

/* one pair of one row at edges 6 and 7 */
typedef struct {
    lfe_fx_cplx_t z[2];                     /* row outputs by sample */
    lfe_fx_cplx_t v[2][2];                  /* scaled inputs [sample][x or y] */
    lfe_fx_cplx_t u[2][2];                  /* reference-weighted inputs [sample][x or y] */
} lfe_fx_cma_pair_in_t;

typedef struct {
    lfe_fx_cplx_t h[2];                     /* H_x and H_y */
    lfe_fx_cplx_t p;
    int64_t disp;                           /* d^2 of both samples */
    lfe_fx_cplx_t p_squared;
    int64_t power_product;                  /* (P_c >>> 4) (P_q >>> 4) */
} lfe_fx_cma_pair_out_t;

/* per-block data from the s2 clock to edge 6 */
typedef struct {
    lfe_fx_cplx_t v[LFE_FX_CMA_PAIRS][2][2];       /* scaled inputs [pair][sample][x or y] */
    lfe_fx_cplx_t u[2][LFE_FX_CMA_PAIRS][2][2];    /* [row][pair][sample][x or y], edge 5 */
    int commit;
    int ok;                                 /* mode at edge 3 not FROZEN */
    int sep;                                /* mode at edge 3 is DUAL */
    int mu_sep;
    int step;                               /* h = MU + E + 1 */
    int64_t monitor_dm;
    int64_t monitor_pp;                     /* P_X * P_Y */
    int64_t monitor_limit;                  /* FRAC * P_X * P_Y, edge 5 */
    int grad_drop;                          /* a load or re-init at edges 3 to 7 */
    int monitor_drop;                       /* a re-init at edges 3 to 7 */
} lfe_fx_cma_early_t;

/* per-block results from edge 6, carried to edge 8 */
typedef struct {
    int valid;
    int prev_valid;
    int usable;                             /* at least one usable pair */
    int commit;
    int ok;
    int step;
    int below;
    int grad_drop;
    int monitor_drop;
    lfe_fx_cplx_t grad[2][2];               /* G[row][x or y] */
    int64_t disp[2];                        /* D_r */
    lfe_fx_cplx_t stat_p[2];                /* S_r */
    int64_t stat_power[2];                  /* B_r */
} lfe_fx_cma_late_t;

typedef struct {
    int32_t acc[4][2];                      /* a, b, c, d by I and Q */
    uint32_t mode_cfg;                      /* active copies and the edge they load at */
    uint32_t cma_cfg_mu;                    /* 3, MU_ACQ, MU_TRK, MU_SEP */
    uint32_t sing_frac;                     /* 5 */
    uint32_t sing_count;                    /* 8 */
    uint32_t cma_cfg_avg;                   /* 8, SEP_SH and CONV_SH */
    uint32_t conv_cfg;                      /* 8 */

    lfe_fx_cplx_t tail_x;                   /* lane N - 1 of the slot before, raw */
    lfe_fx_cplx_t tail_y;
    lfe_fx_cplx_t tail_zx;                  /* lane N - 1 of the butterfly slot before */
    lfe_fx_cplx_t tail_zy;
    lfe_fx_cma_early_t s3;
    lfe_fx_cma_early_t s4;
    lfe_fx_cma_early_t s5;
    lfe_fx_cma_late_t s6;
    lfe_fx_cma_late_t s7;

    /* separation reference of each row */
    int ref_q_i[2];
    int ref_q_q[2];
    int ref_shift[2];                       /* s */
    int ref_kexp[2];
    int ref_kon[2];

    /* averages */
    lfe_fx_cplx_t avg_m[2];
    lfe_fx_cplx_t avg_f[2];
    int64_t avg_fd[2];
    int64_t avg_disp;                       /* AD */
    int primed;                             /* AD has had an update since its clear */
    uint32_t updates;                       /* U */
    int updated;                            /* the averages updated at the last edge */

    /* threshold compares of edge 9 */
    int evaluate;
    int low;
    int high;
    int held;
    int64_t rho_mag[2];
    int64_t rho_on[2];
    int64_t rho_off[2];

    uint32_t count;
    int singular;
    int converged;
    int converged_rise;
    int gate_open;
} lfe_fx_cma_t;

typedef struct {
    int x_valid;
    int y_valid;
    lfe_fx_lanes_t x;
    lfe_fx_lanes_t y;
} lfe_fx_egress_t;

typedef struct {
    int enable;
    uint32_t int_status;
    uint32_t int_enable;
    uint32_t shadow[LFE_FX_CFG_COUNT];
    uint32_t taps[4];                   /* packed {Q, I}, 24 bits */
    uint32_t counter[LFE_FX_COUNTERS];
    uint32_t snap_taps[4];
    uint32_t snap_code;
    uint32_t snap_nu;
    int busy_count;
    int commit_req;
    int reacquire;
    int ready;
} lfe_fx_csr_t;

typedef struct {
    int sync0;
    int sync1;
    lfe_fx_ingress_t ing;
    lfe_fx_level_t lvl;
    lfe_fx_timing_t tim;
    lfe_fx_pol_t pol;
    lfe_fx_cma_t cma;
    lfe_fx_egress_t egr;
    lfe_fx_csr_t csr;
} lfe_fx_state_t;

/* APB access of the current cycle, decoded once for eval and clock */
typedef struct {
    int access;         /* psel and penable */
    int complete;       /* access with pready */
    int write;
    uint32_t addr;
    uint32_t wdata;
    uint32_t wmask;     /* pstrb expanded to bits */
    int pready;
    int pslverr;
    uint32_t rdata;
} lfe_fx_apb_t;

struct lfe_fx {
    int lanes;
    lfe_fx_in_t in;
    lfe_fx_state_t cur;
    lfe_fx_state_t next;
};

/* Unit steps read the current state and the boundary signals of the cycle (w), and write
   the unit's own part of next. */
void lfe_fx_ingress_reset(lfe_fx_ingress_t *ing);
void lfe_fx_ingress_clock(const lfe_fx_t *fx, const lfe_fx_obs_t *w, lfe_fx_state_t *next);
void lfe_fx_ingress_observe(const lfe_fx_t *fx, lfe_fx_obs_t *w);
void lfe_fx_level_reset(lfe_fx_level_t *lvl);
void lfe_fx_level_clock(const lfe_fx_t *fx, const lfe_fx_obs_t *w, lfe_fx_state_t *next);
void lfe_fx_level_observe(const lfe_fx_t *fx, lfe_fx_obs_t *w);
void lfe_fx_timing_reset(lfe_fx_timing_t *tim);
void lfe_fx_timing_clock(const lfe_fx_t *fx, const lfe_fx_obs_t *w, lfe_fx_state_t *next);
void lfe_fx_timing_observe(const lfe_fx_t *fx, lfe_fx_obs_t *w);
void lfe_fx_pol_reset(lfe_fx_pol_t *pol);
void lfe_fx_pol_clock(const lfe_fx_t *fx, const lfe_fx_obs_t *w, lfe_fx_state_t *next);
void lfe_fx_pol_observe(const lfe_fx_t *fx, lfe_fx_obs_t *w);
void lfe_fx_cma_reset(lfe_fx_cma_t *cma);
void lfe_fx_cma_clock(const lfe_fx_t *fx, const lfe_fx_obs_t *w, lfe_fx_state_t *next);
void lfe_fx_cma_observe(const lfe_fx_t *fx, lfe_fx_obs_t *w);
void lfe_fx_egress_reset(lfe_fx_egress_t *egr);
void lfe_fx_egress_clock(const lfe_fx_t *fx, const lfe_fx_obs_t *w, lfe_fx_state_t *next);
void lfe_fx_egress_present(const lfe_fx_t *fx, lfe_fx_out_t *out);
void lfe_fx_csr_reset(lfe_fx_csr_t *csr);
void lfe_fx_csr_decode(const lfe_fx_t *fx, const lfe_fx_obs_t *w, lfe_fx_apb_t *apb);
void lfe_fx_csr_clock(const lfe_fx_t *fx, const lfe_fx_obs_t *w, const lfe_fx_apb_t *apb,
                      lfe_fx_state_t *next);
void lfe_fx_csr_observe(const lfe_fx_t *fx, lfe_fx_obs_t *w);
uint32_t lfe_fx_status_word(const lfe_fx_t *fx, const lfe_fx_obs_t *w);

/* unit arithmetic, exposed for the self-test */
int lfe_fx_log2_lanes(int lanes);
int lfe_fx_gardner_term(const int *i, const int *q);
int64_t lfe_fx_timing_scale(int64_t sum, uint32_t gain_word, int shift);
void lfe_fx_timing_filter(int max_step, int run, int64_t p, int64_t term_i, int *code,
                          uint64_t *phi, int64_t *nu);
int64_t lfe_fx_lock_average(int64_t avg, uint32_t power, int shift);
int lfe_fx_lock_compare(int64_t avg_on, int64_t avg_mid, int locked, uint32_t tlock);
extern const int lfe_fx_gain_mant[64];
extern const int lfe_fx_log2_frac[64];
int lfe_fx_level_log(uint32_t value);
int lfe_fx_norm_mant(int log);
int lfe_fx_tap0(int log);
int lfe_fx_dc_step(int dc, int block_sum, int lanes, int shift);
int lfe_fx_dc_code(int dc);
int lfe_fx_butterfly(lfe_fx_tap_t first, lfe_fx_tap_t second, int xi, int xq, int yi, int yq,
                     int *zi, int *zq);
int lfe_fx_cma_mode(uint32_t mode_cfg);
void lfe_fx_cma_present(const lfe_fx_cma_t *cma, uint32_t *taps);
int32_t lfe_fx_acc_load(int tap);
int32_t lfe_fx_acc_add(int32_t acc, int64_t delta);
void lfe_fx_cma_monitor(const uint32_t *taps, int64_t *dm, int64_t *pp);
void lfe_fx_cma_reference(lfe_fx_cplx_t m, int *q_i, int *q_q, int *shift);
void lfe_fx_cma_kexp(int q_i, int q_q, int shift, int *kexp, int *kon);
lfe_fx_cplx_t lfe_fx_cma_weight(int q_i, int q_q, lfe_fx_cplx_t v, int previous, int mu_sep);
int64_t lfe_fx_cma_kterm(int64_t power, int shift);
void lfe_fx_cma_pair(const lfe_fx_cma_pair_in_t *in, int k_on, int k_shift,
                     lfe_fx_cma_pair_out_t *out);

#ifdef __cplusplus
}
#endif

#endif
