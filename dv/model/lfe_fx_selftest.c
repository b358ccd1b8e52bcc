/* Self-test of the looper-FE fixed-point model against independent computations */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lfe_fx_int.h"

typedef struct {
    int passed;
    int failed;
    lfe_fx_t *fx;
    lfe_fx_in_t in;
    lfe_fx_out_t out;
    lfe_fx_obs_t obs;
    uint32_t rng;
} bench_t;

static void check(bench_t *b, const char *name, long long got, long long expected)
{
    if (got == expected) {
        b->passed++;
    } else {
        b->failed++;
        printf("FAIL %s: got %lld, expected %lld\n", name, got, expected);
    }
}

static void check_range(bench_t *b, const char *name, double got, double low, double high)
{
    if (got >= low && got <= high) {
        b->passed++;
    } else {
        b->failed++;
        printf("FAIL %s: %g outside [%g, %g]\n", name, got, low, high);
    }
}

static uint32_t next_random(bench_t *b)
{
    b->rng ^= b->rng << 13;
    b->rng ^= b->rng >> 17;
    b->rng ^= b->rng << 5;
    return b->rng;
}

/* inputs, outputs and boundary signals of one cycle, then its closing edge */
static void sample(bench_t *b)
{
    lfe_fx_set_inputs(b->fx, &b->in);
    lfe_fx_eval(b->fx, &b->out);
    lfe_fx_observe(b->fx, &b->obs);
}

static void cycle(bench_t *b)
{
    sample(b);
    lfe_fx_clock(b->fx);
}

static void start(bench_t *b, int lanes)
{
    if (b->fx)
        lfe_fx_free(b->fx);
    b->fx = lfe_fx_new(lanes);
    memset(&b->in, 0, sizeof(b->in));
    cycle(b);
    b->in.rst_n = 1;
    cycle(b);
    cycle(b);
}

/* one APB transfer, setup then access until pready, returning the wait cycles */
static int apb(bench_t *b, int write, uint32_t addr, uint32_t data, uint32_t strobe,
               uint32_t *rdata, int *slverr)
{
    int waits = 0;

    b->in.psel = 1;
    b->in.penable = 0;
    b->in.pwrite = write;
    b->in.paddr = addr;
    b->in.pwdata = data;
    b->in.pstrb = strobe;
    cycle(b);
    b->in.penable = 1;
    for (;;) {
        sample(b);
        if (b->out.pready)
            break;
        lfe_fx_clock(b->fx);
        waits++;
    }
    if (rdata)
        *rdata = b->out.prdata;
    if (slverr)
        *slverr = b->out.pslverr;
    lfe_fx_clock(b->fx);
    b->in.psel = 0;
    b->in.penable = 0;
    b->in.pwrite = 0;
    return waits;
}

static void reg_write(bench_t *b, uint32_t addr, uint32_t data)
{
    apb(b, 1, addr, data, 0xF, NULL, NULL);
}

static uint32_t reg_read(bench_t *b, uint32_t addr)
{
    uint32_t data;

    apb(b, 0, addr, 0, 0, &data, NULL);
    return data;
}

/* register header */

typedef struct {
    char name[64];
    uint32_t value;
} header_entry_t;

static int read_header(const char *path, header_entry_t *entries, int capacity)
{
    FILE *file = fopen(path, "r");
    char line[256];
    int count = 0;

    if (!file)
        return -1;
    while (fgets(line, sizeof(line), file) && count < capacity) {
        char name[64];
        char literal[64];
        char digits[64];
        int width;
        int n = 0;

        if (sscanf(line, " localparam [%d:0] %63s = %63[^;];", &width, name, literal) != 3)
            continue;
        {
            const char *tick = strchr(literal, '\'');
            if (!tick || tick[1] != 'h')
                continue;
            for (const char *p = tick + 2; *p && n < 63; p++)
                if (*p != '_')
                    digits[n++] = *p;
        }
        digits[n] = 0;
        strcpy(entries[count].name, name);
        entries[count].value = (uint32_t)strtoul(digits, NULL, 16);
        count++;
    }
    fclose(file);
    return count;
}

static int header_value(const header_entry_t *entries, int count, const char *name,
                        uint32_t *value)
{
    for (int k = 0; k < count; k++)
        if (!strcmp(entries[k].name, name)) {
            *value = entries[k].value;
            return 1;
        }
    return 0;
}

static const char *const shadow_names[LFE_FX_CFG_COUNT] = {
    "MODE_CFG", "TKP_ACQ", "TKI_ACQ", "TKP_TRK", "TKI_TRK", "TLOCK_CFG", "TDWELL",
    "LEVEL_CFG", "FADE_CFG", "HOLD_CFG", "DESKEW", "DC_CFG", "CMA_CFG", "CONV_CFG",
    "SING_CFG",
};

/* Reset values and addresses come from the register header itself, so a header change
   that the model misses fails here. */
static void test_register_header(bench_t *b, const char *path)
{
    header_entry_t entries[160];
    int count = read_header(path, entries, 160);
    uint32_t value = 0;
    char name[80];

    if (count <= 0) {
        b->failed++;
        printf("FAIL register header %s could not be read\n", path);
        return;
    }

    start(b, 32);
    check(b, "shadow registers in the public header", LFE_FX_SHADOWS, LFE_FX_CFG_COUNT);
    check(b, "header ID", header_value(entries, count, "LFE_ID_VALUE", &value), 1);
    check(b, "ID value", reg_read(b, LFE_FX_REG_ID), value);
    for (int k = 0; k < LFE_FX_CFG_COUNT; k++) {
        uint32_t address = 0;

        snprintf(name, sizeof(name), "LFE_REG_%s", shadow_names[k]);
        check(b, name, header_value(entries, count, name, &address), 1);
        check(b, name, address, LFE_FX_REG_MODE_CFG + 4u * (uint32_t)k);
        snprintf(name, sizeof(name), "LFE_RST_%s", shadow_names[k]);
        check(b, name, header_value(entries, count, name, &value), 1);
        check(b, name, reg_read(b, address), value);
        check(b, "reset within mask", value & ~lfe_fx_cfg_mask[k], 0);
    }
    for (int t = 0; t < 4; t++)
        check(b, "tap shadow reset", reg_read(b, LFE_FX_REG_TAP_A + 4u * (uint32_t)t), 0);
    check(b, "CNT_SAT_Y address",
          header_value(entries, count, "LFE_REG_CNT_SAT_Y", &value) && value == LFE_FX_REG_CNT_SAT_Y, 1);
    check(b, "OBS_CODE address",
          header_value(entries, count, "LFE_REG_OBS_CODE", &value) && value == LFE_FX_REG_OBS_CODE, 1);
}

/* reset and APB */

static void test_reset_and_pready(bench_t *b)
{
    b->fx = b->fx ? b->fx : lfe_fx_new(32);
    memset(&b->in, 0, sizeof(b->in));
    b->in.psel = 1;
    b->in.penable = 1;
    sample(b);
    check(b, "pready in reset", b->out.pready, 0);
    check(b, "in_reset while rst_n low", b->obs.in_reset, 1);
    lfe_fx_clock(b->fx);

    b->in.rst_n = 1;
    sample(b);
    check(b, "in reset after first edge", b->obs.in_reset, 1);
    lfe_fx_clock(b->fx);
    sample(b);
    check(b, "in reset after second edge", b->obs.in_reset, 1);
    lfe_fx_clock(b->fx);
    sample(b);
    check(b, "out of reset after third edge", b->obs.in_reset, 0);
    check(b, "ing_touch_s2 resets to 1", b->obs.ing_touch_s2, 1);
    check(b, "pol_touch_s5 resets to 1", b->obs.pol_touch_s5, 1);
    check(b, "tim_gear_trk resets to 0", b->obs.tim_gear_trk, 0);
    check(b, "lvl_norm_mant resets to 512", b->obs.lvl_norm_mant, 512);
    check(b, "lvl_tap0 resets to 2047", b->obs.lvl_tap0, 2047);
    check(b, "seq_state resets to IDLE", b->obs.seq_state, LFE_FX_ST_IDLE);
    check(b, "pready low in the first cycle after reset", b->out.pready, 0);
    lfe_fx_clock(b->fx);
    sample(b);
    check(b, "pready high after that", b->out.pready, 1);
    b->in.psel = 0;
    b->in.penable = 0;
    cycle(b);
}

static void test_apb(bench_t *b)
{
    int slverr;
    uint32_t data;

    start(b, 32);
    apb(b, 0, 0x0F0, 0, 0, &data, &slverr);
    check(b, "unmapped read error", slverr, 1);
    check(b, "unmapped read data", data, 0);
    apb(b, 1, LFE_FX_REG_ID, 0, 0xF, NULL, &slverr);
    check(b, "ID write error", slverr, 1);
    apb(b, 1, LFE_FX_REG_TAP_A, 0x123, 0xF, NULL, &slverr);
    check(b, "tap write outside FROZEN", slverr, 1);
    apb(b, 1, LFE_FX_REG_INT_ENABLE, 0x1FF, 0xF, NULL, &slverr);
    check(b, "INT_ENABLE write ok", slverr, 0);
    check(b, "INT_ENABLE", reg_read(b, LFE_FX_REG_INT_ENABLE), 0x1FF);
    apb(b, 1, LFE_FX_REG_INT_ENABLE, 0x0, 0x2, NULL, NULL);
    check(b, "INT_ENABLE byte 1 only", reg_read(b, LFE_FX_REG_INT_ENABLE), 0xFF);
    apb(b, 0, LFE_FX_REG_CMD, 0, 0, &data, &slverr);
    check(b, "CMD reads 0", data, 0);
    check(b, "CMD read ok", slverr, 0);

    /* field masks and strobes */
    reg_write(b, LFE_FX_REG_MODE_CFG, 0xFFFFFFFFu);
    check(b, "MODE_CFG mask", reg_read(b, LFE_FX_REG_MODE_CFG), 0x337);
    apb(b, 1, LFE_FX_REG_TDWELL, 0x11223344u, 0x5, NULL, NULL);
    check(b, "TDWELL strobes", reg_read(b, LFE_FX_REG_TDWELL), 0x04220244u);

    /* tap writes once the shadow mode is FROZEN, with the register layout */
    reg_write(b, LFE_FX_REG_MODE_CFG, 0x26);
    apb(b, 1, LFE_FX_REG_TAP_B, 0xFABC0801u, 0xF, NULL, &slverr);
    check(b, "tap write in FROZEN", slverr, 0);
    check(b, "tap read", reg_read(b, LFE_FX_REG_TAP_B), 0x0ABC0801u);
    sample(b);
    check(b, "csr_taps b {Q, I}", b->obs.csr_taps[1], 0xABC801u);

    /* prdata is zero outside a read access phase */
    b->in.psel = 1;
    b->in.paddr = LFE_FX_REG_ID;
    sample(b);
    check(b, "prdata in setup", b->out.prdata, 0);
    b->in.psel = 0;
    cycle(b);
}

/* For a commit written at edge e, busy lasts from e to e + 8, the marker request comes in
   the cycle after e, COMMIT_DONE at e + 8, and a shadow write behind it completes at e + 9. */
static void test_commit_timing(bench_t *b)
{
    int busy_edges = 0;
    int request_cycle = -1;
    int done_cycle = -1;
    int waits;

    start(b, 32);
    reg_write(b, LFE_FX_REG_CMD, LFE_FX_CMD_COMMIT);
    for (int k = 1; k <= 12; k++) {
        sample(b);
        if (lfe_fx_status_word(b->fx, &b->obs) & (1u << 8))
            busy_edges = k;
        if (b->obs.csr_commit_req && request_cycle < 0)
            request_cycle = k;
        if ((b->fx->cur.csr.int_status >> LFE_FX_INT_COMMIT_DONE) & 1u && done_cycle < 0)
            done_cycle = k;
        lfe_fx_clock(b->fx);
    }
    check(b, "commit busy through e + 7", busy_edges, 8);
    check(b, "commit request in the cycle after e", request_cycle, 1);
    check(b, "COMMIT_DONE from e + 8", done_cycle, 9);

    reg_write(b, LFE_FX_REG_CMD, LFE_FX_CMD_COMMIT);
    waits = apb(b, 1, LFE_FX_REG_HOLD_CFG, 0x1234, 0xF, NULL, NULL);
    check(b, "held shadow write waits", waits, 7);
    check(b, "held write lands", reg_read(b, LFE_FX_REG_HOLD_CFG), 0x1234);
    reg_write(b, LFE_FX_REG_CMD, LFE_FX_CMD_COMMIT);
    waits = apb(b, 0, LFE_FX_REG_HOLD_CFG, 0, 0, NULL, NULL);
    check(b, "reads never wait", waits, 0);
    waits = apb(b, 1, LFE_FX_REG_INT_ENABLE, 1, 0xF, NULL, NULL);
    check(b, "INT_ENABLE write not held", waits, 0);
}

static void test_interrupt_clear(bench_t *b)
{
    start(b, 32);
    reg_write(b, LFE_FX_REG_INT_ENABLE, 1u << LFE_FX_INT_COMMIT_DONE);
    reg_write(b, LFE_FX_REG_CMD, LFE_FX_CMD_COMMIT);
    for (int k = 0; k < 10; k++)
        cycle(b);
    sample(b);
    check(b, "irq after COMMIT_DONE", b->out.irq, 1);
    reg_write(b, LFE_FX_REG_INT_STATUS, 0xFFFFFFFFu);
    sample(b);
    check(b, "irq after clear", b->out.irq, 0);
    check(b, "INT_STATUS cleared", reg_read(b, LFE_FX_REG_INT_STATUS), 0);
}

/* arithmetic against direct computation */

static long long round_half_up(double v)
{
    return (long long)floor(v + 0.5);
}

static void test_tables(bench_t *b)
{
    for (int i = 0; i < 64; i++) {
        check(b, "GAIN_MANT", lfe_fx_gain_mant[i], round_half_up(256.0 * pow(2.0, i / 64.0)));
        check(b, "LOG2_FRAC", lfe_fx_log2_frac[i], round_half_up(64.0 * log2(1.0 + i / 64.0)));
    }
}

static void test_level_math(bench_t *b)
{
    double worst_log = 0.0;
    double worst_mant = 0.0;
    double worst_tap = 0.0;

    check(b, "LOG below one", lfe_fx_level_log(0xFFFFu), 0);
    check(b, "LOG of one", lfe_fx_level_log(0x10000u), 0);
    check(b, "LOG of 1024", lfe_fx_level_log(1024u << 16), 640);
    check(b, "tap0 at L 640", lfe_fx_tap0(640), 512);
    check(b, "tap0 at L 0", lfe_fx_tap0(0), 2047);
    check(b, "tap0 at level 64", lfe_fx_tap0(384), 2047);
    check(b, "mant at f 0", lfe_fx_norm_mant(640), 512);

    for (uint32_t v = 1u << 16; v < (1u << 31) - (1u << 20); v += (v >> 7) + 12345u) {
        double err = fabs(lfe_fx_level_log(v) - 64.0 * log2(v / 65536.0));
        worst_log = err > worst_log ? err : worst_log;
    }
    for (int log = 0; log < 960; log++) {
        double mant = lfe_fx_norm_mant(log);
        double exact_mant = pow(2.0, 9.0 - (log & 63) / 64.0);
        double tap = lfe_fx_tap0(log);
        double exact_tap = pow(2.0, 14.0 - log / 128.0);
        double err_mant = fabs(mant - exact_mant);
        double err_tap = fabs(tap / (exact_tap > 2047.0 ? 2047.0 : exact_tap) - 1.0);

        worst_mant = err_mant > worst_mant ? err_mant : worst_mant;
        worst_tap = err_tap > worst_tap ? err_tap : worst_tap;
        /* g = mant 2^-(9 + exp) stays within 1 % of 2^(-L / 64) */
        check_range(b, "normalization of L", mant * pow(2.0, -(9 + (log >> 6))) * pow(2.0, log / 64.0),
                    0.99, 1.01);
    }
    /* six mantissa bits below the leading one (1.4) and a rounded table (0.5) */
    check_range(b, "LOG error in 1/64", worst_log, 0.0, 1.95);
    check_range(b, "mantissa error", worst_mant, 0.0, 1.0);
    /* L halved costs up to 2^(1/128), and the table adds its own rounding */
    check_range(b, "tap0 relative error", worst_tap, 0.0, 0.01);
}

static int random_tap(bench_t *b)
{
    return (int)(next_random(b) % 4095u) - 2047;
}

static int random_sample(bench_t *b)
{
    return (int)(next_random(b) & 0xFFu) - 128;
}

/* the butterfly against a complex product in doubles */
static void test_butterfly(bench_t *b)
{
    int mismatches = 0;
    int sat_mismatches = 0;
    int zi;
    int zq;
    lfe_fx_tap_t half = {256, 0};
    lfe_fx_tap_t zero = {0, 0};
    lfe_fx_tap_t one = {512, 0};

    lfe_fx_butterfly(half, zero, 3, 5, 0, 0, &zi, &zq);
    check(b, "0.5 (3 + 5j) I", zi, 2);
    check(b, "0.5 (3 + 5j) Q", zq, 3);
    check(b, "+127.5 saturates", lfe_fx_butterfly(one, half, 127, 0, 1, 0, &zi, &zq), 1);
    check(b, "+127.5 to 127", zi, 127);
    check(b, "-128.5 in range", lfe_fx_butterfly(one, half, -128, 0, -1, 0, &zi, &zq), 0);
    check(b, "-128.5 to -128", zi, -128);

    for (int trial = 0; trial < 200000; trial++) {
        lfe_fx_tap_t first = {random_tap(b), random_tap(b)};
        lfe_fx_tap_t second = {random_tap(b), random_tap(b)};
        int xi = random_sample(b);
        int xq = random_sample(b);
        int yi = random_sample(b);
        int yq = random_sample(b);
        double re = (first.i * (double)xi - first.q * (double)xq + second.i * (double)yi -
                     second.q * (double)yq) / 512.0;
        double im = (first.i * (double)xq + first.q * (double)xi + second.i * (double)yq +
                     second.q * (double)yi) / 512.0;
        long long ri = round_half_up(re);
        long long rq = round_half_up(im);
        long long ei = ri > 127 ? 127 : (ri < -128 ? -128 : ri);
        long long eq = rq > 127 ? 127 : (rq < -128 ? -128 : rq);
        int saturated = lfe_fx_butterfly(first, second, xi, xq, yi, yq, &zi, &zq);

        mismatches += zi != ei || zq != eq;
        sat_mismatches += saturated != (ei != ri) + (eq != rq);
    }
    check(b, "butterfly against complex product", mismatches, 0);
    check(b, "butterfly saturation count", sat_mismatches, 0);
}

static void test_gardner(bench_t *b)
{
    int mismatches = 0;

    for (int trial = 0; trial < 100000; trial++) {
        int i[3] = {random_sample(b), random_sample(b), random_sample(b)};
        int q[3] = {random_sample(b), random_sample(b), random_sample(b)};
        /* Re{conj(s(k - 1/2)) (s(k) - s(k - 1))} */
        double dr = i[2] - i[0];
        double di = q[2] - q[0];
        double expected = i[1] * dr + q[1] * di;

        mismatches += lfe_fx_gardner_term(i, q) != (long long)expected;
    }
    check(b, "Gardner term", mismatches, 0);
}

/* Kp u in 2^-28 steps against sum g K / N in doubles */
static void test_timing_scale(bench_t *b)
{
    double worst = 0.0;

    for (int trial = 0; trial < 20000; trial++) {
        int lanes = 4 << (next_random(b) % 4u);
        int log2_lanes = lfe_fx_log2_lanes(lanes);
        int64_t sum = (int64_t)(next_random(b) % (2u << (16 + log2_lanes))) - ((int64_t)1 << (16 + log2_lanes));
        uint32_t mant = 256u + next_random(b) % 257u;
        int exp = (int)(next_random(b) % 15u);
        uint32_t k_mant = 2048u + next_random(b) % 2048u;
        int k_exp = 8 + (int)(next_random(b) % 20u);
        int shift = exp + k_exp + log2_lanes - 19;
        int64_t got = lfe_fx_timing_scale(sum, mant * k_mant, shift);
        double exact = (double)sum * mant * pow(2.0, -(9 + exp)) / lanes * k_mant *
                       pow(2.0, -k_exp) * pow(2.0, 28);
        double err;

        if (fabs(exact) > 2147483647.0)
            continue;
        err = fabs((double)got - exact);
        worst = err > worst ? err : worst;
    }
    check_range(b, "scaled detector term error in 2^-28", worst, 0.0, 0.5 + 1e-9);
    check(b, "scaled term saturates", lfe_fx_timing_scale((int64_t)1 << 20, 1u << 21, -17),
          0x7FFFFFFFLL);
    check(b, "scaled term saturates low", lfe_fx_timing_scale(-((int64_t)1 << 20), 1u << 21, -17),
          -0x80000000LL);
}

/* The slew limit: a large demand moves the code by exactly MAX_STEP per clock, the
   backlog is dropped and phi stays within half a step of the code. */
static void test_slew_limit(bench_t *b)
{
    const int64_t step = (int64_t)1 << 28;

    for (int max_step = 1; max_step <= 3; max_step++) {
        int code = 100;
        uint64_t phi = (uint64_t)code << 28;
        int64_t nu = 0;
        int wrong_moves = 0;
        int far = 0;

        for (int k = 0; k < 300; k++) {
            int before = code;
            int64_t r;

            lfe_fx_timing_filter(max_step, 1, 40 * step, 8 * step, &code, &phi, &nu);
            wrong_moves += ((code - before) & 0x7F) != max_step;
            r = lfe_fx_wrap((int64_t)((phi - ((uint64_t)code << 28)) & ((UINT64_C(1) << 35) - 1u)), 35);
            far += r < -(step / 2) || r >= step / 2;
        }
        check(b, "code moves MAX_STEP per clock", wrong_moves, 0);
        check(b, "phi within half a step", far, 0);
        check(b, "nu clamped to MAX_STEP", nu, max_step * step);
    }

    /* worked example with M 2, code 40, phi 40.3, nu 1.6 and p 1.5 */
    {
        int code = 40;
        uint64_t phi = ((uint64_t)40 << 28) + (uint64_t)(0.3 * step);
        int64_t nu = (int64_t)(1.6 * step);

        lfe_fx_timing_filter(2, 1, (int64_t)(1.5 * step), 0, &code, &phi, &nu);
        check(b, "example code", code, 42);
        check(b, "example phi", (long long)phi, 42LL << 28);
    }

    /* coast keeps turning at the held rate */
    {
        int code = 127;
        uint64_t phi = (uint64_t)127 << 28;
        int64_t nu = step / 2;

        for (int k = 0; k < 8; k++)
            lfe_fx_timing_filter(2, 0, 30 * step, 30 * step, &code, &phi, &nu);
        check(b, "coast at half a step per block", code, (127 + 4) & 0x7F);
        check(b, "coast keeps nu", nu, step / 2);
    }
}

static void test_dc_math(bench_t *b)
{
    /* a constant mean of -3.25 codes at 32 lanes, shift 4 */
    int dc = 0;
    int block_sum = -208;

    for (int k = 0; k < 400; k++)
        dc = lfe_fx_dc_step(dc, block_sum, 32, 4);
    /* the rounded step stops within 2^(SH - 1) of the mean */
    check_range(b, "DC estimate of -3.25 in 2^-8", dc, -840.0, -824.0);
    check(b, "DC code of -3.25", lfe_fx_dc_code(dc), -3);
    check(b, "DC code saturates", lfe_fx_dc_code(32767), 127);
    check(b, "DC step with shift 0", lfe_fx_dc_step(100, 64, 32, 0), 256);
}

static void test_accumulators(bench_t *b)
{
    check(b, "load 5 presents 5", lfe_fx_asr(lfe_fx_acc_load(5), 10), 5);
    check(b, "load -2048 presents -2047", lfe_fx_asr(lfe_fx_acc_load(-2048), 10), -2047);
    check(b, "accumulator upper bound", lfe_fx_acc_add(lfe_fx_acc_load(2047), 1 << 20), 2048 * 1024 - 1);
    check(b, "accumulator lower bound", lfe_fx_acc_add(lfe_fx_acc_load(-2047), -(1 << 20)), -2047 * 1024);
    check(b, "MODE 3 is FROZEN", lfe_fx_cma_mode(3), LFE_FX_MODE_FROZEN);
}

/* whole block, cycle by cycle */

#define HISTORY 16

typedef struct {
    int8_t beat[HISTORY][LFE_FX_CONV][LFE_FX_MAX_SAMPLES];
    int valid[HISTORY];
    long cycle;
} stream_t;

/* BPSK on X (and Y when amplitude_y is non-zero), on-time samples at the symbol values
   and mid samples halfway between neighbours, so every Gardner term is zero. The mid
   sample after the last lane is 0 because the next symbol is not drawn yet. */
static void bpsk_beat(bench_t *b, int amplitude_x, int amplitude_y, int offset_xq)
{
    int lanes = lfe_fx_lanes(b->fx);
    static const int conv_amplitude_sign[LFE_FX_CONV] = {1, 0, 1, 0};

    for (int c = 0; c < LFE_FX_CONV; c++) {
        int amplitude = c < 2 ? amplitude_x : amplitude_y;
        for (int k = 0; k < lanes; k++) {
            int symbol = conv_amplitude_sign[c] ? ((next_random(b) & 1u) ? amplitude : -amplitude) : 0;

            b->in.smp[c][2 * k] = (int8_t)symbol;
            if (k > 0)
                b->in.smp[c][2 * k - 1] = (int8_t)((b->in.smp[c][2 * k - 2] + symbol) / 2);
        }
        b->in.smp[c][2 * lanes - 1] = 0;
        if (c == LFE_FX_XQ)
            for (int m = 0; m < 2 * lanes; m++)
                b->in.smp[c][m] = (int8_t)(b->in.smp[c][m] + offset_xq);
    }
}

static void stream_cycle(bench_t *b, stream_t *st, int valid)
{
    int slot = (int)(st->cycle % HISTORY);

    b->in.s_axis_tvalid = valid;
    memcpy(st->beat[slot], b->in.smp, sizeof(st->beat[slot]));
    st->valid[slot] = valid;
    cycle(b);
    st->cycle++;
}

static void configure(bench_t *b, uint32_t mode_cfg, uint32_t level_cfg, uint32_t tdwell,
                      uint32_t dc_cfg)
{
    reg_write(b, LFE_FX_REG_MODE_CFG, mode_cfg);
    reg_write(b, LFE_FX_REG_LEVEL_CFG, level_cfg);
    reg_write(b, LFE_FX_REG_TDWELL, tdwell);
    reg_write(b, LFE_FX_REG_DC_CFG, dc_cfg);
}

static void commit_and_enable(bench_t *b)
{
    reg_write(b, LFE_FX_REG_CMD, LFE_FX_CMD_COMMIT);
    for (int k = 0; k < 10; k++)
        cycle(b);
    reg_write(b, LFE_FX_REG_CTRL, 1);
}

/* runs BPSK until the state is reached and returns the clocks taken, or -1 */
static int run_until_state(bench_t *b, stream_t *st, int state, int limit, int amplitude_x,
                           int amplitude_y)
{
    for (int k = 0; k < limit; k++) {
        bpsk_beat(b, amplitude_x, amplitude_y, 0);
        stream_cycle(b, st, 1);
        if (b->obs.seq_state == state)
            return k;
    }
    return -1;
}

/* With identity taps in FROZEN every output beat is the on-time input of six clocks
   earlier, and a missing beat, a touched beat and the Y stream follow the egress rules. */
static void test_latency_and_gaps(bench_t *b, int lanes)
{
    stream_t st;
    int compared = 0;
    int wrong = 0;
    int wrong_valid = 0;
    int reached;
    long touched_at = -1;
    uint32_t count;

    memset(&st, 0, sizeof(st));
    start(b, lanes);
    configure(b, 0x21, 0x00081084u, 0x00040004u, 0x0);
    commit_and_enable(b);
    reached = run_until_state(b, &st, LFE_FX_ST_T_TRACK, 2000, 40, 30);
    check(b, "DUAL run reaches T_TRACK", reached >= 0, 1);

    /* IDLE and the start of T_ACQ load the taps, so FROZEN taps are committed here */
    reg_write(b, LFE_FX_REG_MODE_CFG, 0x22);
    reg_write(b, LFE_FX_REG_TAP_A, 512);
    reg_write(b, LFE_FX_REG_TAP_B, 0);
    reg_write(b, LFE_FX_REG_TAP_C, 0);
    reg_write(b, LFE_FX_REG_TAP_D, 512);
    reg_write(b, LFE_FX_REG_CMD, LFE_FX_CMD_COMMIT);
    for (int k = 0; k < 12; k++) {
        bpsk_beat(b, 40, 30, 0);
        stream_cycle(b, &st, 1);
    }
    check(b, "identity taps applied", b->obs.cma_taps[0], 512);
    check(b, "FROZEN mode active", b->obs.cma_mode, LFE_FX_MODE_FROZEN);

    for (int k = 0; k < 300; k++) {
        int valid = 1;

        if (k == 150)
            valid = 0;
        if (k == 200) {
            /* deskew on YQ makes the beat after the next missing one touched */
            reg_write(b, LFE_FX_REG_DESKEW, 0x3000);
            reg_write(b, LFE_FX_REG_CMD, LFE_FX_CMD_COMMIT);
        }
        if (k == 240) {
            valid = 0;
            touched_at = st.cycle + 1;
        }
        bpsk_beat(b, 40, 30, 0);
        stream_cycle(b, &st, valid);
        if (k < 20)
            continue;

        /* the beat on the output now was on the input six clocks ago */
        {
            long source = st.cycle - 1 - 6;
            int slot = (int)(source % HISTORY);
            int expect_valid = st.valid[slot] && source != touched_at;

            wrong_valid += b->out.m_axis_x_tvalid != expect_valid;
            wrong_valid += b->out.m_axis_y_tvalid != expect_valid;
            if (b->out.m_axis_x_tvalid && source < 200) {
                for (int lane = 0; lane < lanes; lane++) {
                    wrong += b->out.x.i[lane] != st.beat[slot][LFE_FX_XI][2 * lane];
                    wrong += b->out.x.q[lane] != st.beat[slot][LFE_FX_XQ][2 * lane];
                    wrong += b->out.y.i[lane] != st.beat[slot][LFE_FX_YI][2 * lane];
                    wrong += b->out.y.q[lane] != st.beat[slot][LFE_FX_YQ][2 * lane];
                }
                compared++;
            }
        }
    }
    check(b, "beats compared at latency 6", compared > 100, 1);
    check(b, "output data is the input of six clocks before", wrong, 0);
    check(b, "output valid follows input, gap and touch", wrong_valid, 0);
    count = reg_read(b, LFE_FX_REG_CNT_MISSING);
    check(b, "two missing beats counted", count, 2);
    check(b, "MISSING interrupt", (reg_read(b, LFE_FX_REG_INT_STATUS) >> LFE_FX_INT_MISSING) & 1u, 1);
    check(b, "missing beats change no state", b->obs.seq_state, LFE_FX_ST_T_TRACK);
    check(b, "code holds without a timing error", b->obs.tim_code, 0);
}

/* The commit marker reaches ing_commit_s2 two clocks after csr_commit_req, and
   REACQUIRE acts at the edge after its write. */
static void test_command_timing(bench_t *b)
{
    int request = -1;
    int marker = -1;

    start(b, 8);
    reg_write(b, LFE_FX_REG_CMD, LFE_FX_CMD_COMMIT);
    for (int k = 1; k <= 6; k++) {
        sample(b);
        if (b->obs.csr_commit_req)
            request = request < 0 ? k : 99;
        if (b->obs.ing_commit_s2)
            marker = marker < 0 ? k : 99;
        lfe_fx_clock(b->fx);
    }
    check(b, "csr_commit_req one clock after e", request, 1);
    check(b, "ing_commit_s2 two clocks later", marker, 3);
}

static double mean_power(const lfe_fx_lanes_t *z, int lanes)
{
    double sum = 0.0;

    for (int k = 0; k < lanes; k++)
        sum += (double)z->i[k] * z->i[k] + (double)z->q[k] * z->q[k];
    return sum / lanes;
}

/* mean square per converter sample of the beat on the input */
static double beat_power(const bench_t *b, int lanes)
{
    double squares = 0.0;

    for (int c = 0; c < LFE_FX_CONV; c++)
        for (int m = 0; m < 2 * lanes; m++)
            squares += (double)b->in.smp[c][m] * b->in.smp[c][m];
    return squares / (8.0 * lanes);
}

/* SINGLE on a BPSK signal in X covers the start tap from the level, CMA toward
   |z|^2 = R, convergence and gate, then a fade, its end, and a holdover past HOLD. */
static void test_single_run(bench_t *b, int lanes)
{
    stream_t st;
    double power_sum = 0.0;
    int power_beats = 0;
    double level = 0.0;
    int reached;
    int tap0;
    int held_taps = 1;
    uint32_t taps_before[4];
    uint32_t status;
    uint32_t events;
    int fade_steps = -1;
    int rise_at = -1;

    memset(&st, 0, sizeof(st));
    start(b, lanes);
    configure(b, 0x20, 0x00081084u, 0x00040004u, 0x0);
    /* This signal has all its power in X I, so |z|^2 starts near 4R and the reset steps
       would overshoot. MU_ACQ 10 and MU_TRK 12 keep the test on the stable side. */
    reg_write(b, LFE_FX_REG_CMA_CFG, 0x000850CAu);
    commit_and_enable(b);

    /* level and starting tap */
    for (int k = 0; k < 4000 && b->obs.seq_state != LFE_FX_ST_T_ACQ; k++) {
        bpsk_beat(b, 40, 0, 0);
        stream_cycle(b, &st, 1);
    }
    check(b, "SINGLE run reaches T_ACQ", b->obs.seq_state, LFE_FX_ST_T_ACQ);
    check(b, "tap init with the entry", b->obs.seq_tap_init, 1);
    tap0 = b->obs.lvl_tap0;
    bpsk_beat(b, 40, 0, 0);
    stream_cycle(b, &st, 1);
    check(b, "starting tap from lvl_tap0", (int)(b->obs.cma_taps[0] & 0xFFFu), tap0);
    check(b, "SINGLE d is conj(a)", b->obs.cma_taps[3], b->obs.cma_taps[0]);
    check(b, "SINGLE c is -conj(b)", b->obs.cma_taps[2], 0);

    /* CMA and convergence. The first T_TRACK clock updates the averages at its closing
       edge, held sees the 256th update at edge 9 and the flag follows at edge 10. This
       signal reads as converged from the start, so the rise is seen in clock 258 exactly. */
    reached = run_until_state(b, &st, LFE_FX_ST_T_TRACK, 2000, 40, 0);
    check(b, "SINGLE run reaches T_TRACK", reached >= 0, 1);
    for (int k = 0; k < 6000; k++) {
        bpsk_beat(b, 40, 0, 0);
        if (k >= 4000)
            level += beat_power(b, lanes) / 2000.0;
        stream_cycle(b, &st, 1);
        if (b->obs.cma_converged_rise && rise_at < 0)
            rise_at = k + 1;
        if (k >= 5000 && b->out.m_axis_x_tvalid) {
            power_sum += mean_power(&b->out.x, lanes);
            power_beats++;
        }
    }
    /* the settled slow average against the power the bench sent */
    check_range(b, "lvl_tap0 against 2^9 sqrt(R / 2P)", b->obs.lvl_tap0 / (512.0 * sqrt(1024.0 / level)),
                0.97, 1.03);
    check(b, "X output valid in T_TRACK", power_beats > 900, 1);
    check(b, "Y output never valid in SINGLE", b->out.m_axis_y_tvalid, 0);
    check_range(b, "CMA output power over R", power_beats ? power_sum / power_beats / 2048.0 : 0.0,
                0.85, 1.15);
    status = reg_read(b, LFE_FX_REG_STATUS);
    check(b, "STATUS state T_TRACK", status & 7u, LFE_FX_ST_T_TRACK);
    check(b, "STATUS converged", (status >> 4) & 1u, 1);
    check(b, "flag held off for 2^CONV_SH updates", rise_at, 258);
    check(b, "STATUS gate open", (status >> 5) & 1u, 1);
    check(b, "STATUS tracking gear", (status >> 11) & 1u, 1);
    events = reg_read(b, LFE_FX_REG_INT_STATUS);
    check(b, "LOCK_GAINED raised", (events >> LFE_FX_INT_LOCK_GAINED) & 1u, 1);
    check(b, "CONVERGED raised", (events >> LFE_FX_INT_CONVERGED) & 1u, 1);

    /* a 12 dB fade, HOLDOVER with frozen taps, then back to T_TRACK */
    memcpy(taps_before, b->obs.cma_taps, sizeof(taps_before));
    for (int k = 0; k < 300; k++) {
        bpsk_beat(b, 10, 0, 0);
        stream_cycle(b, &st, 1);
        if (fade_steps < 0 && b->obs.seq_state == LFE_FX_ST_HOLDOVER) {
            fade_steps = k;
            memcpy(taps_before, b->obs.cma_taps, sizeof(taps_before));
        }
        if (fade_steps >= 0)
            held_taps &= !memcmp(taps_before, b->obs.cma_taps, sizeof(taps_before));
    }
    check_range(b, "fade seen within 40 blocks", fade_steps, 0, 40);
    check(b, "taps frozen in HOLDOVER", held_taps, 1);
    check(b, "gate stays open in HOLDOVER", b->obs.cma_gate_open, 1);
    check(b, "X output flows in HOLDOVER", b->out.m_axis_x_tvalid, 1);
    reached = run_until_state(b, &st, LFE_FX_ST_T_TRACK, 200, 40, 0);
    check(b, "fade end returns to T_TRACK", reached >= 0, 1);
    check(b, "CNT_FADE", reg_read(b, LFE_FX_REG_CNT_FADE), 1);
    events = reg_read(b, LFE_FX_REG_INT_STATUS);
    check(b, "FADE_START and FADE_END", (events >> LFE_FX_INT_FADE_START) & (events >> LFE_FX_INT_FADE_END) & 1u, 1);
    check(b, "no lock loss through the fade", reg_read(b, LFE_FX_REG_CNT_LOCK_LOSS), 0);

    /* a lasting drop past HOLD_CFG restarts through IDLE, closes the gate and
       reacquires through LEVEL and T_ACQ at the lower level */
    reg_write(b, LFE_FX_REG_HOLD_CFG, 20);
    reg_write(b, LFE_FX_REG_CMD, LFE_FX_CMD_COMMIT);
    reached = run_until_state(b, &st, LFE_FX_ST_HOLDOVER, 150, 10, 0);
    check(b, "lasting drop enters HOLDOVER", reached >= 0, 1);
    reached = run_until_state(b, &st, LFE_FX_ST_IDLE, 40, 10, 0);
    check_range(b, "IDLE after 21 steps in HOLDOVER", reached, 18, 24);
    cycle(b);
    cycle(b);
    check(b, "gate closed by the restart", b->obs.cma_gate_open, 0);
    check(b, "HOLD_LIMIT raised", (reg_read(b, LFE_FX_REG_INT_STATUS) >> LFE_FX_INT_HOLD_LIMIT) & 1u, 1);
    check(b, "fade dropped by the restart", b->obs.lvl_fade, 0);
    reached = run_until_state(b, &st, LFE_FX_ST_LEVEL, 4, 10, 0);
    check(b, "LEVEL after IDLE", reached >= 0, 1);
    reached = run_until_state(b, &st, LFE_FX_ST_T_ACQ, 400, 10, 0);
    check(b, "T_ACQ entered at the lower level", reached >= 0, 1);
    reg_write(b, LFE_FX_REG_HOLD_CFG, 0x10000);
    reg_write(b, LFE_FX_REG_CMD, LFE_FX_CMD_COMMIT);

    /* REACQUIRE acts at the edge after its write */
    reached = run_until_state(b, &st, LFE_FX_ST_T_TRACK, 200, 40, 0);
    check(b, "back in T_TRACK", reached >= 0, 1);
    reg_write(b, LFE_FX_REG_CMD, LFE_FX_CMD_REACQUIRE);
    sample(b);
    check(b, "REACQUIRE pulse", b->obs.csr_reacquire, 1);
    check(b, "state before the acting edge", b->obs.seq_state, LFE_FX_ST_T_TRACK);
    lfe_fx_clock(b->fx);
    sample(b);
    check(b, "T_ACQ at e + 1", b->obs.seq_state, LFE_FX_ST_T_ACQ);
    check(b, "gate clear pulse", b->obs.seq_gate_clear, 1);

    /* ENABLE clear gives IDLE, zero taps and a held code */
    reg_write(b, LFE_FX_REG_CTRL, 0);
    cycle(b);
    cycle(b);
    sample(b);
    check(b, "IDLE after ENABLE clear", b->obs.seq_state, LFE_FX_ST_IDLE);
    check(b, "taps 0 in IDLE", b->obs.cma_taps[0] | b->obs.cma_taps[1], 0);
    check(b, "DC estimate cleared", reg_read(b, LFE_FX_REG_OBS_DC), 0);
}

/* DC estimate, deskew and clip counts against the stream the bench sent */
static void test_ingress_stream(bench_t *b, int lanes)
{
    stream_t st;
    int samples = 2 * lanes;
    int wrong = 0;
    int compared = 0;
    int zero_xq = 1;

    memset(&st, 0, sizeof(st));
    start(b, lanes);
    configure(b, 0x20, 0x00081084u, 0x00040004u, 0x102);
    commit_and_enable(b);
    for (int k = 0; k < 300; k++) {
        bpsk_beat(b, 40, 20, 5);
        stream_cycle(b, &st, 1);
    }
    check(b, "DC estimate of XQ", (reg_read(b, LFE_FX_REG_OBS_DC) >> 8) & 0xFFu, 5);
    for (int k = 0; k < 8; k++) {
        bpsk_beat(b, 40, 20, 5);
        stream_cycle(b, &st, 1);
        for (int m = 0; m < samples; m++)
            zero_xq &= b->obs.ing_smp_s2[LFE_FX_XQ][m] == 0;
    }
    check(b, "DC removed from XQ", zero_xq, 1);

    /* ramp on XI with a skew of 2 and YQ clipping, DC subtraction off */
    reg_write(b, LFE_FX_REG_DESKEW, 0x2);
    reg_write(b, LFE_FX_REG_DC_CFG, 0x002);
    reg_write(b, LFE_FX_REG_CMD, LFE_FX_CMD_COMMIT | LFE_FX_CMD_CNT_CLEAR);
    for (int k = 0; k < 60; k++) {
        long beat = st.cycle;

        for (int m = 0; m < samples; m++) {
            b->in.smp[LFE_FX_XI][m] = (int8_t)(((beat * samples + m) % 200) - 100);
            b->in.smp[LFE_FX_YQ][m] = (int8_t)(m < 3 ? 127 : (m < 5 ? -128 : 0));
        }
        stream_cycle(b, &st, 1);
        if (k >= 12) {
            long source = st.cycle - 1 - 2;

            for (int m = 0; m < samples; m++)
                wrong += b->obs.ing_smp_s2[LFE_FX_XI][m] != (int8_t)(((source * samples + m - 2) % 200) - 100);
            compared++;
        }
    }
    check(b, "deskewed XI is the stream two samples late", wrong, 0);
    check(b, "deskew slots compared", compared, 48);
    sample(b);
    {
        /* the clear was at the commit write, and the first ramp beat lands two edges on */
        uint32_t clips = reg_read(b, LFE_FX_REG_CNT_CLIP_XI + 12);

        check(b, "CNT_CLIP_YQ counts 5 codes a beat", clips % 5, 0);
        check_range(b, "CNT_CLIP_YQ beats", clips / 5, 58, 62);
    }
}

/* Closed timing loop. Raised-cosine BPSK (roll-off 0.5) is sampled at instants that the
   phase code moves, with the code acting four clocks later as the synthesizer would. */

#define CODE_DELAY 4
#define PULSE_SPAN 8

typedef struct {
    double offset;              /* sampling error at code 0, symbols, late positive */
    double rate_error;          /* sampling clock error, 1e-6 per ppm */
    int amplitude;
    int64_t code[HISTORY];      /* unwrapped port code by cycle */
    int last_code;
} timing_channel_t;

static double raised_cosine(double t)
{
    const double pi = 3.14159265358979323846;
    const double beta = 0.5;
    double x = 2.0 * beta * t;

    if (fabs(t) < 1e-12)
        return 1.0;
    if (fabs(fabs(x) - 1.0) < 1e-9)
        return pi / 4.0 * sin(pi / (2.0 * beta)) / (pi / (2.0 * beta));
    return sin(pi * t) / (pi * t) * cos(pi * beta * t) / (1.0 - x * x);
}

static int symbol_of(int64_t k)
{
    uint64_t z = (uint64_t)k * UINT64_C(0x9E3779B97F4A7C15);

    z ^= z >> 31;
    z *= UINT64_C(0xBF58476D1CE4E5B9);
    z ^= z >> 29;
    return (z >> 7) & 1u ? 1 : -1;
}

static void timed_beat(bench_t *b, timing_channel_t *ch, long cycle_index)
{
    int lanes = lfe_fx_lanes(b->fx);
    int64_t code = cycle_index >= CODE_DELAY ? ch->code[(cycle_index - CODE_DELAY) % HISTORY] : 0;

    memset(b->in.smp, 0, sizeof(b->in.smp));
    for (int m = 0; m < 2 * lanes; m++) {
        double nominal = ((double)cycle_index * lanes + m / 2.0) * (1.0 + ch->rate_error);
        double t = nominal + ch->offset - code / 256.0;
        int64_t first = (int64_t)floor(t) - PULSE_SPAN;
        double value = 0.0;

        for (int64_t k = first; k <= first + 2 * PULSE_SPAN + 1; k++)
            value += symbol_of(k) * raised_cosine(t - (double)k);
        value = floor(ch->amplitude * value + 0.5);
        b->in.smp[LFE_FX_XI][m] = (int8_t)(value > 127 ? 127 : (value < -128 ? -128 : value));
    }
}

/* returns the final sampling error in symbols, folded into [-0.5, 0.5) */
static double run_timing_loop(bench_t *b, timing_channel_t *ch, int blocks, int *tracking,
                              double *nu_steps)
{
    int64_t unwrapped = 0;
    double error;

    start(b, 32);
    reg_write(b, LFE_FX_REG_CTRL, 1);
    *tracking = -1;
    for (long c = 0; c < blocks; c++) {
        int delta;

        timed_beat(b, ch, c);
        b->in.s_axis_tvalid = 1;
        sample(b);
        delta = ((b->out.phase_code - ch->last_code + 64) & 0x7F) - 64;
        unwrapped += delta;
        ch->last_code = b->out.phase_code;
        ch->code[c % HISTORY] = unwrapped;
        if (*tracking < 0 && b->obs.seq_state == LFE_FX_ST_T_TRACK)
            *tracking = (int)c;
        lfe_fx_clock(b->fx);
    }
    *nu_steps = (int32_t)b->obs.tim_nu / 268435456.0;
    error = ((double)blocks * 32) * ch->rate_error + ch->offset - unwrapped / 256.0;
    return error - floor(error + 0.5);
}

static void test_timing_loop(bench_t *b)
{
    static const double offsets[] = {0.3, -0.2, 0.45};
    timing_channel_t ch;
    int tracking;
    double nu;
    double error;

    for (size_t k = 0; k < sizeof(offsets) / sizeof(offsets[0]); k++) {
        memset(&ch, 0, sizeof(ch));
        ch.offset = offsets[k];
        ch.amplitude = 40;
        error = run_timing_loop(b, &ch, 4000, &tracking, &nu);
        check_range(b, "static offset: T_TRACK reached", tracking, 0, 3000);
        check_range(b, "static offset: final sampling error", error, -0.02, 0.02);
        check_range(b, "static offset: nu near 0", nu, -0.05, 0.05);
    }

    /* +100 ppm needs 0.8192 steps per block at 32 lanes */
    memset(&ch, 0, sizeof(ch));
    ch.offset = 0.1;
    ch.rate_error = 100e-6;
    ch.amplitude = 40;
    error = run_timing_loop(b, &ch, 5000, &tracking, &nu);
    check_range(b, "+100 ppm: T_TRACK reached", tracking, 0, 4000);
    check_range(b, "+100 ppm: final sampling error", error, -0.03, 0.03);
    check_range(b, "+100 ppm: nu in steps per block", nu, 0.78, 0.86);
}

static uint32_t complement_packed(uint32_t a_packed, uint32_t b_packed, int row)
{
    lfe_fx_tap_t a = lfe_fx_tap_unpack(a_packed);
    lfe_fx_tap_t b = lfe_fx_tap_unpack(b_packed);
    lfe_fx_tap_t t;

    t.i = row == 0 ? -b.i : a.i;
    t.q = row == 0 ? b.q : -a.q;
    return lfe_fx_tap_pack(t);
}

/* Freezing keeps the taps in use, and in DUAL two equal rows make the monitor fire and
   set the Y row to the complement of the X row. */
static void test_modes_and_monitor(bench_t *b, int lanes)
{
    stream_t st;
    uint32_t held[4];
    uint32_t previous[4];
    int fired = -1;
    int complement_ok = 0;
    int reached;

    memset(&st, 0, sizeof(st));
    start(b, lanes);
    configure(b, 0x20, 0x00081084u, 0x00040004u, 0x0);
    reg_write(b, LFE_FX_REG_CMA_CFG, 0x000850CAu);
    commit_and_enable(b);
    reached = run_until_state(b, &st, LFE_FX_ST_T_TRACK, 2000, 40, 30);
    check(b, "modes run reaches T_TRACK", reached >= 0, 1);
    for (int k = 0; k < 300; k++) {
        bpsk_beat(b, 40, 30, 0);
        stream_cycle(b, &st, 1);
    }

    /* MODE = FROZEN written at one edge, the commit later applies the taps of that edge */
    reg_write(b, LFE_FX_REG_MODE_CFG, 0x22);
    sample(b);
    memcpy(held, b->obs.csr_taps, sizeof(held));
    for (int k = 0; k < 40; k++) {
        bpsk_beat(b, 40, 30, 0);
        stream_cycle(b, &st, 1);
    }
    check(b, "tap shadows hold in FROZEN", !memcmp(held, b->obs.csr_taps, sizeof(held)), 1);
    check(b, "tap shadow read layout", reg_read(b, LFE_FX_REG_TAP_A), lfe_fx_tap_to_reg(held[0]));
    reg_write(b, LFE_FX_REG_CMD, LFE_FX_CMD_COMMIT);
    for (int k = 0; k < 12; k++) {
        bpsk_beat(b, 40, 30, 0);
        stream_cycle(b, &st, 1);
    }
    check(b, "FROZEN keeps the taps of the mode write", !memcmp(held, b->obs.cma_taps, sizeof(held)), 1);
    check(b, "SINGLE complement kept in FROZEN", b->obs.cma_taps[3], complement_packed(held[0], held[1], 1));
    check(b, "Y output valid in FROZEN", b->out.m_axis_y_tvalid, 1);

    /* a gain of 4 saturates every X I part, and the counter adds N per valid slot */
    reg_write(b, LFE_FX_REG_TAP_A, 2047);
    reg_write(b, LFE_FX_REG_CMD, LFE_FX_CMD_COMMIT);
    for (int k = 0; k < 12; k++) {
        bpsk_beat(b, 40, 30, 0);
        stream_cycle(b, &st, 1);
    }
    reg_write(b, LFE_FX_REG_CMD, LFE_FX_CMD_CNT_CLEAR);
    for (int k = 0; k < 50; k++) {
        bpsk_beat(b, 40, 30, 0);
        stream_cycle(b, &st, 1);
    }
    {
        uint32_t saturated = reg_read(b, LFE_FX_REG_CNT_SAT_X);

        check(b, "CNT_SAT_X in whole slots", saturated % (uint32_t)lanes, 0);
        check_range(b, "CNT_SAT_X slots", saturated / (uint32_t)lanes, 50, 54);
        check(b, "CNT_SAT_Y", reg_read(b, LFE_FX_REG_CNT_SAT_Y), 0);
    }

    /* SNAPSHOT takes the taps, code and nu of the cycle that ends with its write */
    reg_write(b, LFE_FX_REG_CMD, LFE_FX_CMD_SNAPSHOT);
    {
        lfe_fx_obs_t seen = b->obs;

        check(b, "SNAP_TAP_A", reg_read(b, LFE_FX_REG_SNAP_TAP_A), lfe_fx_tap_to_reg(seen.cma_taps[0]));
        check(b, "SNAP_TAP_D", reg_read(b, LFE_FX_REG_SNAP_TAP_D), lfe_fx_tap_to_reg(seen.cma_taps[3]));
        check(b, "SNAP_CODE", reg_read(b, LFE_FX_REG_SNAP_CODE), (uint32_t)seen.tim_code);
        check(b, "SNAP_NU", reg_read(b, LFE_FX_REG_SNAP_NU), seen.tim_nu);
    }

    /* equal rows, then DUAL */
    reg_write(b, LFE_FX_REG_TAP_A, 300);
    reg_write(b, LFE_FX_REG_TAP_B, 200);
    reg_write(b, LFE_FX_REG_TAP_C, 300);
    reg_write(b, LFE_FX_REG_TAP_D, 200);
    reg_write(b, LFE_FX_REG_CMD, LFE_FX_CMD_COMMIT | LFE_FX_CMD_CNT_CLEAR);
    for (int k = 0; k < 12; k++) {
        bpsk_beat(b, 40, 30, 0);
        stream_cycle(b, &st, 1);
    }
    check(b, "written taps applied", b->obs.cma_taps[2], 300);
    reg_write(b, LFE_FX_REG_MODE_CFG, 0x21);
    reg_write(b, LFE_FX_REG_CMD, LFE_FX_CMD_COMMIT);
    memcpy(previous, b->obs.cma_taps, sizeof(previous));
    for (int k = 0; k < 200 && fired < 0; k++) {
        bpsk_beat(b, 40, 30, 0);
        stream_cycle(b, &st, 1);
        if (b->obs.cma_singular) {
            fired = k;
            complement_ok = b->obs.cma_taps[2] == complement_packed(previous[0], previous[1], 0) &&
                            b->obs.cma_taps[3] == complement_packed(previous[0], previous[1], 1);
        }
        memcpy(previous, b->obs.cma_taps, sizeof(previous));
    }
    /* COUNT is 16 at reset, and the pipeline adds about ten clocks */
    check_range(b, "monitor fires on equal rows", fired, 16, 40);
    check(b, "Y row set to the complement of the X row", complement_ok, 1);
    check(b, "CNT_SINGULAR", reg_read(b, LFE_FX_REG_CNT_SINGULAR), 1);
    check(b, "SINGULAR raised", (reg_read(b, LFE_FX_REG_INT_STATUS) >> LFE_FX_INT_SINGULAR) & 1u, 1);
    check(b, "DUAL mode active", b->obs.cma_mode, LFE_FX_MODE_DUAL);
}

/* separation arithmetic against double */

static double cabs2(double re, double im)
{
    return sqrt(re * re + im * im);
}

static int random_range(bench_t *b, int low, int high)
{
    return low + (int)(next_random(b) % (uint32_t)(high - low + 1));
}

/* q = 2^s conj(m) / R^2 with 8 fraction bits, its larger part in 128 to 256, and the k
   exponent within half an octave of 2^-s |q|^2 */
static void test_reference(bench_t *b)
{
    int wrong_shift = 0;
    int wrong_q = 0;
    int wrong_range = 0;
    int wrong_k = 0;

    for (int trial = 0; trial < 4000; trial++) {
        int bits = trial % 31;
        lfe_fx_cplx_t m;
        double larger;
        int q_i, q_q, shift, kexp, kon, expected_shift;

        m.re = bits ? (int64_t)(next_random(b) % (1u << bits)) : 0;
        m.im = bits ? (int64_t)(next_random(b) % (1u << bits)) : 0;
        if (next_random(b) & 1u)
            m.re = -m.re;
        if (next_random(b) & 1u)
            m.im = -m.im;
        larger = fmax(fabs((double)m.re), fabs((double)m.im));
        expected_shift = larger >= 256.0 ? 19 - (int)floor(log2(larger)) : 12;

        lfe_fx_cma_reference(m, &q_i, &q_q, &shift);
        lfe_fx_cma_kexp(q_i, q_q, shift, &kexp, &kon);
        wrong_shift += shift != expected_shift;
        if (fabs(q_i - ldexp((double)m.re, shift - 12)) > 0.5 ||
            fabs(q_q + ldexp((double)m.im, shift - 12)) > 0.5)
            wrong_q++;
        if (larger >= 256.0 && (fmax(abs(q_i), abs(q_q)) < 128 || fmax(abs(q_i), abs(q_q)) > 256))
            wrong_range++;
        if (kon != (q_i != 0 || q_q != 0))
            wrong_k++;
        if (kon) {
            double octaves = log2(((double)q_i * q_i + (double)q_q * q_q) / 65536.0);
            double level = octaves < -2.5 ? -2.0 : (octaves > 3.5 ? 3.0 : octaves);

            if (fabs(shift - kexp - level) > 0.5 + 1e-9)
                wrong_k++;
        }
    }
    check(b, "reference shift from the leading one", wrong_shift, 0);
    check(b, "reference q against 2^(s - 12) conj(m)", wrong_q, 0);
    check(b, "normalized q in 128 to 256", wrong_range, 0);
    check(b, "k exponent against 2^-s |q|^2", wrong_k, 0);

    /* ends of the range */
    {
        lfe_fx_cplx_t m = {0, 0};
        int q_i, q_q, shift, kexp, kon;

        lfe_fx_cma_reference(m, &q_i, &q_q, &shift);
        lfe_fx_cma_kexp(q_i, q_q, shift, &kexp, &kon);
        check(b, "m = 0 gives s = 12", shift, 12);
        check(b, "m = 0 turns the k term off", kon, 0);
        m.re = -(1 << 29);
        m.im = (1 << 29) - 1;
        lfe_fx_cma_reference(m, &q_i, &q_q, &shift);
        check(b, "largest m gives s = -10", shift, -10);
        check(b, "largest m, q_I", q_i, -128);
        check(b, "largest m, q_Q", q_q, -128);
        m.re = 300;
        m.im = -600;
        lfe_fx_cma_reference(m, &q_i, &q_q, &shift);
        check(b, "m of 600 LSB, s", shift, 10);
        check(b, "m of 600 LSB, q_Q is conj", q_q, 150);
    }
}

/* One pair of one row: the weighted inputs and H against the exact complex form
     H = e_c conj(v_c) + conj(q p) z_q conj(v_c) + e_q conj(v_q) + q p z_c conj(v_q)
   with e = (R - |z|^2 - k |z_p|^2) z, all scaled as the unit scales them. The bound adds up
   the floors of s, W, u, C and p. Swapping p for conj(p) must leave that bound on most
   pairs whose separation part is large, or the comparison could not tell. */
static void test_separation_pair(bench_t *b)
{
    int wrong_u = 0;
    int wrong_h = 0;
    int wrong_stats = 0;
    int caught = 0;
    int separating = 0;
    double worst = 0.0;

    for (int trial = 0; trial < 20000; trial++) {
        lfe_fx_cma_pair_in_t in;
        lfe_fx_cma_pair_out_t out;
        int q_i = random_range(b, -511, 511);
        int q_q = random_range(b, -511, 511);
        int mu_sep = random_range(b, 0, 3);
        int k_shift = random_range(b, -4, 15);
        int k_on = (trial & 3) != 0;
        int limit = trial % 5 == 0 ? 127 : 70;
        double z_re[2], z_im[2], power[2], error[2], p_re, p_im;

        for (int t = 0; t < 2; t++) {
            in.z[t].re = random_range(b, -limit - 1, limit);
            in.z[t].im = random_range(b, -limit - 1, limit);
            z_re[t] = (double)in.z[t].re;
            z_im[t] = (double)in.z[t].im;
            power[t] = z_re[t] * z_re[t] + z_im[t] * z_im[t];
            for (int v = 0; v < 2; v++) {
                in.v[t][v].re = random_range(b, -512, 508);
                in.v[t][v].im = random_range(b, -512, 508);
                in.u[t][v] = lfe_fx_cma_weight(q_i, q_q, in.v[t][v], t, mu_sep);
            }
        }
        for (int t = 0; t < 2; t++) {
            double k = k_on ? fmin(ldexp(power[t ^ 1], -k_shift), 131071.0) : 0.0;

            error[t] = (2048.0 - power[t] - k) / 16.0;
        }
        p_re = (z_re[0] * z_re[1] + z_im[0] * z_im[1]) / 16.0;
        p_im = (z_im[0] * z_re[1] - z_re[0] * z_im[1]) / 16.0;
        lfe_fx_cma_pair(&in, k_on, k_shift, &out);

        for (int v = 0; v < 2; v++) {
            double h_re = 0.0, h_im = 0.0, bound = 0.0;
            double wrong_re = 0.0, wrong_im = 0.0;
            double sep_size = 0.0;

            for (int t = 0; t < 2; t++) {
                int partner = t ^ 1;
                double v_re = (double)in.v[t][v].re, v_im = (double)in.v[t][v].im;
                /* q on the current sample, conj(q) on the previous one */
                double r_im = t == 0 ? q_q : -q_q;
                double u_re = (q_i * v_re - r_im * v_im) / (256 << mu_sep);
                double u_im = (q_i * v_im + r_im * v_re) / (256 << mu_sep);
                double w_re = (z_re[t] * v_re + z_im[t] * v_im) / 64.0;
                double w_im = (z_im[t] * v_re - z_re[t] * v_im) / 64.0;
                double c_re = (z_re[partner] * u_re + z_im[partner] * u_im) / 64.0;
                double c_im = (z_im[partner] * u_re - z_re[partner] * u_im) / 64.0;
                double rot_im = t == 0 ? -p_im : p_im;
                double c_size = cabs2(c_re, c_im) + sqrt(2.0) + cabs2(z_re[partner], z_im[partner]) * sqrt(2.0) / 64.0;

                if (u_re - in.u[t][v].re < 0.0 || u_re - in.u[t][v].re >= 1.0 ||
                    u_im - in.u[t][v].im < 0.0 || u_im - in.u[t][v].im >= 1.0)
                    wrong_u++;
                h_re += error[t] * w_re + p_re * c_re - rot_im * c_im;
                h_im += error[t] * w_im + p_re * c_im + rot_im * c_re;
                wrong_re += error[t] * w_re + p_re * c_re + rot_im * c_im;
                wrong_im += error[t] * w_im + p_re * c_im - rot_im * c_re;
                sep_size += cabs2(p_re, p_im) * cabs2(c_re, c_im);
                bound += 1.0625 * (cabs2(w_re, w_im) + sqrt(2.0)) + fabs(error[t]) * sqrt(2.0) +
                         sqrt(2.0) * c_size +
                         cabs2(p_re, p_im) * (sqrt(2.0) + cabs2(z_re[partner], z_im[partner]) * sqrt(2.0) / 64.0);
            }
            {
                double miss = cabs2((double)out.h[v].re - h_re, (double)out.h[v].im - h_im);

                if (miss > bound)
                    wrong_h++;
                worst = fmax(worst, miss / bound);
                if (sep_size > 4.0 * bound) {
                    separating++;
                    caught += cabs2((double)out.h[v].re - wrong_re, (double)out.h[v].im - wrong_im) > bound;
                }
            }
        }

        /* statistics of the pair */
        {
            double d_c = floor((2048.0 - power[0]) / 16.0);
            double d_q = floor((2048.0 - power[1]) / 16.0);
            double p2_re = p_re * p_re - p_im * p_im;
            double p2_im = 2.0 * p_re * p_im;
            double p2_bound = sqrt(2.0) * (2.0 * cabs2(p_re, p_im) + sqrt(2.0));

            if ((double)out.disp != d_c * d_c + d_q * d_q ||
                (double)out.power_product != floor(power[0] / 16.0) * floor(power[1] / 16.0) ||
                cabs2((double)out.p_squared.re - p2_re, (double)out.p_squared.im - p2_im) > p2_bound)
                wrong_stats++;
        }
    }
    check(b, "weighted inputs are q v' floored", wrong_u, 0);
    check(b, "pair terms within the truncations", wrong_h, 0);
    check(b, "pair statistics", wrong_stats, 0);
    check_range(b, "worst pair term over its bound", worst, 0.0, 1.0);
    check_range(b, "pair terms with a large separation part", separating, 5000, 40000);
    check_range(b, "swapped conjugate caught", separating ? (double)caught / separating : 0.0, 0.9, 1.0);
}

/* One CMA step against its real-valued form,
   dT = 2^-MU g sum((R - |z|^2) z conj(x)) / (2R) with g = M 2^-(9 + E),
   on a BPSK signal whose on-time samples all have the same magnitude. */
static void test_cma_step(bench_t *b)
{
    stream_t st;
    int reached;
    int steps = 0;
    double worst = 0.0;
    double z_seen[3] = {0.0, 0.0, 0.0};

    memset(&st, 0, sizeof(st));
    start(b, 32);
    configure(b, 0x20, 0x00081084u, 0x00040004u, 0x0);
    reg_write(b, LFE_FX_REG_CMA_CFG, 0x000850FFu);
    commit_and_enable(b);
    reached = run_until_state(b, &st, LFE_FX_ST_T_TRACK, 2000, 40, 0);
    check(b, "step run reaches T_TRACK", reached >= 0, 1);
    for (int k = 0; k < 100; k++) {
        bpsk_beat(b, 40, 0, 0);
        stream_cycle(b, &st, 1);
    }

    /* z of a block is on pol_zx_s5 two cycles before its gradient lands */
    for (int k = 0; k < 40; k++) {
        int32_t before = b->fx->cur.cma.acc[0][0];
        double gain = b->obs.lvl_norm_mant * pow(2.0, -(9 + b->obs.lvl_norm_exp));

        z_seen[k % 3] = fabs((double)b->obs.pol_zx_s5.i[0]);
        bpsk_beat(b, 40, 0, 0);
        stream_cycle(b, &st, 1);
        /* pair 0 takes its previous sample from the slot before, so skip changes of z */
        if (k >= 2 && z_seen[0] == z_seen[1] && z_seen[1] == z_seen[2]) {
            double z = z_seen[(k - 2) % 3];
            double expected = pow(2.0, -15) * gain * 8.0 * (2048.0 - z * z) * z * 40.0 /
                              4096.0 * 512.0 * 1024.0;
            double error = fabs((b->fx->cur.cma.acc[0][0] - before) / expected - 1.0);

            worst = error > worst ? error : worst;
            steps++;
        }
    }
    check_range(b, "CMA steps compared", steps, 20, 40);
    /* s and x' are truncated, which costs up to about 2 % */
    check_range(b, "CMA step against the real-valued form", worst, 0.0, 0.05);
}

/* UNIT TESTS */

int main(int argc, char **argv)
{
    bench_t bench;
    const char *header = argc > 1 ? argv[1] : "rtl/include/lfe_regs.vh";

    memset(&bench, 0, sizeof(bench));
    bench.rng = 0x1234567u;

    test_register_header(&bench, header);
    test_reset_and_pready(&bench);
    test_apb(&bench);
    test_commit_timing(&bench);
    test_interrupt_clear(&bench);
    test_tables(&bench);
    test_level_math(&bench);
    test_butterfly(&bench);
    test_gardner(&bench);
    test_timing_scale(&bench);
    test_slew_limit(&bench);
    test_dc_math(&bench);
    test_accumulators(&bench);
    test_command_timing(&bench);
    test_timing_loop(&bench);
    test_cma_step(&bench);
    test_reference(&bench);
    test_separation_pair(&bench);
    for (int lanes = 4; lanes <= 32; lanes *= 2) {
        test_latency_and_gaps(&bench, lanes);
        test_single_run(&bench, lanes);
        test_ingress_stream(&bench, lanes);
        test_modes_and_monitor(&bench, lanes);
    }

    lfe_fx_free(bench.fx);
    printf("%s: %d checks passed, %d failed\n", bench.failed ? "FAIL" : "PASS", bench.passed,
           bench.failed);
    return bench.failed ? 1 : 0;
}
