Timing
======

The block runs on one 96 MHz clock (10.42 ns) and is synthesized for IHP SG13G2 at the
slow corner (1.08 V, 125 C) with ``make synth``. The constraints are in ``syn/lcr.sdc``:
30 % of the period outside the block on every data port, a minimum delay of 0.2 ns, and
false paths from the reset and the PPS input, which both enter through synchronizers.

Result
------

``make synth`` on the full design (32 lanes) gives the following figures. The slack is
the synthesis tool's estimate after its own repair, with wires, a clock tree and port
buffers estimated. Layout has not been run (see the known issues in the README).

==========================  ============================
figure                      value
==========================  ============================
cells                       333,496
registers                   12,922
area                        3.69 mm^2
setup slack, slow corner    +0.08 ns
latest path                 lcr_fll edge 6 pair product to the edge-7 block sum
==========================  ============================

The endpoints with the least slack before repair show where the long paths are. These
figures are taken with ideal clocks and fan-out wires only, so they read lower than the
repaired estimate, and their order is what matters.

=====================================================  ===========================
endpoint                                               start
=====================================================  ===========================
``u_fll.fll_handoff_step``                             FLL commit marker at edge 7
``u_fll.fll_sum_s7``                                   FLL pair products at edge 6
``u_pll.g_lane[*].u_det.pll_eps_s6``                   rotated samples at edge 5
=====================================================  ===========================

How it was closed
-----------------

The first full synthesis missed the clock by 0.89 ns on the path from the rotator's
output register into the tanh detector of lcr_pll. We removed the negation of I ahead of
the tanh table: the table address is now the sign-folded value of ``I >>> 2``, and the
case that needs one more step comes from a second column of the same table
(``value_next``). That brought the miss down to 0.50 ns. The rest was wire load, because
every rotated sample feeds the detector, the decisions and the FLL of its lane, so
synthesis now copies registers whose fan-out passes 6. With that the clock is met. The
delay-compensation recurrence of lcr_pll (edge 8) closes with about 0.15 ns to spare in
the unit alone and is no longer among the worst paths of the whole design.

Each unit was also synthesized alone at 96 MHz by its designer. In that setting the
input ports carry 30 % of the period as input delay, which is pessimistic for inputs
that come from registers of other units, and lcr_nco_rot missed by 0.43 ns there. Inside
the block those inputs come straight from registers.

The FLL
-------

The FLL carries no latency requirement, so we moved work between its clocks without
changing any signal that leaves it. Edge 7 no longer holds a 32-lane tree. It holds the
sums of the three squares over groups of eight lanes, and edge 8 adds the groups into
the window together with the differences that form ZRb, ZIb and ZMb. The solver takes
``|ZR|`` and ``|ZI|`` once, in the first clock after the window closes, and both the
normalising shift and the coherence gate start from those registers. The last two
CORDIC steps share a clock, because the last one needs only the sign of y, and the
clock that this frees prepares the gate, the threshold compare and the step for the
update. The update itself stays at w + 20.

The settings are held in ``lcr_commit_reg`` copies that load as the marker leaves edge
6, one clock before the marker's own s7 clock. The update then reads its settings from
registers, and the preparing clock reads the values that the update clock will see.
This relies on the CSR holding every shadow register while a commit is in flight, and
the unit testbench commits new settings during solves and on update edges to check it.

Each lane now keeps -Re u and Im u in 12 bits, which holds them exactly (Re u lies
within -1984..2048, so its negation fits, and Im u within -2016..2016), and the three
squares take 12-bit operands in place of 13-bit ones.

We measured lcr_fll synthesized alone at 32 lanes with ``syn/lcr.sdc`` and the register
copies of ``make synth``:

==========================================  ===========  ===========
figure                                      before       after
==========================================  ===========  ===========
cells                                       71,148       64,073
registers                                   5,290        5,252
area                                        0.918 mm^2   0.847 mm^2
setup slack                                 +0.24 ns     +0.21 ns
setup slack, closing at 90 % of the period  +1.08 ns     +1.24 ns
setup slack, closing at 80 % of the period  +1.74 ns     +2.22 ns
==========================================  ===========  ===========

Note that synthesis spends every path's spare time on area until the path just meets
the clock, so a unit synthesized for 10.42 ns shows about 0.2 ns of slack whatever its
depth (a 40-bit adder between two registers ends 0.02 ns inside the clock, a 24-bit one
2.5 ns inside). The margin of the structure shows only when synthesis is asked to close
at a shorter period. At 80 % of the period the old FLL stopped short at the 32-lane
tree, while the new one met that period. Most of the registers are copies of the pair
registers, whose bits each feed a square.

In the full design (``make synth``) the change took the block from 333,496 to 327,977
cells and from 3.69 to 3.64 mm^2, with the clock met by +0.03 ns. The latest path after
repair is then in lcr_pll (delta to the integrator step), and the FLL's magnitude
registers head the list of endpoints before repair, as a 40-bit negation that synthesis
built small.
