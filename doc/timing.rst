Timing
======

The block runs on one 96 MHz clock (10.42 ns) and is synthesized for IHP SG13G2 at the
slow corner (1.08 V, 125 C) with ``make synth``. The constraints are in ``syn/lcr.sdc``:
30 % of the period outside the block on every data port, a minimum delay of 0.2 ns, a
clock uncertainty of 0.25 ns, and false paths from the reset and the PPS input, which
both enter through synchronizers.

Synthesis spends any slack a path has on area, so a design synthesized for 10.42 ns
shows every long path a little inside the clock, however short its quickest form would
be. ``make synth`` therefore synthesizes against ``syn/lcr_margin.sdc``, which is
``lcr.sdc`` with 1.0 ns of the period held back as extra clock uncertainty. A clock met
there leaves every path at least 1.0 ns of setup slack against ``lcr.sdc``, and the slack
it reports is the margin beyond that 1.0 ns.

Result
------

``make synth`` on the full design (32 lanes) gives the figures below. The slack is the
synthesis estimate after its own repair, with wires, a clock tree and port buffers
estimated. Layout figures, which are real, are in the last section.

==========================================  ==============================================
figure                                      value
==========================================  ==============================================
cells                                       329,702
registers                                   14,477
area                                        3.71 mm^2
setup slack beyond the 1.0 ns margin        +0.010 ns, so every path has at least 1.01 ns
latest path                                 the loop recurrence, from the newest step's
                                            digits ``pll_dq_one`` to ``pll_nu``, +0.011 ns
detector path (rotator to ``pll_eps_s6``)   not among the latest paths, so above +0.168 ns
                                            beyond the margin (at least 1.168 ns)
==========================================  ==============================================

The estimate reports only its latest paths, so the detector path is bounded rather than
measured there. The recurrence was +0.109 ns beyond the margin in an earlier run of the
same loop RTL with four synthesis threads, against +0.011 ns with the two of this run, so
the figure differed by about 0.1 ns between those two runs.

Cells by unit, with each gate counted in the unit whose registers it feeds:

=================  =======
unit               cells
=================  =======
lcr_ingress          2,055
lcr_agc             43,729
lcr_doppler          4,636
lcr_nco_rot         87,059
lcr_fll             71,930
lcr_pll             85,971
lcr_pll_det         48,250  (within lcr_pll, 32 lanes)
lcr_pll_loop        32,442  (within lcr_pll)
lcr_decide          27,105
lcr_csr              4,226
top glue             2,991
=================  =======

lcr_decide takes no squares of its own, because lcr_pll forms the lane products that the
lock detector shares, and the FLL uses narrower squares.

How it was closed
-----------------

The rotated samples feed the detector, the decisions and the FLL of every lane, so
synthesis copies registers whose fan-out passes 6. The detector folds the sign of I into
the table address rather than negating I, and takes the case that needs one more step
from a second column of the tanh table. Its rounding bias now sits in the product's
adder tree, and b and c come from the linear detector's I Q sum.

The loop filter step at edge 8 feeds the next step through delta, so it must close in
one clock. The gains are multiplied into HP and HI at edge 7 from configuration products
prepared ahead, so edge 8 holds one product of the newest step. The part of D without
the newest step is recoded into radix-4 digits at edge 7, and the newest step is recoded
from ``delta_next`` into digit registers that load with delta, so both enter the filter
sums as rows picked by registers. TP and TI are each one 61-bit adder tree, and the
exponent shift comes after the sum. Shifting HP and HI at edge 7 instead made the trees
92 bits wide, closed about 0.4 ns later and took 12,000 more cells.

The FLL carries no latency requirement, so work moved between its clocks without any
signal that leaves it changing. Edge 7 holds sums over groups of eight lanes and edge 8
adds the groups into the window. The solver takes ``|ZR|`` and ``|ZI|`` once and shares
them between its shift and the coherence gate, the last two CORDIC steps share a clock,
and the clock this frees prepares the gate, the threshold compare and the step. The
update stays at w + 20. Each lane keeps -Re u and Im u in 12 bits, which holds them
exactly, so the three squares take 12-bit operands.

The units around the loop were cut the same way, with every unit-boundary signal and port
unchanged. The block counter of lcr_ingress and the event counters of lcr_csr count in
two halves with a registered carry, the Doppler accumulator steps in two 26-bit halves,
lcr_csr decodes every access from its address register and reads through a registered
one-hot select, and lcr_nco_rot registers each lane's table address as a column and a
one-hot row, so the rotator reads 16 small row tables. The last path short of the margin
ran from the AGC's block power through the log2, the short average and the fade
reference. The fade detector now steps at edge 5 on registers of its edge-4 inputs, which
the specification states, and lcr_agc alone then met the margin with 0.39 ns to spare.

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
the RTL kept. lcr_fll, lcr_pll and lcr_decide are synthesized in parts, so that their
equivalence proofs decide (``tools/README.rst``). Each of their sub-modules is synthesized
alone under the unit SDC and is a black box in the run of the unit's top, and the netlists
are joined before layout. A part's ports thus get the budgets of unit ports in synthesis,
while the layout times and repairs the joined netlist as one. The flow then takes each
unit from floorplan to a routed netlist at the slow (1.08 V, 125 C) and fast (1.32 V,
-40 C) corners. The clock is the 10.42 ns of
``syn/lcr.sdc`` with its 0.25 ns uncertainty, which counts for hold as well. Repair aims
at 0.1 ns of setup slack, because the extraction after routing reads slower than the
estimates that repair works from, and at 0.2 ns of hold slack. With an aim of 0.05 ns the
loop recurrence of lcr_pll_filter (``u_loop/pll_dq_one`` to ``u_loop/pll_nu``) ended
0.005 ns short at the slow corner in ``make -j2 pnr-layout``. Hold padding is
the larger cost. Every short path between registers needs up to 0.5 ns at the fast
corner, which is more than the resizer's default limit of 20 % added cells allows, so
``syn/layout/post_cts.tcl`` repeats the hold repair after the clock tree without that
limit.

With its earlier RTL, lcr_pll took 44,065 cells as one layout run in ``make -j2
pnr-layout``, over the limit of 40,000, so it is now laid out as its two halves,
lcr_pll_error (the lane detectors and lane sums) and lcr_pll_filter (the loop filter,
compensation and sequencer). ``LAYOUT_PARTS_lcr_pll`` in
``syn/layout/layout.mk`` names them, and each is synthesized, laid out and proved as a
run of its own under the same configuration and SDC. The top of lcr_pll only connects
the two halves, so nothing is left out of layout. Every run, whole unit or half, must
stay under 40,000 cells.

Port budgets
~~~~~~~~~~~~

Signals between units are registers (the unit-boundary table of ``architecture.rst``),
so a unit port is constrained for what really sits on the other side of it. Every
inter-unit net gets 2.0 ns from the clock edge to the reader's pin, split as 1.5 ns from
the edge to the driver's output port (clock tree, clock to Q and an output buffer) and
0.5 ns of wire across the block. Two nets are combinational, and each gets a time at the
driver's port instead, again with 0.5 ns of wire to the reader. The unit SDC sources
``syn/lcr.sdc`` for the clock, and ports of the block itself keep its 30 % budget.

The hold check of an inter-unit net is made once, at the reader. The driving register
sits on the same clock tree as the reader, so it cannot change before its own clock
latency plus its clock to Q. After clock tree synthesis the timer adds the reader's
propagated latency at capture but no latency to a port delay, so the minimum input delay
has to carry the driver's latency itself. We take the earliest register clock of any
unit at the fast corner, rounded down to 0.14 ns, plus 0.1 ns of clock to Q. The summary prints that latency for
every run, and a run below 0.14 ns means that the SDC has become optimistic for hold.
The clock uncertainty still covers the skew between the two registers.

=======================  =========  =========  ===================================================
port class               max delay  min delay  reason
=======================  =========  =========  ===================================================
input from another unit  2.0 ns     0.24 ns    register plus 0.5 ns of wire, driver's clock latency
                                               and clock to Q
output to another unit   8.92 ns    0.0 ns     leaves 1.5 ns to the port, hold checked at reader
``pll_handoff_ack`` out  5.42 ns    0.0 ns     combinational in lcr_pll, 5.0 ns to the port
``pll_handoff_ack`` in   5.5 ns     0.24 ns    the same net at lcr_fll
``pll_sens_total`` out   6.62 ns    0.0 ns     lane sum of lcr_pll_error, 3.8 ns to the port
``pll_sens_total`` in    4.3 ns     0.24 ns    the same net at lcr_pll_comp in lcr_pll_filter
block port, in and out   3.126 ns   0.2 ns     as ``syn/lcr.sdc``
=======================  =========  =========  ===================================================

The sensitivity sum reaches the compensation of lcr_pll_filter without a register. Under
the 1.5 ns of a registered port, its lane adder reached the port of lcr_pll_error about
3.3 ns after the edge at the slow corner in ``make -j2 pnr-layout``, which leaves about
6 ns for the compensation. The synchronized reset counts as an input from another unit, so
recovery and removal are timed. ``syn/lcr.sdc`` cuts the block's ``rst_n``, and the unit
SDC takes that exception back for the unit port of the same name. There are no other
timing exceptions in the unit SDC.

Results
~~~~~~~

``make -j4 pnr`` gave the figures below, and proved every routed netlist equal to its
RTL (``tools/README.rst``). Cells are the standard
cell count of the flow's final report, without fill and decap cells, so they include the
hold buffers. Every net is routed and the router reports no DRC violation in any run.
The column "clock" is the earliest register clock at the fast corner.

=========================  ======  ============  ===========  ==========  ==========  ==========  ==========  ========
run                        cells   area (um^2)   utilization  setup slow  hold slow   setup fast  hold fast   clock
=========================  ======  ============  ===========  ==========  ==========  ==========  ==========  ========
lcr_ingress                 1,961        31,995  62 %         +0.079 ns   +0.588 ns   +0.754 ns   +0.174 ns   0.157 ns
lcr_agc                    13,727       169,289  40 %         +0.136 ns   +0.519 ns   +0.769 ns   +0.165 ns   0.209 ns
lcr_doppler                 6,551       103,729  47 %         +0.121 ns   +0.567 ns   +0.766 ns   +0.191 ns   0.174 ns
lcr_nco_rot                24,423       266,394  38 %         +0.162 ns   +0.608 ns   +0.768 ns   +0.162 ns   0.203 ns
lcr_fll                    23,239       261,219  38 %         +0.162 ns   +0.573 ns   +0.782 ns   +0.180 ns   0.210 ns
lcr_pll: lcr_pll_error     13,389       147,933  39 %         +0.106 ns   +0.505 ns   +0.764 ns   +0.157 ns   0.197 ns
lcr_pll: lcr_pll_filter    33,029       367,973  41 %         +0.057 ns   +0.500 ns   +0.778 ns   +0.164 ns   0.220 ns
lcr_decide                 12,012       150,142  41 %         +0.132 ns   +0.525 ns   +0.776 ns   +0.177 ns   0.215 ns
lcr_csr                     6,762        99,767  50 %         +0.098 ns   +0.587 ns   +0.756 ns   +0.171 ns   0.176 ns
=========================  ======  ============  ===========  ==========  ==========  ==========  ==========  ========

Every run meets timing at both corners and stays under 40,000 cells. The two halves of
lcr_pll take 46,418 cells together, against 44,065 for the earlier RTL of lcr_pll as one
run. The lowest fast-corner clock figure is 0.157 ns, in lcr_ingress, so the 0.14 ns
taken by the port budgets holds for every run. The tightest setup slack is in lcr_pll_filter, whose loop recurrence stays short of
the repair aim.

The driver's latency in the minimum input delay was measured on its own, with the same
target and the earlier repair aim of 0.05 ns. It took 1 % to 2 % of the cells out of the
units whose inputs come from other units, for example lcr_agc went from 14,022 to 13,820
cells and lcr_fll from 23,836 to 23,682. Most of the remaining hold padding sits on short
paths between registers, which need about 0.45 ns at the fast corner for the clock
uncertainty and the repair margin. lcr_ingress kept its size then (2,043 cells against
2,042, from 820 after synthesis), because its inputs are block ports that keep the
0.2 ns of ``syn/lcr.sdc`` and most of its hold buffers lie on paths that start only at
registers.
