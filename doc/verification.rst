Verification
============

looper-CR has one testbench, ``lcr_tb``, which drives ``lcr_top`` and a bit-exact
fixed-point C model of the whole block with the same inputs every clock and compares
them every clock. The comparison covers every top-level output and the unit-boundary
signals listed in ``architecture.rst``, so a mismatch names the first unit that differs.
The model is written from the specification by verifiers who do not read the RTL, and
where the two disagree the specification decides. A C channel model produces the input
stream, and a double-precision model at the symbol rate reproduces the loop of the DPLL
design reference for the theory checks. Bound SystemVerilog checkers hold the concurrent
assertions of every unit and of the top, and they run in every simulation.

Models
------

=================  ===============================================================
model              purpose
=================  ===============================================================
channel            differential BPSK, AWGN (Es/N0 over total complex noise power),
                   offset and piecewise-linear Doppler, Wiener phase noise, fades, a
                   forced pi jump, 8-bit ADC quantization
fixed point        cycle-stepped model of all units, the CSR and the output buffer,
                   compared with the RTL every clock
double precision   the reference's serial loop and the block form with loop delay L,
                   with and without delay compensation, for (8), (9), (12) and the
                   critical Es/N0
coefficients       K1, K2 and register codes from BLT, damping and the detector slope
                   at the AGC operating point
=================  ===============================================================

Tests
-----

Every test is self-checking and runs with a fixed seed. ``make test`` runs the model
self-checks and the short top-level runs, and ``make sim TEST=name`` runs one test with
its full parameters.

``make test-top`` starts the CI runs and the 20 seeds of the sweep side by side, as many
at a time as the machine has cores (``TB_JOBS`` sets another count). Every run keeps its
log in ``build/tb``, and what ``make sim`` printed for it goes to ``build/tb/ci``. At the
end the target prints the lines of every failed run and ``N passed, M failed``, and it
fails if any run did.

===========  =====================================================  =================
test         what it checks                                         target or row
===========  =====================================================  =================
smoke        AGC settling, FLL hand-off, lock, decoded bits equal   chain
             to the sent bits after lock, every clock equal to the
             model; also run from a random register state
latency      latency of every beat, stalls of 1 to 8 clocks and     1, row 6
             the return to base, overflow with the drop counted
             and flagged, sparse single-clock stalls with no drop
errors       missing beat, COMMIT mid-traffic with every unit       invariants
             switching at block B, APB wait states during a
             commit, ENABLE off and on, REACQUIRE, gear shift, W1C
             racing an event
reset        reset mid-traffic and an access and a beat in the      reset rules
             first cycle after it, reset during pull-in
pullin       PLL alone at BLT 0.001 from 5 and 10 MHz, against (8)  4, row 1
variance     phase-error variance against (12) at BLT 0.0005 and    3, rows 2 and 9
             0.001, Es/N0 0 to 10 dB, lock held at -5 dB over       slip counts
             2^22 symbols, and at every Es/N0 the block's slip      (``interface.rst``)
             counts matched to slips of the carrier within W, so
             a false count fails the run
acquire      FLL acquisition from plus and minus 300 MHz at 10 dB,  2, row 8
             lock within 2^18 symbols of AGC settling; the sweep
             (``make acquire-sweep``) runs 20 seeds over the range
doppler      segment start and gear shift in one block, a V         corner cases
             profile through closest approach with no slip, a late
             segment, a push to a full queue, a flush on the
             head's edge, a commit and a segment start in one
             block
handoff      the hand-off colliding with a fade, a missing beat,    row 7
             REACQUIRE and ENABLE cleared, f moving by exactly the
             last step
clamp        FLL and PLL held at a small FREQ_CLAMP, never          row 4
             settling beyond it, lock after release
fade         fast and slow 20 dB fades in FLL and in TRACK, no      rows 3, 4, 5, 13
             lock loss counted, a fade past the holdover limit
             with drift, a lasting 6 dB drop ended by the limit
pijump       a forced pi phase jump costs exactly one decoded bit   corner cases
misc         resets in FLL, PLL_ACQ and HOLDOVER with an access     reset rules
             and a beat in the first cycle after each, W1C and
             masks of the new interrupt bits, PPS capture value
             and delay
modes        register walk, gears forced in mid-stream (GEAR 3      cover points
             acting as the automatic gear), the linear detector,
             reacquire and a fade in PLL_ACQ, a positive and a
             negative slip counted and flagged, a lock loss and
             the return to FLL after UNLOCK_N slots
slips        natural slips at -10 dB and BLT 0.001 with the reset   3
             slip settings and lock held, counted from the carrier
             phase (with direction) and from the decoded bits,
             which the block's slip counters must equal
phasenoise   natural slips from laser phase noise at -5 dB, BLT     slip counts
             0.001 and 0.0005, reset slip settings, lock            (``interface.rst``)
             thresholds set for phase noise, at least ten slips
             per run with lock held: every slip with no other
             within 4 * 2^SLIP_SH blocks (32 at reset) seen in the
             decoded bits between its pi/2 crossing and the
             tracked slip, and counted once with its direction,
             in the counters and the tuser marks, and no count
             without a slip
settle       a SETTLE_N commit that raises the settled flag in AGC  commit rules
             and one that lowers it in FLL, with STATUS read after
             every edge up to e + 10, the flag changing exactly at
             e + 4 and AGC left at e + 5, then 200 random commits
             of TOL and SETTLE_N on a noisy stream
===========  =====================================================  =================

The unit testbenches of lcr_pll and lcr_fll (``make test-pll-unit`` and
``make test-fll-unit``) drive those units alone at the corners that traffic seldom
reaches (saturation and wrap of every loop quantity, commits in mid-stream, every
sequencer rule) and compare them every clock with the model's own functions. The lcr_pll
bench forms the loop step, the lane products s, b and c and the sum S again in its own
arithmetic, so the model is checked beside the unit. The FLL
bench also measures the estimator's bias and spread against a double-precision
squared-differential estimator for windows of 2^8 to 2^14 symbols, and the coherence
gate on clean signals and on noise.

A seed of the lcr_pll bench fails when one of its corners was never reached. For the loop
filter these include every KP_E and every KI_E in a loop step, dv saturated high and low
and at every KI_E from 21 to 31, dv at exactly 2^47 and -2^47, the rounding carry into
bit 29 of ``TI 2^KI_E`` at every KI_E below 29, nu wrapped both ways at KI_E 29 or less
and at 30 or 31, the integrator step clamped high and low, and a hand-off that wraps nu.
Two regimes of the bench serve them. One holds S at its floor with gains that settle D
just below its limit, and the other gives valid slots after five invalid ones, where D
is 0 and TI is set by E alone.

dv cannot saturate below KI_E 21 through the ports of lcr_pll, because |S| <= 2^17,
|E| <= 2^18 and |D| <= 9 2^21 keep |TI| below 2^56, so the bench asks for no saturation
there. For the same reason TI and TP never come near the 61 bits that
``architecture.rst`` allows. The bench does not reach a dv that only the rounding carry
lifts onto 2^47, which needs ``TI 2^KI_E`` within 2^28 below 2^76 and so an exact D.

A run that fails today stays in the suite. It is named in ``TB_KNOWN_FAIL`` in
``dv/tb/tb.mk`` and in the README's known issues, and ``make test-top`` reports it apart
from the others. Beside the list, ``dv/tb/tb.mk`` holds the first FAIL line of each listed
run, and the run counts as a known failure only when its test ends on exactly that line,
with no MISMATCH, no error from the simulator or an assertion, no unknown value and no
watchdog (``scripts/known_failure.py``). Any other outcome fails the suite, a pass or a
missing log included, because a listed run must still catch a fault that corrupts data
and the list must not go stale.

The listed runs are those of the slip estimator. In ``slips_10`` at -10 dB, below the
estimator's range, the block misses 2 of 3 natural slips and counts 4 that did not
happen. At -5 dB ``phasenoise_1`` misses one of its 16 slips with lock held, and
``phasenoise_16`` counts all 19 of its slips but loses lock 5 times (``interface.rst``
gives the figures). The runs still compare the RTL with the model every clock, and they
agree.

Counter saturation cannot be reached by traffic in simulation. It is covered by the
formal proof of the register block.

Reduced-size runs
-----------------

Layout runs at 8 lanes, so the testbench also runs the 8-lane build, against the model
at 8 lanes every clock. ``make sim TEST=name LANES=8`` selects it, and the default stays
at 32. The symbol rate is then 768 MBaud, a quarter of the full block's. The tests derive
their settings from the lane count: offsets written into a test scale with the symbol
rate and Doppler rates with its square, so a run keeps its figures per symbol, and block
counts, bit-error bounds, soft-value sums and the AGC tolerance follow N. Offsets given
on the command line are taken as they are, in Hz.

``make test-top`` runs these 8-lane runs beside the 32-lane ones, each with the bounds of
its 32-lane counterpart:

===============  =========================================================================
run              settings at 8 lanes
===============  =========================================================================
smoke            2^17 symbols at 10 dB, and 2^16 from a random register state
latency          stalls of 1 to 8 clocks, overflow and drops, 20,000 clocks of sparse stalls
errors           a missing beat, COMMIT mid-traffic, wait states during a commit, W1C races
reset            reset mid-traffic with an access and a beat in the first cycle after it
pullin           PLL alone from 2.5 MHz at BLT 0.001, 176,000 symbols by (8), the same
                 count as 10 MHz at 32 lanes
variance         BLT 0.001 at 10 dB over 2^20 symbols, and lock held at -5 dB over 2^20
                 with no false slip count at the reset SLIP_SH of 5
acquire          plus and minus 75 MHz, the same share of fs/4 as 300 MHz at 32 lanes
doppler, clamp,  as at 32 lanes, with offsets, clamps and ramps scaled
handoff, fade,
pijump
misc, modes,     as at 32 lanes
nco, settle
===============  =========================================================================

The acquisition sweep and the statistical variance runs at 0 dB and at BLT 0.0005 run at
32 lanes only. The sweep's plus and minus 300 MHz lie beyond fs/4 (192 MHz) at 8 lanes,
where the FLL is ambiguous, and the 75 MHz runs above cover its range at that size. The
coverage build and the mutant runs also stay at 32 lanes, as do the unit testbenches of
lcr_pll and lcr_fll, whose lane count is their own.

The loop gains do not depend on N, as ``architecture.rst`` explains, so the 8-lane runs
program the same KP, KI and COMP codes. AGC_TARGET is the one register whose reset
value follows N, and the testbench expects 0x3C0 at 8 lanes.

Netlist simulation
------------------

``make gls`` synthesizes ``lcr_top`` at 8 lanes and runs the smoke test on the netlist
with the kit's cell models, without their timing, compared with the model every clock
at the ports. A define selects the testbench's netlist mode, which leaves out the bound
checkers and the comparison of unit-boundary signals, because neither exists in a flat
netlist, and says so in the log. Three inner signals that the test waits on (the AGC's
settled flag, the lock flag and the sequencer state) are taken from the model in that
mode. The run is made twice, once with every register of the cell models starting from
a random value and once from unknown values. From the first clock after reset release
the testbench checks that ``m_axis_tvalid``, ``m_axis_tkeep``, ``pready``, ``pslverr``
and ``irq`` are known, and the first output beat must equal the model. The netlist is
the whole block synthesized at once, not the unit netlists of layout, which the
equivalence check ties to the RTL instead.

Formal proofs
-------------

The output buffer, the register block and the Doppler segment queue are also checked
with SymbiYosys (``make formal``). Each harness in ``dv/formal`` drives its unit's inputs
freely after a reset at the start, keeps a small reference of what ``interface.rst``
promises and asserts at every clock that the unit agrees with it. All three proofs are
by k-induction, so they hold at any distance from reset. The same properties run in
every simulation as concurrent assertions, from ``lcr_obuf_props``, ``lcr_csr_props``
and ``lcr_doppler_props`` beside the designers' checkers. A job passes only with a zero
exit and PASS in its status file. The times in the table are those of the last
``make formal``, which took 53 s in all.

===========  ===========  =============  ======  =====  =========================================
unit         size         mode           depth   time   covers
===========  ===========  =============  ======  =====  =========================================
lcr_obuf     LANES = 8    k-induction    6       6 s    order, no loss or repeat, drops,
                                                        stability, progress bounds, held beats
lcr_csr                   k-induction    12      39 s   wait states, commit window, command
                                                        pulses, refused push, decode,
                                                        interrupts, counters
lcr_doppler               k-induction    1       6 s    order, count, full and empty, flush,
                                                        flush with push, applied and late
                                                        timing, ramp, stored segments
===========  ===========  =============  ======  =====  =========================================

For the output buffer the harness writes a tag into every beat: the beat's number among
the kept beats, a poison bit on a beat that a full, undrained buffer must drop, and
whether ``gap_out`` is expected on it. Every beat presented must carry the next number
(the upper half the one after) and the ``gap_out`` of its tag, so a lost, repeated,
reordered, corrupted or wrongly kept beat fails. The proof also covers the count (never
above 8), ``tvalid`` low in reset, one or two beats presented as the count and the stall
rule require, stable ``tdata``, ``tuser`` and ``tkeep`` under backpressure, ``dec_drop``
after every drop, and the sticky overflow. Two progress bounds are proved. With
``tready`` high for five clocks in a row, every beat written before them has left (four
are not enough, because the transfer that ends a stall may take a single beat). The count
never exceeds a stall debt plus one, where the debt grows by one for each clock with
``tready`` low and shrinks by one for each later clock with ``tready`` high.

Because the beats held inside the buffer are not visible at the ports, the harness reads
the buffer's registers and ties them to its reference with these invariants:

* The count equals the kept beats written minus the beats taken, modulo 32.
* The read pointer equals the beats taken, modulo 8.
* The stall flag is set exactly when a stall began with one beat shown.
* The pending ``gap_out`` flag equals the reference's.
* The entry at offset k from the read pointer, for every k below the count, holds the
  beat tagged with the sequence number of the oldest beat plus k.

Entries outside the count are left free. Induction needs six clocks, because the first
progress bound looks back over five. For example, with the read pointer at 6 and a count
of 3, slots 6, 7 and 0 must hold three consecutive tags and slots 1 to 5 may hold anything.

For the Doppler unit each pushed segment carries its sequence number in the low bits of
its frequency, so a lost, repeated or reordered segment shows up as a wrong value when it
is applied. The harness writes its own copy of every segment at the push count modulo 8,
which is where the unit's tail points, and asserts that the head and tail pointers equal
the reference's, that every slot from head to tail equals the copy and carries the head's
tag plus its offset (so the tags held are distinct and increasing), and that the
two halves of the split accumulator match the reference ramp, the lower half one step
ahead together with its carry. With these the proof closes at one clock. The harness
assumes the CSR's guarantee that no push without a flush arrives while the queue is full.

In simulation the same invariants are checked against a shadow copy of the real beats and
segments, written at the same slots. The facts about the harness's own tags have no
simulation twin, because simulation carries no tags.

For the register block the APB master is assumed legal. The proof covers the commit
request in the clock after a COMMIT write and never otherwise, COMMIT_BUSY for exactly 8
clocks, no COMMIT while busy, shadow and CMD writes held while busy and completing after
at most 8 wait states, no other wait states, ``pslverr`` exactly on unmapped accesses and
read-only writes, the REACQUIRE and OVF_CLEAR pulses, INT_STATUS and INT_ENABLE with an
event winning over a W1C of its bit, ``irq``, and the five counters against a saturating
reference cleared by CNT_CLEAR. Because the proof is inductive, this includes counters
at 0xFFFFFFFF, which no simulation reaches.

Coverage
--------

``make coverage`` builds the same testbench under Verilator with line, branch and user
coverage and assertions on, runs every CI run of the testbench, merges the data and
reports the RTL's figures (``dv/coverage/cov_report.py``). Branches are the arms of
every if, case and ``?:`` that Verilator marks. The generated constant tables and the
constant functions of ``lcr_lane_phase`` (which only run while the design is elaborated)
are excluded, each rule with its reason in ``dv/coverage/exclusions.txt``. The cover
points in ``dv/coverage/lcr_cover.sv`` are the sequencer states and transitions,
holdover from and back to each state, gears and detectors, output-buffer levels, drops,
missing beats, Doppler segments on time and late, a refused push, the hand-off, the
clamp, fades, lock changes and slips in both directions. The run fails under 90 % or on
a missed cover point. The last run measured 98.8 % of lines, 97.3 % of branches and 51 of
51 cover points.

Mutants
-------

The deliberate test bugs are one-line faults in copies of the RTL, listed in
``dv/mutants/mutants.tsv`` with the old text, the new text and the tests that must
catch them. ``scripts/mutants.py`` drew the lines with ``shuf`` across the units, about
half in control logic, and took each fault from a fixed list of operators. ``make
mutants`` applies each row to a copy of ``rtl/`` in ``build/mutants`` and runs its
tests until one fails. A row passes when a test fails on it (a cycle watchdog counts,
a build error or a time-out does not) or when ``eqy`` proves the changed module equal to
the original. Two rows whose copies did not build left the table, and a third left when
its line went with a generate branch of ``lcr_lane_phase`` that no row count reaches.
Three more lines were drawn in their place. Later work on the timing rewrote six more
rows' lines (one in ingress, one in the AGC, three in the register block and one in the
FLL), and six lines were drawn in the same units in their place. The row on the old
slip condition of lcr_lockdet left when the slip rule replaced that line, and one control
line of lcr_decide was drawn in its place (row 41, in the output buffer's full flag).

In the last run, 25 of the 30 rows were caught by a test, four were proved equal by
``eqy`` (saturation compares moved onto the limit value itself, which give the same
result, and a zero extension made wider before a truncated product), and one is waived
in ``dv/mutants/waivers.txt`` with its reason. The tests that caught the faults include
the top-level runs, the lcr_pll unit testbench (a tanh address clamp) and the formal
proof of the register block (a snapshot loaded outside a read). The ``nco`` test was
written for a surviving fault of one phase LSB in the lane-phase sum, which random
traffic does not reach.

Assertions
----------

The checkers in ``dv/checkers`` are bound to their units. They check the APB and output
stream handshakes, the output buffer (count, order, stability under backpressure, drops
only when full), fixed latency, the commit window and marker, phase continuity of the
NCO at every block boundary, and the loop invariants of lcr_pll (delta zero outside the
tracking states, the integrator held).

Release 1.0
-----------

Release 1.0 was checked on one build with these runs, each of which passed:

=========================  ===================================================================
run                        what it showed
=========================  ===================================================================
``bash .ci/run``           lint, the model self-checks, the unit testbenches, 46 top-level runs
                           and the 20-seed acquisition sweep, elaboration, coverage, the three
                           proofs and the 30 mutants, on a clean clone with an empty HOME
``make synth``             96 MHz met at 32 lanes with 1.0 ns held back
``make gls``               the smoke test on the 8-lane netlist from random and from unknown
                           register values
``make -j4 pnr``           every unit laid out at 8 lanes (lcr_pll in two runs), each under
                           40,000 cells with no violation at either corner, and every routed
                           netlist proved equal to its RTL
=========================  ===================================================================

The three runs in ``TB_KNOWN_FAIL`` failed as listed there, on slip counts and on lock
at -5 dB under laser phase noise, and they are in the README's known issues. Not run for
the release: the full-size netlist was neither laid out nor proved equal to the RTL, the
netlist was simulated with the smoke test only, and no DRC or LVS deck beyond the
router's own checks was run on the layouts.

looper-FE
---------

The front end has its own testbench, ``lfe_tb``, built the same way as ``lcr_tb``. It
drives ``lfe_top`` and the bit-exact C model of the front end with the same inputs every
clock and compares them every clock. The channel model makes the ADC beats from the phase
code that the block presents, so the timing loop is closed in simulation, and the
double-precision models give the loop and adaptation figures of
``lfe_architecture.rst``. Bound checkers hold the concurrent assertions of every unit and
run in every simulation. A chain testbench runs the front end into looper-CR.

The targets that the tests refer to are the specification's:

======  =================================================================================
target  requirement
======  =================================================================================
1       latency fixed and at most 12 clocks from ADC beat to output beat, the same for
        every beat
2       with the reset settings, timing lock and polarization convergence within 2^14
        blocks of level settling, for any initial sampling phase, up to plus and minus
        100 ppm, a random SOP, up to plus and minus 300 MHz of carrier offset, 10 dB and a
        synthesizer latency of 8, over 20 seeds in SINGLE and 20 in DUAL (one of them the
        SOP [[1, j], [j, 1]] / sqrt(2))
3       rms error of phi against the true symbol phase within 1 dB of the linear theory,
        and rms sampling error within 1 dB of that theory plus the code term, at -5, 0, 5
        and 10 dB, tracking at 50 and 200 kHz, at 0 and 100 ppm
4       with the SOP turning at 10 krad/s at 0 dB, output MER within 0.5 dB of a static
        SOP, and in DUAL at 10 dB crosstalk below -20 dB
5       output MER within 0.5 dB of the ideal receiver at 0 and 10 dB, SINGLE and DUAL
6       looper-CR behind the front end (SINGLE, +100 ppm, random SOP) meets its
        acquisition target at plus and minus 300 MHz and holds lock at -5 dB, BLT 0.0005
        over 2^22 symbols
7       96 MHz at the slow corner at full size with 1.0 ns held back, and layout at a
        reduced lane count with every run under 40,000 cells
======  =================================================================================

Rows F1 to F6 are those of the looper-FE part of ``design_review.rst``.

Models
~~~~~~

================  =========================================================================
model             purpose
================  =========================================================================
channel and       PDM or single-polarization differential BPSK through a raised-cosine
synthesizer       response, a unitary Jones matrix (fixed, random or turning), carrier offset
                  and phase noise, fades, per-converter AWGN, scale, DC offset, 8-bit
                  clipping and skew, a symbol-rate offset, and the synthesizer that applies
                  the block's phase code to the beat L clocks later. It also gives the
                  timing truth and the sent data of every beat (``lfe_channel.c``).
double precision  the timing loop at the block rate with its whole delay (``lfe_double.c``),
                  and the butterfly with CMA and the separation term (``lfe_double_cma.c``),
                  for K_u, S_u(0), pull-in, jitter, lock statistics, separation, MER and
                  the reset settings
coefficients      Kp, Ki and their register codes from BL, xi and K_u (``lfe_coeffs.c``)
bit-exact         every unit, the CSR and the top, stepped once per clock and compared with
                  the RTL every clock over DPI (``lfe_fx_*.c``, ``lfe_fx_dpi.c``)
================  =========================================================================

``build/lfe_ref`` holds the double-precision models and the coefficient routine, and
``make lfe-model-check`` runs its self-check (``build/lfe_ref --self-check``, the table
in ``lfe_architecture.rst``, Timing loop model, Self-check). ``make lfe-model-fx-check``
runs the self-test of the bit-exact model against the reset values and addresses of
``rtl/include/lfe_regs.vh``, and also builds every model source as C++, because Verilator
compiles DPI code that way.

Testbench
~~~~~~~~~

Every clock the source hands the channel the phase code that the block presents in that
clock, and the channel applies it to the beat it makes L clocks later (``SYNTH_LAT``, 8
unless set). That beat goes onto ``s_axis`` unless the test skips it as a missing beat. A
code that is unknown out of reset is taken as 0 and counted, and any such cycle fails the
run. The loop in simulation is therefore the loop of the receiver, with the block's 7
clocks and the synthesizer's L.

The comparison steps the model at every clock edge with the inputs of the cycle that ends
there. Every cycle it compares ``m_axis_x`` and ``m_axis_y`` (``tvalid`` always, ``tdata``
while valid), ``phase_code``, ``pready`` and ``irq``, and out of reset ``pslverr`` and
``prdata``. Out of reset it also compares the unit-boundary signals of
``lfe_architecture.rst`` through hierarchical references. The sample vectors
``ing_smp_s2``, ``pol_zx_s5`` and ``pol_zy_s5`` and the block powers are compared only for
slots that the model has valid, because invalid slots carry no data. A mismatch names the
differing signal (the lane or converter sample of a vector), and the run stops four
clocks after the first mismatch. ``NOMODEL=1`` turns the comparison off, which the long
runs use.

The scoreboard checks the output against the channel's truth, independently of the
model. An output beat belongs to the ADC beat exactly 6 clocks earlier, so every valid
output beat must have a delivered input beat there, and its lanes are decoded
differentially against the symbols of both tributaries in that beat. At 8 dB and above
a beat that decodes against neither fails the run. The bit errors of each output against
its better tributary must stay within a bound, differential BPSK 3 dB below the operating
point plus five standard deviations, so a wrong tributary, lane order or latency fails on
half the bits. The sampling error of every input beat is taken from the channel's truth
in code steps.
Every clock out of reset the code may move by at most 3 steps modulo 128 (MAX_STEP in the
``maxstep`` test), and in reset no output beat may be valid and ``pready`` must be low.

``make lfe-sim TEST=name`` runs one test. ``SEED``, ``MODE`` (single or dual), ``LANES``
(32, 8 or 4), ``ESN0_DB``, ``PPM``, ``DF_MHZ``, ``MAX_STEP``, ``SYNTH_LAT`` and ``NBLK``
(blocks of decoding) set the run, ``NOMODEL=1`` turns the comparison off and ``XINIT=1``
starts every register of the block from random values. A run passes only with a zero exit
and a PASS line in its log in ``build/lfe_tb``. ``make lfe-test-top`` starts every CI run
of ``dv/tb/lfe_tb.mk``, as many at a time as ``LFE_TB_JOBS`` (the core count unless set),
and prints ``N passed, M failed``.

Tests
~~~~~

Every test is self-checking, runs with a fixed seed and ends with the checks above. The
CI run names are those of ``LFE_TB_TESTS`` and ``LFE_TB_TESTS_SMALL`` in
``dv/tb/lfe_tb.mk``, where each run's settings are written.

========  ==========================================================  ==================
test      what it checks                                              target or row
========  ==========================================================  ==================
smoke     SINGLE and DUAL at 10 dB: the gate opens within 2^14        2, F5
          blocks of the level settling (four times that below
          10 dB), the decoded bits meet the bound, X carries the
          sent tributary in SINGLE and X and Y carry different
          ones in DUAL, rms sampling error under 1/8 symbol at 32
          lanes (times sqrt(32 / N) at N lanes, at most 1/4
          symbol), no Y beat in SINGLE, STATUS in T_TRACK with
          every lock, gate and convergence bit, no missing beat,
          lock loss or fade counted. The acquire runs start from
          plus and minus 100 ppm and up to plus and minus 300 MHz
          (one with a synthesizer latency of 2), the low runs at
          -5 and 0 dB, the long runs over 65,536 blocks, and
          ``xinit_3`` from random register values. ``sep_dual_3``
          runs with MU_SEP 4, and ``rho_dual_2`` with RHO_ON at
          180/256, where the flag waits for the rho averages
          rather than the hold-off
latency   every valid output beat leaves exactly 6 clocks after a     1
          delivered beat and decodes against it, with runs of one
          or two missing beats every 37 to 60 clocks, each run
          making exactly one gap and every missing beat counted in
          CNT_MISSING
missing   one missing beat is counted, raises MISSING and makes one   errors and limits
          gap without a state change, a run under HOLD_CFG sets no
          STALE, no HOLD_LIMIT and no lock loss, and a run past it
          sets STALE, enters T_ACQ exactly 8 clocks after the
          stream resumes, raises HOLD_LIMIT and closes the gate,
          and STALE clears in T_TRACK
skew      converters 3, 0, 7 and 5 samples late with DC offsets of    deskew and DC
          -20, 10, 30 and -5 codes decode once DESKEW delays each     removal
          to 7, every DC estimate comes within a code of its
          offset, and one missing beat costs two output beats
clip      with a DC offset of 100 codes the clip counters equal the   clip and
          clipped codes of the delivered beats, and with FROZEN taps  saturation
          of exactly 3 the saturation counters equal the output       counts
          components at the rails
fade      a 15 dB fade in T_TRACK: HOLDOVER, nu frozen and the code   holdover
          moving by exactly nu per block within a step, rms
          sampling error under 64 steps through the fade, return to
          T_TRACK without a gap, a lock loss or a second fade
          counted; a fade in T_ACQ returns to T_ACQ; a lasting
          10 dB drop with HOLD_CFG at 600 goes to IDLE at exactly
          the 601st step in HOLDOVER with HOLD_LIMIT and a gate
          clear, then to LEVEL with the fade flag clear, never
          sets STALE or FADE_END, and acquires again at the lower
          level
lockloss  nu matches the symbol-rate offset within 0.02 steps plus    sequencer
          5 %, REACQUIRE keeps nu, enters T_ACQ and closes the gate
          without counting a lock loss, and with the thresholds out
          of reach T_ACQ follows exactly UNLOCK (100) blocks after
          the flag fell, counted and flagged
enable    ENABLE clear stops the output in the next cycle, IDLE       sequencer
          holds the code for 300 clocks with taps and nu at 0, and
          the block acquires again after ENABLE
collide   three passes of one stimulus from reset: a fade alone       requests that
          returns to T_TRACK, REACQUIRE in the step of the fade       meet
          start enters T_ACQ and HOLDOVER one block later and
          returns to T_ACQ, and a lock loss completing in that step
          gives HOLDOVER in the same step and returns to T_TRACK;
          then REACQUIRE in HOLDOVER makes the return an entry,
          ENABLE clear in HOLDOVER goes to IDLE with STALE and the
          gate clear, and a commit with ENABLE cleared still
          completes and applies
holdgap   a lasting 20 dB drop in T_ACQ at 20 dB with TLOCK_CFG       sequencer
          0x0003040A and HOLD_CFG at 3, where ``s_axis_tvalid``
          falls for good 2, 3 or 4 clocks before the fade flag
          rises, and once without the gap. HOLDOVER follows the
          flag by one clock, IDLE comes at exactly the 4th step in
          HOLDOVER, whose beat is missing, with HOLD_LIMIT and a
          gate clear, and LEVEL at the next step with the fade,
          settled and lock flags clear. Without beats LEVEL and the
          code then hold for 200 clocks, every missing beat is
          counted and STALE and FADE_END are never set
sop       DUAL from [[1, j], [j, 1]] / sqrt(2) separates the two      F1, 4 (decoding
          tributaries; firmware then copies the X row into the Y      only)
          row through FROZEN, and with DUAL resumed the monitor
          re-initializes the Y row between COUNT - 6 and COUNT + 8
          clocks later, counts and flags it, and the separation
          comes back. In SINGLE from a Y-heavy SOP the starting
          taps are the swapped identity and X carries the tributary
maxstep   MAX_STEP 1, 2 and 3 at plus and minus 100 ppm: no code      F2
          move beyond MAX_STEP, code wraps within a factor of two
          of the offset's, decoded bits and sampling error within
          their bounds
frozen    FROZEN from a converged DUAL with one commit holds the      F6
          taps in use, which stay put over 2,000 clocks with X
          keeping its tributary, and firmware taps with the rows
          swapped make X and Y trade tributaries
modes     SINGLE keeps the Y row the complement of X within 4 LSB     modes
          and sends no Y beat, a commit to DUAL separates without a
          gap in X, and SINGLE again keeps X on its tributary
commits   24 commits of gains, DESKEW, CMA_CFG and LEVEL_CFG in       commit
          traffic each complete with COMMIT_DONE, and a commit whose
          block B is a missing beat applies from block B (UNLOCK 7,
          T_ACQ exactly 7 blocks after the flag fell)
settings  in DUAL under traffic, with the model compare on (the       tap rules, monitor,
          test fails without it): SING_CFG with FRAC 0 never fires    flag hold-off,
          and with FRAC 255 and COUNT 0 fires on equal rows,          commit
          CMA_CFG changed in flight, the flag falls with DISP_ON
          and DISP_OFF at 0 and then stays down for 600 blocks with
          CONV_SH 15 and rises with CONV_SH 4, a fade, SINGLE and
          back, mode 3 shown as FROZEN with taps of -2048 loaded as
          -2047, and steps of 2^-1 driving taps to their bounds
reset     reset values at power-on, reset in T_ACQ and in T_TRACK     reset rules
          with the outputs and ``irq`` low at once, the code 0 in
          reset, an access across the end of reset with 2 or more
          wait states, an access without wait states and a beat in
          the first cycle after it, and lock again
regs      register walk (RW fields, read-only writes refused, tap     registers
          writes refused outside FROZEN and accepted in it), six
          unmapped addresses, byte strobes, COMMIT_DONE with
          ``irq`` and its W1C, and a shadow write held through a
          commit and not lost
========  ==========================================================  ==================

The reduced builds run part of the suite against the model at 8 lanes (``smoke``,
``xinit``, an acquire run, ``latency``, ``fade``, ``maxstep``, ``reset``, ``regs``,
``settings`` and ``holdgap``) and at 4 lanes (``smoke``, ``xinit``, ``missing``, ``skew``,
``maxstep``, ``regs``, ``settings`` and ``holdgap``), with
the same bounds. The testbench scales ``DF_MHZ`` by N / 32, so that an offset keeps its
share of fs/4. ``lanes8_acquire_single_33`` gives -266.7, which is -66.7 MHz at 8 lanes.

Runs that fail today stay in the suite. They are named in ``LFE_TB_KNOWN_FAIL`` in
``dv/tb/lfe_tb.mk`` with the reason and the first FAIL line for each, ``make
lfe-test-top`` reports them apart, and a listed run that ends in any other way, a pass
included, fails the target by the same rule as looper-CR's list. No run is listed at
present.

Chain testbench
~~~~~~~~~~~~~~~

``lfe_chain_tb`` runs looper-FE into looper-CR. The channel model makes the four converter
beats of every clock and takes the phase code that ``lfe_top`` presents, so the timing
loop is closed through the synthesizer model as in ``lfe_tb``. The X output feeds one
``lcr_top``, and a DUAL build adds a second one on the Y output. Both blocks carry their
bound checkers.

::

  make chain-sim TEST=acquire SEED=3 DF_MHZ=300
  make chain-sim TEST=lowsnr SEED=9 NSYM=4194304
  make chain-sim TEST=dual SEED=3 LANES=8 DF_MHZ=75
  make chain-test        # the CI runs, at 8 lanes
  make chain-target6     # the full runs at 32 lanes, outside CI

A run passes only with a zero exit and a PASS line in its log in ``build/chain``. These
make variables set a run:

=========  ============  ==========================================================
variable   default       meaning
=========  ============  ==========================================================
TEST       (none)        ``acquire``, ``lowsnr`` or ``dual``
SEED       1             data, noise, SOP and starting sampling phase
LANES      32            lane count of both blocks, 32 or 8
DF_MHZ     see below     carrier offset
ESN0_DB    10 or -5      Es/N0 per tributary
NSYM       see below     symbols in the measurement window
PPM        100           symbol-rate offset of the free-running sampling clock
BLT        0.0005        looper-CR noise bandwidth in ``lowsnr``
SYNTH_LAT  8             clocks from a phase code to the beat it samples
TLOCK_SH   reset         averaging of the front end's timing lock detector
=========  ============  ==========================================================

Every test starts from reset with a random SOP and a random sampling phase, in SINGLE
(DUAL in ``dual``), with the front end at its reset settings, so the output gate also
waits for polarization convergence. looper-CR is enabled first, and its stream starts when
the gate opens.

``acquire`` is looper-CR's acquisition target behind the front end. looper-CR keeps its
reset settings, and lock must come within 2^18 symbols of its AGC settling from
``DF_MHZ`` (300 at 32 lanes, 75 at 8 lanes, the same share of fs/4). The front end must
open its gate within 2^14 blocks of its own level settling.

``lowsnr`` sets looper-CR up as its own -5 dB runs do. Both gears get the gains of the
coefficient routine for ``BLT`` at the operating point, the lock thresholds are 0.6 and
0.3 of rho / (1 + rho), and the FLL is off, so ``DF_MHZ`` defaults to 0. After lock and
the loop's settling time, the window of ``NSYM`` symbols (2^22 by default) must pass with
lock held, no missing beat at looper-CR and no timing lock loss in the front end. At -5 dB
the front end may take well over 2^14 blocks to open its gate, so the test waits up to
2^18.

``dual`` is ``acquire`` with both looper-CR instances, or ``lowsnr`` when ``ESN0_DB`` is
-4.5 or lower. The two outputs must carry different tributaries, with crosstalk below
-20 dB when Es/N0 is 5 dB or more.

The channel records which symbol lies nearest each on-time sample of every ADC beat, and
an output beat of the front end belongs to the ADC beat 6 clocks earlier, so the bench
knows the transmitted symbol behind every lane that looper-CR takes in. Slips of the
carrier are found without looper-CR's help. Each input beat of looper-CR is rotated by the
lane phases of its NCO and correlated with the transmitted symbols of both tributaries,
averaged over about 256 symbols, because one beat at -5 dB and 8 lanes is too noisy. Its
angle is the loop's phase error, and a slip is a move of more than 3/8 cycle away from the
BPSK point the loop sat on. ``CNT_SLIP_POS`` and ``CNT_SLIP_NEG`` must equal these slips,
each way. The same correlation picks the tributary that an output carries, and its share
of the power in the other tributary gives the crosstalk. Decoded bits of locked beats are
compared with the sent bits, up to an inversion of every bit. The bound is the coherent
DBPSK error rate 1.5 dB below the operating point (looper-CR's own 1 dB and the front
end's 0.5 dB of implementation loss), plus five standard deviations, three errors and two
for every slip.

============================  ===================================================  ======
run                           settings                                             target
============================  ===================================================  ======
chain_acquire_1, _2           ``acquire`` at 8 lanes from +75 and -75 MHz          6
chain_dual_3                  ``dual`` at 8 lanes from +75 MHz                     6
chain_lowsnr_reset            ``lowsnr`` at 8 lanes over 2^20 symbols, reset       6, F3
                              TLOCK_CFG (2^13 blocks)
chain_lowsnr_1                the same with TLOCK_CFG.SH at 15                     6, F3
target6_acquire_p300, _m300   ``acquire`` at 32 lanes from +300 and -300 MHz       6
target6_lowsnr                ``lowsnr`` at 32 lanes over 2^22 symbols             6
target6_dual                  ``dual`` at 32 lanes from +300 MHz                   6
============================  ===================================================  ======

The ``chain_*`` runs are those of ``make chain-test``, at 8 lanes so that CI takes about a
minute, and the ``target6_*`` runs those of ``make chain-target6``. At 8 lanes 2^20 symbols
hold lock over as many clocks as 2^22 do at 32, and the offsets are the share of fs/4 that
300 MHz is at 32 lanes. The timing lock detector averages blocks, so at 8 lanes it sees a
quarter of the symbols per block. ``chain_lowsnr_1`` is in ``CHAIN_KNOWN_FAIL``, because
with the 2^15-block average it loses the front end's timing lock twice at -5 dB, the gate
closes and looper-CR reacquires on the missing beats. It counts as a known failure only
while it ends on the FAIL line recorded in ``dv/tb/chain/chain.mk``, by the same rule as
``TB_KNOWN_FAIL``.

Assertions
~~~~~~~~~~

The checkers in ``dv/checkers`` (listed in ``lfe_checkers.f``) are bound to their units in
every simulation of ``lfe_tb`` and of the chain testbench.

====================  ======================================================================
checker               what it asserts
====================  ======================================================================
lfe_ingress_checker   stream state and missing-beat events, valid, commit and previous-valid
                      delays, touch on invalid slots and after a missing run, clip counts 0
                      on invalid slots and in range, DC estimates cleared without ENABLE,
                      held in HOLDOVER and not moved by invalid slots
lfe_level_checker     valid delay, powers 0 on invalid slots and in range, averages cleared
                      in IDLE and frozen where the state holds them, log and normalization
                      in range and following the log, starting tap range, flags clear in
                      IDLE, no fade in LEVEL, the fade reference
lfe_timing_checker    code steps within MAX_STEP, phi rounding to the code and within half a
                      step of it, nu within MAX_STEP, clear and coast, lock flag cleared,
                      frozen, gained and lost with its pulses, legal states and every
                      sequencer edge, HOLDOVER past HOLD to IDLE, the missing-beat rule and
                      the sequencer outputs
lfe_pol_checker       slot flags three clocks on, saturation counts 0 on invalid slots and in
                      range, identity and swapped identity taps passing the samples through
lfe_cma_checker       tap range and the SINGLE complement, taps held in FROZEN and HOLDOVER
                      and cleared in IDLE, starting taps, the FROZEN load at a commit, the
                      singularity pulse only in DUAL with the Y row the complement, the
                      convergence rise and hold-off, the separation reference and weighted
                      inputs within their ranges, the gate's opening cause, latch and clear
lfe_egress_checker    no valid beat in reset, X and Y valid from the previous cycle's slot,
                      gate, ENABLE and mode, Y never in SINGLE and only beside X, data of a
                      valid beat equal to the butterfly output of the cycle before
lfe_csr_checker       APB handshake and wait states, the commit window, shadows held while
                      the marker travels, tap shadows, interrupts and ``irq``, counters and
                      snapshots
====================  ======================================================================

Formal proofs
~~~~~~~~~~~~~

Three harnesses in ``dv/formal`` run with ``make formal`` beside looper-CR's, under the
same rule (a zero exit and PASS in the status file). Each drives its unit's inputs freely
after a reset and proves by k-induction, so the properties hold at any distance from
reset. The times are those of one ``make formal``, which took 1 min 47 s in all with the
three looper-CR jobs.

===============  ===========  ======  =====  ==============================================
job              size         depth   time   covers
===============  ===========  ======  =====  ==============================================
lfe_timing_loop  loop filter  2       1 s    every code step within M, phi within half a
                 alone                       step of the new code and within M of the code
                                             it was saturated against, nu within M, IDLE
                                             and LEVEL holding the code, and phi, code and
                                             nu equal to the loop filter arithmetic
lfe_egress       2 lanes      4       < 1 s  no valid beat in reset, each valid condition
                                             on its own and together, Y only beside X and
                                             never in SINGLE, data of a valid beat
lfe_csr          4 lanes      12      59 s   APB handshake, wait states only for held
                                             writes and never longer than a commit, one
                                             request per COMMIT and busy for exactly 8
                                             clocks, shadows held in flight, errors,
                                             registers, interrupts with an event winning
                                             over W1C, saturating counters with CNT_CLEAR
                                             winning, status, snapshots and observation
===============  ===========  ======  =====  ==============================================

The timing loop harness takes free detector terms, states, slot validity and MODE_CFG
commits, and keeps a copy of the code and the step limit of the clock before, which is why
it needs two clocks. The egress proof needs four, because the base case must reach the
second edge after reset to see a valid beat. The register block's harness keeps a register
model of its own with the reset values of the register map, so its counters are checked at
0xFFFFFFFF, which no simulation reaches. The same rules run in simulation in
``lfe_timing_checker``, ``lfe_egress_checker`` and ``lfe_csr_checker``.

Coverage and mutants
~~~~~~~~~~~~~~~~~~~~

``make coverage`` builds ``lfe_tb`` under Verilator as it does ``lcr_tb`` and runs the CI
runs of ``LFE_TB_TESTS`` that are not known failures. The cover points of the front end
are in ``dv/coverage/lfe_cover.sv`` (50 points: every sequencer state and transition, the
three modes and the six changes between them, MAX_STEP 1, 2 and 3 in use and with the code
moving by the full limit, five collisions of the priority list, the holdover limit, the
singularity re-initialization, the gate opening and each counter). ``cov_report.py
--block lfe`` counts the ``rtl/lfe_*.v`` files and the shared modules of ``rtl/lfe.f``.
Three exclusions in ``dv/coverage/exclusions.txt`` carry their reasons. ENABLE and
REACQUIRE never meet in one sequencer step of a loop state, so that pair has no point.

=====================  ==========  ==========  ============
block                  lines       branches    cover points
=====================  ==========  ==========  ============
looper-FE              98.6 %      97.3 %      50 of 50
=====================  ==========  ==========  ============

The looper-FE rows of ``dv/mutants/mutants.tsv`` (rows 43 to 74) are deliberate test bugs,
one-line faults drawn with ``scripts/mutants.py`` across the looper-FE units, 15 in
control logic and 15 in data, and run by ``make mutants`` on a copy of ``rtl/`` as
looper-CR's are. Rows 42, 45 and 46 left the table because the CMA rewrite removed their
lines, and rows 72 to 74 were drawn in their place. Every named test is first run on the
unchanged design, and a test that fails there counts as no kill. 24 rows are caught by a
test, 5 are proved equal by eqy at 4 lanes with the other modules as boxes (43 and 44,
clamps at the limit value itself; 62 and 63, narrower zero extensions; 64, a saturation
compare on the limit), and row 73 is waived with its reason in
``dv/mutants/waivers.txt``.
