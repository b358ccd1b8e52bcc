/* looper-CR fixed-point model internals, shared by the unit files */
#ifndef LCR_FX_INT_H
#define LCR_FX_INT_H

#include <stdint.h>

#include "lcr_fx.h"

#ifdef __cplusplus
extern "C" {
#endif

/* register map */
#define LCR_FX_ID_VALUE 0x4C435201u

#define LCR_FX_REG_ID 0x000u
#define LCR_FX_REG_CTRL 0x004u
#define LCR_FX_REG_CMD 0x008u
#define LCR_FX_REG_STATUS 0x00Cu
#define LCR_FX_REG_INT_STATUS 0x010u
#define LCR_FX_REG_INT_ENABLE 0x014u
#define LCR_FX_REG_LOOP_CFG 0x020u
#define LCR_FX_REG_DECIDE_CFG 0x050u
#define LCR_FX_REG_FREQ_CLAMP 0x068u
#define LCR_FX_REG_DQ_START_LO 0x080u
#define LCR_FX_REG_DQ_START_HI 0x084u
#define LCR_FX_REG_DQ_FREQ 0x088u
#define LCR_FX_REG_DQ_RATE 0x08Cu
#define LCR_FX_REG_CNT_MISSING 0x0C0u
#define LCR_FX_REG_CNT_LOCK_LOSS 0x0D0u
#define LCR_FX_REG_CNT_FADE 0x0D4u
#define LCR_FX_REG_CNT_LATE 0x0D8u
#define LCR_FX_REG_BLK_LO 0x0E0u
#define LCR_FX_REG_BLK_HI 0x0E4u
#define LCR_FX_REG_PPS_LO 0x0E8u
#define LCR_FX_REG_PPS_HI 0x0ECu
#define LCR_FX_REG_OBS_FREQ 0x100u
#define LCR_FX_REG_OBS_NU 0x104u
#define LCR_FX_REG_OBS_FFLL 0x108u
#define LCR_FX_REG_OBS_FEPH 0x10Cu
#define LCR_FX_REG_OBS_GAIN 0x110u
#define LCR_FX_REG_OBS_PHASE 0x114u

#define LCR_FX_CMD_COMMIT 0x01u
#define LCR_FX_CMD_REACQUIRE 0x02u
#define LCR_FX_CMD_DQ_PUSH 0x04u
#define LCR_FX_CMD_DQ_FLUSH 0x08u
#define LCR_FX_CMD_OVF_CLEAR 0x10u
#define LCR_FX_CMD_ERR_CLEAR 0x20u
#define LCR_FX_CMD_CNT_CLEAR 0x40u

#define LCR_FX_INT_LOCK_GAINED 0
#define LCR_FX_INT_LOCK_LOST 1
#define LCR_FX_INT_FADE_START 2
#define LCR_FX_INT_FADE_END 3
#define LCR_FX_INT_MISSING 4
#define LCR_FX_INT_OVERFLOW 5
#define LCR_FX_INT_DQ_EVENT 6
#define LCR_FX_INT_PPS 7
#define LCR_FX_INT_COMMIT_DONE 8
#define LCR_FX_INT_SLIP 9
#define LCR_FX_INT_MASK 0x3FFu

#define LCR_FX_TU_LOCKED 0
#define LCR_FX_TU_HOLDOVER 1
#define LCR_FX_TU_SLIP 2
#define LCR_FX_TU_SLIP_NEG 3
#define LCR_FX_TU_GAP_IN 4
#define LCR_FX_TU_GAP_OUT 5
#define LCR_FX_TU_FIRST 6

#define LCR_FX_OBUF_DEPTH 8
#define LCR_FX_COMMIT_CLOCKS 8
#define LCR_FX_DELTA_HISTORY 5
#define LCR_FX_LOCK_FILL_MAX 0xFFFFu

#define LCR_FX_DQ_DEPTH 8
#define LCR_FX_EPH_FRAC 20
#define LCR_FX_FADE_W 18
#define LCR_FX_REF_FRAC 15
#define LCR_FX_FLL_ACC_W 40
#define LCR_FX_FLL_STEPS 16
#define LCR_FX_FLL_SOLVE_CLOCKS 20
#define LCR_FX_FLL_GUARD_CLOCKS 6

enum {
    LCR_FX_CNT_MISSING = 0,
    LCR_FX_CNT_DROPPED,
    LCR_FX_CNT_SLIP_POS,
    LCR_FX_CNT_SLIP_NEG,
    LCR_FX_CNT_LOCK_LOSS,
    LCR_FX_CNT_FADE,
    LCR_FX_CNT_LATE,
    LCR_FX_COUNTERS
};

/* shadow registers, in address order from LOOP_CFG */
enum {
    LCR_FX_CFG_LOOP = 0,
    LCR_FX_CFG_KP_ACQ,
    LCR_FX_CFG_KI_ACQ,
    LCR_FX_CFG_KP_TRK,
    LCR_FX_CFG_KI_TRK,
    LCR_FX_CFG_COMP,
    LCR_FX_CFG_GEAR_DWELL,
    LCR_FX_CFG_ACQ_TIMEOUT,
    LCR_FX_CFG_UNLOCK_N,
    LCR_FX_CFG_AGC_TARGET,
    LCR_FX_CFG_AGC_LOOP,
    LCR_FX_CFG_LOCK,
    LCR_FX_CFG_DECIDE,
    LCR_FX_CFG_FADE,
    LCR_FX_CFG_FADE_EXIT,
    LCR_FX_CFG_HOLD,
    LCR_FX_CFG_FLL,
    LCR_FX_CFG_FLL_THRESH,
    LCR_FX_CFG_FREQ_CLAMP,
    LCR_FX_CFG_COUNT
};

typedef struct {
    uint32_t reg[LCR_FX_CFG_COUNT];
} lcr_fx_cfg_t;

extern const uint32_t lcr_fx_cfg_reset[LCR_FX_CFG_COUNT];
extern const uint32_t lcr_fx_cfg_mask[LCR_FX_CFG_COUNT];

/* resets of AGC_TARGET and LOCK_CFG for a lane count, lcr_fx_cfg_reset holds those for 32 */
uint32_t lcr_fx_agc_target_reset(int lanes);
uint32_t lcr_fx_lock_cfg_reset(int lanes);

static inline uint32_t lcr_fx_field(uint32_t value, int lsb, int width)
{
    return (value >> lsb) & ((1u << width) - 1u);
}

/* sideband of a slot, with the active configuration it is processed with */
typedef struct {
    int valid;
    int first;
    int gap;
    int commit;
    uint64_t blk;
    lcr_fx_cfg_t cfg;
} lcr_fx_tag_t;

typedef struct {
    uint8_t bit[LCR_FX_MAX_LANES];
    uint8_t soft[LCR_FX_MAX_LANES];
    uint8_t erased[LCR_FX_MAX_LANES];
    uint8_t status;
} lcr_fx_beat_t;

typedef struct {
    uint64_t blkcnt;
    int running;
    int gap_pending;
    int missing;
    lcr_fx_cfg_t active;
    lcr_fx_tag_t s1;
    int in_i[LCR_FX_MAX_LANES];
    int in_q[LCR_FX_MAX_LANES];
    int pps_meta;
    int pps_sync;
    int pps_last;
    uint64_t pps_capture;
    int pps_event;
} lcr_fx_ingress_t;

typedef struct {
    int gain;
    lcr_fx_tag_t s2;
    int shift_s2;
    int64_t prod_i[LCR_FX_MAX_LANES];
    int64_t prod_q[LCR_FX_MAX_LANES];
    int64_t lane_power[LCR_FX_MAX_LANES];
    lcr_fx_tag_t s3;
    int out_i[LCR_FX_MAX_LANES];
    int out_q[LCR_FX_MAX_LANES];
    int64_t power;
    uint32_t settle_count;
    int settled;
    int fade_valid;                     /* edge-4 inputs of the fade detector, registered */
    int fade_log2;
    int fade_settled_rise;
    int fade_lock_gained;
    int fade_clear;
    uint32_t fade_cfg;
    uint32_t fade_exit_cfg;
    int64_t fade_avg;                   /* FA, 2^-10 log2 units */
    int64_t fade_ref;                   /* REF with LCR_FX_REF_FRAC more fraction bits */
    int ref_valid;
    int fade;
    uint32_t exit_count;
    int fade_start;
    int fade_end;
} lcr_fx_agc_t;

typedef struct {
    uint64_t start;
    uint32_t freq;
    int32_t rate;
} lcr_fx_segment_t;

typedef struct {
    uint64_t acc;                       /* 52 bits, LSB 2^-52 */
    int32_t rate;
    lcr_fx_segment_t queue[LCR_FX_DQ_DEPTH];
    int count;
    int applied;
    int late;
} lcr_fx_doppler_t;

/* FLL window phases */
enum {
    LCR_FX_FLL_ACCUMULATE = 0,
    LCR_FX_FLL_SOLVE,                   /* window closed, update and guard edges pending */
    LCR_FX_FLL_STOPPED                  /* hand-off requested */
};

typedef struct {
    lcr_fx_tag_t s6;
    int pair_re[LCR_FX_MAX_LANES];      /* u' of each lane */
    int pair_im[LCR_FX_MAX_LANES];
    int last_re;                        /* reduced lane N-1 of the slot one clock earlier */
    int last_im;
    int last_valid;
    lcr_fx_tag_t s7;
    int64_t block_zr;
    int64_t block_zi;
    int64_t block_zm;
    int64_t zr;
    int64_t zi;
    int64_t zm;
    uint32_t slots;                     /* valid slots in the open window */
    int first;                          /* the open window is the first after entry */
    int phase;
    int solve_first;                    /* the closed window was the first */
    int64_t solve_zr;
    int64_t solve_zi;
    int64_t solve_zm;
    int since_full;                     /* edges since the window closed */
    int handoff_count;
    int32_t f_fll;
    int handoff_req;
    int32_t handoff_step;
    int32_t estimate;
    int update;
} lcr_fx_fll_t;

typedef struct {
    uint32_t phase;
    uint32_t freq;
    int idx_s3[LCR_FX_MAX_LANES];
    lcr_fx_tag_t s4;
    int64_t sum_i[LCR_FX_MAX_LANES];
    int64_t sum_q[LCR_FX_MAX_LANES];
    lcr_fx_tag_t s5;
    int out_i[LCR_FX_MAX_LANES];
    int out_q[LCR_FX_MAX_LANES];
} lcr_fx_nco_rot_t;

typedef struct {
    lcr_fx_tag_t s6;
    int eps[LCR_FX_MAX_LANES];
    int sens[LCR_FX_MAX_LANES];         /* s, which is also the lock detector's a */
    int power[LCR_FX_MAX_LANES];        /* b */
    int cross[LCR_FX_MAX_LANES];        /* c */
    lcr_fx_tag_t s7;
    int64_t error_sum;
    int64_t sens_sum;
    int32_t delta[LCR_FX_DELTA_HISTORY];   /* delta[0] is pll_delta */
    int64_t nu_step[LCR_FX_DELTA_HISTORY]; /* dv of the same slots */
    int64_t nu;                             /* 48 bits, sign-extended */
    int state;
    int gear_trk;
    int lock_clear;
    uint32_t dwell_count;
    uint32_t timeout_count;
    uint32_t unlock_count;
    int lock_gained;
    int remembered;                     /* state before HOLDOVER */
    int deferred;                       /* reacquire cause seen in HOLDOVER */
    uint32_t hold_count;
    uint32_t grace_left;
    int stale;
    int agc_restart;
    int fll_restart;
} lcr_fx_pll_t;

typedef struct {
    lcr_fx_tag_t s6;
    int hard[LCR_FX_MAX_LANES];
    int rel[LCR_FX_MAX_LANES];
    int sym_erased[LCR_FX_MAX_LANES];
    int pred_hard;
    int pred_rel;
    int pred_erased;
    lcr_fx_tag_t s7;
    lcr_fx_beat_t beat_s7;
    int64_t sum_a;
    int64_t sum_b;
    int64_t sum_c;
    int64_t la;
    int64_t lb;
    int64_t sr;
    int64_t si;
    uint32_t lock_fill;                 /* updates since the clear, saturating */
    int locked;
    int lock_gained;
    int lock_lost;
    int slip;
    int slip_neg;
    int slip_pending;
    int slip_pending_neg;
    int slip_arm;
    int slip_arm_neg;
    lcr_fx_beat_t obuf[LCR_FX_OBUF_DEPTH];
    int obuf_count;
    int shown;                          /* beats presented, held while stalled */
    int gap_out_pending;
    int drop;
    int overflow;
} lcr_fx_decide_t;

typedef struct {
    int enable;
    uint32_t int_status;
    uint32_t int_enable;
    lcr_fx_cfg_t shadow;
    uint32_t counter[LCR_FX_COUNTERS];
    uint32_t blk_snapshot;
    uint32_t pps_snapshot;
    int busy_count;
    int commit_request;
    int reacquire;
    int ovf_clear;
    int pready;
    uint32_t dq_start_lo;
    uint32_t dq_start_hi;
    uint32_t dq_freq;
    uint32_t dq_rate;
    int dq_push;
    int dq_flush;
    int dq_error;
} lcr_fx_csr_t;

typedef struct {
    int sync0;
    int sync1;
    lcr_fx_ingress_t ing;
    lcr_fx_agc_t agc;
    lcr_fx_doppler_t dop;
    lcr_fx_nco_rot_t nco;
    lcr_fx_fll_t fll;
    lcr_fx_pll_t pll;
    lcr_fx_decide_t dec;
    lcr_fx_csr_t csr;
} lcr_fx_state_t;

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
    int refused;        /* DQ_PUSH to a full queue */
    uint32_t rdata;
} lcr_fx_apb_t;

struct lcr_fx {
    int lanes;
    lcr_fx_in_t in;
    lcr_fx_state_t cur;
    lcr_fx_state_t next;
};

/* fixed-point helpers, exact for every value the model forms */
static inline int64_t lcr_fx_asr(int64_t v, int s)
{
    return v >= 0 ? v >> s : -((-(v + 1)) >> s) - 1;
}

static inline int64_t lcr_fx_rnd(int64_t v, int s)
{
    return s <= 0 ? v : lcr_fx_asr(v + ((int64_t)1 << (s - 1)), s);
}

static inline int64_t lcr_fx_sat(int64_t v, int w)
{
    int64_t hi = ((int64_t)1 << (w - 1)) - 1;
    int64_t lo = -((int64_t)1 << (w - 1));
    return v > hi ? hi : (v < lo ? lo : v);
}

static inline int64_t lcr_fx_wrap(int64_t v, int w)
{
    uint64_t mask = (w >= 64) ? ~(uint64_t)0 : (((uint64_t)1 << w) - 1u);
    uint64_t u = (uint64_t)v & mask;
    if (w < 64 && (u >> (w - 1)) & 1u)
        u |= ~mask;
    return (int64_t)u;
}

/* constant tables, filled by lcr_fx_tables_init() */
extern int lcr_fx_gain_mant[64];
extern int lcr_fx_log2_frac[64];
extern int lcr_fx_sin_q[256];
extern int lcr_fx_cos_q[256];
extern int lcr_fx_tanh[64];
extern int32_t lcr_fx_fll_atan[LCR_FX_FLL_STEPS];
void lcr_fx_tables_init(void);
void lcr_fx_agc_tables_init(void);
void lcr_fx_nco_rot_tables_init(void);
void lcr_fx_pll_tables_init(void);
void lcr_fx_fll_tables_init(void);

/* unit arithmetic, exposed for the self-test */
int lcr_fx_agc_apply(int x, int gain);
int lcr_fx_agc_log2(int64_t power);
int lcr_fx_agc_step(int gain, int64_t power, uint32_t agc_target, int mu, int *error);
void lcr_fx_trig(int idx, int *c, int *s);
void lcr_fx_rotate(int xi, int xq, int idx, int *yi, int *yq);
uint32_t lcr_fx_lane_index(uint32_t phase);
int lcr_fx_pll_eps(int i, int q, int linear);
int lcr_fx_pll_sens(int i, int q);
int lcr_fx_pll_power(int i, int q);
int lcr_fx_pll_cross(int i, int q);
int64_t lcr_fx_pll_scaled_sens(int64_t sens_sum, int comp_m, uint32_t gain);
int64_t lcr_fx_pll_scaled_error(int64_t error_sum, int64_t scaled_sens, int64_t dsum, uint32_t gain);
int64_t lcr_fx_pll_dsum(const int32_t *delta, const int64_t *nu_step, int lanes);
void lcr_fx_pll_filter(int64_t error_sum, int64_t sens_sum, int64_t dsum, int comp_m, uint32_t kp,
                       uint32_t ki, int32_t *delta, int64_t *nu_step);
int64_t lcr_fx_pll_nu_step(int64_t nu, int64_t nu_step, int32_t f_fll, uint32_t clamp);
int64_t lcr_fx_pll_handoff_nu(int64_t nu, int32_t f_fll, int32_t step, uint32_t clamp);
int lcr_fx_pll_handoff_ack(const lcr_fx_state_t *st);
void lcr_fx_fade_step(lcr_fx_agc_t *agc, const lcr_fx_agc_t *cur, int valid, int power_log2,
                     uint32_t fade_cfg, uint32_t exit_cfg, int take);
int lcr_fx_fll_reduce(int x);
void lcr_fx_fll_pair(int re, int im, int prev_re, int prev_im, int *pair_re, int *pair_im);
int32_t lcr_fx_fll_cordic(int64_t zr, int64_t zi);
int32_t lcr_fx_fll_estimate(int64_t zr, int64_t zi);
int lcr_fx_fll_gate(int64_t zr, int64_t zi, int64_t zm, uint32_t gate);
int32_t lcr_fx_fll_clamp(int64_t f_fll, int64_t nu, uint32_t clamp);
uint32_t lcr_fx_fll_window_slots(int win, int lanes);
uint32_t lcr_fx_doppler_f_eph(const lcr_fx_doppler_t *dop);

/* unit steps: read cur, write the unit's own part of next */
void lcr_fx_ingress_reset(lcr_fx_ingress_t *ing);
void lcr_fx_ingress_clock(const lcr_fx_t *fx, lcr_fx_state_t *next);
void lcr_fx_agc_reset(lcr_fx_agc_t *agc);
void lcr_fx_agc_clock(const lcr_fx_t *fx, lcr_fx_state_t *next);
void lcr_fx_nco_rot_reset(lcr_fx_nco_rot_t *nco);
void lcr_fx_nco_rot_clock(const lcr_fx_t *fx, lcr_fx_state_t *next);
void lcr_fx_doppler_reset(lcr_fx_doppler_t *dop);
void lcr_fx_doppler_clock(const lcr_fx_t *fx, lcr_fx_state_t *next);
void lcr_fx_fll_reset(lcr_fx_fll_t *fll);
void lcr_fx_fll_clock(const lcr_fx_t *fx, lcr_fx_state_t *next);
void lcr_fx_pll_reset(lcr_fx_pll_t *pll);
void lcr_fx_pll_clock(const lcr_fx_t *fx, lcr_fx_state_t *next);
void lcr_fx_decide_reset(lcr_fx_decide_t *dec);
void lcr_fx_decide_clock(const lcr_fx_t *fx, lcr_fx_state_t *next);
void lcr_fx_decide_present(const lcr_fx_t *fx, lcr_fx_out_t *out);
void lcr_fx_csr_reset(lcr_fx_csr_t *csr);
void lcr_fx_csr_decode(const lcr_fx_t *fx, lcr_fx_apb_t *apb);
void lcr_fx_csr_clock(const lcr_fx_t *fx, const lcr_fx_apb_t *apb, lcr_fx_state_t *next);

#ifdef __cplusplus
}
#endif

#endif
