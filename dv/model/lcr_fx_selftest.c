/* Self-test of the fixed-point model against hand-worked values */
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
    check("S_hat", lcr_fx_pll_shat(1000, 201), 785);

    {
        int32_t history[5] = {2048, -1, 0, 0, 1023};
        int64_t steps[5] = {1000, (int64_t)1 << 26, 0, 0, 0};
        check("D from deltas and one step", lcr_fx_pll_dsum(history, steps, 32), 33);
        steps[1] = 0;
        steps[4] = -((int64_t)1 << 26);
        check("D weights n-5 by 4", lcr_fx_pll_dsum(history, steps, 32), 1 - 128);
        steps[4] = (int64_t)1 << 50;
        check("D integrator term saturates", lcr_fx_pll_dsum(history, steps, 32), 1 + 8388607);
        steps[4] = 0;
        steps[2] = -3;
        check("D integrator term floors", lcr_fx_pll_dsum(history, steps, 32), 1 - 1);
    }

    lcr_fx_pll_filter(1000, 2000, 300, 0x000D0D90u, 0x0014094Cu, &delta, &nu_step);
    check("filter delta", delta, 6909280);
    check("filter nu", nu_step, 606233600);
    lcr_fx_pll_filter(1000, 2000, 300, 0x00000D90u, 0, &delta, &nu_step);
    check("filter delta rounded", delta, 843);
    lcr_fx_pll_filter(-600000, 0, 0, 0x00000001u, 0, &delta, &nu_step);
    check("filter E_c saturates", delta, -128);
    lcr_fx_pll_filter(524287, 0, 0, 0x001F0FFFu, 0, &delta, &nu_step);
    check("filter delta wraps", delta, -2146959360);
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
    apb(0, 0x054, 0, &value, &err);
    check("reserved read pslverr", err, 1);
    apb(1, LCR_FX_REG_ID, 0, NULL, &err);
    check("RO write pslverr", err, 1);
    check("KP_ACQ reset", reg_read(0x024), 0x000E0A0A);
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

/* a phase ramp while locked, each slip shown by the next valid slot at edge 7 */
static void test_slip(void)
{
    int slips = 0;
    int flagged = 0;
    int wrong = 0;
    uint32_t phase = 0;

    start();
    /* AGC settles at once, loop gains zero, slow lock average, fast slip average */
    apb(1, 0x048, 0x00000A62u, NULL, NULL);
    apb(1, 0x04C, 0x0040802Fu, NULL, NULL);
    apb(1, 0x024, 0, NULL, NULL);
    apb(1, 0x028, 0, NULL, NULL);
    apb(1, 0x040, 0xFFFFu, NULL, NULL);
    apb(1, 0x038, 0xFFFFu, NULL, NULL);
    apb(1, LCR_FX_REG_CMD, LCR_FX_CMD_COMMIT, NULL, NULL);
    apb(1, LCR_FX_REG_CTRL, 1, NULL, NULL);
    set_beat(40);
    for (int n = 0; n < 40; n++)
        cycle();
    check("locked before the ramp", fx->cur.dec.locked, 1);

    for (int n = 0; n < 120; n++) {
        int pending_seen;

        /* 1/64 cycle per block, a quarter of the table per 16 blocks */
        phase += 16;
        for (int k = 0; k < 32; k++) {
            int c, sn;
            lcr_fx_trig((int)(phase & 1023u), &c, &sn);
            in.in_i[k] = (int8_t)((40 * c) / 256);
            in.in_q[k] = (int8_t)((40 * sn) / 256);
        }
        pending_seen = fx->cur.dec.slip && fx->cur.dec.slip_pending;
        cycle();
        if (pending_seen) {
            slips++;
            if ((fx->cur.dec.beat_s7.status >> LCR_FX_TU_SLIP) & 1u)
                flagged++;
            if ((fx->cur.dec.beat_s7.status >> LCR_FX_TU_SLIP_NEG) & 1u)
                wrong++;
        }
    }
    check("slips seen", slips > 0, 1);
    check("slip in the status two slots on", flagged, slips);
    check("positive direction", wrong, 0);
    check("CNT_SLIP_POS", reg_read(0x0C8), (uint32_t)slips);
    check("CNT_SLIP_NEG", reg_read(0x0CC), 0);
}

/* gap, REACQUIRE and ENABLE clear in PLL_ACQ */
static void test_sequencer(void)
{
    int n;

    start();
    apb(1, LCR_FX_REG_CTRL, 1, NULL, NULL);
    set_beat(40);
    for (n = 0; n < 400 && fx->cur.pll.state != LCR_FX_ST_PLL_ACQ; n++)
        cycle();
    check("reached PLL_ACQ", fx->cur.pll.state, LCR_FX_ST_PLL_ACQ);
    for (n = 0; n < 20; n++)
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
    test_obuf();
    test_obuf_levels();
    test_overflow();
    test_w1c_race();
    test_pps();
    test_snapshot();
    test_slip();
    test_sequencer();
    if (fx)
        lcr_fx_free(fx);
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
