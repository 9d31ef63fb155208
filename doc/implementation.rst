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
its own. In a unit run the delays count from the clock at the flops of the
neighbouring unit (section 4.2).

2.2 Timing exceptions
---------------------

The timing exceptions are listed below with their reasons.

===========================================  ==================================================
Exception                                    Reason
===========================================  ==================================================
``set_max_delay -ignore_clock_latency``      Gray pointers, toggles and the snapshot bus must
2,500 ps from ``clk`` to ``pclk`` and from   reach their synchronizers within one sample of
``pclk`` to ``clk``, port clocks included    each other. One period of the faster clock,
                                             clock latency excluded, bounds that skew.
``set_false_path -hold`` between the clocks  the clocks share no edge, so a hold check across
                                             them has no meaning
``set_false_path`` from ``rst_ni`` and       the top's resets are asserted asynchronously and
``presetn_ni`` (whole block only)            released through the reset synchronizers
``set_max_delay`` of 750 ps (``clk``) and    a unit laid out on its own takes its reset as an
1,500 ps (``pclk``) from each reset          input within 30 % of the period, so the release
synchronizer to the port buffer of each      must reach the unit's port within that budget
laid-out unit (``make synth`` only)
``set_false_path`` from the reset            behind its port, each unit's own layout times
synchronizers through those port buffers     the reset to its flops and logic against the
(``make synth`` only)                        same budget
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

2.3 Reset release
-----------------

Each reset is asserted asynchronously and released through a two-stage
synchronizer in its own clock, ``u_chan_reset_sync`` for ``rst_ni`` and
``u_apb_reset_sync`` for ``presetn_ni``. The register block holds a third,
which carries the channel reset into ``pclk`` as a level and lies inside the
register block's layout.

A unit laid out on its own has no reset synchronizer, because its reset comes
from one at the top. Its reset port is timed like any other input, within the
port budget of section 2.1, and the flow puts a buffer on the port. The
layout's timing at both corners therefore includes recovery and removal at
every flop of the unit. That OpenROAD reports both checks by default was
seen in a run of the flow on a small netlist outside the make targets, not
in the report of a finished unit. The synchronizers, the nets from them to
the units and the reset logic of the shells that are not laid out (section
4.4) lie in no unit run, so ``make synth`` times them.

Before it times the netlist, ``make synth`` puts the reset loads of each
laid-out unit behind one BUFx2, as the unit's layout puts a buffer on its
port, and bounds the release from the last synchronizer stage to that buffer
by 30 % of the period. This holds for the units that synthesis dissolves into
their parents too (the register block, the equalizer window, the timing
unit's normalization and lock detector and the SOVA's sideband FIFO), whose
loads are known by their instance names. The loads of each shell that is not
laid out go behind one BUFx2 of their own, as the coarsest tree that a layout
would build, and keep their own checks. These are recovery and removal at the
flops outside the units, and setup and hold through the logic that the reset
feeds there, such as the SOVA tick clock-gate enable ``valid_q || !rst_ni``
in the SOVA shell. The run fails when a slack of these checks is negative at
either corner, or when the section is missing from its report.

The parts of the reset release and their checks are listed in the following
table.

====================================  ==================  ==========================
Part                                  Run                 Check
====================================  ==================  ==========================
flops and logic of a laid-out unit,   ``make pnr``        recovery, removal, setup
from its reset port                                       and hold
synchronizer to the port of each      ``make synth``      latest release, 30 % of
laid-out unit                                             the period
flops and logic outside the           ``make synth``      recovery, removal, setup
laid-out units                                            and hold
synchronizer to the port of each      none                earliest release, 5 % of
laid-out unit                                             the period
wires and buffer tree of the          none                none
top-level reset nets
====================================  ==================  ==========================

The check of ``make synth`` runs before placement with ideal clocks, so it
counts the synchronizer, the gates, the buffers above and the pin loads, but
no wire and none of the tree that a layout of the whole block would build. A
shell buffer that drives all of a shell's reset loads is slower than such a
tree, which makes the recovery and setup checks behind it pessimistic and the
removal and hold checks optimistic. The earliest release at a unit's port
depends on the top-level clock tree and wiring in the same way, as does every
hold check at a unit input (section 4.2), and is not checked in any run.
``make synth`` reports it for reference (section 3).

3. Synthesis results
====================

The figures below were measured by ``make synth`` at the default build, before
placement, with ideal clocks and no wire load. Cell counts leave out the
macros, which are listed on their own. ``make synth`` writes the cells of
each unit against its area budget to ``cells.txt`` and the timing to
``sta.log``, both in its build folder. It fails when a unit is missing from
the netlist, when a setup slack at the slow corner, a clock-gate check, a
crossing bound or a reset release check (section 2.3) is negative, or when a
section of the report is missing. The equalizer, its FIR lanes, slicer, LMS
and trim are kept as modules (``SYNTH_KEEP_MODULES`` in ``syn/config.mk``),
because the gate-level runs bind to the equalizer, and the flow would
otherwise dissolve its shell into the top level. The run of the present RTL
took 24 minutes on three threads while a layout and the CI run shared the
machine.

The figures are listed in the following table. Slacks are at the slow corner
unless the row names the fast one.

==========================================  ==================================================
Figure                                      Result
==========================================  ==================================================
cells, whole block                          620,036
macros                                      9 fakeram7_2048x39, 38 fakeregfile_32x46,
                                            3 fakeregfile_128x64
worst setup slack                           +353.6 ps, sequencer ``side_o``
worst setup slack, fast corner              +1,358.3 ps, output buffer ``sent_seq_q``
recursions: NCO, loop filter, ACS, LMS,     +1,224.2, +1,267.4, +1,298.6, +1,348.1 and
output buffer pointers                      +1,880.4 ps
clock gates                                 37 ICGx1_ASAP7_75t_R, no latch
clock gate enable, setup                    +2,132.3 ps, +2,335.6 ps at the fast corner
clock gate enable, hold                     +114.3 ps, +52.4 ps at the fast corner
worst crossing, ``clk`` to ``pclk``         +2,333.4 ps against the 2,500 ps bound, into the
                                            descriptor FIFO's read-pointer synchronizer
worst crossing, ``pclk`` to ``clk``         +1,660.8 ps against the 2,500 ps bound, from a
                                            descriptor FIFO entry into the sequencer
reset release to unit ports, ``rst_ni``     +528.8 ps against 750 ps, +648.4 ps at the
                                            fast corner, 36 port buffers, worst at the LMS
reset release to unit ports,                +1,406.7 ps against 1,500 ps, +1,458.2 ps at
``presetn_ni``                              the fast corner, register block
reset loads outside the units, recovery     +1,439.4 ps, +2,040.0 ps at the fast corner,
                                            timing shell ``gear_track_q``
reset loads outside the units, removal      +217.9 ps, +98.2 ps at the fast corner, SOVA
                                            ``valid_o``
reset to the SOVA tick clock-gate enable    setup +2,132.3 ps, hold +249.5 ps, +128.2 ps
                                            at the fast corner
earliest reset release at a unit port       36.3 ps (``rst_ni``) and 39.8 ps
                                            (``presetn_ni``) at the fast corner, against
                                            the 125 ps and 250 ps that the units assume,
                                            not checked (section 2.3)
==========================================  ==================================================

The hang-up move's step of 3ω/8 or 5ω/8 is registered from the loop
filter's ω one clock old, so it adds nothing to the NCO recursion.

The budget of each unit is set in section 9 of the Riffle-RDC Interface
Datasheet, and a unit more than 10 % over it carries the reason in its
microarchitecture note. The cells and the worst setup slack of each unit at
both corners are given below, with the worst endpoint at the slow corner.

===============  ========  ========  =======  ========  ========  ==================================
Unit             Budget    Cells     Growth   WC (ps)   BC (ps)   Worst endpoint, WC
===============  ========  ========  =======  ========  ========  ==================================
frontend         16,184    18,164    +12.2 %  +1,237.6  +1,743.7  ``agc_level_square_q``
timing           64,406    105,662   +64.1 %  +685.0    +1,630.1  least-squares solve
                                                                  ``count_part_q``
equalizer        75,287    82,528    +9.6 %   +727.6    +1,668.7  FIR lane product register
SOVA             343,925   371,202   +7.9 %   +791.4    +1,712.1  branch metric ``error_q`` of an
                                                                  engine
framer           4,300     4,107     -4.5 %   +406.5    +1,495.3  ``sync_errs_o``
output buffer    8,000     15,421    +92.8 %  +929.6    +1,358.3  ``sent_seq_q``
registers        11,500    15,434    +34.2 %  +613.6    +1,592.9  ``flushed_reads_q``
sequencer        5,700     7,111     +24.8 %  +353.6    +1,455.6  ``side_o``
top level                  407
ports                                         +1,611.3  +1,686.5  ``axis_req_o``
total            530,646   620,036   +16.8 %
===============  ========  ========  =======  ========  ========  ==================================

Five units are more than 10 % over their budgets, and the block 16.8 %
over its own. The reasons are in section 1.10 of the Riffle-RDC Frontend
and Equalizer Microarchitecture, section 7 of the Riffle-RDC Timing Recovery
Unit note, section 9 of the Riffle-RDC Output Buffer Microarchitecture,
section 9 of the Riffle-RDC Register Block and Clock Crossings note and
section 4 of the Riffle-RDC Framer and Sequencer Datasheet. The budgets of
the four smaller units are the rounded figures of the datasheet. The counts
leave out the 50 macros (41 in the SOVA, 9 in the output buffer).

4. Layout
=========

4.1 Unit runs
-------------

The whole block, about 620,000 cells after synthesis (section 3), is beyond
the build machine's memory for layout, so it is laid out unit by unit.
``make pnr UNIT=<unit>`` runs the stock flow from synthesis to the final
report on one module, with ``DESIGN_NAME`` set to that module and the same
``syn/config.mk`` and ``syn/constraints.sdc`` as the whole block. It then
loads the finished unit with its extracted parasitics (OpenRCX) and fails
unless every net is routed, the router reports no DRC violation, and no
setup or hold slack is negative at the WC or the BC corner. Every run uses
40 % core utilization and a placement density of 0.55 unless section 4.3
says otherwise.

A unit too large for the machine is laid out by its submodules. The
equalizer is taken as its window, one FIR lane, slicer, LMS and DC trim
(``rfl_eq_*``), and the timing unit as its zero-phase start and
least-squares solve, sub-filters, Horner stages, NCO, repacker, phase
detector, normalization (SNR, pattern and code), loop filter and lock
detector (``rfl_tim_*``). ``make pnr`` also accepts the shell
``rfl_equalizer_4lanes``, which sets the configuration to the four-lane
parameter build, and a shell under ``syn/`` named after the unit is added to
the file list of that run only. The SOVA is taken as one engine and its
three shared parts, because its engines are identical. A submodule laid out
alone takes the port budget of section 4.2 on inputs that come straight from
a register of the next submodule, so its figures are pessimistic there.

4.2 Interface budgets
---------------------

Each unit run bounds its interface with the port delays of section 2.1. An
input is taken to arrive 750 ps after the ``clk`` edge at the latest and
125 ps at the earliest, and an output must settle 750 ps before the next edge
(1,500 ps and 250 ps for ``pclk`` ports). A path from an input straight to an
output has the remaining 40 % of the period.

In a unit run these times count from the clock at the flops of the
neighbouring unit. Those flops are taken to sit behind a clock tree of about
the same insertion delay as the unit's own, so the port delays refer to a
virtual clock (``clk_port``, ``pclk_port``) of the same period whose latency
is that of the unit's tree. The latency is given as an early and a late
figure. OpenSTA takes the early figure for an input's earliest arrival and
for an output's setup requirement, and the late figure for an input's latest
arrival and for an output's hold requirement. The early figure is the first
sink of the unit's tree at the BC corner and the late figure the last sink
at the WC corner, so both corners see the full spread. This costs the
difference between the two figures in hold margin at unit inputs and in
setup margin at unit outputs, both at the WC corner. Before clock-tree
synthesis the real clock carries the late figure as its ideal latency, which
the propagated tree replaces.

The virtual clock is the usual way to carry this latency in OpenSTA. With a
propagated clock, a port delay is launched or captured at the clock edge at
the port plus the clock's source latency, so the unit's own tree delays its
flops and not its ports. The options ``-network_latency_included`` and
``-source_latency_included`` of ``set_input_delay`` only keep a latency out
of a port delay, and ``write_sdc`` drops ``-network_latency_included``,
while the flow rewrites the constraints after every stage. The latency of
the virtual clock is a source latency (``set_clock_latency -source -early
-late``). Clock-tree synthesis marks every clock propagated, the virtual one
included, and drops any network latency set on it, which left a first run
with port delays on the port edge again and the same 134 hold buffers as
before. A source latency is kept through every stage.

The latencies set in ``syn/constraints.sdc`` are listed in the following
table. A unit that is not listed, and the whole block, keep their port
delays on the clock edge at the port. The check of ``make pnr`` prints the
first and last sink of each tree at both corners, which gives the figures
for a unit from any earlier run of it.

==================  =======  ==========  =========  ==========================================
Unit (``UNIT``)     Clock    Early (ps)  Late (ps)  Source
==================  =======  ==========  =========  ==========================================
``rfl_framer``      ``clk``  65          160        routed tree, 66.4 ps (BC) to 157.4 ps
                                                    (WC), ``make pnr UNIT=rfl_framer``
``rfl_sequencer``   ``clk``  83          202        routed tree, 82.5 ps (BC) to 201.9 ps
                                                    (WC), first run of ``make pnr
                                                    UNIT=rfl_sequencer``
``rfl_outbuf``      ``clk``  164         408        routed tree, 163.9 ps (BC) to 407.5 ps
                                                    (WC), a run of ``make pnr
                                                    UNIT=rfl_outbuf`` without the entry
==================  =======  ==========  =========  ==========================================

The runs check each side of a path between two units against the budget that
the other side assumes, not the joined path. The driving unit's part is
checked against 70 % of the period, as is the receiving unit's part, so the
joined path fits one period only where one side stays within 30 %. The joined
paths are timed by ``make synth`` before placement (section 3). A hold check
at a unit input assumes that the driving unit changes its output no earlier
than 125 ps after the clock at its flops, which no unit run checks.

As read from the RTL, no top-level input reaches the logic of a second unit
within the clock. ``tready`` ends at the output buffer's flops (section 2 of
the Riffle-RDC Output Buffer Microarchitecture) and ``rd_gate_i`` at the
sequencer's (section 1.1 of the Riffle-RDC Framer and Sequencer Datasheet).
``adc_i`` is registered at the frontend input, the APB request stays in the
register block, and the resets come from the reset synchronizers.

4.3 Results
-----------

The units laid out are listed in the following table. Cells are those of the
unit's own synthesis in the run, macros not counted, and the utilization is
the core utilization after layout, macros included. Slacks are the worst of
each check, in ps, and the last column gives the buffers that hold repair
added. Every unit in the table has every net routed and no router DRC
violation, and every unit passes except the output buffer, which fails its
hold check at the BC corner (below).

===========================  =======  =====  ========  =======  ========  =======  ========
Unit (``UNIT``)              Cells    Util.  Setup WC  Hold WC  Setup BC  Hold BC  Hold buf
===========================  =======  =====  ========  =======  ========  =======  ========
``rfl_frontend``             17,753   42 %   +706.7    +37.5    +1,287.8  +25.2    791
``rfl_sova_engine``          28,188   43 %   +681.0    +56.0    +855.1    +5.6     2,225
``rfl_sova_side_fifo``       352      43 %   +1,185.3  +10.9    +1,409.0  +2.4     0
``rfl_sova_collect``         510      24 %   +1,366.4  +29.7    +1,471.2  +29.0    0
``rfl_sova_dispatch``        746      45 %   +1,113.9  +20.4    +1,429.7  +16.9    321
``rfl_framer``               4,390    43 %   +534.3    +33.0    +855.6    +26.6    0
``rfl_outbuf``               15,205   51 %   +250.8    +67.6    +965.0    -22.4    726
``rfl_sequencer``            7,097    27 %   +427.1    +37.9    +679.4    +35.4    0
``rfl_tim_zps``              29,718   41 %   +364.8    +62.5    +1,151.4  +26.3    457
``rfl_tim_lsq``              22,625   40 %   +380.1    +40.4    +1,144.0  +45.1    31
``rfl_tim_subfilt``          8,817    43 %   +1,195.7  +25.4    +1,507.2  +28.4    196
``rfl_tim_horner``           23,007   41 %   +1,103.3  +38.6    +1,516.4  +23.3    356
``rfl_tim_nco``              5,332    42 %   +671.7    +28.1    +1,249.0  +32.3    2
``rfl_tim_repack``           2,718    41 %   +1,113.5  +12.9    +1,460.7  +38.2    158
``rfl_tim_pd``               15,503   41 %   +167.0    +38.6    +699.9    +30.7    255
``rfl_tim_pattern``          5,579    42 %   +525.8    +12.2    +1,184.3  +30.8    0
``rfl_tim_snr``              6,855    41 %   +832.7    +22.0    +929.8    +30.6    1
``rfl_tim_norm``             200      48 %   +1,312.4  +51.4    +1,555.1  +50.6    0
``rfl_tim_loop``             1,869    42 %   +334.4    +64.2    +1,127.4  +52.9    0
``rfl_tim_lock``             481      44 %   +842.3    +67.5    +1,341.1  +40.7    0
``rfl_eq_window``            437      52 %   +945.2    +49.0    +975.3    +47.9    0
``rfl_eq_fir_lane``          7,907    41 %   +832.7    +74.7    +1,336.2  +58.9    0
``rfl_eq_slicer``            4,523    43 %   +1,154.9  +15.8    +1,490.1  +26.2    131
``rfl_eq_lms``               13,629   42 %   +545.2    +28.5    +791.5    +30.2    121
``rfl_eq_trim``              713      47 %   +730.2    +7.9     +887.0    +32.8    0
``rfl_regs``                 14,244   46 %   +97.5     +37.2    +723.1    +24.4    3
===========================  =======  =====  ========  =======  ========  =======  ========

The frontend, the sequencer, the zero-phase start, the phase detector, the
LMS and the DC trim were laid out on the present RTL, and the output buffer,
the register block, the least-squares solve and the SOVA's sideband FIFO,
collector and dispatcher on RTL that has not changed since. From the
frontend on, ``hold`` takes the sideband position that ``ta_en`` had, and
none of the units laid out earlier reads it. The SNR code has changed since
its layout only in the declaration of two signed arrays, and a Yosys
equivalence check proves it equal to the RTL laid out. Every other unit was
laid out from RTL that has not changed since. The layouts of the present RTL
ran beside a synthesis, other layouts and the CI run, and the zero-phase
start peaked at 8.6 GB in detailed routing on three threads. The worst setup
path of the register block at WC, +97.5 ps, ends at the descriptor output
``desc_o`` of the FIFO, whose read side now steps over an abort's
descriptors in one clock.

The framer is laid out with the port clocks of section 4.2 and has 5,961
routed nets. Hold repair found no violation and added no buffer. A run of
the same RTL with the port delays on the port edge, stopped during detailed
routing, had added 135 hold buffers (134 after clock-tree synthesis and 1
after global routing). The worst setup path at WC runs from ``frag_i`` to
``beats_left_q``. Its slack fell from +692.1 ps in the earlier layout to
+534.3 ps, because an input's latest arrival now counts the neighbour's
tree, against which the earlier run credited the unit's own tree of about
150 ps.

The sequencer has 2,802 port bits, more than the die edge holds at 40 %
or 25 % utilization, and pin placement stopped with PPL-0024. It is laid
out at 20 % core utilization.

The register block is laid out with both clocks, so its runs time the
crossings of section 2.2 against their 2,500 ps bound, and its resets
``rst_ni`` and ``prst_ni`` are timed as inputs of their own clocks.

The SOVA's sideband FIFO holds two fakeregfile_32x46 besides its cells. The
collector holds one fakeregfile_128x64, 33.6 um tall, which a core at 40 %
utilization cannot hold, so it is laid out at 20 %.

In the dispatcher, flops drive the write data of the two fakeregfile_128x64
of the ring directly, against the macro's 50 ps hold time. Its first run
failed the hold check at the BC corner by 8.4 ps at a write-data pin, because
the routed parasitics differed from the estimate that hold repair works from.
The dispatcher is laid out with a hold margin of 20 ps in the repair
(``HOLD_SLACK_MARGIN``), and the check itself is unchanged.

The output buffer holds nine fakeram7_2048x39 RAMs, each 20.3 um wide and
166.6 um tall, and has its own floorplan settings. At the common 2 um macro
halo the macro placer set the RAMs side by side along one edge with 4 um
gaps, and the platform's 2 um row halo leaves no placement row in such a gap.
A buffer that the resizer put on a long wire to two RAMs landed in
a gap, 89 um from the nearest row and beyond the 100-row reach of the
legalizer, and detailed placement stopped with DPL-0036. With a 10 um halo,
30 % core utilization and a core aspect ratio of 0.6 the unit was placed,
but detailed routing was stopped by the out-of-memory killer at 12.7 GB
while other jobs held about 9 GB of the machine. The output buffer is laid
out with a 5 um halo, 50 % core utilization and an aspect ratio of 0.65,
which leaves 6 um of rows in every 10 um gap and sizes the core (312 um by
202 um) to the row of RAMs.

The output buffer is laid out with the latency entry of section 4.2, taken
from the tree of an earlier run, and hold repair works to a 40 ps margin.
Every net is routed, with no DRC violation, and every check passes at the
WC corner, but the hold check at the BC corner fails by 22.4 ps at the output
``axis_req_o[46]``. That output comes straight from a flop. At BC its data
leaves the port 260.6 ps after the clock, against the 283 ps that the entry
requires (the late figure of 408 ps less the 125 ps earliest hold), because
the unit's own tree reaches its sinks from 178.2 ps (BC) to 378.4 ps (WC)
and the late figure is that of the WC corner. With no margin, a first run
of the same RTL failed the same check by 25.4 ps at ``stat_o[2]``. The miss
is listed among the project's known issues. Detailed routing took 24 minutes
and peaked at 15.0 GB on four threads, and a run beside two other layouts
and the test runs was stopped by the kernel for memory in detailed routing.

4.4 Units not laid out
----------------------

The following are not laid out. Every unit named here, other than the whole
block, is accepted by ``make pnr``.

=============================  ==================================================
Unit                           Reason
=============================  ==================================================
whole block (``rfl_rdc``)      beyond the build machine's memory
``rfl_equalizer_4lanes``       not run, the submodules take its place
=============================  ==================================================

The shells of the timing unit, the equalizer and the SOVA, with the timing
unit's delay line, are not laid out as such, and neither the equalizer at
eight lanes nor the timing unit is laid out whole.

5. Gate-level simulation
========================

The netlist written by ``make synth`` is simulated at zero delay with the
platform's RVT cell models (``verilog/stdcell``, with ``empty.v``) and the
macro models of the testbench. The netlist is taken from the synthesis
results in the build folder, or from ``GLS_NETLIST``, and every target stops
with a message when it is missing. The targets are listed in the following
table. None of them is part of ``make ci``.

==================  ==========================================  ==============
Target              Run                                         Simulator
==================  ==========================================  ==============
``make gls-reset``  whole netlist from X through reset          Icarus Verilog
``make gls-test``   ``main_4k`` with eight units as gates       Verilator
``make gls-top``    ``main_4k`` on the whole netlist            Verilator
==================  ==========================================  ==============

5.1 Reset from X
----------------

``make gls-reset`` loads the whole block into Icarus Verilog 13. Every
flop, latch and macro word starts unknown, and so do both resets. The inputs
are held idle from time zero, with zero ADC samples, the read gate low,
``tready`` high and no APB transfer. Both resets are asserted at 1 ns, held
for 8 cycles of each clock and released, ``presetn_ni`` on the next
``pclk_i`` edge after ``rst_ni``. After a further 256 ``clk_i`` cycles every
control output is sampled on each of 64 ``clk_i`` cycles and must be 0 or 1
on all of them. The control outputs must then hold their reset values of
section 7.1 of the Riffle-RDC Interface Datasheet (``tvalid`` low, ``pready``
high, ``irq_o`` low), and a read of ID must return 0x52464C01 without
``pslverr``. The data outputs ``tdata`` and ``prdata`` are reported and not
checked, because no transfer is under way.

The outputs are listed below by class.

==========  ========================================================  ================
Class       Bits                                                      Check
==========  ========================================================  ================
control     ``tvalid``, ``tlast``, ``tuser[3:0]``, ``pready``,        known, reset
            ``pslverr``, ``irq_o``                                    value
data        ``tdata`` (48 bits), ``prdata`` (32 bits)                 reported
==========  ========================================================  ================

The results of ``make gls-reset`` on the netlist of section 3 are given in
the following table.

==========================================  ==================================================
Figure                                      Result
==========================================  ==================================================
cells simulated                             620,036 standard cells and 50 macros, whole block
simulated time                              369 ``clk_i`` cycles (95 ``pclk_i`` cycles)
control outputs                             all 9 known from the first ``clk_i`` cycle of
                                            reset, and at their reset values after it
data outputs                                ``tdata`` 48 bits unknown, ``prdata`` 32 bits
                                            unknown while idle
first APB read                              ID 0x52464C01, ``pslverr`` low
compile, Icarus                             43 s, 6.7 GB
run                                         68 s, 2.4 GB
result                                      passes
==========================================  ==================================================

With ``rst_ni`` held unknown instead of asserted, the same bench reported
``tvalid``, ``tlast`` and ``tuser`` unknown on every sampled cycle and
failed, on the netlist of an earlier synthesis.

5.2 One top-level case on unit netlists
---------------------------------------

``make gls-test`` runs one case of the top-level testbench (``GLS_CASE``,
by default ``main_4k``) in Verilator, built as the tool notes describe for a
netlist (``--timing``, ``--x-initial unique``, ``--x-assign unique``, run
with ``+verilator+rand+reset+2``). The case is planned, generated and checked
by the same case runner as ``make test-top``, so it must pass its own
scoreboard, with every sector right and no bit error, and the bound FIR
output check.

The testbench is not changed. Each unit that runs as gates is replaced by a
shell of the same name, parameters and struct ports under ``dv/gls/units``,
which holds the unit's module from the hierarchical netlist. The netlist
modules are cut out by ``syn/gls_units.awk``. The units run as gates by
default are listed in the following table, with the cell counts of the
netlist of section 3.

=======================  ==========  ===========================================
Unit (``GLS_UNITS``)     Cells       Note
=======================  ==========  ===========================================
``rfl_frontend``         18,164      the gain probe binds to the shell
``rfl_equalizer``        82,528      the FIR output check binds to the shell,
                                     with its lanes, slicer, LMS and trim
``rfl_framer``           4,107       with ``rfl_framer_sync``
``rfl_outbuf``           15,421      with ``rfl_ob_data``, 9 fakeram7_2048x39
``rfl_sequencer``        7,111
``rfl_regs_file``        9,312       with ``rfl_regs_cfg``
``rfl_regs_counters``    1,095
``rfl_regs_snapshot``    2,931
total                    140,669
=======================  ==========  ===========================================

The testbench's FIR output check reads the trim of each input word
(``trim_used``) and its gain probe reads the gain accumulator
(``gain_acc_q``), both inside the RTL. The equalizer shell takes the trim
from the ``trim_used_o`` port of the netlist's trim module, and the frontend
shell takes the gain from the inverted outputs of the accumulator flops.
The gain is a hierarchical reference to cell names of the netlist, so a
synthesis that renames those flops stops the build rather than the check.

The timing unit, the SOVA and the top level run as RTL. The timing unit
stays RTL because the testbench's timing probe binds to its internal
signals. Synthesis dissolves ``rfl_regs`` into the top level, so its
descriptor FIFO (a module of its own in the netlist), synchronizers and
command toggles stay RTL while its three submodules run as gates.

In Verilator the three sequential cells of the netlist (DFFHQx4,
DFFASRHQNx1 and ICGx1) take the plain models of
``dv/gls/rfl_gls_seq_cells.sv`` in place of the platform's UDP models, and
every combinational cell keeps its platform model. With the UDP models
``main_4k`` failed on the FIR output check from ``clk_i`` cycle 1,925 with
no sector sent. A lockstep comparison of the equalizer netlist against its
RTL, run by hand outside the make targets, found the netlist one clock ahead
on most output bits with the UDP models and no difference with the plain
models. Icarus runs keep the platform models.

The results on the netlist of section 3 are given in the following table.

==========================================  ==================================================
Figure                                      Result
==========================================  ==================================================
case                                        ``main_4k``, seed 4101, one read of 6 sectors of
                                            4,096 bits
cells simulated                             140,669 standard cells and 9 macros as gates
                                            (the eight units above), the rest as RTL
simulated time                              10,494 ``clk_i`` cycles
Verilator build                             484 s, 3.0 GB
case, with planning and waveform            2.8 s, 0.2 GB
sectors                                     6 of 6 right, 24,576 bits checked, 0 bit errors
FIR output check                            7,382 words checked, no lane differs
result                                      passes
==========================================  ==================================================

5.3 One top-level case on the whole netlist
-------------------------------------------

``make gls-top`` runs ``main_4k`` (``GLS_TOP_CASE``) through the same case
runner on the whole netlist, every unit as gates. The netlist's top is
renamed and wrapped in the shell ``dv/gls/rfl_rdc_gates.sv``, which keeps the
name, parameters and struct ports of ``rfl_rdc``.

Before Verilator reads it, Yosys expands every cell instance into the
expressions of its model inside the unit module that holds it, with the
combinational models of the platform (their specify blocks and UDP tables
cut, since neither is used) and the sequential models of section 5.2. The
unit modules, their port names and the macros stay as they are. With the
cell instances kept, Verilator had not finished after 23 minutes at 6.5 GB,
when it was stopped to free memory for the expanded build. Verilator runs
with ``-O1`` and the C++ is compiled with ``-O0`` on two jobs, under a limit
of 90 minutes (``GLS_TOP_LIMIT``).

The testbench's timing, gain and sync-mark probes bind to ``rfl_timing``,
``rfl_frontend`` and ``rfl_framer``, which the whole netlist does not
contain, so all three are left out of this run. ``main_4k`` checks nothing
that needs them. The FIR output check binds to the netlist's equalizer
module through ``dv/gls/rfl_gls_fir_check.sv``, which feeds it from the
equalizer's ports alone. The trim of an input word leaves on ``trim_o`` 5
clocks after the word enters, so the input words are delayed by 5 clocks to
meet their trim. In a run by hand outside the make targets, this adapter
was bound to the RTL equalizer beside the testbench's own check, and
``main_4k`` passed with neither check finding a difference.

The results on the netlist of section 3 are given in the following table.

==========================================  ==================================================
Figure                                      Result
==========================================  ==================================================
case                                        ``main_4k``, seed 4101, one read of 6 sectors of
                                            4,096 bits
cells simulated                             620,036 standard cells and 50 macros, whole block
simulated time                              10,494 ``clk_i`` cycles
cell expansion, Yosys                       178 s, 8.5 GB
Verilator build                             812 s, 10.2 GB (elaboration 114 s, conversion
                                            454 s, C++ 195 s)
case, with planning and waveform            32 s, 0.2 GB
sectors                                     6 of 6 right, 24,576 bits checked, 0 bit errors
FIR output check                            7,446 words checked, no lane differs
timing, gain and sync-mark probes           not bound
result                                      passes
==========================================  ==================================================

A first build of an earlier netlist with the FIR output check connected to
no trim failed the check on every lane of every word while the sectors came
out right, which shows that the check reaches the netlist's outputs.

5.4 Not run
-----------

The following were not run.

* The whole netlist in Verilator with its cell instances kept, past the 23
  minutes above.
* A top-level case with the timing probe on gates, and any case that needs
  it (lock, jitter and slip figures).
* Any case other than ``main_4k``, and any build other than the default.
* Simulation with delays (SDF) and simulation of a routed netlist.
