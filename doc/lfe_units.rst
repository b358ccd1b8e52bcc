looper-FE unit boundaries
=========================

Every signal between the units of ``lfe_top`` is listed here with its format and the clock
edge at which it holds the value for a beat. Edges count from the beat on ``s_axis``
(edge 0 starts the cycle in which the beat is on the input, and edge 1 samples it), as in the stage map of ``lfe_defs.vh``. A
signal named ``_sK`` belongs to the slot of the beat that was on the input K edges
earlier. One slot passes every stage on every clock, valid or not, and the commit marker
rides with it. N is ``LANES`` (32, 8 or 4).

Sample beats
------------

``s_axis_tdata`` and ``ing_smp_s2`` hold four converters of 2N samples, 8-bit two's
complement. Converter c (0 X I, 1 X Q, 2 Y I, 3 Y Q) takes bits [16Nc + 16N - 1 : 16Nc],
and sample m of a converter takes bits [8m + 7 : 8m] inside that, sample 0 the earliest.
Sample 2k is the on-time sample of symbol k of the beat (lane k), and sample 2k + 1 lies
half a symbol after it. The Gardner term of lane 0 takes samples 2N - 2 and 2N - 1 of the
previous beat, as does the CMA pair of lane 0 with the last lane of the previous beat.

``pol_zx_s5``, ``pol_zy_s5`` and the output streams use looper-CR's input format: lane k in
bits [16k + 15 : 16k], I in the low byte, Q in the high byte, 8-bit two's complement.

Taps
----

A complex tap is 24 bits, ``{Q, I}``, each 12-bit two's complement with LSB 2^-9 (range
-4 to 4 - 2^-9). ``cma_taps`` and ``csr_taps`` pack a, b, c, d with a lowest:
a in [23:0], b in [47:24], c in [71:48], d in [95:72]. The butterfly forms
z_x = a x + b y and z_y = c x + d y on the on-time samples of every lane.

Signals
-------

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
tim_locked, tim_gear_trk  any    timing lock and the tracking gear
seq_state                 any    sequencer state (LFE_ST_*)
seq_hold                  any    HOLDOVER: DC, level reference, integrator, lock detector
                                 and taps are frozen
seq_stale                 any    the last holdover passed its limit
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

``csr_commit_req`` is one clock wide. Ingress puts it on the slot that it forms next,
which is ``ing_commit_s2`` two clocks later. Each unit keeps the active copy of its
shadow fields in ``lcr_commit_reg`` and loads it as the marker passes the stage that first
uses the field, so every field takes effect from block B on. ``csr_*`` buses carry the
shadow registers whole; a unit takes the fields it needs.
