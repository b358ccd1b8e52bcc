/* Bit-exact fixed-point model of looper-CR, one step per clock */
#ifndef LCR_FX_H
#define LCR_FX_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define LCR_FX_MAX_LANES 32

typedef struct lcr_fx lcr_fx_t;

/* port inputs of the current cycle */
typedef struct {
    int rst_n;
    int s_axis_tvalid;
    int8_t in_i[LCR_FX_MAX_LANES];      /* tdata[16k+7:16k] */
    int8_t in_q[LCR_FX_MAX_LANES];      /* tdata[16k+15:16k+8] */
    int m_axis_tready;
    int psel;
    int penable;
    int pwrite;
    uint32_t paddr;
    uint32_t pwdata;
    uint32_t pstrb;
    uint32_t pprot;
    int pps;
} lcr_fx_in_t;

/* port outputs of the current cycle, half 0 is the older beat */
typedef struct {
    int m_axis_tvalid;
    int beats;                          /* 0, 1 or 2 beats presented */
    uint8_t bit[2][LCR_FX_MAX_LANES];
    uint8_t soft[2][LCR_FX_MAX_LANES];
    uint8_t erased[2][LCR_FX_MAX_LANES];
    uint8_t status[2];                  /* tuser[N+7:N] of each half */
    uint64_t tkeep;
    uint32_t prdata;
    int pready;
    int pslverr;
    int irq;
} lcr_fx_out_t;

/* one slot as it sits in a stage register */
typedef struct {
    int valid;
    int first;
    int gap;
    int commit;
    uint64_t blk;
    int i[LCR_FX_MAX_LANES];
    int q[LCR_FX_MAX_LANES];
} lcr_fx_slot_obs_t;

/* unit-boundary registers of the current cycle */
typedef struct {
    lcr_fx_slot_obs_t ing_s1;           /* raw 8-bit samples */
    int ing_running;
    int ing_missing;
    uint64_t ing_blkcnt;
    uint64_t ing_pps_capture;
    int ing_pps_event;

    lcr_fx_slot_obs_t agc_s3;           /* 10-bit samples */
    int agc_settled;
    int agc_gain;                       /* G, signed */

    uint32_t nco_phase;
    uint32_t nco_freq;

    lcr_fx_slot_obs_t rot_s5;           /* 10-bit samples */

    uint32_t pll_delta;
    int pll_sens_s6[LCR_FX_MAX_LANES];  /* s of each lane, signed */
    int pll_power_s6[LCR_FX_MAX_LANES]; /* b, 0 to 8192 */
    int pll_cross_s6[LCR_FX_MAX_LANES]; /* c, -8176 to 8192 */
    int pll_sens_sum_s7;                /* S, signed */
    uint64_t pll_nu;                    /* low 48 bits */
    int pll_state;
    int pll_gear_trk;
    int pll_lock_clear;

    int dec_locked;
    int dec_lock_gained;
    int dec_lock_lost;
    int dec_slip;
    int dec_slip_neg;
    int dec_drop;
    int dec_overflow;

    int obuf_count;
    int in_reset;                       /* internal reset still asserted */

    int csr_commit_req;
    int csr_reacquire;
    int csr_ovf_clear;
    int obuf_shown;                     /* beats on the port, held while stalled */

    uint32_t dop_f_eph;
    int dop_applied;
    int dop_late;
    int dop_count;
    int dop_full;
    int dop_empty;

    uint32_t fll_f_fll;
    int fll_handoff_req;
    uint32_t fll_handoff_step;
    uint32_t fll_estimate;
    int fll_update;

    int pll_handoff_ack;                /* combinational, from the current registers */
    int pll_hold;
    int pll_stale;
    int pll_agc_restart;
    int pll_fll_restart;

    int agc_fade;
    int agc_fade_start;
    int agc_fade_end;
} lcr_fx_obs_t;

/* scalar ids for lcr_fx_obs_scalar() and the DPI accessor */
enum {
    LCR_FX_ING_VALID_S1 = 0,
    LCR_FX_ING_FIRST_S1,
    LCR_FX_ING_GAP_S1,
    LCR_FX_ING_COMMIT_S1,
    LCR_FX_ING_BLK_S1_LO,
    LCR_FX_ING_BLK_S1_HI,
    LCR_FX_ING_RUNNING,
    LCR_FX_ING_MISSING,
    LCR_FX_ING_BLKCNT_LO,
    LCR_FX_ING_BLKCNT_HI,
    LCR_FX_ING_PPS_CAPTURE_LO,
    LCR_FX_ING_PPS_CAPTURE_HI,
    LCR_FX_ING_PPS_EVENT,
    LCR_FX_AGC_VALID_S3,
    LCR_FX_AGC_FIRST_S3,
    LCR_FX_AGC_GAP_S3,
    LCR_FX_AGC_COMMIT_S3,
    LCR_FX_AGC_BLK_S3_LO,
    LCR_FX_AGC_BLK_S3_HI,
    LCR_FX_AGC_SETTLED,
    LCR_FX_AGC_GAIN,
    LCR_FX_NCO_PHASE,
    LCR_FX_NCO_FREQ,
    LCR_FX_ROT_VALID_S5,
    LCR_FX_ROT_FIRST_S5,
    LCR_FX_ROT_GAP_S5,
    LCR_FX_ROT_COMMIT_S5,
    LCR_FX_ROT_BLK_S5_LO,
    LCR_FX_ROT_BLK_S5_HI,
    LCR_FX_PLL_DELTA,
    LCR_FX_PLL_NU_LO,                   /* nu[31:0] */
    LCR_FX_PLL_NU_HI,                   /* nu[47:32] */
    LCR_FX_PLL_STATE,
    LCR_FX_PLL_GEAR_TRK,
    LCR_FX_PLL_LOCK_CLEAR,
    LCR_FX_DEC_LOCKED,
    LCR_FX_DEC_LOCK_GAINED,
    LCR_FX_DEC_LOCK_LOST,
    LCR_FX_DEC_SLIP,
    LCR_FX_DEC_SLIP_NEG,
    LCR_FX_DEC_DROP,
    LCR_FX_DEC_OVERFLOW,
    LCR_FX_OBUF_COUNT,
    LCR_FX_IN_RESET,
    LCR_FX_CSR_COMMIT_REQ,
    LCR_FX_CSR_REACQUIRE,
    LCR_FX_CSR_OVF_CLEAR,
    LCR_FX_OBUF_SHOWN,
    LCR_FX_DOP_F_EPH,
    LCR_FX_DOP_APPLIED,
    LCR_FX_DOP_LATE,
    LCR_FX_DOP_COUNT,
    LCR_FX_DOP_FULL,
    LCR_FX_DOP_EMPTY,
    LCR_FX_FLL_F_FLL,
    LCR_FX_FLL_HANDOFF_REQ,
    LCR_FX_FLL_HANDOFF_STEP,
    LCR_FX_FLL_ESTIMATE,
    LCR_FX_FLL_UPDATE,
    LCR_FX_PLL_HANDOFF_ACK,
    LCR_FX_PLL_HOLD,
    LCR_FX_PLL_STALE,
    LCR_FX_PLL_AGC_RESTART,
    LCR_FX_PLL_FLL_RESTART,
    LCR_FX_AGC_FADE,
    LCR_FX_AGC_FADE_START,
    LCR_FX_AGC_FADE_END,
    LCR_FX_PLL_SENS_SUM_S7,             /* sign-extended to 32 bits */
    LCR_FX_OBS_COUNT
};

/* sequencer states, as in STATUS.STATE */
enum {
    LCR_FX_ST_IDLE = 0,
    LCR_FX_ST_AGC = 1,
    LCR_FX_ST_FLL = 2,
    LCR_FX_ST_PLL_ACQ = 3,
    LCR_FX_ST_TRACK = 4,
    LCR_FX_ST_HOLDOVER = 5
};

/* lanes must be a power of two from 8 to LCR_FX_MAX_LANES, else NULL */
lcr_fx_t *lcr_fx_new(int lanes);
void lcr_fx_free(lcr_fx_t *fx);
int lcr_fx_lanes(const lcr_fx_t *fx);

/* rst_n low resets at once, as the asynchronous reset does */
void lcr_fx_set_inputs(lcr_fx_t *fx, const lcr_fx_in_t *in);

/* outputs from state and current inputs, state unchanged */
void lcr_fx_eval(const lcr_fx_t *fx, lcr_fx_out_t *out);

/* one rising edge with the current inputs */
void lcr_fx_clock(lcr_fx_t *fx);

void lcr_fx_observe(const lcr_fx_t *fx, lcr_fx_obs_t *obs);
uint32_t lcr_fx_obs_scalar(const lcr_fx_obs_t *obs, int id);

/* pack port vectors into 32-bit words, bit 0 of word 0 is bit 0 of the port */
void lcr_fx_pack_tdata(int lanes, const lcr_fx_out_t *out, uint32_t *words);
void lcr_fx_pack_tuser(int lanes, const lcr_fx_out_t *out, uint32_t *words);

/* lane k at [16k+15:16k] (8-bit) or [20k+19:20k] (10-bit), I low */
void lcr_fx_pack_slot(int lanes, int sample_bits, const lcr_fx_slot_obs_t *slot,
                      uint32_t *words);
/* lane k at [width k + width - 1 : width k], two's complement */
void lcr_fx_pack_lanes(int lanes, int width, const int *values, uint32_t *words);
void lcr_fx_unpack_tdata(int lanes, const uint32_t *words, lcr_fx_in_t *in);

#ifdef __cplusplus
}
#endif

#endif
