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
macros, which are listed on their own. ``make synth`` writes the cells of
each unit against its area budget to ``cells.txt`` and the timing to
``sta.log``, both in its build folder. It fails when a unit is missing from
the netlist, when a setup slack at the slow corner, a clock-gate check or a
crossing bound is negative, or when a section of the report is missing.

The figures are listed in the following table. Slacks are at the slow corner
unless the row names the fast one.

==========================================  ==================================================
Figure                                      Result
==========================================  ==================================================
cells, whole block                          541,798
macros                                      9 fakeram7_2048x39, 38 fakeregfile_32x46,
                                            3 fakeregfile_128x64
worst setup slack                           +845.7 ps, SOVA branch metrics (``u_bm``)
worst setup slack, fast corner              +1,377.3 ps, sequencer ``reads_finished_o``
recursions: NCO, loop filter, ACS, LMS,     +1,394.4, +1,264.0, +1,293.7, +1,096.7 and
output buffer pointers                      +1,851.7 ps
clock gates                                 37 ICGx1_ASAP7_75t_R, no latch
clock gate enable, setup                    +1,660.1 ps, +2,179.3 ps at the fast corner
clock gate enable, hold                     +114.3 ps, +52.4 ps at the fast corner
worst crossing, ``clk`` to ``pclk``         +2,333.0 ps against the 2,500 ps bound, into the
                                            descriptor FIFO's read-pointer synchronizer
worst crossing, ``pclk`` to ``clk``         +1,626.2 ps against the 2,500 ps bound, from a
                                            descriptor FIFO entry into the sequencer
==========================================  ==================================================

The budget of each unit is set in section 9 of the Riffle-RDC Interface
Datasheet, and a unit more than 10 % over it carries the reason in its
microarchitecture note. The cells and the worst setup slack of each unit at
both corners are given below, with the worst endpoint at the slow corner.

===============  ========  ========  =======  ========  ========  ==================================
Unit             Budget    Cells     Growth   WC (ps)   BC (ps)   Worst endpoint, WC
===============  ========  ========  =======  ========  ========  ==================================
frontend         16,184    17,361    +7.3 %   +1,265.7  +1,743.7  ``agc_error_q``
timing           64,406    75,887    +17.8 %  +966.8    +1,764.6  phase detector ``prod_a_q``
equalizer        75,287    77,209    +2.6 %   +905.3    +1,730.7  product pad register
SOVA             343,925   340,689   -0.9 %   +845.7    +1,742.5  branch metric ``error_q`` of an
                                                                  engine
framer           4,300     4,248     -1.2 %   +1,083.2  +1,820.0  ``sector_left_q``
output buffer    8,000     7,917     -1.0 %   +1,149.5  +1,464.6  prefetch data
registers        11,500    11,522    +0.2 %   +1,188.6  +1,478.2  descriptor FIFO read pointer
sequencer        5,700     5,624     -1.3 %   +966.1    +1,377.3  ``reads_finished_o``
top level                  1,341
ports                                         +1,598.4  +1,679.9  ``axis_req_o``
total            530,646   541,798   +2.1 %
===============  ========  ========  =======  ========  ========  ==================================

The timing unit is the only unit past its budget by more than 10 %, with the
reason in section 7 of the Riffle-RDC Timing Recovery Unit note. The budgets of
the four smaller units are the rounded figures of the datasheet. The counts
leave out the 50 macros (41 in the SOVA, 9 in the output buffer), which the
earlier counts of ``make synth`` included as cells.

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
``rfl_sova_engine``    26.5k     run, passes
``rfl_outbuf``         7.9k      run once, fails in detailed placement (DPL-0036),
                                 with 9 fakeram7_2048x39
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

One SOVA engine was laid out with ``make pnr UNIT=rfl_sova_engine`` from the
RTL before the equalizer's DC trim and the detector's tie rule, neither of
which touches the engine. Synthesis of the engine alone gave 26,491 cells
and 3,623 um² of cells. The results are given in the following table.

===========================================  ==========================================
Check                                        Result
===========================================  ==========================================
nets routed                                  all
router DRC violations                        0
setup slack, WC                              +655.1 ps (to ``fetch_o``)
hold slack, WC                               +58.8 ps
setup slack, BC                              +844.8 ps
hold slack, BC                               +2.4 ps (delay RAM write data)
core utilization after layout                43 %
===========================================  ==========================================

The output buffer was run once with ``make pnr UNIT=rfl_outbuf`` and stopped
in detailed placement with DPL-0036. The cause was not looked into.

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
cells simulated                             541,798 standard cells and 50 macros, whole block
simulated time                              369 ``clk_i`` cycles (95 ``pclk_i`` cycles)
control outputs                             all 9 known from the first ``clk_i`` cycle of
                                            reset, and at their reset values after it
data outputs                                ``tdata`` 48 bits unknown, ``prdata`` 32 bits
                                            unknown while idle
first APB read                              ID 0x52464C01, ``pslverr`` low
compile, Icarus                             49 s, 5.9 GB
run                                         78 s, 2.1 GB
result                                      passes
==========================================  ==================================================

With ``rst_ni`` held unknown instead of asserted, the same bench reports
``tvalid``, ``tlast`` and ``tuser`` unknown on every sampled cycle and fails.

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
``rfl_frontend``         17,361      the gain probe binds to the shell
``rfl_equalizer``        77,209      the FIR output check binds to the shell
``rfl_framer``           4,248       with ``rfl_framer_sync``
``rfl_outbuf``           7,917       with ``rfl_ob_data``, 9 fakeram7_2048x39
``rfl_sequencer``        5,624
``rfl_regs_file``        7,496
``rfl_regs_counters``    1,095
``rfl_regs_snapshot``    2,931
total                    123,881
=======================  ==========  ===========================================

The testbench's FIR output check reads the trim of each input word
(``trim_used``) and its gain probe reads the gain accumulator
(``gain_acc_q``), both inside the RTL. The equalizer shell takes the trim
from the D inputs of the first stage of the netlist's trim pipeline, and the
frontend shell takes the gain from the inverted outputs of the accumulator
flops. Both are hierarchical references to cell names of the netlist, so a
synthesis that renames those flops stops the build rather than the check.

The timing unit, the SOVA and the top level run as RTL. The timing unit
stays RTL because the testbench's timing probe binds to its internal
signals. Synthesis dissolves ``rfl_regs`` into the top level, so its
descriptor FIFO and synchronizers stay RTL while its three submodules run
as gates.

In Verilator the three sequential cells of the netlist (DFFHQx4,
DFFASRHQNx1 and ICGx1) take the plain models of
``dv/gls/rfl_gls_seq_cells.sv`` in place of the platform's UDP models, and
every combinational cell keeps its platform model. With the UDP models
``main_4k`` failed on the FIR output check from ``clk_i`` cycle 1,925 with
no sector sent. A lockstep comparison of the equalizer netlist against its
RTL, run by hand outside the make targets, found the netlist one clock ahead
on most output bits with the UDP models and no difference with the plain
models. Icarus runs keep the platform models.

The results of ``make gls-test`` on the netlist of section 3 are given in
the following table.

==========================================  ==================================================
Figure                                      Result
==========================================  ==================================================
case                                        ``main_4k``, seed 4101, one read of 6 sectors of
                                            4,096 bits
cells simulated                             123,881 standard cells and 9 macros as gates, the
                                            rest as RTL
simulated time                              9,788 ``clk_i`` cycles
Verilator build                             621 s, 2.6 GB
case, with planning and waveform            2.9 s, 0.2 GB
sectors                                     6 of 6 right, 24,576 bits checked, 0 bit errors
FIR output check                            6,678 words checked, no lane differs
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

The results of ``make gls-top`` on the netlist of section 3 are given in the
following table.

==========================================  ==================================================
Figure                                      Result
==========================================  ==================================================
case                                        ``main_4k``, seed 4101, one read of 6 sectors of
                                            4,096 bits
cells simulated                             541,798 standard cells and 50 macros, whole block
simulated time                              9,788 ``clk_i`` cycles
cell expansion, Yosys                       212 s, 7.5 GB
Verilator build                             872 s, 8.9 GB (elaboration 127 s, conversion
                                            501 s, C++ 195 s)
case, with planning and waveform            55 s, 0.2 GB
sectors                                     6 of 6 right, 24,576 bits checked, 0 bit errors
FIR output check                            6,730 words checked, no lane differs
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
