Microarchitecture
=================

looper-CR recovers the carrier of a 32-lane BPSK stream. A 512-bit beat carries 32
consecutive symbols with lane 0 the earliest, one beat arrives every clock at 96 MHz, and
each beat leaves as 32 differentially decoded hard bits with 4-bit soft values a fixed
number of clocks later. This document is the design as the RTL and the fixed-point
reference model both implement it. The numbers here are normative: the model is written
from them and compared with the RTL beat by beat, so a difference between the two is
settled by this text. The ports and registers are in ``interface.rst``.

The slot pipeline
-----------------

The datapath is a pipeline of slots, one slot per clock. Ingress forms a slot on every
clock edge, valid when a beat was accepted and invalid otherwise. A slot carries its
samples, a valid bit, its 48-bit block index (the block counter value when it was
formed), a gap flag (a missing input beat came before it), a first flag (first beat after
the stream started) and the commit marker. Nothing inside the block stalls. Units act on
valid slots and pass invalid ones, except the NCO, which advances on every slot so that
the carrier phase stays right across a gap. The only elastic element is the output buffer.

Stages are numbered by the clock edge that registers them, counted from the cycle in
which the beat is on ``s_axis`` (edge 1 is the first edge after that cycle).

======  =====================================  ==========================
edge    stage                                  unit
======  =====================================  ==========================
1       slot register                          lcr_ingress
2       gain multiply, lane squares            lcr_agc
2       ephemeris frequency                    lcr_doppler
3       gain shift and saturate, block power   lcr_agc
3       lane phases (beside the AGC)           lcr_nco_rot
4       table lookup and products              lcr_nco_rot
4       log2 power, gain update                lcr_agc (side path)
5       fade detector                          lcr_agc (side path)
5       rotated samples                        lcr_nco_rot
6       per-lane error and sensitivity         lcr_pll
6       decisions and symbol soft values       lcr_decide
7       block sums, scaled sensitivity         lcr_pll
7       differential decoding, beat packing    lcr_decide
8       loop filter, sequencer                 lcr_pll
8       output buffer write                    lcr_decide
8       lock and slip detector update          lcr_decide (side path)
6 to 8  pair products, block sums, windows     lcr_fll (side path)
======  =====================================  ==========================

A beat is presented on ``m_axis`` in the cycle after edge 8, so the base latency is 8
clocks for every beat while the output is not stalled.

Signals that cross units are registers. A unit that reads another unit's register in the
cycle before its own edge sees the value written at earlier edges only. We use this rule
everywhere, so the block offsets below follow from the edge numbers. For block n reading
a register that block j writes at edge e_p, from a stage at edge e_c, the value includes
block j when j + e_p <= n + e_c - 1.

Arithmetic conventions
----------------------

All products and sums are exact integers unless a step below says otherwise.

* ``rnd(v, s)`` is ``floor((v + 2^(s-1)) / 2^s)`` for s >= 1 and ``v`` for s = 0, so ties
  round toward plus infinity.
* ``v >>> s`` is ``floor(v / 2^s)``.
* ``sat_w(v)`` clamps to the signed range of w bits.
* ``wrap_w(v)`` keeps the low w bits, read as two's complement.

Samples
-------

Input I and Q are 8-bit two's complement integers. Lane k of a beat occupies
``tdata[16k+15:16k]`` with I in the low byte. AGC and rotator outputs are 10-bit signed
with 6 fraction bits, so unit amplitude is 64.

lcr_ingress
-----------

The 48-bit block counter is cleared by reset and increments on every clock. The stream
is running once a beat arrives with ``CTRL.ENABLE`` set, and stops when ENABLE is
cleared. While it runs, a clock without ``tvalid`` is a missing beat: an invalid slot,
an error event and a gap flag on the next valid slot. The first valid slot after the
stream starts carries the first flag and no gap flag. While ENABLE is clear every slot is
invalid and beats are ignored.

A COMMIT write completing at edge e places the marker in the slot formed at edge e + 1.
That slot is block B of the commit.

lcr_agc
-------

The gain is held in the log domain as ``G``, 16 bits signed with 12 fraction bits
(amplitude gain 2^G), reset to 0.

Gain application, per lane and per component x (edge 2 multiply, edge 3 result):

* ``gi = G >>> 12`` (range -8 to 7), ``M = GAIN_MANT[G[11:6]]`` with
  ``GAIN_MANT[i] = round(256 * 2^(i/64))`` (256 to 506);
* ``y = sat_10(rnd(x * M, 8 - gi))``.

The G that block m uses is the register value in the cycle before its edge 2, which
includes the updates of blocks up to m - 3.

Power and loop (edge 3 power, edge 4 update, valid slots only):

* ``P = sum over lanes of (I^2 + Q^2)`` on the raw input samples (21 bits unsigned for 32
  lanes);
* ``L = log2 value of P`` with 6 fraction bits: 0 when P = 0, else with p the index of
  the leading one, ``m = (P >> (p-6)) & 63`` for p >= 6 or ``(P << (6-p)) & 63``
  otherwise, and ``L = 64 p + LOG2_FRAC[m]``, ``LOG2_FRAC[m] = round(64 log2(1 + m/64))``;
* ``e = AGC_TARGET - L - (G >>> 5)``, because the gain doubles in the power domain;
* ``G <= sat_16(G + ((64 e) >>> mu))`` with ``mu = MU_TRK`` when the sequencer state is
  TRACK and ``MU_ACQ`` otherwise.

Because the error is formed from the pre-gain power and the current G, the loop is a
first-order filter on the log input power and stays stable for every mu of 1 or more
whatever the application delay.

Settled detector: a counter of consecutive valid slots with ``|e| <= TOL`` is cleared by
a slot with ``|e| > TOL`` and while the state is IDLE, and saturates. ``settled`` is
``count >= SETTLE_N``. The state the AGC sees at edge 4 of block n is the state after the
sequencer step of block n - 5.

The default ``AGC_TARGET`` is ``log2(N * 64^2)``, unit power per symbol, which is 17.0
(1088) for 32 lanes and 15.0 (960) for 8.

lcr_doppler
-----------

The ephemeris frequency ``f_eph`` follows a queue of up to eight timed segments, each a
start block S (48 bits), a frequency F (32 bits, cycles per symbol, LSB 2^-32) and a rate
R (32 bits signed, cycles per symbol per block, LSB 2^-52). Within a segment
``f_eph(n) = F + R (n - S)``, so the rate resolution is 2^-52 cycles per symbol per
block, or 0.066 Hz/s at 3.072 GBaud and 96 MHz.

The unit keeps a 52-bit accumulator ``acc`` (LSB 2^-52, modular) and the active rate, both
0 after reset, and ``f_eph = acc[51:20]``. It steps at edge 2 of every slot, valid or
not, with the block index n of the slot at edge 1:

* when the queue's head has ``S == n``, ``acc <= F * 2^20``, the rate becomes R and the
  head leaves the queue (segment applied);
* when the head has ``S < n``, the same happens and the segment is flagged late;
* otherwise ``acc <= acc + R_active``.

The NCO reads the ``f_eph`` register at edge 3 of the same slot, so block S is the first
block rotated with frequency F. After the last segment the ramp continues with the last
rate. A late head is applied from its start frequency as it stands, without the ramp it
missed.

Segments are written to the staging registers and pushed with ``CMD.DQ_PUSH``. A push to a
full queue without a flush in the same write is refused with PSLVERR, sets the sticky
``STATUS.DQ_ERROR`` and raises ``INT_STATUS.DQ_EVENT``. ``CMD.DQ_FLUSH`` empties the queue
and leaves the active segment ramping. When a flush and an activation fall on the same
edge, the head activates and the rest of the queue is emptied. Firmware pushes segments in
order of start block, and the queue applies them in the order pushed.

lcr_nco_rot
-----------

Phase ``theta`` is 32 bits in cycles and frequency 32 bits in cycles per symbol. The
lane-phase stage (edge 3 of slot m) forms

* ``f_m = wrap_32(f_eph + f_fll + nu[47:16])`` from the current register values;
* ``theta_m = wrap_32(theta_reg + N f_reg + delta_reg)`` where ``theta_reg`` and
  ``f_reg`` hold ``theta_{m-1}`` and ``f_{m-1}`` and ``delta_reg`` is lcr_pll's delta
  register;
* ``phi_k = wrap_32(theta_m + k f_m)`` and the table index
  ``idx_k = ((phi_k + 2^21) >> 22) mod 1024``.

``theta_reg`` and ``f_reg`` reset to 0. Because lcr_pll writes delta and nu at edge 8,
block m uses ``delta_{m-6}`` and the integrator after block m - 6, so the block loop is

* ``theta_{m+1} = theta_m + N f_m + delta_{m-5}``;
* ``f_m = f_eph(m) + f_fll(m) + nu_{m-6}``.

The loop delay L from a block's rotation to the first rotation that uses its error is 6
blocks, as the specification allows. A delay of 5 would need delta to enter the
lane-phase sum in the clock that forms it. We register delta instead, because the
lane-phase stage is already the longest sum in the datapath.

Table and rotation (edge 4 lookup and products, edge 5 result). With ``q = idx[9:8]`` and
``a = idx[7:0]``, ``SIN_Q[a] = round(256 sin(2 pi a / 1024))`` and
``COS_Q[a] = round(256 cos(2 pi a / 1024))``:

====  ============  ============
q     c             s
====  ============  ============
0     COS_Q[a]      SIN_Q[a]
1     -SIN_Q[a]     COS_Q[a]
2     -COS_Q[a]     -SIN_Q[a]
3     SIN_Q[a]      -COS_Q[a]
====  ============  ============

* ``yI = sat_10(rnd(xI c + xQ s, 8))``, ``yQ = sat_10(rnd(xQ c - xI s, 8))``.

lcr_pll
-------

Per lane (edge 6), from the rotated sample (I, Q), with the exact products
``II = I I``, ``QQ = Q Q`` and ``IQ = I Q``:

* tanh detector: ``t = TANH[min(|I| >> 2, 63)]`` with ``TANH[i] = round(127 tanh(i/16))``,
  ``v = Q t``, ``eps = rnd(v, 5)`` for I >= 0 and ``-rnd(v, 5)`` for I < 0;
* linear detector (``LOOP_CFG.DET_LINEAR``): ``eps = sat_14(rnd(IQ, 4))``;
* sensitivity ``s = rnd(II - QQ, 6)``;
* for the lock and slip detectors of lcr_decide, ``b = rnd(II + QQ, 6)`` and
  ``c = rnd(IQ, 5)``.

b lies in 0 to 8192 and c in -8176 to 8192, so b is carried as 14 bits unsigned and c
as 15 bits signed. Both reach 8192 only for I = Q = -512, which a saturated rotator
output can give.

The same three products serve the loop and the lock detector, so lcr_decide has no
multipliers of its own for them.

Block sums (edge 7): ``E = sum eps`` and ``S = sum s`` (14 + log2 N bits each). With
the gains of the gear that the step at edge 8 will use, edge 7 also forms the scaled
sensitivities

* ``HP = rnd(S COMP_M KP_M, 8)`` and ``HI = rnd(S COMP_M KI_M, 8)``.

``COMP_M KP_M`` and ``COMP_M KI_M`` depend on configuration alone, so the RTL prepares
them ahead and edge 7 holds a single product after the adder tree.

Loop filter (edge 8). For a valid slot in PLL_ACQ or TRACK:

* ``dq_j = delta_j >>> 10`` for the delta of each of the previous five slots (delta is 0
  for an invalid slot or outside PLL_ACQ and TRACK);
* ``dv_j``, the integrator increment of slot j below (0 whenever nu did not take a
  step);
* ``W = dv_{n-2} + 2 dv_{n-3} + 3 dv_{n-4} + 4 dv_{n-5}``;
* ``D = dq_{n-1} + dq_{n-2} + dq_{n-3} + dq_{n-4} + dq_{n-5} + sat_24((N W) >>> 26)``;
* ``TP = KP_M E 2^17 - HP D`` and ``TI = KI_M E 2^17 - HI D``, exact;
* ``delta_n = wrap_32(rnd(TP 2^KP_E, 29))``;
* ``dv_n = sat_48(rnd(TI 2^KI_E, 29))``;
* ``nu <= wrap_48(nu + dv_n)``, unless the integrator is already outside the frequency
  clamp (lcr_fll), in which case the step sets it to the limit instead.

For an exponent e of 29 or more, ``rnd(v 2^e, 29)`` is simply ``v 2^(e - 29)``. The
products are exact, so TP stays within 61 bits signed and TI likewise.

Otherwise ``delta_n = 0`` and nu holds, except in IDLE, where nu is cleared. The gains are
those of the acquisition gear in PLL_ACQ and of the tracking gear in TRACK, unless
``LOOP_CFG.GEAR`` forces one. The step of slot n uses the sequencer state from before
that step.

D is the phase by which the loop's own corrections issued after block n was rotated
would have moved block n, in units of 2^-22 cycles. The proportional steps count once
each. An integrator step issued at slot j would have added ``N dv_j`` of phase for every
block between j + 1 and n, which is the weight ``n - 1 - j`` in W, and the last step has
no weight yet. ``S COMP_M D`` predicts the error those corrections would have removed,
so TP is ``KP_M 2^17`` times the compensated error ``E - S COMP_M D 2^-25``, and
likewise TI. To first order the compensated loop then behaves as a loop with a delay of
one block (a Smith predictor on the error). For the linear detector ``S`` is exactly the
block's sensitivity to a small rotation and ``COMP_M = 201`` (64 pi). For tanh
``COMP_M = round(64 pi c)``, with c the ratio of the tanh detector slope to the signal
power at the operating point, which the coefficient routine computes (153 at 10 dB).

The double-precision block model with L = 6 shows why the integrator term is there. With
the proportional steps alone the variance at BLT 0.001 and 10 dB sits at about +0.95 dB
over (12), against a limit of 1 dB, because the delay left in the integrator path widens
the noise bandwidth by about 1.3 times. With the integrator term it falls to about
+0.88 dB, and pull-in from 5 and 10 MHz stays within 0.9 to 1.1 times (8). A constant
sensitivity in place of the measured S fails pull-in altogether, because S averages to
zero while the signal still rotates.

Delta feeds back into the next step through ``HP dq_{n-1}``, so the recurrence closes in
one clock. We multiply the gain into the sensitivity at edge 7 rather than into the
compensated error at edge 8, so only that one product of the newest step lies between
the delta register and itself. The compensated error is not rounded or saturated on its
own, because either would stand between the two products again.

nu closes a recurrence of its own in the same clock. The RTL does not add dv_n to nu after
the exponent shift. It folds nu, aligned to the scale of TI, into the carry-save reduction
of TI's rows, and it decides the saturation of dv_n on TI against a mask of KI_E, so the
step into nu holds one carry-propagate add (``doc/timing.rst``). nu and dv_n take exactly
the values of the steps above.

Gains in the registers are in phase LSB (2^-32 cycles) and integrator LSB (2^-48
cycles per symbol) per error LSB (2^-8). From the loop design, ``Kp = K1 / (2 pi)`` and
``Ki = K1 K2 / (2 pi)`` in cycles per unit error, with ``K1`` already divided by the
detector slope Kd at the operating point. ``KP_M 2^(KP_E-12) = Kp 2^24`` and
``KI_M 2^(KI_E-12) = Ki 2^40``.

lcr_fll
-------

The FLL measures the residual frequency from the rotated samples with a squared
differential detector and corrects ``f_fll``, which the NCO adds to f. It runs only in
the FLL state.

Per lane (edge 6), on reduced samples ``r = (sat_6(rnd(I, 4)), sat_6(rnd(Q, 4)))``:

* ``u = r_k conj(r_(k-1))``, with ``r_(-1)`` the lane N - 1 of the previous slot, kept
  whole (13 bits signed).

We do not round u, because rounding ties toward plus infinity biases Im u upward on
every pair, and the squared detector turns that into a frequency bias of about 14 MHz
at 10 dB.

The pair of lane 0 counts only when the previous slot (one clock earlier) was valid.
Block sums (edge 7) over the counted pairs:

* ``ZRb = sum (Re u^2 - Im u^2)``, ``ZIb = sum 2 Re u Im u``,
  ``ZMb = sum (Re u^2 + Im u^2)``.

Windows (edge 8). A slot counts when the sequencer state before this edge's step is FLL
and no hand-off request stands. At an edge that sees the restart pulse the window is
cleared and that edge's slot is its first. In the FLL state a window accumulates
``ZR``, ``ZI`` and ``ZM`` over
``2^W / N`` valid slots, with ``W = WIN_FIRST`` for the first window after entering FLL
and ``WIN`` after it. A slot with the gap flag discards the open window and starts a new
one. A window that is full at edge w is solved, and the result is written at edge
w + 20. Accumulation then restarts with the slot whose edge 8 is the update edge plus 6,
so every block of the next window was rotated with the updated frequency.

Solver. The angle of ``ZR + j ZI`` is found by a 16-step CORDIC in vectoring mode:

1. ``s = max(0, bits(max(|ZR|, |ZI|)) - 20)``, ``x = ZR >>> s``, ``y = ZI >>> s``;
2. if x < 0: ``a = +2^23`` when y >= 0 and ``-2^23`` otherwise, then ``x = -x``,
   ``y = -y``; else ``a = 0``;
3. for i = 0 to 15: if y >= 0, ``(x, y) = (x + (y >>> i), y - (x >>> i))`` and
   ``a = a + ATAN[i]``, else ``(x, y) = (x - (y >>> i), y + (x >>> i))`` and
   ``a = a - ATAN[i]``, with ``ATAN[i] = round(2^24 atan(2^-i) / (2 pi))``.

``bits(v)`` is the position of the leading one plus one (0 for v = 0). The angle a is in
units of 2^-24 cycles, and the squared detector doubles the phase step, so the estimate is
``est = a * 2^7`` in cycles per symbol (LSB 2^-32), unambiguous to plus and minus fs/4.

Update (edge w + 20). The estimate counts only when the coherence gate passes,
``256 (|ZR| + |ZI|) >= GATE * ZM``. A gated-out window changes nothing and clears the
hand-off count. For a counted estimate:

* ``step = rnd(est, g)`` with g = 0 for the first window and ``GAIN_SH`` after it;
* the hand-off count goes up when ``|est| < THRESH`` and is cleared otherwise;
* when the count reaches ``HANDOFF_N``, the FLL raises a hand-off request that carries
  step, and stops accumulating;
* otherwise ``f_fll <= clamp(f_fll + step)``.

Hand-off. lcr_pll takes the request in a sequencer step with no higher-priority event
and without the restart pulse, so a request that is still standing when the FLL
restarts is dropped rather than taken.
In that step ``nu <= wrap_48(nu + (f_fll + step) * 2^16)`` and ``f_fll <= 0`` on the
same edge, so f changes by exactly step, and the state moves to PLL_ACQ. The hand-off
is not clamped, because f_fll already was.

Clamp. ``f_fll + nu[47:16]`` is held within plus and minus ``FREQ_CLAMP`` (default
400 MHz, 559,240,533) around f_eph, so the loop can never reach the fs/2 alias, where
every decoded bit would be inverted. For an FLL update the new f_fll is limited to
``[-FREQ_CLAMP - nu_hi, FREQ_CLAMP - nu_hi]`` with ``nu_hi = nu >>> 16``. For an
integrator step the check uses the registers before the step, to keep it off the loop's
critical path: when ``nu_hi + f_fll`` is above ``FREQ_CLAMP`` the step sets nu to
``(FREQ_CLAMP - f_fll) 2^16``, when it is below ``-FREQ_CLAMP`` to
``(-FREQ_CLAMP - f_fll) 2^16``, and otherwise it adds dv as usual. The integrator can so
pass the limit by one step at most, and dv enters W unchanged.

The first window is the first to fill after an entry, and it uses WIN_FIRST and g = 0
even when its update is discarded or gated out. A restart cancels a solve in progress,
whose update is never written, and clears the carried step.

The FLL holds its sums, its window position and f_fll in holdover. An update that falls
due while the state is not FLL is discarded, and a new window starts on the return. A
pending hand-off request is kept through holdover. Every entry to FLL restarts it with
the first window and a zero hand-off count, drops a pending request and keeps f_fll.

``LOOP_CFG.FLL_DISABLE`` picks the state that AGC and the reacquire causes lead to,
PLL_ACQ in place of FLL. An FLL that is already running when the bit is committed, or one
that HOLDOVER returns to, runs on and hands off as usual. With the bit set from IDLE on,
the FLL never runs and f_fll stays 0.

Loop figures from the double-precision model
--------------------------------------------

Before the loop RTL was written, the double-precision model ran the block form of the
loop with the RTL's structure (32 lanes, L = 6, tanh detector, gains for the detector
slope at the operating Es/N0) and the reference's serial loop. Pull-in is counted until
the frequency error, averaged over 1/(xi wn), stays within 2 % of the offset. The
figures below come from ``build/lcr_ref`` (``make model-check`` runs the short versions).

Pull-in at BLT 0.001 and 10 dB, measured over the figure of (8) (14.4 us at 5 MHz,
57.4 us at 10 MHz), from ``build/lcr_ref --pll-only --blt 0.001 --df HZ --esn0 10
--report pullin --comp MODE``:

===============================  ==========  ==========
loop                             5 MHz       10 MHz
===============================  ==========  ==========
block, compensated (RTL)         0.89        1.06
block, proportional term only    1.04        0.98
block, no compensation           no lock     no lock
serial (``--model serial``)      0.81        0.80
===============================  ==========  ==========

Without compensation the loop settles at a false lock near 6.5 MHz from both offsets,
and ``--report drive`` shows the mean drive reversed from about 2.5 to 6.5 MHz (2.5 to
8 MHz with L = 5). The pull-out frequency of (9) is 1.41 MHz, below both offsets.

Phase-error variance over (12), read as
``sigma^2 = BLT / (Es/N0) (1 + 1 / (2 Es/N0))``, in dB, from ``build/lcr_ref --pll-only
--blt B --esn0 DB --report variance --nsym 8388608`` (statistical bound about 0.1 dB):

=========  ======  ======  ======  ======
BLT        0 dB    3 dB    6 dB    10 dB
=========  ======  ======  ======  ======
0.0005     +0.12   +0.16   +0.26   +0.39
0.001      +0.60   +0.64   +0.75   +0.88
=========  ======  ======  ======  ======

With the proportional term of the compensation alone the BLT 0.001 row reads +0.70 to
+0.99 dB, and without compensation +2.5 to +2.8 dB. The serial loop reads -0.4 to
-0.1 dB.

The critical Es/N0 at BLT 0.0005 (``--report critical --from -4 --to -16 --step 0.5``,
2^21 symbols a step, lock lost at the first slip) is -11.5 dB for both the serial and the
block loop, where the reference observes about -8 dB. Lock held at -11.0 dB.

The gains are per symbol, so they do not depend on the lane count. K1 and K2 come from
BLT and xi through wnT, with T the symbol period, and the coefficient routine takes no
N: KP, KI and COMP hold the same codes at every N. The block loop applies Kp and Ki once
per block to the sum E of N lane errors, which for a small N wnT is the serial loop's N
steps taken together. S grows with N just as E does, so COMP_M stays put, and the N in
front of W is the integrator's phase over the N symbols of a block. Two things do change
with N. The loop delay of 6 blocks is 6N symbols (48 at N = 8), and the symbol rate is
N times 96 MHz, so a bandwidth in Hz scales with N and a pull-in from f at N = 8 takes
as many symbols as one from 4f at N = 32.

With ``--lanes 8`` the model confirms this at BLT 0.001 and 10 dB. Pull-in from 2.5 MHz
takes 0.88 times (8) (229.8 us) and from 10 MHz 1.03 times (3.68 ms). Over 2^24 symbols
the variance is +0.10 dB over (12) with compensation and +0.45 dB without, against
+0.85 and +2.75 dB at 32 lanes, because the shorter delay leaves less excess bandwidth.
Without compensation the 2.5 MHz pull-in still fails.

Acquisition sequencer
---------------------

The sequencer in lcr_pll steps at edge 8 of every slot, valid or not. Its inputs are
registers: ``CTRL.ENABLE``, the stream-running flag of ingress, the AGC settled and fade
flags, the lock flag of lcr_decide, the FLL's hand-off request and a REACQUIRE pulse from
the CSR.

=========  =================================================================
state      leaves when
=========  =================================================================
IDLE       ENABLE is set and the stream runs: to AGC
AGC        the AGC is settled: to FLL, or to PLL_ACQ with the FLL disabled
FLL        the hand-off is taken: to PLL_ACQ
PLL_ACQ    lock holds for GEAR_DWELL valid slots: to TRACK
TRACK      (reacquire causes and fades only)
HOLDOVER   fade end: back to the state it came from
=========  =================================================================

Rules, in order of priority in one step:

1. ENABLE clear moves every state to IDLE. The step clears nu and the stale flag, and
   lcr_fll clears f_fll and the FLL at the next edge, when it sees IDLE. The lock
   detector and the fade reference are cleared as well.
2. In HOLDOVER, when holdover has lasted ``HOLD_LIMIT`` slots, the state moves to AGC as
   the fade rules describe.
3. A reacquire cause in FLL, PLL_ACQ or TRACK moves to FLL (restarting it when already
   there), or to PLL_ACQ when the FLL is disabled. The frequency is kept and the lock
   detector cleared. The causes are the REACQUIRE command, a valid slot with the gap
   flag, no lock within ACQ_TIMEOUT valid slots of entering PLL_ACQ (0 disables the
   timeout), and UNLOCK_N consecutive unlocked valid slots once lock has been gained in
   this episode. In HOLDOVER the REACQUIRE command and a gap slot instead change the
   remembered state to FLL (PLL_ACQ with the FLL disabled).
4. A fade in FLL, PLL_ACQ or TRACK moves to HOLDOVER and remembers the state.
5. A hand-off request in FLL is taken: the state moves to PLL_ACQ.
6. The transitions of the table above.

So when a hand-off, a fade, a reacquire cause and an ENABLE change fall in one step,
ENABLE wins, then the reacquire cause, then the fade, and the hand-off waits for a
later step.

``GEAR_DWELL`` counts consecutive locked valid slots in PLL_ACQ and restarts on an
unlocked one. The clear register ``pll_lock_clear`` is high while the state is IDLE, AGC
or FLL and for one clock after every step that enters PLL_ACQ, so the lock flag can only
rise once the loop runs. While the clear is high the sequencer takes the lock flag as
clear. Entering AGC from HOLDOVER sends a one-clock restart (``pll_agc_restart``) to the
AGC, which clears its settled counter and the fade reference. The settled register is
only cleared at the edge after the restart, so the step that sees the restart pulse
takes the settled flag as clear.

A REACQUIRE command or a gap slot in HOLDOVER marks the return as an entry: the return
then goes to FLL with ``pll_fll_restart`` (or to PLL_ACQ with the lock clear when the FLL
is disabled), as any other reacquire would. When the fade ends in that same step, the
state goes at once to FLL (PLL_ACQ with the FLL disabled) as such an entry.

The hand-off acknowledge (``pll_handoff_ack``) is the one signal between units that is
not a register. It is formed from registers in lcr_pll in the step that takes the
request, and lcr_fll clears f_fll on the same edge at which lcr_pll adds it to nu.

Fades and holdover
------------------

The fade detector sits in lcr_agc and works on the pre-gain log power L of each valid
slot (edge 4), not on the closed-loop AGC error, because the fast-attack AGC follows a
slow fade closely enough that its error never reaches the depth. All levels are in log2
power units with 10 fraction bits (``16 L`` for a value of L):

* short average ``FA <= FA + ((16 L - FA) >>> FADE_AVG_SH)`` on every valid slot;
* reference ``REF`` with 15 more fraction bits, taken as ``REF <= FA 2^15`` when the AGC
  settled flag rises while no reference is valid and when the lock flag rises, and
  otherwise following ``REF <= REF + ((FA 2^15 - REF) >>> FADE_REF_SH)`` on valid slots
  outside a fade;
* the reference is valid from the first time it is taken until the state is IDLE or the
  AGC restart arrives, and the detector acts only while it is valid;
* a fade starts when ``FA < (REF >>> 15) - 16 DEPTH`` and ends after ``FADE_EXIT_N``
  consecutive valid slots with ``FA > (REF >>> 15) - 16 (DEPTH - HYST)``.

FA is 18 bits signed and REF 33 bits signed. REF needs the extra fraction bits because a
step floored at FA's resolution falls by one LSB in every slot with FA < REF, and the
reference would follow a slow fade down. At an edge with a valid slot the new FA is formed
first, a take sets REF from that new FA, the slow tracking also uses the new FA, and the
fade compares use the new FA against REF as it was before the edge and the reference-valid
flag as it was before the edge. A take happens at the edge where the settled register
rises while no reference is valid and at an edge that sees the lock-gained pulse of
lcr_decide. The settled flag can fall and rise again in the middle of a slow fade, so a
settle with a valid reference must not take it again, or the reference would follow the
fade down and the fade would never be seen. The rising and falling edges of the fade flag
are one-clock events (``agc_fade_start``, ``agc_fade_end``). The AGC restart clears the
fade flag without a fade-end event. DEPTH and HYST are in the 6-fraction-bit units of
``AGC_TARGET``, so 6 dB (a factor of 4 in power) is a depth of 128.

The rules above are written as if the detector stepped at edge 4 beside the gain loop.
It steps one clock later, at edge 5, on registers of everything it would have taken at
edge 4: the slot's valid flag and L, the rise of the settled register, the lock-gained
pulse, the clear (state IDLE or the AGC restart) and the slot's fade settings. A take at
edge 5 is a registered settled rise while no reference is valid, or a registered
lock-gained pulse. The detector so behaves exactly as one stepping at edge 4 would, one
clock later, and the fade flag and its events are registers written at edge 5. We split
it off because the log2 of the block power and the two averages after it do not fit one
clock with margin.

A fade moves FLL, PLL_ACQ and TRACK to HOLDOVER, which remembers the state it came
from. In holdover:

* the AGC gain G holds, and the AGC's settled counter holds;
* delta is 0 and nu holds;
* the FLL holds its sums, window and f_fll;
* the lock detector, the slip detector and the PLL_ACQ timeout hold;
* every lane is erased and every beat carries the holdover status bit;
* the NCO runs on ``f_eph + f_fll + nu``.

At fade end the sequencer returns to the remembered state on the held frequency, and the
unlock count stays at 0 for ``GRACE`` valid slots. A return does not clear the unlock
count, so with GRACE = 0 it carries on from its value before the fade. The return is not an entry: the FLL
continues its window and a pending hand-off waits for the next step.

A drop in input power can last. The AGC may settle on a scintillation peak, or the
signal may come back from a cloud 6 dB weaker and still usable, so the power never
climbs back over the exit level. The holdover limit therefore ends the fade itself.
When holdover has lasted ``HOLD_LIMIT`` slots (valid or not, and a limit of 0 acts as
1), the held frequency is
marked stale (``STATUS.STALE``), and the sequencer moves to AGC. The AGC restart clears
the fade, the reference and the AGC's settled counter, so the AGC settles on the new
level, takes the reference again and the sequencer moves on to FLL with the frequency
kept. The FLL's
coherence gate keeps it from acting on noise. The limit never starts the FLL while the
fade is still held. STALE clears at any sequencer step in PLL_ACQ or TRACK that sees the
lock flag set, valid slot or not.

The relock after the holdover limit is paced by the FLL hand-off. The FLL starts again
from the frequency that holdover kept and hands off once HANDOFF_N (2) estimates in a row
fall within FLL_THRESH (3.26e-4 cycles per symbol). At 2.4 dB, which is what the lasting
6 dB drop of the fade test leaves, a window of 2^14 symbols gives estimates that spread
by about 1.7e-3 cycles per symbol rms, five times the threshold. Only about one estimate
in six falls within it, so two in a row take some 45 windows on average, and the count
is nearly geometric, which makes its spread as wide as its mean. The AGC and PLL_ACQ add
little. We count the windows in symbols, so at 8 lanes a window takes four times as many
blocks (2,074 against 538, solve and guard included) and the relock takes about as many
symbols as at 32 lanes.

The table gives the lasting drop over seeds 11 to 30, from
``make sim TEST=fade ESN0_DB=6 SEED=s`` with and without ``LANES=8``. Times are in blocks
from the AGC restart to lock. At 8 lanes seed 30 had no lock within the test's wait of
340,000 clocks and is left out of the means.

=====  ======  ======  ==========  ===  ======  =========  =======
lanes  mean    median  mean        AGC  FLL     estimates  PLL_ACQ
       blocks  blocks  symbols
=====  ======  ======  ==========  ===  ======  =========  =======
32     27,535  22,283  881,000     68   26,918  50.9       549
8      77,614  44,220  621,000     69   75,653  37.2       1,893
=====  ======  ======  ==========  ===  ======  =========  =======

The estimates spread by 1.73e-3 cycles per symbol rms at 32 lanes and 1.69e-3 at 8, and
15 % and 16 % of them fell within the threshold. Seed 11 relocks after 4,232 blocks at
32 lanes and 130,562 at 8 lanes, because it hands off after 8 estimates at 32 lanes and
after 63 at 8. The lane count accounts for a factor of 4 of such a gap and the spread
between seeds for the rest. The same spread sends a run past the test's wait of
2.56 million symbols now and then (seed 20 at 32 lanes, seeds 21 and 30 at 8 lanes).

A fade in AGC or IDLE has no effect, because the reference is not yet valid.

lcr_decide
----------

Per lane (edge 6), from the rotated sample (I, Q):

* hard decision ``d = 1`` for I < 0, else 0;
* symbol reliability ``r = min(15, (|I| * SOFT_SCALE) >> 10)``;
* symbol erased when ``r < ERASE_THR``;
* detector samples ``a = s``, b and c of the same lane, formed by lcr_pll (see there).

Differential decoding (edge 7). The predecessor of lane k is lane k - 1, and that of
lane 0 is lane N - 1 of the previous valid slot. A slot with the gap or first flag has
lost its lane-0 predecessor.

* ``bit_k = d_k xor d_(k-1)``;
* ``soft_k = min(r_k, r_(k-1))``, or 0 when the bit is erased;
* the bit is erased when either symbol is erased, when the predecessor was lost, or on
  every lane while the lock flag is clear or the block is in holdover.

The lane-0 predecessor register holds lane N - 1 of the last valid slot and is 0 after
reset. An erased bit still carries ``d_k xor d_(k-1)`` with whatever predecessor the
register holds, and only its soft value and erased flag show that it is not to be used.

The lock flag that block n sees at edge 7 is the register value in that cycle. Block sums
``A = sum a``, which is lcr_pll's S, ``B = sum b`` and ``C = sum c`` are registered at edge 7.

Lock and slip detectors (edge 8, valid slots only, all held in holdover, 28 bits
signed). At every edge at which the sequencer's clear register (``pll_lock_clear``) is
high, LA, LB, SR, SI, the update count F, the lock flag and the slip arm are cleared
instead, whether the slot is valid or not, and no lock-lost event is raised for it. The
pending slip flag is not cleared.

* ``LA <= LA + (((A << 8) - LA) >>> LOCK_SH)``, likewise ``LB`` from B;
* ``SR <= SR + (((A << 8) - SR) >>> SLIP_SH)``, likewise ``SI`` from C;
* ``F <= F + 1``, 16 bits unsigned, holding at 65,535;
* while the lock flag is clear, it is set when ``F >= 2^LOCK_SH``, ``LB > 0`` and
  ``256 LA >= LOCK_ON LB``, and while set it is cleared when ``256 LA < LOCK_OFF LB``,
  all with the F, LA and LB of before this update;
* a crossing is an update in which the new SR is negative and SI changes sign, positive
  from SI >= 0 to SI < 0 (the phase error grew through pi/2) and negative the other way;
* while not armed, a crossing arms the detector with its direction if the lock flag
  (before this update) is set and the new SR lies well left of the origin,
  ``-SR >= LB >>> 4`` with the LB of before this update;
* while armed, a crossing disarms it, because the vector went back the way it came
  (the crossing that armed it left SI on the far side, so the next sign change is
  always the other way);
* while armed, an update whose new SR is zero or positive disarms it, and counts a slip
  in the armed direction when the new SI lies on the far side of the real axis (SI < 0
  after a positive crossing, SI >= 0 after a negative one), whether or not the lock
  flag is still set.

The arm and its direction reset to 0. A slip is counted only once the averaged y^2
vector has turned through the negative real axis and come out into the right half-plane
beyond it. A vector that wavers on the negative axis arms and disarms without counting.
LB is the average total power, which the AGC holds near its target, so the guard on
arming is a fixed share of the input power. A short average that passes close to the
origin, where noise decides the side on which it crosses, therefore arms nothing. At -5
dB the guard lies at about a quarter of the signal part of SR, and at -10 dB at about
two thirds of it. The slip is reported when SR turns positive again, which comes later
than the crossing by the time the average takes to follow the vector. The arm is kept
when the lock flag drops during a slip, because the lock statistic dips while the phase
error passes pi/2 and would otherwise lose the slip it is meant to report.

The estimator counts turns of the loop's own phase error that the average can follow.
A step of the carrier phase by pi leaves y^2 unchanged, so it costs one decoded bit and
counts nothing (the pijump test shows this). A slip that completes in fewer blocks than
the average needs to follow it, about 2^SLIP_SH, can also pass without a crossing.

The lock flag can rise no earlier than the update after the 2^LOCK_SH-th one since the
clear (257 valid blocks at the reset LOCK_SH of 8). LA and LB start from 0, so right after
a clear their ratio is that of the first few blocks alone, and a loop that is still
pulling in passes LOCK_ON whenever its phase happens to lie near 0 or pi. The flag then
drops again within a few hundred blocks and the decoded bits are erased. Without the
count, the fade test over seeds 11 to 30 (``make sim TEST=fade ESN0_DB=6 SEED=s``, with
and without ``LANES=8``) failed in 6 of 20 runs at 32 lanes and in 11 of 20 at 8 lanes,
every one of them on such a lock after an FLL hand-off. With the count, one run at
32 lanes and two at 8 lanes fail, each on the test's wait for the FLL hand-off.

A slip sets a pending flag that goes out in the status of the next valid slot to pass
edge 7 after it, and the flag is consumed there. If the output buffer then drops that
beat, the slip mark is lost with it and the next written beat carries ``gap_out``.

The output buffer holds up to eight beats. Each clock, a valid slot's beat is written and
up to two beats leave. The port presents the oldest beat in the lower half and, while the
buffer holds two or more, the next one in the upper half with TKEEP set for it. A single
beat that is on show and not taken stays on show alone until it is taken, because
AXI4-Stream does not let TKEEP change under backpressure. A write
to a full buffer that is not drained in the same clock drops the new beat, sets the sticky
overflow flag, counts it and marks the next written beat. With the output unstalled the
buffer holds one beat, and latency is back at its base within one clock more than a stall
lasted.

Commit
------

Firmware writes the shadow registers and then COMMIT. The marker travels with block B
and every unit loads its own active copies as the marker enters the stage that uses them,
so block B is the first block processed entirely with the new values. The marker moves
every clock, so a commit completes a fixed number of clocks after the write.

Unit boundaries
---------------

The units connect by these registered signals (N = LANES). The testbench may observe
them through hierarchical references for the model comparison.

==========================  =====  ===========  ============================================
signal                      width  from         meaning
==========================  =====  ===========  ============================================
ing_valid_s1                1      ingress      slot valid (edge 1)
ing_first_s1, ing_gap_s1    1      ingress      first beat of the stream, missing beat before
ing_commit_s1               1      ingress      commit marker
ing_blk_s1                  48     ingress      block index
ing_data_s1                 16N    ingress      raw samples, lane k at [16k+15:16k], I low
ing_running                 1      ingress      stream running
ing_missing                 1      ingress      missing-beat event, one clock
ing_blkcnt                  48     ingress      block counter
ing_pps_capture             48     ingress      block counter at the last PPS edge
ing_pps_event               1      ingress      capture event, one clock
agc_*_s3                    ...    agc          the slot at edge 3, agc_data_s3 is 20N bits
agc_settled                 1      agc          settled flag
agc_gain                    16     agc          G
nco_phase, nco_freq         32     nco_rot      theta_reg and f_reg
rot_*_s5                    ...    nco_rot      the slot at edge 5, rot_data_s5 is 20N bits
pll_delta                   32     pll          delta of the slot at edge 8
pll_sens_s6                 14N    pll          per-lane s, lane k at [14k+13:14k]
pll_power_s6                14N    pll          per-lane b, unsigned, packed alike
pll_cross_s6                15N    pll          per-lane c, lane k at [15k+14:15k]
pll_sens_sum_s7             14+n   pll          S of the slot at edge 7, n = log2 N
pll_nu                      48     pll          integrator
pll_state                   3      pll          sequencer state
pll_gear_trk                1      pll          gains of the step in pll_delta
pll_lock_clear              1      pll          lock-detector clear, one clock
dec_locked                  1      decide       lock flag
dec_lock_gained, _lost      1      decide       lock flag edges, one clock
dec_slip, dec_slip_neg      1      decide       slip event and its direction, one clock
dec_drop                    1      decide       output beat dropped, one clock
dec_overflow                1      decide       sticky overflow
dop_f_eph                   32     doppler      ephemeris frequency (edge 2)
dop_applied, dop_late       1      doppler      segment applied, applied late, one clock
dop_count                   4      doppler      queue entries
fll_f_fll                   32     fll          FLL frequency
fll_handoff_req             1      fll          hand-off request
fll_handoff_step            32     fll          the step carried by the request
fll_estimate                32     fll          last estimate, for observation
fll_update                  1      fll          an estimate counted, one clock
pll_handoff_ack             1      pll          hand-off taken (combinational)
pll_hold                    1      pll          state is HOLDOVER
pll_stale                   1      pll          held frequency is stale
pll_agc_restart             1      pll          AGC restart, one clock
agc_fade                    1      agc          fade flag (edge 5)
agc_fade_start, _end        1      agc          fade flag edges, one clock
==========================  =====  ===========  ============================================

Samples in ``agc_data_s3`` and ``rot_data_s5`` put lane k at ``[20k+19:20k]`` with I in
the low 10 bits.
