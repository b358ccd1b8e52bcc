Verification
============

The block has one testbench, ``lcr_tb``, which drives ``lcr_top`` and a bit-exact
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

A run that fails today stays in the suite. It is named in ``TB_KNOWN_FAIL`` in
``dv/tb/tb.mk`` and in the README's known issues, ``make test-top`` reports it apart from
the others, and a listed run that starts to pass fails the suite, so the list cannot go
stale. The listed runs are those of the slip estimator. In ``slips_10`` at -10 dB, below
the estimator's range, the block misses 2 of 3 natural slips and counts 4 that did not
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
nco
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
a missed cover point. The last run measured 98.3 % of lines, 97.1 % of branches and 51 of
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
``bash .ci/run``           lint, the model self-checks, the unit testbenches, 42 top-level runs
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
