looper-FE interface
===================

looper-FE sits between the four 8-bit ADCs of a dual-polarization intradyne receiver and
one or two looper-CR instances. It steers the sampling clock of the ADCs through a phase
code so that every even sample falls on a symbol centre, separates the two polarizations
with an adaptive 2x2 complex butterfly, and hands each polarization on as a looper-CR
input beat. It has one clock, one asynchronous active-low reset, an input stream of
converter samples, two output streams, the phase-code output, an APB4 register port and an
interrupt. This document is what a user of the block sees at these ports and in its
registers. The arithmetic behind the values is in the unit sections (``lfe_ingress`` to
``lfe_csr``).

Ports
-----

N is the ``LANES`` parameter of ``lfe_top``, 32 by default, or 8 or 4 in reduced builds. One beat carries N
symbols of each polarization at two samples per symbol.

===================  ======  ======  ==================================================
port                 dir     width   description
===================  ======  ======  ==================================================
clk                  in      1       clock, the symbol rate divided by N (96 MHz)
rst_n                in      1       asynchronous reset, active low
s_axis_tvalid        in      1       ADC beat present
s_axis_tdata         in      64N     four converters of 2N 8-bit samples
m_axis_x_tvalid      out     1       X output beat valid
m_axis_x_tdata       out     16N     X polarization, N lanes of 8-bit I and Q
m_axis_y_tvalid      out     1       Y output beat valid
m_axis_y_tdata       out     16N     Y polarization, N lanes of 8-bit I and Q
phase_code           out     7       sampling phase code for the clock synthesizer
psel                 in      1       APB select
penable              in      1       APB enable
pwrite               in      1       APB write
paddr                in      12      APB byte address
pwdata               in      32      APB write data
pstrb                in      4       APB write strobes
pprot                in      3       APB protection, ignored
prdata               out     32      APB read data
pready               out     1       APB ready
pslverr              out     1       APB error
irq                  out     1       interrupt, active high level
===================  ======  ======  ==================================================

Every port is synchronous to ``clk`` except ``rst_n``. In the rest of this document edge e
is a rising edge of ``clk``, cycle e is the clock period that starts at edge e, and a
register "loads at e" from the values of the cycle before e.

Input stream
------------

The input is AXI4-Stream without TREADY, so a beat is taken in every cycle in which
``s_axis_tvalid`` is high. Converter c (0 X I, 1 X Q, 2 Y I, 3 Y Q) occupies bits
[16Nc + 16N - 1 : 16Nc] of ``s_axis_tdata``, and its sample m occupies bits [8m + 7 : 8m]
inside that, 8-bit two's complement. Sample 0 is the earliest. Once timing is locked,
sample 2k is the on-time sample of symbol k (lane k) and sample 2k + 1 lies half a symbol
after it. For example, at N = 32 the on-time X Q sample of lane 3 is
``s_axis_tdata[16*32 + 8*6 +: 8]``, that is bits [567:560].

The stream starts with the first beat that arrives while ``CTRL.ENABLE`` is set. From then
on, every cycle without ``s_axis_tvalid`` is a missing beat. It is counted in
``CNT_MISSING`` and raises ``INT_STATUS.MISSING``. The missing beat updates nothing, the
timing detector and the tap adaptation skip the terms of the next beat that reach back
into it, and every output beat that touches it is invalid. A missing beat
changes no sequencer state, but after a run of missing beats longer than ``HOLD_CFG`` the
next delivered beat sends the front end to T_ACQ. Clearing ENABLE stops the stream, and beats
are ignored until ENABLE is set again.

Each converter is delayed by 0 to 7 samples (``DESKEW``) before anything else, and the
codes -128 and +127 of delivered beats are counted per converter in ``CNT_CLIP_*``. An
output beat also counts as touching a missing beat when the deskew of a converter reaches
into a missing beat before it, which includes the first beat of a stream whenever a skew
is not 0.

Output streams
--------------

Both outputs use looper-CR's input format, with lane k in ``tdata[16k+15:16k]``, I in the low
byte and Q in the high byte, 8-bit two's complement. The X stream carries
``z_x = a x + b y`` and the Y stream ``z_y = c x + d y`` of the on-time samples, rounded
half up and saturated to 8 bits. Neither output has TREADY.

The latency is fixed at 6 clocks. The output beat of the ADC beat on ``s_axis`` in cycle c
is on ``m_axis_x`` and ``m_axis_y`` in cycle c + 6, whether it is valid or not. An output
beat is valid when all of these hold:

* ``CTRL.ENABLE`` was set in cycle c + 5,
* the ADC beat was delivered and the beat touched no missing beat,
* the output gate was open in cycle c + 5.

``m_axis_y_tvalid`` is also low whenever the active polarization mode is SINGLE. In every
other mode the two streams are valid in the same cycles. While ``tvalid`` is low ``tdata``
still carries the butterfly output of that slot and is not specified, so a sink must read
it only with ``tvalid``. The data registers have no reset.

The output gate opens when the front end is in T_TRACK with timing locked and, if
``MODE_CFG.GATE_POL`` is set, polarization has converged. Once open it stays open until
the front end enters IDLE or T_ACQ or takes a REACQUIRE, and it stays open in HOLDOVER,
so looper-CR sees an unbroken stream through a fade and uses its own holdover. A gate that
closes during a stream makes looper-CR see missing beats and reacquire, which is intended.

Phase code
----------

``phase_code`` is the sampling phase that the block asks of the receiver's clock
synthesizer, 7 bits unsigned, counted modulo 128 steps per sample period (T/2). One step
up moves the sampling instants 1/256 of a symbol earlier, which is 1.27 ps at
3.072 GBaud. The code changes only at clock edges, by at most ``MAX_STEP`` steps modulo 128
per clock (``MODE_CFG.MAX_STEP``, 1 to 3), so from 127 one step up is 0. The one larger
step is the return to 0 at reset. An ADC beat on ``s_axis`` in cycle c moves the code at
edge c + 7 at the latest, and while ENABLE is clear the code holds its value.

The block assumes, without checking, this environment:

* a code on ``phase_code`` from cycle x on governs the sampling of the ADC beats on
  ``s_axis`` from cycle x + d on, with d between 2 and 8 clocks and fixed for a receiver,
* the free-running sampling clock is within 100 ppm of twice the symbol rate, and ``clk``,
  the ADC beats and the symbol clock are locked to it,
* the synthesizer follows steps of up to 3 codes per clock and the return to 0 at reset.

With d at its limit of 8 the loop delay is 15 blocks. A symbol-rate offset of 100 ppm
needs 0.82 code steps per clock on average, which MAX_STEP 1 still covers.

Operation
---------

A sequencer takes the front end through these states, shown in ``STATUS.STATE``:

=====  ==========  =========================================================================
value  state       what happens
=====  ==========  =========================================================================
0      IDLE        ENABLE is clear. Loop state and taps are cleared, the code holds.
1      LEVEL       the input power is averaged fast until it has settled
2      T_ACQ       acquisition gear of the timing loop, taps at the starting identity,
                   no adaptation
3      T_TRACK     entered after timing lock held for ``TDWELL.DWELL`` blocks. Tracking
                   gear, and the taps adapt in the active mode
4      HOLDOVER    a fade in T_ACQ or T_TRACK. Level reference, DC estimates, timing
                   integrator, lock detector and taps are frozen, and the code keeps
                   turning at the held rate
=====  ==========  =========================================================================

The end of a fade returns to the state that was left, after a grace period
(``FADE_CFG.GRACE``) in which lock loss cannot act. A holdover longer than
``HOLD_CFG.LIMIT`` blocks raises ``INT_STATUS.HOLD_LIMIT``, closes the gate and starts the
front end again through IDLE and LEVEL, as ENABLE does, because only LEVEL takes a new
fade reference and a lasting drop would otherwise never end the fade. A run of missing
beats past the limit sets ``STATUS.STALE`` instead. Timing unlocked for ``TDWELL.UNLOCK`` blocks in T_TRACK, or the
REACQUIRE command, sends the front end to T_ACQ with the frequency integrator and the taps
kept. The timing unit's section gives the exact rules.

The taps start at the identity, or the swapped identity when Y holds more power than X,
scaled to the level, so the stronger polarization is put on X. The polarization modes
(``MODE_CFG.MODE``) are:

=====  ========  =============================================================================
value  mode      taps
=====  ========  =============================================================================
0      SINGLE    a and b adapt, c and d are held at the orthogonal complement
                 c = -conj(b), d = conj(a). Only the X stream is valid.
1      DUAL      both rows adapt, each also climbing the separation of its output. A
                 singular matrix for ``SING_CFG.COUNT`` blocks re-initializes the Y row to
                 the complement of the X row.
2      FROZEN    the taps are held. A commit into FROZEN loads them from TAP_A to TAP_D.
3      reserved  acts as FROZEN, and ``STATUS.MODE`` shows 2
=====  ========  =============================================================================

Reset
-----

The block has one clock domain and one reset. ``rst_n`` resets the whole block at once and
asynchronously, and its release is synchronized inside the block, so the logic leaves
reset on the second rising edge of ``clk`` after ``rst_n`` rises. While in reset no port
accepts a transfer. ``pready``, both ``tvalid`` and ``irq`` are low, input beats are
ignored and ``phase_code`` is 0. Every register returns to the reset value of the table
below. A reset in mid-traffic loses the beats in flight and the configuration, so
firmware reprograms the block afterwards.

``pready`` comes from a register, so it is also low in the first cycle after reset. An APB
access whose setup phase falls in that cycle completes normally, without wait states. An
input beat in that cycle is ignored because ENABLE resets to 0, and both ``tvalid`` stay
low until a beat taken with ENABLE set reaches the outputs.

APB
---

The port follows APB4. An access completes at the edge that ends a cycle with ``psel``,
``penable`` and ``pready`` high, and a write takes effect at that edge. Reads complete
without wait states. Writes complete without wait states except a write to a shadow
register (``MODE_CFG`` to ``SING_CFG`` and ``TAP_A`` to ``TAP_D``) or to ``CMD`` while a
commit is in flight (``STATUS.COMMIT_BUSY``). Such a write is held with ``pready`` low
until the first edge after ``COMMIT_BUSY`` has cleared, which is edge e + 9 at the earliest
for a commit written at edge e. Every write to ``CMD`` is held, also one that does not set
COMMIT. ``pready`` is high in every other cycle after the first one after reset, setup
phases included.

A read returns the register value of the access cycle. ``prdata`` is 0 outside the access
phase of a read, and in an access phase that does not complete (while in reset) it is not
specified. Registers are decoded from ``paddr[11:2]``, and ``paddr[1:0]`` is ignored, so an
unaligned address reaches the register of its word.

``pslverr`` is raised for:

* an access to an unmapped address,
* a write to a read-only register,
* a write to ``TAP_A`` to ``TAP_D`` while the shadow ``MODE_CFG.MODE`` is SINGLE or DUAL.

Such an access has no other effect, and an unmapped read returns 0. ``pslverr`` is high
only in the cycle that completes such an access. ``pstrb`` selects the bytes written, and a
field keeps its old bits in bytes whose strobe is clear. In ``CMD`` and ``INT_STATUS`` a
bit in an unselected byte is taken as 0. ``pprot`` is ignored.

Commit
------

Firmware writes the shadow registers and then ``CMD.COMMIT``. A COMMIT write completing at
edge e marks the slot formed at edge e + 1 (block B), which carries the ADC beat on
``s_axis`` in cycle e. Every shadow register is applied from block B on, in every unit. The
commit is in flight from edge e to edge e + 8. ``STATUS.COMMIT_BUSY`` is set for that time
and ``INT_STATUS.COMMIT_DONE`` is raised at edge e + 8. A commit is carried out whether or
not the stream runs and whatever ENABLE is, because the marker moves with every slot, valid
or not. Taps that a commit loads into the butterfly are first used by the output beat of
block B + 1.

While the shadow mode is SINGLE or DUAL the tap shadows ``TAP_A`` to ``TAP_D`` follow the
live taps, one clock behind, and refuse writes. While it is FROZEN (or 3) they hold and
accept writes. So a commit that enters FROZEN keeps the taps that were in use when firmware wrote
the mode, and firmware that wants taps of its own writes the mode, then the taps, then
COMMIT. For example:

#. write ``MODE_CFG`` with MODE = 2. The tap shadows stop following at that write.
#. optionally write ``TAP_A`` to ``TAP_D``.
#. write ``CMD`` with COMMIT. From block B + 1 on the butterfly uses those taps.

The live taps can still adapt between the first and the last write, so without step 2 the
applied taps are those of the mode write, not those of block B.

The command pulses reach the units one clock after the write. For a ``CMD`` write completing
at edge e:

=========  ===  ===========================================================================
command    bit  effect
=========  ===  ===========================================================================
COMMIT     0    ``COMMIT_BUSY`` is set at e, and the marker enters the slot formed at e + 1
REACQUIRE  1    the sequencer acts on it at edge e + 1
CNT_CLEAR  2    every counter is 0 from edge e on
SNAPSHOT   3    the snapshot registers load at e
=========  ===  ===========================================================================

Several bits in one write all act. ``CTRL.ENABLE`` is not a shadow, so it acts at the edge that
completes its write and is never held.

Registers
---------

Every register is 32 bits wide. Bits not listed read 0 and ignore writes. Access types:
RW read and write, RO read only, WO write only (reads 0), W1C write 1 to clear. Shadow
registers (S) are applied by COMMIT, the others act at once.

=======  =============  ======  ===  ==========  ========================================================
address  register       access  S    reset       fields
=======  =============  ======  ===  ==========  ========================================================
0x000    ID             RO           0x4C464501  identification
0x004    CTRL           RW           0           [0] ENABLE
0x008    CMD            WO           0           [0] COMMIT, [1] REACQUIRE, [2] CNT_CLEAR, [3] SNAPSHOT
0x00C    STATUS         RO           0           see below
0x010    INT_STATUS     W1C          0           [8:0] event bits, see Interrupts
0x014    INT_ENABLE     RW           0           [8:0] one enable per event bit
0x020    MODE_CFG       RW      S    0x00000024  [1:0] MODE, [2] GATE_POL, [5:4] MAX_STEP, [9:8] GEAR
0x024    TKP_ACQ        RW      S    0x000D0EB5  [11:0] MANT, [20:16] EXP
0x028    TKI_ACQ        RW      S    0x00140A75  [11:0] MANT, [20:16] EXP
0x02C    TKP_TRK        RW      S    0x00100EB5  [11:0] MANT, [20:16] EXP
0x030    TKI_TRK        RW      S    0x001A0A75  [11:0] MANT, [20:16] EXP
0x034    TLOCK_CFG      RW      S    0x0003040D  [3:0] SH, [15:8] ON, [23:16] OFF
0x038    TDWELL         RW      S    0x04000200  [15:0] DWELL, [31:16] UNLOCK
0x03C    LEVEL_CFG      RW      S    0x00401084  [3:0] SH_FAST, [7:4] SH_SLOW, [15:8] TOL, [31:16] SETTLE
0x040    FADE_CFG       RW      S    0x10081555  [7:0] DEPTH, [15:8] HYST, [19:16] REF_SH, [31:20] GRACE
0x044    HOLD_CFG       RW      S    0x00010000  [23:0] LIMIT
0x048    DESKEW         RW      S    0           [2:0] XI, [6:4] XQ, [10:8] YI, [14:12] YQ
0x04C    DC_CFG         RW      S    0x0000010A  [3:0] SH, [8] ENABLE
0x050    CMA_CFG        RW      S    0x000850A7  [3:0] MU_ACQ, [7:4] MU_TRK, [11:8] MU_SEP, [15:12]
                                                 SEP_SH, [19:16] CONV_SH
0x054    CONV_CFG       RW      S    0x1020C090  [7:0] DISP_ON, [15:8] DISP_OFF, [23:16] RHO_ON, [31:24]
                                                 RHO_OFF
0x058    SING_CFG       RW      S    0x00100040  [7:0] FRAC, [31:16] COUNT
0x060    TAP_A          RW      S    0           [11:0] I, [27:16] Q
0x064    TAP_B          RW      S    0           [11:0] I, [27:16] Q
0x068    TAP_C          RW      S    0           [11:0] I, [27:16] Q
0x06C    TAP_D          RW      S    0           [11:0] I, [27:16] Q
0x0C0    CNT_MISSING    RO           0           missing ADC beats
0x0C4    CNT_LOCK_LOSS  RO           0           timing lock losses
0x0C8    CNT_FADE       RO           0           fades started
0x0CC    CNT_SINGULAR   RO           0           Y-row re-initializations in DUAL
0x0D0    CNT_CLIP_XI    RO           0           clipped codes of converter X I
0x0D4    CNT_CLIP_XQ    RO           0           clipped codes of converter X Q
0x0D8    CNT_CLIP_YI    RO           0           clipped codes of converter Y I
0x0DC    CNT_CLIP_YQ    RO           0           clipped codes of converter Y Q
0x0E0    CNT_SAT_X      RO           0           saturated components of the X output
0x0E4    CNT_SAT_Y      RO           0           saturated components of the Y output
0x100    SNAP_TAP_A     RO           0           [11:0] I, [27:16] Q
0x104    SNAP_TAP_B     RO           0           [11:0] I, [27:16] Q
0x108    SNAP_TAP_C     RO           0           [11:0] I, [27:16] Q
0x10C    SNAP_TAP_D     RO           0           [11:0] I, [27:16] Q
0x110    SNAP_CODE      RO           0           [6:0] phase code
0x114    SNAP_NU        RO           0           frequency integrator, code steps per block, two's
                                                 complement, LSB 2^-28
0x120    OBS_LEVEL      RO           0           [11:0] log2 of the mean square per converter sample, LSB
                                                 2^-6
0x124    OBS_DC         RO           0           DC estimate per converter, 8-bit two's complement, XI in
                                                 [7:0] to YQ in [31:24]
0x128    OBS_CODE       RO           0           [6:0] phase code on the port
=======  =============  ======  ===  ==========  ========================================================

Every address that is not in the table is unmapped. ID is the same in every build. A shadow
register reads back what was written, including values that act as others (MAX_STEP 0,
GEAR 3, MODE 3). ``sw/lfe_regs.h`` holds the same map for software.

A tap is a complex number with 12-bit two's-complement I and Q parts, LSB 2^-9, so 512 is
1.0 and the range is -4 to 4 - 2^-9. The parts are not sign-extended in the register, so
a tap of -1.0 + 0.5j reads 0x01000E00. The butterfly takes a TAP_* part of -2048 as -2047.

Shadow fields:

=====================  ===========================================================================
field                  meaning
=====================  ===========================================================================
MODE_CFG.MODE          polarization mode, see Operation
MODE_CFG.GATE_POL      the output gate also waits for polarization convergence
MODE_CFG.MAX_STEP      largest code step per clock, 1 to 3, and 0 acts as 1
MODE_CFG.GEAR          timing gear, 0 automatic, 1 acquisition forced, 2 tracking forced, 3 as 0
TKP_*, TKI_*           proportional and integral gain MANT 2^-EXP of the timing loop in the
                       acquisition (ACQ) and tracking (TRK) gear, in code steps per unit of
                       the normalized detector output
TLOCK_CFG.SH           the lock detector averages over 2^SH blocks
TLOCK_CFG.ON, OFF      lock is gained when the averaged on-time minus mid-sample power
                       exceeds ON / 256 of their sum, and lost when it no longer exceeds
                       OFF / 256
TDWELL.DWELL           locked blocks in T_ACQ before T_TRACK
TDWELL.UNLOCK          unlocked blocks in T_TRACK before T_ACQ
LEVEL_CFG.SH_FAST      power averaging in LEVEL and for the fade detector, 2^SH blocks
LEVEL_CFG.SH_SLOW      power averaging in T_ACQ and T_TRACK, 2^SH blocks
LEVEL_CFG.TOL          settle tolerance of the log2 power, LSB 2^-6
LEVEL_CFG.SETTLE       blocks within TOL before the level counts as settled
FADE_CFG.DEPTH, HYST   fade depth below the reference and hysteresis, log2 power, LSB 2^-6
                       (85 is 4 dB of power)
FADE_CFG.REF_SH        the fade reference averages over 2^REF_SH blocks
FADE_CFG.GRACE         blocks after a fade in which lock loss cannot act
HOLD_CFG.LIMIT         blocks of holdover before the restart, or of missing beats in a
                       row before the return goes to T_ACQ
DESKEW.XI to YQ        delay of each converter in samples
DC_CFG.SH, ENABLE      DC estimate averaging over 2^SH blocks, and its subtraction
CMA_CFG.MU_ACQ, TRK    CMA step 2^-MU before and after convergence
CMA_CFG.MU_SEP         step exponent of the separation term in DUAL
CMA_CFG.SEP_SH         averaging of the separation measure, 2^SH blocks
CMA_CFG.CONV_SH        averaging of the dispersion, 2^SH blocks
CONV_CFG.DISP_ON, OFF  convergence set below DISP_ON / 256 and cleared above DISP_OFF / 256
                       of R^2 for the averaged dispersion (abs(z)^2 - R)^2, R = 2^11
CONV_CFG.RHO_ON, OFF   in DUAL also the separation measure of both outputs above
                       RHO_ON / 256, and cleared when either falls below RHO_OFF / 256
SING_CFG.FRAC          singularity threshold, FRAC / 256 of the product of the row powers
SING_CFG.COUNT         blocks below it before the Y row is re-initialized
TAP_A to TAP_D         taps a, b, c and d for a commit into FROZEN
=====================  ===========================================================================

``STATUS`` is formed from the units in the cycle of the read:

=======  ==============  ==================================================================
bits     name            meaning
=======  ==============  ==================================================================
[2:0]    STATE           sequencer state, see Operation
3        T_LOCKED        timing lock flag
4        CONVERGED       polarization convergence flag
5        GATE_OPEN       the output gate is open
6        LEVEL_SETTLED   the input level has settled
7        FADE            fade flag of the level unit
8        COMMIT_BUSY     a commit is in flight
[10:9]   MODE            the active polarization mode, 3 shown as 2
11       GEAR_TRK        the timing loop uses the tracking gains
12       RUNNING         the input stream runs
13       STALE           the last run of missing beats passed HOLD_CFG.LIMIT
=======  ==============  ==================================================================

Counters
--------

The counters are 32 bits and stop at 0xFFFFFFFF. At each edge a counter adds the events of
the cycle before it, and a clip or saturation counter can add more than one. A clip counter
adds the clipped codes of one delivered beat (up to 2N), and a saturation counter the
saturated I and Q components of one valid output slot (up to 2N), touched slots included.
``CMD.CNT_CLEAR`` clears every counter. A read returns the value of its cycle.

Interrupts
----------

Each ``INT_STATUS`` bit is set by its event and stays set until firmware writes 1 to it.
``irq`` is high while any bit is set in both ``INT_STATUS`` and ``INT_ENABLE``. It is
formed without a register from the two, so it follows a W1C or an ``INT_ENABLE`` write in
the cycle after the completing edge.

The units flag their events with one-clock pulses, and the register block takes a pulse at
the edge that ends its cycle, so an event registered by its unit at edge x sets its bit and
increments its counter at edge x + 1. For example, a missing beat in cycle c raises
``ing_missing`` at edge c + 1, and ``INT_STATUS.MISSING`` and ``CNT_MISSING`` change at
edge c + 2.

===  ============  ===========  ============================================================
bit  name          counter      event
===  ============  ===========  ============================================================
0    LOCK_GAINED                timing lock gained
1    LOCK_LOST     LOCK_LOSS    timing lock lost
2    FADE_START    FADE         HOLDOVER entered
3    FADE_END                   HOLDOVER left because the fade ended
4    MISSING       MISSING      a missing ADC beat
5    SINGULAR      SINGULAR     the Y row was re-initialized in DUAL
6    CONVERGED                  the convergence flag rose
7    COMMIT_DONE                the commit ended, at edge e + 8
8    HOLD_LIMIT                 a holdover or run of missing beats passed HOLD_CFG.LIMIT
===  ============  ===========  ============================================================

Snapshots and observation
-------------------------

``CMD.SNAPSHOT`` copies the four live taps, the phase code and the frequency integrator
into ``SNAP_TAP_A`` to ``SNAP_TAP_D``, ``SNAP_CODE`` and ``SNAP_NU``, all from the same
cycle, the one that ends with the completing edge. The copies hold until the next
SNAPSHOT. ``OBS_LEVEL``, ``OBS_DC`` and ``OBS_CODE`` show the live values in the cycle of
the read. SNAP_NU / 2^28 is the drift in code steps per block, and divided by 256 N it is
the symbol-rate offset, so at N = 32 a SNAP_NU of 0x0D1B7176 (0.8192 steps per block) is
an offset of 100 ppm.

Requests that meet
------------------

=============================================================  =================================================
case                                                           outcome
=============================================================  =================================================
shadow, tap or CMD write while a commit is in flight           held by wait states until the commit ends
tap write while the shadow mode is SINGLE or DUAL              refused with ``pslverr``, no effect
MODE = FROZEN, tap writes and COMMIT                           the commit applies the mode and the written taps
COMMIT into FROZEN in the clock of a Y-row re-initialization   the taps load from TAP_A to TAP_D, no
                                                               re-initialization, SINGULAR not raised
COMMIT leaving DUAL in the clock of a Y-row re-initialization  the new mode acts, no re-initialization
a missing beat in block B of a commit                          the commit is carried out, and the fields apply
                                                               from block B on
ENABLE cleared with a commit in flight                         the commit completes, the front end goes to IDLE
ENABLE cleared with REACQUIRE, fade or lock loss in one block  ENABLE wins, the state is IDLE
REACQUIRE with a fade or lock loss in one block                T_ACQ entered once; with the fade still on,
                                                               HOLDOVER at the next valid block
fade start and lock loss in one block                          HOLDOVER, the unlock count is kept
W1C of an INT_STATUS bit in the cycle its event recurs         the bit stays set
counter read in the cycle it increments                        the old value is read, the increment is kept
CNT_CLEAR in the cycle a counter increments                    the counter reads 0 afterwards
SNAPSHOT in the cycle the taps or the code change              the values from before the change, all from
                                                               one cycle
=============================================================  =================================================
