/* lfe_ref: looper-FE coefficients and double-precision figures */
#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lcr_rng.h"
#include "lfe_channel.h"
#include "lfe_coeffs.h"
#include "lfe_double.h"
#ifdef LFE_HAVE_CMA
#include "lfe_double_cma.h"
#endif

typedef struct {
    int coeffs;
    int self_check;
    const char *report;
    int seeds;
    int seeds_given;
    int ppm_given;
    int first_seed;
    double df_max_hz;
    double from_db;
    double to_db;
    double step_db;
    int64_t detector_blocks;
    lfe_run_config run;
} options;

static void usage(void)
{
    fprintf(stderr,
            "usage: lfe_ref --coeffs --bl HZ --xi X [--esn0 DB | --ku K]\n"
            "       lfe_ref --report ku [--from DB --to DB --step DB]\n"
            "       lfe_ref --report jitter --bl HZ --esn0 DB --ppm P [--blocks N]\n"
            "       lfe_ref --report pullin --bl HZ --ppm P --max-step M --seeds N\n"
            "               [--no-anti-windup] [--df-max HZ] [--first-seed N]\n"
            "       lfe_ref --report lock [--bl HZ] [--ppm P] [--lock-shift SH]\n"
            "               [--from DB --to DB --step DB]\n"
            "       lfe_ref --report separation|cma ...   (CMA model)\n"
            "       lfe_ref --self-check\n"
            "common: [--lanes N] [--single] [--latency L] [--delay D] [--seed N]\n"
            "        [--rolloff B] [--span S] [--df HZ] [--linewidth HZ] [--identity]\n"
            "        [--level-shift S] [--lock-shift S] [--max-step M]\n");
    exit(2);
}

static const char *need(int argc, char **argv, int *k)
{
    if (*k + 1 >= argc)
        usage();
    return argv[++*k];
}

static double number(const char *text)
{
    char *end;
    double v = strtod(text, &end);

    if (end == text || *end != '\0') {
        fprintf(stderr, "lfe_ref: bad number '%s'\n", text);
        exit(2);
    }
    return v;
}

static void parse(int argc, char **argv, options *opt)
{
    lfe_run_config *run = &opt->run;

    memset(opt, 0, sizeof(*opt));
    lfe_run_defaults(run);
    run->channel.esn0_db = NAN;
    run->blocks = 0;
    opt->seeds = 60;
    opt->first_seed = 1;
    opt->from_db = -5.0;
    opt->to_db = 10.0;
    opt->step_db = 1.0;
    opt->detector_blocks = 1 << 16;

    for (int k = 1; k < argc; k++) {
        const char *a = argv[k];

        if (!strcmp(a, "--coeffs"))
            opt->coeffs = 1;
        else if (!strcmp(a, "--self-check"))
            opt->self_check = 1;
        else if (!strcmp(a, "--report"))
            opt->report = need(argc, argv, &k);
        else if (!strcmp(a, "--bl"))
            run->bl_hz = number(need(argc, argv, &k));
        else if (!strcmp(a, "--xi"))
            run->xi = number(need(argc, argv, &k));
        else if (!strcmp(a, "--ku"))
            run->ku = number(need(argc, argv, &k));
        else if (!strcmp(a, "--esn0"))
            run->channel.esn0_db = number(need(argc, argv, &k));
        else if (!strcmp(a, "--ppm")) {
            run->channel.ppm = number(need(argc, argv, &k));
            opt->ppm_given = 1;
        }
        else if (!strcmp(a, "--max-step"))
            run->loop.max_step = (int)number(need(argc, argv, &k));
        else if (!strcmp(a, "--no-anti-windup"))
            run->loop.anti_windup = 0;
        else if (!strcmp(a, "--seeds")) {
            opt->seeds = (int)number(need(argc, argv, &k));
            opt->seeds_given = 1;
        }
        else if (!strcmp(a, "--first-seed"))
            opt->first_seed = (int)number(need(argc, argv, &k));
        else if (!strcmp(a, "--seed"))
            run->channel.seed = (uint64_t)number(need(argc, argv, &k));
        else if (!strcmp(a, "--blocks"))
            run->blocks = (int64_t)number(need(argc, argv, &k));
        else if (!strcmp(a, "--detector-blocks"))
            opt->detector_blocks = (int64_t)number(need(argc, argv, &k));
        else if (!strcmp(a, "--lanes"))
            run->channel.lanes = (int)number(need(argc, argv, &k));
        else if (!strcmp(a, "--single"))
            run->channel.dual = 0;
        else if (!strcmp(a, "--identity"))
            run->channel.random_jones = 0;
        else if (!strcmp(a, "--latency"))
            run->channel.latency = (int)number(need(argc, argv, &k));
        else if (!strcmp(a, "--delay"))
            run->loop.internal_delay = (int)number(need(argc, argv, &k));
        else if (!strcmp(a, "--rolloff"))
            run->channel.rolloff = number(need(argc, argv, &k));
        else if (!strcmp(a, "--span"))
            run->channel.span = (int)number(need(argc, argv, &k));
        else if (!strcmp(a, "--df"))
            run->channel.freq_hz = number(need(argc, argv, &k));
        else if (!strcmp(a, "--df-max"))
            opt->df_max_hz = number(need(argc, argv, &k));
        else if (!strcmp(a, "--linewidth"))
            run->channel.linewidth_hz = number(need(argc, argv, &k));
        else if (!strcmp(a, "--level-shift"))
            run->loop.level_shift = (int)number(need(argc, argv, &k));
        else if (!strcmp(a, "--lock-shift"))
            run->loop.lock_shift = (int)number(need(argc, argv, &k));
        else if (!strcmp(a, "--from"))
            opt->from_db = number(need(argc, argv, &k));
        else if (!strcmp(a, "--to"))
            opt->to_db = number(need(argc, argv, &k));
        else if (!strcmp(a, "--step"))
            opt->step_db = number(need(argc, argv, &k));
        else {
            fprintf(stderr, "lfe_ref: unknown option '%s'\n", a);
            usage();
        }
    }
    run->loop.lanes = run->channel.lanes;
}

static void print_setup(const lfe_run_config *run)
{
    const lfe_channel_config *ch = &run->channel;

    printf("lanes: %d\n", ch->lanes);
    printf("tributaries: %s\n", ch->dual ? "dual" : "single");
    printf("pulse: raised cosine, roll-off %g, span %d symbols\n", ch->rolloff, ch->span);
    printf("sop: %s\n", ch->random_jones ? "random per seed" : "identity");
    printf("loop_delay: %d + %d blocks\n", run->loop.internal_delay, ch->latency);
    printf("max_step: %d\n", run->loop.max_step);
    printf("anti_windup: %s\n", run->loop.anti_windup ? "on" : "off");
}

static int do_coeffs(options *opt)
{
    lfe_run_config *run = &opt->run;
    lfe_coeffs c;
    const char *source = "given";
    double ku = run->ku;

    if (isnan(ku)) {
        if (isnan(run->channel.esn0_db))
            run->channel.esn0_db = 10.0;
        ku = lfe_detector_ku(&run->channel);
        source = "model";
    }
    lfe_coeffs_compute(&c, run->bl_hz, run->xi, ku);
    printf("bl_hz: %g\n", c.bl_hz);
    printf("xi: %.6f\n", c.xi);
    if (!isnan(run->channel.esn0_db) && isnan(run->ku))
        printf("esn0_db: %g\n", run->channel.esn0_db);
    printf("ku: %.6e\n", c.ku);
    printf("ku_source: %s\n", source);
    printf("blt: %.6e\n", c.blt);
    printf("wnt: %.6e\n", c.wnt);
    printf("kp_steps: %.6e\n", c.kp);
    printf("ki_steps_per_block: %.6e\n", c.ki);
    printf("KP_MANT: %d\n", c.kp_mant);
    printf("KP_EXP: %d\n", c.kp_exp);
    printf("KP: 0x%06x\n", (unsigned)c.kp_reg);
    printf("KI_MANT: %d\n", c.ki_mant);
    printf("KI_EXP: %d\n", c.ki_exp);
    printf("KI: 0x%06x\n", (unsigned)c.ki_reg);
    if (c.status) {
        printf("error: gain out of the register's range\n");
        return 1;
    }
    return 0;
}

static int report_ku(options *opt)
{
    lfe_run_config *run = &opt->run;

    print_setup(run);
    printf("ku in u per code step, su0 in u^2 per block, %lld blocks per point\n",
           (long long)opt->detector_blocks);
    printf("%8s %12s %12s %12s %10s %12s %12s\n", "esn0_db", "ku", "ku_measured",
           "su0", "u_mean", "sigma_50k", "sigma_200k");
    for (double db = opt->from_db; db <= opt->to_db + 1e-9; db += opt->step_db) {
        lfe_detector_stats s;

        run->channel.esn0_db = db;
        lfe_measure_detector(run, opt->detector_blocks, &s);
        printf("%8.2f %12.5e %12.5e %12.5e %10.2e %12.4f %12.4f\n", db, s.ku, s.ku_measured,
               s.su0, s.u_mean,
               sqrt(2.0 * 50e3 / LFE_BLOCK_RATE * s.su0) / s.ku,
               sqrt(2.0 * 200e3 / LFE_BLOCK_RATE * s.su0) / s.ku);
    }
    printf("sigma in code steps rms, from 2 BL Tb S_u(0) / K_u^2\n");
    return 0;
}

static int report_jitter(options *opt)
{
    lfe_run_config *run = &opt->run;
    lfe_jitter_result r;
    double sample_theory;

    if (isnan(run->channel.esn0_db))
        run->channel.esn0_db = 10.0;
    if (run->blocks <= 0)
        run->blocks = 1 << 19;
    if (opt->seeds_given)
        run->seeds = opt->seeds;
    else
        run->seeds = 32;
    if (run->seeds > 64)
        run->seeds = 64;
    if (lfe_run_gains(run))
        printf("warning: a gain has no register code\n");
    print_setup(run);
    printf("bl_hz: %g\n", run->bl_hz);
    printf("esn0_db: %g\n", run->channel.esn0_db);
    printf("ppm: %g\n", run->channel.ppm);
    printf("seeds: %d, static phase uniform within one step\n", run->seeds);
    printf("kp: %.5e\n", run->loop.kp);
    printf("ki: %.5e\n", run->loop.ki);

    lfe_run_jitter(run, &r);
    sample_theory = r.theory + r.code_term;
    printf("warmup_blocks: %lld\n", (long long)r.warmup);
    printf("blocks: %lld\n", (long long)r.blocks);
    printf("ku: %.5e\n", r.detector.ku);
    printf("ku_measured: %.5e\n", r.detector.ku_measured);
    printf("su0: %.5e\n", r.detector.su0);
    printf("phi_rms_steps: %.4f\n", r.phi_rms);
    printf("phi_mean_steps: %.4f\n", r.phi_mean);
    printf("phi_theory_steps: %.4f\n", sqrt(r.theory));
    printf("phi_ratio_db: %+.2f\n", 10.0 * log10(r.phi_rms * r.phi_rms / r.theory));
    printf("phi_spread_db: %.2f\n", r.spread_db);
    printf("sample_rms_steps: %.4f\n", r.sample_rms);
    printf("sample_mean_steps: %.4f\n", r.sample_mean);
    printf("code_term_steps2: %.4f\n", r.code_term);
    printf("sample_theory_steps: %.4f\n", sqrt(sample_theory));
    printf("sample_ratio_db: %+.2f\n",
           10.0 * log10(r.sample_rms * r.sample_rms / sample_theory));
    printf("slips: %d\n", r.slips);
    return 0;
}

static int compare_int64(const void *a, const void *b)
{
    int64_t x = *(const int64_t *)a, y = *(const int64_t *)b;

    return (x > y) - (x < y);
}

static int report_pullin(options *opt)
{
    lfe_run_config *run = &opt->run;
    int64_t *times = (int64_t *)calloc((size_t)opt->seeds, sizeof(int64_t));
    int locked = 0, misses = 0;
    int64_t worst = 0;
    double worst_backlog = 0.0;
    lcr_rng rng;

    if (isnan(run->channel.esn0_db))
        run->channel.esn0_db = 10.0;
    if (run->blocks <= 0)
        run->blocks = 1 << 14;
    if (lfe_run_gains(run))
        printf("warning: a gain has no register code\n");
    print_setup(run);
    printf("bl_hz: %g\n", run->bl_hz);
    printf("esn0_db: %g\n", run->channel.esn0_db);
    printf("ppm: %g\n", run->channel.ppm);
    printf("carrier: %s %g Hz\n", opt->df_max_hz > 0.0 ? "uniform within +-" : "fixed",
           opt->df_max_hz > 0.0 ? opt->df_max_hz : run->channel.freq_hz);
    printf("limit_blocks: %lld\n", (long long)run->blocks);
    printf("lock: beat sampling error within %g steps for %d blocks, from its first block\n",
           LFE_LOCK_WINDOW_STEPS, LFE_LOCK_HOLD_BLOCKS);
    printf("%6s %8s %10s %10s %10s %10s\n", "seed", "start", "df_mhz", "lock", "nu", "backlog");

    for (int s = 0; s < opt->seeds; s++) {
        lfe_run_config one = *run;
        lfe_pullin_result r;

        one.channel.seed = (uint64_t)(opt->first_seed + s);
        if (opt->df_max_hz > 0.0) {
            lcr_rng_seed(&rng, one.channel.seed * 11 + 3);
            one.channel.freq_hz = opt->df_max_hz * (2.0 * lcr_rng_uniform(&rng) - 1.0);
        }
        lfe_run_pullin(&one, &r);
        if (r.lock_block >= 0) {
            printf("%6llu %8.4f %10.1f %10lld %10.4f %10.0f\n",
                   (unsigned long long)one.channel.seed, r.start_symbols,
                   one.channel.freq_hz / 1e6, (long long)r.lock_block, r.final_nu,
                   r.worst_backlog);
            times[locked++] = r.lock_block;
            if (r.lock_block > worst)
                worst = r.lock_block;
        } else {
            printf("%6llu %8.4f %10.1f %10s %10.4f %10.0f\n",
                   (unsigned long long)one.channel.seed, r.start_symbols,
                   one.channel.freq_hz / 1e6, "miss", r.final_nu, r.worst_backlog);
            misses++;
        }
        if (r.worst_backlog > worst_backlog)
            worst_backlog = r.worst_backlog;
    }

    qsort(times, (size_t)locked, sizeof(int64_t), compare_int64);
    printf("code_rate_steps_per_clock: %.4f\n",
           256.0 * run->channel.lanes * 1e-6 * run->channel.ppm);
    printf("locked: %d of %d\n", locked, opt->seeds);
    printf("misses: %d\n", misses);
    if (locked > 0) {
        printf("median_blocks: %lld\n", (long long)times[locked / 2]);
        printf("worst_blocks: %lld\n", (long long)worst);
    }
    printf("worst_backlog_steps: %.0f\n", worst_backlog);
    free(times);
    return misses != 0;
}

static int report_lock(options *opt)
{
    lfe_run_config *run = &opt->run;

    if (run->blocks <= 0)
        run->blocks = 1 << 14;

    /* at 0 ppm the held clock stays on time and would read as locked */
    if (!opt->ppm_given)
        run->channel.ppm = 100.0;
    print_setup(run);
    printf("statistic: (on - mid) / (on + mid), averages weighted 2^-%d per block\n",
           run->loop.lock_shift);
    printf("locked: loop at BL %g Hz, %g ppm; free: code held, %g ppm;"
           " odd: odd samples on time\n", run->bl_hz, run->channel.ppm, run->channel.ppm);
    printf("%8s %12s %12s %12s %12s %12s\n", "esn0_db", "locked_mean", "locked_min",
           "free_mean", "free_max", "odd_mean");
    for (double db = opt->from_db; db <= opt->to_db + 1e-9; db += opt->step_db) {
        lfe_lock_result r;

        run->channel.esn0_db = db;
        lfe_run_lock(run, &r);
        printf("%8.2f %12.4f %12.4f %12.4f %12.4f %12.4f\n", db, r.locked_mean,
               r.locked_min, r.free_mean, r.free_max, r.odd_mean);
    }
    return 0;
}

/* Self-check */
static int passed, failed;

static void check(int ok, const char *name, const char *format, ...)
    __attribute__((format(printf, 3, 4)));

static void check(int ok, const char *name, const char *format, ...)
{
    va_list args;

    printf("%s: %s (", ok ? "PASS" : "FAIL", name);
    va_start(args, format);
    vprintf(format, args);
    va_end(args);
    printf(")\n");
    fflush(stdout);
    if (ok)
        passed++;
    else
        failed++;
}

static double unitary_error(lfe_complex j[2][2])
{
    double worst = 0.0;

    /* J^H J against the identity */
    for (int r = 0; r < 2; r++)
        for (int c = 0; c < 2; c++) {
            double re = 0.0, im = 0.0;

            for (int k = 0; k < 2; k++) {
                re += j[k][r].re * j[k][c].re + j[k][r].im * j[k][c].im;
                im += j[k][r].re * j[k][c].im - j[k][r].im * j[k][c].re;
            }
            re -= r == c;
            worst = fmax(worst, hypot(re, im));
        }
    return worst;
}

static void check_jones(void)
{
    lfe_channel_config cfg;
    lfe_channel *ch;
    lfe_complex j[2][2];
    double worst = 0.0, mean_00 = 0.0, entry_error = 0.0;
    const double r = sqrt(0.5);
    int draws = 2000;

    lfe_channel_defaults(&cfg);
    cfg.random_jones = 1;
    cfg.sop_rate_rad_s = 10e3;
    cfg.sop_axis[0] = 0.3;
    cfg.sop_axis[1] = -0.5;
    cfg.sop_axis[2] = 0.8;
    for (int s = 0; s < draws; s++) {
        cfg.seed = (uint64_t)s + 1;
        ch = lfe_channel_new(&cfg);
        lfe_channel_jones(ch, 1e6 * s, j);
        worst = fmax(worst, unitary_error(j));
        lfe_channel_free(ch);

        cfg.sop_rate_rad_s = 0.0;
        ch = lfe_channel_new(&cfg);
        lfe_channel_jones(ch, 0.0, j);
        mean_00 += j[0][0].re * j[0][0].re + j[0][0].im * j[0][0].im;
        lfe_channel_free(ch);
        cfg.sop_rate_rad_s = 10e3;
    }

    /* a Haar draw has E|j00|^2 = 1/2 with standard deviation 0.29 per draw */
    mean_00 /= draws;

    lfe_channel_defaults(&cfg);
    cfg.jones[0][0].re = r;
    cfg.jones[0][0].im = 0.0;
    cfg.jones[0][1].re = 0.0;
    cfg.jones[0][1].im = r;
    cfg.jones[1][0].re = 0.0;
    cfg.jones[1][0].im = r;
    cfg.jones[1][1].re = r;
    cfg.jones[1][1].im = 0.0;
    ch = lfe_channel_new(&cfg);
    lfe_channel_jones(ch, 12345.0, j);
    entry_error = hypot(j[0][1].re, j[0][1].im - r) + hypot(j[1][1].re - r, j[1][1].im);
    check(worst < 1e-12 && fabs(mean_00 - 0.5) < 0.03 && entry_error < 1e-15
          && unitary_error(j) < 1e-15,
          "Jones matrix unitary, Haar and explicit",
          "worst |J^H J - I| %.1e over %d turning draws, E|j00|^2 %.3f, [[1, j], [j, 1]] error %.1e",
          worst, draws, mean_00, entry_error);
    lfe_channel_free(ch);
}

/*
 * The turning SOP: after a quarter turn in Stokes space about s3 the
 * identity becomes a 45 degree real rotation of the field.
 */
static void check_sop_rate(void)
{
    lfe_channel_config cfg;
    lfe_channel *ch;
    lfe_complex j[2][2];
    double rate = 1e6, quarter, error;

    lfe_channel_defaults(&cfg);
    cfg.sop_rate_rad_s = rate;
    ch = lfe_channel_new(&cfg);
    quarter = 0.5 * 3.141592653589793 / rate * lfe_channel_symbol_rate(cfg.lanes);
    lfe_channel_jones(ch, quarter, j);
    error = fabs(j[0][0].re - sqrt(0.5)) + fabs(j[1][0].re - sqrt(0.5))
          + fabs(j[0][1].re + sqrt(0.5)) + fabs(j[0][0].im) + fabs(j[1][0].im);
    check(error < 1e-9, "SOP turns at the set rate", "quarter turn error %.1e", error);
    lfe_channel_free(ch);
}

static double beat_time(const lfe_beat *beat)
{
    return beat->time[0];
}

/*
 * One code step presented at clock 20 must leave beats up to 19 + L alone
 * and move beat 20 + L and later one step earlier than the free run.
 */
static void check_latency(int latency)
{
    lfe_channel_config cfg;
    lfe_channel *moved, *still;
    double before = 0.0, at = 0.0;
    char name[64];

    lfe_channel_defaults(&cfg);
    cfg.noise = 0;
    cfg.ppm = 37.0;
    cfg.latency = latency;
    moved = lfe_channel_new(&cfg);
    still = lfe_channel_new(&cfg);
    for (int n = 0; n < 40; n++) {
        double a = beat_time(lfe_channel_clock(moved, n >= 20 ? 5 : 0));
        double b = beat_time(lfe_channel_clock(still, 0));

        if (n == 19 + latency)
            before = (b - a) * LFE_CH_STEPS_PER_SYMBOL;
        if (n == 20 + latency)
            at = (b - a) * LFE_CH_STEPS_PER_SYMBOL;
    }
    snprintf(name, sizeof(name), "synthesizer applies a code after L = %d clocks", latency);
    check(fabs(before) < 1e-9 && fabs(at - 5.0) < 1e-6, name,
          "move at clock %d: %.6f steps, at %d: %.6f steps earlier",
          19 + latency, before, 20 + latency, at);
    lfe_channel_free(moved);
    lfe_channel_free(still);
}

static void check_wrap(void)
{
    static const int codes[] = { 125, 126, 127, 0, 1, 2, 1, 0, 127 };
    static const int expected[] = { -3, -2, -1, 0, 1, 2, 1, 0, -1 };
    lfe_channel_config cfg;
    lfe_channel *ch, *still;
    double worst = 0.0, base;
    int n_codes = 9;

    lfe_channel_defaults(&cfg);
    cfg.noise = 0;
    cfg.latency = 2;
    ch = lfe_channel_new(&cfg);
    still = lfe_channel_new(&cfg);

    /* reach 0 from 125 via a -3 move first, so the code total is known */
    for (int n = 0; n < n_codes + 2; n++) {
        const lfe_beat *a = lfe_channel_clock(ch, n < n_codes ? codes[n] : codes[n_codes - 1]);
        const lfe_beat *b = lfe_channel_clock(still, 0);

        if (n >= 2) {
            base = (b->time[0] - a->time[0]) * LFE_CH_STEPS_PER_SYMBOL;
            worst = fmax(worst, fabs(base - expected[n - 2]));
        }
    }
    check(worst < 1e-6, "code wrap 127 to 0 moves one step",
          "worst deviation %.2e steps over 125 .. 2 .. 127", worst);
    lfe_channel_free(ch);
    lfe_channel_free(still);
}

static void check_channel(void)
{
    lfe_channel_config cfg;
    lfe_channel *a, *b, *skewed;
    int same = 1, differential = 1, skew_ok = 1, blocks = 400;
    double on_time = 0.0, noise = 0.0, sigma;
    int previous[2] = { 0, 0 }, have = 0;
    int64_t last_symbol = 0;
    int8_t last_xq[8] = { 0 }, last_yi[8] = { 0 };

    lfe_channel_defaults(&cfg);
    cfg.esn0_db = 3.0;
    cfg.seed = 9;
    cfg.random_jones = 1;
    a = lfe_channel_new(&cfg);
    b = lfe_channel_new(&cfg);
    cfg.skew[LFE_XQ] = 7;
    cfg.skew[LFE_YI] = 3;
    cfg.dc_lsb[LFE_YQ] = 5.0;
    skewed = lfe_channel_new(&cfg);
    sigma = lfe_channel_noise_sigma(a);

    for (int n = 0; n < blocks; n++) {
        const lfe_beat *x = lfe_channel_clock(a, 0);
        const lfe_beat *y = lfe_channel_clock(b, 0);
        const lfe_beat *z = lfe_channel_clock(skewed, 0);

        for (int j = 0; j < x->samples; j++) {
            int from7 = j - 7, from3 = j - 3;
            int8_t want_xq = from7 >= 0 ? x->code[LFE_XQ][from7] : last_xq[8 + from7];
            int8_t want_yi = from3 >= 0 ? x->code[LFE_YI][from3] : last_yi[8 + from3];
            double level = lfe_channel_scale(skewed) * x->x[LFE_YQ][j] + 5.0;
            int want_yq = (int)lround(level > 127.0 ? 127.0 : level < -128.0 ? -128.0 : level);
            same &= x->code[LFE_XI][j] == y->code[LFE_XI][j]
                 && x->x[LFE_YQ][j] == y->x[LFE_YQ][j];
            if (n > 0)
                skew_ok &= z->code[LFE_XQ][j] == want_xq && z->code[LFE_YI][j] == want_yi;
            skew_ok &= z->code[LFE_YQ][j] == want_yq;
            skew_ok &= z->code[LFE_XI][j] == x->code[LFE_XI][j];
        }
        for (int k = 0; k < 8; k++) {
            last_xq[k] = x->code[LFE_XQ][x->samples - 8 + k];
            last_yi[k] = x->code[LFE_YI][x->samples - 8 + k];
        }
    }

    /* differential data, and the on-time noise against the noise-free channel */
    for (int64_t s = 0; s < 1000; s++) {
        for (int t = 0; t < 2; t++) {
            int d = lfe_channel_symbol(a, t, s);
            int bit = lfe_channel_bit(a, t, s);

            if (have)
                differential &= d == previous[t] * (1 - 2 * bit);
            previous[t] = d;
        }
        have = 1;
        last_symbol = s;
    }
    lfe_channel_free(a);
    lfe_channel_free(b);
    lfe_channel_free(skewed);

    cfg.skew[LFE_XQ] = 0;
    cfg.skew[LFE_YI] = 0;
    cfg.dc_lsb[LFE_YQ] = 0.0;
    a = lfe_channel_new(&cfg);
    cfg.noise = 0;
    b = lfe_channel_new(&cfg);
    for (int n = 0; n < blocks; n++) {
        const lfe_beat *x = lfe_channel_clock(a, 0);
        const lfe_beat *y = lfe_channel_clock(b, 0);

        for (int conv = 0; conv < 4; conv++)
            for (int j = 0; j < x->samples; j += 2) {
                double d = x->x[conv][j] - y->x[conv][j];

                noise += d * d;
                on_time += y->x[conv][j] * y->x[conv][j];
            }
    }
    noise /= 4.0 * 32 * blocks;
    on_time /= 32.0 * blocks;

    /* PDM: two unit tributaries on time; Es/N0 = 1 / (2 sigma^2) per tributary */
    check(same && differential && skew_ok, "channel repeatable, differential, skew and DC",
          "seed 9, symbols to %lld", (long long)last_symbol);
    check(fabs(sqrt(noise) - sigma) < 0.01 * sigma && fabs(on_time - 2.0) < 0.01
          && fabs(10.0 * log10(1.0 / (2.0 * noise)) - 3.0) < 0.1,
          "channel Es/N0 and on-time signal power",
          "sigma %.4f (%.4f), on-time power %.4f, Es/N0 %.2f dB", sqrt(noise), sigma,
          on_time, 10.0 * log10(1.0 / (2.0 * noise)));
    lfe_channel_free(a);
    lfe_channel_free(b);
}

/*
 * A 20 dB fade with 10-clock edges from clock 50, held 30 clocks, and three
 * missing beats from clock 70. The noise-free on-time power must follow
 * the fade gain, and the missing beats must still advance the sampling.
 */
static void check_events(void)
{
    lfe_channel_config cfg;
    lfe_channel *ch, *plain;
    double worst = 0.0, deepest = 0.0;
    int invalid = 0, wrong_valid = 0, time_ok = 1;

    lfe_channel_defaults(&cfg);
    cfg.noise = 0;
    cfg.ppm = 50.0;
    ch = lfe_channel_new(&cfg);
    plain = lfe_channel_new(&cfg);
    lfe_channel_add_fade(ch, 50, 20.0, 10, 30);
    lfe_channel_add_missing(ch, 70, 3);

    for (int n = 0; n < 120; n++) {
        const lfe_beat *a = lfe_channel_clock(ch, 0);
        const lfe_beat *b = lfe_channel_clock(plain, 0);
        double gain = pow(10.0, a->fade_db / 20.0);
        int missing = n >= 70 && n < 73;

        for (int j = 0; j < a->samples; j++)
            for (int conv = 0; conv < 4; conv++)
                worst = fmax(worst, fabs(a->x[conv][j] - gain * b->x[conv][j]));
        time_ok &= a->time[0] == b->time[0];
        deepest = fmin(deepest, a->fade_db);
        invalid += !a->valid;
        wrong_valid += a->valid == missing;
    }
    check(worst < 1e-12 && fabs(deepest + 20.0) < 1e-12 && invalid == 3 && !wrong_valid
          && time_ok, "fade and missing beats",
          "deepest %.1f dB, gain error %.1e, %d beats missing", deepest, worst, invalid);
    lfe_channel_free(ch);
    lfe_channel_free(plain);
}

/*
 * By hand at BL 400 kHz, xi 0.7071, K_u 0.02: wn = 2 BL / (xi + 1 / (4 xi))
 * = 754,247 rad/s, wnT = 7.8568e-3 at 96 MHz, Kp = 2 xi wnT / K_u and
 * Ki = wnT^2 / K_u.
 */
static void check_coeffs(void)
{
    lfe_coeffs c;
    const double kp_hand = 0.55555, ki_hand = 3.0864e-3;
    double blt = 400e3 / 96e6;
    int ok;

    lfe_coeffs_compute(&c, 400e3, 0.7071, 0.02);
    ok = fabs(c.kp / kp_hand - 1.0) < 2e-4 && fabs(c.ki / ki_hand - 1.0) < 2e-4
      && fabs((c.kp * c.ku + c.ki / c.kp) / 4.0 - blt) < 1e-12;
    check(ok, "Kp and Ki against the hand values", "Kp %.5f (%.4f), Ki %.5e (%.4e)",
          c.kp, kp_hand, c.ki, ki_hand);

    /* 0.55555 * 2^12 = 2275.5 and 3.0864e-3 * 2^20 = 3236.3 */
    check(c.kp_mant == 2276 && c.kp_exp == 12 && c.ki_mant == 3236 && c.ki_exp == 20
          && c.kp_reg == (2276u | (12u << 16)) && c.ki_reg == (3236u | (20u << 16)),
          "gain register codes", "KP %d * 2^-%d, KI %d * 2^-%d", c.kp_mant, c.kp_exp,
          c.ki_mant, c.ki_exp);
}

static void check_ku(void)
{
    lfe_run_config run;
    lfe_detector_stats s;
    double dbs[2] = { 10.0, 0.0 };

    for (int k = 0; k < 2; k++) {
        char name[64];

        lfe_run_defaults(&run);
        run.channel.esn0_db = dbs[k];
        run.channel.seed = 3;
        lfe_measure_detector(&run, 1 << 14, &s);
        snprintf(name, sizeof(name), "K_u at %g dB, analytic against measured", dbs[k]);
        check(fabs(s.ku_measured / s.ku - 1.0) < 0.04 && s.su0 > 0.0, name,
              "%.5e against %.5e, S_u(0) %.3e", s.ku, s.ku_measured, s.su0);
    }
}

static void check_lock_statistic(void)
{
    lfe_run_config run;
    lfe_lock_result r;

    lfe_run_defaults(&run);
    run.channel.esn0_db = 0.0;
    run.channel.ppm = 100.0;
    run.bl_hz = 50e3;
    run.blocks = 4096;
    run.warmup = 4096;
    lfe_run_lock(&run, &r);
    check(r.locked_min > 0.0 && r.odd_mean < 0.0 && fabs(r.free_mean) < 0.5 * r.locked_mean,
          "lock statistic sign at 0 dB", "locked %.4f (min %.4f), free %.4f, odd %.4f",
          r.locked_mean, r.locked_min, r.free_mean, r.odd_mean);
}

static void check_pullin(void)
{
    lfe_run_config run;
    int64_t worst = 0;
    int misses = 0, seeds = 4;

    for (int s = 0; s < seeds; s++) {
        lfe_pullin_result r;

        lfe_run_defaults(&run);
        run.bl_hz = 400e3;
        run.channel.esn0_db = 10.0;
        run.channel.ppm = s & 1 ? -100.0 : 100.0;
        run.loop.max_step = 2;
        run.channel.seed = (uint64_t)s + 1;
        lfe_run_pullin(&run, &r);
        if (r.lock_block < 0)
            misses++;
        else if (r.lock_block > worst)
            worst = r.lock_block;
    }
    check(misses == 0 && worst < (1 << 14), "pull-in at 400 kHz, +-100 ppm, MAX_STEP 2",
          "%d seeds, %d misses, worst %lld blocks", seeds, misses, (long long)worst);
}

static void check_cma(void)
{
#ifdef LFE_HAVE_CMA
    int status = lfe_cma_self_check();

    check(status == 0, "CMA model self-check", "returned %d", status);
#else
    check(0, "CMA model self-check", "CMA model not linked");
#endif
}

static int self_check(void)
{
    check_jones();
    check_sop_rate();
    check_latency(2);
    check_latency(8);
    check_wrap();
    check_channel();
    check_events();
    check_coeffs();
    check_ku();
    check_lock_statistic();
    check_pullin();
    check_cma();
    printf("%d passed, %d failed\n", passed, failed);
    return failed != 0;
}

int main(int argc, char **argv)
{
    options opt;

    for (int k = 1; k + 1 < argc; k++)
        if (!strcmp(argv[k], "--report")
            && (!strcmp(argv[k + 1], "separation") || !strcmp(argv[k + 1], "cma"))) {
#ifdef LFE_HAVE_CMA
            return lfe_cma_report(argc, argv);
#else
            fprintf(stderr, "lfe_ref: the CMA model is not linked\n");
            return 2;
#endif
        }

    parse(argc, argv, &opt);
    if (opt.self_check)
        return self_check();
    if (opt.coeffs)
        return do_coeffs(&opt);
    if (!opt.report)
        usage();
    if (!strcmp(opt.report, "ku"))
        return report_ku(&opt);
    if (!strcmp(opt.report, "jitter"))
        return report_jitter(&opt);
    if (!strcmp(opt.report, "pullin"))
        return report_pullin(&opt);
    if (!strcmp(opt.report, "lock"))
        return report_lock(&opt);
    usage();
    return 2;
}
