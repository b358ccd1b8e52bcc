Interface
=========

looper-CR has one clock, one asynchronous active-low reset, a 512-bit input stream, a
two-beat-wide output stream, an APB4 register port, a PPS input and an interrupt. This
document is what a user of the block sees at its ports and registers in release 1.0.
The arithmetic behind the output values is in ``architecture.rst``.

Ports
-----

N is the ``LANES`` parameter of ``lcr_top``: 32 by default, or 8 or 16. The block sums and
window lengths assume a power of two, and the lock-detector accumulators are sized for at
most 32 lanes.

===================  ======  ===========  ==============================================
port                 dir     width        description
===================  ======  ===========  ==============================================
clk                  in      1            96 MHz clock
rst_n                in      1            asynchronous reset, active low
s_axis_tvalid        in      1            input beat present
s_axis_tdata         in      16N          N lanes of 8-bit I and Q
m_axis_tvalid        out     1            output beats present
m_axis_tready        in      1            sink accepts the presented beats
m_axis_tdata         out     10N          two output beats, the older one low
m_axis_tkeep         out     10N/8        byte enables, upper half set for a second beat
m_axis_tuser         out     2(N+8)       erasures and status of each beat
psel                 in      1            APB select
penable              in      1            APB enable
pwrite               in      1            APB write
paddr                in      12           APB byte address
pwdata               in      32           APB write data
pstrb                in      4            APB write strobes
pprot                in      3            APB protection, ignored
prdata               out     32           APB read data
pready               out     1            APB ready
pslverr              out     1            APB error
pps                  in      1            pulse per second, asynchronous
irq                  out     1            interrupt, active high level
===================  ======  ===========  ==============================================

Input stream
------------

The input is AXI4-Stream without TREADY, so a beat is taken in every cycle in which
``s_axis_tvalid`` is high. Lane k occupies ``s_axis_tdata[16k+15:16k]`` with I in the
low byte and Q in the high byte, both two's complement. Lane 0 is the earliest symbol of
the beat.

The stream starts with the first beat that arrives while ``CTRL.ENABLE`` is set. From
then on, every cycle without ``s_axis_tvalid`` is a missing beat: it is counted in
``CNT_MISSING``, raises ``INT_STATUS.MISSING``, flags the next beat that arrives and
sends the loop back to acquisition. Clearing ENABLE stops the stream, and beats are
ignored until ENABLE is set again.

Output stream
-------------

Each output beat carries the N decoded bits and N soft values of one input beat. A beat
is ``5N`` bits of ``m_axis_tdata`` and ``N + 8`` bits of ``m_axis_tuser``.

==================  =====================  ===============================================
field               bits within the beat   meaning
==================  =====================  ===============================================
bit                 tdata[k]               decoded bit of lane k
soft                tdata[N+4k+3:N+4k]     reliability of that bit, 0 to 15
erased              tuser[k]               lane k's bit is erased (its soft value is 0)
locked              tuser[N+0]             lock flag when the beat was decoded
holdover            tuser[N+1]             the beat was decoded in holdover
slip                tuser[N+2]             a cycle slip was detected before this beat
slip_negative       tuser[N+3]             direction of that slip
gap_in              tuser[N+4]             an input beat was missing before this beat
gap_out             tuser[N+5]             an output beat was dropped before this beat
first               tuser[N+6]             first beat after the stream started
(reserved)          tuser[N+7]             0
==================  =====================  ===============================================

The older beat is in the low half of ``m_axis_tdata`` and ``m_axis_tuser``. The output
buffer holds up to eight beats. The port presents one beat while the buffer holds one and
two while it holds two or more, with ``m_axis_tkeep`` all ones for two beats and only its
low half set for one. A transfer takes every presented beat. While the port is stalled
the presented beats do not change, so a stall that began with one beat presented keeps
presenting that one beat until the transfer, even when more beats arrive meanwhile.
Unused bits of a half that holds no beat are 0, and ``m_axis_tkeep`` is 0 while
``m_axis_tvalid`` is low.

Latency is 8 clocks for every beat while ``m_axis_tready`` is high: a beat on
``s_axis`` in cycle c is first presented in cycle c + 8. After a stall of s cycles the
buffer drains two beats per transfer and latency is back to 8 within s + 1 cycles (the
extra cycle is the single beat that was on show when the stall began). When a
beat arrives at a full buffer that is not drained in that cycle, the new beat is dropped,
``STATUS.OVERFLOW`` is set until ``CMD.OVF_CLEAR``, ``CNT_DROPPED`` counts it,
``INT_STATUS.OVERFLOW`` is raised and the next beat written carries ``gap_out``. No beat is
lost or repeated otherwise.

Reset
-----

``rst_n`` resets the whole block at once and asynchronously. Its release is synchronized
inside the block, so the logic leaves reset on the second rising edge of ``clk`` after
``rst_n`` rises. While in reset, ``pready`` and ``m_axis_tvalid`` are low, input beats
are ignored and ``irq`` is low. Every register returns to the reset value of the table
below, the output buffer is emptied and the block counter restarts from 0. A reset in
mid-traffic loses the beats in flight and the configuration, so firmware reprograms the
block afterwards.

``pready`` comes from a register, so it is also low in the first cycle after reset. An
APB access whose setup phase falls in that cycle completes normally, without wait states.
An input beat in that cycle is ignored because ENABLE resets to 0.

APB
---

The port follows APB4. Reads complete without wait states. Writes complete without wait
states except a write to a shadow register or to ``CMD`` while a commit is in flight
(``STATUS.COMMIT_BUSY``), which is held with ``pready`` low until the commit completes.
A register changes on the clock edge that completes the write. A read returns the
register value in the access cycle, and ``prdata`` is 0 outside the access phase of a
read. In an access phase that does not complete (wait states, or while in reset)
``prdata`` is not specified. Every write to ``CMD`` is held while a commit is in flight, also one that does not
set COMMIT. A held write completes at the first edge after ``COMMIT_BUSY`` has cleared,
which is edge e + 9 at the earliest for a commit written at edge e.

Registers are decoded from ``paddr[11:2]``, and ``paddr[1:0]`` is ignored, so an
unaligned address reaches the register of its word.

``pslverr`` is raised for an access to an unmapped address and for a write to a
read-only register, with no other effect. It is high only in the cycle that completes
such an access, and an unmapped read returns 0. ``pstrb`` selects the bytes written. In
``CMD`` and ``INT_STATUS`` a bit in an unselected byte is taken as 0. ``pprot`` is
ignored.

Commit
------

A write of 1 to ``CMD.COMMIT`` completing at edge e marks the slot formed at edge e + 1
(block B). Every shadow register is applied from block B on, in every unit. The commit
is in flight from edge e to edge e + 8. ``STATUS.COMMIT_BUSY`` is set for that time and
``INT_STATUS.COMMIT_DONE`` is raised at edge e + 8. A commit is carried out whether or
not the stream runs, because the marker moves with every slot.

The command pulses reach the units one clock after the write. For a ``CMD`` write
completing at edge e:

=============  ==================================================================
bit            effect
=============  ==================================================================
COMMIT         ``csr_commit_req`` is high in the cycle after e, COMMIT_BUSY is set at e
REACQUIRE      ``csr_reacquire`` is high in the cycle after e, the sequencer acts at e + 1
OVF_CLEAR      ``csr_ovf_clear`` is high in the cycle after e, the flag clears at e + 1
DQ_PUSH        ``csr_dq_push`` is high in the cycle after e, the segment enters at e + 1
DQ_FLUSH       ``csr_dq_flush`` is high in the cycle after e, the queue empties at e + 1
ERR_CLEAR      STATUS.DQ_ERROR is 0 from edge e on
CNT_CLEAR      every counter is 0 from edge e on
=============  ==================================================================

Registers
---------

Every register is 32 bits wide. Bits not listed read 0 and ignore writes. Access types:
RW read and write, RO read only, WO write only (reads 0), W1C write 1 to clear. Shadow
registers (S) are applied by COMMIT, the others act at once.

==========  =====================  ======  ====  ============  ==========================
address     register               access  S     reset         fields
==========  =====================  ======  ====  ============  ==========================
0x000       ID                     RO            0x4C435201    identification
0x004       CTRL                   RW            0             [0] ENABLE
0x008       CMD                    WO            0             see below
0x00C       STATUS                 RO            0             see below
0x010       INT_STATUS             W1C           0             event bits, see below
0x014       INT_ENABLE             RW            0             one enable per event bit
0x020       LOOP_CFG               RW      S     0             [0] DET_LINEAR, [1] FLL_DISABLE, [3:2] GEAR
0x024       KP_ACQ                 RW      S     0x000E0A0A    [11:0] MANT, [20:16] EXP
0x028       KI_ACQ                 RW      S     0x00140DB5    [11:0] MANT, [20:16] EXP
0x02C       KP_TRK                 RW      S     0x000D0A0A    [11:0] MANT, [20:16] EXP
0x030       KI_TRK                 RW      S     0x00120DB5    [11:0] MANT, [20:16] EXP
0x034       COMP                   RW      S     0x00000099    [9:0] COMP_M
0x038       GEAR_DWELL             RW      S     0x00000400    [15:0] locked slots before TRACK, 0 acts as 1
0x03C       ACQ_TIMEOUT            RW      S     0             [23:0] slots, 0 disables
0x040       UNLOCK_N               RW      S     0x00000100    [15:0] unlocked slots before reacquiring, 0 acts as 1
0x044       AGC_TARGET             RW      S     0x00000440    [11:0] log2 block power, 6 fraction bits
0x048       AGC_LOOP               RW      S     0x00403062    [3:0] MU_ACQ, [7:4] MU_TRK, [15:8] TOL, [31:16] SETTLE_N
0x04C       LOCK_CFG               RW      S     0x00408038    [3:0] LOCK_SH, [7:4] SLIP_SH, [15:8] LOCK_ON, [23:16] LOCK_OFF
0x050       DECIDE_CFG             RW      S     0x00000080    [7:0] SOFT_SCALE, [11:8] ERASE_THR
0x054       FADE_CFG               RW      S     0x00F31555    [7:0] DEPTH, [15:8] HYST, [19:16] AVG_SH, [23:20] REF_SH
0x058       FADE_EXIT              RW      S     0x01000010    [15:0] EXIT_N, [31:16] GRACE
0x05C       HOLD_CFG               RW      S     0x00100000    [23:0] HOLD_LIMIT, slots
0x060       FLL_CFG                RW      S     0x004021EC    [3:0] WIN_FIRST, [7:4] WIN, [11:8] GAIN_SH, [15:12] HANDOFF_N, [23:16] GATE
0x064       FLL_THRESH             RW      S     0x00155555    hand-off threshold, cycles per symbol, LSB 2^-32
0x068       FREQ_CLAMP             RW      S     0x21555555    limit of f_fll + nu, cycles per symbol, LSB 2^-32
0x080       DQ_START_LO            RW            0             staged start block [31:0]
0x084       DQ_START_HI            RW            0             [15:0] staged start block [47:32]
0x088       DQ_FREQ                RW            0             staged frequency, cycles per symbol, LSB 2^-32
0x08C       DQ_RATE                RW            0             staged rate, signed, cycles per symbol per block, LSB 2^-52
0x0C0       CNT_MISSING            RO            0             missing input beats
0x0C4       CNT_DROPPED            RO            0             dropped output beats
0x0C8       CNT_SLIP_POS           RO            0             positive slips
0x0CC       CNT_SLIP_NEG           RO            0             negative slips
0x0D0       CNT_LOCK_LOSS          RO            0             lock losses
0x0D4       CNT_FADE               RO            0             fades started
0x0D8       CNT_LATE               RO            0             segments applied late
0x0E0       BLK_LO                 RO            0             block counter [31:0]
0x0E4       BLK_HI                 RO            0             block counter [47:32] snapshot
0x0E8       PPS_LO                 RO            0             PPS capture [31:0]
0x0EC       PPS_HI                 RO            0             PPS capture [47:32] snapshot
0x100       OBS_FREQ               RO            0             NCO frequency, cycles per symbol, LSB 2^-32
0x104       OBS_NU                 RO            0             integrator [47:16]
0x108       OBS_FFLL               RO            0             FLL frequency f_fll, LSB 2^-32
0x10C       OBS_FEPH               RO            0             ephemeris frequency f_eph, LSB 2^-32
0x110       OBS_GAIN               RO            0             [15:0] AGC gain G
0x114       OBS_PHASE              RO            0             NCO phase, cycles, LSB 2^-32
==========  =====================  ======  ====  ============  ==========================

ID is the same in every build and release. The block has no release register, and
``sw/lcr_regs.h`` names the release whose map it holds (``LCR_RELEASE_MAJOR`` and
``LCR_RELEASE_MINOR``).

The reset value of AGC_TARGET is ``64 (12 + log2 N)``, unit power per symbol for the
build's lane count, which is the 0x440 of the table for N = 32 and 0x3C0 for N = 8.
The reset SLIP_SH of LOCK_CFG is ``3 + log2 (32 / N)``, so that the slip average spans
about 256 symbols in every build. That gives the 0x00408038 of the table for N = 32,
0x00408048 for N = 16 and 0x00408058 for N = 8. A shorter average at 8 lanes would let
the noise of 8 lanes at -5 dB arm and count slips that did not happen. Every other reset
value is the same for every N.

LOCK_ON and LOCK_OFF are fractions of 256 of the lock statistic ``LA / LB``, which
settles near ``cos(2 phi) rho / (1 + rho)`` in lock, because the AGC sets the total power
of signal and noise to one (rho is Es/N0). The reset thresholds (0.5 and 0.25) gain lock
from about +1 dB up and hold it down to about -3 dB. For lower Es/N0 firmware programs
them for the operating point, and the tests use 0.6 and 0.3 of ``rho / (1 + rho)``.
The phasenoise test takes them of 0.75 of that value, because laser phase noise lowers the
lock statistic by about that factor (LOCK_ON 28 and LOCK_OFF 14 at -5 dB).
After every entry to PLL_ACQ the detectors are cleared one clock later, and the lock
flag can rise no earlier than at the update after the 2^LOCK_SH-th one since the clear.
The sequencer sees it one valid slot after that, so lock is seen no earlier than the
(2^LOCK_SH + 3)-th valid slot in PLL_ACQ (259 at reset). A nonzero ACQ_TIMEOUT must
exceed that by the pull-in time of the gear, and a commit that raises LOCK_SH needs a
larger ACQ_TIMEOUT with it. At 32 lanes LOCK_SH 13 or more alone takes acquisition past
2^18 symbols.

Every address that is not in the table is unmapped. DEPTH and HYST are in the units of
AGC_TARGET (log2 power with 6 fraction bits), so 6 dB is 128 and 1 dB is 21. The FLL
windows are 2^WIN symbols, 8 to 14.

``LOOP_CFG.GEAR`` is 0 for the automatic gear, 1 to force the acquisition gains and 2 to
force the tracking gains, and 3 acts as 0.

CMD bits, each acting when written with 1:

===  ==========  ===========================================================
bit  name        action
===  ==========  ===========================================================
0    COMMIT      apply the shadow registers from the next block on
1    REACQUIRE   send the loop back to acquisition, frequency kept
2    DQ_PUSH     push the staged segment into the Doppler queue
3    DQ_FLUSH    empty the Doppler queue
4    OVF_CLEAR   clear STATUS.OVERFLOW
5    ERR_CLEAR   clear STATUS.DQ_ERROR
6    CNT_CLEAR   clear every event counter
===  ==========  ===========================================================

STATUS fields:

=======  ==============  ================================================
bits     name            meaning
=======  ==============  ================================================
[2:0]    STATE           sequencer state (0 IDLE, 1 AGC, 2 FLL, 3 PLL_ACQ, 4 TRACK, 5 HOLDOVER)
3        LOCKED          lock flag
4        GEAR_TRK        the last sequencer step used the tracking gains
5        AGC_SETTLED     AGC settled flag
6        COMMIT_BUSY     a commit is in flight
7        RUNNING         the input stream runs
8        OVERFLOW        sticky output-buffer overflow
9        HOLDOVER        the loop is in holdover
10       FADE            fade flag
11       STALE           the held frequency outlasted the holdover limit
12       DQ_FULL         the Doppler queue holds eight segments
13       DQ_EMPTY        the Doppler queue is empty
[17:14]  DQ_COUNT        segments in the Doppler queue
18       DQ_ERROR        sticky: a push was refused
=======  ==============  ================================================

GEAR_TRK shows the gains of the last sequencer step, valid slot or not, in every state.
It is 1 for GEAR 2, and for GEAR 0 or 3 when the state before that step was TRACK. So it
reads 1 in FLL with GEAR 2, and with the automatic gear 0 in HOLDOVER except in the
first clock after a fade in TRACK.

INT_STATUS and INT_ENABLE bits: 0 LOCK_GAINED, 1 LOCK_LOST, 2 FADE_START, 3 FADE_END,
4 MISSING, 5 OVERFLOW, 6 DQ_EVENT, 7 PPS, 8 COMMIT_DONE, 9 SLIP.
``irq`` is high while any bit is set in both INT_STATUS and INT_ENABLE. It is formed
without a register from the two, so it follows a W1C or an INT_ENABLE write in the cycle
after the completing edge.

The units flag their events with one-clock registers (the unit-boundary signals of
``architecture.rst``). The CSR takes such a signal at the edge that ends the cycle in
which it is high, so an event registered by its unit at edge x sets its INT_STATUS bit
and increments its counter at edge x + 1. For example, a missing beat on ``s_axis`` in
cycle c raises ``ing_missing`` at edge c + 1, and ``INT_STATUS.MISSING`` and
``CNT_MISSING`` change at edge c + 2. COMMIT_DONE is set by the CSR itself at edge e + 8.

=============  ===============  ======================================
INT bit        counter          signal
=============  ===============  ======================================
LOCK_GAINED                     ``dec_lock_gained``
LOCK_LOST      CNT_LOCK_LOSS    ``dec_lock_lost``
MISSING        CNT_MISSING      ``ing_missing``
OVERFLOW       CNT_DROPPED      ``dec_drop``
PPS                             ``ing_pps_event``
SLIP           CNT_SLIP_POS     ``dec_slip`` with ``dec_slip_neg`` low
SLIP           CNT_SLIP_NEG     ``dec_slip`` with ``dec_slip_neg`` high
FADE_START     CNT_FADE         ``agc_fade_start``
FADE_END                        ``agc_fade_end``
DQ_EVENT       CNT_LATE         ``dop_late``
DQ_EVENT                        a refused push, at the edge that completes the write
=============  ===============  ======================================

Counters
--------

The event counters are 32 bits and stop at 0xFFFFFFFF. ``CMD.CNT_CLEAR`` clears every
counter.

Slip counts
-----------

A slip is counted once the averaged y^2 vector (SR, SI) has turned through the negative
real axis and come out into the right half-plane beyond it (``architecture.rst``, lock and
slip detectors). The count goes to CNT_SLIP_POS or CNT_SLIP_NEG, raises
``INT_STATUS.SLIP`` and marks the next valid beat with ``slip`` and, for a negative slip,
``slip_negative``. A positive slip is one in which the phase error grew through pi/2.
Because SR and SI average over about 2^SLIP_SH blocks, the count comes some blocks after
the carrier slipped. At the reset SLIP_SH of 3 with 32 lanes the delay in the runs below
was 12 blocks at the median and 6 to 30 blocks in all.

The estimator is meant to count every slip of the carrier once, with its direction, while
lock is held at Es/N0 from -5 dB up, at BLT 0.0005 and 0.001, with the reset SLIP_SH. A
slip of the carrier is a move of the loop to the other BPSK point, which the testbench
finds from the channel's phase against the NCO and which flips the pi ambiguity of the
decoded bits. The averages forget all but 2 % of their past in four time constants, so
counts are judged within a window of W = 4 * 2^SLIP_SH blocks. At reset that is 32
blocks with 32 lanes and 128 blocks with 8 lanes, 1024 symbols in both:

* a slip with no other slip within W blocks is counted exactly once, with its direction,
  within W blocks of it;
* slips closer together than W blocks may be counted as fewer, because the averaged vector
  sees them as one movement. A slip undone within W blocks may count as nothing, and two
  slips the same way may count as one;
* no slip is counted without a slip of the carrier within W blocks.

The ``phasenoise`` test checks exactly this, with laser phase noise in the channel to make
natural slips at -5 dB. Phase noise lowers the lock statistic to about
``E[cos 2 phi] rho / (1 + rho)``. In the runs below it averaged 0.18 at BLT 0.001 and
0.19 at BLT 0.0005, where runs without phase noise (``LINEWIDTH_HZ=0``) give 0.236 and
0.239, hence the lower lock thresholds of that test.

The ``variance`` test judges the block's counts by the same rule at every Es/N0, without
phase noise, where a correct block counts no slip at all. This is what the per-N reset
of SLIP_SH fixed. With SLIP_SH 3 at 8 lanes the average spans only 64 symbols, and
``make sim TEST=variance SEED=5 BLT=0.0005 ESN0_DB=-5 NSYM=1048576 LANES=8 SLIP_SH=3``
counts 2 positive and 2 negative slips with no slip of the carrier, so it fails. At the
reset SLIP_SH of 5 the same run (``lanes8_variance_5``) counts none and passes, and so
does ``variance_5`` at 32 lanes.

The counts meet the tolerance in 4 of the 10 runs (seeds 16, 17, 18 and 20). At BLT 0.0005
the block counted all 73 slips of the five seeds and made one false count. At BLT 0.001 it
matched 81 of 90 slips, missed 9 (7 of them with lock held over the whole window) and made
2 false counts. Both limits come from the averaging. At -5 dB one block's y^2 has a
signal-to-noise ratio near 0 dB, so the averaged vector needs about 2^SLIP_SH blocks to
stand clear of the noise, and a slip that passes faster than that leaves only a short
vector near the origin. The guard on arming (``-SR >= LB >>> 4``, about a quarter of the
signal part of SR at -5 dB) ignores crossings that close to the origin, because noise
alone decides their side and they would often be false counts. Such a fast slip is then
missed instead. A smaller guard would find more of these slips at the price of more false
counts. The misses all fall at BLT 0.001, where the wider loop lets slips pass faster.

Lock is still lost in 9 of the 10 runs, 5 times over the five seeds at BLT 0.001 and
19 times at BLT 0.0005. The lock statistic averages over 2^LOCK_SH blocks and falls close
to zero when the phase error dwells near pi/2, in a slip or in an excursion that turns
back. The lowest value of that average was 0.002 to 0.082 at BLT 0.001 and 0.015 to 0.029
at BLT 0.0005, against a LOCK_OFF of 0.055. The arm is kept when the lock flag drops, so a
slip already armed is still counted, but a slip that begins while the flag is low is not
armed, and the decoded bits are erased until lock returns.

The figures below are at -5 dB, over 2^24 symbols at BLT 0.001 and 2^25 at BLT 0.0005,
each from ``make sim TEST=phasenoise SEED=s BLT=b LINEWIDTH_HZ=l NSYM=n NOMODEL=1``.
Matched slips were counted as the tolerance asks, missed ones had no other slip within W
(the count in parentheses had the lock flag set from W blocks before the slip to W blocks
after it), merged ones had one (with any count near them), and false counts had no slip
of their direction within W.

======  =========  ====  ==============  ===============  =======  ======  ======  =====  ==========
BLT     linewidth  seed  slips (+ / -)   counted (+ / -)  matched  missed  merged  false  lock lost
======  =========  ====  ==============  ===============  =======  ======  ======  =====  ==========
0.001   129 kHz    1     6 / 10          6 / 9            15       1 (1)   0       0      0
0.001   129 kHz    2     7 / 17          6 / 16           21       3 (3)   0       1      2
0.001   129 kHz    3     7 / 2           7 / 1            7        2 (1)   0       1      1
0.001   129 kHz    4     7 / 8           7 / 7            14       1 (0)   0       0      1
0.001   129 kHz    5     18 / 8          17 / 7           24       2 (2)   0       0      1
0.0005  78 kHz     16    8 / 11          8 / 11           19       0       0       0      5
0.0005  78 kHz     17    8 / 9           8 / 9            17       0       0       0      4
0.0005  78 kHz     18    4 / 7           4 / 7            11       0       0       0      3
0.0005  78 kHz     19    13 / 5          14 / 5           18       0       0       1      5
0.0005  78 kHz     20    5 / 3           5 / 3            8        0       0       0      2
======  =========  ====  ==============  ===============  =======  ======  ======  =====  ==========

The two CI runs are seeds 1 and 16 of the table. They compare the RTL with the model every
clock, and they agree. At BLT 0.001
(``make sim TEST=phasenoise SEED=1 BLT=0.001 LINEWIDTH_HZ=129000 NSYM=16777216``) lock
was held and the run fails only on the one missed slip. At BLT 0.0005
(``make sim TEST=phasenoise SEED=16 BLT=0.0005 LINEWIDTH_HZ=78000 NSYM=33554432``) every
slip was counted, but the run fails on its five lock losses.

The decoded bits flip when the phase error passes pi/2, while the tracker places the slip
where it passes 3 pi/4. In a slow slip the two lie far apart (up to 91 blocks in the two
CI runs, 33 on average, and 149 for one slip of seed 3), so the decoded-bit check does not
use W. It looks for the flip from the pi/2 crossing to the tracked slip, with 8 blocks of
slack on each side because the testbench finds a flip from an average over 128 symbols
(4 blocks). The crossing is the first one since the phase error was last within pi/4 of
its old point. Lane 0 can dip back under pi/2 for a few blocks after the bits have turned,
as it did by 0.003 cycles in seed 1, and the last crossing alone would then come after the
flip. A slip with no flip in that span fails the run. Both CI runs find every slip in
their decoded bits.

48-bit values
-------------

The block counter and the PPS capture are read low half first. A read of ``BLK_LO``
returns bits [31:0] and copies bits [47:32] of the same value into the snapshot that
``BLK_HI`` returns, so the two reads form one value. The snapshot is loaded at the edge
that completes the ``BLK_LO`` read and holds until the next one. ``PPS_LO`` and
``PPS_HI`` work the same way, and both snapshots reset to 0.

The block counter starts at 0 in the first cycle after reset and counts every clock. The
block index of a beat is the counter value in the cycle when the beat is on ``s_axis``.

PPS
---

``pps`` passes a two-flop synchronizer. For ``pps`` first sampled high at edge x, the
capture register holds the block counter value of the cycle between edges x + 1 and
x + 2, loaded at edge x + 2, and ``INT_STATUS.PPS`` is set at edge x + 3. A capture is
taken only on a rising edge. A ``pps`` that is high when reset ends counts as a rising
edge, because the synchronizer leaves reset at 0.

Doppler segments
----------------

Firmware queues up to eight segments, each a start block, a frequency and a rate, in the
order of their start blocks. It writes DQ_START_LO, DQ_START_HI, DQ_FREQ and DQ_RATE and
then ``CMD.DQ_PUSH``. The segment at the head of the queue is applied in the block whose
index equals its start, and from that block on the NCO removes
``f_eph(n) = F + R (n - S)`` on top of the loop's own frequency. A head whose start has
already passed is applied at once from its start frequency, counted in ``CNT_LATE`` and
raises ``INT_STATUS.DQ_EVENT``. After the last segment the ramp goes on with the last
rate. Before the first segment f_eph is 0.

A push to a full queue is refused: the write completes with ``pslverr``, has no other
effect, sets ``STATUS.DQ_ERROR`` until ``CMD.ERR_CLEAR`` and raises
``INT_STATUS.DQ_EVENT``, both at the edge that completes the write. The queue counts as
full when ``STATUS.DQ_FULL`` reads 1 in the access cycle, so a head applied at the
completing edge does not make room for that push. ``CMD.DQ_FLUSH`` empties the queue and
leaves the active segment ramping. A write with both DQ_FLUSH and DQ_PUSH flushes first
and then pushes, so the flush does make room and such a write is never refused. Neither
the queue nor f_eph is affected by ENABLE, REACQUIRE or a commit.

Requests that meet
------------------

==========================================================  ============================================
case                                                        outcome
==========================================================  ============================================
shadow or CMD write while a commit is in flight             held by wait states until the commit ends
W1C of an INT_STATUS bit in the cycle its event recurs      the bit stays set
counter read in the cycle it increments                     the read returns the old value, the increment is kept
CNT_CLEAR in the cycle a counter increments                 the counter reads 0 afterwards
ENABLE cleared with a commit in flight                      the commit completes, the loop goes to IDLE
OVF_CLEAR in the cycle of a new overflow                    the flag stays set
REACQUIRE and ENABLE cleared in one block                   ENABLE wins, the state is IDLE
PUSH without FLUSH to a full queue                          refused with pslverr, DQ_ERROR and DQ_EVENT
FLUSH in the block where the head is applied                the head is applied, the rest is emptied
a segment start and a COMMIT's block B in one block         both act from that block on
a segment start and a gear shift in one block               both act, independently
FLL hand-off, fade, reacquire cause and ENABLE in one step  ENABLE, then reacquire, then fade; the hand-off waits
==========================================================  ============================================
