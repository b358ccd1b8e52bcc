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

Units around the loop
---------------------

Synthesis spends any slack a path has on area, so a long carry chain or a deep table ends
close to zero slack however fast its quickest form would be. Only a register that cuts
the chain leaves margin. We cut the long chains of ingress, the Doppler unit, the
register block and the table read with registers that leave every unit-boundary signal
and port as it was in every clock, so the specification and the model are unchanged.

* lcr_ingress counts the 48-bit block counter in two halves. The upper half takes its
  carry from a register that is set when the lower half is one short of all ones.
* lcr_doppler steps the ephemeris accumulator in two 26-bit halves. The lower half runs
  one step ahead and registers the carry it passes up, and a new segment loads that first
  step from the queue head. The late-segment test is built from four 12-bit compares.
* lcr_csr decodes every access from the address register that the read mux already used,
  because APB holds paddr there in the access phase, reads through a registered one-hot
  select and takes the CMD address and idle-commit terms one clock ahead. The event
  counters count in two halves like the block counter.
* lcr_nco_rot registers the table address of each lane as its column (the low four
  bits) and a one-hot row, decoded at the end of the lane-phase stage. The rotator reads
  16 small row tables on the column and picks one with the row. The quarter-wave table
  read as a whole took about 9.3 ns in its smallest form, and this costs 386 registers
  and 4 % of the unit's area.

Each unit was synthesized alone at 32 lanes under ``syn/lcr.sdc`` with the settings of
``make synth``, and the table gives the repaired estimate for the latest path of each
kind. A unit alone sees 30 % of the period as input delay on every port. The inputs
marked (r) come from registers of other units inside the block, which gives their paths
about 2 ns more than the figure. The APB ports of lcr_csr are ports of the block, so their
figures stand.

===========  =========================================  ======  =====
unit         latest path                                before  after
===========  =========================================  ======  =====
lcr_ingress  block counter, register to register        0.27    4.35
lcr_doppler  accumulator, register to register          0.13    1.40
lcr_doppler  ``ing_blk_s1`` (r) to the queue            0.02    0.02
lcr_csr      APB input to a register                    0.07    1.19
lcr_csr      APB input to ``pslverr``                   0.79    1.03
lcr_csr      address register to ``prdata``             0.37    1.60
lcr_csr      register to register                       2.08    3.81
lcr_agc      block power to the fade reference          0.39    0.06
lcr_agc      ``ing_data_s1`` (r) to a lane power        0.81    0.87
lcr_nco_rot  lane index to the table register           0.57    --
lcr_nco_rot  table value to the rotated sample          --      0.75
lcr_nco_rot  ``f_fll`` (r) to a lane index              0.31    0.30
===========  =========================================  ======  =====

Two paths are still short of 1 ns. The products of lcr_rotator after edge 4 have become
the latest path of lcr_nco_rot, two 11 by 9 bit products with their sum, rounding and
saturation in one clock. The fade reference of lcr_agc adds a shifted difference to its
33-bit value right after the short average has taken the new block, two carry chains in
one clock of a recurrence that a register cannot cut without changing what the
reference tracks. The AGC figure moves between runs (0.39 and 0.06 ns for the same
logic), so it only shows that the path sits at the clock.

The fade detector now steps at edge 5 on registers of its edge-4 inputs, so the log2 of
the block power ends at a register and the two averages have a clock of their own.
Synthesized alone at 32 lanes under ``syn/lcr_margin.sdc``, which holds back 1.0 ns of
the period, lcr_agc meets that aim with 0.39 ns to spare (latest path from G through the
gain table to a lane product), and the path from the registered L through FA to REF
with 0.40 ns.

With these changes ``make synth`` of the whole block met the clock with 0.003 ns to spare
(331,304 cells, 13,441 registers, 3.69 mm^2), and its latest path lies in lcr_pll, from
delta to the integrator.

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

``make -j4 pnr`` gave the figures below on the release candidate. Cells exclude fillers
and decaps, so they include the hold buffers, which are most of the growth over synthesis
(lcr_ingress goes from 820 cells to about 2,000). Every net is routed and the router
reports no DRC violation in any unit.

=============  ======  ============  ===========  ==========  ==========  ==========  ==========
unit           cells   area (um^2)   utilization  setup slow  hold slow   setup fast  hold fast
=============  ======  ============  ===========  ==========  ==========  ==========  ==========
lcr_ingress     2,042        32,545  63 %         +0.058 ns   +0.598 ns   +0.746 ns   +0.182 ns
lcr_agc        14,022       172,332  41 %         +0.117 ns   +0.720 ns   +0.764 ns   +0.170 ns
lcr_doppler     6,664       106,130  48 %         +0.121 ns   +0.712 ns   +0.766 ns   +0.176 ns
lcr_nco_rot    24,584       268,890  39 %         +0.137 ns   +0.702 ns   +0.767 ns   +0.173 ns
lcr_fll        23,836       264,759  38 %         +0.122 ns   +0.714 ns   +0.771 ns   +0.174 ns
lcr_pll        44,064       494,498  39 %         +0.111 ns   +0.627 ns   +0.758 ns   +0.155 ns
lcr_decide     11,707       147,090  41 %         +0.162 ns   +0.757 ns   +0.775 ns   +0.187 ns
lcr_csr         6,831       100,775  50 %         +0.079 ns   +0.599 ns   +0.751 ns   +0.164 ns
=============  ======  ============  ===========  ==========  ==========  ==========  ==========

Timing is met in every unit with the parts apart. lcr_pll, however, is over the limit of
40,000 cells for one layout run, so ``make pnr`` fails on it. This comes from the RTL
rather than the split: the same RTL synthesized flat and laid out with the same settings
took 42,152 cells (+0.113 ns setup at the slow corner, +0.159 ns hold at the fast one).
Synthesis in parts adds about 1,900 cells to lcr_pll (39,661 against 37,539 before
layout).
