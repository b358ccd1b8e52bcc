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
buffers estimated. The layout figures of the 8-lane units are in the next section.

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

Layout
------

The whole block is over 100,000 cells at 8 lanes and over 330,000 at 32, too large for
one layout run, so ``make pnr`` lays out each unit of ``lcr_top`` on its own at
LANES = 8 (the size the testbench runs), from one flow configuration
(``syn/layout/config.mk``) and one SDC (``syn/layout/unit.sdc``). The critical structures
of the 32-lane block are all present in the 8-lane units, because the loop recurrence
through lcr_pll and lcr_nco_rot, the commit path and the output buffer do not get shorter
with fewer lanes. Only the lane trees lose a level or two.

Each unit is synthesized for layout without register copies and with every register of
the RTL kept, and the flow then takes it from floorplan to a routed netlist at the slow
(1.08 V, 125 C) and fast (1.32 V, -40 C) corners. The clock is the 10.42 ns of
``syn/lcr.sdc`` with its 0.25 ns uncertainty, which counts for hold as well. Repair aims
at 0.05 ns of setup slack, because the extraction after routing reads a little slower
than the estimates that repair works from, and at 0.2 ns of hold slack. Hold padding is
the larger cost. Every unit port and every short path between registers needs about
0.5 ns at the fast corner, which is more than the resizer's default limit of 20 % added
cells allows, so ``syn/layout/post_cts.tcl`` repeats the hold repair after the clock
tree without that limit.

Port budgets
~~~~~~~~~~~~

Signals between units are registers (the unit-boundary table of ``architecture.rst``),
so a unit port is constrained for what really sits on the other side of it. Every
inter-unit net gets 2.0 ns from the clock edge to the reader's pin, split as 1.5 ns from
the driver's clock pin to its output port (clock tree, clock to Q and an output buffer)
and 0.5 ns of wire across the block. The hold check of such a net is made once, at the
reader, which assumes the neighbouring register can change 0.1 ns after the edge.
Ports of the block itself keep the 30 % budget of ``syn/lcr.sdc``.

==========================  =========  =========  ===============================================
port class                  max delay  min delay  reason
==========================  =========  =========  ===============================================
input from another unit     2.0 ns     0.1 ns     register plus 0.5 ns of wire, fastest clock to Q
output to another unit      8.92 ns    0.0 ns     leaves 1.5 ns to the port, hold checked at reader
``pll_handoff_ack`` out     5.42 ns    0.0 ns     combinational in lcr_pll, 5.0 ns to the port
``pll_handoff_ack`` in      5.5 ns     0.1 ns     the same net at lcr_fll, after 0.5 ns of wire
block port, in and out      3.126 ns   0.2 ns     as ``syn/lcr.sdc``
==========================  =========  =========  ===============================================

The synchronized reset counts as an input from another unit, so recovery and removal
are timed. There are no timing exceptions in the unit SDC.

Results
~~~~~~~

``make -j4 pnr`` gave the figures below. Cells exclude fillers and decaps, so they
include the hold buffers, which are most of the growth over synthesis (lcr_ingress goes
from 814 cells to about 2,000). Every net is routed and the router reports no DRC
violation in any unit.

=============  ======  ============  ===========  ==========  ==========  ==========  ==========
unit           cells   area (um^2)   utilization  setup slow  hold slow   setup fast  hold fast
=============  ======  ============  ===========  ==========  ==========  ==========  ==========
lcr_ingress     2,022        32,322  63 %         +0.043 ns   +0.601 ns   +0.744 ns   +0.195 ns
lcr_agc        14,368       174,277  41 %         +0.049 ns   +0.708 ns   +0.743 ns   +0.183 ns
lcr_doppler     6,534       105,560  48 %         +0.110 ns   +0.740 ns   +0.758 ns   +0.182 ns
lcr_nco_rot    23,809       257,119  39 %         +0.150 ns   +0.697 ns   +0.770 ns   +0.172 ns
lcr_fll        22,465       248,921  38 %         +0.060 ns   +0.716 ns   +0.757 ns   +0.183 ns
lcr_pll        32,600       359,503  38 %         +0.118 ns   +0.706 ns   +0.751 ns   +0.167 ns
lcr_decide     14,941       185,346  40 %         +0.125 ns   +0.685 ns   +0.763 ns   +0.179 ns
lcr_csr         6,719        98,556  50 %         +0.065 ns   +0.589 ns   +0.749 ns   +0.172 ns
=============  ======  ============  ===========  ==========  ==========  ==========  ==========

The largest unit, lcr_pll, stays under the limit of 40,000 cells for one layout run.
Its latest path is the delay-compensation recurrence (``pll_delta`` to ``pll_dv``), and
that of lcr_fll starts at the ``pll_fll_restart`` input. Before repair aimed at 0.05 ns
these two missed by 0.011 ns and 0.001 ns after the final extraction.
