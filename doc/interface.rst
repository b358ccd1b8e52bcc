Interface
=========

looper-CR has one clock, one asynchronous active-low reset, a 512-bit input stream, a
two-beat-wide output stream, an APB4 register port, a PPS input and an interrupt. This
document is what a user of the block sees at its ports and registers. The arithmetic
behind the output values is in ``architecture.rst``.

Ports
-----

N is the ``LANES`` parameter of ``lcr_top`` (32 by default, a multiple of 8).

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
low half set for one. A transfer takes every presented beat. Unused bits of a half that
holds no beat are 0.

Latency is 8 clocks for every beat while ``m_axis_tready`` is high: a beat on
``s_axis`` in cycle c is first presented in cycle c + 8. After a stall of s cycles the
buffer drains two beats per transfer and latency is back to 8 within s cycles. When a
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

In the first cycle after reset an APB access completes normally, and an input beat is
ignored because ENABLE resets to 0.

APB
---

The port follows APB4. Reads complete without wait states. Writes complete without wait
states except a write to a shadow register or to ``CMD`` while a commit is in flight
(``STATUS.COMMIT_BUSY``), which is held with ``pready`` low until the commit completes.
A register changes on the clock edge that completes the write. A read returns the
register value in the access cycle.

``pslverr`` is raised for an access to an unmapped address and for a write to a
read-only register, with no other effect. ``pstrb`` selects the bytes written. In
``CMD`` and ``INT_STATUS`` a bit in an unselected byte is taken as 0. ``pprot`` is
ignored.

Commit
------

A write of 1 to ``CMD.COMMIT`` completing at edge e marks the slot formed at edge e + 1
(block B). Every shadow register is applied from block B on, in every unit. The commit
is in flight from edge e to edge e + 8. ``STATUS.COMMIT_BUSY`` is set for that time and
``INT_STATUS.COMMIT_DONE`` is raised at edge e + 8. A commit is carried out whether or
not the stream runs, because the marker moves with every slot.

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
0x038       GEAR_DWELL             RW      S     0x00000400    [15:0] locked slots before TRACK
0x03C       ACQ_TIMEOUT            RW      S     0             [23:0] slots, 0 disables
0x040       UNLOCK_N               RW      S     0x00000100    [15:0] unlocked slots before reacquiring
0x044       AGC_TARGET             RW      S     0x00000440    [11:0] log2 block power, 6 fraction bits
0x048       AGC_LOOP               RW      S     0x00400A62    [3:0] MU_ACQ, [7:4] MU_TRK, [15:8] TOL, [31:16] SETTLE_N
0x04C       LOCK_CFG               RW      S     0x00408068    [3:0] LOCK_SH, [7:4] SLIP_SH, [15:8] LOCK_ON, [23:16] LOCK_OFF
0x050       DECIDE_CFG             RW      S     0x00000080    [7:0] SOFT_SCALE, [11:8] ERASE_THR
0x0C0       CNT_MISSING            RO            0             missing input beats
0x0C4       CNT_DROPPED            RO            0             dropped output beats
0x0C8       CNT_SLIP_POS           RO            0             positive slips
0x0CC       CNT_SLIP_NEG           RO            0             negative slips
0x0D0       CNT_LOCK_LOSS          RO            0             lock losses
0x0E0       BLK_LO                 RO            0             block counter [31:0]
0x0E4       BLK_HI                 RO            0             block counter [47:32] snapshot
0x0E8       PPS_LO                 RO            0             PPS capture [31:0]
0x0EC       PPS_HI                 RO            0             PPS capture [47:32] snapshot
0x100       OBS_FREQ               RO            0             NCO frequency, cycles per symbol, LSB 2^-32
0x104       OBS_NU                 RO            0             integrator [47:16]
0x110       OBS_GAIN               RO            0             [15:0] AGC gain G
0x114       OBS_PHASE              RO            0             NCO phase, cycles, LSB 2^-32
==========  =====================  ======  ====  ============  ==========================

The FLL, Doppler queue and fade registers (0x054 to 0x068, 0x080 to 0x08C, 0x0D4, 0x0D8,
0x108 and 0x10C) are reserved for the units that use them and answer as unmapped until
those units are present.

``LOOP_CFG.GEAR`` is 0 for the automatic gear, 1 to force the acquisition gains and 2 to
force the tracking gains.

CMD bits, each acting when written with 1:

===  ==========  ===========================================================
bit  name        action
===  ==========  ===========================================================
0    COMMIT      apply the shadow registers from the next block on
1    REACQUIRE   send the loop back to acquisition, frequency kept
4    OVF_CLEAR   clear STATUS.OVERFLOW
6    CNT_CLEAR   clear every event counter
===  ==========  ===========================================================

STATUS fields:

=======  ==============  ================================================
bits     name            meaning
=======  ==============  ================================================
[2:0]    STATE           sequencer state (0 IDLE, 1 AGC, 2 FLL, 3 PLL_ACQ, 4 TRACK, 5 HOLDOVER)
3        LOCKED          lock flag
4        GEAR_TRK        tracking gains in use
5        AGC_SETTLED     AGC settled flag
6        COMMIT_BUSY     a commit is in flight
7        RUNNING         the input stream runs
8        OVERFLOW        sticky output-buffer overflow
=======  ==============  ================================================

INT_STATUS and INT_ENABLE bits: 0 LOCK_GAINED, 1 LOCK_LOST, 4 MISSING, 5 OVERFLOW,
7 PPS, 8 COMMIT_DONE, 9 SLIP. Bits 2, 3 and 6 (fade start, fade end and Doppler queue
events) are reserved for the units that raise them. An event sets its bit at the edge
where it occurs. ``irq`` is high while any bit is set in both INT_STATUS and INT_ENABLE.

Counters
--------

The event counters are 32 bits and stop at 0xFFFFFFFF. ``CMD.CNT_CLEAR`` clears every
counter.

48-bit values
-------------

The block counter and the PPS capture are read low half first. A read of ``BLK_LO``
returns bits [31:0] and copies bits [47:32] of the same value into the snapshot that
``BLK_HI`` returns, so the two reads form one value. ``PPS_LO`` and ``PPS_HI`` work the
same way.

The block counter starts at 0 in the first cycle after reset and counts every clock. The
block index of a beat is the counter value in the cycle when the beat is on ``s_axis``.

PPS
---

``pps`` passes a two-flop synchronizer. When PPS rises, the capture register takes the
block counter value of the cycle two clocks after the first cycle in which ``pps`` is
high at a clock edge, and ``INT_STATUS.PPS`` is raised. A capture is taken only on a
rising edge.

Requests that meet
------------------

==========================================================  ============================================
case                                                        outcome
==========================================================  ============================================
shadow write or COMMIT while a commit is in flight          held by wait states until the commit ends
W1C of an INT_STATUS bit in the cycle its event recurs      the bit stays set
counter read in the cycle it increments                     the read returns the old value, the increment is kept
CNT_CLEAR in the cycle a counter increments                 the counter reads 0 afterwards
ENABLE cleared with a commit in flight                      the commit completes, the loop goes to IDLE
OVF_CLEAR in the cycle of a new overflow                    the flag stays set
REACQUIRE and ENABLE cleared in one block                   ENABLE wins, the state is IDLE
==========================================================  ============================================
