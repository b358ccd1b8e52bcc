/* DPI glue of the top-level testbench: model, channel, loop coefficients and register map */
#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#include "lcr_channel.h"
#include "lcr_coeffs.h"
#include "lcr_fx.h"
#include "lcr_regs.h"

#define TWO_PI 6.283185307179586
#define HISTORY 4096

/* Fixed-point model */

typedef struct {
    lcr_fx_t *fx;
    int lanes;
    lcr_fx_in_t in;
    lcr_fx_out_t out;
    lcr_fx_obs_t obs;
} tb_model;

void *lcr_tb_model_new(int lanes)
{
    tb_model *m = calloc(1, sizeof(*m));

    if (!m)
        return NULL;
    m->fx = lcr_fx_new(lanes);
    if (!m->fx) {
        free(m);
        return NULL;
    }
    m->lanes = lanes;
    return m;
}

int lcr_tb_model_obs_count(void)
{
    return LCR_FX_OBS_COUNT;
}

/* Inputs as the DUT sees them in this cycle, then outputs and unit boundaries. */
void lcr_tb_model_sample(void *handle, int rst_n, int tvalid, const svBitVecVal *tdata,
                         int tready, int psel, int penable, int pwrite, int paddr,
                         int pwdata, int pstrb, int pprot, int pps)
{
    tb_model *m = handle;
    uint32_t words[LCR_FX_MAX_LANES / 2];

    for (int k = 0; k < m->lanes / 2; k++)
        words[k] = tdata[k];
    memset(&m->in, 0, sizeof(m->in));
    lcr_fx_unpack_tdata(m->lanes, words, &m->in);
    m->in.rst_n = rst_n;
    m->in.s_axis_tvalid = tvalid;
    m->in.m_axis_tready = tready;
    m->in.psel = psel;
    m->in.penable = penable;
    m->in.pwrite = pwrite;
    m->in.paddr = (uint32_t)paddr;
    m->in.pwdata = (uint32_t)pwdata;
    m->in.pstrb = (uint32_t)pstrb;
    m->in.pprot = (uint32_t)pprot;
    m->in.pps = pps;

    lcr_fx_set_inputs(m->fx, &m->in);
    lcr_fx_eval(m->fx, &m->out);
    lcr_fx_observe(m->fx, &m->obs);
}

void lcr_tb_model_outputs(void *handle, int *tvalid, svBitVecVal *tdata, svBitVecVal *tuser,
                          svBitVecVal *tkeep, int *prdata, int *pready, int *pslverr, int *irq)
{
    tb_model *m = handle;
    uint32_t words[(10 * LCR_FX_MAX_LANES + 31) / 32];
    int n_tdata = (10 * m->lanes + 31) / 32;
    int n_tuser = (2 * (m->lanes + 8) + 31) / 32;
    int n_tkeep = (10 * m->lanes / 8 + 31) / 32;

    *tvalid = m->out.m_axis_tvalid;
    memset(words, 0, sizeof(words));
    lcr_fx_pack_tdata(m->lanes, &m->out, words);
    for (int k = 0; k < n_tdata; k++)
        tdata[k] = words[k];
    memset(words, 0, sizeof(words));
    lcr_fx_pack_tuser(m->lanes, &m->out, words);
    for (int k = 0; k < n_tuser; k++)
        tuser[k] = words[k];
    for (int k = 0; k < n_tkeep; k++)
        tkeep[k] = (uint32_t)(m->out.tkeep >> (32 * k));
    *prdata = (int)m->out.prdata;
    *pready = m->out.pready;
    *pslverr = m->out.pslverr;
    *irq = m->out.irq;
}

int lcr_tb_model_scalar(void *handle, int id)
{
    tb_model *m = handle;

    return (int)lcr_fx_obs_scalar(&m->obs, id);
}

/* stage 0 ingress (8-bit samples), 1 AGC and 2 rotator (10-bit samples) */
void lcr_tb_model_slot(void *handle, int stage, svBitVecVal *data)
{
    tb_model *m = handle;
    const lcr_fx_slot_obs_t *slot = stage == 0 ? &m->obs.ing_s1
                                  : stage == 1 ? &m->obs.agc_s3 : &m->obs.rot_s5;
    uint32_t words[(20 * LCR_FX_MAX_LANES) / 32];
    int bits = stage == 0 ? 8 : 10;
    int n_words = (20 * m->lanes + 31) / 32;

    memset(words, 0, sizeof(words));
    lcr_fx_pack_slot(m->lanes, bits, slot, words);
    for (int k = 0; k < n_words; k++)
        data[k] = words[k];
}

/* lcr_pll lane terms: 0 s and 1 b in 14 bits, 2 c in 15 bits, lane k at width * k */
void lcr_tb_model_pll_lanes(void *handle, int which, svBitVecVal *data)
{
    tb_model *m = handle;
    const int *values = which == 0 ? m->obs.pll_sens_s6
                      : which == 1 ? m->obs.pll_power_s6 : m->obs.pll_cross_s6;
    uint32_t words[(20 * LCR_FX_MAX_LANES) / 32];
    int width = which == 2 ? 15 : 14;
    int n_words = (width * m->lanes + 31) / 32;

    lcr_fx_pack_lanes(m->lanes, width, values, words);
    for (int k = 0; k < n_words; k++)
        data[k] = words[k];
}

/* lcr_pll's S at edge 7 */
int lcr_tb_model_pll_sens_sum(void *handle)
{
    return ((tb_model *)handle)->obs.pll_sens_sum_s7;
}

void lcr_tb_model_clock(void *handle)
{
    lcr_fx_clock(((tb_model *)handle)->fx);
}

/* Channel and phase tracking */

typedef struct {
    lcr_channel *ch;
    int lanes;
    int64_t beats;
    double phase[HISTORY][LCR_CHANNEL_MAX_LANES];
    uint32_t bits[HISTORY];

    /* error against the NCO, unwrapped, with BPSK's half-cycle ambiguity */
    int started;
    double unwrapped;
    int64_t equilibrium;
    int slips;
    double last_offset;

    int64_t count;
    double sum;
    double sum_sq;
    double max_abs;
} tb_stream;

void *lcr_tb_stream_new(int lanes, double esn0_db, double freq_hz, int seed, int noise)
{
    tb_stream *s = calloc(1, sizeof(*s));
    lcr_channel_config cfg;

    if (!s)
        return NULL;
    lcr_channel_defaults(&cfg);
    cfg.lanes = lanes;
    cfg.esn0_db = esn0_db;
    cfg.freq_hz = freq_hz;
    cfg.noise = noise;
    cfg.seed = (uint64_t)(uint32_t)seed;
    s->ch = lcr_channel_new(&cfg);
    s->lanes = lanes;
    if (!s->ch) {
        free(s);
        return NULL;
    }
    return s;
}

/* Next beat into tdata; returns its sequence number. */
int lcr_tb_stream_beat(void *handle, svBitVecVal *tdata)
{
    tb_stream *s = handle;
    int8_t i[LCR_CHANNEL_MAX_LANES], q[LCR_CHANNEL_MAX_LANES];
    int slot = (int)(s->beats % HISTORY);
    uint32_t bits = 0;

    lcr_channel_beat(s->ch, i, q, s->lanes);
    for (int k = 0; k < s->lanes; k++) {
        uint32_t lane = (uint32_t)(uint8_t)i[k] | ((uint32_t)(uint8_t)q[k] << 8);

        if (k % 2 == 0)
            tdata[k / 2] = lane;
        else
            tdata[k / 2] |= lane << 16;
        s->phase[slot][k] = lcr_channel_phase(s->ch, k);
        if (lcr_channel_bit(s->ch, k))
            bits |= 1u << k;
    }
    s->bits[slot] = bits;
    return (int)(s->beats++);
}

/* data bits of beat seq, lane k in bit k */
int lcr_tb_stream_bits(void *handle, int seq)
{
    tb_stream *s = handle;

    return (int)s->bits[seq % HISTORY];
}

/* Wiener phase noise from the next beat on, both lasers' linewidth in Hz */
void lcr_tb_stream_set_linewidth(void *handle, double linewidth_hz)
{
    lcr_ch_set_linewidth(((tb_stream *)handle)->ch, linewidth_hz);
}

int lcr_tb_stream_add_phase_jump(void *handle, long long symbol, double cycles)
{
    return lcr_channel_add_phase_jump(((tb_stream *)handle)->ch, symbol, cycles);
}

int lcr_tb_stream_add_rate(void *handle, long long symbol, double rate_hz_s)
{
    return lcr_channel_add_rate(((tb_stream *)handle)->ch, symbol, rate_hz_s);
}

int lcr_tb_stream_add_fade(void *handle, long long start, double depth_db, long long onset,
                           long long duration, long long recovery)
{
    return lcr_channel_add_fade(((tb_stream *)handle)->ch, start, depth_db, onset, duration,
                                recovery);
}

/* carrier frequency of lane 0 of the last beat, Hz */
double lcr_tb_stream_frequency(void *handle)
{
    return lcr_channel_frequency(((tb_stream *)handle)->ch, 0);
}

static double track(tb_stream *s, double error_cycles)
{
    double offset;

    if (!s->started) {
        s->started = 1;
        s->unwrapped = error_cycles;
        s->equilibrium = llround(2.0 * error_cycles);
    } else {
        double d = error_cycles - s->unwrapped;

        s->unwrapped += d - nearbyint(d);
    }

    /* a slip is counted 0.375 cycles away from the current half-cycle point */
    offset = s->unwrapped - 0.5 * (double)s->equilibrium;
    if (fabs(offset) > 0.375) {
        s->equilibrium = llround(2.0 * s->unwrapped);
        s->slips++;
        offset = s->unwrapped - 0.5 * (double)s->equilibrium;
    }
    return offset;
}

/*
 * Phase error of beat seq against the NCO lane phases theta + k f (cycles,
 * LSB 2^-32). Returns the lane-0 error in cycles; with accumulate set every
 * lane goes into the variance sums.
 */
double lcr_tb_stream_phase(void *handle, int seq, int theta, int freq, int accumulate)
{
    tb_stream *s = handle;
    int slot = seq % HISTORY;
    double first = 0.0;

    for (int k = 0; k < s->lanes; k++) {
        uint32_t phi = (uint32_t)theta + (uint32_t)k * (uint32_t)freq;
        double nco = ldexp((double)phi, -32);
        double offset = track(s, s->phase[slot][k] - nco);

        if (k == 0)
            first = offset;
        if (accumulate) {
            double e = TWO_PI * offset;

            s->count++;
            s->sum += e;
            s->sum_sq += e * e;
            if (fabs(offset) > s->max_abs)
                s->max_abs = fabs(offset);
        }
    }
    s->last_offset = first;
    return first;
}

/* BPSK point the tracker has the loop on, in half cycles of phase error */
int lcr_tb_stream_equilibrium(void *handle)
{
    return (int)((tb_stream *)handle)->equilibrium;
}

void lcr_tb_stream_clear_stats(void *handle)
{
    tb_stream *s = handle;

    s->count = 0;
    s->sum = 0.0;
    s->sum_sq = 0.0;
    s->max_abs = 0.0;
    s->slips = 0;
}

/* variance in rad^2 about the mean; max_abs in cycles */
void lcr_tb_stream_stats(void *handle, double *variance, double *mean, double *max_abs,
                         long long *count, int *slips)
{
    tb_stream *s = handle;
    double m = s->count ? s->sum / (double)s->count : 0.0;

    *variance = s->count ? s->sum_sq / (double)s->count - m * m : 0.0;
    *mean = m;
    *max_abs = s->max_abs;
    *count = s->count;
    *slips = s->slips;
}

/* Loop coefficients */

/* KP and KI as register values, COMP_M; returns 0, or -1 when a code is out of range */
int lcr_tb_coeffs(double blt, double esn0_db, int linear, int *kp, int *ki, int *comp)
{
    lcr_coeffs c;
    int detector = linear ? LCR_DET_LINEAR : LCR_DET_TANH;
    double kd = lcr_detector_kd(detector, esn0_db);
    int status = lcr_coeffs_compute(&c, blt, 1.0 / sqrt(2.0), kd,
                                    lcr_comp_factor(detector, esn0_db));

    *kp = (int)lcr_gain_pack((uint32_t)c.kp_m, (uint32_t)c.kp_e);
    *ki = (int)lcr_gain_pack((uint32_t)c.ki_m, (uint32_t)c.ki_e);
    *comp = c.comp_m;
    return status;
}

/* Register map, from the software header so that a wrong address there fails a test */

enum {
    TB_ID, TB_CTRL, TB_CMD, TB_STATUS, TB_INT_STATUS, TB_INT_ENABLE,
    TB_LOOP_CFG, TB_KP_ACQ, TB_KI_ACQ, TB_KP_TRK, TB_KI_TRK, TB_COMP,
    TB_GEAR_DWELL, TB_ACQ_TIMEOUT, TB_UNLOCK_N, TB_AGC_TARGET, TB_AGC_LOOP,
    TB_LOCK_CFG, TB_DECIDE_CFG,
    TB_CNT_MISSING, TB_CNT_DROPPED, TB_CNT_SLIP_POS, TB_CNT_SLIP_NEG, TB_CNT_LOCK_LOSS,
    TB_BLK_LO, TB_BLK_HI, TB_PPS_LO, TB_PPS_HI,
    TB_OBS_FREQ, TB_OBS_NU, TB_OBS_GAIN, TB_OBS_PHASE,
    TB_FADE_CFG, TB_FADE_EXIT, TB_HOLD_CFG, TB_FLL_CFG, TB_FLL_THRESH, TB_FREQ_CLAMP,
    TB_DQ_START_LO, TB_DQ_START_HI, TB_DQ_FREQ, TB_DQ_RATE, TB_CNT_FADE, TB_CNT_LATE,
    TB_OBS_FFLL, TB_OBS_FEPH,
    TB_REG_COUNT
};

#define REG(name, reset) {LCR_REG_##name, reset}

static const struct {
    uint32_t address;
    uint32_t reset;
} reg_table[TB_REG_COUNT] = {
    [TB_ID] = REG(ID, LCR_ID_RESET),
    [TB_CTRL] = REG(CTRL, LCR_CTRL_RESET),
    [TB_CMD] = REG(CMD, 0),
    [TB_STATUS] = REG(STATUS, LCR_STATUS_RESET),
    [TB_INT_STATUS] = REG(INT_STATUS, LCR_INT_STATUS_RESET),
    [TB_INT_ENABLE] = REG(INT_ENABLE, LCR_INT_ENABLE_RESET),
    [TB_LOOP_CFG] = REG(LOOP_CFG, LCR_LOOP_CFG_RESET),
    [TB_KP_ACQ] = REG(KP_ACQ, LCR_KP_ACQ_RESET),
    [TB_KI_ACQ] = REG(KI_ACQ, LCR_KI_ACQ_RESET),
    [TB_KP_TRK] = REG(KP_TRK, LCR_KP_TRK_RESET),
    [TB_KI_TRK] = REG(KI_TRK, LCR_KI_TRK_RESET),
    [TB_COMP] = REG(COMP, LCR_COMP_RESET),
    [TB_GEAR_DWELL] = REG(GEAR_DWELL, LCR_GEAR_DWELL_RESET),
    [TB_ACQ_TIMEOUT] = REG(ACQ_TIMEOUT, LCR_ACQ_TIMEOUT_RESET),
    [TB_UNLOCK_N] = REG(UNLOCK_N, LCR_UNLOCK_N_RESET),
    [TB_AGC_TARGET] = REG(AGC_TARGET, LCR_AGC_TARGET_RESET),
    [TB_AGC_LOOP] = REG(AGC_LOOP, LCR_AGC_LOOP_RESET),
    [TB_LOCK_CFG] = REG(LOCK_CFG, LCR_LOCK_CFG_RESET),
    [TB_DECIDE_CFG] = REG(DECIDE_CFG, LCR_DECIDE_CFG_RESET),
    [TB_CNT_MISSING] = REG(CNT_MISSING, LCR_CNT_RESET),
    [TB_CNT_DROPPED] = REG(CNT_DROPPED, LCR_CNT_RESET),
    [TB_CNT_SLIP_POS] = REG(CNT_SLIP_POS, LCR_CNT_RESET),
    [TB_CNT_SLIP_NEG] = REG(CNT_SLIP_NEG, LCR_CNT_RESET),
    [TB_CNT_LOCK_LOSS] = REG(CNT_LOCK_LOSS, LCR_CNT_RESET),
    [TB_BLK_LO] = REG(BLK_LO, LCR_BLK_RESET),
    [TB_BLK_HI] = REG(BLK_HI, LCR_BLK_RESET),
    [TB_PPS_LO] = REG(PPS_LO, LCR_PPS_RESET),
    [TB_PPS_HI] = REG(PPS_HI, LCR_PPS_RESET),
    [TB_OBS_FREQ] = REG(OBS_FREQ, LCR_OBS_RESET),
    [TB_OBS_NU] = REG(OBS_NU, LCR_OBS_RESET),
    [TB_OBS_GAIN] = REG(OBS_GAIN, LCR_OBS_RESET),
    [TB_OBS_PHASE] = REG(OBS_PHASE, LCR_OBS_RESET),
    [TB_FADE_CFG] = REG(FADE_CFG, LCR_FADE_CFG_RESET),
    [TB_FADE_EXIT] = REG(FADE_EXIT, LCR_FADE_EXIT_RESET),
    [TB_HOLD_CFG] = REG(HOLD_CFG, LCR_HOLD_CFG_RESET),
    [TB_FLL_CFG] = REG(FLL_CFG, LCR_FLL_CFG_RESET),
    [TB_FLL_THRESH] = REG(FLL_THRESH, LCR_FLL_THRESH_RESET),
    [TB_FREQ_CLAMP] = REG(FREQ_CLAMP, LCR_FREQ_CLAMP_RESET),
    [TB_DQ_START_LO] = REG(DQ_START_LO, LCR_DQ_RESET),
    [TB_DQ_START_HI] = REG(DQ_START_HI, LCR_DQ_RESET),
    [TB_DQ_FREQ] = REG(DQ_FREQ, LCR_DQ_RESET),
    [TB_DQ_RATE] = REG(DQ_RATE, LCR_DQ_RESET),
    [TB_CNT_FADE] = REG(CNT_FADE, LCR_CNT_RESET),
    [TB_CNT_LATE] = REG(CNT_LATE, LCR_CNT_RESET),
    [TB_OBS_FFLL] = REG(OBS_FFLL, LCR_OBS_RESET),
    [TB_OBS_FEPH] = REG(OBS_FEPH, LCR_OBS_RESET),
};

int lcr_tb_reg_count(void)
{
    return TB_REG_COUNT;
}

int lcr_tb_reg(int id)
{
    return id >= 0 && id < TB_REG_COUNT ? (int)reg_table[id].address : -1;
}

int lcr_tb_reg_reset(int id)
{
    return id >= 0 && id < TB_REG_COUNT ? (int)reg_table[id].reset : 0;
}

/* Bits that a write can change: 0 for RO and W1C registers, and for CMD, which reads 0 */
static const uint32_t writable_table[TB_REG_COUNT] = {
    [TB_CTRL] = LCR_CTRL_ENABLE_MASK,
    [TB_INT_ENABLE] = LCR_INT_ALL_MASK,
    [TB_LOOP_CFG] = LCR_LOOP_CFG_DET_LINEAR_MASK | LCR_LOOP_CFG_FLL_DISABLE_MASK |
                    LCR_LOOP_CFG_GEAR_MASK,
    [TB_KP_ACQ] = LCR_K_MANT_MASK | LCR_K_EXP_MASK,
    [TB_KI_ACQ] = LCR_K_MANT_MASK | LCR_K_EXP_MASK,
    [TB_KP_TRK] = LCR_K_MANT_MASK | LCR_K_EXP_MASK,
    [TB_KI_TRK] = LCR_K_MANT_MASK | LCR_K_EXP_MASK,
    [TB_COMP] = LCR_COMP_M_MASK,
    [TB_GEAR_DWELL] = LCR_GEAR_DWELL_MASK,
    [TB_ACQ_TIMEOUT] = LCR_ACQ_TIMEOUT_MASK,
    [TB_UNLOCK_N] = LCR_UNLOCK_N_MASK,
    [TB_AGC_TARGET] = LCR_AGC_TARGET_MASK,
    [TB_AGC_LOOP] = LCR_AGC_LOOP_MU_ACQ_MASK | LCR_AGC_LOOP_MU_TRK_MASK | LCR_AGC_LOOP_TOL_MASK |
                    LCR_AGC_LOOP_SETTLE_N_MASK,
    [TB_LOCK_CFG] = LCR_LOCK_CFG_LOCK_SH_MASK | LCR_LOCK_CFG_SLIP_SH_MASK |
                    LCR_LOCK_CFG_LOCK_ON_MASK | LCR_LOCK_CFG_LOCK_OFF_MASK,
    [TB_DECIDE_CFG] = LCR_DECIDE_CFG_SOFT_SCALE_MASK | LCR_DECIDE_CFG_ERASE_THR_MASK,
    [TB_FADE_CFG] = LCR_FADE_CFG_DEPTH_MASK | LCR_FADE_CFG_HYST_MASK | LCR_FADE_CFG_AVG_SH_MASK |
                    LCR_FADE_CFG_REF_SH_MASK,
    [TB_FADE_EXIT] = LCR_FADE_EXIT_EXIT_N_MASK | LCR_FADE_EXIT_GRACE_MASK,
    [TB_HOLD_CFG] = LCR_HOLD_CFG_HOLD_LIMIT_MASK,
    [TB_FLL_CFG] = LCR_FLL_CFG_WIN_FIRST_MASK | LCR_FLL_CFG_WIN_MASK | LCR_FLL_CFG_GAIN_SH_MASK |
                   LCR_FLL_CFG_HANDOFF_N_MASK | LCR_FLL_CFG_GATE_MASK,
    [TB_FLL_THRESH] = 0xFFFFFFFFu,
    [TB_FREQ_CLAMP] = 0xFFFFFFFFu,
    [TB_DQ_START_LO] = 0xFFFFFFFFu,
    [TB_DQ_START_HI] = LCR_HI_VALUE_MASK,
    [TB_DQ_FREQ] = 0xFFFFFFFFu,
    [TB_DQ_RATE] = 0xFFFFFFFFu,
};

int lcr_tb_reg_writable(int id)
{
    return id >= 0 && id < TB_REG_COUNT ? (int)writable_table[id] : 0;
}

/* field masks used by the tests */
enum {
    TB_F_CTRL_ENABLE, TB_F_CMD_COMMIT, TB_F_CMD_REACQUIRE, TB_F_CMD_OVF_CLEAR,
    TB_F_CMD_CNT_CLEAR, TB_F_STATUS_STATE, TB_F_STATUS_LOCKED, TB_F_STATUS_GEAR_TRK,
    TB_F_STATUS_AGC_SETTLED, TB_F_STATUS_COMMIT_BUSY, TB_F_STATUS_RUNNING,
    TB_F_STATUS_OVERFLOW, TB_F_INT_LOCK_GAINED, TB_F_INT_LOCK_LOST, TB_F_INT_MISSING,
    TB_F_INT_OVERFLOW, TB_F_INT_PPS, TB_F_INT_COMMIT_DONE, TB_F_INT_SLIP, TB_F_INT_ALL,
    TB_F_LOOP_GEAR, TB_F_LOOP_FLL_DISABLE, TB_F_DECIDE_SOFT_SCALE, TB_F_LOCK_ON,
    TB_F_LOCK_OFF, TB_F_LOCK_SLIP_SH, TB_F_AGC_MU_TRK, TB_F_AGC_TOL,
    TB_F_CMD_DQ_PUSH, TB_F_CMD_DQ_FLUSH, TB_F_CMD_ERR_CLEAR,
    TB_F_STATUS_HOLDOVER, TB_F_STATUS_FADE, TB_F_STATUS_STALE, TB_F_STATUS_DQ_FULL,
    TB_F_STATUS_DQ_EMPTY, TB_F_STATUS_DQ_COUNT, TB_F_STATUS_DQ_ERROR,
    TB_F_INT_FADE_START, TB_F_INT_FADE_END, TB_F_INT_DQ_EVENT,
    TB_F_FADE_DEPTH, TB_F_FADE_HYST, TB_F_FADE_AVG_SH, TB_F_FADE_REF_SH,
    TB_F_FADE_EXIT_N, TB_F_GRACE, TB_F_HOLD_LIMIT,
    TB_F_FLL_WIN_FIRST, TB_F_FLL_WIN, TB_F_FLL_GAIN_SH, TB_F_FLL_HANDOFF_N, TB_F_FLL_GATE,
    TB_F_LOOP_DET_LINEAR,
    TB_FIELD_COUNT
};

static const uint32_t field_table[TB_FIELD_COUNT] = {
    [TB_F_CTRL_ENABLE] = LCR_CTRL_ENABLE_MASK,
    [TB_F_CMD_COMMIT] = LCR_CMD_COMMIT_MASK,
    [TB_F_CMD_REACQUIRE] = LCR_CMD_REACQUIRE_MASK,
    [TB_F_CMD_OVF_CLEAR] = LCR_CMD_OVF_CLEAR_MASK,
    [TB_F_CMD_CNT_CLEAR] = LCR_CMD_CNT_CLEAR_MASK,
    [TB_F_STATUS_STATE] = LCR_STATUS_STATE_MASK,
    [TB_F_STATUS_LOCKED] = LCR_STATUS_LOCKED_MASK,
    [TB_F_STATUS_GEAR_TRK] = LCR_STATUS_GEAR_TRK_MASK,
    [TB_F_STATUS_AGC_SETTLED] = LCR_STATUS_AGC_SETTLED_MASK,
    [TB_F_STATUS_COMMIT_BUSY] = LCR_STATUS_COMMIT_BUSY_MASK,
    [TB_F_STATUS_RUNNING] = LCR_STATUS_RUNNING_MASK,
    [TB_F_STATUS_OVERFLOW] = LCR_STATUS_OVERFLOW_MASK,
    [TB_F_INT_LOCK_GAINED] = LCR_INT_LOCK_GAINED_MASK,
    [TB_F_INT_LOCK_LOST] = LCR_INT_LOCK_LOST_MASK,
    [TB_F_INT_MISSING] = LCR_INT_MISSING_MASK,
    [TB_F_INT_OVERFLOW] = LCR_INT_OVERFLOW_MASK,
    [TB_F_INT_PPS] = LCR_INT_PPS_MASK,
    [TB_F_INT_COMMIT_DONE] = LCR_INT_COMMIT_DONE_MASK,
    [TB_F_INT_SLIP] = LCR_INT_SLIP_MASK,
    [TB_F_INT_ALL] = LCR_INT_ALL_MASK,
    [TB_F_LOOP_GEAR] = LCR_LOOP_CFG_GEAR_MASK,
    [TB_F_LOOP_FLL_DISABLE] = LCR_LOOP_CFG_FLL_DISABLE_MASK,
    [TB_F_DECIDE_SOFT_SCALE] = LCR_DECIDE_CFG_SOFT_SCALE_MASK,
    [TB_F_LOCK_ON] = LCR_LOCK_CFG_LOCK_ON_MASK,
    [TB_F_LOCK_OFF] = LCR_LOCK_CFG_LOCK_OFF_MASK,
    [TB_F_LOCK_SLIP_SH] = LCR_LOCK_CFG_SLIP_SH_MASK,
    [TB_F_AGC_MU_TRK] = LCR_AGC_LOOP_MU_TRK_MASK,
    [TB_F_AGC_TOL] = LCR_AGC_LOOP_TOL_MASK,
    [TB_F_CMD_DQ_PUSH] = LCR_CMD_DQ_PUSH_MASK,
    [TB_F_CMD_DQ_FLUSH] = LCR_CMD_DQ_FLUSH_MASK,
    [TB_F_CMD_ERR_CLEAR] = LCR_CMD_ERR_CLEAR_MASK,
    [TB_F_STATUS_HOLDOVER] = LCR_STATUS_HOLDOVER_MASK,
    [TB_F_STATUS_FADE] = LCR_STATUS_FADE_MASK,
    [TB_F_STATUS_STALE] = LCR_STATUS_STALE_MASK,
    [TB_F_STATUS_DQ_FULL] = LCR_STATUS_DQ_FULL_MASK,
    [TB_F_STATUS_DQ_EMPTY] = LCR_STATUS_DQ_EMPTY_MASK,
    [TB_F_STATUS_DQ_COUNT] = LCR_STATUS_DQ_COUNT_MASK,
    [TB_F_STATUS_DQ_ERROR] = LCR_STATUS_DQ_ERROR_MASK,
    [TB_F_INT_FADE_START] = LCR_INT_FADE_START_MASK,
    [TB_F_INT_FADE_END] = LCR_INT_FADE_END_MASK,
    [TB_F_INT_DQ_EVENT] = LCR_INT_DQ_EVENT_MASK,
    [TB_F_FADE_DEPTH] = LCR_FADE_CFG_DEPTH_MASK,
    [TB_F_FADE_HYST] = LCR_FADE_CFG_HYST_MASK,
    [TB_F_FADE_AVG_SH] = LCR_FADE_CFG_AVG_SH_MASK,
    [TB_F_FADE_REF_SH] = LCR_FADE_CFG_REF_SH_MASK,
    [TB_F_FADE_EXIT_N] = LCR_FADE_EXIT_EXIT_N_MASK,
    [TB_F_GRACE] = LCR_FADE_EXIT_GRACE_MASK,
    [TB_F_HOLD_LIMIT] = LCR_HOLD_CFG_HOLD_LIMIT_MASK,
    [TB_F_FLL_WIN_FIRST] = LCR_FLL_CFG_WIN_FIRST_MASK,
    [TB_F_FLL_WIN] = LCR_FLL_CFG_WIN_MASK,
    [TB_F_FLL_GAIN_SH] = LCR_FLL_CFG_GAIN_SH_MASK,
    [TB_F_FLL_HANDOFF_N] = LCR_FLL_CFG_HANDOFF_N_MASK,
    [TB_F_FLL_GATE] = LCR_FLL_CFG_GATE_MASK,
    [TB_F_LOOP_DET_LINEAR] = LCR_LOOP_CFG_DET_LINEAR_MASK,
};

int lcr_tb_field(int id)
{
    return id >= 0 && id < TB_FIELD_COUNT ? (int)field_table[id] : 0;
}
