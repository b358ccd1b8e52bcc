/* Self-test of the fixed-point model against hand-worked values */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lcr_fx_int.h"

static int passed;
static int failed;

static void check(const char *name, long long got, long long expected)
{
    if (got == expected) {
        passed++;
    } else {
        failed++;
        printf("FAIL %s: got %lld, expected %lld\n", name, got, expected);
    }
}

/* cycle driver */
static lcr_fx_t *fx;
static lcr_fx_in_t in;
static lcr_fx_out_t out;
static lcr_fx_obs_t obs;

static void cycle(void)
{
    lcr_fx_set_inputs(fx, &in);
    lcr_fx_eval(fx, &out);
    lcr_fx_observe(fx, &obs);
    lcr_fx_clock(fx);
}

static void start(void)
{
    if (fx)
        lcr_fx_free(fx);
    fx = lcr_fx_new(32);
    memset(&in, 0, sizeof(in));
    in.m_axis_tready = 1;
    cycle();
    in.rst_n = 1;
    cycle();
    cycle();
}

static void set_beat(int amplitude)
{
    in.s_axis_tvalid = 1;
    for (int k = 0; k < 32; k++) {
        in.in_i[k] = (int8_t)amplitude;
        in.in_q[k] = 0;
    }
}

/* one APB transfer, setup then access until pready; returns wait cycles */
static int apb(int write, uint32_t addr, uint32_t data, uint32_t *rdata, int *slverr)
{
    int waits = 0;

    in.psel = 1;
    in.penable = 0;
    in.pwrite = write;
    in.paddr = addr;
    in.pwdata = data;
    in.pstrb = 0xF;
    cycle();
    in.penable = 1;
    for (;;) {
        lcr_fx_set_inputs(fx, &in);
        lcr_fx_eval(fx, &out);
        if (out.pready)
            break;
        lcr_fx_clock(fx);
        waits++;
    }
    if (rdata)
        *rdata = out.prdata;
    if (slverr)
        *slverr = out.pslverr;
    lcr_fx_observe(fx, &obs);
    lcr_fx_clock(fx);
    in.psel = 0;
    in.penable = 0;
    in.pwrite = 0;
    return waits;
}

static uint32_t reg_read(uint32_t addr)
{
    uint32_t value;

    apb(0, addr, 0, &value, NULL);
    return value;
}

static void test_helpers(void)
{
    check("rnd(5,1)", lcr_fx_rnd(5, 1), 3);
    check("rnd(-5,1)", lcr_fx_rnd(-5, 1), -2);
    check("rnd(-6,2)", lcr_fx_rnd(-6, 2), -1);
    check("rnd(7,0)", lcr_fx_rnd(7, 0), 7);
    check("asr(-1,3)", lcr_fx_asr(-1, 3), -1);
    check("asr(-1025,10)", lcr_fx_asr(-1025, 10), -2);
    check("asr(1023,10)", lcr_fx_asr(1023, 10), 0);
    check("sat10(600)", lcr_fx_sat(600, 10), 511);
    check("sat10(-600)", lcr_fx_sat(-600, 10), -512);
    check("wrap32(2^31)", lcr_fx_wrap((int64_t)1 << 31, 32), -((int64_t)1 << 31));
    check("wrap48(2^47)", lcr_fx_wrap((int64_t)1 << 47, 48), -((int64_t)1 << 47));
}

static void test_tables(void)
{
    check("GAIN_MANT[0]", lcr_fx_gain_mant[0], 256);
    check("GAIN_MANT[32]", lcr_fx_gain_mant[32], 362);
    check("GAIN_MANT[44]", lcr_fx_gain_mant[44], 412);
    check("GAIN_MANT[63]", lcr_fx_gain_mant[63], 506);
    check("LOG2_FRAC[0]", lcr_fx_log2_frac[0], 0);
    check("LOG2_FRAC[32]", lcr_fx_log2_frac[32], 37);
    check("LOG2_FRAC[36]", lcr_fx_log2_frac[36], 41);
    check("LOG2_FRAC[63]", lcr_fx_log2_frac[63], 63);
    check("SIN_Q[0]", lcr_fx_sin_q[0], 0);
    check("COS_Q[0]", lcr_fx_cos_q[0], 256);
    check("SIN_Q[128]", lcr_fx_sin_q[128], 181);
    check("SIN_Q[255]", lcr_fx_sin_q[255], 256);
    check("COS_Q[255]", lcr_fx_cos_q[255], 2);
    check("TANH[0]", lcr_fx_tanh[0], 0);
    check("TANH[16]", lcr_fx_tanh[16], 97);
    check("TANH[63]", lcr_fx_tanh[63], 127);
}

static void test_agc(void)
{
    int e;

    check("L(0)", lcr_fx_agc_log2(0), 0);
    check("L(1)", lcr_fx_agc_log2(1), 0);
    check("L(64)", lcr_fx_agc_log2(64), 384);
    check("L(100)", lcr_fx_agc_log2(100), 425);
    check("L(2^20)", lcr_fx_agc_log2(1 << 20), 1280);
    check("L(51200)", lcr_fx_agc_log2(51200), 1001);

    check("apply G=0", lcr_fx_agc_apply(40, 0), 40);
    check("apply G=1.0", lcr_fx_agc_apply(40, 4096), 80);
    check("apply G=2816", lcr_fx_agc_apply(40, 2816), 64);
    check("apply G=-1.0", lcr_fx_agc_apply(-100, -4096), -50);
    check("apply saturates", lcr_fx_agc_apply(127, 3 * 4096), 511);

    check("step G=0", lcr_fx_agc_step(0, 51200, 1088, 6, &e), 87);
    check("step G=0 error", e, 87);
    check("step G=2816", lcr_fx_agc_step(2816, 51200, 1088, 6, &e), 2815);
    check("step G=2816 error", e, -1);
}

static void test_rotation(void)
{
    int c, s, yi, yq;

    lcr_fx_trig(0, &c, &s);
    check("q0 c", c, 256);
    check("q0 s", s, 0);
    lcr_fx_trig(384, &c, &s);
    check("q1 c", c, -181);
    check("q1 s", s, 181);
    lcr_fx_trig(512, &c, &s);
    check("q2 c", c, -256);
    check("q2 s", s, 0);
    lcr_fx_trig(768, &c, &s);
    check("q3 c", c, 0);
    check("q3 s", s, -256);

    lcr_fx_rotate(64, 0, 256, &yi, &yq);
    check("rotate 256 I", yi, 0);
    check("rotate 256 Q", yq, -64);
    lcr_fx_rotate(64, 0, 128, &yi, &yq);
    check("rotate 128 I", yi, 45);
    check("rotate 128 Q", yq, -45);
    lcr_fx_rotate(511, 511, 128, &yi, &yq);
    check("rotate saturates I", yi, 511);
    check("rotate saturates Q", yq, 0);

    check("index 0", lcr_fx_lane_index(0), 0);
    check("index 2^21-1", lcr_fx_lane_index((1u << 21) - 1u), 0);
    check("index 2^21", lcr_fx_lane_index(1u << 21), 1);
    check("index 2^31", lcr_fx_lane_index(1u << 31), 512);
    check("index wraps", lcr_fx_lane_index(0xFFFFFFFFu), 0);
}

static void test_pll(void)
{
    int32_t delta;
    int64_t nu_step;

    check("tanh eps", lcr_fx_pll_eps(64, 10, 0), 30);
    check("tanh eps I<0", lcr_fx_pll_eps(-64, 10, 0), -30);
    check("tanh eps I<0 Q<0", lcr_fx_pll_eps(-64, -10, 0), 30);
    check("linear eps", lcr_fx_pll_eps(100, -20, 1), -125);
    check("sensitivity", lcr_fx_pll_sens(64, 10), 62);
    check("power", lcr_fx_pll_power(100, -37), 178);
    check("power at full scale", lcr_fx_pll_power(-512, -512), 8192);
    check("cross", lcr_fx_pll_cross(100, -37), -116);
    check("cross at full scale", lcr_fx_pll_cross(-512, -512), 8192);
    check("cross -512 511", lcr_fx_pll_cross(-512, 511), -8176);
    check("cross rounds a tie up", lcr_fx_pll_cross(-4, 4), 0);
    {
        int values[8] = {8192, -8176, 1, -1, 0, 0, 0, 0};
        uint32_t words[4];

        lcr_fx_pack_lanes(8, 15, values, words);
        check("c packed in 15 bits", words[0], 0x70082000u);
        check("c packed across a word", words[1], 0x0FFFE000u);
        lcr_fx_pack_lanes(8, 14, values, words);
        check("b packed in 14 bits", words[0] & 0x3FFFu, 0x2000u);
    }
    check("HP", lcr_fx_pll_scaled_sens(2000, 201, 0x000D0D90u), 5452125);
    check("HI", lcr_fx_pll_scaled_sens(2000, 201, 0x0014094Cu), 3737344);
    check("HP at full scale", lcr_fx_pll_scaled_sens(-131072, 1023, 0x001E0FFFu), -2144862720);

    {
        int32_t history[5] = {2048, -1, 0, 0, 1023};
        int64_t steps[5] = {1000, (int64_t)1 << 26, 0, 0, 0};
        check("D from deltas and one step", lcr_fx_pll_dsum(history, steps, 32), 33);
        check("D with 8 lanes", lcr_fx_pll_dsum(history, steps, 8), 9);
        steps[1] = 0;
        steps[4] = -((int64_t)1 << 26);
        check("D weights n-5 by 4", lcr_fx_pll_dsum(history, steps, 32), 1 - 128);
        steps[4] = ((int64_t)1 << 47) - 1;
        steps[3] = ((int64_t)1 << 47) - 1;
        steps[2] = ((int64_t)1 << 47) - 1;
        steps[1] = ((int64_t)1 << 47) - 1;
        check("D integrator term saturates", lcr_fx_pll_dsum(history, steps, 32), 1 + 8388607);
        steps[1] = steps[2] = steps[3] = steps[4] = -((int64_t)1 << 47);
        check("D integrator term saturates low", lcr_fx_pll_dsum(history, steps, 32), 1 - 8388608);
        steps[1] = steps[3] = steps[4] = 0;
        steps[2] = -3;
        check("D integrator term floors", lcr_fx_pll_dsum(history, steps, 32), 1 - 1);
    }

    /* TP = KP_M E 2^17 - HP D and TI alike, rounded by 29 - e or shifted up for e >= 29 */
    lcr_fx_pll_filter(1000, 2000, 300, 201, 0x000D0D90u, 0x0014094Cu, &delta, &nu_step);
    check("filter delta", delta, 6919042);
    check("filter nu", nu_step, 607090150);
    lcr_fx_pll_filter(1000, 2000, 300, 201, 0x00000D90u, 0, &delta, &nu_step);
    check("filter delta rounded", delta, 845);
    check("filter zero gain", nu_step, 0);
    lcr_fx_pll_filter(0, 1, 1, 256, 0x001C0001u, 0x001C0001u, &delta, &nu_step);
    check("filter rounds a tie up", delta, 0);
    lcr_fx_pll_filter(0, 1, -1, 256, 0x001C0001u, 0x001C0001u, &delta, &nu_step);
    check("filter rounds half to one", delta, 1);
    lcr_fx_pll_filter(131071, 131072, -(5 * (1 << 21)) - (1 << 23), 1023, 0x001F0FFFu, 0x001F0FFFu,
                      &delta, &nu_step);
    check("filter delta wraps", delta, -2146959360);
    check("filter dv saturates", nu_step, ((int64_t)1 << 47) - 1);
    lcr_fx_pll_filter(-131072, -131072, 5 * ((1 << 21) - 1) + (1 << 23) - 1, 1023, 0x001E0FFFu,
                      0x00140FFFu, &delta, &nu_step);
    check("filter delta e 30", delta, -2116032512);
    check("filter dv e 20", nu_step, 78930788775930);
    lcr_fx_pll_filter(131071, 0, 0, 0, 0x001F0FFFu, 0x0000000Fu, &delta, &nu_step);
    check("filter delta e 31", delta, -2146959360);
    check("filter dv e 0", nu_step, 480);
    lcr_fx_pll_filter(32 * 8191, 0, 0, 0, 0x001F0FFFu, 0x001F0FFFu, &delta, &nu_step);
    check("filter largest E", delta, 16777216);
    check("filter largest E dv", nu_step, ((int64_t)1 << 47) - 1);
}

static void test_reset(void)
{
    fx = lcr_fx_new(32);
    memset(&in, 0, sizeof(in));
    in.psel = 1;
    in.penable = 1;
    in.paddr = LCR_FX_REG_ID;
    cycle();
    check("reset pready", out.pready, 0);
    in.rst_n = 1;
    cycle();
    check("sync edge 1 in reset", out.pready, 0);
    in.penable = 0;
    cycle();
    check("sync edge 2 in reset", out.pready, 0);

    /* setup phase in the first cycle after reset, where pready is still low */
    cycle();
    check("first cycle pready", out.pready, 0);
    check("first cycle blkcnt", (long long)obs.ing_blkcnt, 0);
    in.penable = 1;
    cycle();
    check("access after first cycle pready", out.pready, 1);
    check("access after first cycle ID", out.prdata, LCR_FX_ID_VALUE);
    in.psel = 0;
    in.penable = 0;
    cycle();
    check("prdata outside access", out.prdata, 0);
    lcr_fx_free(fx);
    fx = NULL;
}

static void test_apb(void)
{
    uint32_t value;
    int err;

    start();
    apb(0, LCR_FX_REG_ID, 0, &value, &err);
    check("ID", value, LCR_FX_ID_VALUE);
    check("ID pslverr", err, 0);
    apb(0, 0x070, 0, &value, &err);
    check("reserved read pslverr", err, 1);
    apb(1, LCR_FX_REG_ID, 0, NULL, &err);
    check("RO write pslverr", err, 1);
    check("KP_ACQ reset", reg_read(0x024), 0x000E0A0A);
    check("LOCK_CFG reset", reg_read(0x04C), 0x00408038);
    apb(1, LCR_FX_REG_CMD, LCR_FX_CMD_OVF_CLEAR, NULL, &err);
    check("CMD reads 0", reg_read(LCR_FX_REG_CMD), 0);

    /* byte strobes on a shadow register */
    in.pstrb = 0x2;
    in.psel = 1;
    in.pwrite = 1;
    in.paddr = 0x048;
    in.pwdata = 0xAABBCCDD;
    cycle();
    in.penable = 1;
    cycle();
    in.psel = in.penable = in.pwrite = 0;
    check("AGC_LOOP byte 1", reg_read(0x048), 0x0040CC62);
}

static void test_commit(void)
{
    int busy_cycles = 0;
    int done_seen_at = -1;
    int marker_at = -1;
    int waits;
    uint32_t status;

    start();
    apb(1, LCR_FX_REG_CMD, LCR_FX_CMD_COMMIT, NULL, NULL);

    /* edge e is behind us, count busy cycles from here */
    for (int n = 1; n <= 12; n++) {
        lcr_fx_set_inputs(fx, &in);
        lcr_fx_observe(fx, &obs);
        if (obs.ing_s1.commit && marker_at < 0)
            marker_at = n;
        if (fx->cur.csr.busy_count > 0)
            busy_cycles++;
        if ((fx->cur.csr.int_status >> LCR_FX_INT_COMMIT_DONE) & 1u && done_seen_at < 0)
            done_seen_at = n;
        lcr_fx_clock(fx);
    }
    check("commit busy clocks", busy_cycles, 8);
    check("commit marker after e+1", marker_at, 2);
    check("COMMIT_DONE after e+8", done_seen_at, 9);

    /* a shadow write during the window is held until the commit ends */
    apb(1, LCR_FX_REG_CMD, LCR_FX_CMD_COMMIT, NULL, NULL);
    status = reg_read(LCR_FX_REG_STATUS);
    check("STATUS.COMMIT_BUSY", (status >> 6) & 1u, 1);
    waits = apb(1, 0x044, 0x400, NULL, NULL);
    check("shadow write wait states", waits, 5);
    check("shadow write lands", reg_read(0x044), 0x400);
}

/* AGC loop step at each valid block, target switching at block B */
static void test_commit_loading(void)
{
    long long commit_blk = -1;
    int before = 0;
    int after = 0;
    int ok = 1;
    int gain;

    start();
    apb(1, LCR_FX_REG_CTRL, 1, NULL, NULL);
    set_beat(40);
    for (int n = 0; n < 20; n++)
        cycle();
    apb(1, 0x044, 0x400, NULL, NULL);
    apb(1, LCR_FX_REG_CMD, LCR_FX_CMD_COMMIT, NULL, NULL);

    /* the stage-3 register holds the block whose gain step lands at the next edge */
    for (int n = 0; n < 24; n++) {
        int valid, state, mu;
        long long blk;

        lcr_fx_set_inputs(fx, &in);
        lcr_fx_observe(fx, &obs);
        if (obs.ing_s1.commit)
            commit_blk = (long long)obs.ing_s1.blk;
        valid = fx->cur.agc.s3.valid;
        blk = (long long)fx->cur.agc.s3.blk;
        gain = fx->cur.agc.gain;
        state = fx->cur.pll.state;
        lcr_fx_clock(fx);
        if (valid) {
            int new_target = commit_blk >= 0 && blk >= commit_blk;
            int e = (new_target ? 1024 : 1088) - 1001 - (int)lcr_fx_asr(gain, 5);
            mu = state == LCR_FX_ST_TRACK ? 6 : 2;
            if (fx->cur.agc.gain != gain + (int)lcr_fx_asr(64 * e, mu))
                ok = 0;
            if (new_target)
                after++;
            else
                before++;
        }
    }
    check("AGC target from block B", ok, 1);
    check("AGC steps before B", before, 3);
    check("AGC steps from B", after > 3, 1);
}

/* edges after e at which a committed AGC_LOOP moves the settled flag and the state */
static void commit_settle_edges(uint32_t loop, int *flag_at, int *state_at)
{
    int settled = fx->cur.agc.settled;
    int state = fx->cur.pll.state;

    *flag_at = -1;
    *state_at = -1;
    apb(1, 0x048, loop, NULL, NULL);
    apb(1, LCR_FX_REG_CMD, LCR_FX_CMD_COMMIT, NULL, NULL);
    for (int n = 1; n <= 12; n++) {
        cycle();
        if (*flag_at < 0 && fx->cur.agc.settled != settled)
            *flag_at = n;
        if (*state_at < 0 && fx->cur.pll.state != state)
            *state_at = n;
    }
}

/* SETTLE_N from block B: block B - 1 steps at edge e + 3 with the old value */
static void test_commit_settle(void)
{
    int flag_at, state_at;

    start();
    set_beat(40);
    apb(1, 0x048, 0xFFFF3062u, NULL, NULL);
    apb(1, LCR_FX_REG_CMD, LCR_FX_CMD_COMMIT, NULL, NULL);
    apb(1, LCR_FX_REG_CTRL, 1, NULL, NULL);
    for (int n = 0; n < 100; n++)
        cycle();
    check("AGC held by SETTLE_N 65535", fx->cur.pll.state, LCR_FX_ST_AGC);
    check("settled count above 60", fx->cur.agc.settle_count > 60, 1);
    check("flag clear below SETTLE_N", fx->cur.agc.settled, 0);

    commit_settle_edges(0x00103062u, &flag_at, &state_at);
    check("settled rises at e+4", flag_at, 4);
    check("AGC left at e+5", state_at, 5);
    check("FLL after the rise", fx->cur.pll.state, LCR_FX_ST_FLL);

    commit_settle_edges(0xFFFF3062u, &flag_at, &state_at);
    check("settled falls at e+4", flag_at, 4);
    check("FLL kept after the fall", state_at, -1);
}

/* stall 3 clocks, then drain two per transfer, with every beat in order */
static void test_obuf(void)
{
    int received = 0;
    int sent = 0;
    int errors = 0;
    int bits[4096];
    int level = 0;
    unsigned seed = 7;

    start();
    apb(1, LCR_FX_REG_CTRL, 1, NULL, NULL);
    for (int n = 0; n < 60; n++) {
        in.s_axis_tvalid = 1;
        for (int k = 0; k < 32; k++) {
            int b;
            seed = seed * 1103515245u + 12345u;
            b = (seed >> 16) & 1;
            bits[sent * 32 + k] = b;
            level ^= b;
            in.in_i[k] = (int8_t)(level ? -40 : 40);
            in.in_q[k] = 0;
        }
        sent++;
        in.m_axis_tready = !(n >= 30 && n < 33);
        cycle();
        if (in.m_axis_tready && out.m_axis_tvalid) {
            for (int h = 0; h < out.beats; h++, received++)
                for (int k = (received == 0); k < 32; k++)
                    errors += out.bit[h][k] != bits[received * 32 + k];
        }
    }
    check("buffer back to one beat", fx->cur.dec.obuf_count, 1);
    check("beats in order", errors, 0);
    check("beats received", received, sent - 8);
    check("no drop", fx->cur.dec.overflow, 0);
}

/* a stall that began with one beat keeps presenting it until the transfer */
static void test_obuf_levels(void)
{
    static const int expected[8] = {1, 1, 1, 1, 2, 2, 2, 1};
    int levels[8];

    start();
    apb(1, LCR_FX_REG_CTRL, 1, NULL, NULL);
    set_beat(40);
    for (int n = 0; n < 20; n++)
        cycle();
    for (int n = 0; n < 8; n++) {
        in.m_axis_tready = !(n < 3);
        cycle();
        levels[n] = out.beats;
        if (n == 3)
            check("held beat keep", (long long)out.tkeep, 0xFFFFFLL);
        if (n == 4)
            check("two beats keep", (long long)out.tkeep, 0xFFFFFFFFFFLL);
    }
    for (int n = 0; n < 8; n++) {
        char name[40];
        snprintf(name, sizeof(name), "beats presented %d", n);
        check(name, levels[n], expected[n]);
    }
    check("level after drain", fx->cur.dec.obuf_count, 1);
}

/* stall past eight beats, drops flagged on the next written beat */
static void test_overflow(void)
{
    int drops = 0;
    int gap_out_beats = 0;
    uint32_t status;

    start();
    apb(1, LCR_FX_REG_CTRL, 1, NULL, NULL);
    set_beat(40);
    for (int n = 0; n < 20; n++)
        cycle();

    /* one beat held plus seven written fills the buffer, then three drops */
    in.m_axis_tready = 0;
    for (int n = 0; n < 10; n++) {
        cycle();
        drops += obs.dec_drop;
    }
    lcr_fx_observe(fx, &obs);
    drops += obs.dec_drop;
    check("buffer full", fx->cur.dec.obuf_count, 8);
    check("drops", drops, 3);
    check("overflow flag", fx->cur.dec.overflow, 1);

    in.m_axis_tready = 1;
    for (int n = 0; n < 12; n++) {
        cycle();
        for (int h = 0; h < out.beats; h++)
            gap_out_beats += (out.status[h] >> LCR_FX_TU_GAP_OUT) & 1u;
    }
    check("one beat with gap_out", gap_out_beats, 1);
    check("CNT_DROPPED", reg_read(0x0C4), 3);
    status = reg_read(LCR_FX_REG_STATUS);
    check("STATUS.OVERFLOW", (status >> 8) & 1u, 1);
    check("INT_STATUS.OVERFLOW", (reg_read(LCR_FX_REG_INT_STATUS) >> 5) & 1u, 1);

    /* OVF_CLEAR reaches decide one clock after the write */
    apb(1, LCR_FX_REG_CMD, LCR_FX_CMD_OVF_CLEAR, NULL, NULL);
    check("OVF_CLEAR pulse", fx->cur.csr.ovf_clear, 1);
    check("flag still set at e", fx->cur.dec.overflow, 1);
    cycle();
    check("flag clear at e+1", fx->cur.dec.overflow, 0);
}

/* W1C of MISSING in the cycle its event recurs leaves the bit set */
static void test_w1c_race(void)
{
    uint32_t status;

    start();
    apb(1, LCR_FX_REG_CTRL, 1, NULL, NULL);
    set_beat(40);
    cycle();
    in.s_axis_tvalid = 0;
    cycle();
    set_beat(40);
    cycle();
    cycle();
    check("MISSING set", (reg_read(LCR_FX_REG_INT_STATUS) >> 4) & 1u, 1);

    /* setup phase in the missing cycle, access while ing_missing is high */
    in.psel = 1;
    in.pwrite = 1;
    in.paddr = LCR_FX_REG_INT_STATUS;
    in.pwdata = 1u << 4;
    in.pstrb = 0xF;
    in.s_axis_tvalid = 0;
    cycle();
    set_beat(40);
    in.penable = 1;
    cycle();
    check("event pulse during access", obs.ing_missing, 1);
    in.psel = in.penable = in.pwrite = 0;
    status = reg_read(LCR_FX_REG_INT_STATUS);
    check("W1C racing MISSING stays set", (status >> 4) & 1u, 1);
    check("CNT_MISSING", reg_read(LCR_FX_REG_CNT_MISSING), 2);

    apb(1, LCR_FX_REG_INT_STATUS, 1u << 4, NULL, NULL);
    check("W1C clears MISSING", (reg_read(LCR_FX_REG_INT_STATUS) >> 4) & 1u, 0);
}

/* capture two clocks after the first cycle with pps high, on a rising edge only */
static void test_pps(void)
{
    uint64_t expected = 0;

    start();
    for (int n = 0; n < 5; n++)
        cycle();
    in.pps = 1;
    for (int n = 0; n < 6; n++) {
        cycle();
        if (n == 2)
            expected = obs.ing_blkcnt;
        if (n == 3)
            check("PPS event after the capture edge", obs.ing_pps_event, 1);
        if (n == 4)
            check("PPS event one clock", obs.ing_pps_event, 0);
    }
    check("PPS capture value", (long long)fx->cur.ing.pps_capture, (long long)expected);
    check("INT_STATUS.PPS", (fx->cur.csr.int_status >> LCR_FX_INT_PPS) & 1u, 1);
    for (int n = 0; n < 10; n++)
        cycle();
    check("no capture while pps stays high", (long long)fx->cur.ing.pps_capture,
          (long long)expected);
}

/* BLK_HI returns the high half taken by the BLK_LO read, across a carry */
static void test_snapshot(void)
{
    uint32_t low, high;

    start();
    fx->cur.ing.blkcnt = UINT64_C(0x1233FFFFFFF0);
    check("snapshot reset", reg_read(LCR_FX_REG_BLK_HI), 0);
    low = reg_read(LCR_FX_REG_BLK_LO);
    for (int n = 0; n < 20; n++)
        cycle();
    high = reg_read(LCR_FX_REG_BLK_HI);
    check("BLK_LO", low, 0xFFFFFFF3u);
    check("BLK_HI snapshot", high, 0x1233);
    check("counter carried", (long long)(fx->cur.ing.blkcnt >> 32), 0x1234);
}

/* slip detector with the loop gains at zero, so the input phase is the phase error */
static int slip_pos;
static int slip_neg;
static int slip_unmarked;
static int slip_crossings;

static void slip_start(uint32_t lock_cfg)
{
    start();
    apb(1, 0x048, 0x00000A62u, NULL, NULL);
    apb(1, 0x04C, lock_cfg, NULL, NULL);
    apb(1, 0x024, 0, NULL, NULL);
    apb(1, 0x028, 0, NULL, NULL);
    apb(1, 0x040, 0xFFFFu, NULL, NULL);
    apb(1, 0x038, 0xFFFFu, NULL, NULL);
    apb(1, LCR_FX_REG_LOOP_CFG, 0x2, NULL, NULL);
    apb(1, LCR_FX_REG_CMD, LCR_FX_CMD_COMMIT, NULL, NULL);
    for (int n = 0; n < 10; n++)
        cycle();
    apb(1, LCR_FX_REG_CTRL, 1, NULL, NULL);
    set_beat(40);
    for (int n = 0; n < 33000 && !fx->cur.dec.locked; n++)
        cycle();
    check("locked before the slip test", fx->cur.dec.locked, 1);
    slip_pos = slip_neg = slip_unmarked = slip_crossings = 0;
}

/* one block at an input phase in 1/1024 cycle, each slip checked in the next status */
static void slip_block(uint32_t phase)
{
    int64_t si_before = fx->cur.dec.si;
    int pending_seen;
    int status;

    for (int k = 0; k < 32; k++) {
        int c, sn;
        lcr_fx_trig((int)(phase & 1023u), &c, &sn);
        in.in_i[k] = (int8_t)((40 * c) / 256);
        in.in_q[k] = (int8_t)((40 * sn) / 256);
    }
    pending_seen = fx->cur.dec.slip && fx->cur.dec.slip_pending;
    cycle();
    if (fx->cur.dec.sr < 0 && (si_before < 0) != (fx->cur.dec.si < 0))
        slip_crossings++;
    if (!pending_seen)
        return;
    status = fx->cur.dec.beat_s7.status;
    if (!((status >> LCR_FX_TU_SLIP) & 1))
        slip_unmarked++;
    else if ((status >> LCR_FX_TU_SLIP_NEG) & 1)
        slip_neg++;
    else
        slip_pos++;
}

static void slip_counters(const char *name, int pos, int neg)
{
    char label[80];

    snprintf(label, sizeof(label), "%s: positive slips", name);
    check(label, slip_pos, pos);
    snprintf(label, sizeof(label), "%s: negative slips", name);
    check(label, slip_neg, neg);
    snprintf(label, sizeof(label), "%s: slip in the status two slots on", name);
    check(label, slip_unmarked, 0);
    snprintf(label, sizeof(label), "%s: CNT_SLIP_POS", name);
    check(label, reg_read(0x0C8), (uint32_t)pos);
    snprintf(label, sizeof(label), "%s: CNT_SLIP_NEG", name);
    check(label, reg_read(0x0CC), (uint32_t)neg);
}

/* ramp the input phase in steps of 16, then hold it while the averages settle */
static uint32_t slip_ramp(uint32_t phase, int blocks, int step)
{
    for (int n = 0; n < blocks; n++) {
        phase += (uint32_t)step;
        slip_block(phase);
    }
    for (int n = 0; n < 24; n++)
        slip_block(phase);
    return phase;
}

/*
 * The input turns 1/64 cycle per block, so y^2 turns once in 32 blocks. After
 * 116 blocks y^2 stops at 3 turns and 225 degrees, having crossed the negative
 * axis four times but come out into the right half-plane only three times.
 * Another 16 blocks take it out at 4 turns and 45 degrees.
 */
static void test_slip(void)
{
    uint32_t phase;

    slip_start(0x0000802Fu);
    phase = slip_ramp(0, 116, 16);
    check("ramp: crossings", slip_crossings, 4);
    slip_counters("ramp in the left half-plane", 3, 0);
    slip_ramp(phase, 16, 16);
    slip_counters("ramp out of it", 4, 0);

    slip_start(0x0000802Fu);
    phase = slip_ramp(0, 116, -16);
    slip_counters("falling ramp in the left half-plane", 0, 3);
    slip_ramp(phase, 16, -16);
    slip_counters("falling ramp out of it", 0, 4);
}

/* y^2 swings between 163 and 197 degrees, then turns back to zero */
static void test_slip_waver(void)
{
    uint32_t phase = 0;

    slip_start(0x0000802Fu);
    while (phase < 232) {
        phase += 8;
        slip_block(phase);
    }
    for (int n = 0; n < 12; n++) {
        for (int m = 0; m < 6; m++)
            slip_block(n & 1 ? 232 : 280);
    }
    check("waver: vector crossed the axis", slip_crossings >= 10, 1);
    while (phase > 0) {
        phase -= 8;
        slip_block(phase);
    }
    for (int n = 0; n < 20; n++)
        slip_block(0);
    slip_counters("waver", 0, 0);
}

/*
 * With SLIP_SH 0 the average is the block itself, so y^2 can jump straight from
 * 202.5 degrees into the right half-plane on either side of the real axis.
 */
static void test_slip_exit(void)
{
    uint32_t phase = 0;

    slip_start(0x0000800Fu);
    while (phase < 288) {
        phase += 16;
        slip_block(phase);
    }
    for (int n = 0; n < 20; n++)
        slip_block(16);
    slip_counters("exit on the near side", 0, 0);

    slip_start(0x0000800Fu);
    phase = 0;
    while (phase < 288) {
        phase += 16;
        slip_block(phase);
    }
    for (int n = 0; n < 20; n++)
        slip_block(496);
    slip_counters("exit on the far side", 1, 0);
}

/*
 * LOCK_SH 5 with LOCK_OFF 0.1875 lets the lock flag drop five blocks after the
 * arm and come back four blocks after the exit, so the slip is counted unlocked.
 */
static void test_slip_lock_drop(int step)
{
    uint32_t phase = 0;
    int armed_locked = 0;
    int dropped_armed = 0;
    int counted_unlocked = 0;
    char label[80];

    slip_start(0x00304025u);
    for (int n = 0; n < 60; n++) {
        int was_locked = fx->cur.dec.locked;
        int was_armed = fx->cur.dec.slip_arm;

        if (n < 32)
            phase += (uint32_t)step;
        slip_block(phase);
        if (!was_armed && fx->cur.dec.slip_arm && was_locked)
            armed_locked++;
        if (was_armed && fx->cur.dec.slip_arm && was_locked && !fx->cur.dec.locked)
            dropped_armed++;
        if (fx->cur.dec.slip && !was_locked)
            counted_unlocked++;
    }

    snprintf(label, sizeof(label), "lock drop, step %d: armed while locked", step);
    check(label, armed_locked, 1);
    snprintf(label, sizeof(label), "lock drop, step %d: lock lost while armed", step);
    check(label, dropped_armed, 1);
    snprintf(label, sizeof(label), "lock drop, step %d: counted unlocked", step);
    check(label, counted_unlocked, 1);
    slip_counters(step > 0 ? "lock drop, rising" : "lock drop, falling", step > 0, step < 0);
}

/* SLIP_SH 0 makes SR the block itself, the same in every run of this ramp */
static int64_t slip_guard_ramp(int64_t lb)
{
    int64_t crossing_sr = 0;
    uint32_t phase = 0;

    slip_start(0x0000800Fu);
    for (int n = 0; n < 48; n++) {
        int crossings = slip_crossings;

        if (phase < 288)
            phase += 16;
        else if (n >= 28)
            phase = 496;
        if (lb > 0)
            fx->cur.dec.lb = lb;
        slip_block(phase);
        if (slip_crossings > crossings)
            crossing_sr = fx->cur.dec.sr;
    }
    return crossing_sr;
}

/*
 * A noiseless y^2 never crosses near the origin, so LB is held at 16 times the
 * crossing's -SR (or one step of LB >>> 4 above) to place the guard on it.
 */
static void test_slip_guard(void)
{
    int64_t crossing_sr = slip_guard_ramp(0);

    check("guard: crossing found", slip_crossings, 1);
    check("guard: crossing left of the origin", crossing_sr < 0, 1);
    slip_counters("crossing with LB free", 1, 0);

    slip_guard_ramp(-crossing_sr * 16 + 16);
    check("guard: one crossing inside it", slip_crossings, 1);
    slip_counters("crossing inside the guard", 0, 0);

    slip_guard_ramp(-crossing_sr * 16);
    check("guard: one crossing on it", slip_crossings, 1);
    slip_counters("crossing on the guard", 1, 0);
}

/* AGC_TARGET resets to 64 (12 + log2 N), SLIP_SH to 3 + log2(32 / N), and only powers
   of two are built */
static void test_lane_resets(void)
{
    static const int lanes[] = {8, 16, 32};
    static const uint32_t target[] = {960, 1024, 1088};
    static const uint32_t lock_cfg[] = {0x00408058, 0x00408048, 0x00408038};

    for (int n = 0; n < 3; n++) {
        if (fx)
            lcr_fx_free(fx);
        fx = lcr_fx_new(lanes[n]);
        memset(&in, 0, sizeof(in));
        in.m_axis_tready = 1;
        cycle();
        in.rst_n = 1;
        cycle();
        cycle();
        check("AGC_TARGET reset read back", reg_read(0x044), target[n]);
        check("AGC_TARGET reset in the AGC", fx->cur.agc.s2.cfg.reg[LCR_FX_CFG_AGC_TARGET],
              target[n]);
        check("LOCK_CFG reset read back", reg_read(0x04C), lock_cfg[n]);
        check("LOCK_CFG reset in the slip detector", fx->cur.dec.s7.cfg.reg[LCR_FX_CFG_LOCK],
              lock_cfg[n]);
    }
    check("24 lanes refused", lcr_fx_new(24) == NULL, 1);
    lcr_fx_free(fx);
    fx = NULL;
}

static long long floor_div(long long v, long long d)
{
    long long q = v / d;
    return (v % d != 0 && (v < 0) != (d < 0)) ? q - 1 : q;
}

/* s, b and c of every lane from the rotated samples, and the detector sums A, B and C */
static void test_lane_products(void)
{
    static int rot_i[3][32], rot_q[3][32], rot_valid[3];
    long long bad_lane = 0, bad_sum = 0, slots = 0;
    uint32_t seed = 12345u;

    start();
    apb(1, LCR_FX_REG_CTRL, 1, NULL, NULL);
    for (int n = 0; n < 600; n++) {
        in.s_axis_tvalid = (n % 7) != 3;
        for (int k = 0; k < 32; k++) {
            seed = seed * 1103515245u + 12345u;
            in.in_i[k] = (int8_t)(seed >> 16);
            seed = seed * 1103515245u + 12345u;
            in.in_q[k] = (int8_t)(seed >> 16);
            if (n % 50 == 10) {
                in.in_i[k] = -128;
                in.in_q[k] = -128;
            }
        }
        cycle();

        /* rot_s5 two cycles back is at edge 7 now, one cycle back at edge 6 */
        for (int k = 0; k < 32 && rot_valid[1]; k++) {
            long long i = rot_i[1][k], q = rot_q[1][k];
            if (obs.pll_sens_s6[k] != floor_div(i * i - q * q + 32, 64)
                || obs.pll_power_s6[k] != floor_div(i * i + q * q + 32, 64)
                || obs.pll_cross_s6[k] != floor_div(i * q + 16, 32))
                bad_lane++;
        }
        /* obs is from before this cycle's edge and fx->cur from after it */
        if (rot_valid[2]) {
            long long a = 0;
            for (int k = 0; k < 32; k++) {
                long long i = rot_i[2][k], q = rot_q[2][k];
                a += floor_div(i * i - q * q + 32, 64);
            }
            if (obs.pll_sens_sum_s7 != a)
                bad_sum++;
            slots++;
        }
        if (rot_valid[1]) {
            long long a = 0, b = 0, c = 0;
            for (int k = 0; k < 32; k++) {
                long long i = rot_i[1][k], q = rot_q[1][k];
                a += floor_div(i * i - q * q + 32, 64);
                b += floor_div(i * i + q * q + 32, 64);
                c += floor_div(i * q + 16, 32);
            }
            if (fx->cur.dec.sum_a != a || fx->cur.dec.sum_b != b || fx->cur.dec.sum_c != c)
                bad_sum++;
        }
        memcpy(rot_i[2], rot_i[1], sizeof(rot_i[1]));
        memcpy(rot_q[2], rot_q[1], sizeof(rot_q[1]));
        rot_valid[2] = rot_valid[1];
        memcpy(rot_i[1], obs.rot_s5.i, sizeof(rot_i[1]));
        memcpy(rot_q[1], obs.rot_s5.q, sizeof(rot_q[1]));
        rot_valid[1] = obs.rot_s5.valid;
    }
    check("lane s, b and c", bad_lane, 0);
    check("block sums A, B and C", bad_sum, 0);
    check("slots summed", slots > 400, 1);
}

/* gap, REACQUIRE and ENABLE clear in PLL_ACQ, FLL disabled */
static void test_sequencer(void)
{
    int n;

    start();
    apb(1, LCR_FX_REG_LOOP_CFG, 0x2, NULL, NULL);
    apb(1, LCR_FX_REG_CMD, LCR_FX_CMD_COMMIT, NULL, NULL);
    apb(1, LCR_FX_REG_CTRL, 1, NULL, NULL);
    set_beat(40);
    for (n = 0; n < 400 && fx->cur.pll.state != LCR_FX_ST_PLL_ACQ; n++)
        cycle();
    check("reached PLL_ACQ", fx->cur.pll.state, LCR_FX_ST_PLL_ACQ);

    /* the averages must hold 2^LOCK_SH = 256 blocks before lock */
    for (n = 0; n < 250; n++)
        cycle();
    check("no lock before 256 updates", fx->cur.dec.locked, 0);
    for (n = 0; n < 20 && !fx->cur.dec.locked; n++)
        cycle();
    check("locked in PLL_ACQ", fx->cur.dec.locked, 1);

    /* missing beat in cycle c, so the gap slot is at its edge 8 at the end of c + 8 */
    in.s_axis_tvalid = 0;
    cycle();
    set_beat(40);
    for (n = 1; n <= 10; n++) {
        cycle();
        if (n == 7)
            check("no clear before the gap step", fx->cur.pll.lock_clear, 0);
        if (n == 8)
            check("clear after the gap step", fx->cur.pll.lock_clear, 1);
    }
    check("restart keeps PLL_ACQ", fx->cur.pll.state, LCR_FX_ST_PLL_ACQ);
    check("lock cleared one edge later", fx->cur.dec.locked, 0);
    check("clear is one clock", fx->cur.pll.lock_clear, 0);

    /* REACQUIRE acts at e + 1 */
    for (n = 0; n < 20; n++)
        cycle();
    apb(1, LCR_FX_REG_CMD, LCR_FX_CMD_REACQUIRE, NULL, NULL);
    check("reacquire pulse", fx->cur.csr.reacquire, 1);
    cycle();
    check("REACQUIRE restarts PLL_ACQ", fx->cur.pll.lock_clear, 1);

    /* ENABLE clear: IDLE, nu cleared, clear held */
    apb(1, LCR_FX_REG_CTRL, 0, NULL, NULL);
    cycle();
    check("ENABLE clear to IDLE", fx->cur.pll.state, LCR_FX_ST_IDLE);
    check("nu cleared", (long long)fx->cur.pll.nu, 0);
    cycle();
    check("clear high in IDLE", fx->cur.pll.lock_clear, 1);
}

/* ATAN table, one vector traced step by step and a few against atan2 */
static void test_cordic(void)
{
    static const long long vectors[][2] = {
        {1000000, 0}, {0, 1000000}, {-700000, 300000}, {-700000, -300000},
        {123456789, -987654321}, {-600000, 0}, {524288, 524288}, {-3, 1LL << 30},
    };
    const double pi = 3.14159265358979323846;

    check("ATAN[0]", lcr_fx_fll_atan[0], 2097152);
    check("ATAN[1]", lcr_fx_fll_atan[1], 1238021);
    check("ATAN[2]", lcr_fx_fll_atan[2], 654136);
    check("ATAN[3]", lcr_fx_fll_atan[3], 332050);
    check("ATAN[15]", lcr_fx_fll_atan[15], 81);

    /* (3, 4): no shift, signs + + - - then y stays 0, so every later step adds */
    check("CORDIC (3, 4)", lcr_fx_fll_cordic(3, 4),
          2097152 + 1238021 - 654136 - 332050 + 166669 + 83416 + 41718 + 20860 + 10430 +
          5215 + 2608 + 1304 + 652 + 326 + 163 + 81);

    /* shift 4, then the half-cycle turn from the third quadrant */
    check("CORDIC (-3, -4) 2^21", lcr_fx_fll_cordic(-6291456, -8388608), -5912613);
    check("estimate (-3, -4) 2^21", lcr_fx_fll_estimate(-6291456, -8388608), -5912613LL * 128);

    for (unsigned v = 0; v < sizeof(vectors) / sizeof(vectors[0]); v++) {
        double exact = atan2((double)vectors[v][1], (double)vectors[v][0]) / (2.0 * pi) * 16777216.0;
        int32_t a = lcr_fx_fll_cordic(vectors[v][0], vectors[v][1]);
        char name[64];
        snprintf(name, sizeof(name), "CORDIC vector %u within 128", v);
        check(name, fabs(a - exact) <= 128.0, 1);
    }

    check("gate passes at 1/4", lcr_fx_fll_gate(-100, 28, 512, 64), 1);
    check("gate fails below 1/4", lcr_fx_fll_gate(-100, 27, 512, 64), 0);
    check("reduce rounds", lcr_fx_fll_reduce(-24), -1);
    check("reduce saturates", lcr_fx_fll_reduce(511), 31);
    {
        int re, im;
        /* (4 + 3j)(2 - 1j) = 11 + 2j, kept whole */
        lcr_fx_fll_pair(4, 3, 2, 1, &re, &im);
        check("pair Re", re, 11);
        check("pair Im", im, 2);
    }
    check("window 2^12 over 32 lanes", lcr_fx_fll_window_slots(12, 32), 128);
    check("window 2^14 over 32 lanes", lcr_fx_fll_window_slots(14, 32), 512);
}

/* f_fll limits, the integrator rule with the registers before the step, and hand-off */
static void test_clamp(void)
{
    const uint32_t clamp = 559240533u;
    const int64_t k = 65536;

    check("f_fll below the limit", lcr_fx_fll_clamp(500000000, 0, clamp), 500000000);
    check("f_fll to the limit", lcr_fx_fll_clamp(600000000, 0, clamp), 559240533);
    check("f_fll limit less nu", lcr_fx_fll_clamp(500000000, 100000000 * k + 7, clamp), 459240533);
    check("f_fll lower limit", lcr_fx_fll_clamp(-700000000, -100000000 * k, clamp), -459240533);

    check("nu step inside", lcr_fx_pll_nu_step(1000 * k, 12345, 2000, clamp), 1000 * k + 12345);
    check("nu step passes once", lcr_fx_pll_nu_step(559238000LL * k, 10000 * k, 2000, clamp),
          559248000LL * k);
    check("nu above set to the limit", lcr_fx_pll_nu_step(559240000LL * k, 5, 1000, clamp),
          (559240533LL - 1000) * k);
    check("nu below set to the limit", lcr_fx_pll_nu_step(-559240000LL * k, -5, -1000, clamp),
          (-559240533LL + 1000) * k);

    check("hand-off nu", lcr_fx_pll_handoff_nu(10 * k + 5, 1000, -24, clamp), 986 * k + 5);
    /* the hand-off itself is not clamped */
    check("hand-off nu unclamped", lcr_fx_pll_handoff_nu(0, 300000000, 300000000, clamp),
          600000000LL * k);
    check("hand-off nu unclamped low", lcr_fx_pll_handoff_nu(-k, -300000000, -300000000, clamp),
          -600000001LL * k);
}

static void stage_segment(uint64_t start, uint32_t freq, int32_t rate)
{
    apb(1, LCR_FX_REG_DQ_START_LO, (uint32_t)start, NULL, NULL);
    apb(1, LCR_FX_REG_DQ_START_HI, (uint32_t)(start >> 32), NULL, NULL);
    apb(1, LCR_FX_REG_DQ_FREQ, freq, NULL, NULL);
    apb(1, LCR_FX_REG_DQ_RATE, (uint32_t)rate, NULL, NULL);
}

static int push_segment(uint64_t start, uint32_t freq, int32_t rate, uint32_t extra)
{
    int err;

    stage_segment(start, freq, rate);
    apb(1, LCR_FX_REG_CMD, LCR_FX_CMD_DQ_PUSH | extra, NULL, &err);
    cycle();
    return err;
}

static void run_to_block(uint64_t blk)
{
    while (fx->cur.ing.blkcnt < blk)
        cycle();
}

static void test_doppler(void)
{
    uint64_t start_blk;
    uint32_t status;
    int err;

    start();
    status = reg_read(LCR_FX_REG_STATUS);
    check("queue empty after reset", (status >> 13) & 1u, 1);
    check("f_eph 0 after reset", reg_read(LCR_FX_REG_OBS_FEPH), 0);

    /* on time: block S is the first rotated with F, then +3 LSB a block */
    start_blk = fx->cur.ing.blkcnt + 80;
    push_segment(start_blk, 0x01000000u, 3 << 20, 0);
    check("one segment queued", (reg_read(LCR_FX_REG_STATUS) >> 14) & 15u, 1);
    check("staged start reads back", reg_read(LCR_FX_REG_DQ_START_LO), (uint32_t)start_blk);
    run_to_block(start_blk - 2);
    while (obs.ing_s1.blk != start_blk)
        cycle();
    check("f_eph before S", obs.dop_f_eph, 0);
    cycle();
    check("f_eph at S", obs.dop_f_eph, 0x01000000);
    check("applied pulse", obs.dop_applied, 1);
    check("not late", obs.dop_late, 0);
    check("NCO before S", obs.nco_freq, 0);
    cycle();
    check("f_eph at S+1", obs.dop_f_eph, 0x01000003);
    check("applied is one clock", obs.dop_applied, 0);
    check("NCO rotates block S with F", obs.nco_freq, 0x01000000);
    check("queue empty again", obs.dop_empty, 1);

    /* late: applied from F at the first edge after it enters, ramp down 1 LSB a block */
    push_segment(fx->cur.ing.blkcnt - 5, 0x02000000u, -(1 << 20), 0);
    check("late segment entered", fx->cur.dop.count, 1);
    cycle();
    check("late segment applied", fx->cur.dop.count, 0);
    check("late f_eph", lcr_fx_doppler_f_eph(&fx->cur.dop), 0x02000000);
    check("late pulse", fx->cur.dop.late, 1);
    cycle();
    check("late ramp", obs.dop_f_eph, 0x02000000);
    cycle();
    check("late ramp down", obs.dop_f_eph, 0x01FFFFFF);
    check("CNT_LATE", reg_read(LCR_FX_REG_CNT_LATE), 1);
    check("DQ_EVENT from late", (reg_read(LCR_FX_REG_INT_STATUS) >> LCR_FX_INT_DQ_EVENT) & 1u, 1);
    apb(1, LCR_FX_REG_INT_STATUS, 1u << LCR_FX_INT_DQ_EVENT, NULL, NULL);

    /* flush in the block where the head applies: the head activates, the rest goes */
    start_blk = fx->cur.ing.blkcnt + 100;
    push_segment(start_blk, 0x10000000u, 0, 0);
    push_segment(start_blk + 10, 0x20000000u, 0, 0);
    check("two queued", fx->cur.dop.count, 2);
    run_to_block(start_blk - 1);
    apb(1, LCR_FX_REG_CMD, LCR_FX_CMD_DQ_FLUSH, NULL, NULL);
    check("flush pulse meets the head", fx->cur.csr.dq_flush && fx->cur.ing.s1.blk == start_blk, 1);
    cycle();
    check("head applied under flush", fx->cur.dop.applied, 1);
    check("flushed", fx->cur.dop.count, 0);
    check("head frequency", lcr_fx_doppler_f_eph(&fx->cur.dop), 0x10000000);
    run_to_block(start_blk + 20);
    check("second segment never applied", lcr_fx_doppler_f_eph(&fx->cur.dop), 0x10000000);

    /* flush and push in one write leave only the new segment */
    push_segment(start_blk + 1000, 0x1000u, 0, 0);
    push_segment(start_blk + 1001, 0x2000u, 0, 0);
    push_segment(start_blk + 1002, 0x3000u, 0, LCR_FX_CMD_DQ_FLUSH);
    check("flush then push", fx->cur.dop.count, 1);
    check("pushed after the flush", fx->cur.dop.queue[0].freq, 0x3000);

    /* a push to a full queue is refused and the COMMIT beside it does nothing */
    for (int n = 1; n < 8; n++)
        push_segment(start_blk + 1002 + (uint64_t)n, 0x3000u + (uint32_t)n, 0, 0);
    status = reg_read(LCR_FX_REG_STATUS);
    check("queue full", (status >> 12) & 1u, 1);
    check("count 8", (status >> 14) & 15u, 8);
    err = push_segment(start_blk + 2000, 0x9000u, 0, LCR_FX_CMD_COMMIT);
    check("push to full pslverr", err, 1);
    check("refused commit not started", fx->cur.csr.busy_count, 0);
    status = reg_read(LCR_FX_REG_STATUS);
    check("still 8", (status >> 14) & 15u, 8);
    check("DQ_ERROR", (status >> 18) & 1u, 1);
    check("DQ_EVENT from refusal", (reg_read(LCR_FX_REG_INT_STATUS) >> LCR_FX_INT_DQ_EVENT) & 1u, 1);
    check("tail unchanged", fx->cur.dop.queue[7].freq, 0x3007);
    apb(1, LCR_FX_REG_CMD, LCR_FX_CMD_ERR_CLEAR, NULL, &err);
    check("ERR_CLEAR accepted", err, 0);
    check("DQ_ERROR cleared", (reg_read(LCR_FX_REG_STATUS) >> 18) & 1u, 0);
    check("flush and push to a full queue accepted",
          push_segment(start_blk + 3000, 0x4000u, 0, LCR_FX_CMD_DQ_FLUSH), 0);
    check("one left after flush and push", fx->cur.dop.count, 1);
}

/* a tone at freq cycles per symbol, on I (quadrature 0) or on Q (quadrature 1) */
static double tone_phase;

static void set_tone(int amplitude, double freq, int quadrature)
{
    const double pi = 3.14159265358979323846;

    in.s_axis_tvalid = 1;
    for (int k = 0; k < 32; k++) {
        double phi = 2.0 * pi * (tone_phase + freq * k) + (quadrature ? pi / 2 : 0.0);
        in.in_i[k] = (int8_t)lround(amplitude * cos(phi));
        in.in_q[k] = (int8_t)lround(amplitude * sin(phi));
    }
    tone_phase = fmod(tone_phase + 32.0 * freq, 1.0);
}

static void tone_cycle(int amplitude, double freq)
{
    set_tone(amplitude, freq, 0);
    cycle();
}

/* first window 128 slots from the restart, update 20 edges on, next window 6 edges later */
static int rot_i[1200][32];
static int rot_q[1200][32];
static int rot_valid[1200];

static int reduce_by_hand(int x)
{
    int r = (int)lcr_fx_asr(x + 8, 4);
    return r > 31 ? 31 : (r < -32 ? -32 : r);
}

static void test_fll_windows(void)
{
    const double freq = 1.0 / 256.0;
    int restart_at = -1, update1 = -1, update2 = -1;
    int n;
    uint32_t f_fll = 0;
    int32_t est1 = 0;

    start();
    tone_phase = 0.0;
    apb(1, LCR_FX_REG_CTRL, 1, NULL, NULL);
    for (n = 0; n < 4000 && update2 < 0; n++) {
        tone_cycle(40, freq);
        if (n < 1200) {
            rot_valid[n] = obs.rot_s5.valid;
            memcpy(rot_i[n], obs.rot_s5.i, sizeof(rot_i[n]));
            memcpy(rot_q[n], obs.rot_s5.q, sizeof(rot_q[n]));
        }
        if (obs.pll_fll_restart && restart_at < 0) {
            restart_at = n;
            check("restart seen in FLL", obs.pll_state, LCR_FX_ST_FLL);
        }
        if (obs.fll_update && update1 < 0) {
            update1 = n;
            est1 = (int32_t)obs.fll_estimate;
            f_fll = obs.fll_f_fll;
            check("first window has no gain shift", (int32_t)f_fll, est1);
            check("window fresh in the update clock", (long long)fx->cur.fll.slots, 0);
            tone_cycle(40, freq);
            n++;
            check("NCO picks up f_fll one edge later", obs.nco_freq, f_fll);
            for (int g = 3; g <= 6; g++) {
                tone_cycle(40, freq);
                n++;
                if (g == 5)
                    check("guard edge u+5 takes no slot", (long long)fx->cur.fll.slots, 0);
            }
            check("edge u+6 opens the window", (long long)fx->cur.fll.slots, 1);
        } else if (obs.fll_update && update1 >= 0) {
            update2 = n;
        }
    }
    check("first update 148 clocks after the restart pulse", update1 - restart_at, 148);
    check("next update 537 clocks on", update2 - update1, 537);

    /* the slot at edge 8 of the restart edge showed at edge 5 two cycles before */
    if (restart_at >= 3 && restart_at + 126 < 1200) {
        long long zr = 0, zi = 0, zm = 0;
        for (int m = restart_at - 2; m < restart_at + 126; m++) {
            for (int k = 0; k < 32; k++) {
                int pm = k ? m : m - 1, pk = k ? k - 1 : 31;
                int a = reduce_by_hand(rot_i[m][k]), b = reduce_by_hand(rot_q[m][k]);
                int c = reduce_by_hand(rot_i[pm][pk]), d = reduce_by_hand(rot_q[pm][pk]);
                long long re = a * c + b * d;
                long long im = b * c - a * d;
                if (k == 0 && !rot_valid[m - 1])
                    continue;
                zr += re * re - im * im;
                zi += 2 * re * im;
                zm += re * re + im * im;
            }
        }
        check("first window from the rotated samples", est1, lcr_fx_fll_estimate(zr, zi));
        check("first window passes the gate", 256 * (llabs(zr) + llabs(zi)) >= 64 * zm, 1);
    } else {
        check("first window inside the record", 0, 1);
    }
    check("estimate positive, within a factor 2 of 2^24", est1 > (1 << 23) && est1 < (1 << 25), 1);
    check("OBS_FFLL", reg_read(LCR_FX_REG_OBS_FFLL) != 0, 1);
}

/* estimates under THRESH twice raise the request, taken at the next step */
static void test_handoff(void)
{
    const double freq = 1.0 / 256.0;
    int32_t estimates[16];
    int updates = 0, request_update = -1;
    int n;

    start();
    tone_phase = 0.0;
    apb(1, LCR_FX_REG_CTRL, 1, NULL, NULL);
    for (n = 0; n < 20000 && !obs.pll_handoff_ack; n++) {
        int request_before = obs.fll_handoff_req;
        tone_cycle(40, freq);
        if (obs.fll_update && updates < 16)
            estimates[updates++] = (int32_t)obs.fll_estimate;
        if (obs.fll_handoff_req && !request_before)
            request_update = updates - 1;
    }
    check("hand-off taken", obs.pll_handoff_ack, 1);
    check("request raised with an update", request_update >= 1, 1);
    if (request_update >= 1) {
        int first = -1;
        for (int j = 1; j < updates && first < 0; j++)
            if (llabs(estimates[j]) < 0x155555 && llabs(estimates[j - 1]) < 0x155555)
                first = j;
        check("request at the second estimate under THRESH", request_update, first);
    }

    {
        uint32_t f_fll = obs.fll_f_fll;
        int32_t step = (int32_t)obs.fll_handoff_step;
        uint64_t nu = obs.pll_nu;
        uint32_t freq_before;

        tone_cycle(40, freq);
        check("state PLL_ACQ after hand-off", obs.pll_state, LCR_FX_ST_PLL_ACQ);
        check("f_fll cleared", obs.fll_f_fll, 0);
        check("request cleared", obs.fll_handoff_req, 0);
        check("lock clear on entry", obs.pll_lock_clear, 1);
        check("nu takes f_fll and step",
              (long long)obs.pll_nu,
              (long long)((nu + ((uint64_t)(int64_t)((int64_t)(int32_t)f_fll + step) << 16)) &
                          ((UINT64_C(1) << 48) - 1u)));
        freq_before = obs.nco_freq;
        tone_cycle(40, freq);
        check("f moves by exactly step", (int32_t)(obs.nco_freq - freq_before), step);
    }
}

/* a reacquire cause in the step of a pending request restarts the FLL and drops the request */
static void test_handoff_waits(void)
{
    const double freq = 1.0 / 256.0;
    int n;

    start();
    tone_phase = 0.0;
    apb(1, LCR_FX_REG_CTRL, 1, NULL, NULL);
    for (n = 0; n < 20000 && !fx->cur.fll.handoff_req; n++)
        tone_cycle(40, freq);
    check("request pending", fx->cur.fll.handoff_req, 1);
    check("ack without a cause", lcr_fx_pll_handoff_ack(&fx->cur), 1);

    /* stands in for a REACQUIRE write landing in this clock */
    fx->cur.csr.reacquire = 1;
    check("no ack beside a reacquire cause", lcr_fx_pll_handoff_ack(&fx->cur), 0);
    tone_cycle(40, freq);
    tone_cycle(40, freq);
    check("FLL restarted", obs.pll_fll_restart, 1);
    check("still FLL", obs.pll_state, LCR_FX_ST_FLL);
    check("request still standing at the restart edge", obs.fll_handoff_req, 1);
    check("not taken at the restart edge", obs.pll_handoff_ack, 0);
    tone_cycle(40, freq);
    check("request dropped by the restart", obs.fll_handoff_req, 0);
    check("still FLL after the restart", obs.pll_state, LCR_FX_ST_FLL);
    check("f_fll kept", obs.fll_f_fll != 0, 1);
}

/* independent fade detector for the check below */
typedef struct {
    long long fa, ref;
    int fade, exit_count, start, end;
} fade_ref_t;

static void fade_predict(fade_ref_t *p, int power_log2)
{
    long long fa = p->fa + lcr_fx_asr(16LL * power_log2 - p->fa, 3);
    int was_fade = p->fade;

    long long ref = lcr_fx_asr(p->ref, 15);

    p->start = p->end = 0;
    if (!was_fade && fa < ref - 16 * 128) {
        p->fade = p->start = 1;
        p->exit_count = 0;
    } else if (was_fade) {
        p->exit_count = fa > ref - 16 * (128 - 21) ? p->exit_count + 1 : 0;
        if (p->exit_count >= 16) {
            p->fade = 0;
            p->end = 1;
            p->exit_count = 0;
        }
    }
    if (!was_fade)
        p->ref += lcr_fx_asr(fa * 32768 - p->ref, 12);
    p->fa = fa;
}

static void const_beat(int i, int q)
{
    in.s_axis_tvalid = 1;
    for (int k = 0; k < 32; k++) {
        in.in_i[k] = (int8_t)i;
        in.in_q[k] = (int8_t)q;
    }
}

/* 12 dB drop into holdover, back with the grace period, FLL disabled */
static void test_fade(void)
{
    /* log2 block power of 32 lanes: 32 * 32^2 = 2^15 and 32 * 8^2 = 2^11 */
    static const int level[2] = {960, 704};
    int fed[8] = {0};
    fade_ref_t p;
    int hold_history[3] = {0, 0, 0};
    int n, mismatches = 0, starts = 0, ends = 0, hold_at = -1, return_at = -1;
    int clear_at = -1, unlocked_at = -1, erased_ok = 1;
    long long nu_hold = 0;
    int gain_hold = 0;

    start();
    apb(1, LCR_FX_REG_LOOP_CFG, 0x2, NULL, NULL);
    apb(1, 0x024, 0, NULL, NULL);
    apb(1, 0x028, 0, NULL, NULL);
    apb(1, 0x040, 4, NULL, NULL);
    apb(1, 0x04C, 0x00408061u, NULL, NULL);
    apb(1, 0x054, 0x00C31580u, NULL, NULL);
    apb(1, 0x058, (20u << 16) | 16u, NULL, NULL);
    apb(1, LCR_FX_REG_CMD, LCR_FX_CMD_COMMIT, NULL, NULL);
    for (n = 0; n < 10; n++)
        cycle();
    apb(1, LCR_FX_REG_CTRL, 1, NULL, NULL);
    for (n = 0; n < 300; n++) {
        const_beat(32, 0);
        cycle();
    }
    check("locked before the fade", fx->cur.dec.locked, 1);
    check("reference valid", fx->cur.agc.ref_valid, 1);
    p.fa = fx->cur.agc.fade_avg;
    p.ref = fx->cur.agc.fade_ref;
    p.fade = p.exit_count = p.start = p.end = 0;

    /* the beat fed at cycle n passes edge 5 at the end of cycle n + 4 and shows in n + 5 */
    for (n = 0; n < 400; n++) {
        int low = n >= 10 && n < 200;
        int turned = n >= 200;

        if (low)
            const_beat(8, 0);
        else if (turned)
            const_beat(0, 32);
        else
            const_beat(32, 0);
        fed[n & 7] = low;
        cycle();
        if (n >= 1) {
            fade_predict(&p, level[fed[(n - 5) & 7]]);
            mismatches += obs.agc_fade_start != p.start || obs.agc_fade_end != p.end ||
                          obs.agc_fade != p.fade;
        }
        starts += obs.agc_fade_start;
        ends += obs.agc_fade_end;
        if (obs.pll_hold && hold_at < 0) {
            hold_at = n;
            nu_hold = (long long)obs.pll_nu;
            gain_hold = obs.agc_gain;
        }
        if (obs.pll_hold &&
            ((long long)obs.pll_nu != nu_hold || obs.agc_gain != gain_hold || obs.pll_delta != 0))
            erased_ok = 0;

        /* a beat on the port was decoded at edge 7 with the state of two cycles before */
        hold_history[n % 3] = obs.pll_hold;
        if (n >= 2 && hold_history[(n - 2) % 3])
            for (int h = 0; h < out.beats; h++)
                if (!((out.status[h] >> LCR_FX_TU_HOLDOVER) & 1u) || !out.erased[h][5])
                    erased_ok = 0;
        if (hold_at >= 0 && return_at < 0 && obs.pll_state == LCR_FX_ST_PLL_ACQ)
            return_at = n;
        if (return_at >= 0 && unlocked_at < 0 && !obs.dec_locked)
            unlocked_at = n;
        if (return_at >= 0 && clear_at < 0 && obs.pll_lock_clear)
            clear_at = n;
    }
    check("fade flag matches the hand recurrence", mismatches, 0);
    check("one fade start", starts, 1);
    check("one fade end", ends, 1);
    check("holdover entered", hold_at >= 0, 1);
    check("nu, G and delta held, beats erased with the holdover bit", erased_ok, 1);
    check("returned to PLL_ACQ", return_at > hold_at, 1);
    check("lock lost inside the grace period", unlocked_at >= 0 && unlocked_at < return_at + 20, 1);
    check("reacquire after grace 20 and UNLOCK_N 4", clear_at - return_at, 24);
    check("CNT_FADE", reg_read(LCR_FX_REG_CNT_FADE), 1);
    check("FADE_START and FADE_END raised",
          (reg_read(LCR_FX_REG_INT_STATUS) >> LCR_FX_INT_FADE_START) & 3u, 3);
}

/* Fade detector timing against edge 5. A beat fed in cycle c passes edge 4 at the end of
   cycle c + 3, so the detector steps on it at the end of c + 4 and its flags show in
   c + 5. Inputs seen at edge 4 at the end of cycle x act at the end of x + 1 and show in
   x + 2. AVG_SH is 0, so FA is 16 L of the last valid slot. */
static void test_fade_timing(void)
{
    /* L of 32 lanes at I = 64, 32 and 16: 2^17, 2^15 and 2^13 */
    enum { L_64 = 1088, L_32 = 960, L_16 = 832 };
    const int64_t one = (int64_t)1 << LCR_FX_REF_FRAC;
    int amplitude[64] = {0};
    int n, settled_at = -1, gained_at = -1, restart_at = -1, idle_at = -1;
    int ends = 0, hold_ok = 1, reference = 0;
    uint32_t fades;

    start();
    apb(1, LCR_FX_REG_LOOP_CFG, 0x2, NULL, NULL);
    apb(1, 0x024, 0, NULL, NULL);
    apb(1, 0x028, 0, NULL, NULL);
    apb(1, 0x048, (4u << 16) | (255u << 8) | 0x62u, NULL, NULL);
    apb(1, 0x04C, 0x00408061u, NULL, NULL);
    apb(1, 0x054, (15u << 20) | (0u << 16) | (21u << 8) | 128u, NULL, NULL);
    apb(1, 0x058, 1, NULL, NULL);
    apb(1, 0x05C, 8, NULL, NULL);
    apb(1, LCR_FX_REG_CMD, LCR_FX_CMD_COMMIT, NULL, NULL);
    for (n = 0; n < 10; n++)
        cycle();
    apb(1, LCR_FX_REG_CTRL, 1, NULL, NULL);

    /* settled rise: the reference shows one clock after settled */
    for (n = 0; n < 200 && settled_at < 0; n++) {
        set_beat(32);
        reference = fx->cur.agc.ref_valid;
        cycle();
        if (obs.agc_settled)
            settled_at = n;
    }
    check("settled", settled_at >= 0, 1);
    check("no reference where settled shows", reference, 0);
    check("reference a clock later", fx->cur.agc.ref_valid, 1);
    check("reference at the settled level", fx->cur.agc.fade_ref, 16 * L_32 * one);
    set_beat(64);
    amplitude[0] = 64;
    cycle();

    /* lock gained: the reference moves to the slot at edge 4 one clock later */
    for (n = 1; n < 64 && gained_at < 0; n++) {
        amplitude[n] = 64;
        cycle();
        if (obs.dec_lock_gained)
            gained_at = n;
    }
    check("lock gained", gained_at >= 0, 1);
    check("lock gained on the raised level", gained_at >= 3 && amplitude[gained_at - 3] == 64, 1);
    check("reference not taken where the pulse shows",
          lcr_fx_asr(fx->cur.agc.fade_ref, LCR_FX_REF_FRAC) < 16 * L_64, 1);
    cycle();
    check("reference taken a clock after the pulse", fx->cur.agc.fade_ref, 16 * L_64 * one);
    for (n = 0; n < 8; n++)
        cycle();

    /* one low slot: a fade of one clock, counted and in holdover one clock after it shows */
    fades = fx->cur.csr.counter[LCR_FX_CNT_FADE];
    for (n = 0; n < 10; n++) {
        set_beat(n == 0 ? 16 : 64);
        cycle();
        check("one-slot fade flag", obs.agc_fade, n == 5);
        check("one-slot fade start", obs.agc_fade_start, n == 5);
        check("one-slot fade end", obs.agc_fade_end, n == 6);
        check("one-slot holdover", obs.pll_hold, n == 6);
        check("CNT_FADE one clock after the start", fx->cur.csr.counter[LCR_FX_CNT_FADE],
              fades + (n >= 5));
        check("FADE_START one clock after the start",
              (fx->cur.csr.int_status >> LCR_FX_INT_FADE_START) & 1u, n >= 5);
    }

    /* a lasting drop: holdover, then the restart clears the fade one clock after it shows */
    for (n = 0; n < 100 && restart_at < 0; n++) {
        set_beat(16);
        cycle();
        ends += obs.agc_fade_end;
        if (n == 4 || n == 5)
            check("lasting fade rises at the slot's edge 5", obs.agc_fade, n == 5);
        if (n == 5 || n == 6)
            check("holdover a clock after the fade", obs.pll_hold, n == 6);
        if (n > 6 && !obs.pll_hold && !obs.pll_agc_restart)
            hold_ok = 0;
        if (obs.pll_agc_restart)
            restart_at = n;
    }
    check("restart from holdover", restart_at > 6 && hold_ok, 1);
    check("fade where the restart shows", obs.agc_fade, 1);
    set_beat(16);
    cycle();
    ends += obs.agc_fade_end;
    check("fade held a clock after the restart", obs.agc_fade, 1);
    check("reference cleared with the fade", fx->cur.agc.ref_valid, 0);
    set_beat(16);
    cycle();
    ends += obs.agc_fade_end;
    check("fade cleared two clocks after the restart", obs.agc_fade, 0);
    check("no fade end from the restart", ends, 0);

    /* settled again at the low level, the reference is taken again a clock later */
    settled_at = -1;
    for (n = 0; n < 200 && settled_at < 0; n++) {
        set_beat(16);
        reference = fx->cur.agc.ref_valid;
        cycle();
        if (obs.agc_settled)
            settled_at = n;
    }
    check("settled after the restart", settled_at >= 0, 1);
    check("no reference where the new settled shows", reference, 0);
    check("reference taken again", fx->cur.agc.fade_ref, 16 * L_16 * one);
    for (n = 0; n < 8; n++)
        cycle();

    /* a fade, then ENABLE clear: IDLE clears the fade one clock after the AGC sees it */
    for (n = 0; n < 6; n++) {
        set_beat(4);
        cycle();
    }
    check("second fade", obs.agc_fade, 1);
    apb(1, LCR_FX_REG_CTRL, 0, NULL, NULL);
    for (n = 0; n < 20 && idle_at < 0; n++) {
        cycle();
        if (obs.pll_state == LCR_FX_ST_IDLE)
            idle_at = n;
    }
    check("IDLE", idle_at >= 0, 1);
    check("fade where IDLE shows", obs.agc_fade, 1);
    ends = obs.agc_fade_end;
    cycle();
    ends += obs.agc_fade_end;
    check("fade held a clock after IDLE", obs.agc_fade, 1);
    cycle();
    ends += obs.agc_fade_end;
    check("fade cleared two clocks after IDLE", obs.agc_fade, 0);
    check("no fade end from IDLE", ends, 0);
    check("reference cleared by IDLE", fx->cur.agc.ref_valid, 0);
}

/* a fade that outlasts HOLD_LIMIT goes through AGC to FLL with the frequency kept */
static void test_hold_limit(void)
{
    int n, hold_at = -1, fll_at = -1, settled_seen = 0, ends = 0;
    uint32_t f_fll_held = 0;
    uint64_t nu_held = 0;
    uint32_t status;

    start();
    apb(1, 0x05C, 40, NULL, NULL);
    apb(1, LCR_FX_REG_CMD, LCR_FX_CMD_COMMIT, NULL, NULL);
    for (n = 0; n < 10; n++)
        cycle();
    tone_phase = 0.0;
    apb(1, LCR_FX_REG_CTRL, 1, NULL, NULL);

    /* run into FLL past the first update, so f_fll is not 0 */
    for (n = 0; n < 3000 && !(obs.pll_state == LCR_FX_ST_FLL && obs.fll_f_fll != 0); n++)
        tone_cycle(32, 1.0 / 512.0);
    check("in FLL with f_fll", obs.pll_state == LCR_FX_ST_FLL && obs.fll_f_fll != 0, 1);

    for (n = 0; n < 3000 && fll_at < 0; n++) {
        tone_cycle(8, 1.0 / 512.0);
        ends += obs.agc_fade_end;
        if (obs.pll_hold && hold_at < 0) {
            hold_at = n;
            f_fll_held = obs.fll_f_fll;
            nu_held = obs.pll_nu;
        }
        if (hold_at >= 0 && n == hold_at + 40) {
            check("AGC after 40 slots of holdover", obs.pll_state, LCR_FX_ST_AGC);
            check("AGC restart pulse", obs.pll_agc_restart, 1);
            check("stale", obs.pll_stale, 1);
        }
        if (hold_at >= 0 && n == hold_at + 41) {
            check("restart clears settled", obs.agc_settled, 0);
            check("fade detector clears one clock later", obs.agc_fade, 1);
            check("old settled flag not taken", obs.pll_state, LCR_FX_ST_AGC);
            check("restart is one clock", obs.pll_agc_restart, 0);
        }
        if (hold_at >= 0 && n == hold_at + 42) {
            check("restart clears the fade", obs.agc_fade, 0);
            check("restart clears the reference", fx->cur.agc.ref_valid, 0);
        }
        if (hold_at >= 0 && n > hold_at + 41 && obs.agc_settled)
            settled_seen = 1;
        if (hold_at >= 0 && n > hold_at + 40 && obs.pll_state == LCR_FX_ST_FLL)
            fll_at = n;
    }
    check("holdover entered from FLL", hold_at >= 0, 1);
    check("remembered FLL", fx->cur.pll.remembered, LCR_FX_ST_FLL);
    check("FLL only after the AGC settled again", fll_at > 0 && settled_seen, 1);
    check("FLL restart on entry", obs.pll_fll_restart, 1);
    check("reference taken again", fx->cur.agc.ref_valid, 1);
    check("f_fll kept", obs.fll_f_fll, f_fll_held);
    check("nu kept", (long long)obs.pll_nu, (long long)nu_held);
    check("no fade end event", ends, 0);
    status = reg_read(LCR_FX_REG_STATUS);
    check("STATUS.STALE", (status >> 11) & 1u, 1);
    check("STATUS.FADE clear", (status >> 10) & 1u, 0);

    for (n = 0; n < 30000 && !obs.dec_lock_gained; n++)
        tone_cycle(8, 1.0 / 512.0);
    check("lock gained at the new level", obs.dec_lock_gained, 1);
    tone_cycle(8, 1.0 / 512.0);
    check("STALE clears with lock", obs.pll_stale, 0);
}

int main(void)
{
    lcr_fx_tables_init();
    test_helpers();
    test_tables();
    test_agc();
    test_rotation();
    test_pll();
    test_reset();
    test_apb();
    test_commit();
    test_commit_loading();
    test_commit_settle();
    test_obuf();
    test_obuf_levels();
    test_overflow();
    test_w1c_race();
    test_pps();
    test_snapshot();
    test_slip();
    test_slip_waver();
    test_slip_exit();
    test_slip_lock_drop(16);
    test_slip_lock_drop(-16);
    test_slip_guard();
    test_lane_resets();
    test_lane_products();
    test_sequencer();
    test_cordic();
    test_clamp();
    test_doppler();
    test_fll_windows();
    test_handoff();
    test_handoff_waits();
    test_fade();
    test_fade_timing();
    test_hold_limit();
    if (fx)
        lcr_fx_free(fx);
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
