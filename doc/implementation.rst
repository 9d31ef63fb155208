=======================================
Riffle-RDC Synthesis and Layout
=======================================

1. Design flow
==============

The block is synthesized whole with the OpenROAD flow scripts on ASAP7 RVT
cells (``make synth``), with the hierarchy kept, and timed before placement
with OpenSTA at the slow (WC, SS libraries) and fast (BC, FF libraries)
corners. Past 40,000 cells the stock flow cannot lay out the block in one
piece on the build machine, so ``make pnr`` lays out one unit at a time from
the same configuration and constraint file. Both targets run outside
``make ci``.

Every clock gate is the wrapper ``rfl_clock_gate``. With ``RFL_ASAP7_CELLS``
defined, as the flow configuration does, the wrapper holds one
``ICGx1_ASAP7_75t_R``. Simulation, lint and ``make elab`` leave the define
unset and use the wrapper's latch and AND model. The gated clocks are the
SOVA tick clock and, in each engine, the clocks of the two prefetch banks and
of the LLR word hold register.

2. Constraints
==============

2.1 Clocks and ports
--------------------

The clocks are given in the following table.

=========  ==========  ==========  ==============================================
Clock      Port        Period      Domain
=========  ==========  ==========  ==============================================
``clk``    ``clk_i``   2,500 ps    channel, 8 samples per clock at 3.2 GS/s
``pclk``   ``pclk_i``  5,000 ps    APB and register file
=========  ==========  ==========  ==============================================

Every port other than a clock gets a maximum delay of 30 % and a minimum delay
of 5 % of its clock's period, for inputs and outputs alike. Ports whose names
begin with ``apb_``, and ``irq_o``, ``prst_ni`` and ``presetn_ni``, belong to
``pclk``, and every other port belongs to ``clk``. The rule is written over
all ports, so the same file serves the whole block and each unit laid out on
its own.

2.2 Timing exceptions
---------------------

The timing exceptions are listed below with their reasons.

===========================================  ==================================================
Exception                                    Reason
===========================================  ==================================================
``set_max_delay -ignore_clock_latency``      Gray pointers, toggles and the snapshot bus must
2,500 ps from ``clk`` to ``pclk`` and from   reach their synchronizers within one sample of
``pclk`` to ``clk``                          each other. One period of the faster clock,
                                             clock latency excluded, bounds that skew.
``set_false_path -hold`` between the clocks  the clocks share no edge, so a hold check across
                                             them has no meaning
``set_false_path`` from ``rst_ni`` and       the top's resets are asserted asynchronously and
``presetn_ni`` (whole block only)            released through the reset synchronizers
``set_false_path`` from the reset            before placement the reset nets carry no buffer
synchronizers (``make synth`` only)          tree, so the synchronized resets are timed in
                                             the layout
===========================================  ==================================================

The first stage of each synchronizer is the only register that samples the
other clock. Its path to the second stage lies within one clock, so it keeps
the ordinary one-period check and is not covered by the bound. The CFG
registers reach the ``clk`` domain only at the capture of a read, while the
configuration lock holds them stable, so no bound is needed for their
correctness. They are kept under the same 2,500 ps bound as every other
crossing, which they meet with margin, to keep the constraint file free of a
list of registers. OpenSTA has no
``set_bus_skew`` and no ``-datapath_only``, so the bound is a
``set_max_delay`` with ``-ignore_clock_latency``.

A unit laid out on its own has no reset synchronizer, because its reset comes
from one at the top. Its reset port is timed like any other input, which
checks recovery and removal at the unit's flops.

3. Synthesis results
====================

The figures below were measured by ``make synth`` at the default build, before
placement, with ideal clocks and no wire load. Cell counts leave out the
macros, which are listed on their own.

The figures are listed in the following table. Slacks are at the slow corner
unless the row names the fast one.

==========================================  ==================================================
Figure                                      Result
==========================================  ==================================================
cells, whole block                          541,700
macros                                      9 fakeram7_2048x39, 38 fakeregfile_32x46,
                                            3 fakeregfile_128x64
worst setup slack                           +868.4 ps, SOVA branch metrics (``u_bm``)
recursions: NCO, loop filter, ACS, LMS,     +1,394.4, +1,269.5, +1,294.2, +1,219.9 and
output buffer pointers                      +1,851.7 ps
clock gates                                 37 ICGx1_ASAP7_75t_R, no latch
clock gate enable, setup                    +1,668.5 ps, +2,182.3 ps at the fast corner
clock gate enable, hold                     +114.3 ps, +52.4 ps at the fast corner
worst crossing, ``clk`` to ``pclk``         +2,333.0 ps against the 2,500 ps bound, into the
                                            descriptor FIFO's read-pointer synchronizer
worst crossing, ``pclk`` to ``clk``         +1,596.7 ps against the 2,500 ps bound, from a
                                            descriptor FIFO entry into the sequencer
==========================================  ==================================================

The cells and the worst setup slack of each unit are given below.

===============  ========  ==========  =================================================
Unit             Cells     Slack (ps)  Worst endpoint
===============  ========  ==========  =================================================
frontend         17,471    +1,312.1    ``part_low_q``
timing           72,889    +1,166.3    zero-phase start ``rho_q``
equalizer        74,940    +994.7      product pad register
SOVA             345,530   +868.4      branch metric ``error_q`` of an engine
framer           4,311     +983.2      ``sector_left_q``
output buffer    8,034     +1,180.1    prefetch data
registers        11,546    +1,206.2    counters
sequencer        5,638     +926.2      ``reads_finished_o``
top level        1,341
ports                      +1,610.8    ``axis_req_o``
===============  ========  ==========  =================================================

4. Layout
=========

``make pnr UNIT=<unit>`` runs the stock flow from synthesis to the final
report on one unit, with ``DESIGN_NAME`` set to the unit's module and the same
``syn/config.mk`` and ``syn/constraints.sdc`` as the whole block. It then
loads the finished unit with its extracted parasitics and fails unless every
net is routed, the router reports no DRC violation, and no setup or hold
slack is negative at the WC or the BC corner. The units that fit the build
machine's memory are listed in the following table. The SOVA is laid out as
one engine, since its engines are identical and its shared parts are small.

=====================  ========  ==================================================
Unit (``UNIT``)        Cells     Layout
=====================  ========  ==================================================
``rfl_frontend``       16.0k     run, passes
``rfl_sova_engine``    28.5k     not run
``rfl_outbuf``         7.9k      not run, with 9 fakeram7_2048x39
``rfl_regs``           11.5k     not run, both clocks
``rfl_sequencer``      5.6k      not run
``rfl_framer``         4.3k      not run
=====================  ========  ==================================================

The equalizer (75k cells) and the timing unit (65k cells) need more memory
for layout than the build machine has (about 18 GB at 60,000 cells), so they
are not laid out. The whole block is not laid out either.

The frontend was laid out with ``make pnr UNIT=rfl_frontend`` at 40 % core
utilization, which took 38 minutes on 4 threads with a peak of 5.9 GB. The
results are given in the following table, with parasitics extracted by
OpenRCX from the routed unit.

===========================================  ==========================================
Check                                        Result
===========================================  ==========================================
nets routed                                  all
router DRC violations                        0, after 5 router iterations
setup slack, WC                              +675.7 ps
hold slack, WC                               +39.0 ps
setup slack, BC                              +1,279.9 ps
hold slack, BC                               +29.4 ps
core utilization after layout                42 %
===========================================  ==========================================

The gate-level checks of the synthesized netlist (one top-level test, and
reset from X in Icarus with every control output known) are not part of
either target and have not been run.
