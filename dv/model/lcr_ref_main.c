/* lcr_ref: coefficients and double-precision loop figures */
#include <math.h>
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "lcr_channel.h"
#include "lcr_coeffs.h"
#include "lcr_double.h"
#include "lcr_rng.h"

#define TWO_PI 6.283185307179586

typedef struct {
    int coeffs;
    int pll_only;
    int self_check;
    const char *report;
    double kd;
    double from_db;
    double to_db;
    double step_db;
    lcr_run_config run;
} options;

static void usage(void)
{
    fprintf(stderr,
            "usage: lcr_ref --coeffs --blt B --xi X [--kd K | --esn0 DB --det tanh|linear]\n"
            "       lcr_ref --pll-only --blt B --df HZ --esn0 DB\n"
            "               --report pullin|variance|critical|drive\n"
            "               [--model serial|block] [--loop-delay L] [--lanes N]\n"
            "               [--comp none|full|expected|integrator] [--det tanh|linear]\n"
            "               [--kd-esn0 DB] [--nsym N] [--seed N] [--linewidth HZ]\n"
            "               [--from DB --to DB --step DB] [--match-bw] [--trace BLOCKS]\n"
            "       lcr_ref --self-check\n");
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
        fprintf(stderr, "lcr_ref: bad number '%s'\n", text);
        exit(2);
    }
    return v;
}

static void parse(int argc, char **argv, options *opt)
{
    memset(opt, 0, sizeof(*opt));
    lcr_run_defaults(&opt->run);
    opt->kd = NAN;
    opt->run.esn0_db = NAN;
    opt->from_db = -2.0;
    opt->to_db = -16.0;
    opt->step_db = 0.5;

    for (int k = 1; k < argc; k++) {
        const char *a = argv[k];

        if (!strcmp(a, "--coeffs"))
            opt->coeffs = 1;
        else if (!strcmp(a, "--pll-only"))
            opt->pll_only = 1;
        else if (!strcmp(a, "--self-check"))
            opt->self_check = 1;
        else if (!strcmp(a, "--report"))
            opt->report = need(argc, argv, &k);
        else if (!strcmp(a, "--blt"))
            opt->run.blt = number(need(argc, argv, &k));
        else if (!strcmp(a, "--xi"))
            opt->run.xi = number(need(argc, argv, &k));
        else if (!strcmp(a, "--kd"))
            opt->kd = number(need(argc, argv, &k));
        else if (!strcmp(a, "--esn0"))
            opt->run.esn0_db = number(need(argc, argv, &k));
        else if (!strcmp(a, "--kd-esn0"))
            opt->run.gain_esn0_db = number(need(argc, argv, &k));
        else if (!strcmp(a, "--df"))
            opt->run.df_hz = number(need(argc, argv, &k));
        else if (!strcmp(a, "--linewidth"))
            opt->run.linewidth_hz = number(need(argc, argv, &k));
        else if (!strcmp(a, "--seed"))
            opt->run.seed = (uint64_t)number(need(argc, argv, &k));
        else if (!strcmp(a, "--nsym"))
            opt->run.nsym = (int64_t)number(need(argc, argv, &k));
        else if (!strcmp(a, "--lanes"))
            opt->run.lanes = (int)number(need(argc, argv, &k));
        else if (!strcmp(a, "--loop-delay"))
            opt->run.loop_delay = (int)number(need(argc, argv, &k));
        else if (!strcmp(a, "--match-bw"))
            opt->run.match_bandwidth = 1;
        else if (!strcmp(a, "--trace"))
            opt->run.trace_blocks = (int64_t)number(need(argc, argv, &k));
        else if (!strcmp(a, "--from"))
            opt->from_db = number(need(argc, argv, &k));
        else if (!strcmp(a, "--to"))
            opt->to_db = number(need(argc, argv, &k));
        else if (!strcmp(a, "--step"))
            opt->step_db = number(need(argc, argv, &k));
        else if (!strcmp(a, "--model")) {
            const char *m = need(argc, argv, &k);

            if (!strcmp(m, "serial"))
                opt->run.serial = 1;
            else if (!strcmp(m, "block"))
                opt->run.serial = 0;
            else
                usage();
        } else if (!strcmp(a, "--det")) {
            const char *d = need(argc, argv, &k);

            if (!strcmp(d, "tanh"))
                opt->run.detector = LCR_DET_TANH;
            else if (!strcmp(d, "linear"))
                opt->run.detector = LCR_DET_LINEAR;
            else
                usage();
        } else if (!strcmp(a, "--comp")) {
            const char *c = need(argc, argv, &k);

            if (!strcmp(c, "none"))
                opt->run.comp = LCR_COMP_NONE;
            else if (!strcmp(c, "full") || !strcmp(c, "measured"))
                opt->run.comp = LCR_COMP_MEASURED;
            else if (!strcmp(c, "expected"))
                opt->run.comp = LCR_COMP_EXPECTED;
            else if (!strcmp(c, "integrator"))
                opt->run.comp = LCR_COMP_INTEGRATOR;
            else
                usage();
        } else {
            fprintf(stderr, "lcr_ref: unknown option '%s'\n", a);
            usage();
        }
    }
}

static const char *comp_name(int comp)
{
    static const char *names[] = { "none", "full", "expected", "integrator" };

    return names[comp];
}

static void print_run(const lcr_run_config *run)
{
    printf("model: %s\n", run->serial ? "serial" : "block");
    if (!run->serial) {
        printf("lanes: %d\n", run->lanes);
        printf("loop_delay: %d\n", run->loop_delay);
        printf("comp: %s\n", comp_name(run->comp));
    }
    printf("detector: %s\n", run->detector == LCR_DET_LINEAR ? "linear" : "tanh");
    printf("blt: %g\n", run->blt);
    printf("esn0_db: %g\n", run->esn0_db);
    printf("gain_esn0_db: %g\n",
           isnan(run->gain_esn0_db) ? run->esn0_db : run->gain_esn0_db);
    printf("seed: %llu\n", (unsigned long long)run->seed);
    printf("blt_linear: %.6g\n", lcr_loop_bandwidth(run, 1.0));
    if (run->match_bandwidth)
        printf("wnt_scale: %.4f\n", lcr_bandwidth_scale(run));
}

static int do_coeffs(const options *opt)
{
    lcr_coeffs c;
    double kd = opt->kd, factor = 1.0;
    const char *source = "given";

    if (isnan(kd)) {
        if (isnan(opt->run.esn0_db)) {
            kd = 1.0;
            source = "default";
        } else {
            kd = lcr_detector_kd(opt->run.detector, opt->run.esn0_db);
            factor = lcr_comp_factor(opt->run.detector, opt->run.esn0_db);
            source = opt->run.detector == LCR_DET_LINEAR ? "linear" : "tanh";
        }
    }

    lcr_coeffs_compute(&c, opt->run.blt, opt->run.xi, kd, factor);
    printf("blt: %g\n", c.blt);
    printf("xi: %.6f\n", c.xi);
    printf("kd: %.6f\n", c.kd);
    printf("kd_source: %s\n", source);
    printf("wnt: %.6e\n", c.wnt);
    printf("k1: %.6e\n", c.k1);
    printf("k2: %.6e\n", c.k2);
    printf("kp_cycles: %.6e\n", c.kp);
    printf("ki_cycles: %.6e\n", c.ki);
    printf("kp_value: %.3f\n", c.kp_value);
    printf("ki_value: %.3f\n", c.ki_value);
    printf("KP_M: %d\n", c.kp_m);
    printf("KP_E: %d\n", c.kp_e);
    printf("KI_M: %d\n", c.ki_m);
    printf("KI_E: %d\n", c.ki_e);
    printf("comp_factor: %.6f\n", c.comp_factor);
    printf("COMP_M: %d\n", c.comp_m);
    if (c.status) {
        printf("error: register code out of range\n");
        return 1;
    }
    return 0;
}

static int do_pll(options *opt)
{
    lcr_run_config *run = &opt->run;

    if (isnan(run->esn0_db))
        run->esn0_db = 10.0;
    if (!opt->report)
        usage();

    print_run(run);

    if (!strcmp(opt->report, "pullin")) {
        lcr_pullin_result r;

        lcr_run_pullin(run, &r);
        printf("df_hz: %g\n", run->df_hz);
        printf("tolerance_hz: %.1f\n", r.tolerance_hz);
        printf("run_s: %.6e\n", r.run_s);
        printf("pullin_theory_s: %.6e\n", r.tp_theory_s);
        if (r.tp_measured_s < 0.0) {
            printf("pullin_measured_s: none\n");
            printf("pullin_ratio: none\n");
        } else {
            printf("pullin_measured_s: %.6e\n", r.tp_measured_s);
            printf("pullin_ratio: %.3f\n", r.tp_measured_s / r.tp_theory_s);
        }
        printf("final_freq_error_hz: %.1f\n", r.final_error_hz);
        printf("pullout_rad_s: %.6e\n", r.pullout_rad_s);
        printf("pullout_hz: %.6e\n", r.pullout_hz);
        return r.tp_measured_s < 0.0;
    }

    if (!strcmp(opt->report, "variance")) {
        lcr_variance_result r;

        lcr_run_variance(run, &r);
        printf("nsym: %lld\n", (long long)run->nsym);
        printf("variance_rad2: %.6e\n", r.measured);
        printf("variance_theory_rad2: %.6e\n", r.theory);
        printf("variance_diff_db: %.3f\n", r.diff_db);
        printf("variance_bound_db: %.3f\n", r.bound_db);
        printf("slips: %d\n", r.slips);
        return 0;
    }

    if (!strcmp(opt->report, "critical")) {
        lcr_critical_result r;

        printf("nsym: %lld\n", (long long)run->nsym);
        lcr_run_critical(run, opt->from_db, opt->to_db, opt->step_db, &r);
        if (isnan(r.critical_db))
            printf("critical_esn0_db: none\n");
        else
            printf("critical_esn0_db: %.2f\n", r.critical_db);
        printf("last_held_esn0_db: %.2f\n", r.last_held_db);
        return 0;
    }

    if (!strcmp(opt->report, "drive")) {
        printf("df_hz: %g\n", run->df_hz);
        printf("drive_hz_per_s: %.6e\n", lcr_run_drive(run));
        return 0;
    }

    usage();
    return 2;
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

static double round_sig(double x, int digits)
{
    double scale = pow(10.0, digits - 1 - floor(log10(fabs(x))));

    return nearbyint(x * scale) / scale;
}

/* slope of E[Q tanh(I)] by common-noise central difference, for comparison */
static double monte_carlo_kd(double esn0_db, int64_t samples)
{
    double rho = pow(10.0, esn0_db / 10.0);
    double a = sqrt(rho / (1.0 + rho)), sigma = sqrt(0.5 / (1.0 + rho));
    double h = 0.02, sum = 0.0;
    lcr_rng rng;

    lcr_rng_seed(&rng, 12345);
    for (int64_t k = 0; k < samples; k++) {
        double ni = sigma * lcr_rng_gauss(&rng);
        double nq = sigma * lcr_rng_gauss(&rng);
        double plus = (a * sin(h) + nq) * tanh(a * cos(h) + ni);
        double minus = (a * sin(-h) + nq) * tanh(a * cos(-h) + ni);

        sum += plus - minus;
    }
    return sum / samples / (2.0 * h);
}

static void check_coeffs(void)
{
    lcr_coeffs c;
    double kp_expected, ki_expected;

    lcr_coeffs_compute(&c, 0.0005, 1.0 / sqrt(2.0), 1.0, 1.0);
    check(round_sig(c.k1, 2) == 1.3e-3 && round_sig(c.k2, 2) == 6.7e-4,
          "Table I K1 and K2", "K1 %.4e K2 %.4e", c.k1, c.k2);
    check(fabs((c.kd * c.k1 + c.k2) / 4.0 - 0.0005) < 1e-12,
          "BLT identity (10)", "(Kd K1 + K2) / 4 = %.9f", (c.kd * c.k1 + c.k2) / 4.0);

    /* codes against a separate evaluation of the formats */
    kp_expected = 1.3333333333333333e-3 / TWO_PI * 16777216.0;
    ki_expected = 1.3333333333333333e-3 * 6.6666666666666667e-4 / TWO_PI * 1099511627776.0;
    check(c.kp_m >= 2048 && c.kp_m <= 4095
          && fabs(lcr_float_value(c.kp_m, c.kp_e) - kp_expected) <= ldexp(1.0, c.kp_e - 13),
          "KP code", "KP_M %d KP_E %d value %.2f", c.kp_m, c.kp_e, kp_expected);
    check(c.ki_m >= 2048 && c.ki_m <= 4095
          && fabs(lcr_float_value(c.ki_m, c.ki_e) - ki_expected) <= ldexp(1.0, c.ki_e - 13),
          "KI code", "KI_M %d KI_E %d value %.1f", c.ki_m, c.ki_e, ki_expected);
    check(lcr_comp_code(1.0) == 201, "COMP_M linear", "%d", lcr_comp_code(1.0));
}

static void check_kd(void)
{
    static const struct {
        double esn0_db;
        double plan;
    } points[] = { { 10.0, 0.69 }, { 0.0, 0.38 }, { -5.0, 0.18 } };

    for (int k = 0; k < 3; k++) {
        double db = points[k].esn0_db;
        double rho = pow(10.0, db / 10.0);
        double lin = lcr_detector_kd(LCR_DET_LINEAR, db);
        double kd = lcr_detector_kd(LCR_DET_TANH, db);
        double h = 1e-4;
        double slope = (lcr_detector_mean(LCR_DET_TANH, db, h)
                        - lcr_detector_mean(LCR_DET_TANH, db, -h)) / (2.0 * h);
        double mc = monte_carlo_kd(db, 1 << 20);
        char name[64];

        snprintf(name, sizeof(name), "Kd at %g dB", db);
        check(fabs(lin - rho / (1.0 + rho)) < 1e-12
              && fabs(slope - kd) < 1e-6 * kd
              && fabs(mc - kd) < 0.01 * kd
              && fabs(kd - points[k].plan) < 0.01,
              name, "tanh %.4f slope %.4f monte carlo %.4f linear %.4f",
              kd, slope, mc, lin);
    }
}

static void check_channel(void)
{
    lcr_channel_config cfg;
    lcr_channel *a, *b;
    int8_t ia[32], qa[32], ib[32], qb[32];
    double power = 0.0, signal = 0.0;
    int same = 1, differential = 1, previous = 1;
    int blocks = 4096;

    lcr_channel_defaults(&cfg);
    cfg.esn0_db = 3.0;
    cfg.seed = 7;
    a = lcr_channel_new(&cfg);
    b = lcr_channel_new(&cfg);
    for (int n = 0; n < blocks; n++) {
        lcr_channel_beat(a, ia, qa, 32);
        lcr_channel_beat(b, ib, qb, 32);
        for (int k = 0; k < 32; k++) {
            int d = lcr_channel_symbol(a, k);

            same &= ia[k] == ib[k] && qa[k] == qb[k];
            differential &= d == previous * (1 - 2 * lcr_channel_bit(a, k));
            previous = d;
            power += (double)ia[k] * ia[k] + (double)qa[k] * qa[k];
            signal += d * ((double)ia[k] * cos(TWO_PI * lcr_channel_phase(a, k))
                           + (double)qa[k] * sin(TWO_PI * lcr_channel_phase(a, k)));
        }
    }
    power /= 32.0 * blocks;
    signal /= 32.0 * blocks;
    check(same && differential, "channel repeatable and differential", "seed 7");
    check(fabs(sqrt(power) - 24.0) < 0.5
          && fabs(10.0 * log10(signal * signal / (power - signal * signal)) - 3.0) < 0.15,
          "channel scale and Es/N0", "rms %.2f LSB, Es/N0 %.2f dB", sqrt(power),
          10.0 * log10(signal * signal / (power - signal * signal)));
    lcr_channel_free(a);
    lcr_channel_free(b);
}

static void check_channel_events(void)
{
    lcr_channel_config cfg;
    lcr_channel *ch;
    double f_start = 0.0, f_apex = 0.0, f_end = 0.0, before = 0.0, after = 0.0;
    double deepest = 0.0;

    lcr_channel_defaults(&cfg);
    cfg.noise = 0;
    cfg.freq_hz = 1e6;
    cfg.rate_hz_s = 3.072e9;
    ch = lcr_channel_new(&cfg);
    lcr_channel_add_rate(ch, 3200, -3.072e9);
    lcr_channel_add_phase_jump(ch, 1000, 0.5);
    lcr_channel_add_fade(ch, 4000, 20.0, 100, 200, 100);

    /* V profile: +1 Hz per symbol for 3200 symbols, then back down */
    for (int n = 0; n < 210; n++) {
        lcr_channel_beat(ch, NULL, NULL, 32);
        for (int k = 0; k < 32; k++) {
            int64_t s = lcr_channel_first_symbol(ch) + k;

            if (s == 0)
                f_start = lcr_channel_frequency(ch, k);
            if (s == 3200)
                f_apex = lcr_channel_frequency(ch, k);
            if (s == 6400)
                f_end = lcr_channel_frequency(ch, k);
            if (s == 999)
                before = lcr_channel_phase(ch, k);
            if (s == 1000)
                after = lcr_channel_phase(ch, k);
            deepest = fmin(deepest, lcr_channel_fade_db(ch, k));
        }
    }
    check(fabs(f_apex - f_start - 3200.0) < 1e-6 && fabs(f_end - f_start) < 1e-6
          && fabs(after - before - 0.5 - (f_start + 999.5) / LCR_CHANNEL_FS) < 1e-9
          && fabs(deepest + 20.0) < 1e-9,
          "channel ramp, pi jump and fade", "apex %+.1f Hz, jump %.6f cycles, fade %.1f dB",
          f_apex - f_start, after - before, deepest);
    lcr_channel_free(ch);
}

static void check_serial_equivalence(void)
{
    lcr_loop serial, block;
    lcr_loop_config cfg;
    lcr_channel_config ch_cfg;
    lcr_channel *ch;
    double i[32], q[32], worst = 0.0;

    memset(&cfg, 0, sizeof(cfg));
    cfg.lanes = 32;
    cfg.kp = 2e-4;
    cfg.ki = 1.5e-7;
    cfg.serial = 1;
    lcr_loop_init(&serial, &cfg);
    cfg.serial = 0;
    cfg.lanes = 1;
    cfg.loop_delay = 1;
    lcr_loop_init(&block, &cfg);

    lcr_channel_defaults(&ch_cfg);
    ch_cfg.freq_hz = 3e6;
    ch = lcr_channel_new(&ch_cfg);
    for (int n = 0; n < 2000; n++) {
        lcr_channel_beat_double(ch, i, q, 32);
        lcr_loop_block(&serial, i, q);
        for (int k = 0; k < 32; k++) {
            lcr_loop_block(&block, &i[k], &q[k]);
            worst = fmax(worst, fabs(block.lane_phase[0] - serial.lane_phase[k]));
        }
    }
    check(worst < 1e-9, "block form at N 1, L 1 equals serial", "worst %.3g cycles", worst);
    lcr_channel_free(ch);
}

static void check_pullin(double df_hz, int comp, int expect_pullin)
{
    lcr_run_config run;
    lcr_pullin_result r;
    char name[96];

    lcr_run_defaults(&run);
    run.blt = 0.001;
    run.esn0_db = 10.0;
    run.df_hz = df_hz;
    run.comp = comp;
    run.loop_delay = 6;
    run.seed = 1;
    lcr_run_pullin(&run, &r);

    snprintf(name, sizeof(name), "block L 6 comp %s pull-in from %g MHz",
             comp_name(comp), df_hz / 1e6);
    if (expect_pullin) {
        double ratio = r.tp_measured_s / r.tp_theory_s;

        check(r.tp_measured_s > 0.0 && ratio >= 0.5 && ratio <= 2.0, name,
              "measured %.3e s, (8) %.3e s, ratio %.2f", r.tp_measured_s,
              r.tp_theory_s, ratio);
    } else {
        double drive;

        run.nsym = 1 << 18;
        drive = lcr_run_drive(&run);
        check(r.tp_measured_s < 0.0 && drive < 0.0, name,
              "no pull-in in %.3e s, residual %.0f Hz, drive %.3e Hz/s",
              r.run_s, r.final_error_hz, drive);
    }
}

static void check_variance(void)
{
    lcr_run_config run;
    lcr_variance_result r;

    lcr_run_defaults(&run);
    run.blt = 0.001;
    run.esn0_db = 10.0;
    run.nsym = 1 << 24;
    lcr_run_variance(&run, &r);

    /* the batch-means bound must be tight enough for the 1 dB check to mean something */
    check(fabs(r.diff_db) <= 1.0 && r.bound_db <= 0.3 && r.slips == 0,
          "variance BLT 0.001 at 10 dB, L 6 comp integrator",
          "measured %.4e, (12) %.4e, %+.2f dB, bound %.2f dB over 2^24 symbols",
          r.measured, r.theory, r.diff_db, r.bound_db);
}

static int self_check(void)
{
    check_coeffs();
    check_kd();
    check_channel();
    check_channel_events();
    check_serial_equivalence();
    check_pullin(5e6, LCR_COMP_INTEGRATOR, 1);
    check_pullin(10e6, LCR_COMP_INTEGRATOR, 1);
    check_variance();
    check_pullin(5e6, LCR_COMP_NONE, 0);
    printf("%d passed, %d failed\n", passed, failed);
    return failed != 0;
}

int main(int argc, char **argv)
{
    options opt;

    parse(argc, argv, &opt);
    if (opt.self_check)
        return self_check();
    if (opt.coeffs)
        return do_coeffs(&opt);
    if (opt.pll_only)
        return do_pll(&opt);
    usage();
    return 2;
}
