Timing
======

looper-CR runs on one 96 MHz clock (10.42 ns) and is synthesized for IHP SG13G2 at the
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
cells                                       328,937
registers                                   14,511
area                                        3.70 mm^2
setup slack beyond the 1.0 ns margin        +0.090 ns
latest path                                 lcr_pll's compensation at edge 7, from the
                                            lane sensitivities (``pll_sens_s6``) to HI
                                            (``u_comp.pll_int_scale_s7``), +0.087 ns
loop recurrence                             not among the latest paths, so above +0.161 ns
                                            beyond the margin (at least 1.16 ns)
detector path (rotator to ``pll_eps_s6``)   not among the latest paths, so above +0.161 ns
                                            beyond the margin (at least 1.16 ns)
==========================================  ==============================================

The clock is met with the 1.0 ns held back. The design is synthesized flat, and
synthesis spends the slack of a path on area, so a path at this aim ends a little inside
it whatever its quickest form, and the figure moves by 0.1 to 0.25 ns between runs of
nearby RTL. The four latest paths of the estimate all run from the lane sensitivities to
HP and HI, between +0.087 and +0.161 ns. The estimate reports only its latest paths, so
the recurrence and the detector path are bounded rather than measured.

Cells by unit, with each gate counted in the unit whose registers it feeds:

=================  =======
unit               cells
=================  =======
lcr_ingress          2,063
lcr_agc             44,380
lcr_doppler          4,653
lcr_nco_rot         87,240
lcr_fll             71,085
lcr_pll             85,319
lcr_pll_det         48,519  (within lcr_pll, 32 lanes)
lcr_pll_loop        33,318  (within lcr_pll)
lcr_decide          27,163
lcr_csr              4,213
top glue             2,821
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

The loop filter step at edge 8 feeds the next step through delta and nu, so both must
close in one clock. The gains are multiplied into HP and HI at edge 7 from configuration
products prepared ahead, so edge 8 holds one product of the newest step. The part of D
without the newest step and the gain mantissas are recoded into radix-4 digits at edge 7,
and the newest step is recoded from ``delta_next`` into digit registers that load with
delta, so every product enters the filter sums as rows picked by registers. Each branch
reduces its 33 rows with levels of 3:2 counters written out in the RTL
(``lcr_carry_save``). The sign bit of every row is inverted and one constant row takes the
offsets back, so no row is sign-extended. The reduction runs modulo 2^77, which holds TP
and TI sign-extended, and a 61-bit add ends each branch before its exponent shift. Each
branch reads its own copy of the newest step's digits, which halves the load on the
recurrence. Shifting HP and HI at edge 7 instead of the sums made the trees 92 bits wide,
closed about 0.4 ns later and took 12,000 more cells.

The integrator does not add dv to nu after the shift. nu joins the reduction of TI at the
scale of TI, as a sixth row placed at 2^(31 - KI_E) beside TI's five rows taken four
times over. That sum times 2^KI_E is ``4 TI 2^KI_E + nu 2^31``, and the rounding bit is
among the rows, so its bits 31 - KI_E to 78 - KI_E are ``rnd(TI 2^KI_E, 29) + nu`` modulo
2^48. For a KI_E of 30 or 31 the low bits of nu pass below the rows' two zero bits
untouched. The path into ``pll_nu`` thus holds one 79-bit add and one shift, rather than
TI's add, the shift and a 48-bit add in series. dv still comes from TI, and its
saturation is decided on TI against a mask of the bits at or above 2^(76 - KI_E), so it
waits for no shift. The plain step is picked last among the values nu can take.

HP and HI are written out in the RTL as rows, one for each radix-4 digit of the prepared
gain product, and synthesis adds those rows straight after the lane sum of S. Left to
itself, it built a product of S whose end came later on the path from the lane
sensitivities to HP and HI. The digits follow configuration alone, so recoding them at
edge 7 stays off that path.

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
the RTL kept. Every unit and every part of one takes the parameters that its instance has
at 8 lanes. This matters beyond the lane trees, because lcr_csr and lcr_lockdet reset
AGC_TARGET and LOCK_CFG to values that follow the lane count (0x3C0 and 0x00408058 at
8 lanes). The proof refuses a unit whose parts were built with other values than their
instances (``tools/README.rst``). lcr_fll, lcr_pll and lcr_decide are synthesized in parts, so that their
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
lcr_agc                    13,827       169,666  40 %         +0.125 ns   +0.565 ns   +0.765 ns   +0.181 ns   0.196 ns
lcr_doppler                 6,551       103,729  47 %         +0.121 ns   +0.567 ns   +0.766 ns   +0.191 ns   0.174 ns
lcr_nco_rot                24,423       266,394  38 %         +0.162 ns   +0.608 ns   +0.768 ns   +0.162 ns   0.203 ns
lcr_fll                    23,239       261,219  38 %         +0.162 ns   +0.573 ns   +0.782 ns   +0.180 ns   0.210 ns
lcr_pll: lcr_pll_error     13,389       147,933  39 %         +0.106 ns   +0.505 ns   +0.764 ns   +0.157 ns   0.197 ns
lcr_pll: lcr_pll_filter    32,604       369,572  38 %         +0.145 ns   +0.558 ns   +0.775 ns   +0.160 ns   0.213 ns
lcr_decide                 11,948       149,254  41 %         +0.150 ns   +0.529 ns   +0.783 ns   +0.172 ns   0.181 ns
lcr_csr                     6,862       100,795  50 %         +0.106 ns   +0.592 ns   +0.758 ns   +0.181 ns   0.154 ns
=========================  ======  ============  ===========  ==========  ==========  ==========  ==========  ========

Every run meets timing at both corners and stays under 40,000 cells. The two halves of
lcr_pll take 45,993 cells together, against 44,065 for the earlier RTL of lcr_pll as one
run. The lowest fast-corner clock figure is 0.154 ns, in lcr_csr, so the 0.14 ns taken by
the port budgets holds for every run. The tightest setup slack is in lcr_ingress, +0.079
ns, short of the repair aim of 0.1 ns.

The driver's latency in the minimum input delay was measured on its own, with the same
target and the earlier repair aim of 0.05 ns. It took 1 % to 2 % of the cells out of the
units whose inputs come from other units, for example lcr_agc went from 14,022 to 13,820
cells and lcr_fll from 23,836 to 23,682. Most of the remaining hold padding sits on short
paths between registers, which need about 0.45 ns at the fast corner for the clock
uncertainty and the repair margin. lcr_ingress kept its size then (2,043 cells against
2,042, from 820 after synthesis), because its inputs are block ports that keep the
0.2 ns of ``syn/lcr.sdc`` and most of its hold buffers lie on paths that start only at
registers.

looper-FE
---------

looper-FE runs on the same 96 MHz clock as looper-CR and is synthesized for the same
corner. Every signal between its units is a register, as in looper-CR, and nothing in the
datapath stalls.

Stage map and latency
~~~~~~~~~~~~~~~~~~~~~

Edges are counted from the beat on ``s_axis``, and edge 1 samples it. The datapath takes
six edges, so every beat leaves 6 clocks after it arrived (``LFE_LATENCY``), well inside
the specification's 12.

======  ==============================  ==============================================
edge    register                        unit
======  ==============================  ==============================================
1       input beat, valid, missing      lfe_ingress
2       deskew and DC removal           lfe_ingress
3       samples and taps                lfe_pol
4       sums of products, rounded       lfe_pol
5       outputs saturated to 8 bits     lfe_pol
6       output streams                  lfe_egress
======  ==============================  ==============================================

The side paths run beside the datapath and do not add to the latency. The level unit
registers its block powers at edge 5 and its log2 at edge 7, the timing unit moves the
code at edge 7, and the CMA unit loads the taps at edge 8 and its convergence flag at
edge 10. ``lfe_architecture.rst`` gives the full stage map.

Loop delay
~~~~~~~~~~

A beat moves the phase code at its edge 7, so the timing loop has a delay of 7 clocks in
the block. The synthesizer adds its own 2 to 8 clocks from a code at the port to the beat
it samples, so the loop delay is 9 to 15 blocks, and the double-model figures are taken
at 15. The specification allows at most 7 clocks from an ADC beat to a code change it
causes, so no stage can be added between the detector and the port without moving work
out of another stage. The loop filter itself updates at every edge 7 from its own
registers (phi, the code and nu), so that recurrence must close in one clock.

The tap loop has a delay of D = 6 blocks. A gradient lands in the tap accumulators at
edge 8, and the butterfly of the block six later registers the taps at its own edge 3.

Constraints
~~~~~~~~~~~

``syn/lfe.sdc`` holds the constraints of the block. The clock is 10.42 ns with 0.25 ns of
uncertainty. Every data port has at most 30 % of the period outside the block and at least
0.2 ns, outputs drive a load of 0.01 pF, and the path from ``rst_n`` is false because the
reset enters through the synchronizer. ``syn/lfe_margin.sdc`` is ``lfe.sdc`` with 1.0 ns
more clock uncertainty (1.25 ns in all), the synthesis aim of ``make lfe-synth``, for the
reason given for looper-CR above. A clock met there leaves every path at least 1.0 ns of
setup slack against ``lfe.sdc``.

Result
~~~~~~

``make lfe-synth`` synthesizes ``lfe_top`` at 32 lanes against ``syn/lfe_margin.sdc``.

===========================================  =====================================
figure                                       value
===========================================  =====================================
cells                                        761,849
registers                                    19,427
area                                         8.10 mm^2
setup slack beyond the 1.0 ns margin         +0.090 ns (layout estimate)
latest path                                  lfe_cma, a Y-row product at edge 6 to
                                             its pair sum at edge 7
===========================================  =====================================

=============  =========
unit           cells
=============  =========
lfe_ingress    47,002
lfe_level      46,644
lfe_timing     65,525
lfe_pol        223,996
lfe_cma        373,027
lfe_egress     996
lfe_csr        3,764
top glue       895
=============  =========

96 MHz is met with 1.0 ns held back. The design is about twice the 250,000 to 400,000
cells of the looper-FE architecture (Budgets), almost all of it in lfe_pol, whose 512
multiplies per clock the specification fixes, and in lfe_cma, whose separation term needs
about 760 real products where the budget allowed 200 for CMA and separation together.
Before repair the latest endpoints lie 2.4 to 2.6 ns short of the aim, in the separation
averages of lfe_cma and the log of lfe_level, and repair closes them. A run of the same
logic one step earlier (cross products one bit wider, butterfly inputs not registered)
missed the aim by 0.65 ns on the taps into the singularity monitor's determinant, so the
margin depends on the run.

The butterfly
~~~~~~~~~~~~~

The butterfly was synthesized alone, before the rest of looper-FE, to see whether its 512
real multiplies per clock fit the clock and how much of the area budget they take. Each
run reads ``rtl/lfe_pol_lane.v`` and ``rtl/lfe_pol.v`` with ``lfe_pol`` as the top and
the lane count as its parameter, at the slow corner of the IHP SG13G2 cells (1.08 V,
125 C) against ``syn/lfe_margin.sdc``. That SDC is ``syn/lfe.sdc`` at 96 MHz (10.42 ns)
with 1.0 ns more clock uncertainty, so every slack below is the margin beyond 1.0 ns. The
settings otherwise follow the project's synthesis script: flat netlist, balanced goal,
register copies above a fan-out of 6. The runs used a short unit script
rather than that script, because the project script then timed looper-CR's path classes
and stopped when it found none of them. The unit script is not in the repository, so the
runs cannot be repeated from the repository as it stands.

First structure
^^^^^^^^^^^^^^^

The first version registered the four complex products of each lane at edge 3 and their
rounded sums at edge 4.

=====  =======  =========  ============  ==========  ============  ======
lanes  cells    registers  area (um^2)   slack (ns)  ideal worst   time
                                                     slack (ns)
=====  =======  =========  ============  ==========  ============  ======
32     214,499  7,897      2,416,019.5   +0.004      -2.02         1.9 min
8      53,083   1,989      592,211.3     +0.05       -1.48         0.7 min
4      26,781   1,002      297,414.1     +0.08       -1.27         0.3 min
=====  =======  =========  ============  ==========  ============  ======

The slack column is the setup slack of the synthesis layout estimate (wires, clock tree,
port buffers) after repair, which is the figure that says whether 96 MHz is met. All three
runs meet it. The ideal column is timed before repair with ideal clocks and only ranks the
paths. Times are wall clock on two threads on a shared machine.

The command, from the repository root, with the synthesis tool named in
``tools/tools.mk`` as ``SYNTHESIS`` and the unit script as its first word::

  $(SYNTHESIS) pol_synth.tcl syn/lfe_margin.sdc REPORT_FOLDER 32

The last two words are the report folder and the lane count (8 and 4 for the other rows).

Every latest path was the product stage, from an input bus (``ing_smp_s2`` or
``cma_taps``) into an edge-3 product register of some lane. About 1.5 ns of it is the
buffer tree that takes each tap bit to all 32 lanes. Synthesis spends the slack it is not
asked for on area, which is why every run ends within a few picoseconds of its aim. The
registers took about 16 % of the area at 32 lanes (246 flip-flops per lane), and nearly
all of the rest is the sixteen 8 by 12 multiplies of each lane and the adders that join
them.

Registered inputs
^^^^^^^^^^^^^^^^^

The unit now registers the on-time samples of each lane and the taps (once for all lanes)
at edge 3, and forms each output part as one sum of four products and the rounding half
into the edge-4 register. The outputs are the same in every bit and every clock. A lane
holds 114 flip-flops instead of 246, the adders that joined the products are gone, and the
multiplies start from registers rather than from the tap bus and its buffer tree.

We compared the candidates at 4 lanes, with a unit script that keeps every register and
copies none, as for an equivalence proof. The three-multiply form of a complex product
(``k = vI (tI + tQ)``, ``Re = k - tQ (vI + vQ)``, ``Im = k + tI (vQ - vI)``, with the tap
sums formed once for all lanes) came out larger than the four multiplies it replaces, with
one or with two tap sums, so it was not kept.

=============================================  =======  =========  ===========  ==========
version at 4 lanes                             cells    registers  area (um^2)  slack (ns)
=============================================  =======  =========  ===========  ==========
first structure                                26,731   1,001      296,664      +0.06
three multiplies, one tap sum per tap          28,048   1,001      315,968      +0.006
three multiplies, two tap sums per tap         27,707   1,001      311,078      +0.03
whole sums at edge 3, saturation at edge 4     26,119   489        270,821      +0.06
registered inputs, sums at edge 4 (kept)       24,978   569        265,578      +0.02
registered inputs, saturation at edge 4        25,266   513        265,761      +0.07
=============================================  =======  =========  ===========  ==========

In the full synthesis of ``lfe_top`` at 32 lanes (``make lfe-synth``) the unit went from
235,319 to 223,996 cells. Together with the narrower cross products of lfe_cma, the design
went from 776,560 to 761,849 cells and from 23,909 to 19,427 registers, and it met 96 MHz
where the run before had missed by 0.65 ns. A sequential equivalence check of the two
butterfly versions at 4 lanes (yosys-abc ``dsec``) found them equal. The 512 multiplies of the specification stay, so the unit remains
above the figure of near 40,000 cells at 8 lanes in the looper-FE architecture (Budgets).
We did not repeat the 8-lane run. At 4 lanes the unit fits the 40,000-cell layout rule.

The CMA unit
~~~~~~~~~~~~

lfe_cma was synthesized alone in the same way, at the slow corner against
``syn/lfe_margin.sdc``, with a unit script of the same kind that is not in the repository
either. Its arguments are the SDC, a report folder and the lane count::

  $(SYNTHESIS) cma_synth.tcl syn/lfe_margin.sdc REPORT_FOLDER LANES

W and C are the sample and cross products of the gradient, truncated by 6 bits in the RTL
as ``lfe_architecture.rst`` states them.

=====================================  =====  =========  =========  ============  ==========
version                                lanes  cells      registers  area (um^2)   slack (ns)
=====================================  =====  =========  =========  ============  ==========
W and C kept at full width             32     421,284    9,433      4,456,164     -0.37
W and C truncated by 6 bits            32     371,194    8,464      3,930,049     +0.07
W and C truncated by 6 bits            8      368,022    8,479      3,895,933     +0.14
=====================================  =====  =========  =========  ============  ==========

The slack is the layout estimate after repair. The latest path of the 32-lane run enters at
``pol_zx_s5``, which the SDC of a unit run gives 30 % of the period as outside delay, and
which leaves a register in ``lfe_top``. At 8 lanes it is the pair sum at edge 7. Only the
sample selection depends on the lane count, so the unit stays near 370,000 cells at every
lane count and cannot be laid out whole under the 40,000-cell rule.

In the full synthesis of ``lfe_top`` at 32 lanes (``make lfe-synth``) the unit counted
377,351 cells before and 373,027 after C was narrowed to the 14 bits its range needs. That
change was compared with the version before it in simulation only (every output of the
unit equal over 2 million clocks at 4 lanes), not proved.
Counted by the registers that the gates feed, the edge-7 pair sums take 32 % of the unit,
the reference weighting at edge 5 16 %, the cross products 14 % and the W products 11 %.
Other exact forms were synthesized and not kept. Writing ``conj(p) C_c + p C_q`` as
``pI S + j pQ D`` with ``S = C_q + C_c`` and ``D = C_q - C_c`` halves the separation
products on paper, but one pair synthesized alone came to 7,359 cells written the old way
and 7,188 the new, so synthesis already shares the common factor p. Shifting the
weighted inputs by 8 ahead of the MU_SEP shift, or holding them in 20 bits, changed the
weighting by less than 1 %. Summing the four pairs into the gradient register at edge 7
missed the clock by 0.64 ns in a run of the row alone.
