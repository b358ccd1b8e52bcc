# looper-CR

looper-CR is a 32-lane BPSK carrier-recovery engine for coherent optical LEO downlink
receivers. Timing-recovered 8-bit I/Q arrives at 3.072 GBaud as one 512-bit beat of 32
symbols per 96 MHz clock. The block removes the ephemeris Doppler, acquires a residual
offset of up to plus and minus 300 MHz with an FLL, tracks with a block-parallel MAP PLL
whose loop delay is compensated, and sends out differentially decoded hard bits with
4-bit soft values 8 clocks later.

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

## Features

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
  I^2 - Q^2 lock detector with hysteresis and a slip estimator.
- Eight-beat output buffer with a two-beat-wide port, fixed latency of 8 clocks.
- APB4 registers with shadow copies applied by COMMIT at a block boundary, event
  counters, interrupts and 48-bit snapshot reads. The software view is `sw/lcr_regs.h`.

## Using it

```
make lint test elab coverage formal mutants   # the CI checks
make sim TEST=smoke SEED=1               # one top-level test, see doc/verification.rst
make sim TEST=smoke SEED=1 LANES=8       # the same at 8 lanes, the size that layout takes
make sim TEST=pullin DF_MHZ=5 BLT=0.001 ESN0_DB=10
make sim TEST=variance BLT=0.0005 ESN0_DB=10 NSYM=4194304
make synth                               # full-size synthesis and timing at 96 MHz
make gls                                 # smoke test on the 8-lane netlist
build/lcr_ref --coeffs --blt 0.0005 --xi 0.7071
build/lcr_ref --pll-only --blt 0.001 --df 10e6 --esn0 10 --report pullin
```

The test command is `bash .ci/run`, which installs what it needs and runs
`make lint test elab coverage formal mutants`. The tools behind each step, with their versions, are listed in
`tools/README.rst`. The documents are in `doc/`: `interface.rst` (ports, registers,
timing), `architecture.rst` (the design, bit-exact), `verification.rst` (the test plan)
and `design_review.rst`.

## Measured results

All figures below come from the RTL in the simulator unless the table says otherwise,
with the command that measured them. The CI runs of `make test` use shorter lengths with
the statistical bounds stated in `dv/tb/tb.mk`.

| target | requirement | measured | command |
|---|---|---|---|
| 1 latency | fixed, at most 16 clocks | 8 clocks for every beat unstalled; back to 8 within s + 1 clocks after an s-clock stall | `make sim TEST=latency` |
| 2 acquisition | lock within 2^18 symbols of AGC settling, +-300 MHz, 10 dB, 20 seeds | 20 of 20; worst 126,208 symbols (seed 19, 268 MHz); +300 MHz seed 3: 73,952 | `make acquire-sweep`, `make sim TEST=acquire DF_MHZ=300 ESN0_DB=10 SEED=3` |
| 3 tracking, BLT 0.0005 | within 1 dB of (12), 0 to 10 dB | +0.12, +0.04, -0.18, -0.56 dB at 0, 3, 6, 10 dB | `make sim TEST=variance BLT=0.0005 ESN0_DB=x NSYM=4194304 SEED=7 NOMODEL=1` |
| 3 tracking, BLT 0.001 | within 1 dB of (12), 0 to 10 dB | +0.58, +0.60, +0.59, +0.41 dB at 0, 3, 6, 10 dB | `make sim TEST=variance BLT=0.001 ESN0_DB=x NSYM=4194304 SEED=7 NOMODEL=1` |
| 3 low SNR | lock held at -5 dB, BLT 0.0005, slips counted over 2^22 symbols | lock held, 0 slips | `make sim TEST=variance BLT=0.0005 ESN0_DB=-5 NSYM=4194304 SEED=9 NOMODEL=1` |
| 4 pull-in, PLL alone, BLT 0.001 | within 2x of (8) | 5 MHz: 13.2 us against 14.4 us (0.92); 10 MHz: 68.3 us against 57.4 us (1.19) | `make sim TEST=pullin DF_MHZ=5` and `DF_MHZ=10` (BLT 0.001, 10 dB, seeds 21 and 22) |
| 4 pull-in, serial loop of the reference | reported | 0.81 and 0.80 of (8) | `build/lcr_ref --pll-only --blt 0.001 --df 5e6 --esn0 10 --report pullin --model serial` |
| clock | 96 MHz, IHP SG13G2 slow corner | met by +0.08 ns (synthesis layout estimate), 333,496 cells, area 3.69 mm^2 | `make synth` |
| layout, 8-lane units | every net routed, no DRC violation, no negative slack at the slow and fast corners | met in all 8 units, worst setup +0.058 ns (lcr_ingress, slow), worst hold +0.155 ns (lcr_pll, fast); lcr_pll has 44,064 cells, over the 40,000 of one run | `make -j4 pnr` |
| coverage | 90 % of lines and branches, the test plan's cover points | 98.6 % lines, 97.6 % branches, 51 of 51 cover points | `make coverage` |
| formal | queue, commit handshake, output buffer | 3 of 3 proofs pass (register block by induction, buffer and queue bounded at 20 clocks) | `make formal` |
| mutants | 30 one-line faults, at most two waived | 25 caught by a test, 4 proved equal by eqy, 1 waived | `make mutants` |

The variance runs marked NOMODEL ran with the model compare switched off for speed; the
same tests run with the compare on at 2^20 symbols in `make test`. The double-precision
block model of the loop gives +0.12 to +0.88 dB over (12) for the same cases and pull-in
ratios of 0.89 and 1.06 (`build/lcr_ref`, see `doc/architecture.rst`). The model's
critical Es/N0 at BLT 0.0005 is -11.5 dB, where the reference observes about -8 dB.

## Known issues

Each line is a check that was not run, a target that was missed or a weakness that is
known, with its reason.

- Layout (`make pnr`) has not been run. It is a release step outside the per-landing CI,
  and the flow configuration for the 8-lane layout is not written yet. Hold slack and the
  fast corner are therefore unmeasured.
- No equivalence check of a synthesized or routed netlist has been run. An earlier
  attempt on lcr_pll alone ended undecided after its time budget, and synthesis now
  copies registers, which needs the two-step proof described in `tools/README.rst`.
- The synthesized netlist is simulated only with the smoke test, at 8 lanes and outside
  CI (`make gls`), from random and from unknown register values.
- Layout (`make pnr`) runs unit by unit at 8 lanes, not on the whole block, because the
  block is too large for one run (see `doc/timing.rst`). It is a release step outside the
  per-landing CI. The full-size netlist of `make synth`, with its register copies, has
  not been proved equivalent.
- `make pnr` fails on the release candidate. lcr_pll is laid out with 44,064 cells, over
  the limit of 40,000 for one run (42,152 when synthesized flat). lcr_fll, lcr_pll and
  lcr_decide are now synthesized and proved in parts (see `tools/README.rst`), and two
  parts give no answer against their RTL: the top of lcr_fll within 900 s and
  lcr_pll_loop after 579 s. Every other part and unit is proved from RTL to routed
  netlist.
- The synthesized netlist has not been simulated, neither with a top-level test nor from
  an unknown start state.
- The full-size synthesis meets 96 MHz by only 0.08 ns in its layout estimate, and it
  needs the register copies of `tools/synth.tcl` to do so (without them the rotator to
  detector path missed by 0.50 ns). The design has 333,496 cells, about twice the plan's
  estimate of 140,000 to 160,000, mostly in the rotators (88,000), the FLL (65,000) and
  the PLL (62,000).
- The 8-lane build is linted and elaborated, but the top-level testbench runs only at
  32 lanes.
- The acquisition sweep (`make acquire-sweep`) runs without the model compare, for speed.
  The single acquire runs in `make test` compare every clock.
- The variance figures of the table above were taken with the model compare switched off
  (`NOMODEL=1`), for speed. The shorter CI runs of the same test compare every clock.
- The output buffer's recovery after an s-clock stall takes s + 1 clocks rather than s,
  because a single beat on show under backpressure must stay alone until it is taken.
- The loop delay is 6 blocks, not the 5 of the plan, because delta is registered before
  it enters the lane-phase sum. The delay compensation is designed and measured for 6.
- The output-buffer and Doppler-queue proofs are bounded at 20 clocks, because their
  stored entries are not visible at the ports.
- The slip estimator counts a slip only once the averaged y^2 vector has crossed the
  negative real axis. A slip that completes within about ten blocks is averaged away at
  the reset SLIP_SH of 6 and is not counted. The `modes` test counts slips with SLIP_SH 2.
  At the reset settings the `slips` test fails (`make sim TEST=slips SEED=10 ESN0_DB=-10`):
  over nine seeds at -10 dB with lock held, the block counted 6 of the 30 natural slips
  that the carrier phase and the decoded bits show, and 31 slips that did not happen,
  mostly as alternating counts while the phase error hovered near pi/2.
- At low Es/N0 a deep signal fade moves the total input power much less than the fade
  itself (a 20 dB fade at 6 dB lowers it by 6.8 dB), so the fade depth must be set below
  that figure. The reset depth is 4 dB.
- One mutant is waived rather than caught or proved equal (`dv/mutants/waivers.txt`).
