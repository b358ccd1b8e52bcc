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
synthesis now copies registers whose fan-out passes 6. With that the clock is met.

The loop recurrence
-------------------

The filter step at edge 8 feeds the next step through delta, so the loop filter must
close in one clock. The gains are multiplied into HP and HI at edge 7, so edge 8 holds
one product of the newest step. We also keep the Booth recoding of that product off the
path. The part of D without the newest step is recoded into radix-4 digits at edge 7,
and the newest step is recoded from ``delta_next`` into digit registers that load with
delta, so both enter the filter sums as rows picked by registers. TP and TI are each one
61-bit adder tree of these rows, the gain product and the rounding bit, and the exponent
shift comes after the sum. Shifting HP and HI at edge 7 instead makes the trees 92 bits
wide, and with synthesis choosing the recoding itself that version closed the
recurrence about 0.4 ns later and took 12,000 more cells than the shift after the sum.

Synthesis spends area on a path only until it meets the clock, so at 10.42 ns every long
path reads a slack near zero. We therefore measured the margin of lcr_pll, synthesized
alone at 32 lanes with the register copies of ``make synth``, by lowering the clock
period and keeping the input delay at 3.13 ns:

=================================================  =========  ==============
paths                                              period     worst slack
=================================================  =========  ==============
delta and its digit registers to delta, digits,    8.92 ns    +0.22 ns
dv and nu (the others cut as false paths)
every other path except the lane detectors         9.42 ns    +0.13 ns
=================================================  =========  ==============

The recurrence thus has about 1.7 ns to spare at 96 MHz and the rest of lcr_pll more
than 1.1 ns. At 10.42 ns the unit takes 71,600 cells.

Each unit was also synthesized alone at 96 MHz by its designer. In that setting the
input ports carry 30 % of the period as input delay, which is pessimistic for inputs
that come from registers of other units, and lcr_nco_rot missed by 0.43 ns there. Inside
the block those inputs come straight from registers.
