/* Bit-exact fixed-point model of looper-FE, one step per clock */
#ifndef LFE_FX_H
#define LFE_FX_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LFE_FX_MAX_LANES 32
#define LFE_FX_CONV 4
#define LFE_FX_MAX_SAMPLES (2 * LFE_FX_MAX_LANES)
#define LFE_FX_SHADOWS 15               /* MODE_CFG to SING_CFG */

/* converters, in the order of s_axis_tdata */
enum {
    LFE_FX_XI = 0,
    LFE_FX_XQ = 1,
    LFE_FX_YI = 2,
    LFE_FX_YQ = 3
};

typedef struct lfe_fx lfe_fx_t;

/* port inputs of the current cycle */
typedef struct {
    int rst_n;
    int s_axis_tvalid;
    int8_t smp[LFE_FX_CONV][LFE_FX_MAX_SAMPLES]; /* converter c, sample m */
    int psel;
    int penable;
    int pwrite;
    uint32_t paddr;
    uint32_t pwdata;
    uint32_t pstrb;
    uint32_t pprot;
} lfe_fx_in_t;

/* one polarization in looper-CR's input format */
typedef struct {
    int8_t i[LFE_FX_MAX_LANES];
    int8_t q[LFE_FX_MAX_LANES];
} lfe_fx_lanes_t;

/* port outputs of the current cycle */
typedef struct {
    int m_axis_x_tvalid;
    lfe_fx_lanes_t x;
    int m_axis_y_tvalid;
    lfe_fx_lanes_t y;
    int phase_code;
    uint32_t prdata;
    int pready;
    int pslverr;
    int irq;
} lfe_fx_out_t;

/* unit-boundary signals of the current cycle, names as in lfe_top */
typedef struct {
    int in_reset;

    int ing_valid_s2;
    int ing_prev_valid_s2;
    int ing_touch_s2;
    int ing_commit_s2;
    int8_t ing_smp_s2[LFE_FX_CONV][LFE_FX_MAX_SAMPLES];
    int ing_running;
    int ing_missing;
    int ing_clip_count[LFE_FX_CONV];
    int ing_dc[LFE_FX_CONV];            /* signed codes */

    int lvl_settled;
    int lvl_fade;
    int lvl_log;
    int lvl_norm_mant;
    int lvl_norm_exp;
    int lvl_tap0;
    int lvl_y_gt_x;
    int lvl_pow_valid_s5;
    uint32_t lvl_pow_on_s5;
    uint32_t lvl_pow_mid_s5;

    int tim_code;
    uint32_t tim_nu;
    int tim_locked;
    int tim_gear_trk;
    int tim_lock_gained;
    int tim_lock_lost;
    int seq_state;
    int seq_hold;
    int seq_stale;
    int seq_tap_init;
    int seq_cma_run;
    int seq_gate_clear;
    int seq_fade_start;
    int seq_fade_end;
    int seq_hold_limit;

    int pol_valid_s5;
    int pol_prev_valid_s5;
    int pol_touch_s5;
    lfe_fx_lanes_t pol_zx_s5;
    lfe_fx_lanes_t pol_zy_s5;
    int pol_sat_x;
    int pol_sat_y;

    uint32_t cma_taps[4];               /* a, b, c, d, each {Q, I} in 24 bits */
    int cma_mode;
    int cma_converged;
    int cma_converged_rise;
    int cma_gate_open;
    int cma_singular;

    int csr_enable;
    int csr_commit_req;
    int csr_reacquire;
    uint32_t csr_cfg[LFE_FX_SHADOWS];   /* in address order */
    uint32_t csr_taps[4];
} lfe_fx_obs_t;

/* scalar ids of lfe_fx_obs_scalar() and the DPI accessor, new ids at the end */
enum {
    LFE_FX_IN_RESET = 0,
    LFE_FX_ING_VALID_S2,
    LFE_FX_ING_PREV_VALID_S2,
    LFE_FX_ING_TOUCH_S2,
    LFE_FX_ING_COMMIT_S2,
    LFE_FX_ING_RUNNING,
    LFE_FX_ING_MISSING,
    LFE_FX_ING_CLIP_COUNT,              /* packed, CLIP_W bits per converter, XI lowest */
    LFE_FX_ING_DC,                      /* packed, 8 bits per converter, XI lowest */
    LFE_FX_LVL_SETTLED,
    LFE_FX_LVL_FADE,
    LFE_FX_LVL_LOG,
    LFE_FX_LVL_NORM_MANT,
    LFE_FX_LVL_NORM_EXP,
    LFE_FX_LVL_TAP0,
    LFE_FX_LVL_Y_GT_X,
    LFE_FX_LVL_POW_VALID_S5,
    LFE_FX_LVL_POW_ON_S5,
    LFE_FX_LVL_POW_MID_S5,
    LFE_FX_TIM_CODE,
    LFE_FX_TIM_NU,
    LFE_FX_TIM_LOCKED,
    LFE_FX_TIM_GEAR_TRK,
    LFE_FX_TIM_LOCK_GAINED,
    LFE_FX_TIM_LOCK_LOST,
    LFE_FX_SEQ_STATE,
    LFE_FX_SEQ_HOLD,
    LFE_FX_SEQ_STALE,
    LFE_FX_SEQ_TAP_INIT,
    LFE_FX_SEQ_CMA_RUN,
    LFE_FX_SEQ_GATE_CLEAR,
    LFE_FX_SEQ_FADE_START,
    LFE_FX_SEQ_FADE_END,
    LFE_FX_SEQ_HOLD_LIMIT,
    LFE_FX_POL_VALID_S5,
    LFE_FX_POL_PREV_VALID_S5,
    LFE_FX_POL_TOUCH_S5,
    LFE_FX_POL_SAT_X,
    LFE_FX_POL_SAT_Y,
    LFE_FX_CMA_TAP_A,
    LFE_FX_CMA_TAP_B,
    LFE_FX_CMA_TAP_C,
    LFE_FX_CMA_TAP_D,
    LFE_FX_CMA_MODE,
    LFE_FX_CMA_CONVERGED,
    LFE_FX_CMA_CONVERGED_RISE,
    LFE_FX_CMA_GATE_OPEN,
    LFE_FX_CMA_SINGULAR,
    LFE_FX_CSR_ENABLE,
    LFE_FX_CSR_COMMIT_REQ,
    LFE_FX_CSR_REACQUIRE,
    LFE_FX_CSR_MODE_CFG,
    LFE_FX_CSR_TKP_ACQ,
    LFE_FX_CSR_TKI_ACQ,
    LFE_FX_CSR_TKP_TRK,
    LFE_FX_CSR_TKI_TRK,
    LFE_FX_CSR_TLOCK_CFG,
    LFE_FX_CSR_TDWELL,
    LFE_FX_CSR_LEVEL_CFG,
    LFE_FX_CSR_FADE_CFG,
    LFE_FX_CSR_HOLD_CFG,
    LFE_FX_CSR_DESKEW,
    LFE_FX_CSR_DC_CFG,
    LFE_FX_CSR_CMA_CFG,
    LFE_FX_CSR_CONV_CFG,
    LFE_FX_CSR_SING_CFG,
    LFE_FX_CSR_TAP_A,
    LFE_FX_CSR_TAP_B,
    LFE_FX_CSR_TAP_C,
    LFE_FX_CSR_TAP_D,
    LFE_FX_OBS_COUNT
};

/* vector ids for lfe_fx_obs_vector() and the DPI accessor */
enum {
    LFE_FX_VEC_ING_SMP_S2 = 0,          /* 64N bits, the layout of s_axis_tdata */
    LFE_FX_VEC_POL_ZX_S5,               /* 16N bits, looper-CR's input format */
    LFE_FX_VEC_POL_ZY_S5,
    LFE_FX_VEC_COUNT
};

/* sequencer states, as in STATUS.STATE */
enum {
    LFE_FX_ST_IDLE = 0,
    LFE_FX_ST_LEVEL = 1,
    LFE_FX_ST_T_ACQ = 2,
    LFE_FX_ST_T_TRACK = 3,
    LFE_FX_ST_HOLDOVER = 4
};

/* lanes must be 4, 8, 16 or 32, else NULL */
lfe_fx_t *lfe_fx_new(int lanes);
void lfe_fx_free(lfe_fx_t *fx);
int lfe_fx_lanes(const lfe_fx_t *fx);

/* CLIP_W of lfe_top, the bits of one clip or saturation count */
int lfe_fx_clip_width(int lanes);

/* rst_n low resets at once, as the asynchronous reset does */
void lfe_fx_set_inputs(lfe_fx_t *fx, const lfe_fx_in_t *in);

/* outputs from state and current inputs, state unchanged */
void lfe_fx_eval(const lfe_fx_t *fx, lfe_fx_out_t *out);

/* one rising edge with the current inputs */
void lfe_fx_clock(lfe_fx_t *fx);

void lfe_fx_observe(const lfe_fx_t *fx, lfe_fx_obs_t *obs);
uint32_t lfe_fx_obs_scalar(const lfe_fx_obs_t *obs, int lanes, int id);
/* signal name as in lfe_top and its width in bits, NULL and 0 for an unknown id */
const char *lfe_fx_obs_name(int id);
int lfe_fx_obs_width(int lanes, int id);

/* pack port vectors into 32-bit words, bit 0 of word 0 is bit 0 of the port */
void lfe_fx_pack_beat(int lanes, const int8_t smp[LFE_FX_CONV][LFE_FX_MAX_SAMPLES],
                      uint32_t *words);
void lfe_fx_unpack_beat(int lanes, const uint32_t *words,
                        int8_t smp[LFE_FX_CONV][LFE_FX_MAX_SAMPLES]);
void lfe_fx_pack_lanes(int lanes, const lfe_fx_lanes_t *pol, uint32_t *words);
/* packs ing_smp_s2, pol_zx_s5 or pol_zy_s5 and returns the width, 0 for an unknown id */
int lfe_fx_obs_vector(const lfe_fx_obs_t *obs, int lanes, int id, uint32_t *words);

#ifdef __cplusplus
}
#endif

#endif
