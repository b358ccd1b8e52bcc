# looper-CR and looper-FE

This repository holds two blocks of a coherent optical LEO downlink receiver that share
one build, one CI and their generic modules (the reset synchronizer, the commit register
and the log and gain tables). looper-FE takes the four ADCs of a dual-polarization
receiver, steers their sampling clock and separates the polarizations, and looper-CR
recovers the carrier of each tributary and decodes its bits. looper-CR is at release 1.0.
looper-FE is complete in RTL and tested at the top level and in a chain into looper-CR,
but not laid out, and its misses are in the known issues at the end.

## looper-CR

looper-CR is a 32-lane BPSK carrier-recovery engine for coherent optical LEO downlink
receivers. Timing-recovered 8-bit I/Q arrives at 3.072 GBaud as one 512-bit beat of 32
symbols per 96 MHz clock. The block removes the ephemeris Doppler, acquires a residual
offset of up to plus and minus 300 MHz with an FLL, tracks with a block-parallel MAP PLL
whose loop delay is compensated, and sends out differentially decoded hard bits with
4-bit soft values 8 clocks later.

This is release 1.0. Every unit is laid out at 8 lanes and proved equal to its RTL, the
full-size block meets 96 MHz with 1.0 ns held back in synthesis, and the figures below
come from this build. What is short of a target or not run is in the known issues at the
end.

```
            +-----------+   +---------+   +-------------+   +----------+   +------------+
 s_axis --->| lcr_      |-->| lcr_agc |-->| lcr_nco_rot |-->| lcr_     |-->| output     |--> m_axis
 512 bit    | ingress   |   | gain,   |   | NCO, 32     |   | decide   |   | buffer,    |    2 x 160 bit
            | block cnt |   | fade    |   | rotators    |   | diff dec |   | 8 beats    |
            +-----------+   +---------+   +------^------+   +----------+   +------------+
                 |                               |  f = f_eph + f_fll + nu, delta
                 |          +-------------+   +--+--------------+   +---------+
                 +--------->| lcr_doppler |-->| lcr_pll         |<--| lcr_fll |<-- rotated samples
                            | segments    |   | detector, Smith |   | squared |
                            +-------------+   | predictor, PI,  |   | diff.   |
                                              | sequencer       |   +---------+
                                              +-----------------+
 APB4 <-> lcr_csr: shadow registers and commit, Doppler queue staging, counters, irq
```

### Features

- 512-bit AXI4-Stream input without TREADY, one beat per clock, missing beats detected,
  counted and flagged; 48-bit block counter with PPS capture.
- Log-domain AGC to unit power with fast attack, settled detection and a fade detector on
  the input power.
- One NCO with 32 lane phases, quarter-wave sin/cos tables and 32 complex rotators, phase
  continuous across every commit, gear shift, segment change and gap.
- tanh MAP or linear phase detector, 32-lane error tree, PI filter with acquisition and
  tracking gears, and delay compensation (a Smith predictor on the error) that keeps the
  6-block loop delay from reversing pull-in or widening the noise bandwidth.
- Squared differential FLL over windows of 2^8 to 2^14 symbols with a CORDIC solver,
  unambiguous to plus and minus fs/4, a coherence gate, an atomic hand-off to the PLL and
  a clamp that keeps the loop off the fs/2 alias.
- Eight-entry timed Doppler segment queue with a phase-continuous linear ramp (rate
  resolution 0.066 Hz/s), late segments applied at once and flagged.
- Fade detection on the input power with holdover: gain, integrator, FLL and detectors
  held, every lane erased, a grace period after the fade and a holdover limit that
  reacquires on a lasting drop.
- Differential decoding across lanes, beats and gaps, 4-bit soft values, erasures, an
  I^2 - Q^2 lock detector with hysteresis and a hold-off after each clear, and a slip
  estimator that counts each slip with its direction.
- Eight-beat output buffer with a two-beat-wide port, fixed latency of 8 clocks.
- APB4 registers with shadow copies applied by COMMIT at a block boundary, event
  counters, interrupts and 48-bit snapshot reads. The software view is `sw/lcr_regs.h`.

### Measured results

All figures below come from the RTL in the simulator unless the table says otherwise,
with the command that measured them. The CI runs of `make test` use shorter lengths with
the statistical bounds stated in `dv/tb/tb.mk`.

| target | requirement | measured | command |
|---|---|---|---|
| 1 latency | fixed, at most 16 clocks | 8 clocks for every beat unstalled; stalls of 1 to 8 clocks recovered, 8 drops counted, no drop in 21 sparse stalls | `make sim TEST=latency SEED=1 NSYM=640000` |
| 2 acquisition | lock within 2^18 symbols of AGC settling, +-300 MHz, 10 dB, 20 seeds | 20 of 20; worst 133,344 symbols (seed 19, 268 MHz); +300 MHz seed 3: 81,792 | `make acquire-sweep`, `make sim TEST=acquire DF_MHZ=300 ESN0_DB=10 SEED=3` |
| 3 tracking, BLT 0.0005 | within 1 dB of (12), 0 to 10 dB | +0.11, +0.03, -0.18, -0.56 dB at 0, 3, 6, 10 dB | `make sim TEST=variance BLT=0.0005 ESN0_DB=x NSYM=4194304 SEED=7 NOMODEL=1` |
| 3 tracking, BLT 0.001 | within 1 dB of (12), 0 to 10 dB | +0.58, +0.60, +0.59, +0.40 dB at 0, 3, 6, 10 dB | `make sim TEST=variance BLT=0.001 ESN0_DB=x NSYM=4194304 SEED=7 NOMODEL=1` |
| 3 low SNR | lock held at -5 dB, BLT 0.0005, slips counted over 2^22 symbols | lock held, 0 slips counted by the block and by the testbench | `make sim TEST=variance BLT=0.0005 ESN0_DB=-5 NSYM=4194304 SEED=9 NOMODEL=1` |
| slip counts | every slip counted once with its direction within W, lock held, -5 dB and up (`doc/interface.rst`) | with laser phase noise at -5 dB over five seeds each: BLT 0.0005, 73 of 73 slips counted, 1 false count; BLT 0.001, 81 of 90, 9 missed, 2 false; lock lost in 9 of the 10 runs | `make sim TEST=phasenoise SEED=s BLT=b LINEWIDTH_HZ=l NSYM=n NOMODEL=1` (seeds and settings in `doc/interface.rst`) |
| 4 pull-in, PLL alone, BLT 0.001 | within 2x of (8) | 5 MHz: 12.67 us against 14.36 us (0.88); 10 MHz: 69.66 us against 57.45 us (1.21) | `make sim TEST=pullin DF_MHZ=5` and `DF_MHZ=10` (BLT 0.001, 10 dB, seeds 21 and 22) |
| 4 pull-in, serial loop of the reference | reported | 0.81 and 0.80 of (8) | `build/lcr_ref --pll-only --blt 0.001 --df 5e6 --esn0 10 --report pullin --model serial` |
| 8 lanes, pull-in and tracking | reported | 2.5 MHz: 204.8 us against 229.8 us (0.89); -0.39 dB at BLT 0.001, 10 dB | `make sim TEST=pullin DF_MHZ=2.5 BLT=0.001 ESN0_DB=10 SEED=5 LANES=8`, `make sim TEST=variance BLT=0.001 ESN0_DB=10 NSYM=1048576 SEED=1 LANES=8` |
| clock, full size | 96 MHz, IHP SG13G2 slow corner, 1.0 ns of margin | met with 1.0 ns held back and +0.090 ns beyond it (synthesis layout estimate); the latest path from the lane sensitivities to HI (`pll_int_scale_s7`) at +0.087 ns, the loop recurrence and the detector path above +0.161 ns; 328,937 cells, 3.70 mm^2 | `make synth` |
| layout, 8-lane units | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners, each run under 40,000 cells | all 9 runs (8 units, lcr_pll in two halves) routed with no DRC violation and no negative slack; worst setup +0.079 ns (lcr_ingress, slow), worst hold +0.157 ns (lcr_pll_error, fast); largest run 32,604 cells (lcr_pll_filter) | `make -j4 pnr` |
| equivalence, 8-lane units | every routed netlist proved equal to its RTL | every run proved from RTL to routed netlist, 31 proofs, all by the equivalence checker, every part built with its instance's parameters, the longest 316 s of 1,200 (lcr_nco_rot) | `make -j4 pnr` |
| netlist simulation | one top-level test on the layout-size netlist; control outputs known after reset from unknown values | smoke test at 8 lanes passes from random and from unknown register values, control outputs known from the first clock after reset, first beat equal to the model | `make gls` |
| coverage | 90 % of lines and branches, the test plan's cover points | 98.8 % lines, 97.3 % branches, 51 of 51 cover points | `make coverage` |
| formal | queue, commit handshake, output buffer | 3 of 3 proofs pass by k-induction, so at any depth: register block (depth 12), output buffer (6), Doppler queue (1) | `make formal` |
| mutants | 30 one-line faults, at most two waived | 25 caught by a test, 4 proved equal by eqy, 1 waived | `make mutants` |

The variance runs marked NOMODEL ran with the model compare switched off for speed; the
same tests run with the compare on at 2^20 symbols in `make test`. The double-precision
block model of the loop gives +0.12 to +0.88 dB over (12) for the same cases and pull-in
ratios of 0.89 and 1.06 (`build/lcr_ref`, see `doc/architecture.rst`). The model's
critical Es/N0 at BLT 0.0005 is -11.5 dB, where the reference observes about -8 dB.

## looper-FE

looper-FE is the timing-recovery and polarization-demultiplexing front end that feeds
looper-CR. It takes the four 8-bit converters of a dual-polarization receiver (X I, X Q,
Y I, Y Q) at two samples per symbol, 2N samples of each per 96 MHz clock, and steers the
sampling clock through a 7-bit phase code to the clock synthesizer, so that every even
sample falls on a symbol centre and the block clock stays locked to the symbol rate. A 2x2
complex butterfly adapted by CMA, with a separation term for two BPSK tributaries, then
hands each polarization on in looper-CR's input format, 6 clocks after the beat arrived.
Its interface is `doc/lfe_interface.rst`, its bit-exact design `doc/lfe_architecture.rst`,
and the software view `sw/lfe_regs.h`.

```
 s_axis --->+-------------+   +-----------+   +-----------+   +------------+
 4 x 2N x 8 | lfe_ingress |-->| lfe_pol   |-->| lfe_      |-->| m_axis_x   | 16N bit
            | missing,    |   | 2x2       |   | egress    |   | m_axis_y   | 16N bit
            | deskew, DC, |   | butterfly |   | valid     |   +------------+
            | clip counts |   +-----^-----+   | rules     |
            +------+------+         | taps    +-----^-----+
                   |          +-----+-------+       | gate
                   |          | lfe_cma     |-------+
                   +--------->| CMA, sepa-  |
                   |          | ration, SOP |    +-----------+
                   |          | modes, gate |    | lfe_level |
                   |          +-------------+    | power,    |
                   +-------------------------->  | fade,     |
                   |   +-------------------+     | settle    |
                   +-->| lfe_timing        |<----+-----------+
                       | Gardner, PI loop, |-----> phase_code, 7 bit, to the synthesizer
                       | slew limit, lock, |
                       | sequencer         |
                       +-------------------+
 APB4 <-> lfe_csr: shadow registers and commit, tap shadows, counters, snapshots, irq
```

### Features

- Input of four converters of 2N 8-bit samples per clock without TREADY, missing beats
  counted and flagged, integer deskew of 0 to 7 samples per converter, a DC estimate per
  converter removed and frozen in holdover, clipped codes counted per converter.
- One power estimate for both polarizations, its log2, a settled detector, a fade
  detector against a slow reference, and one normalization factor for the timing detector
  and the CMA step, with no per-sample gain.
- Gardner detector on every symbol of both polarizations, normalized, a PI loop with
  acquisition and tracking gears, a slew limit of MAX_STEP steps per clock on the port
  code and the anti-windup that keeps the phase demand within MAX_STEP of the code, a
  timing lock detector with hysteresis and no divider, 7 clocks from a beat to the code.
- Sequencer IDLE, LEVEL, T_ACQ, T_TRACK and HOLDOVER with grace period, holdover limit,
  lock-loss wait, REACQUIRE and the priority ENABLE, REACQUIRE, fade, lock loss. The code
  keeps turning at the held rate through a fade.
- 2x2 complex butterfly on every lane with rounding, saturation and saturation counts.
- CMA from four lanes per beat and their predecessors with a gradient delay of 6 blocks,
  the DUAL separation term on the differential non-circularity of each output, SINGLE
  with the Y row held at the orthogonal complement, FROZEN with firmware taps written
  together with the mode, starting taps at the scaled identity or swapped identity, a
  singularity monitor that re-initializes the Y row, a convergence flag and an output
  gate that convergence only opens.
- APB4 registers with shadow copies applied by COMMIT at a block boundary, tap shadows
  that follow the live taps outside FROZEN, saturating counters, interrupts and atomic
  snapshots of the taps, the code and the frequency integrator.
- 32 lanes by default, built and tested at 8 and 4 lanes too.

### Measured results

All figures come from the RTL in the simulator at 32 lanes with the channel and
synthesizer models closing the timing loop (synthesizer latency 8 clocks), unless the row
says otherwise. The target runs switch the model compare off (`+NOMODEL`) for speed; the CI
runs of `make lfe-test-top` compare every clock with the bit-exact model.

| target | requirement | measured | command |
|---|---|---|---|
| 1 latency | fixed, at most 12 clocks | 6 clocks for every beat, each valid output beat from the delivered beat 6 clocks earlier, one gap per missing beat | `make lfe-sim TEST=latency SEED=1` |
| 2 acquisition | timing lock and convergence (gate open) within 2^14 blocks of level settling, +-100 ppm, +-300 MHz, random SOP, 10 dB, 20 seeds SINGLE and 20 DUAL | 40 of 40; worst 2,593 blocks (SINGLE seed 20, +100 ppm, +300 MHz); the SOP [[1, j], [j, 1]] / sqrt(2), seed 40: 2,071 blocks. In 3 seeds the sampling error in the 1,024 blocks after the gate opened was 33 to 54 steps rms (known issues) | `make lfe-acquire-sweep` |
| 3 jitter, phase demand | within 1 dB of 2 BL Tb S_u(0) / K_u^2, -5 to 10 dB, BL 50 and 200 kHz, 0 and 100 ppm | 16 of 16, -0.19 to +0.62 dB (SINGLE) | `make lfe-jitter` |
| 3 jitter, sampling phase | within 1 dB of that theory plus q^2/6 + (s q)^2/12 | 16 of 16, -0.91 to +0.62 dB (SINGLE) | `make lfe-jitter` |
| 4 turning SOP | MER at 10 krad/s within 0.5 dB of a static SOP at 0 dB | 0.07 dB in SINGLE, 0.01 dB in DUAL | `make lfe-sop-turn` |
| 4 crosstalk | DUAL below -20 dB at 10 dB | -35.3 to -37.2 dB mean over four SOPs static and turning, the SOP [[1, j], [j, 1]] / sqrt(2) among them; worst single window -27.1 dB | `make lfe-sop-turn` |
| 5 implementation loss | MER within 0.5 dB of the ideal receiver at 0 and 10 dB, SINGLE and DUAL | 0.01 dB SINGLE, 0.02 dB DUAL, at both | `make lfe-mer` |
| 6 chain, acquisition | looper-CR locks within 2^18 symbols of its AGC settling behind looper-FE, SINGLE, +100 ppm, random SOP, +-300 MHz | +300 MHz: 81,792 symbols; -300 MHz: 98,976; DUAL with a second looper-CR, +300 MHz: 98,976 on both, crosstalk -43.5 and -41.5 dB | `make chain-target6` |
| 6 chain, -5 dB | looper-CR holds lock at -5 dB, BLT 0.0005, over 2^22 symbols, gate at its reset setting | missed: held in seed 2; the front end lost timing lock once in seed 1 and twice in seed 9, and looper-CR lost lock once in seed 3 (known issues) | `make chain-sim TEST=lowsnr SEED=s NSYM=4194304` |
| double model, pull-in | every seed within 2^14 blocks at 400 kHz with 15 blocks of delay, +-100 ppm, MAX_STEP 1, 2 and 3, 60 seeds each | 360 of 360, worst 1,482 blocks; MAX_STEP 1 without the anti-windup: 9 of 120 never locked | `build/lfe_ref --report pullin --bl 400e3 --ppm p --max-step m --seeds 60 --df-max 300e6` |
| double model, separation | DUAL below -20 dB from the SOP [[1, j], [j, 1]] / sqrt(2) and 20 random SOPs at 0 and 10 dB | 80 of 80 runs, worst -24.0 dB at 0 dB and -36.5 dB at 10 dB; without the separation term 3 of 80 | `build/lfe_ref --report separation --sop j\|rand --esn0 0\|10 [--sep off]` |
| coverage | 90 % of lines and branches, the test plan's cover points | 98.6 % lines, 97.3 % branches, 50 of 50 cover points | `make coverage` |
| formal | commit handshake, slew limit and anti-windup, output valid rules | 3 of 3 proofs pass by k-induction: register block (depth 12), loop filter (2), egress (4) | `make formal` |
| mutants | 30 one-line faults across the units, half in control logic, at most two waived | 24 caught by a test, 5 proved equal by eqy, 1 waived | `make mutants` |
| clock, full size | 96 MHz, IHP SG13G2 slow corner, 1.0 ns of margin | met with 1.0 ns held back and +0.090 ns beyond it (synthesis layout estimate); 761,849 cells, 8.10 mm^2, of which lfe_cma 373,027 and lfe_pol 223,996 | `make lfe-synth` |

## Using it

```
make lint test elab coverage formal mutants   # the CI checks
make sim TEST=smoke SEED=1               # one top-level test, see doc/verification.rst
make sim TEST=smoke SEED=1 LANES=8       # the same at 8 lanes, the size that layout takes
make sim TEST=pullin DF_MHZ=5 BLT=0.001 ESN0_DB=10
make sim TEST=variance BLT=0.0005 ESN0_DB=10 NSYM=4194304
make sim TEST=fade ESN0_DB=6 SEED=11
make synth                               # full-size synthesis, 1.0 ns held back from 96 MHz
make gls                                 # smoke test on the 8-lane netlist
make -j4 pnr                             # layout of each 8-lane unit (lcr_pll in two halves), and equivalence
build/lcr_ref --coeffs --blt 0.0005 --xi 0.7071
build/lcr_ref --pll-only --blt 0.001 --df 10e6 --esn0 10 --report pullin

make lfe-sim TEST=smoke MODE=dual SEED=2 # one looper-FE test, see doc/verification.rst
make lfe-sim TEST=maxstep MAX_STEP=1 PPM=100 LANES=4
make lfe-test-top                        # the looper-FE CI runs at 32, 8 and 4 lanes
make lfe-targets                         # looper-FE Targets 2 to 5, outside CI
make chain-sim TEST=acquire SEED=3 DF_MHZ=300   # looper-FE feeding looper-CR
make chain-target6                       # the chain runs of looper-FE's Target 6
make lfe-synth                           # looper-FE full-size synthesis
build/lfe_ref --coeffs --bl 400e3 --xi 0.7071 --esn0 10
build/lfe_ref --report pullin --bl 400e3 --ppm 100 --max-step 1 --seeds 60
build/lfe_ref --report separation --sop j --esn0 0
```

The test command is `bash .ci/run`, which installs what it needs and runs
`make lint test elab coverage formal mutants`. Synthesis, netlist simulation and layout
are release steps outside CI. The tools behind each step, with their versions and run
times, are listed in `tools/README.rst`. The documents are in `doc/`: for looper-CR
`interface.rst` (ports, registers, timing) and `architecture.rst` (the design,
bit-exact), for looper-FE `lfe_interface.rst` and `lfe_architecture.rst`, and for both
`timing.rst` (synthesis and layout), `verification.rst` (the test plan) and
`design_review.rst`.

## Known issues

Each line is a check that was not run, a target that was missed or a weakness that is
known, with its reason. None of them corrupts data or hangs a block.

### looper-CR


- The slip estimator misses the stated accuracy at -5 dB, and its two natural-slip runs
  fail (`phasenoise_1` and `phasenoise_16` in `TB_KNOWN_FAIL`). Two rules were tried
  over five seeds at each bandwidth. A crossing that arms and a far-side exit that counts,
  at SLIP_SH 6, matched 5 of 88 slips at BLT 0.001 and 13 of 33 at BLT 0.0005. The same
  rule at SLIP_SH 3 with a guard on arming (this build) matched 81 of 90 and 73 of 73,
  with 3 false counts in all. The misses are fast slips at BLT 0.001,
  which leave only a short averaged vector near the origin, where the guard must ignore
  it or count noise (`doc/interface.rst`, "Slip counts", has the figures per seed). In
  `phasenoise_1` one slip is missed with lock held, and in `phasenoise_16` every slip is
  counted but lock is lost 5 times.
- Lock is lost at -5 dB under the laser phase noise of those runs (9 of 10 runs, up to
  5 times each), even with thresholds lowered for the phase noise, because the lock
  average falls near zero while the phase error dwells near pi/2. A slip that begins
  while the flag is low is not counted, and the bits are erased until lock returns.
- At -10 dB, below the estimator's range, slips are miscounted: `slips_10` (in
  `TB_KNOWN_FAIL`, `make sim TEST=slips SEED=10 ESN0_DB=-10 BLT=0.001 NSYM=1048576`)
  misses 2 of its 3 natural slips and counts 4 that did not happen.
- A pi step of the carrier phase leaves y^2 unchanged, so it costs one decoded bit and no
  slip is counted (`make sim TEST=pijump`). A slip mark pending when ENABLE is cleared
  goes out on the first beat of the next stream, whose lanes are all erased.
- The reset lock thresholds (0.5 and 0.25 of the lock statistic) gain lock from about
  +1 dB up and hold it down to about -3 dB. Below that, firmware sets them for the
  operating point, as the tests do (`doc/interface.rst`).
- The reset AGC tolerance of 48 is set for 32 lanes. At 8 lanes the block power is
  noisier and the AGC may not settle at 0 dB and below with it, so the 8-lane runs
  program 96.
- The relock after a lasting 6 dB drop (2.4 dB left) is paced by the FLL hand-off and
  follows from the design, not from the lane count. Over seeds 11 to 30 it took 27,535
  blocks (881,000 symbols) on average at 32 lanes and 77,614 blocks (621,000 symbols) at
  8 lanes, with a spread as wide as the mean, because the estimates of a 2^14-symbol
  window spread five times wider than FLL_THRESH there and two in a row must fall inside
  it (`doc/architecture.rst`, `make sim TEST=fade ESN0_DB=6 SEED=s [LANES=8]`). The
  windows count symbols, so 8 lanes take four times as many blocks. Seed 20 at 32 lanes
  and seeds 21 and 30 at 8 lanes do not relock within the test's wait of 2.56 million
  symbols and fail. CI runs seed 11 at both sizes and seed 13 at 8 lanes.
- Since lock can rise only 2^LOCK_SH + 1 blocks after a clear, ACQ_TIMEOUT must be set
  above that plus the pull-in, and a commit that raises LOCK_SH needs a larger timeout
  with it (`doc/interface.rst`).
- The design has 328,937 cells in `make synth`, about twice the early estimate of 140,000
  to 160,000, mostly in the rotators (87,000), the loop (85,000) and the FLL (71,000). The
  synthesis estimate reports only its latest paths, so the loop recurrence and the
  detector path are bounded (above +0.161 ns beyond the margin) rather than measured.
- The lcr_pll unit testbench draws FREQ_CLAMP below 2^31 only, so clamp values whose
  limits wrap are not driven, and no test reaches a dv that only the rounding bit lifts
  onto 2^47, which needs TI 2^KI_E within 2^28 below 2^76 (`doc/verification.rst`).
- The full-size netlist of `make synth`, with its register copies, has not been proved
  equivalent to the RTL and has not been laid out. Layout runs unit by unit at 8 lanes,
  with lcr_pll in two parts (`doc/timing.rst`), because the block is too large for one
  layout run at any lane count.
- Unit input ports take the driver's earliest clock latency (0.14 ns, taken from the
  layout reports) plus 0.1 ns of clock to Q as their minimum delay. Most hold buffers of
  layout sit on short register paths inside the units, from the 0.25 ns uncertainty and
  the 0.2 ns repair margin, so the change saved only 1 to 2 % of cells.
- The synthesized netlist is simulated only with the smoke test, at 8 lanes and outside
  CI (`make gls`). In that mode three inner signals that the test waits on follow the
  model, and the netlist is the whole block synthesized at once rather than the unit
  netlists of layout.
- The acquisition sweep (`make acquire-sweep`) and the variance and slip figures of the
  table run without the model compare (`NOMODEL=1`), for speed. The acquire runs, the
  phasenoise runs and the shorter variance runs of `make test` compare every clock.
- The FLL unit testbench's spread bounds are set for 32 lanes and 64 windows. At 8 lanes
  with 16 windows two of them are exceeded (ratio 1.22 against 1.20), so the unit bench
  runs at 32 lanes only.
- The output buffer's recovery after an s-clock stall takes s + 1 clocks rather than s,
  because a single beat on show under backpressure must stay alone until it is taken.
- The Doppler-queue proof assumes that no push without a flush reaches a full queue,
  because the register block refuses it. The queue's own handling of such a push is
  covered by the `doppler` test only.
- At low Es/N0 a deep signal fade moves the total input power much less than the fade
  itself (a 20 dB fade at 6 dB lowers it by 6.8 dB), so the fade depth must be set below
  that figure. The reset depth is 4 dB.
- One mutant is waived rather than caught or proved equal (`dv/mutants/waivers.txt`).
- Of the shadow fields, only TOL and SETTLE_N are committed in a test at the moment it
  matters (`make sim TEST=settle`, every cycle compared with the model). That every
  other field acts from block B rests on reading the RTL and on a probe of about 600
  random writes and commits of every shadow register but FREQ_CLAMP over 6 seeds, which
  found no difference from the model and is not kept in the suite.
- The specification does not say which block's settings an FLL update takes (GAIN_SH,
  HANDOFF_N, GATE, FLL_THRESH and FREQ_CLAMP), nor what a commit of WIN in the middle of
  a window does. The RTL and the model agree: an update takes the settings of the block
  stepping at its edge, and the window length comes from the block that fills it.
- Two always-on monitors of the testbench are written for the settings the tests use.
  The hand-off monitor expects the hand-off to be clamped, which it is not, and the
  clamp monitor checks against the testbench's own clamp value rather than the committed
  FREQ_CLAMP. Random FLL_CFG, FLL_THRESH or FREQ_CLAMP settings therefore fail them with
  the block and the model in agreement. No CI run uses such settings.

### looper-FE

- Target 6 is missed at -5 dB. Behind looper-FE at its reset settings, looper-CR held lock
  over 2^22 symbols in seed 2 only: the front end lost timing lock once in seed 1 and
  twice in seed 9, so its gate closed and looper-CR reacquired, and in seed 3 looper-CR
  lost lock once with the front end locked (`make chain-sim TEST=lowsnr SEED=s
  NSYM=4194304`). Two lock averages were tried, 2^11 blocks (seeds 2 and 9 lost lock) and
  the reset 2^13. An OFF fraction of 2/256 instead of 3/256 held seeds 2 and 9 but lost
  lock in the 8-lane CI run `chain_lowsnr_reset`, so the reset keeps 3/256. The timing
  lock statistic in SINGLE at -5 dB averages 0.0173 of the total power in the double model,
  close to OFF (0.0117), and that is where the margin is lost.
- `chain_lowsnr_1` (in `CHAIN_KNOWN_FAIL`, 8 lanes, TLOCK_CFG.SH 15) loses the front end's
  timing lock twice at -5 dB, so looper-CR sees missing beats and reacquires.
- At -5 dB the gate opens 18,000 to 118,000 blocks after the level settles, because the
  lock average of 2^13 blocks must climb close to its locked value before it passes ON.
  No target covers this.
- In 3 of the 40 seeds of `make lfe-acquire-sweep` the gate opened within the target while
  the sampling error in the next 1,024 blocks was 33 to 54 steps rms (MER 7 to 9 dB).
  The lock averages start from 0, so a lucky starting phase can give the flag early, and
  the 512-block dwell ends before the loop has pulled in. A dwell of 2,048 blocks cured
  those seeds but lost lock in the -5 dB CI run `low_single_11`, so the reset keeps 512.
- The design takes 761,849 cells at 32 lanes (`make lfe-synth`), about twice the plan's
  250,000 to 400,000. lfe_cma takes 373,027 cells at every lane count, because its
  separation term needs about 760 real products, and it cannot be laid out whole under
  the 40,000-cell rule at any size. `make pnr` has not been run for looper-FE. Narrower
  separation products (about 17,000 cells) and two CMA pairs per block instead of four
  (about 150,000) are possible, but both change the specification and the second needs a
  study in the double model first.
- The timing detector takes no touch flag. With a non-zero deskew, up to 7 samples per
  converter of the beat after a missing beat come from the missing beat and still enter
  that block's detector sum, so the loop takes one noisy update. Output beats are not
  affected, because egress drops every beat that touches a missing one.
- The DC estimate has 8 fraction bits, and without noise its rounded step can leave it
  about 2 codes from the true offset.
- The convergence flag is a coarse indication. With RHO_ON at 1/8 a row already passes at
  about -4 dB of crosstalk at 10 dB, and at -5 dB nothing separates aligned from
  unaligned taps, so in DUAL at -5 dB the flag may not set.
- The reset loop gains use the detector slope of two tributaries at 10 dB. In SINGLE, the
  reset mode, the slope is 9 % lower, so both gears run 9 % below their stated bandwidth.
- The CMA step and the starting taps are normalized by the mean square per converter
  sample, where the double model used the on-time power per polarization, so the
  effective step can differ from the double model's by up to a factor of 2. The
  double model saturates phi against the code after the code moves, where the RTL
  saturates against the code in use.
- Target 3 was measured in SINGLE only, and Targets 4 and 5 at 0 ppm without a carrier
  offset, because the ideal receiver needs exact symbol timing. The chain's acquisition
  runs one seed at each end of +-300 MHz, not a 20-seed sweep.
- The narrower cross product of lfe_cma was compared with the version before it in
  simulation only, and the looper-FE mutants proved equal by eqy are proved at 4 lanes.
- The unit synthesis runs of the butterfly and of lfe_cma in `doc/timing.rst` used unit
  scripts that are not in the repository, so only the `make lfe-synth` figures can be
  repeated from it.
- One looper-FE mutant is waived (`dv/mutants/waivers.txt`, row 73).
- The timing lock flag can read 1 in LEVEL from the first valid block after IDLE has
  cleared the lock averages, because the ratio of that one block's statistic can pass ON.
  This was seen in the no-gap pass of `make lfe-sim TEST=holdgap LANES=8`, where the model
  agrees, so that test checks the lock flag only in its passes without beats.
- No checker assertion states that a holdover limit at a fade end leads to IDLE, and none
  states the stale flag or the pending return entry. These are checked only by the model
  compare.
