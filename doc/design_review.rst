Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it
and who worked concrete cases through it. Each row is a fault they could show, with its
failing case, its severity, the fix taken into the design and the test or run that
covers it. Rows 12 onwards came from later reviews of the architecture, of changes to it
and of the design and flow built from it. Each covering test or run named here exists.
The simulation runs are part of ``make test``, while ``make synth`` and ``make pnr``
are release steps outside CI.

.. list-table::
   :header-rows: 1
   :widths: 4 40 6 30 20

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 1
     - PLL alone at BLT 0.001 from a 5 MHz offset with a raw loop delay of several
       blocks: the mean drive on the integrator changes sign, so the loop drifts away,
       and from 10 MHz it settles on a false lock near 8 MHz. An FLL hand-off at a few
       MHz would land in the same band.
     - high
     - Delay compensation in lcr_pll, a Smith predictor on the error using the block's
       sensitivity sum and the corrections issued since the block was rotated, shown in
       the double-precision block model before the RTL.
     - ``build/lcr_ref --pll-only --report pullin`` (serial and block); ``make sim
       TEST=pullin DF_MHZ=5`` and ``DF_MHZ=10``
   * - 2
     - BLT 0.001 with a delay of about 150 symbols: phase margin falls from 65 to 41
       degrees and the noise bandwidth grows 1.7 times, so the variance is 2.3 dB over
       (12) at BLT 0.001 and 1.0 dB at 0.0005.
     - high
     - The same compensation, with gains for the compensated loop.
     - ``build/lcr_ref --pll-only --report variance``; ``make sim TEST=variance``
   * - 3
     - A 20 dB fade over 1,920 blocks while the fast-attack AGC runs: the closed-loop
       error never reaches the fade depth, so noise goes out at full confidence.
     - high
     - Fade detector on the pre-gain power against a slow reference taken at settle and
       frozen during the fade. The reference carries 15 extra fraction bits, because a
       floored step lets it follow any slow fade down.
     - ``make sim TEST=fade ESN0_DB=6 SEED=11`` (fast and slow onsets, in FLL and TRACK)
   * - 4
     - A fade in TRACK that outlasts the holdover limit with the FLL running on noise:
       the loop can settle at the fs/2 alias, where every decoded bit is inverted and
       nothing is flagged.
     - high
     - FLL frozen in holdover, the limit only marks the frequency stale, f_fll + nu
       clamped around f_eph, coherence gate on FLL estimates.
     - ``make sim TEST=fade`` (fade past the limit with drift, bit errors counted),
       ``make sim TEST=clamp``, ``make test-fll-unit`` (gate on noise)
   * - 5
     - A 15 dB fade in TRACK: the lock detector averages noise and counts a false lock
       loss, or with the loss taken as an edge the loop stays in TRACK unlocked for good.
     - high
     - Lock detector, slip estimator and PLL_ACQ timer frozen in holdover, a grace period
       after fade end, and "unlocked for N slots" taken as a level.
     - ``make sim TEST=fade`` (fade in TRACK, no lock loss counted), ``make
       test-pll-unit`` (grace and unlock rules)
   * - 6
     - TREADY low for 8 clocks: with equal input and output rates the buffer stays full,
       latency becomes 17, and one-clock stalls every 1,000 beats ratchet into drops.
     - medium
     - Output port two beats wide, draining two per transfer while the buffer holds
       beats, base latency 8. A single beat on show under backpressure stays alone until
       taken, so recovery takes s + 1 clocks after an s-clock stall.
     - ``make sim TEST=latency``
   * - 7
     - An FLL window end in the same block as a fade: f_fll is cleared while nu is frozen,
       so the held frequency is wrong.
     - medium
     - Hand-off as an atomic request and acknowledge owned by lcr_pll, priority ENABLE,
       reacquire, fade, hand-off.
     - ``make sim TEST=handoff``; the bound assertion that f moves by exactly the last
       step
   * - 8
     - Hand-off after 2^12-symbol windows at 10 dB: 3 % of runs hand off above 2.4 MHz,
       and the last window's update was lost at hand-off.
     - medium
     - Final windows of 2^14 symbols, threshold about 1 MHz, the last estimate folded
       into the hand-off.
     - ``make sim TEST=acquire DF_MHZ=300 ESN0_DB=10 SEED=3``, ``make acquire-sweep``
   * - 9
     - Es/N0 0 dB: the AGC normalizes total power, so the signal amplitude is 0.71 and
       the tanh slope 0.38 rather than 0.63, the loop gain 0.59 times the intended one
       and the variance 1.4 dB low.
     - medium
     - Kd taken at the AGC operating point, with the same normalization in the double
       model.
     - ``build/lcr_ref --coeffs --esn0``; ``make sim TEST=variance ESN0_DB=0``
   * - 10
     - About 140,000 to 160,000 cells, past the 40,000 at which layout runs whole.
     - medium
     - Lane count as a parameter, layout at 8 lanes from the same configuration, full
       size synthesized and timed.
     - ``make synth``; ``make pnr`` at 8 lanes, unit by unit
   * - 11
     - The phase is in cycles but the gains were set as K1 and K1 K2 in radians: loop
       gain 2 pi too high and BLT 0.001 unstable, and both C models would agree with it.
     - medium
     - Gains in cycles per unit error, with the conversion in the coefficient routine.
     - ``build/lcr_ref --coeffs`` (Table I check in ``make model-check``); pull-in and
       variance runs
   * - 12
     - Loop delay of 5 blocks: delta would have to enter the lane-phase sum in the clock
       that forms it, on top of the longest sum of the datapath.
     - medium
     - delta is registered, so the loop delay is 6 blocks and the compensation sums the
       five previous corrections. The double model runs the block form with L = 6.
     - ``build/lcr_ref --pll-only --loop-delay 6``; pull-in and variance runs
   * - 13
     - Depth 6 dB, hysteresis 1 dB: the AGC settles on a scintillation peak or the
       signal returns 6 dB weaker at a usable Es/N0. The fade starts, its reference
       freezes and the fade never ends, so every lane stays erased until ENABLE is
       toggled. REACQUIRE does not help because the fade is still active.
     - high
     - At the holdover limit the fade is cleared, the AGC settles again, the reference
       is taken again and the loop enters FLL, whose coherence gate rejects noise. The
       reference is also taken again whenever lock is gained.
     - ``make sim TEST=fade ESN0_DB=6 SEED=11`` (the lasting 6 dB drop)
   * - 14
     - Full-size synthesis at 96 MHz: the loop filter held two products in series at edge
       8 (the scaled sensitivity times the newest step, then the compensated error times
       a gain shifted up to 31 places), and the recurrence from the delta register back
       to itself closed with no margin.
     - high
     - The gains are folded into the scaled sensitivity at edge 7 from configuration
       products prepared ahead, so one product of the newest step lies in the recurrence.
       The compensated error is no longer rounded or saturated on its own.
     - ``make test-pll-unit``, ``make sim TEST=modes`` (every loop step recomputed),
       pull-in and variance runs, ``make synth``
   * - 15
     - A saturated rotator output (I = Q = -512) gives c = rnd(IQ, 5) = 8192 for the lock
       detector, one past a 14-bit signed field, so it wraps to -8192.
     - medium
     - c is carried in 15 bits and b unsigned in 14.
     - the testbench compares ``pll_power_s6``, ``pll_cross_s6`` and
       ``pll_sens_sum_s7`` with the model every clock
   * - 16
     - Es/N0 of -5 dB with the reset lock thresholds: the lock statistic settles near
       0.24, under the 0.25 of the reset LOCK_OFF, so the flag clears and the loop
       reacquires.
     - high
     - None in the reset values, which suit 0 dB and above like the reset gains. The
       interface states what the thresholds mean and that firmware sets them for the
       operating point, as it sets the gains.
     - ``make sim TEST=variance ESN0_DB=-5`` (thresholds programmed for the operating
       point, lock held over 2^22 symbols)
   * - 17
     - ``LOOP_CFG.GEAR = 3`` is writable, but no gear was stated for it, so the model and
       the RTL could pick different gains.
     - low
     - The interface states that 3 acts as 0, the automatic gear, which both already
       did.
     - ``make sim TEST=modes`` (GEAR 3 in TRACK acts as the automatic gear)
   * - 18
     - LANES was allowed as any multiple of 8, but N = 24 makes the reset AGC_TARGET,
       the sum widths and the FLL window length fractional, and N = 64 overflows the
       lock-detector accumulators.
     - low
     - LANES is 8, 16 or 32.
     - ``make lint`` at 32 and 8 lanes; the testbench runs at 32 and 8
   * - 19
     - Full-size synthesis aimed 1.0 ns inside the period: the path from the block
       power through the log2, the short average and the fade reference missed the aim
       by 0.28 ns.
     - medium
     - The fade detector steps at edge 5 on registers of its edge-4 inputs, so its flag
       and events come one clock later.
     - ``make sim TEST=fade`` at 32 and 8 lanes, ``make synth``
   * - 20
     - The 8-lane build at 0 dB and -5 dB with the reset AGC tolerance of 48: the block
       power of 8 lanes is twice as noisy as that of 32, 15 to 20 % of slots fall
       outside the tolerance, and the AGC does not settle.
     - medium
     - None in the reset value, which is set for the 32-lane block. The 8-lane runs
       program 48 times the square root of 32 / N (96 at 8 lanes), and the README lists
       the reset value's limit.
     - the 8-lane runs of ``make test-top``
   * - 21
     - Natural slips at -10 dB and BLT 0.001: the averaged y^2 vector wavers on the
       negative real axis and every crossing counted a slip, so over 20 seeds the block
       matched 20 of 108 slips and counted 74 that did not happen.
     - medium
     - A crossing only arms the slip detector, a crossing back disarms it, and the slip
       counts when the vector comes out into the right half-plane on the far side.
     - ``make sim TEST=slips`` (known failure, outside the stated range),
       ``make sim TEST=phasenoise``
   * - 22
     - Review of row 21: a slip during which the lock statistic dips below LOCK_OFF.
       The flag drops at the crossing, the arm was cleared while unlocked, and the slip
       went out unflagged in a locked beat a few blocks later.
     - medium
     - Arming still needs the lock flag, but the arm is kept when it drops, so only the
       sequencer's clear, a crossing back or the exit ends it.
     - ``make sim TEST=phasenoise`` at BLT 0.0005, where lock drops during slips
   * - 23
     - Review of row 21: a forced pi step of the carrier phase leaves y^2 unchanged, so
       no estimator on y^2 can count it, although it costs one decoded bit.
     - low
     - None possible on y^2. The specification states that a carrier phase step is not
       a slip of the loop and is not counted.
     - ``make sim TEST=pijump`` (one decoded bit lost, no slip counted)
   * - 24
     - Relock after an FLL hand-off at 2.4 dB: LA and LB restart from 0 at the clear, so
       the lock flag rose on the ratio of the first two or three blocks while the loop
       was still pulling in, then dropped within 300 blocks. The fade test failed in 6 of
       20 seeds at 32 lanes and 11 of 20 at 8 lanes.
     - medium
     - The lock flag can rise only once LA and LB hold 2^LOCK_SH updates since the clear.
       ACQ_TIMEOUT must then exceed 2^LOCK_SH + 1 blocks.
     - ``make sim TEST=fade SEED=13 ESN0_DB=6 LANES=8`` (failed before the change)
   * - 25
     - Review of row 21: at the reset SLIP_SH of 6 a natural slip at -5 dB passes faster
       than the 64-block average can follow, so the vector never crosses, while a short
       average lets noise near the origin arm and count.
     - high
     - Reset SLIP_SH 3, with arming only where the new SR lies at least LB / 16 left of
       the origin.
     - ``make sim TEST=phasenoise`` at BLT 0.001 and 0.0005 (known failures, figures in
       the interface)
   * - 26
     - Review of row 25: an 8-lane build at -5 dB with SLIP_SH 3 averages over 64
       symbols, and noise arms and counts 3 to 14 slips per 2^22 symbols with no slip of
       the carrier. W is then shorter than the time the count takes.
     - medium
     - The reset SLIP_SH is 3 + log2 (32 / N), so the average spans 256 symbols and W
       1024 symbols in every build.
     - ``make sim TEST=variance SEED=5 BLT=0.0005 ESN0_DB=-5 LANES=8`` (counts judged,
       fails at SLIP_SH 3)
   * - 27
     - Review of row 24: ACQ_TIMEOUT of 2^LOCK_SH + 2 is larger than the hold-off, as
       first stated, yet times out one slot before lock can be seen, on every attempt.
       A commit that raises LOCK_SH does the same to a timeout that used to work.
     - low
     - The interface states the first slot at which lock can be seen in PLL_ACQ and that
       ACQ_TIMEOUT must cover the pull-in beyond it.
     - none beyond the ACQ_TIMEOUT exit of ``make sim TEST=modes``
   * - 28
     - Review of row 21: a crossing and an exit are judged by the new position, so a jump
       of the vector through the origin in one update can take the wrong side.
     - medium
     - None. The guard keeps arming away from the origin, where such jumps happen, and
       the residual errors are part of the measured slip accuracy.
     - ``make sim TEST=phasenoise``
   * - 29
     - Review of row 21: a fade during a slip makes the count depend on whether the
       detector was armed when holdover began, and a slip mark pending when ENABLE is
       cleared goes out on the first beat of the next stream.
     - low
     - None. Holdover erases those beats, and the stale mark is listed in the README's
       known issues.
     - not covered by a test
   * - 30
     - A COMMIT of AGC_LOOP completing at edge e that moves SETTLE_N across the settled
       count (65535 to 16 while counting in AGC, or 16 to 65535 while settled in FLL):
       the flag changed at e + 3, in the step of block B - 1, and the sequencer left AGC
       one step early.
     - low
     - The settled compare reads the active SETTLE_N, so block B's step at e + 4 is the
       first to use the new value. The checker's rule compares with the value active
       before the edge.
     - ``make sim TEST=settle`` at 32 and 8 lanes (failed before the change)
   * - 31
     - Layout of the 8-lane units: lcr_csr and the lcr_lockdet part of lcr_decide were
       synthesized, routed and proved at 32 lanes, so the routed CSR reset AGC_TARGET to
       0x440 and SLIP_SH to 3, and every proof still passed.
     - medium
     - Every routed unit and proof part takes the layout's lane count, and a proof fails
       when a kept part's instance sets a parameter that the part's own proof does not.
     - ``make pnr``
   * - 32
     - A run on a known-failure list that ends with a model MISMATCH, an X or a watchdog
       counted as its listed failure, so a fault on the slip and lock-loss paths of the
       phasenoise runs would pass CI.
     - medium
     - Each listed run carries its first FAIL line, and any other end, a pass included,
       fails the run.
     - ``make test-top`` and ``make chain-test`` (the listed runs)
   * - 33
     - Full-size synthesis aimed 1.0 ns inside the period, after a change in lcr_agc
       alone: the path from the digits of the older part of D to nu missed the aim by
       0.012 ns. TI's add, the exponent shift and the add of nu and dv lay in series, and
       the path from the lane sensitivities to HI held a product of its own after the
       lane sum, both within the run-to-run spread of the aim.
     - medium
     - nu is folded at the scale of TI into a carry-save reduction written out in the
       RTL, dv saturates on TI against a mask of KI_E, and HP and HI are written out as
       rows of the gain products' digits. The values are the same in every bit.
     - ``make synth``, ``make test-pll-unit`` (loop filter corners at every exponent)

looper-FE
---------

The looper-FE architecture was reviewed in the same way before design work, by a reviewer
who had no part in it and who worked the cases with small block models of its own
(raised-cosine response with roll-off 0.5, 15 blocks of loop delay). Rows F1 to F6 are its
findings, and F7 came from a later review of the design. The double-model figures named
here are in ``lfe_architecture.rst``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 6 30 20

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - F1
     - DUAL from the SOP [[1, j], [j, 1]] / sqrt(2) with identity taps: z_x = (s1 + j s2)
       / sqrt(2) has constant modulus, so the CMA error is zero and the taps never move.
       Crosstalk stays at 0 dB while the determinant monitor and the dispersion report a
       healthy matrix. Over 12 random SOPs the crosstalk was -0.8 to -19 dB.
     - high
     - In DUAL each row also climbs the normalized differential non-circularity of its
       output, and the convergence flag takes it in. Shown in the double model before the
       lfe_cma RTL, with that SOP among the tests and the acquisition seeds.
     - ``build/lfe_ref --report separation --sop j`` and ``--sop rand`` at 0 and 10 dB,
       with ``--sep off`` showing the failure; ``make lfe-sim TEST=sop MODE=dual``
       (``sop_dual_1``); ``make chain-sim TEST=dual``
   * - F2
     - MAX_STEP 1 at +100 ppm (0.82 steps per clock) in the 400 kHz acquisition gear: the
       type-2 overshoot drives nu past one step per block, the backlog round(phi) - code
       grows to thousands of steps and 5 of 60 seeds never lock within 2^14 blocks.
     - high
     - Anti-windup: phi is saturated to the applied code plus or minus MAX_STEP, and nu
       to plus or minus MAX_STEP, so the code equals round(phi) after every update.
     - ``build/lfe_ref --report pullin --max-step 1`` with and without
       ``--no-anti-windup``; ``make formal`` (``lfe_timing_loop``); ``make lfe-sim
       TEST=maxstep`` at MAX_STEP 1, 2 and 3
   * - F3
     - Chain at -5 dB in SINGLE with the gate waiting for polarization convergence: the
       aligned dispersion is 0.49 of R^2 at -5 dB against 0.15 at 10 dB, so the flag never
       settles, the gate closes and looper-CR reacquires on missing beats.
     - high
     - Convergence only opens the gate, which stays latched until IDLE, REACQUIRE or a
       return to T_ACQ. The timing-lock reset thresholds hold lock from -5 dB up.
     - ``make chain-sim TEST=lowsnr`` (``chain_lowsnr_reset`` in CI); the gate latch
       assertions of ``lfe_cma_checker``
   * - F4
     - 10 dB, tracking at 50 kHz: the integrator makes the code dither between two steps
       with variance f(1 - f) q^2 (q^2 / 6 on average), and the drift inside a beat adds
       (0.82 q)^2 / 12 at 100 ppm, so the jitter came out 1.4 to 1.6 dB over the stated
       theory and no design could meet the target.
     - high
     - The jitter target splits into the loop's phase demand against the linear theory,
       and the sampling phase against that theory plus the code term.
     - ``build/lfe_ref --report jitter`` at -5 to 10 dB, 50 and 200 kHz, 0 and 100 ppm
   * - F5
     - Acquisition gear at 100 kHz from +100 ppm: pull-in took 38,000 to 41,000 blocks,
       2.4 times the 2^14 of the acquisition target.
     - medium
     - Acquisition gear 200 to 500 kHz, 400 kHz at reset, and the acquisition target taken
       at the reset settings.
     - ``build/lfe_ref --report pullin --bl 400e3`` over 60 seeds at +-100 ppm; the
       acquire runs of ``make lfe-test-top``
   * - F6
     - DUAL converged, firmware writes MODE = FROZEN and COMMIT: the tap shadows were never
       written, because writes were refused outside FROZEN, so the commit loads the reset
       taps and looper-CR sees zero output or a rotated mixture.
     - medium
     - Outside FROZEN the tap shadows follow the live taps, and tap writes are accepted
       while the shadow mode is FROZEN, so one commit applies both.
     - ``make lfe-sim TEST=frozen``; ``make formal`` (``lfe_csr``)
   * - F7
     - HOLD_CFG.LIMIT 3, a lasting 20 dB drop in T_ACQ with ``s_axis_tvalid`` low from 2
       to 4 clocks before the fade flag: the holdover limit acts in a missing beat and
       restarts through IDLE, as sequencer rule 9 allows, but the missing-beat assertion
       required the state to hold and stopped the run.
     - low
     - The assertion allows the step from HOLDOVER to IDLE that raises the hold-limit
       flag, and the fade-end assertion requires that step to go to IDLE.
     - ``make lfe-sim TEST=holdgap`` at 32, 8 and 4 lanes (failed before the change)
