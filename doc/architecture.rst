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
3       gain shift and saturate, block power   lcr_agc
3       lane phases (beside the AGC)           lcr_nco_rot
4       table lookup and products              lcr_nco_rot
4       log2 power, gain update                lcr_agc (side path)
5       rotated samples                        lcr_nco_rot
6       per-lane error and sensitivity         lcr_pll
6       decisions and symbol soft values       lcr_decide
7       block sums, scaled sensitivity         lcr_pll
7       differential decoding, beat packing    lcr_decide
8       loop filter, sequencer                 lcr_pll
8       output buffer write                    lcr_decide
8       lock and slip detector update          lcr_decide (side path)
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

The default ``AGC_TARGET`` of 17.0 (1088) is ``log2(32 * 64^2)``, unit power per symbol
for 32 lanes.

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
blocks. The plan counted 5, which would need delta to enter the lane-phase sum in the
clock that forms it. We register delta instead, because the lane-phase stage is already
the longest sum in the datapath.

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

Per lane (edge 6), from the rotated sample (I, Q):

* tanh detector: ``t = TANH[min(|I| >> 2, 63)]`` with ``TANH[i] = round(127 tanh(i/16))``,
  ``v = Q t``, ``eps = rnd(v, 5)`` for I >= 0 and ``-rnd(v, 5)`` for I < 0;
* linear detector (``LOOP_CFG.DET_LINEAR``): ``eps = sat_14(rnd(Q I, 4))``;
* sensitivity ``s = rnd(I I - Q Q, 6)``.

Block sums (edge 7): ``E = sum eps`` and ``S = sum s`` (14 + log2 N bits), and
``S_hat = sat_16(rnd(S * COMP_M, 8))``.

Loop filter (edge 8). For a valid slot in PLL_ACQ or TRACK:

* ``dq_j = delta_j >>> 10`` for the delta of each of the previous five slots (delta is 0
  for an invalid slot or outside PLL_ACQ and TRACK);
* ``dv_j``, the integrator increment ``rnd(E_c KI_M 2^KI_E, 12)`` of slot j before the
  wrap (0 whenever nu did not take a step);
* ``W = dv_{n-2} + 2 dv_{n-3} + 3 dv_{n-4} + 4 dv_{n-5}``;
* ``D = dq_{n-1} + dq_{n-2} + dq_{n-3} + dq_{n-4} + dq_{n-5} + sat_24((N W) >>> 26)``;
* ``X = rnd(S_hat * D, 17)`` and ``E_c = sat_20(E - X)``;
* ``delta_n = wrap_32(rnd(E_c * KP_M * 2^KP_E, 12))``;
* ``nu <= wrap_48(nu + rnd(E_c * KI_M * 2^KI_E, 12))``.

Otherwise ``delta_n = 0`` and nu holds, except in IDLE, where nu is cleared. The gains are
those of the acquisition gear in PLL_ACQ and of the tracking gear in TRACK, unless
``LOOP_CFG.GEAR`` forces one. The step of slot n uses the sequencer state from before
that step.

D is the phase by which the loop's own corrections issued after block n was rotated
would have moved block n, in units of 2^-22 cycles. The proportional steps count once
each. An integrator step issued at slot j would have added ``N dv_j`` of phase for every
block between j + 1 and n, which is the weight ``n - 1 - j`` in W, and the last step has
no weight yet. ``S_hat * D`` predicts the error those corrections would have removed. To first order the compensated loop then behaves as a loop with a delay of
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

The ``S_hat * D`` product includes the delta written at the previous edge, so the
recurrence closes in one clock. This is the tightest path of the loop.

Gains in the registers are in phase LSB (2^-32 cycles) and integrator LSB (2^-48
cycles per symbol) per error LSB (2^-8). From the loop design, ``Kp = K1 / (2 pi)`` and
``Ki = K1 K2 / (2 pi)`` in cycles per unit error, with ``K1`` already divided by the
detector slope Kd at the operating point. ``KP_M 2^(KP_E-12) = Kp 2^24`` and
``KI_M 2^(KI_E-12) = Ki 2^40``.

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

Acquisition sequencer
---------------------

The sequencer steps at edge 8 of every slot, valid or not. Its inputs are registers:
``CTRL.ENABLE``, the stream-running flag of ingress, the AGC settled flag, the lock flag
of lcr_decide and a REACQUIRE pulse from the CSR.

=========  =================================================================
state      leaves when
=========  =================================================================
IDLE       ENABLE is set and the stream runs: to AGC
AGC        the AGC is settled: to FLL, or to PLL_ACQ with the FLL disabled
FLL        the hand-off completes: to PLL_ACQ
PLL_ACQ    lock holds for GEAR_DWELL valid slots: to TRACK
TRACK      (reacquire causes only)
HOLDOVER   fade end: back to the state it came from
=========  =================================================================

Rules, in order of priority in one step:

1. ENABLE clear moves every state to IDLE, clears nu and the lock detector.
2. A reacquire cause in PLL_ACQ or TRACK moves to FLL, or restarts PLL_ACQ when the FLL
   is disabled, keeps the frequency and clears the lock detector. The causes are the
   REACQUIRE command, a valid slot with the gap flag, no lock within ACQ_TIMEOUT valid
   slots of entering PLL_ACQ (0 disables the timeout), and UNLOCK_N consecutive unlocked
   valid slots once lock has been gained in this episode.
3. Fade and hand-off rules (lcr_fll and the fade detector).
4. The transitions of the table above.

``GEAR_DWELL`` counts consecutive locked valid slots in PLL_ACQ and restarts on an
unlocked one. The clear register ``pll_lock_clear`` is high while the state is IDLE or
AGC and for one clock after every step that enters PLL_ACQ, so the lock flag can only
rise once the loop runs. While the clear is high the sequencer takes the lock flag as
clear.

Until lcr_fll is present the sequencer goes from AGC straight to PLL_ACQ, and every
reacquire cause restarts PLL_ACQ, as with the FLL disabled.

Fades and holdover
------------------

The fade detector and holdover are specified here and arrive with the fade detector in
lcr_agc. The detector works on the pre-gain input power, not on the closed-loop AGC
error, because the fast-attack AGC follows a slow fade closely enough that its error
never reaches the depth. A short average of the log2 block power is compared with a
reference level that is taken when the AGC settles and then tracks very slowly. The fade
starts below ``reference - depth`` and ends after M blocks above
``reference - depth + hysteresis``. The reference is frozen during a fade.

A fade moves FLL, PLL_ACQ and TRACK to HOLDOVER, which remembers the state it came from.
In holdover the AGC gain, the integrator, the FLL, the lock detector, the slip detector
and the PLL_ACQ timer hold, delta is 0, every lane is erased and the NCO runs on
``f_eph + f_fll + nu``. At fade end the sequencer returns to the remembered state on the
held frequency, and lock loss cannot act during a grace period.

A drop in input power can last. The AGC may settle on a scintillation peak, or the
signal may come back from a cloud 6 dB weaker and still usable, so the power never
climbs back over ``reference - depth + hysteresis``. We therefore let the holdover limit
end the fade itself: when holdover has lasted its limit, the held frequency is marked
stale, the fade is cleared, the AGC settles again on the new level, the reference is
taken again and the sequencer enters FLL, whose coherence gate rejects noise. The
timeout never starts the FLL while the fade is still held. The reference is also taken
again whenever lock is gained.

lcr_decide
----------

Per lane (edge 6), from the rotated sample (I, Q):

* hard decision ``d = 1`` for I < 0, else 0;
* symbol reliability ``r = min(15, (|I| * SOFT_SCALE) >> 10)``;
* symbol erased when ``r < ERASE_THR``;
* detector samples ``i3 = I >>> 3`` and ``q3 = Q >>> 3`` (7 bits signed), with
  ``a = i3^2 - q3^2``, ``b = i3^2 + q3^2`` and ``c = 2 i3 q3``.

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
``A = sum a``, ``B = sum b`` and ``C = sum c`` are registered at edge 7.

Lock and slip detectors (edge 8, valid slots only, all held in holdover, 28 bits
signed). At every edge at which the sequencer's clear register (``pll_lock_clear``) is
high, LA, LB, SR, SI and the lock flag are cleared instead, whether the slot is valid or
not, and no lock-lost event is raised for it. The pending slip flag is not cleared.

* ``LA <= LA + (((A << 8) - LA) >>> LOCK_SH)``, likewise ``LB`` from B;
* ``SR <= SR + (((A << 8) - SR) >>> SLIP_SH)``, likewise ``SI`` from C;
* while clear, the lock flag is set when ``LB > 0`` and ``256 LA >= LOCK_ON LB``, and
  while set it is cleared when ``256 LA < LOCK_OFF LB``, both with the LA and LB of
  before this update;
* a slip is counted while locked when the new SR is negative and SI changes sign; from
  SI >= 0 to SI < 0 is a positive slip (the phase error grew through pi/2).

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
pll_nu                      48     pll          integrator
pll_state                   3      pll          sequencer state
pll_gear_trk                1      pll          gains of the step in pll_delta
pll_lock_clear              1      pll          lock-detector clear, one clock
dec_locked                  1      decide       lock flag
dec_lock_gained, _lost      1      decide       lock flag edges, one clock
dec_slip, dec_slip_neg      1      decide       slip event and its direction, one clock
dec_drop                    1      decide       output beat dropped, one clock
dec_overflow                1      decide       sticky overflow
==========================  =====  ===========  ============================================

Samples in ``agc_data_s3`` and ``rot_data_s5`` put lane k at ``[20k+19:20k]`` with I in
the low 10 bits.
