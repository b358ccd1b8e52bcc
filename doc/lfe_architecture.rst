looper-FE microarchitecture
===========================

looper-FE is the timing-recovery and polarization-demultiplexing front end of looper-CR.
It takes the four 8-bit converters of a dual-polarization receiver (X I, X Q, Y I and Y Q)
at two samples per symbol. It steers the sampling clock through a 7-bit phase code so that
every even sample falls on a symbol centre, separates the two polarizations with an
adaptive 2x2 complex butterfly, and hands each polarization on as a looper-CR input beat.
One beat of N lanes arrives every clock at 96 MHz and leaves on the X and Y streams
exactly 6 clocks later. There is no TREADY and nothing stalls.

This document is the design as the RTL and the bit-exact C model (``dv/model/lfe_fx_*.c``)
both implement it. The numbers here are normative. The model is written from them and
compared with the RTL every clock, so where the two differ this text decides. Ports and
registers are in ``lfe_interface.rst``.

How the block works
-------------------

Every clock the block forms one slot from the input beat, valid or not, and passes it down
a fixed pipeline. The units are:

===========  ===============================================================================
unit         job
===========  ===============================================================================
lfe_ingress  registers the beat, flags missing beats, counts clipped codes, delays each
             converter by a whole number of samples and subtracts its DC estimate
lfe_level    measures the block power, averages it and takes its log2, and from that forms
             the common normalization, the starting tap and the settled and fade flags
lfe_timing   sums the Gardner detector over the lanes and both polarizations, drives the
             phase code through a PI filter with a slew limit, keeps the timing lock flag
             and runs the sequencer
lfe_pol      the butterfly ``z_x = a x + b y``, ``z_y = c x + d y`` on the on-time samples of
             every lane, rounded and saturated to 8 bits
lfe_cma      adapts the taps from four symbol pairs a block, with a separation term in DUAL,
             and keeps the modes, the singularity monitor, the convergence flag and the gate
lfe_egress   registers the two butterfly outputs onto the output streams
lfe_csr      the APB4 register block, with shadow registers, commit, counters, interrupts
             and snapshots
===========  ===============================================================================

There is no gain in the sample path. The level unit gives one normalization factor per
block, about 1 / P for the mean square P per converter sample, and it scales both the
timing detector sum and the CMA step. The loop gain and the adaptation speed therefore do
not depend on the input level. One factor serves both polarizations, because separate
gains would distort the Jones matrix.

The sequencer in lfe_timing takes the front end from IDLE (ENABLE clear, or for one block
after a holdover past its limit) through LEVEL,
where the level averages fast until it settles, to T_ACQ, where the timing loop runs in
its acquisition gear with the taps at the scaled identity. After timing lock has held for
a dwell it moves to T_TRACK, where the tracking gear runs and the taps adapt. A fade in
T_ACQ or T_TRACK moves it to HOLDOVER, which freezes the loop and the taps while the code
keeps turning at the held rate. The output gate opens in T_TRACK once timing is locked
and, if GATE_POL asks for it, the polarization has converged.

The slot pipeline
-----------------

Edges are counted from the beat on ``s_axis``. Edge 0 starts the cycle in which the beat
is on the input, and edge 1 samples it. Block n is the slot whose beat was on ``s_axis``
in the cycle before edge n + 1, so its edge e is the clock edge n + e, and edge e of block
n is also edge e - 1 of block n + 1. A register "loads at e" from the values its inputs had
in the cycle before e, and a value "before edge e" is the value in the cycle that ends with
that edge. A signal named ``_sK`` belongs to the slot of the beat that was on the input K
edges earlier, and the "sK clock" of block n is the cycle before its edge K + 1, in which
its slot is on the ``_sK`` signals. Unit inputs without a stage suffix (``lvl_norm_mant``,
``csr_enable`` and so on) are sampled the same way. N is ``LANES``, which must be a power
of two from 4 to 128. The builds use 32, 8 and 4.

======  ==================================  ================================================
edge    datapath                            side paths
======  ==================================  ================================================
1       beat register, valid, missing beat
2       deskew and DC removal               clip counts, DC block sums
        (``ing_smp_s2``)
3       butterfly samples and taps          DC update, power partial sums, Gardner terms,
                                            CMA samples picked, singularity determinant
4       butterfly sums of products,         power partial sums, detector group sums, CMA
        rounded                             samples scaled
5       butterfly outputs saturated         block powers (``lvl_pow_*_s5``), detector block
        (``pol_z*_s5``)                     sum, gain words, CMA reference weighting
6       egress registers, the output ports  level averages, loop terms, lock averages, CMA
                                            modulus errors and products
7                                           log2 of the level, loop filter and the code at
                                            the port, lock flag, sequencer, CMA pair sums
8                                           normalization, starting tap, settled and fade
                                            detectors, tap accumulators
9                                           CMA threshold compares
10                                          CMA convergence flag
======  ==================================  ================================================

A beat is presented on ``m_axis_x`` and ``m_axis_y`` in the cycle after its edge 6, so the
latency is ``LFE_LATENCY`` = 6 clocks for every beat. The stage map of ``lfe_defs.vh``
names these edges (``LFE_EDGE_INGRESS`` to ``LFE_EDGE_CODE``).

Signals between units are registers, so a unit that reads another unit's register sees
the values written at earlier edges only. The sequencer writes ``seq_state`` at edge 7 of
every block. We write S_n for the state loaded at edge 7 of block n, so the state that a
stage of block n sees before its edge e is S_{n+e-8}: S_{n-1} before edge 7, S_{n-2} before
edge 6 and S_{n-3} before edge 5. The state after reset is IDLE and counts as S_{-1},
S_{-2} and so on.

The loops and their delays
--------------------------

The timing loop closes outside the block. The detector terms of block n register at its
edge 3, the block sum at edge 5, the scaled loop terms at edge 6, and the filter moves the
port code at edge 7. The code presented in a cycle reaches the sampling of the beat
presented L clocks later, where L is the synthesizer's latency, 2 to 8 clocks. The loop
delay is therefore 7 clocks in the block plus L, so at most 15 blocks. For example, the
beat on ``s_axis`` in cycle 100 moves the code at edge 107, and with L = 8 that code first
samples the beat on ``s_axis`` in cycle 115.

The tap loop closes inside the block. The gradient of block n lands in the tap
accumulators at its edge 8, and the butterfly of block n + 6 registers the taps at its own
edge 3, which is edge 9 of block n. The tap loop delay is D = 6 blocks.

Arithmetic conventions
----------------------

We use the notation of the looper-CR Microarchitecture, Arithmetic conventions. All
products and sums are exact integers unless a step says otherwise.

* ``rnd(v, s)`` is ``floor((v + 2^(s-1)) / 2^s)`` for s >= 1 and ``v`` for s = 0, so ties
  round toward plus infinity;
* ``v >>> s`` is ``floor(v / 2^s)``, and ``v << s`` is ``v * 2^s``;
* ``sat_w(v)`` clamps to the signed range of w bits.

Unit boundaries
---------------

Every signal between the units of ``lfe_top`` is listed here with its format and the clock
edge at which it holds the value for a beat. One slot passes every stage on every clock,
valid or not, and the commit marker rides with it.

Sample beats
~~~~~~~~~~~~

``s_axis_tdata`` and ``ing_smp_s2`` hold four converters of 2N samples, 8-bit two's
complement. Converter c (0 X I, 1 X Q, 2 Y I, 3 Y Q) takes bits [16Nc + 16N - 1 : 16Nc],
and sample m of a converter takes bits [8m + 7 : 8m] inside that, sample 0 the earliest.
Sample 2k is the on-time sample of symbol k of the beat (lane k), and sample 2k + 1 lies
half a symbol after it. The Gardner term of lane 0 takes samples 2N - 2 and 2N - 1 of the
previous beat, as does the CMA pair of lane 0 with the last lane of the previous beat.

``pol_zx_s5``, ``pol_zy_s5`` and the output streams use looper-CR's input format: lane k
in bits [16k + 15 : 16k], I in the low byte, Q in the high byte, 8-bit two's complement.

Taps
~~~~

A complex tap is 24 bits, ``{Q, I}``, each 12-bit two's complement with LSB 2^-9 (range
-4 to 4 - 2^-9). ``cma_taps`` and ``csr_taps`` pack a, b, c and d with a lowest:
a in [23:0], b in [47:24], c in [71:48] and d in [95:72]. The butterfly forms
``z_x = a x + b y`` and ``z_y = c x + d y`` on the on-time samples of every lane.

Signals
~~~~~~~

========================  =====  ==========================================================
signal                    edge   meaning
========================  =====  ==========================================================
ing_valid_s2              2      the slot holds a delivered beat
ing_prev_valid_s2         2      the slot before it held a delivered beat
ing_touch_s2              2      a sample of the slot came from a missing beat (the beat
                                 itself missing, or deskew reaching into a missing one or
                                 into the time before the stream started)
ing_commit_s2             2      the commit marker: this slot is block B of a commit
ing_smp_s2                2      deskewed samples with the DC estimate removed, saturated
ing_running               any    a beat has arrived since ENABLE was set
ing_missing               any    pulse, one clock per missing beat after the stream started
ing_clip_count            any    per converter (XI lowest), codes at -128 or +127 in the
                                 delivered beat registered at edge 1, CLIP_W bits each
ing_dc                    any    per converter, DC estimate rounded to a code, 8 bits each
lvl_log                   any    log2 of the averaged mean square per converter sample,
                                 unsigned, LSB 2^-6
lvl_norm_mant/exp         any    normalization g = mant * 2^-(9 + exp), about 1 / P for the
                                 averaged mean square P per converter sample
lvl_tap0                  any    starting tap, about 2^9 sqrt(R / (2 P)) with R = 2^11,
                                 taken from lvl_log as the level unit states
lvl_y_gt_x                any    the averaged Y power exceeds the X power
lvl_settled, lvl_fade     any    level flags
lvl_pow_on_s5             5      sum of squares of the on-time samples of all four
                                 converters in the slot (valid with lvl_pow_valid_s5)
lvl_pow_mid_s5            5      the same over the mid samples
tim_code                  7      the phase code at the port; a beat moves it at edge 7
tim_nu                    any    the frequency integrator, steps per block, LSB 2^-28
tim_phi                   7      the phase demand inside the loop filter (``u_loop``), code
                                 steps modulo 128 with 28 fraction bits; not a port of the
                                 unit, but the testbench reads it for the jitter target
tim_locked, tim_gear_trk  any    timing lock and the tracking gear
seq_state                 any    sequencer state (LFE_ST_*)
seq_hold                  any    HOLDOVER: DC, level reference, integrator, lock detector
                                 and taps are frozen
seq_stale                 any    the last run of missing beats passed HOLD_CFG.LIMIT
seq_tap_init              any    pulse: load the starting taps (entry to T_ACQ from LEVEL)
seq_cma_run               any    the taps may adapt (T_TRACK)
seq_gate_clear            any    pulse: close the output gate (IDLE, REACQUIRE, T_ACQ)
pol_valid_s5              5      ing_valid_s2 three clocks later
pol_prev_valid_s5         5      ing_prev_valid_s2 three clocks later
pol_touch_s5              5      ing_touch_s2 three clocks later
pol_zx_s5, pol_zy_s5      5      butterfly outputs, rounded and saturated
pol_sat_x, pol_sat_y      5      per output, I and Q components saturated in the slot
cma_taps                  any    live taps, used by the butterfly product at edge 3
cma_mode                  any    the active polarization mode
cma_gate_open             any    the output gate, read by egress at edge 6
cma_converged(_rise)      any    convergence flag and its rising pulse
cma_singular              any    pulse: the Y row was re-initialized
========================  =====  ==========================================================

Commit
------

Firmware writes the shadow registers and then COMMIT. ``csr_commit_req`` is one clock wide,
and ingress puts it on the slot that it forms next, which is ``ing_commit_s2`` two clocks
later. That slot is block B of the commit. The ``csr_*`` buses carry the shadow registers
whole, and a unit takes the fields it needs. Each unit keeps the active copy of its shadow
fields in ``lcr_commit_reg`` and loads it as the marker passes the stage that first uses
the field, so every field takes effect from block B on. A stage reads a field as "used":
the shadow value in the clock in which the marker passes that stage, and the active copy
otherwise. The unit sections below give, for each field, the stage that uses it.

lfe_ingress
-----------

Ingress registers the ADC beat at edge 1, shifts each converter by its own whole number of
samples, removes the converter's DC estimate and hands the slot on at edge 2. Every clock
forms one slot, valid or not, and nothing stalls. We also count clipped codes per
converter and flag missing beats here, because this is the only place that sees the raw
codes and the raw ``tvalid``.

Stream and slot flags
~~~~~~~~~~~~~~~~~~~~~

All of these are registers written at every edge. They reset to 0, except
``ing_touch_s2``, which resets to 1 because the slot it describes is invalid.

=====================  =====  ============================================================
register               edge   value loaded
=====================  =====  ============================================================
ing_running            1      0 when ``csr_enable`` is 0, else 1 when ``s_axis_tvalid``,
                              else held
ing_missing            1      ``csr_enable & ing_running & !s_axis_tvalid`` (one clock
                              per missing beat, ``ing_running`` as before the edge)
valid (internal)       1      ``csr_enable & s_axis_tvalid``
commit (internal)      1      ``csr_commit_req``
ing_valid_s2           2      valid of the slot
ing_prev_valid_s2      2      ``ing_valid_s2`` as before the edge, so the validity of the
                              slot before
ing_commit_s2          2      commit of the slot
ing_touch_s2           2      ``!valid | (!ing_valid_s2 & skew_any)``, with
                              ``ing_valid_s2`` as before the edge and skew_any set when any
                              of the four skews used by the slot (below) is non-zero
=====================  =====  ============================================================

A slot is touched when it is invalid, or when its deskew reaches into a slot that held no
delivered beat. That slot before can be a missing beat, or no beat at all because the
stream has just started. Note that with all skews at 0 a valid slot is never touched.

Beat register and deskew
~~~~~~~~~~~~~~~~~~~~~~~~

The beat register D (2,048 bits at 32 lanes) loads ``s_axis_tdata`` at edge 1 whenever
``s_axis_tvalid`` is 1, whatever ``csr_enable``, and holds otherwise. It has no reset. Let
``D[c][m]`` be sample m (0 to 2N - 1) of converter c in the layout of the sample beats
(Unit boundaries).

The history H holds the last seven samples of each converter of the slot before. At
edge 2 it loads ``H[c][j] = D[c][2N - 7 + j]`` (j = 0 to 6) when the slot at edge 1 was
valid, and 0 when it was not. H resets to 0.

With ``s_c`` the skew of converter c (DESKEW field, 0 to 7), the deskewed sample is

* ``d[c][m] = D[c][m - s_c]`` for m >= s_c;
* ``d[c][m] = H[c][7 + m - s_c]`` for m < s_c, which is sample 2N + m - s_c of the slot
  before, or 0 when that slot was invalid.

So a skew of s delays that converter by s samples. For example, with ``s_XI = 2`` sample 0
of XI in slot n is sample 2N - 2 of XI in slot n - 1, and sample 5 is sample 3 of slot n.

DC removal and output
~~~~~~~~~~~~~~~~~~~~~

``ing_smp_s2`` is written at every edge 2 with, per converter and sample,

* ``y[c][m] = sat_8(d[c][m] - q_c)`` when DC_CFG.ENABLE used by the slot is 1;
* ``y[c][m] = d[c][m]`` when it is 0.

``q_c`` is the rounded DC estimate (``ing_dc``, below) as before edge 2 of the slot, which
includes the updates of blocks up to n - 2. On invalid slots ``ing_smp_s2`` is still
formed by these rules and carries no meaning. Before the first beat after reset it is
unknown in a four-state simulator, because D has no reset.

DC estimate
~~~~~~~~~~~

Each converter has an estimate ``DC_c``, 16 bits signed with 8 fraction bits
(``LFE_DC_W``, ``LFE_DC_FRAC``), reset to 0, and a rounded copy ``q_c``, 8 bits signed,
reset to 0. ``ing_dc`` is the four ``q_c`` packed with XI in [7:0].

At edge 2 of block n the block sum ``S_c = sum over m of D[c][m]`` of the raw codes (not
deskewed, 2N samples, ``log2(2N) + 8`` bits signed) is registered with the slot's valid
flag. At edge 3 of block n, in order of priority:

#. ``csr_enable`` is 0 before the edge: ``DC_c`` and ``q_c`` load 0.
#. the slot is invalid, or ``seq_hold`` is 1 before the edge: both hold.
#. otherwise, with ``x = S_c * 2^(8 - log2(2N))`` (the block mean in LSB 2^-8, 16 bits
   signed) and ``sh`` = DC_CFG.SH used by the slot:
   ``DC_c <= DC_c + rnd(x - DC_c, sh)`` (the difference is 17 bits signed), and
   ``q_c <= sat_8(rnd(DC_c_new, 8))`` from the new value.

``seq_hold`` before edge 3 of block n is the sequencer state after its step of block
n - 5. The new value always lies between the old one and x, so the sum needs no
saturation. We round the step rather than floor it, because with ``sh`` = 10 a floored
step would let the estimate sit up to four codes below the true mean.

ENABLE clear therefore zeroes the estimate within one clock, and the first slot after
ENABLE is set again has nothing subtracted. DC_CFG.ENABLE at 0 keeps the estimate running
(it is still seen on ``ing_dc``) and only stops the subtraction.

Clip count
~~~~~~~~~~

``ing_clip_count`` holds four fields of ``CLIP_W = log2(2N) + 1`` bits, XI lowest. At
edge 2 field c loads the number of samples ``D[c][m]`` equal to -128 or +127 when the slot
at edge 1 is valid, and 0 when it is not. It resets to 0. The count is of raw codes before
deskew and DC removal, so it lines up with ``ing_valid_s2`` and a beat is counted once.

Register fields
~~~~~~~~~~~~~~~

The active copies reset to ``LFE_RST_DESKEW`` and ``LFE_RST_DC_CFG``.

==============  =====================  =========================================
field           stage that uses it     marker seen by the stage
==============  =====================  =========================================
DESKEW (all)    edge 2 deskew, touch   commit of the slot at edge 1
DC_CFG.ENABLE   edge 2 subtraction     commit of the slot at edge 1
DC_CFG.SH       edge 3 DC update       ``ing_commit_s2``
==============  =====================  =========================================

Special slots
~~~~~~~~~~~~~

==========================  ==============================================================
case                        behaviour
==========================  ==============================================================
invalid slot                no DC update, clip count 0, touched, samples meaningless
valid slot after an         H is 0, so the reaching samples are ``sat_8(0 - q_c)``; touched
invalid one                 when any skew is non-zero
HOLDOVER                    DC estimates frozen, the subtraction goes on
ENABLE clear                every slot invalid, ``ing_running`` 0, DC estimates 0
reset                       every register above 0, except ``ing_touch_s2`` (1) and D (no
                            reset)
==========================  ==============================================================

lfe_level
---------

The level unit measures the input power of every valid block, averages it and takes its
log2. From that log it derives the common normalization for the timing detector and the
CMA step, and the starting tap for the butterfly. A second, faster average of the same
power feeds a fade detector modelled on the one in looper-CR's AGC. There is no gain in
the sample path, so the samples leave ingress unchanged by this unit.

Block powers
~~~~~~~~~~~~

Every sample y of ``ing_smp_s2`` is squared (``y^2``, 15 bits unsigned). The squares are
summed in a tree whose partial sums are registered at edges 3 and 4, and at edge 5 four
sums are registered. Each is 0 when the slot is invalid.

=================  =====================================================  =============
register           sum of squares over                                    width
=================  =====================================================  =============
lvl_pow_on_s5      samples 2k (k = 0 to N - 1) of all four converters     ``17 + log2 N``
lvl_pow_mid_s5     samples 2k + 1 of all four converters                  ``17 + log2 N``
pow_x (internal)   all 2N samples of XI and XQ                            ``17 + log2 N``
pow_y (internal)   all 2N samples of YI and YQ                            ``17 + log2 N``
=================  =====================================================  =============

``lvl_pow_on_s5`` and ``lvl_pow_mid_s5`` are zero-extended to 32 bits.
``lvl_pow_valid_s5`` is ``ing_valid_s2`` three clocks later. Touched slots are valid and
count with whatever ingress put in them.

Averages
~~~~~~~~

The averages hold the mean square per converter sample with 16 fraction bits. With
``K = 16 - log2(8N)`` the inputs are ``x_X = pow_x * 2^K`` and ``x_Y = pow_y * 2^K`` (each
at most 2^29), and ``x_T = x_X + x_Y``. Three registers, all reset to 0:

* ``AX`` and ``AY``, 30 bits unsigned, the level averages of X and Y;
* ``AF``, 31 bits unsigned, the fade average of the total.

Each moves by ``A <= A + ((x - A) >>> sh)`` (the difference is one bit wider than A,
signed, and the result never leaves the range of A). At edge 6 of block n, with the state
S_{n-2} before the edge:

==========================  =====================================  =====================
S_{n-2}                     AX, AY                                 AF
==========================  =====================================  =====================
IDLE                        load 0                                 load 0
LEVEL, valid slot           step with sh = LEVEL_CFG.SH_FAST       step with SH_FAST
T_ACQ or T_TRACK, valid     step with sh = LEVEL_CFG.SH_SLOW       step with SH_FAST
HOLDOVER, valid             hold                                   step with SH_FAST
invalid slot (not IDLE)     hold                                   hold
==========================  =====================================  =====================

The level P is ``(AX + AY) * 2^-16``, the mean square per converter sample.

Log2
~~~~

``LOG(v)`` of a 31-bit value v with 16 fraction bits is, with 6 fraction bits:

* 0 when ``v < 2^16`` (a level below 1 reads as 1);
* otherwise, with p the index of the leading one of v minus 16 (0 to 14) and
  ``m = (v >> (p + 10)) & 63``, ``LOG(v) = 64 p + LOG2_FRAC[m]``, where ``LOG2_FRAC`` is
  the table of ``lcr_log2_rom``, ``round(64 log2(1 + m / 64))``.

At every edge 7 (every clock, from the averages as before the edge):

* ``lvl_log <= LOG(AX + AY)``, 12 bits (at most 959);
* ``fade_log <= LOG(AF)`` (internal, 12 bits);
* ``lvl_y_gt_x <= AY > AX``.

So the values after edge 7 of block n include the update of block n. All reset to 0.

Normalization and starting tap
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are written at every edge 8 from ``lvl_log`` as before the edge. With ``e = L >> 6``
and ``f = L & 63`` for ``L = lvl_log``:

* ``lvl_norm_exp = e`` (0 to 14);
* ``lvl_norm_mant = 512`` when f = 0, else ``GAIN_MANT[64 - f]``, where ``GAIN_MANT`` is
  the table of ``lcr_gain_rom``, ``round(256 * 2^(i / 64))``. The mantissa is
  ``round(2^(9 - f / 64))``, 256 to 512, and g = mant 2^-(9 + exp) is close to 1 / P.

The starting tap aims at ``|z|^2 = R`` for R = 2^11 with the power split evenly, that is
``round(2^9 sqrt(R / (2 P))) = round(2^(14 - L / 128))``. We take it from the same table
with L halved:

* ``u = 896 - ((L + 1) >> 1)`` (416 to 896), ``h = u >> 6`` (6 to 14), ``r = u & 63``;
* ``t = rnd(GAIN_MANT[r] * 2^h, 8)``;
* ``lvl_tap0 = min(t, 2047)``, 12 bits, never negative.

For example, a level of 1,024 (L = 640) gives u = 576, h = 9, r = 0 and t = 512, a tap
of 1.0, and the output power of the identity is 1.0 * 2 * 1,024 = R. A level of 64 or
less saturates to 2047. ``lvl_norm_mant`` resets to 512, ``lvl_norm_exp`` to 0 and
``lvl_tap0`` to 2047, which are the values for L = 0.

Settled detector
~~~~~~~~~~~~~~~~

The detector checks that the level has stopped moving. It keeps an anchor (12 bits) and
a count (16 bits), both reset to 0, and steps at edge 8 of block n on ``lvl_log`` as before
the edge, with the state S_n before the edge. TOL and SETTLE are LEVEL_CFG fields.

#. S_n is IDLE: anchor and count load 0, the flag loads 0.
#. the slot is invalid, or S_n is HOLDOVER: all hold.
#. ``|lvl_log - anchor| > TOL``: the anchor loads ``lvl_log`` and the count loads 0.
#. otherwise the count adds 1, saturating at 65,535.

Outside IDLE ``lvl_settled`` loads ``count >= SETTLE`` with the count after this edge and
the SETTLE used by the slot, at every edge 8. SETTLE at 0 therefore gives a flag of 1 at
every edge outside IDLE. With the reset fields (fast average 2^4, TOL 16, SETTLE 64) a
step in the input power settles some 64 to 100 valid blocks after the level passes within
a quarter octave of its end value.

Fade detector
~~~~~~~~~~~~~

The detector compares ``fade_log`` with a slow reference REF, 27 bits unsigned with 21
fraction bits (15 more than the log), reset to 0. REF is valid from the first slot that
takes it until the state is IDLE or LEVEL. Steps are at edge 8 of block n with the state
S_n before the edge, using ``fade_log``, REF, the valid flag and ``lvl_fade`` as before the
edge. Let ``W = REF >> 15`` and

* ``enter = W - DEPTH`` and ``leave = W - DEPTH + HYST`` (signed);
* ``below = fade_log < enter`` and ``above = fade_log > leave``.

In order of priority:

#. S_n is IDLE or LEVEL: the reference becomes invalid and ``lvl_fade`` loads 0. REF holds.
#. the slot is invalid: all hold.
#. the reference is not valid: REF loads ``fade_log * 2^15`` and becomes valid.
#. ``lvl_fade`` is 0: it loads ``below``, and REF steps
   ``REF <= REF + ((fade_log * 2^15 - REF) >>> REF_SH)``.
#. ``lvl_fade`` is 1: it loads 0 when ``above``, and REF holds.

So the reference is taken on the first valid slot after the sequencer leaves LEVEL, which
is the settle, it follows the power slowly outside a fade, and it is frozen during one. A
step that starts a fade still moves REF by that slot. DEPTH and HYST are in log2 units of
2^-6, so the reset depth of 85 is 4 dB of power. The fade average runs in HOLDOVER, so the
end of the fade is seen. A drop that never climbs back keeps ``lvl_fade`` at 1 until the
sequencer goes through IDLE or LEVEL.

Register fields
~~~~~~~~~~~~~~~

The active copies reset to ``LFE_RST_LEVEL_CFG`` and ``LFE_RST_FADE_CFG``.

============================  =======================  ===========================
fields                        stage                    marker seen by the stage
============================  =======================  ===========================
LEVEL_CFG.SH_FAST, SH_SLOW    edge 6 averages          marker of the slot at edge 5
LEVEL_CFG.TOL, SETTLE         edge 8 settled detector  marker of the slot at edge 7
FADE_CFG.DEPTH, HYST, REF_SH  edge 8 fade detector     marker of the slot at edge 7
============================  =======================  ===========================

FADE_CFG.GRACE belongs to the sequencer.

lfe_timing
----------

lfe_timing closes the timing loop through the phase code and runs the front end's
sequencer. Every block it forms the Gardner detector sum over the N lanes and both
polarizations, scales it by the level normalization and the loop gains, and steps a PI
filter whose phase demand ``phi`` drives the port code ``tim_code``. The same unit keeps
the timing lock detector and the state machine that takes the front end from IDLE through
LEVEL and T_ACQ to T_TRACK, with HOLDOVER during fades. The loop, the lock flag and the
sequencer all load at edge 7.

Ports
~~~~~

The ports are those of ``lfe_top``. Outputs without a stage are registers that load at
edge 7 of the block that changes them.

======================  =====  ============================================================
port                    width  use here
======================  =====  ============================================================
ing_valid_s2            1      the slot updates the detector sum
ing_prev_valid_s2       1      lane 0 may use the previous slot's samples
ing_commit_s2           1      commit marker, piped to the stages below
ing_smp_s2              64N    samples, converter c in bits [16Nc + 16N - 1 : 16Nc]
lvl_settled, lvl_fade   1      sequencer inputs
lvl_norm_mant           10     normalization mantissa, unsigned
lvl_norm_exp            4      normalization exponent, unsigned
lvl_pow_valid_s5        1      the powers below belong to a valid slot
lvl_pow_on_s5           32     on-time power, bits [16 + L : 0] used (see Lock detector)
lvl_pow_mid_s5          32     mid-sample power, same bits used
csr_enable              1      ENABLE
csr_reacquire           1      REACQUIRE pulse
csr_mode_cfg            32     MAX_STEP [5:4], GEAR [9:8]
csr_tkp_acq, _tki_acq   32     mantissa [11:0], exponent [20:16]
csr_tkp_trk, _tki_trk   32     as above
csr_tlock_cfg           32     SH [3:0], ON [15:8], OFF [23:16]
csr_tdwell              32     DWELL [15:0], UNLOCK [31:16]
csr_fade_cfg            32     GRACE [31:20]
csr_hold_cfg            32     HOLD [23:0]
tim_code                7      the phase code, unsigned modulo 128
tim_nu                  32     nu, two's complement, LSB 2^-28 steps per block
tim_locked              1      timing lock flag
tim_gear_trk            1      the tracking gear is selected
tim_lock_gained         1      pulse, the flag rose
tim_lock_lost           1      pulse, the flag fell by its compare
seq_state               3      S_n, ``LFE_ST_*``
seq_hold                1      S_n is HOLDOVER
seq_stale               1      a run of missing beats passed HOLD
seq_tap_init            1      pulse, T_ACQ entered from LEVEL
seq_cma_run             1      S_n is T_TRACK
seq_gate_clear          1      pulse, see Sequencer outputs
seq_fade_start          1      pulse, HOLDOVER entered
seq_fade_end            1      pulse, HOLDOVER left because the fade ended
seq_hold_limit          1      pulse, HOLD passed (holdover or missing run)
======================  =====  ============================================================

L is log2(N), so 5 at 32 lanes, 3 at 8 and 2 at 4. ``tim_locked``, ``tim_gear_trk``,
``seq_hold``, ``seq_stale`` and ``seq_cma_run`` reset to 0, ``seq_state`` to IDLE, and every
pulse is 0 in the cycle after reset.

Detector sum
~~~~~~~~~~~~

For polarization X the I and Q samples come from converters XI and XQ, for Y from YI and
YQ. Write x[m] for sample m of one converter in block n (m = 0 to 2N - 1). Samples -2 and
-1 are samples 2N - 2 and 2N - 1 of the same converter in the slot one clock earlier,
whether that slot was valid or not. For lane k and one polarization

.. code-block:: text

   t = I[2k-1] * (I[2k] - I[2k-2]) + Q[2k-1] * (Q[2k] - Q[2k-2])

which is Re{conj(s(k - 1/2)) (s(k) - s(k - 1))}. The differences are 9-bit and each
product fits 16 bits, so t is exact in 17 bits. When ``ing_prev_valid_s2`` is 0 we set both
terms of lane 0 to 0 and keep the others. The terms load at edge 3.

At edge 4 the terms are summed in groups of four lanes with both polarizations (eight
terms), and at edge 5 the N / 4 group sums give the block sum ``sum_n``, 18 + L bits
signed. Every sum is exact. A slot with ``ing_valid_s2`` at 0 still passes the adders, but
its sum is never used (see Loop filter).

Note that ``ing_touch_s2`` is not an input of this unit. When deskew reaches into a missing
beat, the terms of the lanes that use those samples still count, and only lane 0 is
dropped through ``ing_prev_valid_s2``.

Gains and normalization
~~~~~~~~~~~~~~~~~~~~~~~

The loop is specified in the normalized error u_n = sum_n g / N, with
g = ``lvl_norm_mant`` 2^-(9 + ``lvl_norm_exp``). With gain K = MANT 2^-EXP from a TKP or TKI
register, K u_n = sum_n MANT_norm MANT_k 2^-(9 + EXP_norm + L + EXP_k). We fold all of this
into one product per gain.

At edge 5 of block n two gain words and two shifts load:

.. code-block:: text

   G_p  = lvl_norm_mant * MANT_p                   (22 bits, unsigned)
   G_i  = lvl_norm_mant * MANT_i
   sh_p = lvl_norm_exp + EXP_p + L - 19            (signed, -17 to 32)
   sh_i = lvl_norm_exp + EXP_i + L - 19

MANT_p, EXP_p are taken from TKP_TRK when ``tim_gear_trk`` is 1 in the cycle before edge 5
of block n, else from TKP_ACQ, and MANT_i, EXP_i likewise from TKI_TRK or TKI_ACQ.
``tim_gear_trk`` in that cycle is the gear chosen at the step of block n - 3.

At edge 6 each term is formed from P = sum_n G (18 + L + 22 bits, signed):

.. code-block:: text

   sh > 0:   T = floor((P + 2^(sh-1)) / 2^sh)    add 2^(sh-1), shift right by sh, arithmetic
   sh <= 0:  T = P * 2^(-sh)
   T saturated to [-2^31, 2^31 - 1]

T_p and T_i are then Kp u_n and Ki u_n in units of 2^-28 code steps, rounded half up. The
saturation at plus or minus 8 steps changes no result, because the filter below clamps to
3 steps or less.

Loop filter
~~~~~~~~~~~

The filter holds three registers.

========  =====  ===========================================================  =====
register  width  format                                                       reset
========  =====  ===========================================================  =====
code      7      the port code, unsigned, modulo 128                          0
phi       35     phase demand, unsigned, LSB 2^-28 step, modulo 2^35          0
nu        32     steps per block, two's complement, LSB 2^-28 (``tim_nu``)    0
========  =====  ===========================================================  =====

M is ``MODE_CFG.MAX_STEP`` with 0 read as 1, and ``clamp`` limits a value to
[-M 2^28, M 2^28]. At edge 7 of block n the filter takes one of three actions, chosen by
S_{n-1} and by the validity of block n:

=============================================  ========  ===============================
condition                                      action    p, nu update
=============================================  ========  ===============================
S_{n-1} is IDLE or LEVEL                       clear     phi = 2^28 code, nu = 0
S_{n-1} is T_ACQ or T_TRACK, block n valid     run       p = T_p, nu' = clamp(nu + T_i)
otherwise (HOLDOVER, or block n invalid)       coast     p = 0, nu' = clamp(nu)
=============================================  ========  ===============================

In run and coast the filter computes, with nu the value before the edge:

.. code-block:: text

   r     = phi - 2^28 code, modulo 2^35, read as 35-bit two's complement
   d     = r + p + nu                              (36 bits, exact)
   ds    = clamp(d)
   phi'  = (2^28 code + ds) mod 2^35
   code' = (code + floor((ds + 2^27) / 2^28)) mod 128

so code' is round(phi') with halves rounded up, and the code moves by at most M steps.
After every edge r lies in [-2^27, 2^27), so phi is within half a step of the code and
within M steps of the code it was saturated against. In clear, ``code`` holds and phi is
loaded with it (zero fraction), so ENABLE clear leaves the code where it was and restarts
the loop from there. Coast keeps nu and lets phi, and with it the code, go on turning at
the held rate. The clamp in coast only matters after a commit lowers MAX_STEP below the
held nu.

For example, with M = 2, code 40, phi = 40 + 0.3 steps, nu = 1.6 and p = 1.5, d comes to
3.4 steps and is clamped to 2, so phi' = 42.0 and code' = 42. The 1.4 steps that did not
fit are dropped rather than carried, which is the anti-windup.

Sign convention: one step up moves the sampling instants 1/256 of a symbol earlier. Late
sampling gives u > 0, so positive gains close the loop.

A beat on ``s_axis`` moves the code at its edge 7, so the loop delay inside the unit is 7
clocks, and 15 blocks with the synthesizer's 8. The RTL keeps phi + 2^27 in place of phi,
so the code is simply its integer part. That is a form of the arithmetic above and gives
the same values.

Lock detector
~~~~~~~~~~~~~

The detector averages the on-time and mid-sample powers of the level unit and compares
their difference with their sum. With P_W = 17 + L (the largest power is N 2^16), the
averages ``A_on`` and ``A_mid`` are P_W + 16 bits unsigned with 16 fraction bits and reset
to 0. At edge 6 of block n, with SH = ``TLOCK_CFG.SH``:

* S_{n-2} is IDLE: both averages load 0.
* S_{n-2} is HOLDOVER: both hold.
* otherwise, when ``lvl_pow_valid_s5``: A = A + floor((2^16 x - A) / 2^SH), with x the
  used bits of ``lvl_pow_on_s5`` or ``lvl_pow_mid_s5`` and the shift arithmetic.

At edge 7 of block n, with D = A_on - A_mid and T = A_on + A_mid taken after that load:

* S_{n-1} is IDLE: the flag loads 0.
* S_{n-1} is HOLDOVER: the flag holds.
* otherwise the flag loads ``256 D > ON T`` when it is 0 and ``256 D > OFF T`` when it is 1.

The compare is strict, so the cleared averages never read as locked. ``tim_lock_gained`` is
1 in the cycle after an edge at which the flag rose, and ``tim_lock_lost`` after an edge at
which it fell by the compare. The clear in IDLE raises neither.

Reset settings
~~~~~~~~~~~~~~

The reset gains come from the double model of the timing loop (Timing loop model, below),
which uses the same u_n, so its Kp and Ki are the register values. ``build/lfe_ref
--coeffs`` at xi 0.7071 with K_u at 10 dB gives the two gears below, 400 kHz for
acquisition and 50 kHz for tracking. TLOCK_CFG is given as the register map resets it.

==========  ===========  ==========================================
register    reset        value
==========  ===========  ==========================================
TKP_ACQ     0x000D_0EB5  3765 2^-13 = 0.460 steps per unit u
TKI_ACQ     0x0014_0A75  2677 2^-20 = 2.55e-3 steps per block per unit u
TKP_TRK     0x0010_0EB5  3765 2^-16 = 0.0575
TKI_TRK     0x001A_0A75  2677 2^-26 = 3.99e-5
TLOCK_CFG   0x0003_040D  SH 13, ON 4/256, OFF 3/256
==========  ===========  ==========================================

The lock thresholds start from ``build/lfe_ref --report lock`` with an average of 2^10
blocks. With both tributaries the statistic (on - mid) / (on + mid) never fell below
0.0253 at -5 dB (about 6.5/256) while locked, and with the clock running free it never
rose above 0.0084 (2.2/256) at any Es/N0 from -5 to 10 dB. With one tributary, the reset
mode, it is lower: in SINGLE an ON above 4.4/256 never gains lock at -5 dB (Lock statistic,
below), so ON is 4/256 and OFF 3/256. With an average of 2^6 blocks the two ranges overlap,
which is why the average is long. The chain runs at -5 dB in SINGLE then lost lock once or
twice over 2^22 symbols with an average of 2^11 blocks and held it with 2^13
(``make chain-sim TEST=lowsnr SEED=2`` and ``SEED=9``, ``NSYM=4194304``), so the reset
average is 2^13 blocks. With odd samples on the symbol centres the statistic is negative,
so the detector never locks there.

Sequencer
~~~~~~~~~

The sequencer steps at edge 7 of every block. The step of block n reads S_{n-1}, the
validity v of block n, ``csr_enable``, ``csr_reacquire``, ``lvl_fade``, ``lvl_settled``
and the lock flag of block n - 1 (the flag register before edge 7). Only the first rule
that applies acts:

#. ENABLE clear: IDLE.
#. IDLE: LEVEL.
#. LEVEL, v and ``lvl_settled``: T_ACQ, entered from LEVEL.
#. T_ACQ or T_TRACK and REACQUIRE: T_ACQ, entered.
#. T_ACQ or T_TRACK, v and ``lvl_fade``: HOLDOVER, to return to the state it left.
#. T_ACQ or T_TRACK, v and a pending return entry (a missing run past HOLD, below):
   T_ACQ, entered.
#. T_TRACK, v, not locked, no grace left, and the unlocked count reaches UNLOCK: T_ACQ,
   entered.
#. T_ACQ, v, locked, and the locked count reaches DWELL: T_TRACK.
#. HOLDOVER and HOLD passes in this step: IDLE, valid or not, and LEVEL at the next step
   as after ENABLE. The block starts again from the level, because the level unit drops
   the fade and its reference only there, and a lasting drop would otherwise hold the
   fade, and HOLDOVER, for good.
#. HOLDOVER, v and not ``lvl_fade``: the fade has ended. T_ACQ is entered when the return
   is an entry, which it is when one is pending or when REACQUIRE is 1 in this step.
   Otherwise the state returns to the state it left.

Otherwise the state holds. In HOLDOVER, REACQUIRE in a step that does not end the fade
makes the pending return an entry. A missing beat (v = 0) therefore changes no state,
except through ENABLE, REACQUIRE and the limits below. REACQUIRE in IDLE or LEVEL does
nothing, and so does a fade in LEVEL.

The counters of the step all reset to 0.

=============  =====  ==================================================================
counter        width  rule
=============  =====  ==================================================================
dwell          16     valid blocks locked in T_ACQ in a row, cleared by an unlocked
                      valid block and by every entry to T_ACQ
unlock         16     valid blocks unlocked in T_TRACK in a row outside grace, cleared
                      by a locked valid block, by a valid block in grace and by every
                      entry to T_ACQ
grace          12     loaded with GRACE at a return from HOLDOVER that is not an
                      entry, counted down by every valid block in T_ACQ or T_TRACK
hold           25     steps spent in HOLDOVER, cleared on entering it, saturating
gap            25     invalid blocks in a row in T_ACQ or T_TRACK, cleared by a valid
                      block and when both states are left, saturating
=============  =====  ==================================================================

"Reaches" means that the count including this block is at least the field, so DWELL or
UNLOCK at 0 acts like 1. Dwell and unlock count only in steps that keep the state, so a
step that leaves for HOLDOVER or T_TRACK leaves them as they are. Invalid blocks leave
dwell, unlock and grace as they are, and the counts saturate.

The limit: the k-th step in HOLDOVER passes HOLD when k = HOLD + 1 and ENABLE is set,
and the k-th invalid block in a row in T_ACQ or T_TRACK passes it the same way unless
REACQUIRE is 1 in that step. Either one sets ``seq_stale`` and gives ``seq_hold_limit``.
The holdover's pass restarts through IDLE (above), which clears ``seq_stale`` again, and
the missing run's pass makes the next return an entry to T_ACQ. HOLD at 0 passes at the
first step. A pending return entry is kept until T_ACQ is entered or the state goes to
IDLE. ``seq_stale`` is cleared on entering IDLE or T_TRACK.

Every entry to T_ACQ clears dwell, unlock, grace and gap and the pending return entry, and
keeps nu, the lock detector and the taps. A return to the state that was left keeps dwell
and unlock as they were before the fade and starts the grace count.

Sequencer outputs
~~~~~~~~~~~~~~~~~

``seq_state``, ``seq_hold`` and ``seq_cma_run`` follow S_n. The pulses are 1 in the cycle
after the step that causes them.

==================  ==============================================================
pulse               step
==================  ==============================================================
seq_tap_init        LEVEL to T_ACQ
seq_gate_clear      IDLE entered from another state, any entry to T_ACQ, and
                    REACQUIRE acting in T_ACQ, T_TRACK or HOLDOVER
seq_fade_start      HOLDOVER entered
seq_fade_end        HOLDOVER left by rule 10 (the fade ended)
seq_hold_limit      HOLD passed
==================  ==============================================================

``tim_gear_trk`` loads at the step as ``GEAR = FORCE_TRK`` or (``GEAR`` is not FORCE_ACQ and
S_n is T_TRACK, or S_n is HOLDOVER and the state it left is T_TRACK). GEAR = 3 acts as
AUTO, and ``tim_gear_trk`` resets to 0.

Requests that meet
~~~~~~~~~~~~~~~~~~

==================================================  ======================================
requests in one step                                outcome
==================================================  ======================================
ENABLE clear with anything                          IDLE
REACQUIRE and fade start (T_ACQ or T_TRACK)         T_ACQ entered, HOLDOVER at the next
                                                    valid block if the fade is still on
REACQUIRE and lock loss (T_TRACK)                   T_ACQ entered, once
REACQUIRE and dwell reached (T_ACQ)                 T_ACQ entered again, dwell cleared
REACQUIRE and fade end (HOLDOVER)                   T_ACQ entered
REACQUIRE and hold limit (HOLDOVER)                 IDLE, then LEVEL (the restart), limit
                                                    flagged
REACQUIRE and missing-run limit                     T_ACQ entered, gap cleared, no limit
                                                    flagged
REACQUIRE and a missing beat (T_ACQ or T_TRACK)     T_ACQ entered
REACQUIRE or fade in LEVEL                          ignored, LEVEL waits for
                                                    ``lvl_settled``
missing-run limit passed and fade at the next       HOLDOVER, return as an entry
valid block
fade start and lock loss (T_TRACK)                  HOLDOVER, unlock count kept
fade start and dwell reached (T_ACQ)                HOLDOVER, dwell count kept
fade end and hold limit (HOLDOVER)                  IDLE, then LEVEL (the restart), limit
                                                    flagged
fade end and an unlocked lock flag (HOLDOVER)       return to the state left, grace starts,
                                                    so the lock loss waits for GRACE valid
                                                    blocks
missing beat and any slot rule                      no state change
==================================================  ======================================

Register fields
~~~~~~~~~~~~~~~

Each group of fields keeps its active copy in ``lcr_commit_reg`` and loads it one edge
before the edge that reads it, so the reading logic meets a plain register. This gives the
same result as loading at the reading edge, because the shadow registers are held while a
commit is in flight.

==========================================  ==========  ===================================
fields                                      read at     first block with the new value
==========================================  ==========  ===================================
TKP_ACQ, TKI_ACQ, TKP_TRK, TKI_TRK          edge 5      gain words of block B
TLOCK_CFG.SH                                edge 6      average update of block B
TLOCK_CFG.ON, TLOCK_CFG.OFF                 edge 7      lock compare of block B
MODE_CFG, TDWELL, FADE_CFG, HOLD_CFG        edge 7      loop and step of block B
==========================================  ==========  ===================================

A GEAR change in block B sets ``tim_gear_trk`` at the step of block B, so the gains of
block B + 3 are the first to follow it.

lfe_pol
-------

The butterfly applies the 2x2 complex tap matrix of the CMA unit to the on-time sample pair
of every lane and rounds the two outputs to looper-CR's 8-bit format. It is the largest
unit of the front end: at 32 lanes it forms 128 complex products, or 512 real 8 by 12
multiplies, in every clock. It holds no state apart from the pipeline and passes the slot
flags along.

All products and sums are exact. The unit's synthesis figures are in ``timing.rst``.

Inputs
~~~~~~

For lane k (0 to N - 1) of the slot at edge 2 the unit takes the on-time samples of
``ing_smp_s2``, sample 2k of each converter:
``x = xI + j xQ`` from XI and XQ, and ``y = yI + j yQ`` from YI and YQ, 8 bits signed.

The taps a, b, c and d are taken from ``cma_taps`` as before edge 3 of the block, in the
tap format of the unit boundaries (12-bit I and Q, LSB 2^-9). The same four taps serve every
lane of a slot.

Pipeline
~~~~~~~~

======  ===================================================================  =========
edge    registered                                                           width
======  ===================================================================  =========
3       the on-time samples of every lane, and the four taps once for all    8 each
        lanes                                                                12 each
4       ``SX = rnd(a x + b y, 9)`` and ``SY = rnd(c x + d y, 9)``, with the  12 (real)
        real and imaginary parts rounded separately, per lane                13 (imag)
5       ``zx = sat_8(SX)`` and ``zy = sat_8(SY)``, per part and lane         8 each
======  ===================================================================  =========

The products are formed with ``Re(a x) = aI xI - aQ xQ`` and ``Im(a x) = aI xQ + aQ xI``,
and the four products of an output part are summed with the rounding half in one step.
The widths are exact. A product of an 8-bit sample and a 12-bit tap part lies in
[-262,144, 262,144], and only -128 times -2048 reaches the top. A real part of ``a x``
subtracts two products and stays within 20 bits signed, and an imaginary part adds them
and reaches 2^19 when aI = aQ = -2048 and xI = xQ = -128, so the real parts of
``a x + b y`` need 21 bits and the imaginary parts 22. Rounding adds 256 and shifts right
by 9, arithmetic. The rounded real parts lie in [-2,047, 2,040] and the imaginary parts in
[-2,047, 2,048]. Rounding is half up, so +127.5 rounds to 128 and then saturates to 127,
and -128.5 rounds to -128.

``pol_zx_s5`` and ``pol_zy_s5`` carry lane k in bits [16k + 15 : 16k], the real part (I) in
the low byte and the imaginary part (Q) in the high byte. For example, with the identity
taps a = d = 512 (1.0) and b = c = 0, lane k of ``pol_zx_s5`` is the on-time X sample
itself, and with a = 256 (0.5) an X sample of 3 + 5j becomes 2 + 3j (1.5 and 2.5 round up).

Saturation counts and slot flags
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``pol_sat_x`` and ``pol_sat_y`` (CLIP_W bits each, up to 2N) are written at edge 5 with the
number of parts of ``SX`` (and ``SY``) outside [-128, 127] over all lanes of the slot, when
the slot is valid, and 0 when it is not. Touched slots are valid and are counted.

``pol_valid_s5``, ``pol_prev_valid_s5`` and ``pol_touch_s5`` are ``ing_valid_s2``,
``ing_prev_valid_s2`` and ``ing_touch_s2`` three clocks later. ``pol_touch_s5`` resets to 1
and the other flags and the counts to 0. The data registers have no reset, and on an
invalid slot the outputs are formed by the same rules from whatever the slot holds. No
register field and no state input is read, so HOLDOVER, IDLE and a commit change nothing
here beyond the taps that the CMA unit supplies.

lfe_cma
-------

The CMA unit owns the live taps a, b, c and d of the butterfly. Each block it takes four
symbol pairs from the butterfly outputs and the input samples of the same lanes. From them
it forms a constant-modulus gradient for each row, adds a separation gradient in DUAL, and
adds the result to wide tap accumulators at edge 8. The butterfly product of block n + 6 is
the first to use the gradient of block n, so the loop delay is D = 6 blocks. Around the taps
sit the mode rules, the starting taps, the singularity monitor, the convergence flag and
the output gate.

A value "in" a clock is the value of a port or register during that cycle. The s2 clock
of a block is the cycle in which its slot is on ``ing_*_s2``, and R is 2^11.

Stages
~~~~~~

======  ===================================================================================
edge    step
======  ===================================================================================
3       eight samples picked, M, E, MU and MU_SEP taken; monitor determinant and powers
4       samples scaled by M; monitor squares and power product
5       scaled samples delayed; reference-weighted samples; monitor threshold
6       per row: modulus error, sample products, cross products, pair product p
7       per row: pair sums of the gradient; statistics; monitor compare delayed
8       taps (gradient, mode rules, re-init); averages; monitor count
9       threshold compares and rho products
10      convergence flag
every   reference q and exponent s from m; one edge later the k exponent
======  ===================================================================================

Counted against the stage map, z of block n is registered at edge 5 and the tap
accumulators load at edge 8 of block n. The butterfly product of block n + 6 registers at
its own edge 3, which is edge 9 of block n, so it reads the taps loaded at edge 8, which
gives D = 6.

Taps
~~~~

Each of the eight tap components (I and Q of a, b, c and d) is held in a 22-bit signed
accumulator A with 10 bits below the tap LSB. The tap is ``T = A >>> 10``. Loading a 12-bit
tap value T sets ``A = T * 2^10 + 2^9``, so the tap shown is the accumulated value rounded
half up. Accumulators saturate to ``[-2047 * 2^10, 2048 * 2^10 - 1]``. This keeps every
tap in -2047 to 2047, so negation is exact. A value of -2048 loaded from ``csr_taps`` or
``lvl_tap0`` is taken as -2047.

``cma_taps`` packs the taps in the tap format of the unit boundaries. a and b are the X-row
accumulators. While the active mode is SINGLE, c and d are the complement of a and b,
``c = -conj(b)`` and ``d = conj(a)``::

    c_I = -b_I    c_Q = b_Q    d_I = a_I    d_Q = -a_Q

Otherwise they are the Y-row accumulators. All accumulators reset to load(0).

Register fields
~~~~~~~~~~~~~~~

Every field is taken from an active copy in ``lcr_commit_reg``. The copy loads with the
commit marker of block B at the edge given here, and each per-block step uses the new value
from block B on. MODE 3 acts as FROZEN everywhere in this unit, and ``cma_mode`` then
shows 2.

==================  ========  =============================================================
field               loads at  used
==================  ========  =============================================================
MODE_CFG.MODE       edge 3    tap rules, rows, the separation switch, ``cma_mode``
MODE_CFG.GATE_POL   edge 3    output gate
CMA_CFG.MU_ACQ      edge 3    step of block n, taken in its s2 clock
CMA_CFG.MU_TRK      edge 3    as MU_ACQ
CMA_CFG.MU_SEP      edge 3    separation weight of block n, taken in its s2 clock
SING_CFG.FRAC       edge 5    monitor threshold (s4 clock)
SING_CFG.COUNT      edge 8    monitor count (s7 clock)
CMA_CFG.SEP_SH      edge 8    reference average (s7 clock)
CMA_CFG.CONV_SH     edge 8    dispersion and rho averages (s7 clock)
CONV_CFG            edge 8    threshold compares (s8 clock, the active copy)
==================  ========  =============================================================

"The mode at edge e" is the MODE that the active copy holds after e: the shadow MODE if
the marker is on ``ing_commit_s2`` in the cycle before e, and otherwise the active MODE.
"The active mode" in a clock is the active copy in that clock. The commit marker of block B
is on ``ing_commit_s2`` in the s2 clock of B, so the mode changes at edge 3 of B.

Samples of a block
~~~~~~~~~~~~~~~~~~

Pair j (j = 0 to 3) uses lane ``Q_j = j * N / 4`` as its current sample and the lane before
it as its previous sample. That is lane ``Q_j - 1``, or for j = 0 lane N - 1 of the slot
before, whatever that slot held. We number the eight samples t = 2j (current) and
t = 2j + 1 (previous), and the partner of sample t is sample t XOR 1. Each sample has the
on-time input samples (sample 2k of ``ing_smp_s2``) ``x = XI + j XQ`` and
``y = YI + j YQ``, and the butterfly outputs ``z_X`` and ``z_Y`` of ``pol_zx_s5`` and
``pol_zy_s5``. At N = 4 a lane is in two pairs and is used in both.

In its s2 clock block n takes:

* ``M = lvl_norm_mant`` and ``E = lvl_norm_exp``;
* ``MU`` = MU_TRK if ``cma_converged`` is 1, else MU_ACQ;
* ``MU_SEP``;
* ``sep`` = 1 if the mode at its edge 3 is DUAL;
* ``ok`` = 1 if the mode at its edge 3 is not FROZEN.

At edge 4 each input component is scaled to 10 bits signed (-512 to 508)::

    x'_I = (M * x_I) >>> 7        likewise x'_Q, y'_I and y'_Q

The previous sample of pair 0 is scaled with the M of block n.

Pair j is usable when ``pol_valid_s5`` is 1 and either ``pol_prev_valid_s5`` is 1 or
``Q_j >= 5``. Deskew reaches at most 7 samples into the beat before, which is on-time
sample 6 of lane 3, so a pair with ``Q_j >= 5`` never touches the previous beat. At 32
lanes only pair 0 needs the slot before, and at 4 lanes every pair does. The unit has no
``pol_touch_s5`` input, and this rule is what keeps terms that touch a missing beat out.

Separation reference
~~~~~~~~~~~~~~~~~~~~

Each row r keeps a complex average m_r (below). At every edge, from m_r as it is before
that edge, the unit loads::

    e_max = the highest set bit of (|Re m_r| OR |Im m_r|), both as 31-bit magnitudes
    s     = 19 - e_max if e_max >= 8, else 12            (-10 to 12)
    q_I   = sat(rnd(Re m_r, 12 - s))                      10 bits signed
    q_Q   = sat(rnd(-Im m_r, 12 - s))

``sat`` clamps to -511 to 511. R^2 is 2^20 in the units of m_r, so q is
``2^s conj(m_r) / R^2`` with 8 fraction bits, and with m_r nonzero its larger component
lies in 128 to 256. q resets to 0 and s to 12. At every edge, from the q and s registers as
they are before that edge, it loads::

    Qm    = q_I^2 + q_Q^2
    L     = 3 if Qm >= 370728, 2 if >= 185364, 1 if >= 92682, 0 if >= 46341,
            -1 if >= 23171, else -2                       (round(log2(Qm / 2^16)))
    kexp  = s - L                                         reset 0
    kon   = Qm != 0                                       reset 0

Block n uses the q of row r in its s4 clock and the kexp and kon in its s5 clock, which
belong to the same q. The reference of block n therefore includes the averages of blocks up
to n - 5.

At edge 5 each sample gets reference-weighted inputs per row, from the scaled inputs of
the s4 clock. With v' = x' or y'::

    current sample (t even):    w_I = q_I v'_I - q_Q v'_Q     w_Q = q_I v'_Q + q_Q v'_I
    previous sample (t odd):    w_I = q_I v'_I + q_Q v'_Q     w_Q = q_I v'_Q - q_Q v'_I
    u_v = (w_I >>> (8 + MU_SEP)) + j (w_Q >>> (8 + MU_SEP))   12 bits signed

that is q v' on current samples and conj(q) v' on previous ones. u_v is 0 when sep is 0.

In the s5 clock the k shift of row r is ``kt = kexp + MU_SEP``. The k term is off when sep
is 0, kon is 0 or kt > 15. Otherwise, for a partner power P'::

    k(P') = min(P' * 2^-kt, 131071)      shifted right for kt >= 0 (floor), left for kt < 0

This stands for ``2^-MU_SEP k_r P'`` with ``k_r = 2^-s |q|^2`` rounded to a power of two.

Gradient
~~~~~~~~

For each row r and each sample (z its output of that row, z_p its partner's output, and
x', y', u_x, u_y its inputs for that row), at edge 6::

    P     = z_I^2 + z_Q^2
    P_p   = z_p,I^2 + z_p,Q^2
    s     = (2^11 - P - k(P_p)) >>> 4                 15 bits signed
    d     = (2^11 - P) >>> 4                          12 bits signed, for the dispersion
    W_v   = z conj(v') >>> 6       for v = x, y       13 bits signed per component
    C_v   = z_p conj(u_v) >>> 6    for v = x, y       14 bits signed per component

and for each pair, from its current output z_c and previous output z_q::

    p     = ((z_c,I z_q,I + z_c,Q z_q,Q) >>> 4) + j ((z_c,Q z_q,I - z_c,I z_q,Q) >>> 4)

which is ``z_c conj(z_q)`` in 13 bits signed per component. C fits 14 bits because u never
leaves +-2044 (``|q| <= 511`` and ``|v'| <= 512``), so ``|C| <= 8176``. At edge 7 each pair forms, per
row and column v::

    H_v = s_c W_v,c + conj(p) C_v,c + s_q W_v,q + p C_v,q

where the suffix c marks the current and q the previous sample. A pair that is not usable
gives 0. At edge 8 the row gradient is the sum of the four pairs::

    G[r][v] = sum over pairs of H_v                         31 bits signed per component

The step of block n is ``h = MU + E + 1`` (1 to 31). Each component of G gives::

    dA = rnd(G * 2^16, h)

which is added to the accumulator of tap (r, v), a for (X, x), b for (X, y), c for (Y, x)
and d for (Y, y), and the sum is saturated. In real terms the X-row update is
``dw = 2^-MU g / (2R) * sum(e conj(v))`` with ``g = M 2^-(9+E)`` about 1 / P, the mean
square per converter sample, and ``e = (R - |z|^2) z`` plus the separation terms
``conj(q p) z_p - k_r |z_p|^2 z`` on the current sample and ``q p z_c - k_r |z_c|^2 z_q``
on the previous one, all weighted by 2^-MU_SEP. The truncations of s, d, v', u, W, C and
p (each a floor of its own component) sit below the noise of a single sample.

The gradient of block n lands at its edge 8 when all of the following hold:

* the slot was valid and had at least one usable pair;
* ok was 1 and no load (tap rules 1 to 3) or re-init happened at its edges 3 to 7;
* ``seq_cma_run`` is 1 and ``seq_hold`` is 0 in its s7 clock.

The X row takes it when the mode at edge 8 is SINGLE or DUAL and the monitor does not fire
at that edge. The Y row takes it when that mode is DUAL, unless a rule below loads it.

Tap rules
~~~~~~~~~

At every edge the first rule that applies sets the taps, from inputs in the cycle before
the edge.

1. ``seq_state`` is IDLE: every accumulator loads 0.
2. ``seq_tap_init``: with T0 = ``lvl_tap0``, a = d = T0 and b = c = 0, or when
   ``lvl_y_gt_x`` is 1, b = c = T0 and a = d = 0. Imaginary parts load 0.
3. The marker is on ``ing_commit_s2`` and the shadow MODE is FROZEN or 3: all eight
   components load ``csr_taps``.
4. Otherwise the X row adds its gradient if it lands. The Y row loads the complement of a
   and b (as they are before the edge) when the active mode is SINGLE or the monitor
   fires, and otherwise adds its gradient if it lands.

In SINGLE the swapped start shows c = -T0 and d = 0, because the complement decides c and
d. The Y accumulators hold that complement one clock behind, and a change to DUAL starts
from them.

A commit acts on the taps at edge 3 of block B. The butterfly of block B still uses the
taps from before, and block B + 1 is the first to use the result.

===============  ==========================================================================
change           taps
===============  ==========================================================================
any to FROZEN    All four load ``csr_taps``, and gradients in flight are dropped. Outside
                 FROZEN the CSR keeps its tap shadows equal to ``cma_taps``, so this holds
                 the taps in use when MODE was written. Firmware may write its own taps
                 after the mode and before COMMIT.
FROZEN to        a and b are kept and adapt. c and d show the complement at once.
SINGLE
FROZEN to DUAL   All four are kept and both rows adapt.
SINGLE to DUAL   a and b are kept. c and d start from the complement of a and b as they
                 were before the edge, and both rows adapt.
DUAL to SINGLE   a and b are kept. c and d show the complement at once.
no change        Nothing, except FROZEN to FROZEN, which loads ``csr_taps`` again.
===============  ==========================================================================

For example, firmware in DUAL writes MODE_CFG with MODE = FROZEN at edge w and then
COMMIT. At edge 3 of block B the taps load the values that ``cma_taps`` had at w. They stay
there until a later commit or rule 1 or 2.

Singularity monitor
~~~~~~~~~~~~~~~~~~~

The monitor looks at the taps shown in the s2 clock of each block, which are the taps its
butterfly uses::

    det  = a d - b c                                  25 bits signed per component
    dm   = (det_I >>> 8)^2 + (det_Q >>> 8)^2          33 bits unsigned
    P_X  = (a_I^2 + a_Q^2 + b_I^2 + b_Q^2) >>> 8      16 bits unsigned
    P_Y  = (c_I^2 + c_Q^2 + d_I^2 + d_Q^2) >>> 8
    below = dm * 256 < FRAC * P_X * P_Y

det and the powers register at edge 3, dm and ``P_X * P_Y`` at edge 4, the product with
FRAC at edge 5, below at edge 6, and below is read in the s7 clock. At edge 8 of block n:

* When rule 1, 2 or 3 applies, or the mode at edge 8 is not DUAL, the count clears.
* Otherwise, when ``ing_valid_s2`` was 1 for the block, its result was not discarded, and
  ``seq_cma_run`` is 1 and ``seq_hold`` is 0 in the s7 clock, the block counts. If below
  and the count plus one reaches COUNT, the monitor fires and the count clears. If below
  and short of COUNT, the count increments. If not below, the count clears.
* Otherwise the count holds.

A fire re-initializes the Y row (rule 4), drops the X gradient landing at that edge, and
drops the gradients and monitor results of the blocks whose s2 clock ended at or before
that edge (blocks n + 1 to n + 5). ``cma_singular`` is 1 in the cycle after the edge. The
count is 16 bits and resets to 0. COUNT = 0 fires on every block below the threshold.

Averages and statistics
~~~~~~~~~~~~~~~~~~~~~~~

At edge 7 each row also forms, over all four pairs and both samples of each::

    D_r = sum of d^2 over the eight samples                     25 bits unsigned
    S_r = sum over pairs of p^2                                 26 bits signed per part
          (Re: p_I^2 - p_Q^2, Im: 2 p_I p_Q)
    B_r = sum over pairs of (P_c >>> 4) (P_q >>> 4)             25 bits unsigned

The averages update at edge 8 of block n when the slot was valid, ``pol_prev_valid_s5`` was
1 (so all four pairs were usable), ``seq_cma_run`` is 1 and ``seq_hold`` is 0 in the s7
clock, and neither rule 1 nor rule 2 applies. Rules 1 and 2 clear them. They update in
every mode::

    m_r  = m_r  + ((S_r * 16 - m_r)  >>> SEP_SH)        31 bits signed per part, reset 0
    F_r  = F_r  + ((S_r * 16 - F_r)  >>> CONV_SH)       31 bits signed per part, reset 0
    Fd_r = Fd_r + ((B_r * 16 - Fd_r) >>> CONV_SH)       29 bits unsigned, reset 2^20

2^20 is R^2 in these units. The dispersion average AD (30 bits unsigned) takes the X row,
or both rows when the mode at edge 8 is DUAL::

    D_blk = D_X >>> 3,  or  (D_X + D_Y) >>> 4
    AD    = D_blk * 2^8                             first update after a clear or reset
    AD    = AD + ((D_blk * 2^8 - AD) >>> CONV_SH)   later updates

The mean of d^2 is the dispersion ``(|z|^2 - R)^2`` over 256, so DISP_ON 256ths of R^2
is ``DISP_ON * 2^14`` in AD units.

The unit also counts the updates in U (16 bits unsigned, reset 0). U increments at every
edge 8 at which the averages update and stops at 2^15. Rules 1 and 2 clear it with the
averages.

Convergence flag
~~~~~~~~~~~~~~~~

In every cycle the unit registers at edge 9, with the active CONV_CFG of that cycle::

    low    = AD < DISP_ON * 2^14
    high   = AD > DISP_OFF * 2^14
    held   = U >= 2^CONV_SH
    Fm'_r  = clamp(F_r >>> 8) to 16 bits signed, per part
    Fd'_r  = min(Fd_r >>> 8, 65535)
    mag_r  = Fm'_r,I^2 + Fm'_r,Q^2
    on_r   = RHO_ON * Fd'_r,   off_r = RHO_OFF * Fd'_r

and in the next cycle forms ``rho_on_r = mag_r * 2^16 > on_r^2`` and
``rho_off_r = mag_r * 2^16 < off_r^2``. The flag is evaluated at edge 10 of a block whose
averages updated at its edge 8::

    set   = held and low and (the active mode is not DUAL, or rho_on of both rows)
    clear = high or (the active mode is DUAL and rho_off of either row)

where the active mode is that of the s9 clock. A clear flag sets on ``set`` and a set flag
clears on ``clear``. Rules 1 and 2 clear the flag at any edge. ``cma_converged_rise`` is 1
in the cycle after an edge at which the flag went from 0 to 1. Both reset to 0.

The CONV_SH of held is the active copy in the cycle before edge 9, which is the value the
averages of that block used. held keeps the flag down until the averages hold 2^CONV_SH
updates since their last clear. Without it the flag can set a few blocks into adaptation,
because AD takes the first block's value and the scaled starting taps in SINGLE already
read as converged while the taps still move. For example, with CONV_SH = 6 the flag can
set at edge 10 of the 64th block that updated the averages after rule 2, and not before.
With CONV_SH = 0 the hold-off ends with the first update.

Output gate
~~~~~~~~~~~

``cma_gate_open`` is a register and resets to 0. At every edge it clears when
``seq_gate_clear`` is 1. Otherwise it sets when ``tim_locked`` is 1, ``seq_state`` is
T_TRACK, and the active GATE_POL is 0 or ``cma_converged`` is 1 (all in the cycle before
the edge). Nothing else clears it, so it stays open through HOLDOVER and when the flag or
lock drops.

Special cases
~~~~~~~~~~~~~

===========================  ===================================================================
case                         effect
===========================  ===================================================================
invalid slot                 no gradient, no average update, not counted by the monitor
``pol_prev_valid_s5`` clear  pairs with ``Q_j < 5`` give 0 and the averages do not update
HOLDOVER                     taps, averages, U, flag and monitor count held. Rules 1 to 3 and
                             the SINGLE complement still act. The gate is unchanged.
LEVEL, T_ACQ                 as HOLDOVER, because ``seq_cma_run`` is 0
IDLE                         taps 0, averages, U and flag cleared, count cleared. The gate is
                             closed by ``seq_gate_clear`` on entry.
reset                        as IDLE, and the active copies take the register reset values
===========================  ===================================================================

Departures from the double model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The separation update is the one that the double model settled on (Polarization
adaptation in the double model, The update as the RTL implements it), with these
changes for timing and cost:

* The reference of block n comes from m after block n - 5, not n - 1, because q v' is
  formed before z arrives. This keeps D = 6 for the separation term too.
* ``k_r`` is rounded to a power of two so that the k term is a shift inside the modulus
  error.
* s may go to -10 where the model clamps it at 0. When m passes R^2 the model lets ``|q|``
  grow, and we keep q normalized, which scales the whole separation term by 2^s. The k term
  keeps its ratio to the q term.
* The averages run in every mode, not only in DUAL.
* A singularity re-init drops the gradients in flight, where the model lets them land.
* The model is exact. The truncations given above are ours.

Cost
~~~~

At every lane count the unit has these real multipliers:

================================  ======  ==================
part                              count   size (bits)
================================  ======  ==================
input scaling                     32      8 x 10
reference weighting               128     10 x 10
output powers                     32      8 x 8
sample and cross products         256     8 x 10, 8 x 12
pair products p                   32      8 x 8
error and separation products     192     15 x 13, 13 x 14
statistics                        48      12 x 12, 13 x 13
monitor                           20      up to 17 x 17
reference and rho compare         16      up to 24 x 24
================================  ======  ==================

That is about 760 in all, against about 200 for the CMA and separation terms in the
looper-FE architecture (Budgets). The CMA term alone takes 272 of them, and most of the rest is the
separation term, whose double-model form needs about 25 products per pair and row before
the extra level that D = 6 costs here.

The unit's synthesis figures are in ``timing.rst``.

lfe_egress
----------

lfe_egress registers the two butterfly outputs onto the output streams at edge 6
(``LFE_EDGE_OUT``), one slot per clock, so every beat leaves exactly ``LFE_LATENCY`` = 6
clocks after it was on ``s_axis``. There is no TREADY and no buffer.

At every edge the unit loads, from the cycle before it (the cycle in which the slot is at
edge 5):

==================  =========================================================================
register            value loaded
==================  =========================================================================
m_axis_x_tdata      ``pol_zx_s5``
m_axis_y_tdata      ``pol_zy_s5``
m_axis_x_tvalid     ``csr_enable & pol_valid_s5 & ~pol_touch_s5 & cma_gate_open``
m_axis_y_tvalid     the same and ``cma_mode != SINGLE``
==================  =========================================================================

The two ``tvalid`` registers reset to 0. The data registers have no reset and load every
clock, valid or not. While ``tvalid`` is low, ``tdata`` holds the butterfly output of that
slot as computed, which can be anything, and a testbench should compare ``tdata`` only
while ``tvalid`` is high.

The gate, ENABLE and the mode are those of the cycle in which the slot is at edge 5, so a
change of any of them at edge x first affects the beat presented after edge x + 1. For
example, clearing ENABLE with a write completing at edge x makes ``tvalid`` low from edge
x + 1 on, and a beat already registered at edge x still goes out. The Y stream is never
valid while the active mode is SINGLE. In every other mode both streams are valid in the
same cycles. A slot that touched a missing beat is invalid on both streams. The gate stays
open in HOLDOVER, so beats keep flowing through a fade, and in IDLE no beat is valid
because ENABLE is clear.

lfe_csr
-------

lfe_csr is the APB4 register block of looper-FE. It holds the shadow registers, which it
hands to the units whole on the ``csr_*`` buses, sends the commit, reacquire and enable
controls, and keeps the status, counters, interrupts and snapshots. Everything that is seen
at the APB port (access timing, wait states, errors, the register map, the commit window
and the requests that meet) is specified in the looper-FE interface, sections APB, Commit
and Registers. This section adds what a cycle model of the unit needs beyond that: which
unit signal feeds which bit, and exactly when. Every unit signal below is sampled as a
register input, so an event pulse that is high in the cycle before e acts at e.

Outputs to the units
~~~~~~~~~~~~~~~~~~~~

=================  ==========================================================================
signal             value
=================  ==========================================================================
csr_enable         ``CTRL.ENABLE``, loaded at the edge that completes its write
csr_commit_req     1 in the cycle after the edge that completes a COMMIT write, else 0
csr_reacquire      1 in the cycle after the edge that completes a REACQUIRE write, else 0
csr_mode_cfg ...   the shadow register word, bits outside its fields 0 (MODE_CFG to SING_CFG)
csr_taps           the tap shadows, a in [23:0] as ``{Q, I}`` to d in [95:72]
=================  ==========================================================================

The shadow words store what was written, so ``MODE_CFG.MAX_STEP`` = 0 is passed on as 0
and ``GEAR`` = 3 as 3, and each unit applies its own rule for such values. No shadow word
changes while ``STATUS.COMMIT_BUSY`` is 1, because the writes are held.

Tap shadows
~~~~~~~~~~~

The shadow MODE counts as frozen when ``MODE_CFG.MODE`` is 2 or 3. At every edge whose
cycle before it has a shadow MODE that is not frozen, each tap shadow loads its tap of
``cma_taps``. While the shadow MODE is frozen the tap shadows hold, and a completed APB
write to one of them loads the written bytes. The two never meet, because a tap write is
refused unless the shadow MODE is already frozen. They reset to 0.

So the tap shadows equal ``cma_taps`` one clock behind while the mode is not frozen. The
CMA unit loads them at edge 3 of block B of a commit whose shadow MODE is frozen, and
during that commit they hold because the shadow MODE cannot change.

Counters
~~~~~~~~

At every edge each counter loads ``min(count + increment, 0xFFFFFFFF)`` with the increment
of the cycle before the edge, or 0 when a CNT_CLEAR write completes at that edge (the
increment of that cycle is then lost).

=================  ============================================================
counter            increment in a cycle
=================  ============================================================
CNT_MISSING        1 when ``ing_missing``
CNT_LOCK_LOSS      1 when ``tim_lock_lost``
CNT_FADE           1 when ``seq_fade_start``
CNT_SINGULAR       1 when ``cma_singular``
CNT_CLIP_XI to YQ  the converter's field of ``ing_clip_count`` (unsigned, CLIP_W bits)
CNT_SAT_X          ``pol_sat_x`` (unsigned) when ``pol_valid_s5``, else 0
CNT_SAT_Y          ``pol_sat_y`` (unsigned) when ``pol_valid_s5``, else 0
=================  ============================================================

The clip fields are added in every cycle, and ingress gives 0 in a cycle with no
delivered beat. ``CLIP_W`` is ``log2(2N) + 1``, 7 bits at 32 lanes.

Interrupts and status
~~~~~~~~~~~~~~~~~~~~~

At every edge each ``INT_STATUS`` bit loads ``(bit & ~clear) | event``, where clear is the
bit as written by an ``INT_STATUS`` write completing at that edge (0 in bytes whose strobe
is clear) and event is its source in the cycle before. ``irq`` is
``|(INT_STATUS & INT_ENABLE)`` without a register.

===  ============  ====================================================
bit  name          source
===  ============  ====================================================
0    LOCK_GAINED   ``tim_lock_gained``
1    LOCK_LOST     ``tim_lock_lost``
2    FADE_START    ``seq_fade_start``
3    FADE_END      ``seq_fade_end``
4    MISSING       ``ing_missing``
5    SINGULAR      ``cma_singular``
6    CONVERGED     ``cma_converged_rise``
7    COMMIT_DONE   the last busy cycle of a commit, so the bit sets at e + 8
8    HOLD_LIMIT    ``seq_hold_limit``
===  ============  ====================================================

STATUS and the OBS registers are formed without a register from these signals in the
cycle of the read:

=====================  ======================================
field                  source
=====================  ======================================
STATUS.STATE           ``seq_state``
STATUS.T_LOCKED        ``tim_locked``
STATUS.CONVERGED       ``cma_converged``
STATUS.GATE_OPEN       ``cma_gate_open``
STATUS.LEVEL_SETTLED   ``lvl_settled``
STATUS.FADE            ``lvl_fade``
STATUS.COMMIT_BUSY     the commit window, set at e, clear at e + 8
STATUS.MODE            ``cma_mode``
STATUS.GEAR_TRK        ``tim_gear_trk``
STATUS.RUNNING         ``ing_running``
STATUS.STALE           ``seq_stale``
OBS_LEVEL[11:0]        ``lvl_log``
OBS_DC                 ``ing_dc``
OBS_CODE[6:0]          ``tim_code``
=====================  ======================================

A SNAPSHOT write completing at edge e loads ``cma_taps`` into SNAP_TAP_A to D (in the
layout of TAP_*), ``tim_code`` into SNAP_CODE[6:0] and ``tim_nu`` into SNAP_NU, all from
the cycle before e.

Implementation notes
~~~~~~~~~~~~~~~~~~~~

The address decode (read select, CMD, read-only) is registered at every edge without
reset, so the access phase reads it from the setup phase and ``paddr`` stays off the read
and write paths. ``pready`` is a register that resets to 0 and loads 1 at every edge, and
it is gated low only in the access phase of a held write. The counters add in one 33-bit
step with the carry selecting 0xFFFFFFFF, about 3 ns at the slow corner.

Timing loop model
-----------------

The timing loop is first modelled in double precision at the block rate, with its whole
delay, on samples from the channel model that the testbenches use as well. The loop is
in ``dv/model/lfe_double.c``, the channel and the sampling-clock synthesizer are in
``dv/model/lfe_channel.c``, the gains are computed by ``dv/model/lfe_coeffs.c``, and
``build/lfe_ref`` prints every figure below. ``make lfe-model-check`` runs its self-check.

Channel and synthesizer
~~~~~~~~~~~~~~~~~~~~~~~

Time is counted in symbols of the transmitter, and symbol k has its centre at t = k. At N
lanes the symbol rate is 96 MHz times N (3.072 GBaud at 32 lanes). Sample m of the
sampling clock is taken at

.. code-block:: text

   t_m = t_0 + m (1 + e) / 2 - C / 256

where t_0 is the initial sampling phase, e the symbol-rate offset (the symbol rate over
half the free-running sample rate, minus one) and C the accumulated code in steps. Beat n
holds samples 2Nn to 2Nn + 2N - 1, sample 0 the earliest, and the even samples fall on
symbol centres when t_m is an integer for even m.

The synthesizer takes the block's 7-bit phase code every clock. The code presented at
clock n samples the beat presented at clock n + L, with L from 2 to 8 (8 unless set).
Successive codes are differenced modulo 128 into -64 to 63 and the differences
accumulate into C, so a wrap from 127 to 0 is a move of one step. **One step up moves the
sampling instants 1/256 of a symbol earlier.** With this direction the Gardner output is
positive when sampling is late, and the loop corrects it with positive gains. For example,
at +100 ppm and 32 lanes the symbol centres drift 32 x 10^-4 x 256 = 0.82 steps later per
clock, so the code must climb 0.82 steps per clock on average.

The overall response, transmit pulse and receiver together, is a raised cosine with
roll-off 0.5, truncated to plus or minus 8 symbols (span 16). Both are settings. The pulse
is Nyquist, so on-time samples carry no intersymbol interference, and the mid-sample power
sum over m of p(1/2 - m)^2 is 0.750.

Each tributary is differentially encoded BPSK, d_k = d_(k-1) (1 - 2 b_k), with its own
data. In single-polarization mode only the X tributary is sent. The field
[sum d_x,k p(t - k), sum d_y,k p(t - k)] is multiplied by the Jones matrix, then by the
common carrier exp(j (2 pi f t + theta(t))), where theta is a Wiener phase noise of the
given linewidth, and by the fade gain. The data of a symbol index do not depend on the
initial phase or on any noise setting, and the testbench reads the bits and symbols of
both tributaries back by index.

The Jones matrix is J(t) = R(w t) J0 with R(a) = cos(a/2) I - j sin(a/2) (n . sigma),
sigma1 = diag(1, -1), sigma2 = [[0, 1], [1, 0]] and sigma3 = [[0, -j], [j, 0]], so the
Stokes vector turns at w rad/s about the axis n (s3 unless set). J0 is given entry by
entry, so [[1, j], [j, 1]] / sqrt(2) can be written directly, or it is drawn from the seed
uniformly on the unitary group.

Es/N0 is defined per tributary at the symbol centre. A symbol has unit amplitude on time,
and every converter adds white Gaussian noise of standard deviation sigma, independent
from sample to sample and between converters, so Es/N0 = 1 / (2 sigma^2). At 10 dB sigma
is 0.224.

Each converter then applies, in this order:

=============  ===========================================================================
step           rule
=============  ===========================================================================
scale          the sample times s, with s set so that the rms over the four converters of
               signal and noise is 24 LSB when locked and not faded
DC offset      d LSB added, per converter
quantizer      rounded and clipped to -128 to 127
skew           delivered 0 to 7 samples late, per converter, across beat boundaries
=============  ===========================================================================

A fade ramps the signal amplitude linearly in dB over its edge, holds its depth for its
length and ramps back, all counted in clocks, and leaves the noise alone. A missing beat
is sampled as usual and not delivered (``tvalid`` low), so the sampling and the code
latency go on through it.

For every beat the model gives the unquantized aligned samples, the ADC codes as
delivered, the true symbol time of every sample, the sampling error of every sample in
steps (late positive), the code C in use and the fade. It also gives the ideal code of
any beat (the unwrapped C that puts sample N of that beat on a symbol centre), the Jones
matrix at any time and the transmitted data by symbol index. The testbench reaches the
codes, the timing truth, the Jones matrix and the data through the ``lfe_ch_*`` functions.

Loop model
~~~~~~~~~~

Per block n the detector sums the Gardner term over both polarizations and the N symbols
of the beat, and normalizes the sum:

.. code-block:: text

   u_n = 1 / (N P_n) * sum_pol sum_k Re{conj(s(k - 1/2)) (s(k) - s(k - 1))}

Symbol k uses samples 2k, 2k - 1 and 2k - 2, and symbol 0 takes the last two samples of
the previous beat. P_n is the mean square per converter sample, averaged with weight 2^-6
per block and started from the first block. The filter is

.. code-block:: text

   phi_(n+1) = phi_n + Kp u_n + nu_n
   nu_(n+1)  = nu_n + Ki u_n

with phi in code steps and nu in steps per block. The port code moves toward round(phi) by
at most MAX_STEP steps per clock. Then phi is saturated to the new code plus or minus
MAX_STEP and nu to plus or minus MAX_STEP, which is the anti-windup. The option
``--no-anti-windup`` leaves both free, to show why the saturation is needed.

The detector output of the beat presented at clock n changes the port code at clock
n + 7, and that code samples the beat presented at clock n + 7 + L. With L = 8 the loop
delay is 15 blocks. A block without valid samples makes no filter update (phi still moves
by nu), and the first symbol of the next beat is skipped.

The timing lock statistic is (A_on - A_mid) / (A_on + A_mid), where A_on and A_mid are the
averages of the on-time and mid-sample powers of all four converters with weight 2^-SH per
block (SH 10 unless set).

Gains
~~~~~

The gains follow from BL, xi and the detector slope K_u (u per code step):

.. code-block:: text

   wnT = 2 BL Tb / (xi + 1 / (4 xi))      Tb = 1 / 96 MHz
   Kp  = 2 xi wnT / K_u                   steps per unit u
   Ki  = wnT^2 / K_u                      steps per block per unit u

so that BL Tb = (Kp K_u + Ki / Kp) / 4. A gain register holds MANT in [11:0] and EXP in
[20:16], value MANT 2^-EXP, with MANT from 2,048 to 4,095. With K_u at 10 dB the gains
are:

=========  =======================  ========================  ==========  ==========
BL         Kp                       Ki                        KP          KI
=========  =======================  ========================  ==========  ==========
400 kHz    0.4596 (3765 x 2^-13)    2.553e-3 (2677 x 2^-20)   0x0d0eb5    0x140a75
200 kHz    0.2298 (3765 x 2^-14)    6.384e-4 (2677 x 2^-22)   0x0e0eb5    0x160a75
50 kHz     0.05745 (3765 x 2^-16)   3.990e-5 (2677 x 2^-26)   0x100eb5    0x1a0a75
=========  =======================  ========================  ==========  ==========

``build/lfe_ref --coeffs --bl 400e3 --xi 0.7071 --esn0 10`` prints one row. These use K_u
of PDM. With one tributary K_u at 10 dB is 0.02193 (``--single``), 0.91 of the PDM value,
so the same codes give a slightly narrower loop in SINGLE mode. Note that at BL 10 kHz Ki
needs EXP 31, the top of the field.

Detector slope and noise
~~~~~~~~~~~~~~~~~~~~~~~~

K_u comes from the pulse: the mean detector sum per tributary and symbol at a timing
offset tau is S(tau) = sum_m p(tau - 1/2 - m) (p(tau - m) - p(tau - 1 - m)), with
S'(0) = 1.508 per symbol for this pulse, and K_u = n S'(0) / (256 P) with n tributaries
and P the expected per-converter power. The measured column is the open-loop mean of u at
plus and minus 4 steps of static offset. S_u(0) is the open-loop variance of u plus twice
its covariance over the next blocks, at zero offset. The last two columns give the linear
theory sigma = sqrt(2 BL Tb S_u(0)) / K_u in steps for the two tracking bandwidths used
below. All at 32 lanes, PDM, random SOP, 2^16 blocks per point:

``build/lfe_ref --report ku``

========  ==========  ==========  ========  ==========  ===========
Es/N0     K_u         measured    S_u(0)    sigma 50k   sigma 200k
========  ==========  ==========  ========  ==========  ===========
-5 dB     5.838e-3    5.841e-3    0.2251    2.623       5.246
-4 dB     6.959e-3    6.964e-3    0.2192    2.171       4.343
-3 dB     8.212e-3    8.220e-3    0.2118    1.809       3.617
-2 dB     9.582e-3    9.594e-3    0.2026    1.516       3.033
-1 dB     1.1046e-2   1.1062e-2   0.1917    1.280       2.559
0 dB      1.2571e-2   1.2593e-2   0.1792    1.087       2.174
1 dB      1.4120e-2   1.4148e-2   0.1651    0.929       1.858
2 dB      1.5651e-2   1.5685e-2   0.1499    0.799       1.597
3 dB      1.7127e-2   1.7168e-2   0.1341    0.690       1.380
4 dB      1.8514e-2   1.8561e-2   0.1182    0.599       1.199
5 dB      1.9787e-2   1.9839e-2   0.1028    0.523       1.046
6 dB      2.0929e-2   2.0988e-2   0.0881    0.458       0.916
7 dB      2.1936e-2   2.1999e-2   0.0747    0.402       0.804
8 dB      2.2807e-2   2.2875e-2   0.0626    0.354       0.708
9 dB      2.3549e-2   2.3622e-2   0.0520    0.313       0.625
10 dB     2.4175e-2   2.4251e-2   0.0428    0.276       0.553
========  ==========  ==========  ========  ==========  ===========

Pull-in
~~~~~~~

The acquisition gear at the reset BL of 400 kHz, xi 0.707, Es/N0 10 dB, 15 blocks of
delay, a random SOP, a carrier offset drawn uniformly within plus or minus 300 MHz and a
random initial sampling phase per seed, 60 seeds each. A seed has locked at the first
block of a run of 1,024 blocks in which the mean sampling error of the on-time samples of
every beat stays within plus or minus 16 steps (1/16 symbol). A seed that has not locked by 2^14 blocks is a miss.
The backlog is the largest round(phi) - code seen in the run.

``build/lfe_ref --report pullin --bl 400e3 --ppm P --max-step M --seeds 60 --df-max 300e6``

==========  ==========  ===========  ======  ==============  =============  ==========
ppm         MAX_STEP    anti-windup  locked  median, blocks  worst, blocks  backlog
==========  ==========  ===========  ======  ==============  =============  ==========
+100        1           on           60/60   836             1,482          1
+100        2           on           60/60   729             1,478          0
+100        3           on           60/60   729             1,478          0
-100        1           on           60/60   795             1,372          1
-100        2           on           60/60   689             1,346          0
-100        3           on           60/60   689             1,346          0
+100        1           off          56/60   1,315           3,741          3,328
-100        1           off          55/60   1,452           13,921         6,193
==========  ==========  ===========  ======  ==============  =============  ==========

The last two rows add ``--no-anti-windup``, and their median and worst are over the seeds
that locked. Without the saturation the backlog runs to thousands of steps, the detector
slips and 4 and 5 seeds of 60 never lock. With it every seed locks within 1,500 blocks at
every MAX_STEP. At MAX_STEP 2 and 3 the slew limit never acts once the loop is near lock,
so the two give the same runs.

SINGLE mode with the PDM gains above (``--single --ku 2.417466e-2``, MAX_STEP 2, the same
60 seeds) locked every seed, median 936 and worst 1,198 blocks at +100 ppm, median 955 and
worst 1,541 at -100 ppm.

At fewer lanes the drift per clock is smaller (0.20 steps at 8 lanes and 100 ppm). A
shorter check with ``--lanes 8`` and ``--lanes 4`` at +100 ppm, MAX_STEP 2, no carrier
offset and 10 seeds locked every seed, in at most 539 and 482 blocks.

Jitter
~~~~~~

The tracking gear at 50 and 200 kHz, 15 blocks of delay, started on time at the true rate
and measured after a warm-up of 4 / (BL Tb) blocks, over 2^19 blocks split among 32
seeds. Each seed places the symbol centre at its own static position within one code
step, because at 0 ppm the code dither depends on it. The phase demand error is phi
against the ideal code of the beat that phi governs (the beat of clock n + 1 + L), modulo
one symbol, and its theory is the linear sigma above. The sampling error is taken over
every on-time sample, and its theory adds q^2 / 6 + (s q)^2 / 12 with q one step and s the
code steps per clock (0.82 at 100 ppm). Spread is the standard error of the phi variance
across the seeds. No run slipped a symbol. Figures are rms in steps of 1/256 symbol.

``build/lfe_ref --report jitter --bl BL --esn0 X --ppm P``

=======  =====  =====  =======  =======  ======  ======  ========  ========  ======
BL       ppm    Es/N0  phi      theory   dB      spread  sampling  theory    dB
=======  =====  =====  =======  =======  ======  ======  ========  ========  ======
50 kHz   0      -5     2.755    2.623    +0.43   0.22    2.771     2.655     +0.37
50 kHz   0      0      1.150    1.087    +0.49   0.22    1.185     1.161     +0.18
50 kHz   0      5      0.565    0.523    +0.68   0.24    0.640     0.663     -0.32
50 kHz   0      10     0.288    0.276    +0.36   0.37    0.460     0.493     -0.61
50 kHz   100    -5     2.755    2.623    +0.43   0.22    2.781     2.665     +0.37
50 kHz   100    0      1.151    1.087    +0.49   0.22    1.210     1.185     +0.18
50 kHz   100    5      0.558    0.523    +0.56   0.22    0.672     0.704     -0.41
50 kHz   100    10     0.296    0.276    +0.61   0.22    0.477     0.547     -1.19
200 kHz  0      -5     5.652    5.246    +0.65   0.12    5.659     5.262     +0.63
200 kHz  0      0      2.332    2.174    +0.61   0.13    2.350     2.212     +0.53
200 kHz  0      5      1.118    1.046    +0.58   0.12    1.157     1.123     +0.26
200 kHz  0      10     0.591    0.553    +0.58   0.12    0.664     0.687     -0.30
200 kHz  100    -5     5.652    5.246    +0.65   0.12    5.664     5.267     +0.63
200 kHz  100    0      2.332    2.174    +0.61   0.13    2.362     2.224     +0.52
200 kHz  100    5      1.119    1.046    +0.59   0.12    1.180     1.147     +0.25
200 kHz  100    10     0.590    0.553    +0.57   0.12    0.699     0.727     -0.34
=======  =====  =====  =======  =======  ======  ======  ========  ========  ======

The phase demand stays 0.4 to 0.7 dB above the linear theory, which is about what the
15 blocks of delay add to the noise bandwidth. The sampling error is within 1 dB of the
theory with the code term in every case but one. At 10 dB, 50 kHz and 100 ppm it is
1.19 dB below it, outside the specification's window on the low side. There the code term
dominates, and q^2 / 6 describes a code dithering between two steps about a static phase.
At 100 ppm the phase sweeps across the steps, so the rounding error is closer to uniform
(q^2 / 12), and with that term the same run would sit 0.24 dB above.

Lock statistic
~~~~~~~~~~~~~~

The statistic is measured three ways at every Es/N0. Locked is the loop tracking at
+100 ppm, started on time, over 2^14 blocks after the warm-up. Free is the code held
while the clock runs free at +100 ppm, so the symbol centres slide through every phase
once in 312 blocks. Odd is the clock held with the odd samples on the symbol centres,
where the statistic is as negative as it is positive when locked.

``build/lfe_ref --report lock --bl 50e3 --ppm 100 --lock-shift SH``

========  ===========  ==========  ==========  =========  ==========  ==========
Es/N0     locked mean  locked min  free max    odd mean   locked min  free max
          SH 10        SH 10       SH 10       SH 10      SH 6        SH 6
========  ===========  ==========  ==========  =========  ==========  ==========
-5 dB     0.0306       0.0254      0.0050      -0.0323    0.0057      0.0369
-4 dB     0.0366       0.0314      0.0052      -0.0383    0.0124      0.0407
-3 dB     0.0433       0.0381      0.0054      -0.0450    0.0188      0.0451
-2 dB     0.0506       0.0455      0.0056      -0.0523    0.0260      0.0497
-1 dB     0.0583       0.0535      0.0059      -0.0601    0.0338      0.0546
0 dB      0.0665       0.0617      0.0062      -0.0682    0.0422      0.0594
1 dB      0.0747       0.0701      0.0066      -0.0764    0.0510      0.0642
2 dB      0.0829       0.0784      0.0070      -0.0845    0.0598      0.0688
3 dB      0.0908       0.0864      0.0074      -0.0923    0.0685      0.0730
4 dB      0.0982       0.0939      0.0077      -0.0996    0.0768      0.0769
5 dB      0.1050       0.1008      0.0079      -0.1063    0.0846      0.0802
6 dB      0.1111       0.1070      0.0081      -0.1123    0.0918      0.0832
7 dB      0.1165       0.1125      0.0082      -0.1176    0.0982      0.0856
8 dB      0.1212       0.1172      0.0083      -0.1222    0.1040      0.0876
9 dB      0.1251       0.1212      0.0084      -0.1261    0.1090      0.0892
10 dB     0.1285       0.1247      0.0084      -0.1294    0.1133      0.0905
========  ===========  ==========  ==========  =========  ==========  ==========

The free-running mean is 0.0004 or less at every Es/N0. At the acquisition gear
(``--bl 400e3``, SH 10) the locked minimum at -5 dB is 0.0253 and the free maximum 0.0050.

With SH 10 the locked minimum stays above the free maximum at every Es/N0, so thresholds
between 0.0084 and 0.025 hold lock from -5 dB up and drop it when the clock runs free at
100 ppm (for example ON and OFF between 3 and 6 in 256ths). With SH 6 the average follows the 312-block
slide, and the free maximum at -5 dB is above the locked minimum, so no threshold works
there. Note that a clock running free much closer to the symbol rate stays near a symbol
centre for a long time, and the statistic reads locked while it does.

With one tributary the signal is a smaller share of the power, and the statistic is about
what PDM gives 3 dB lower. With ``--single`` and SH 10 at -5 dB the locked mean is 0.0173
and its minimum 0.0120 (0.0119 at 400 kHz), against a free maximum of 0.0061 at -5 dB and
0.0093 at 10 dB (``build/lfe_ref --report lock --bl 50e3 --ppm 100 --lock-shift 10
--single``). In SINGLE mode an ON fraction above 0.0173 (4.4 in 256ths) therefore
never gains lock at -5 dB, and an OFF fraction must sit between 0.0093 and 0.0119 to both
hold lock at -5 dB and drop it at 10 dB.

Self-check
~~~~~~~~~~

``build/lfe_ref --self-check`` runs these checks with fixed bounds:

==============================  ============================================================
check                           pass when
==============================  ============================================================
Jones matrix                    J^H J within 1e-12 of I over 2,000 random draws with a
                                turning SOP, E abs(j00)^2 within 0.03 of 1/2, and
                                [[1, j], [j, 1]] / sqrt(2) reproduced
SOP rate                        a quarter turn about s3 gives the 45 degree rotation
synthesizer latency             a code step at clock 20 moves beat 20 + L by exactly that
                                step and beat 19 + L not at all, for L = 2 and 8
code wrap                       codes 125 to 2 and back to 127 move the phase one step each
channel                         repeatable per seed, differential data, skew and DC exact,
                                noise sigma within 1 % and on-time power within 0.01
fade and missing beats          a 20 dB fade scales the noise-free samples by its gain,
                                three missing beats read invalid and sampling goes on
gains                           Kp and Ki within 2e-4 of a hand computation at 400 kHz and
                                K_u 0.02, and their register codes
K_u                             analytic and measured within 4 % at 10 and 0 dB
lock statistic                  locked positive, odd-sample lock negative, free near zero
pull-in                         400 kHz, plus and minus 100 ppm, MAX_STEP 2, four seeds
                                all lock within 2^14 blocks
CMA model                       its own self-check passes
==============================  ============================================================

Polarization adaptation in the double model
-------------------------------------------

The double-precision model of lfe_pol and lfe_cma (``dv/model/lfe_double_cma.c``) runs at
the block rate on the on-time samples of every lane, with ideal timing. It makes its own
samples: PDM or single-polarization differentially encoded BPSK, a unitary Jones matrix
(fixed, uniform on U(2) from the seed, or turning at a given rate), a carrier offset,
Wiener phase noise (100 kHz by default), AWGN at a given Es/N0 per tributary and a level
scale. It is where the separation term below was worked out, and it gives the reset values
at the end of this section. The ideal receiver used for the MER figures applies the exact
inverse of the Jones matrix to the same samples.

Why CMA alone fails
~~~~~~~~~~~~~~~~~~~

Two BPSK tributaries in quadrature add up to a constant-modulus QPSK. A row whose output is
``z = a s1 + b s2`` with ``Re(a conj(b)) = 0`` has ``|z|^2 = |a|^2 + |b|^2`` on every symbol,
so the CMA error is zero whatever the split of power between the tributaries. Take the SOP
``[[1, j], [j, 1]] / sqrt(2)`` and identity taps: ``z_x = (s1 + j s2) / sqrt(2)`` and
``z_y = (j s1 + s2) / sqrt(2)``. Both outputs are perfect QPSK, the taps do not move, the
crosstalk is 0 dB, the determinant is healthy and the dispersion is that of a converged
output. Noise only makes the taps wander along this flat valley. In the model, CMA alone
from that SOP leaves 20 of 20 seeds above -20 dB at 10 dB (worst +4.7 dB, mean MER 1.6 dB
against 10.0 dB), and from 20 random SOPs it is no better (table below).

The separation term
~~~~~~~~~~~~~~~~~~~

What tells a separated output from a quadrature mixture is its differential
non-circularity::

    rho = |sum (z_k conj(z_{k-1}))^2| / sum |z_k|^2 |z_{k-1}|^2

For one tributary ``p_k = z_k conj(z_{k-1})`` is ``s_k s_{k-1}`` times the carrier step,
so ``p_k^2`` has a constant phase at any offset inside plus or minus fs/4 and rho is 1
(``(Es/N0 / (1 + Es/N0))^2`` with noise, so 0.83 at 10 dB and 0.25 at 0 dB). For
``z = a (s1 + j r s2)`` it is ``((1 - r^2) / (1 + r^2))^2``, which is 0 for the equal
mixture. On the constant-modulus set that CMA keeps, rho is largest at the separated
points, so in DUAL each row climbs rho as well as the CMA cost.

With ``M = sum p_k^2`` and ``D = sum |z_k|^2 |z_{k-1}|^2`` over the pairs of a block, the
Wirtinger gradient is::

    dM/dconj(w) = 2 sum p_k z_k conj(v_{k-1})
    dD/dconj(w) = sum |z_{k-1}|^2 z_k conj(v_k) + |z_k|^2 z_{k-1} conj(v_{k-1})
    D drho/dconj(w) = sum [ u p_k z_k conj(v_{k-1}) + conj(u p_k) z_{k-1} conj(v_k) ]
                      - rho dD/dconj(w),    u = conj(M) / |M|

where ``v = [x y]`` is the input pair. Two things make this cheap. The block's own M is
replaced by the averaged numerator m, fixed for the block, so u is a reference computed
once per block. And because CMA holds the output modulus near R, rho in the second term
is taken as ``|m| / R^2``. The second term is needed: without it the term grows as the
seventh power of the tap size against the third power of the CMA term, and in the model
the taps ran away at 10 dB right after separating.

The update as the RTL implements it
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Per block and per adapting row, with R = 2^11, the pairs (k, k - 1) for k = 0, N/4, N/2
and 3N/4 (lane -1 is lane N - 1 of the block before) and the average m as it stood after
the block before:

1. Reference. ``A = max(|Re m|, |Im m|) / R^2`` and ``s = -floor(log2 A) - 1`` clamped to
   0 to 12, which is a leading-one detection. Then ``q = 2^s conj(m) / R^2`` (its magnitude
   is 0.5 to 1.42) and ``kappa = 2^-s |q|^2``. With m = 0 both are 0.
2. Per pair, ``p = z_k conj(z_{k-1})`` and ``t = q p``, and the two samples' errors::

       e_k     = mu (R - |z_k|^2) z_k         + mu_s (conj(t) z_{k-1} - kappa |z_{k-1}|^2 z_k)
       e_{k-1} = mu (R - |z_{k-1}|^2) z_{k-1} + mu_s (t z_k - kappa |z_k|^2 z_{k-1})

3. ``G = sum over pairs of e_k conj(v_k) + e_{k-1} conj(v_{k-1})``, and the row's taps used
   by block n + D take ``G / (R L)``, L being the level (mean on-time power per
   polarization), the same normalization as the CMA term.
4. ``m += 2^-SEP_SH (sum of p^2 / 4 - m)``.

The separation step is ``mu_s = mu 2^-MU_SEP``, so it follows the gear. For a fixed q and
kappa, step 2 is exactly the gradient of ``Re(q sum p^2) - kappa sum |z_k|^2 |z_{k-1}|^2``,
which the self-check confirms against finite differences. The normalization of q matters:
with ``q = conj(m) / R^2`` unshifted the drive falls with rho^2, and at 0 dB only 13 of 20
seeds separated within 2^14 blocks.

Every pair gives both of its samples a CMA and a separation error, so at N = 4, where a
lane is in two pairs, it gets two of each. At 8-bit outputs ``|z|^2`` stays below 2^15 and
``|p|`` below 2^15, ``p^2`` below 2^30, m is near ``R^2 = 2^22`` once separated and
``|t|`` below 2^15.5. Each error term is typically about ``R^1.5`` (2^16.5) and stays below
2^24. The term costs about 25 real products per pair and row (p, t, the two error
products, the kappa products and p^2 for the average), 200 for four pairs and two rows,
plus the leading-one detection and two squares once per block.

Starting taps, SINGLE, monitor and flag
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The taps start at ``g I``, or at ``g [[0, 1], [1, 0]]`` when Y holds more power than X,
with ``g = sqrt(R / L)`` in DUAL and ``sqrt(R / (2 L))`` in SINGLE, so the output modulus
starts near sqrt(R). In SINGLE the Y row is ``c = -conj(b), d = conj(a)`` on every block and
has no separation term. In DUAL the singularity monitor compares ``|ad - bc|^2`` with
``2^-FRAC (|a|^2 + |b|^2)(|c|^2 + |d|^2)`` and, after COUNT blocks below it, sets the Y row
to the complement of the X row. It fires in about half of the DUAL runs, because both rows
are free to climb to the same tributary. In the model the gradients already in flight
still land after the re-initialization.

The flag uses slower averages than the reference (``2^-CONV_SH`` per block): the
dispersion ``(|z|^2 - R)^2 / R^2`` over the eight samples of each adapting row, and per
row the numerator and denominator of rho, compared without a divider as
``|Fm|^2 > rho_on^2 Fd^2``. It sets when the dispersion is below DISP_ON and, in DUAL, rho
of both rows is above RHO_ON, and clears when the dispersion is above DISP_OFF or either
rho is below RHO_OFF. The gear is the tracking gear while the flag is set.

Note that rho of a separated output depends on Es/N0, so a fixed RHO_ON vouches for less
separation at high Es/N0 than at low. At 10 dB an rho of 1/8 is already reached at about
-4 dB of crosstalk, and with CMA alone 16 of 20 seeds set the flag at some point. The
separation itself goes on in the tracking gear, so this only costs time, but the flag is a
coarse indication and no crosstalk certificate.

Proposed reset values
~~~~~~~~~~~~~~~~~~~~~

The register map resets CMA_CFG, CONV_CFG and SING_CFG to these values, and R is fixed at
2^11 (``LFE_CMA_R_LOG2``). FRAC is the model's exponent, a threshold of 2^-FRAC, which is 64
in the 256ths of SING_CFG.FRAC.

=================  ==========  ==============================================================
value              reset       reason
=================  ==========  ==============================================================
R                  2^11        ``|z|`` of 45 LSB, peaks of about 95 LSB at 10 dB
MU_ACQ             7           separation of SOP j in at most 480 blocks at 10 dB
MU_TRK             10          SINGLE turning loss 0.08 dB at 0 dB (2^-11 gave 0.28 dB)
MU_SEP             0           separation step equal to the CMA step of the gear
SEP_SH             5           reference follows the taps within about 32 blocks
CONV_SH            8           rho of the flag at 0 dB stays within 0.14 to 0.31
DISP_ON            144 / 256   above the aligned dispersion at -5 dB (at most 0.515)
DISP_OFF           192 / 256   below the scaled identity on a mixed SOP at 0 dB (0.68)
RHO_ON             1 / 8       between the mixture (at most 0.10) and aligned (0.145) at 0 dB
RHO_OFF            1 / 16      far enough below the aligned rho at 0 dB that noise keeps the
                               flag set
FRAC               2           rows within 30 degrees of each other
COUNT              16          blocks below FRAC before the Y row is re-initialized
=================  ==========  ==============================================================

Figures
~~~~~~~

Every run below uses 20 seeds (1 to 20), a carrier offset of +300 MHz on odd seeds and
-300 MHz on even ones, D = 6 and 2^14 blocks after 256 blocks of level estimation.
Crosstalk is the noise-free power ratio of the taps times the Jones matrix under the
better tributary assignment, averaged over the last quarter of the run. "First" is the
first 32-block window whose mean crosstalk is below -20 dB (median and maximum over the
seeds). MER loss is against the ideal receiver over the second half, with a least-squares
gain per 2048 symbols after removing the true carrier phase.

DUAL separation, N = 32 (each command is ``build/lfe_ref --report separation`` followed by
the options shown):

==========================================================  ======  ==========  =========  ===========
options                                                     below   worst (dB)  first      loss (dB)
==========================================================  ======  ==========  =========  ===========
``--sop j --esn0 10``                                       20/20   -36.5       256, 480   0.01, 0.02
``--sop rand --esn0 10``                                    20/20   -36.7       64, 128    0.01, 0.04
``--sop j --esn0 0``                                        20/20   -25.0       640, 1984  0.02, 0.05
``--sop rand --esn0 0``                                     20/20   -24.0       480, 1504  0.02, 0.05
``--sop j --esn0 10 --sep off``                             0/20    +4.7        none       8.36, 10.06
``--sop rand --esn0 10 --sep off``                          0/20    +3.4        1 of 20    5.04, 9.32
``--sop j --esn0 0 --sep off``                              1/20    +4.5        7 of 20    0.89, 3.19
``--sop rand --esn0 0 --sep off``                           2/20    -3.5        5 of 20    0.75, 2.69
``--sop j --esn0 0 --ref raw``                              13/20   -11.3       15 of 20   0.20, 0.74
``--sop rand --esn0 0 --ref raw``                           13/20   -15.8       19 of 20   0.09, 0.27
==========================================================  ======  ==========  =========  ===========

"Below" counts the seeds whose final crosstalk is below -20 dB, and the loss is the mean
and the maximum. At 0 dB the tracking gear leaves the crosstalk at -24 to -29 dB, close
enough to -20 dB that single windows late in the run can still cross it.

DUAL separation at fewer lanes:

==========================================  ======  ==========  ==========  ===========
options                                     below   worst (dB)  first       loss (dB)
==========================================  ======  ==========  ==========  ===========
``--sop j --esn0 10 --lanes 8``             20/20   -36.5       224, 480    0.02, 0.06
``--sop rand --esn0 10 --lanes 8``          20/20   -36.6       64, 96      0.03, 0.09
``--sop j --esn0 0 --lanes 8``              20/20   -24.5       736, 2016   0.03, 0.09
``--sop rand --esn0 0 --lanes 8``           20/20   -24.5       480, 1344   0.03, 0.10
``--sop j --esn0 10 --lanes 4``             20/20   -34.4       256, 512    0.04, 0.11
``--sop rand --esn0 10 --lanes 4``          20/20   -34.1       64, 288     0.03, 0.07
``--sop j --esn0 0 --lanes 4``              20/20   -22.8       1184, 1952  0.06, 0.15
``--sop rand --esn0 0 --lanes 4``           20/20   -20.6       832, 1600   0.05, 0.10
==========================================  ======  ==========  ==========  ===========

At N = 4 the four pairs share lanes, so the gradient is noisier for the same step and the
0 dB crosstalk floor is 2 to 4 dB higher.

SINGLE (``--mode single``); every ``--sop y`` seed took the swapped start, and the
crosstalk column is the leak of the tributary into the Y output:

==========================================  ======  ==========  ==========  ===========
options                                     below   worst (dB)  first       loss (dB)
==========================================  ======  ==========  ==========  ===========
``--mode single --sop y --esn0 10``         20/20   -34.8       160, 352    0.00, 0.00
``--mode single --sop y --esn0 0``          20/20   -23.1       224, 2240   0.01, 0.02
``--mode single --sop rand --esn0 10``      20/20   -34.2       512, 1152   0.00, 0.00
``--mode single --sop rand --esn0 0``       20/20   -24.9       384, 2240   0.01, 0.02
==========================================  ======  ==========  ==========  ===========

MER with the SOP turning at 10 krad/s (``--rate-krad 10``, the Jones matrix turning about a
random Stokes axis, so 20 krad/s on the Poincaré sphere), against the static runs above.
The ideal receiver gives 0.00 dB at 0 dB and 10.00 dB at 10 dB:

==================================================  ===========  ============
case                                                static (dB)  turning (dB)
==================================================  ===========  ============
DUAL, ``--sop rand --esn0 0``                       -0.02        -0.04
DUAL, ``--sop j --esn0 0``                          -0.02        -0.03
DUAL, ``--sop rand --esn0 10``                      9.99         9.99
SINGLE, ``--mode single --sop rand --esn0 0``       -0.00        -0.08
SINGLE, ``--mode single --sop rand --esn0 10``      10.00        9.95
==================================================  ===========  ============

In SINGLE the part of the X row orthogonal to the signal sees only noise, so it is pulled
back slowly and the leak sits at -15 to -20 dB while the SOP turns. With MU_TRK = 11 the
SINGLE loss at 0 dB was 0.28 dB (``--mode single --sop rand --esn0 0 --rate-krad 10
--mu-track 11``).

Flag statistics
~~~~~~~~~~~~~~~

``build/lfe_ref --report cma --mode dual`` and ``--mode single`` give the averaged
dispersion (over R^2) and rho (the smaller of the two rows in DUAL) over blocks 4096 to
16383 of 20 seeds. "Aligned" starts at the scaled inverse Jones matrix and adapts in the
tracking gear, "ident-rand" and "ident-j" hold the scaled identity on a random SOP and on
the SOP j, and "cma-only-j" adapts from the identity on the SOP j without the separation
term.

DUAL:

======  ==========  ===================  ===================
Es/N0   case        dispersion           rho (smaller row)
======  ==========  ===================  ===================
-5 dB   aligned     0.487 (0.466-0.509)  0.049 (0.000-0.139)
-5 dB   ident-rand  0.965 (0.846-1.093)  0.040 (0.000-0.128)
-5 dB   ident-j     0.944 (0.831-1.065)  0.027 (0.000-0.099)
-5 dB   cma-only-j  0.486 (0.466-0.509)  0.027 (0.000-0.098)
0 dB    aligned     0.433 (0.414-0.452)  0.236 (0.145-0.313)
0 dB    ident-rand  0.848 (0.692-1.071)  0.156 (0.000-0.314)
0 dB    ident-j     0.751 (0.677-0.832)  0.025 (0.000-0.092)
0 dB    cma-only-j  0.429 (0.410-0.449)  0.026 (0.000-0.101)
10 dB   aligned     0.154 (0.145-0.163)  0.823 (0.801-0.838)
10 dB   ident-rand  0.493 (0.164-0.996)  0.547 (0.088-0.843)
10 dB   ident-j     0.174 (0.161-0.185)  0.017 (0.000-0.075)
10 dB   cma-only-j  0.148 (0.141-0.157)  0.017 (0.000-0.081)
======  ==========  ===================  ===================

SINGLE (rho of the X output):

======  ==========  ===================  ===================
Es/N0   case        dispersion           rho
======  ==========  ===================  ===================
-5 dB   aligned     0.487 (0.460-0.515)  0.066 (0.000-0.176)
-5 dB   ident-rand  0.492 (0.463-0.530)  0.052 (0.000-0.151)
0 dB    aligned     0.430 (0.406-0.455)  0.251 (0.161-0.336)
0 dB    ident-rand  0.454 (0.420-0.491)  0.184 (0.013-0.307)
10 dB   aligned     0.148 (0.138-0.159)  0.826 (0.801-0.846)
10 dB   ident-rand  0.209 (0.144-0.323)  0.772 (0.675-0.836)
======  ==========  ===================  ===================

The cma-only-j rows show the failure from the flag's side: with CMA alone on the SOP j the
dispersion is that of an aligned output at every Es/N0, and only rho tells the two apart
(at most 0.10 against at least 0.145 at 0 dB). At -5 dB neither statistic separates
aligned from unaligned, so in DUAL the flag does not set there. In SINGLE the dispersion
barely depends on the alignment, because a partly aligned row only looks like an output at
a lower Es/N0, so the SINGLE flag reports a settled modulus rather than alignment. CMA
alone does align a single tributary, so this costs nothing but the flag's meaning.

What was not run
~~~~~~~~~~~~~~~~

The model uses the exact level ``1/L`` where the RTL uses its mantissa and exponent, and
unrounded butterfly outputs where the RTL uses 8-bit ones. It was not run with a symbol
timing error, with the gear held in acquisition after convergence, at -5 dB in the
separation report, or with the in-flight gradients discarded after a re-initialization.
