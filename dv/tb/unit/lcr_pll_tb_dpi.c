/* DPI side of the lcr_pll unit testbench: stimulus, reference loop and sequencer */
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "lcr_fx_int.h"
#include "lcr_rng.h"

#ifdef __cplusplus
extern "C" {
#endif

#define HISTORY LCR_FX_DELTA_HISTORY
#define COMMIT_SPACING 9
#define COMMIT_HOLDOFF 2000
#define STAGES_AFTER_S5 3
#define GEAR_ACQ 1
#define GEAR_TRK 2
#define MANT_MASK 0xFFFu

/* register reset values from lcr_regs.vh */
static const uint32_t spec_reset[LCR_FX_CFG_COUNT] = {
    0x00000000u, 0x000E0A0Au, 0x00140DB5u, 0x000D0A0Au, 0x00120DB5u,
    0x00000099u, 0x00000400u, 0x00000000u, 0x00000100u, 0x00000440u,
    0x00403062u, 0x00408038u, 0x00000080u, 0x00F31555u, 0x01000010u, 0x00100000u,
    0x004021ECu, 0x00155555u, 0x21555555u,
};

/* 1 MHz and 400 MHz in cycles per symbol */
#define FREQ_1MHZ 0x00155555u
#define FREQ_400MHZ 0x21555555u

/* inputs of lcr_pll in one cycle */
typedef struct {
    int rst_n;
    int valid;
    int first;
    int gap;
    int commit;
    int in_i[LCR_FX_MAX_LANES];
    int in_q[LCR_FX_MAX_LANES];
    lcr_fx_cfg_t shadow;
    int enable;
    int reacquire;
    int running;
    int settled;
    int locked;
    int fade;
    int handoff_req;
    int32_t f_fll;
    int32_t handoff_step;
} stimulus_t;

typedef struct {
    int valid;
    int gap;
    int commit;
} slot_tag_t;

/* registers of the reference, named after the stage that writes them */
typedef struct {
    uint32_t cfg_det[LCR_FX_CFG_COUNT];
    uint32_t cfg_sum[LCR_FX_CFG_COUNT];
    uint32_t cfg_loop[LCR_FX_CFG_COUNT];
    slot_tag_t s6;
    int eps[LCR_FX_MAX_LANES];
    int sens[LCR_FX_MAX_LANES];
    int power[LCR_FX_MAX_LANES];
    int cross[LCR_FX_MAX_LANES];
    slot_tag_t s7;
    int64_t error_sum;
    int64_t sens_sum;
    int64_t hp;                         /* scaled sensitivities for the next step's gear */
    int64_t hi;
    int32_t delta[HISTORY];
    int64_t nu_step[HISTORY];
    int64_t nu;
    int state;
    int gear_trk;
    int lock_clear;
    uint32_t dwell;
    uint32_t acq_slots;
    uint32_t unlocked_slots;
    int lock_gained;
    int reset_gains;
    int remembered;
    int return_entry;
    uint32_t hold_slots;
    uint32_t grace;
    int hold;
    int stale;
    int agc_restart;
    int fll_restart;
    int handoff_ack;
} reference_t;

/* last loop step, for the mismatch report */
typedef struct {
    int ran;
    int64_t error_sum;
    int64_t hp;
    int64_t hi;
    int64_t dsum;
    int64_t nu_term;
    int64_t tp;
    int64_t ti;
    uint32_t kp;
    uint32_t ki;
    const char *cause;
} step_trace_t;

enum {
    CORNER_DV_SAT_HIGH,
    CORNER_DV_SAT_LOW,
    CORNER_DV_LIMIT_HIGH,
    CORNER_DV_LIMIT_LOW,
    CORNER_HP_DOMINATES,
    CORNER_NU_TERM_SAT,
    CORNER_DELTA_WRAP,
    CORNER_DELTA_KP_E_MIN,
    CORNER_DELTA_KP_E_MAX,
    CORNER_NU_WRAP_UP,
    CORNER_NU_WRAP_DOWN,
    CORNER_NU_WRAP_UP_BIG_EXP,
    CORNER_NU_WRAP_DOWN_BIG_EXP,
    CORNER_NU_WRAP_SAT,
    CORNER_LINEAR_SAT,
    CORNER_I_MIN,
    CORNER_PRODUCTS_FULL,
    CORNER_BIG_EXP,
    CORNER_RESET_GAINS,
    CORNER_COMMIT_GAINS,
    CORNER_COMMIT_COMP,
    CORNER_COMMIT_DET,
    CORNER_HISTORY_HOLE,
    CORNER_FORCE_ACQ_IN_TRACK,
    CORNER_FORCE_TRK_IN_ACQ,
    CORNER_IDLE,
    CORNER_AGC,
    CORNER_ACQ,
    CORNER_TRACK,
    CORNER_TO_TRACK,
    CORNER_REACQ_CMD,
    CORNER_REACQ_GAP,
    CORNER_REACQ_UNLOCK,
    CORNER_REACQ_TIMEOUT,
    CORNER_DISABLE_IN_LOOP,
    CORNER_FLL,
    CORNER_HOLDOVER,
    CORNER_HANDOFF,
    CORNER_HANDOFF_WRAP,
    CORNER_NU_CLAMP_HIGH,
    CORNER_NU_CLAMP_LOW,
    CORNER_HOLD_LIMIT,
    CORNER_FADE_RETURN,
    CORNER_HOLD_REACQUIRE,
    CORNER_GRACE,
    CORNER_HANDOFF_WAITS,
    CORNER_COUNT
};

static const char *const corner_name[CORNER_COUNT] = {
    "dv saturated high",
    "dv saturated low",
    "dv of exactly 2^47 saturated",
    "dv of exactly -2^47 kept",
    "HP D above 2^48",
    "integrator term clamped",
    "delta wrapped",
    "delta nonzero at KP_E 0",
    "delta nonzero at KP_E 31",
    "nu wrapped up, KI_E 29 or less",
    "nu wrapped down, KI_E 29 or less",
    "nu wrapped up, KI_E 30 or 31",
    "nu wrapped down, KI_E 30 or 31",
    "nu wrapped by a saturated dv",
    "linear detector saturated",
    "I = -512",
    "b and c at 8192",
    "gain exponent 29 or more",
    "loop step on the reset gains",
    "commit changing gains in the loop",
    "commit changing COMP_M",
    "commit changing the detector",
    "invalid slot in the delta history",
    "acquisition gains forced in TRACK",
    "tracking gains forced in PLL_ACQ",
    "state IDLE",
    "state AGC",
    "state PLL_ACQ",
    "state TRACK",
    "PLL_ACQ to TRACK",
    "reacquire by command",
    "reacquire by gap",
    "reacquire by lock loss",
    "reacquire by timeout",
    "ENABLE cleared in the loop",
    "state FLL",
    "state HOLDOVER",
    "hand-off taken",
    "hand-off wrapping nu",
    "integrator step clamped high",
    "integrator step clamped low",
    "holdover limit",
    "fade end returns",
    "reacquire deferred in holdover",
    "grace holds the unlock count",
    "hand-off behind a higher priority",
};

/* Corners that need every exponent of a range, counted per exponent. dv cannot saturate
   below KI_E 21: through the ports |S| <= 2^17, COMP_M <= 1023, KI_M <= 4095, |E| <= 2^18
   and |D| <= 5 * 2^21 + 2^23, so |TI| < 2^56, and saturation needs |TI 2^KI_E| of at least
   2^76 - 2^28. */
enum {
    GROUP_KP_EXP,
    GROUP_KI_EXP,
    GROUP_DV_SAT_EXP,
    GROUP_ROUND_CARRY,
    GROUP_COUNT
};

#define EXP_COUNT 32
#define DV_SAT_EXP_MIN 21

typedef struct {
    const char *name;
    int first;
    int last;
} group_t;

static const group_t group[GROUP_COUNT] = {
    {"every KP_E used in a step", 0, 31},
    {"every KI_E used in a step", 0, 31},
    {"dv saturated at every KI_E 21..31", DV_SAT_EXP_MIN, 31},
    {"rounding carry at every KI_E 0..28", 0, 28},
};

/* sample modes of a regime */
enum {
    SAMPLES_UNIFORM,
    SAMPLES_EXTREME,
    SAMPLES_BPSK,
    SAMPLES_BPSK_TURNED,
    SAMPLES_I_FULL,
    SAMPLES_MIXED,
    SAMPLES_SENS_FLOOR,
    SAMPLES_EPS_4096
};

/* gains that a regime commits */
enum {
    GAINS_NONE,
    GAINS_SATURATING,
    GAINS_LIMIT
};

/* stimulus regime, redrawn at random intervals */
typedef struct {
    int left;
    int valid_percent;
    int gap_percent;
    int sample_mode;
    int amplitude;
    int noise;
    int lock_toggle;
    int lock_bias;
    int reacquire_per_mille;
    int commit_per_mille;
    int scramble_percent;
    int fade_toggle;
    int handoff_per_mille;
    int sign;
    int gains;
} regime_t;

typedef struct {
    int lanes;
    int cycles;
    lcr_rng rng;
    regime_t regime;
    stimulus_t in;
    reference_t ref;
    step_trace_t trace;
    long corner[CORNER_COUNT];
    long group_count[GROUP_COUNT][EXP_COUNT];
    int prev_valid;
    int since_commit;
    int off_left;
    int reset_at;
    int reset_left;
    int restart_seen;
    int cycle;
    uint32_t slot_valid_history;
    lcr_fx_t *model;
    lcr_fx_state_t model_next;
} bench_t;

static bench_t bench;

static uint32_t draw(uint32_t n)
{
    return n ? (uint32_t)(lcr_rng_next(&bench.rng) % n) : 0u;
}

static int chance(int percent)
{
    return (int)draw(100) < percent;
}

static int chance_per_mille(int per_mille)
{
    return (int)draw(1000) < per_mille;
}

static int clamp_sample(int v)
{
    return v > 511 ? 511 : (v < -512 ? -512 : v);
}

static uint32_t field(const uint32_t *cfg, int index, int lsb, int width)
{
    return lcr_fx_field(cfg[index], lsb, width);
}

/* Stimulus */

static uint32_t random_gain(void)
{
    static const uint32_t special_mant[] = {0u, 1u, 4095u, 2048u, 2570u, 3509u};
    uint32_t mant, exponent;
    uint32_t pick = draw(10);

    mant = pick < 2 ? special_mant[draw(6)] : draw(4096);
    pick = draw(10);
    if (pick < 4)
        exponent = 10 + draw(11);
    else if (pick < 7)
        exponent = 21 + draw(11);
    else
        exponent = draw(10);
    return (exponent << 16) | mant;
}

static void scramble_shadow(lcr_fx_cfg_t *shadow, int fields)
{
    for (int n = 0; n < fields; n++) {
        uint32_t *reg = shadow->reg;
        uint32_t pick = draw(13);
        uint32_t gear;

        switch (pick) {
        case 0:
            gear = draw(10) < 6 ? 0u : 1u + draw(2);
            reg[LCR_FX_CFG_LOOP] = (gear << 2) | draw(4);
            break;
        case 1:
            reg[LCR_FX_CFG_KP_ACQ] = random_gain();
            break;
        case 2:
            reg[LCR_FX_CFG_KI_ACQ] = random_gain();
            break;
        case 3:
            reg[LCR_FX_CFG_KP_TRK] = random_gain();
            break;
        case 4:
            reg[LCR_FX_CFG_KI_TRK] = random_gain();
            break;
        case 5: {
            static const uint32_t special_comp[] = {0u, 1u, 1023u, 201u, 153u, 512u};
            reg[LCR_FX_CFG_COMP] = draw(3) ? draw(1024) : special_comp[draw(6)];
            break;
        }
        case 6:
            reg[LCR_FX_CFG_GEAR_DWELL] = draw(20) ? draw(40) : (draw(2) ? 0u : 0xFFFFu);
            break;
        case 7:
            reg[LCR_FX_CFG_ACQ_TIMEOUT] = draw(2) ? 0u : (draw(10) ? 1u + draw(150) : 0xFFFFFFu);
            break;
        case 8:
            reg[LCR_FX_CFG_UNLOCK_N] = draw(10) ? draw(40) : 0xFFFFu;
            break;
        case 9:
            /* from 1 MHz to 400 MHz mostly, now and then tight or wide open */
            if (draw(4))
                reg[LCR_FX_CFG_FREQ_CLAMP] = FREQ_1MHZ + draw(FREQ_400MHZ - FREQ_1MHZ);
            else
                reg[LCR_FX_CFG_FREQ_CLAMP] = draw(2) ? draw(FREQ_1MHZ) : 0x7FFFFFFFu - draw(1u << 16);
            break;
        case 10:
            reg[LCR_FX_CFG_HOLD] = draw(4) ? 1u + draw(400) : spec_reset[LCR_FX_CFG_HOLD];
            break;
        case 11:
            reg[LCR_FX_CFG_FADE_EXIT] = (draw(3) ? draw(40) : draw(65536)) << 16 | 0x10u;
            break;
        default:
            reg[LCR_FX_CFG_LOOP] ^= 2u;
            break;
        }
    }
}

/* The loop runs on every valid slot of the regime: no reacquire, fade or commit of its
   own, and a quick hand-off out of FLL. Its gains are committed once, at its start. */
static void loop_regime(regime_t *r, int gains, int sample_mode, int valid_percent)
{
    r->left = 400 + (int)draw(800);
    r->valid_percent = valid_percent;
    r->gap_percent = 0;
    r->sample_mode = sample_mode;
    r->reacquire_per_mille = 0;
    r->commit_per_mille = 0;
    r->scramble_percent = 0;
    r->fade_toggle = 0;
    r->handoff_per_mille = 20;
    r->sign = draw(2) ? 1 : -1;
    r->gains = gains;
}

/* Saturating: with S = -2^17 and COMP_M = 1023, HP is -2^9 1023 KP_M. We pick KP so that
   h, the dq that one unit of D brings through HP, lies just below 1/9. The five dq then
   settle at h 2^23 / (1 - 5 h), 0.91 to 0.99 of 2^21, and D near its limit without wrapping
   delta, so dv saturates even at KI_E 21.
   Limit: D is 0 on a valid slot after five invalid ones, so TI = 2^17 KI_M E. KI 2048 at
   KI_E 31 and E = +-2^17 from the linear detector give dv = +-2^47 exactly, of which only
   the top one saturates. */
static void load_gains(uint32_t *reg, int gains)
{
    uint32_t kp_e, kp_m, ki_e, ki_m;

    if (gains == GAINS_LIMIT) {
        reg[LCR_FX_CFG_KI_ACQ] = 31u << 16 | 2048u;
        reg[LCR_FX_CFG_KI_TRK] = 31u << 16 | 2048u;
        reg[LCR_FX_CFG_LOOP] |= 3u;             /* linear detector, FLL disabled */
        return;
    }
    kp_e = 5 + draw(4);
    kp_m = (uint32_t)(((uint64_t)1 << (39 - kp_e)) * (960u + draw(36)) / (9000ull * 512u * 1023u));
    ki_e = DV_SAT_EXP_MIN + draw(EXP_COUNT - DV_SAT_EXP_MIN);
    ki_m = 4095u - draw(64);
    reg[LCR_FX_CFG_KP_ACQ] = kp_e << 16 | kp_m;
    reg[LCR_FX_CFG_KP_TRK] = kp_e << 16 | kp_m;
    reg[LCR_FX_CFG_KI_ACQ] = ki_e << 16 | ki_m;
    reg[LCR_FX_CFG_KI_TRK] = ki_e << 16 | ki_m;
    reg[LCR_FX_CFG_COMP] = 1023u;
    reg[LCR_FX_CFG_LOOP] |= 2u;                 /* FLL disabled */
    if (draw(2))
        reg[LCR_FX_CFG_FREQ_CLAMP] = 0x7FFFFFFFu;
}

static void new_regime(void)
{
    regime_t *r = &bench.regime;
    static const int valid_choice[] = {100, 100, 97, 90, 60, 20};
    static const int amplitude_choice[] = {8, 64, 64, 128, 300, 511};
    uint32_t pick;

    r->left = 50 + (int)draw(1500);
    r->valid_percent = valid_choice[draw(6)];
    r->gap_percent = (int)draw(4) * 30;
    r->sample_mode = (int)draw(SAMPLES_MIXED + 1);
    r->amplitude = amplitude_choice[draw(6)];
    r->noise = draw(2) ? 1 + (int)draw(4) : (int)draw(64);
    r->lock_toggle = (int)draw(4) == 0 ? 200 : (int)draw(30);
    r->lock_bias = (int)draw(101);
    r->reacquire_per_mille = draw(3) ? 0 : 1 + (int)draw(5);
    r->commit_per_mille = draw(4) ? 2 + (int)draw(20) : 0;
    r->scramble_percent = (int)draw(5);
    r->fade_toggle = draw(3) ? 0 : 1 + (int)draw(8);
    r->handoff_per_mille = draw(2) ? 2 + (int)draw(20) : 0;
    r->gains = GAINS_NONE;
    pick = draw(20);
    if (pick < 3)
        loop_regime(r, GAINS_SATURATING, SAMPLES_SENS_FLOOR, 100);
    else if (pick < 4)
        loop_regime(r, GAINS_LIMIT, SAMPLES_EPS_4096, 20);
}

/* Sample pairs: uniform, extremes, low-noise BPSK at a common phase, a mix, and the two
   fixed patterns of the loop regimes. */
static void draw_samples(void)
{
    const regime_t *r = &bench.regime;
    static const int extreme[] = {-512, 511, 0, -511, 1, -1, 255, -256};
    uint32_t phase = draw(1024);
    int turn = (int)(phase >> 8);
    int along = r->amplitude;
    int across = (int)(((int64_t)r->amplitude * (int)(phase & 255u)) >> 8);

    for (int k = 0; k < bench.lanes; k++) {
        int i, q;
        int mode = r->sample_mode == SAMPLES_MIXED ? (int)draw(5) : r->sample_mode;

        switch (mode) {
        case SAMPLES_UNIFORM:
            i = (int)draw(1024) - 512;
            q = (int)draw(1024) - 512;
            break;
        case SAMPLES_EXTREME:
            i = extreme[draw(8)];
            q = extreme[draw(8)];
            break;
        case SAMPLES_SENS_FLOOR:
            /* s = -4096 for |I| <= 5, and I of one sign gives E a sign to grow from */
            i = r->sign * (4 + (int)draw(2));
            q = -512;
            break;
        case SAMPLES_EPS_4096:
            i = 256;
            q = r->sign * 256;
            break;
        case SAMPLES_BPSK:
        case SAMPLES_BPSK_TURNED: {
            int sign = draw(2) ? 1 : -1;
            int a = sign * along, b = sign * across;
            int noise_i = (int)draw(2 * r->noise + 1) - r->noise;
            int noise_q = (int)draw(2 * r->noise + 1) - r->noise;
            if (mode == SAMPLES_BPSK_TURNED)
                turn = 1;
            i = turn == 0 ? a : (turn == 1 ? -b : (turn == 2 ? -a : b));
            q = turn == 0 ? b : (turn == 1 ? a : (turn == 2 ? -b : -a));
            i = clamp_sample(i + noise_i);
            q = clamp_sample(q + noise_q);
            break;
        }
        default:
            i = draw(2) ? -512 : 511;
            q = (int)draw(1024) - 512;
            break;
        }
        bench.in.in_i[k] = i;
        bench.in.in_q[k] = q;
    }
}

static void draw_controls(void)
{
    stimulus_t *in = &bench.in;
    const regime_t *r = &bench.regime;

    /* ENABLE drops now and then, and the stream restarts after it */
    if (bench.off_left > 0) {
        bench.off_left--;
        in->enable = bench.off_left == 0;
    } else if (chance_per_mille(1) && draw(3) == 0) {
        bench.off_left = 1 + (int)draw(30);
        in->enable = 0;
    } else {
        in->enable = 1;
    }
    if (!in->enable)
        in->running = draw(20) == 0;
    else if (!in->running)
        in->running = draw(8) == 0;
    else
        in->running = draw(2000) != 0;

    if (draw(150) == 0)
        in->settled = !in->settled;
    if ((int)draw(1000) < r->lock_toggle)
        in->locked = (int)draw(100) < r->lock_bias;
    in->reacquire = chance_per_mille(r->reacquire_per_mille);

    if (r->fade_toggle && (int)draw(1000) < r->fade_toggle)
        in->fade = !in->fade;
    else if (!r->fade_toggle)
        in->fade = 0;

    /* The FLL's registers: a request rises in FLL, and an ack or an entry clears it. */
    if (bench.ref.handoff_ack) {
        in->handoff_req = 0;
        in->f_fll = 0;
    }
    /* the FLL drops a request at the edge that sees the restart, so it shows one clock more */
    if (bench.restart_seen)
        in->handoff_req = 0;
    bench.restart_seen = bench.ref.fll_restart;
    if (!in->handoff_req && chance_per_mille(r->handoff_per_mille)
        && (bench.ref.state == LCR_FX_ST_FLL || draw(10) == 0)) {
        in->handoff_req = 1;
        in->handoff_step = (int32_t)(lcr_rng_next(&bench.rng) >> 32) >> draw(12);
    }
    if (!in->handoff_req && draw(50) == 0)
        in->f_fll = draw(3) ? (int32_t)(lcr_rng_next(&bench.rng) >> 32) >> (2 + draw(20))
                            : (int32_t)(lcr_rng_next(&bench.rng) >> 32);
}

static void draw_slot(void)
{
    stimulus_t *in = &bench.in;
    const regime_t *r = &bench.regime;

    in->valid = chance(r->valid_percent);
    in->gap = 0;
    in->first = 0;
    if (in->valid) {
        in->gap = (!bench.prev_valid && chance(r->gap_percent)) || draw(500) == 0;
        in->first = !in->gap && draw(400) == 0;
    }
    bench.prev_valid = in->valid;
    draw_samples();
}

/* Shadow fields stay put while a marker is in the three stages that load them. */
static void draw_commit(void)
{
    stimulus_t *in = &bench.in;
    regime_t *r = &bench.regime;

    in->commit = 0;
    bench.since_commit++;
    if (r->gains != GAINS_NONE && bench.since_commit >= COMMIT_SPACING) {
        in->commit = 1;
        bench.since_commit = 0;
        load_gains(in->shadow.reg, r->gains);
        r->gains = GAINS_NONE;
    } else if (bench.since_commit >= COMMIT_SPACING && chance_per_mille(r->commit_per_mille)) {
        in->commit = 1;
        bench.since_commit = 0;
        if (draw(5))
            scramble_shadow(&in->shadow, 1 + (int)draw(6));
    } else if ((bench.since_commit < 0 || bench.since_commit >= STAGES_AFTER_S5)
               && chance(r->scramble_percent)) {
        scramble_shadow(&in->shadow, 1);
    }
}

static void draw_cycle(void)
{
    if (--bench.regime.left <= 0)
        new_regime();

    if (bench.cycle < 3) {
        bench.in.rst_n = 0;
    } else if (bench.cycle == bench.reset_at) {
        bench.in.rst_n = 0;
        bench.reset_left = 1 + (int)draw(3);
        bench.since_commit = -COMMIT_HOLDOFF;
    } else if (bench.reset_left > 0) {
        bench.reset_left--;
        bench.in.rst_n = bench.reset_left == 0;
    } else {
        bench.in.rst_n = 1;
    }
    draw_controls();
    draw_slot();
    draw_commit();
}

/* Reference */

/* Loop arithmetic written out again from the specification, apart from the model's helpers */
static int64_t floor_div(int64_t v, int64_t d)
{
    int64_t q = v / d;

    return (v % d != 0 && v < 0) ? q - 1 : q;
}

static int64_t reference_round(int64_t v, int s)
{
    return floor_div(v + ((int64_t)1 << (s - 1)), (int64_t)1 << s);
}

/* rnd(t 2^e, 29), exact for e >= 29 */
static int64_t reference_scale(int64_t t, int e)
{
    return e >= 29 ? t * ((int64_t)1 << (e - 29)) : reference_round(t, 29 - e);
}

static int64_t reference_wrap(int64_t v, int w)
{
    int64_t span = (int64_t)1 << w;
    int64_t low = floor_div(v, span) * span;

    v -= low;
    return v >= span / 2 ? v - span : v;
}

static int64_t reference_sat(int64_t v, int w)
{
    int64_t top = ((int64_t)1 << (w - 1)) - 1;

    return v > top ? top : (v < -top - 1 ? -top - 1 : v);
}

static int reference_magnitude_bits(int64_t v)
{
    int bits = 0;

    if (v < 0)
        v = -(v + 1);
    while (v) {
        bits++;
        v >>= 1;
    }
    return bits;
}

/* D, and its integrator term after the saturation */
static int64_t reference_dsum(const reference_t *cur, int64_t *nu_term)
{
    int64_t dsum = 0, weighted = 0, raw;

    for (int j = 0; j < HISTORY; j++)
        dsum += floor_div(cur->delta[j], 1024);
    for (int j = 1; j < HISTORY; j++)
        weighted += j * cur->nu_step[j];
    raw = floor_div(bench.lanes * weighted, (int64_t)1 << 26);
    *nu_term = reference_sat(raw, 24);
    if (raw != *nu_term)
        bench.corner[CORNER_NU_TERM_SAT]++;
    return dsum + *nu_term;
}

static void reference_reset(reference_t *ref)
{
    memset(ref, 0, sizeof(*ref));
    memcpy(ref->cfg_det, spec_reset, sizeof(spec_reset));
    memcpy(ref->cfg_sum, spec_reset, sizeof(spec_reset));
    memcpy(ref->cfg_loop, spec_reset, sizeof(spec_reset));
    ref->state = LCR_FX_ST_IDLE;
    ref->lock_clear = 1;
    ref->reset_gains = 1;
}

static uint32_t count_up(uint32_t count)
{
    return count == 0xFFFFFFFFu ? count : count + 1u;
}

static int in_loop(int state)
{
    return state == LCR_FX_ST_PLL_ACQ || state == LCR_FX_ST_TRACK;
}

static int differs(const uint32_t *a, const uint32_t *b, int index, uint32_t mask)
{
    return ((a[index] ^ b[index]) & mask) != 0;
}

static int loop_state(const uint32_t *cfg)
{
    return field(cfg, LCR_FX_CFG_LOOP, 1, 1) ? LCR_FX_ST_PLL_ACQ : LCR_FX_ST_FLL;
}

/* The acknowledge is formed in the cycle, from registers only. */
static int handoff_ack(const reference_t *cur, const stimulus_t *in)
{
    return in->enable && cur->state == LCR_FX_ST_FLL && in->handoff_req && !in->reacquire
           && !(cur->s7.valid && cur->s7.gap) && !in->fade && !cur->fll_restart;
}

/* Sequencer rules in priority order. */
static void sequencer_step(const reference_t *cur, const stimulus_t *in, const uint32_t *cfg,
                           reference_t *next)
{
    int state = cur->state;
    int next_state = state;
    int enter = 0;
    int valid = cur->s7.valid;
    int gap = valid && cur->s7.gap;
    int locked = in->locked && !cur->lock_clear;
    int settled = in->settled && !cur->agc_restart;
    uint32_t dwell = field(cfg, LCR_FX_CFG_GEAR_DWELL, 0, 16);
    uint32_t timeout = field(cfg, LCR_FX_CFG_ACQ_TIMEOUT, 0, 24);
    uint32_t unlock_n = field(cfg, LCR_FX_CFG_UNLOCK_N, 0, 16);
    uint32_t hold_limit = field(cfg, LCR_FX_CFG_HOLD, 0, 24);
    uint32_t grace = field(cfg, LCR_FX_CFG_FADE_EXIT, 16, 16);
    int restart_state = loop_state(cfg);

    bench.trace.cause = "";
    next->agc_restart = 0;
    next->handoff_ack = handoff_ack(cur, in);
    if (in->handoff_req && state == LCR_FX_ST_FLL && !next->handoff_ack && in->enable)
        bench.corner[CORNER_HANDOFF_WAITS]++;

    if (!in->enable) {
        next_state = LCR_FX_ST_IDLE;
        if (in_loop(state))
            bench.corner[CORNER_DISABLE_IN_LOOP]++;
    } else if (state == LCR_FX_ST_HOLDOVER) {
        next->hold_slots = count_up(cur->hold_slots);
        if (next->hold_slots >= hold_limit) {
            next_state = LCR_FX_ST_AGC;
            next->stale = 1;
            next->agc_restart = 1;
            bench.corner[CORNER_HOLD_LIMIT]++;
        } else {
            if (in->reacquire || gap) {
                next->remembered = restart_state;
                next->return_entry = 1;
                bench.corner[CORNER_HOLD_REACQUIRE]++;
            }
            if (!in->fade) {
                next_state = next->remembered;
                enter = next->return_entry;
                next->grace = grace;
                bench.corner[CORNER_FADE_RETURN]++;
            }
        }
    } else if (state == LCR_FX_ST_FLL || in_loop(state)) {
        const char *cause = NULL;

        if (in->reacquire)
            cause = "reacquire";
        else if (gap)
            cause = "gap";

        if (valid && in_loop(state)) {
            int in_grace = cur->grace > 0;

            if (in_grace)
                next->grace = cur->grace - 1;
            next->lock_gained = cur->lock_gained || locked;
            if (locked)
                next->unlocked_slots = 0;
            else if (cur->lock_gained && in_grace) {
                next->unlocked_slots = 0;
                bench.corner[CORNER_GRACE]++;
            } else if (cur->lock_gained)
                next->unlocked_slots = count_up(cur->unlocked_slots);
            if (!cause && !locked && cur->lock_gained && !in_grace
                && next->unlocked_slots >= unlock_n)
                cause = "unlock";

            if (state == LCR_FX_ST_PLL_ACQ && !next->lock_gained) {
                next->acq_slots = count_up(cur->acq_slots);
                if (!cause && timeout != 0 && next->acq_slots >= timeout)
                    cause = "timeout";
            }
            if (state == LCR_FX_ST_PLL_ACQ)
                next->dwell = locked ? count_up(cur->dwell) : 0;
        }

        if (cause) {
            next_state = restart_state;
            enter = 1;
            bench.trace.cause = cause;
            if (!strcmp(cause, "reacquire"))
                bench.corner[CORNER_REACQ_CMD]++;
            else if (!strcmp(cause, "gap"))
                bench.corner[CORNER_REACQ_GAP]++;
            else if (!strcmp(cause, "unlock"))
                bench.corner[CORNER_REACQ_UNLOCK]++;
            else
                bench.corner[CORNER_REACQ_TIMEOUT]++;
        } else if (in->fade) {
            next_state = LCR_FX_ST_HOLDOVER;
        } else if (next->handoff_ack) {
            next_state = LCR_FX_ST_PLL_ACQ;
            enter = 1;
            bench.corner[CORNER_HANDOFF]++;
        } else if (state == LCR_FX_ST_PLL_ACQ && valid && locked && next->dwell >= dwell) {
            next_state = LCR_FX_ST_TRACK;
            bench.corner[CORNER_TO_TRACK]++;
        }
    } else if (state == LCR_FX_ST_IDLE) {
        if (in->running)
            next_state = LCR_FX_ST_AGC;
    } else if (state == LCR_FX_ST_AGC) {
        if (settled) {
            next_state = restart_state;
            enter = 1;
        }
    }

    if (next_state == LCR_FX_ST_HOLDOVER && state != LCR_FX_ST_HOLDOVER) {
        next->remembered = state;
        next->return_entry = 0;
        next->hold_slots = 0;
    }
    if (state == LCR_FX_ST_HOLDOVER && next_state != LCR_FX_ST_HOLDOVER)
        next->return_entry = 0;
    if (enter) {
        next->dwell = 0;
        next->acq_slots = 0;
        next->unlocked_slots = 0;
        next->lock_gained = 0;
        next->grace = 0;
    }
    if (next_state == LCR_FX_ST_IDLE) {
        next->stale = 0;
        next->return_entry = 0;
        next->hold_slots = 0;
        next->grace = 0;
    } else if (locked && in_loop(state)) {
        next->stale = 0;
    }
    next->state = next_state;
    next->hold = next_state == LCR_FX_ST_HOLDOVER;
    next->fll_restart = enter && next_state == LCR_FX_ST_FLL;
    next->lock_clear = next_state == LCR_FX_ST_IDLE || next_state == LCR_FX_ST_AGC
                       || next_state == LCR_FX_ST_FLL || (enter && next_state == LCR_FX_ST_PLL_ACQ);
}

static void loop_step(const reference_t *cur, const stimulus_t *in, reference_t *next)
{
    const uint32_t *cfg;
    int gear, trk, enabled;
    int ki_e = 0, saturated = 0;
    int32_t delta = 0;
    int64_t nu_step = 0;

    if (cur->s7.commit) {
        memcpy(next->cfg_loop, in->shadow.reg, sizeof(next->cfg_loop));
        next->reset_gains = 0;
        if (in_loop(cur->state)
            && (differs(cur->cfg_loop, next->cfg_loop, LCR_FX_CFG_KP_ACQ, 0x001F0FFFu)
                || differs(cur->cfg_loop, next->cfg_loop, LCR_FX_CFG_KI_ACQ, 0x001F0FFFu)
                || differs(cur->cfg_loop, next->cfg_loop, LCR_FX_CFG_KP_TRK, 0x001F0FFFu)
                || differs(cur->cfg_loop, next->cfg_loop, LCR_FX_CFG_KI_TRK, 0x001F0FFFu)))
            bench.corner[CORNER_COMMIT_GAINS]++;
    }
    cfg = next->cfg_loop;
    gear = (int)field(cfg, LCR_FX_CFG_LOOP, 2, 2);
    trk = gear == GEAR_TRK || (gear != GEAR_ACQ && cur->state == LCR_FX_ST_TRACK);
    enabled = in->enable && cur->state != LCR_FX_ST_IDLE;

    memset(&bench.trace, 0, sizeof(bench.trace));
    if (cur->s7.valid && in_loop(cur->state)) {
        uint32_t kp = cfg[trk ? LCR_FX_CFG_KP_TRK : LCR_FX_CFG_KP_ACQ];
        uint32_t ki = cfg[trk ? LCR_FX_CFG_KI_TRK : LCR_FX_CFG_KI_ACQ];
        int kp_e = (int)lcr_fx_field(kp, 16, 5);
        int64_t dsum = reference_dsum(cur, &bench.trace.nu_term);
        int64_t tp = (int64_t)(kp & MANT_MASK) * cur->error_sum * 131072 - cur->hp * dsum;
        int64_t ti = (int64_t)(ki & MANT_MASK) * cur->error_sum * 131072 - cur->hi * dsum;
        int64_t dv;

        ki_e = (int)lcr_fx_field(ki, 16, 5);
        dv = reference_scale(ti, ki_e);

        bench.trace.ran = 1;
        bench.trace.error_sum = cur->error_sum;
        bench.trace.hp = cur->hp;
        bench.trace.hi = cur->hi;
        bench.trace.kp = kp;
        bench.trace.ki = ki;
        bench.trace.dsum = dsum;
        bench.trace.tp = tp;
        bench.trace.ti = ti;
        delta = (int32_t)reference_wrap(reference_scale(tp, kp_e), 32);
        nu_step = reference_sat(dv, 48);

        /* corners of this step */
        bench.group_count[GROUP_KP_EXP][kp_e]++;
        bench.group_count[GROUP_KI_EXP][ki_e]++;
        saturated = nu_step != dv;
        if (saturated)
            bench.group_count[GROUP_DV_SAT_EXP][ki_e]++;
        if (dv > nu_step)
            bench.corner[CORNER_DV_SAT_HIGH]++;
        if (dv < nu_step)
            bench.corner[CORNER_DV_SAT_LOW]++;
        if (dv == (int64_t)1 << 47)
            bench.corner[CORNER_DV_LIMIT_HIGH]++;
        if (dv == -((int64_t)1 << 47))
            bench.corner[CORNER_DV_LIMIT_LOW]++;
        /* bit 28 of TI 2^KI_E set, so the rounding carries into bit 29 */
        if (ki_e < 29 && (((uint64_t)ti >> (28 - ki_e)) & 1u))
            bench.group_count[GROUP_ROUND_CARRY][ki_e]++;
        if (reference_magnitude_bits(cur->hp * dsum) > 48)
            bench.corner[CORNER_HP_DOMINATES]++;
        if (kp_e >= 29 || ki_e >= 29)
            bench.corner[CORNER_BIG_EXP]++;
        if (next->reset_gains)
            bench.corner[CORNER_RESET_GAINS]++;
        if (reference_scale(tp, kp_e) != (int64_t)delta)
            bench.corner[CORNER_DELTA_WRAP]++;
        if (kp_e == 0 && delta != 0)
            bench.corner[CORNER_DELTA_KP_E_MIN]++;
        if (kp_e == 31 && delta != 0)
            bench.corner[CORNER_DELTA_KP_E_MAX]++;
        if ((bench.slot_valid_history & 0x1Fu) != 0x1Fu && (bench.slot_valid_history & 0x1Fu))
            bench.corner[CORNER_HISTORY_HOLE]++;
        if (gear == GEAR_ACQ && cur->state == LCR_FX_ST_TRACK)
            bench.corner[CORNER_FORCE_ACQ_IN_TRACK]++;
        if (gear == GEAR_TRK && cur->state == LCR_FX_ST_PLL_ACQ)
            bench.corner[CORNER_FORCE_TRK_IN_ACQ]++;
    }

    /* a cleared integrator took no step, so its history entry is 0 */
    if (!enabled)
        nu_step = 0;
    for (int j = HISTORY - 1; j > 0; j--) {
        next->delta[j] = cur->delta[j - 1];
        next->nu_step[j] = cur->nu_step[j - 1];
    }
    next->delta[0] = delta;
    next->nu_step[0] = nu_step;
    if (!enabled) {
        next->nu = 0;
    } else if (handoff_ack(cur, in)) {
        /* the hand-off is not clamped, because f_fll already was */
        int64_t sum = cur->nu + ((int64_t)in->f_fll + in->handoff_step) * 65536;

        next->nu = lcr_fx_wrap(sum, 48);
        if (next->nu != sum)
            bench.corner[CORNER_HANDOFF_WRAP]++;
    } else if (cur->s7.valid && in_loop(cur->state)) {
        uint32_t clamp = cfg[LCR_FX_CFG_FREQ_CLAMP];
        int64_t total = lcr_fx_asr(cur->nu, 16) + in->f_fll;
        int64_t sum = cur->nu + nu_step;

        if (total > (int64_t)clamp) {
            next->nu = lcr_fx_wrap(((int64_t)clamp - in->f_fll) * 65536, 48);
            bench.corner[CORNER_NU_CLAMP_HIGH]++;
        } else if (total < -(int64_t)clamp) {
            next->nu = lcr_fx_wrap((-(int64_t)clamp - in->f_fll) * 65536, 48);
            bench.corner[CORNER_NU_CLAMP_LOW]++;
        } else {
            next->nu = lcr_fx_wrap(sum, 48);
            if (next->nu < sum)
                bench.corner[ki_e < 30 ? CORNER_NU_WRAP_UP : CORNER_NU_WRAP_UP_BIG_EXP]++;
            else if (next->nu > sum)
                bench.corner[ki_e < 30 ? CORNER_NU_WRAP_DOWN : CORNER_NU_WRAP_DOWN_BIG_EXP]++;
            if (next->nu != sum && saturated)
                bench.corner[CORNER_NU_WRAP_SAT]++;
        }
    }
    next->gear_trk = trk;

    sequencer_step(cur, in, cfg, next);
}

/* HP and HI use the gear of the step at the next edge, which runs in the state this edge
   writes, so loop_step must have filled next->state. */
static void sums_step(const reference_t *cur, const stimulus_t *in, reference_t *next)
{
    int64_t e = 0, s = 0;
    const uint32_t *cfg;
    int64_t comp_m;
    int gear, trk;

    if (cur->s6.commit) {
        memcpy(next->cfg_sum, in->shadow.reg, sizeof(next->cfg_sum));
        if (differs(cur->cfg_sum, next->cfg_sum, LCR_FX_CFG_COMP, 0x3FFu))
            bench.corner[CORNER_COMMIT_COMP]++;
    }
    cfg = next->cfg_sum;
    comp_m = field(cfg, LCR_FX_CFG_COMP, 0, 10);
    gear = (int)field(cfg, LCR_FX_CFG_LOOP, 2, 2);
    trk = gear == GEAR_TRK || (gear != GEAR_ACQ && next->state == LCR_FX_ST_TRACK);
    for (int k = 0; k < bench.lanes; k++) {
        e += cur->eps[k];
        s += cur->sens[k];
    }
    next->s7 = cur->s6;
    next->error_sum = e;
    next->sens_sum = s;
    next->hp = reference_round(s * comp_m * (cfg[trk ? LCR_FX_CFG_KP_TRK : LCR_FX_CFG_KP_ACQ] & MANT_MASK), 8);
    next->hi = reference_round(s * comp_m * (cfg[trk ? LCR_FX_CFG_KI_TRK : LCR_FX_CFG_KI_ACQ] & MANT_MASK), 8);
}

static void detector_step(const stimulus_t *in, reference_t *next)
{
    int linear;

    if (in->commit) {
        if (differs(next->cfg_det, in->shadow.reg, LCR_FX_CFG_LOOP, 1u))
            bench.corner[CORNER_COMMIT_DET]++;
        memcpy(next->cfg_det, in->shadow.reg, sizeof(next->cfg_det));
    }
    linear = (int)field(next->cfg_det, LCR_FX_CFG_LOOP, 0, 1);
    for (int k = 0; k < bench.lanes; k++) {
        int i = in->in_i[k], q = in->in_q[k];

        next->eps[k] = lcr_fx_pll_eps(i, q, linear);
        next->sens[k] = (int)reference_round((int64_t)i * i - (int64_t)q * q, 6);
        next->power[k] = (int)reference_round((int64_t)i * i + (int64_t)q * q, 6);
        next->cross[k] = (int)reference_round((int64_t)i * q, 5);
        if (in->valid && linear && lcr_fx_rnd((int64_t)q * i, 4) != next->eps[k])
            bench.corner[CORNER_LINEAR_SAT]++;
        if (in->valid && i == -512)
            bench.corner[CORNER_I_MIN]++;
        if (in->valid && next->power[k] == 8192 && next->cross[k] == 8192)
            bench.corner[CORNER_PRODUCTS_FULL]++;
    }
    next->s6.valid = in->valid;
    next->s6.gap = in->gap;
    next->s6.commit = in->commit;
}

static void reference_clock(void)
{
    reference_t next;

    if (!bench.in.rst_n) {
        reference_reset(&bench.ref);
        bench.slot_valid_history = 0;
        return;
    }
    next = bench.ref;
    loop_step(&bench.ref, &bench.in, &next);
    bench.slot_valid_history = (bench.slot_valid_history << 1)
                               | (uint32_t)(bench.ref.s7.valid && in_loop(bench.ref.state));
    sums_step(&bench.ref, &bench.in, &next);
    detector_step(&bench.in, &next);
    bench.ref = next;

    switch (bench.ref.state) {
    case LCR_FX_ST_IDLE:
        bench.corner[CORNER_IDLE]++;
        break;
    case LCR_FX_ST_AGC:
        bench.corner[CORNER_AGC]++;
        break;
    case LCR_FX_ST_PLL_ACQ:
        bench.corner[CORNER_ACQ]++;
        break;
    case LCR_FX_ST_TRACK:
        bench.corner[CORNER_TRACK]++;
        break;
    case LCR_FX_ST_FLL:
        bench.corner[CORNER_FLL]++;
        break;
    case LCR_FX_ST_HOLDOVER:
        bench.corner[CORNER_HOLDOVER]++;
        break;
    default:
        break;
    }
}

/* The model's own lcr_pll step runs beside the reference as a second opinion. */
static void model_reset(void)
{
    lcr_fx_pll_reset(&bench.model->cur.pll);
    memcpy(bench.model->cur.pll.s6.cfg.reg, spec_reset, sizeof(spec_reset));
    memcpy(bench.model->cur.pll.s7.cfg.reg, spec_reset, sizeof(spec_reset));
}

static void model_clock(void)
{
    lcr_fx_t *fx = bench.model;
    lcr_fx_tag_t *s5 = &fx->cur.nco.s5;
    lcr_fx_pll_t *pll = &fx->cur.pll;

    if (!bench.in.rst_n) {
        model_reset();
        return;
    }
    memset(s5, 0, sizeof(*s5));
    s5->valid = bench.in.valid;
    s5->first = bench.in.first;
    s5->gap = bench.in.gap;
    s5->commit = bench.in.commit;
    s5->cfg = bench.in.commit ? bench.in.shadow : pll->s6.cfg;
    for (int k = 0; k < bench.lanes; k++) {
        fx->cur.nco.out_i[k] = bench.in.in_i[k];
        fx->cur.nco.out_q[k] = bench.in.in_q[k];
    }
    fx->cur.csr.enable = bench.in.enable;
    fx->cur.csr.reacquire = bench.in.reacquire;
    fx->cur.ing.running = bench.in.running;
    fx->cur.agc.settled = bench.in.settled;
    fx->cur.agc.fade = bench.in.fade;
    fx->cur.dec.locked = bench.in.locked;
    fx->cur.fll.f_fll = bench.in.f_fll;
    fx->cur.fll.handoff_req = bench.in.handoff_req;
    fx->cur.fll.handoff_step = bench.in.handoff_step;

    bench.model_next.pll = *pll;
    lcr_fx_pll_clock(fx, &bench.model_next);
    *pll = bench.model_next.pll;
}

/* DPI */

void lcr_pll_tb_start(int lanes, int seed, int cycles)
{
    memset(&bench, 0, sizeof(bench));
    bench.lanes = lanes;
    bench.cycles = cycles;
    lcr_rng_seed(&bench.rng, (uint64_t)seed * 0x9E3779B97F4A7C15ull + 0x5Eull);
    lcr_fx_pll_tables_init();
    memcpy(bench.in.shadow.reg, spec_reset, sizeof(spec_reset));
    scramble_shadow(&bench.in.shadow, 12);
    bench.in.enable = 1;
    bench.reset_at = cycles / 2 + (int)draw((uint32_t)(cycles / 4 + 1));
    bench.since_commit = -COMMIT_HOLDOFF;
    new_regime();
    reference_reset(&bench.ref);
    bench.model = lcr_fx_new(lanes);
    if (bench.model)
        model_reset();
}

/* Draws the inputs of the next cycle and steps both references over its edge. */
void lcr_pll_tb_next(void)
{
    draw_cycle();
    reference_clock();
    if (bench.model)
        model_clock();
    bench.cycle++;
}

void lcr_pll_tb_controls(int *rst_n, int *valid, int *first, int *gap, int *commit, int *enable,
                         int *reacquire, int *running, int *settled, int *locked)
{
    *rst_n = bench.in.rst_n;
    *valid = bench.in.valid;
    *first = bench.in.first;
    *gap = bench.in.gap;
    *commit = bench.in.commit;
    *enable = bench.in.enable;
    *reacquire = bench.in.reacquire;
    *running = bench.in.running;
    *settled = bench.in.settled;
    *locked = bench.in.locked;
}

/* I in the low 10 bits, Q in the high 10 bits */
int lcr_pll_tb_lane(int lane)
{
    return (bench.in.in_i[lane] & 0x3FF) | ((bench.in.in_q[lane] & 0x3FF) << 10);
}

void lcr_pll_tb_fll_inputs(int *fade, int *handoff_req, int *f_fll, int *handoff_step)
{
    *fade = bench.in.fade;
    *handoff_req = bench.in.handoff_req;
    *f_fll = bench.in.f_fll;
    *handoff_step = bench.in.handoff_step;
}

/* The acknowledge of the cycle whose inputs were last drawn, and the new registers. */
void lcr_pll_tb_expected_seq(int *handoff_ack, int *hold, int *stale, int *agc_restart,
                             int *fll_restart)
{
    *handoff_ack = bench.ref.handoff_ack;
    *hold = bench.ref.hold;
    *stale = bench.ref.stale;
    *agc_restart = bench.ref.agc_restart;
    *fll_restart = bench.ref.fll_restart;
}

/* s, b and c of a lane and S, with the valid flags of their slots */
void lcr_pll_tb_expected_lane(int lane, int *valid, int *sens, int *power, int *cross)
{
    *valid = bench.ref.s6.valid;
    *sens = bench.ref.sens[lane];
    *power = bench.ref.power[lane];
    *cross = bench.ref.cross[lane];
}

void lcr_pll_tb_expected_sens_sum(int *valid, int *sens_sum)
{
    *valid = bench.ref.s7.valid;
    *sens_sum = (int)bench.ref.sens_sum;
}

int lcr_pll_tb_shadow(int index)
{
    return (int)bench.in.shadow.reg[index];
}

void lcr_pll_tb_expected(long long *delta, long long *nu, int *state, int *gear_trk,
                         int *lock_clear)
{
    *delta = (long long)(uint32_t)bench.ref.delta[0];
    *nu = (long long)((uint64_t)bench.ref.nu & 0xFFFFFFFFFFFFull);
    *state = bench.ref.state;
    *gear_trk = bench.ref.gear_trk;
    *lock_clear = bench.ref.lock_clear;
}

/* Returns 1 when the model's own step disagrees with the reference, printing each field. */
int lcr_pll_tb_model_differs(int cycle)
{
    const lcr_fx_pll_t *pll;
    int bad = 0;

    if (!bench.model) {
        printf("MISMATCH cycle %d model could not be created\n", cycle);
        return 1;
    }
    pll = &bench.model->cur.pll;
    if (pll->delta[0] != bench.ref.delta[0]) {
        printf("MISMATCH cycle %d model pll_delta expected 0x%08x observed 0x%08x\n", cycle,
               (unsigned)bench.ref.delta[0], (unsigned)pll->delta[0]);
        bad = 1;
    }
    if (lcr_fx_wrap(pll->nu, 48) != bench.ref.nu) {
        printf("MISMATCH cycle %d model pll_nu expected 0x%012llx observed 0x%012llx\n", cycle,
               (unsigned long long)((uint64_t)bench.ref.nu & 0xFFFFFFFFFFFFull),
               (unsigned long long)((uint64_t)pll->nu & 0xFFFFFFFFFFFFull));
        bad = 1;
    }
    if (pll->state != bench.ref.state) {
        printf("MISMATCH cycle %d model pll_state expected %d observed %d\n", cycle,
               bench.ref.state, pll->state);
        bad = 1;
    }
    if (pll->gear_trk != bench.ref.gear_trk) {
        printf("MISMATCH cycle %d model pll_gear_trk expected %d observed %d\n", cycle,
               bench.ref.gear_trk, pll->gear_trk);
        bad = 1;
    }
    if (pll->stale != bench.ref.stale || pll->agc_restart != bench.ref.agc_restart
        || pll->fll_restart != bench.ref.fll_restart) {
        printf("MISMATCH cycle %d model stale/agc_restart/fll_restart expected %d/%d/%d "
               "observed %d/%d/%d\n", cycle, bench.ref.stale, bench.ref.agc_restart,
               bench.ref.fll_restart, pll->stale, pll->agc_restart, pll->fll_restart);
        bad = 1;
    }
    for (int k = 0; k < bench.lanes && bench.ref.s6.valid; k++)
        if (pll->sens[k] != bench.ref.sens[k] || pll->power[k] != bench.ref.power[k]
            || pll->cross[k] != bench.ref.cross[k]) {
            printf("MISMATCH cycle %d model lane %d s/b/c expected %d/%d/%d observed %d/%d/%d\n",
                   cycle, k, bench.ref.sens[k], bench.ref.power[k], bench.ref.cross[k],
                   pll->sens[k], pll->power[k], pll->cross[k]);
            bad = 1;
            break;
        }
    if (bench.ref.s7.valid && pll->sens_sum != bench.ref.sens_sum) {
        printf("MISMATCH cycle %d model S expected %lld observed %lld\n", cycle,
               (long long)bench.ref.sens_sum, (long long)pll->sens_sum);
        bad = 1;
    }
    if (pll->lock_clear != bench.ref.lock_clear) {
        printf("MISMATCH cycle %d model pll_lock_clear expected %d observed %d\n", cycle,
               bench.ref.lock_clear, pll->lock_clear);
        bad = 1;
    }
    return bad;
}

/* Context of the last step, printed after a mismatch. */
void lcr_pll_tb_explain(void)
{
    const reference_t *r = &bench.ref;
    const step_trace_t *t = &bench.trace;
    const stimulus_t *in = &bench.in;

    printf("  inputs: rst_n %d valid %d gap %d commit %d enable %d reacquire %d running %d "
           "settled %d locked %d\n",
           in->rst_n, in->valid, in->gap, in->commit, in->enable, in->reacquire, in->running,
           in->settled, in->locked);
    printf("  state %d cause '%s' dwell %u acq slots %u unlocked %u lock gained %d\n", r->state,
           t->cause ? t->cause : "", r->dwell, r->acq_slots, r->unlocked_slots, r->lock_gained);
    if (t->ran)
        printf("  step: E %lld HP %lld HI %lld D %lld (integrator term %lld) TP %lld TI %lld "
               "kp 0x%06x ki 0x%06x\n",
               (long long)t->error_sum, (long long)t->hp, (long long)t->hi, (long long)t->dsum,
               (long long)t->nu_term, (long long)t->tp, (long long)t->ti, t->kp, t->ki);
    printf("  next step: E %lld S %lld HP %lld HI %lld valid %d gap %d commit %d\n",
           (long long)r->error_sum, (long long)r->sens_sum, (long long)r->hp, (long long)r->hi,
           r->s7.valid, r->s7.gap, r->s7.commit);
    printf("  delta history");
    for (int j = 0; j < HISTORY; j++)
        printf(" 0x%08x", (unsigned)r->delta[j]);
    printf("\n  dv history");
    for (int j = 0; j < HISTORY; j++)
        printf(" %lld", (long long)r->nu_step[j]);
    printf("\n  loop cfg: LOOP 0x%x KP_ACQ 0x%06x KI_ACQ 0x%06x KP_TRK 0x%06x KI_TRK 0x%06x "
           "DWELL %u TIMEOUT %u UNLOCK_N %u, COMP_M %u, DET_LINEAR %u\n",
           r->cfg_loop[LCR_FX_CFG_LOOP], r->cfg_loop[LCR_FX_CFG_KP_ACQ],
           r->cfg_loop[LCR_FX_CFG_KI_ACQ], r->cfg_loop[LCR_FX_CFG_KP_TRK],
           r->cfg_loop[LCR_FX_CFG_KI_TRK], r->cfg_loop[LCR_FX_CFG_GEAR_DWELL],
           r->cfg_loop[LCR_FX_CFG_ACQ_TIMEOUT], r->cfg_loop[LCR_FX_CFG_UNLOCK_N],
           r->cfg_sum[LCR_FX_CFG_COMP] & 0x3FFu, r->cfg_det[LCR_FX_CFG_LOOP] & 1u);
    printf("  shadow: LOOP 0x%x KP_ACQ 0x%06x KI_ACQ 0x%06x KP_TRK 0x%06x KI_TRK 0x%06x "
           "COMP 0x%03x\n",
           in->shadow.reg[LCR_FX_CFG_LOOP], in->shadow.reg[LCR_FX_CFG_KP_ACQ],
           in->shadow.reg[LCR_FX_CFG_KI_ACQ], in->shadow.reg[LCR_FX_CFG_KP_TRK],
           in->shadow.reg[LCR_FX_CFG_KI_TRK], in->shadow.reg[LCR_FX_CFG_COMP]);
}

/* Prints how often each corner was reached and returns the number never reached. A group
   counts as reached when every exponent of its range was, and shows its least count. */
int lcr_pll_tb_corners(void)
{
    int missed = 0;

    for (int c = 0; c < CORNER_COUNT; c++) {
        printf("corner %-36s %ld\n", corner_name[c], bench.corner[c]);
        if (bench.corner[c] == 0)
            missed++;
    }
    for (int g = 0; g < GROUP_COUNT; g++) {
        const long *count = bench.group_count[g];
        long least = count[group[g].first];

        for (int e = group[g].first; e <= group[g].last; e++)
            if (count[e] < least)
                least = count[e];
        printf("corner %-36s %ld\n", group[g].name, least);
        printf("exponents");
        for (int e = 0; e < EXP_COUNT; e++)
            printf(" %d:%ld", e, count[e]);
        printf("\n");
        if (least == 0)
            missed++;
    }
    return missed;
}

#ifdef __cplusplus
}
#endif
