================================================
Riffle-RDC Register Block and Clock Crossings
================================================

1. Design
=========

The register block sits between the APB4 slave port in the ``pclk`` domain
and the channel in the ``clk`` domain. The register file, the interrupt and
the count of pushed reads are kept in ``pclk``. The counters, pending events
and the channel side of every crossing are kept in ``clk``. The block is
split into the modules listed below.

=======================  ======================  =====================================================
Module                   Domain                  Contents
=======================  ======================  =====================================================
``rfl_regs``             both                    crossings, command toggles, abort mark, presetn abort
``rfl_regs_file``        ``pclk``                APB slave, decode, checks, registers, IRQ
``rfl_regs_cfg``         ``pclk``                CFG registers, decode and field rules
``rfl_regs_counters``    ``clk``                 the six CNT_* counters
``rfl_regs_snapshot``    both                    status snapshot handshake
``rfl_cdc_fifo``         both                    descriptor FIFO with combined reset
``rfl_sync``             any                     level synchronizer, 2 flops by default
``rfl_reset_sync``       any                     reset synchronizer, 2 flops
=======================  ======================  =====================================================

2. APB access
=============

Every transfer is decoded in its setup phase. The address selects one
register and an array index, the read value is formed and registered, and
for a write the merged word (old value under the cleared strobes, ``pwdata``
under the set strobes) is checked against the field rules. The result of
these static checks is registered with the merged word, so ``prdata`` and
most of ``pslverr`` come from flops in the access phase.

The configuration lock and the FIFO state can change between the two
phases, so they are checked again in the access phase. The write is
committed at the end of the access phase only if no check refused it. The
checks are shown in the following table.

=============================================  ===========  =========================
Check                                          Phase        Registers
=============================================  ===========  =========================
unmapped, unaligned or array index past N      setup        all
write to an RO register                        setup        RO
field rule on the merged word                  setup        CFG
``pstrb`` not 0xF, bad descriptor fields       setup        DESC_PUSH
configuration lock closed                      access       CFG
FIFO full or in its combined reset             access       DESC_PUSH
=============================================  ===========  =========================

An address with ``paddr[1:0]`` other than zero is treated as unmapped.
``pprot`` is ignored. W1C and W1P bits are merged against zero, so the
registered word holds exactly the bits to clear or pulse. A snapshot that
sets an IRQ_STATUS bit in the same cycle as a W1C of that bit wins, so no
event is lost. ``irq_o`` is registered and follows IRQ_STATUS by one
``pclk`` cycle.

3. Clock crossings
==================

Every signal that crosses between ``clk`` and ``pclk`` uses one of the
mechanisms in the following table.

=========================  ==========  =================================  ======
Signal                     Direction   Mechanism                          Flops
=========================  ==========  =================================  ======
descriptors                p to c      ``rfl_cdc_fifo``, Gray pointers    3
FIFO reset request, echo   both        ``rfl_sync`` levels                2
CTRL.ENABLE                p to c      ``rfl_sync`` level                 2
ABORT, FIR_RELOAD,         p to c      one toggle each, ``rfl_sync``      2
CNT_CLEAR
ABORT mark                 p to c      held stable until the ABORT        0
                                       toggle is echoed
ABORT echo                 c to p      ``rfl_sync`` level                 2
snapshot request           c to p      toggle, ``rfl_sync``               2
snapshot acknowledge       p to c      toggle, ``rfl_sync``               2
snapshot data              c to p      held stable while the request is   0
                                       in flight
STATUS.CHAN_RESET          c to p      ``rst_ni`` level, ``rfl_sync``     2
CFG registers              p to c      sampled by the channel only at     0
                                       the capture, under the lock
=========================  ==========  =================================  ======

The Gray pointers pass one flop more than the reset request, so a side sees
its combined reset no later than the pointer change that the other side's
reset caused.

The read side steps its pointer on ``desc_pop_i``, which the sequencer
drives from a register one clock after the gate rise (Riffle-RDC Framer and
Sequencer Datasheet, section 1.1). ``desc_flush_i`` is not registered. The
sequencer decodes it from ``frag_done_i``, ``rate_err_i`` and a register,
and it moves the read head in the same clock, which the sequencer's front
half then reads back, so the path passes both units twice within one
clock. The Gray pointer and its synchronizer are still fed from registers
only.

4. Combined reset of the descriptor FIFO
========================================

Each side of the FIFO has a request flop that is set by its own reset and
held until the other side has echoed it back. A side is in its combined
reset while its own request is set, while it sees the other side's request,
or while it sees the echo of its own request. Its own reset asserts it
asynchronously, and the other side's reset asserts it through the two-flop
synchronizer, so it asserts synchronously in the running domain. While a
side is in its combined reset its pointer returns to zero and it refuses
pushes or pops.

The request is held for the whole round trip, so a reset pulse that is
shorter than a cycle of the other clock is not missed. Either side can leave
the combined reset first. By then both pointers are zero, and a side's view
of the other pointer has been zero for at least one cycle, so neither side
sees a pointer step backwards.

Inside the combined reset a side's view of the other pointer can still
change. After a short ``presetn_ni`` pulse, for example, the ``pclk`` side
can pick up the old read pointer before the ``clk`` side has cleared it. The
level and full flags of a side are therefore not valid during its combined
reset. DESC_LEVEL reads 0 and pushes and pops are refused then, and the
FIFO's range checks are disabled in the combined reset of the side they
check.

The following durations were measured once, in a simulation outside the
make targets that cannot be repeated, with ``pclk`` at 102.7 MHz and ``clk``
at 400 MHz. They are counted from the release of the synchronized reset and
include one cycle of the measuring monitor.

======================  ====================  ====================
Reset                   ``clk`` side ends     ``pclk`` side ends
======================  ====================  ====================
``rst_ni`` alone        9 to 15 ``clk``       13 to 16 ``clk``
``presetn_ni`` alone    3 ``pclk``            5 ``pclk``
======================  ====================  ====================

A DESC_PUSH whose setup phase falls in the first ``pclk`` cycle after either
reset is refused, and the next one is accepted.

5. Status snapshot
==================

The ``clk`` side captures a snapshot whenever the acknowledge it sees equals
its request, then toggles the request. The ``pclk`` side copies the snapshot
when the synchronized request differs from its acknowledge, then toggles the
acknowledge. The handshake runs continuously. A snapshot holds BUSY, LOCK,
SYNC_ERRS, the six counters, the finished-read count, the adapted taps and
the events collected since the last capture. At the clocks of section 4 a
new snapshot reaches ``pclk`` every 3 ``pclk`` cycles, so a value is at most
about 7 ``pclk`` cycles old when it is read.

Events are ORed into a pending register in ``clk`` and move into the
snapshot at its capture. If the combined reset cuts a snapshot off in
flight, its events are returned to the pending register and sent again,
which at worst sets an IRQ_STATUS bit twice. Pending events are cleared only
by ``rst_ni``, so the ABORT event of a ``presetn_ni`` abort reaches
IRQ_STATUS once the handshake restarts.

Both sides of the handshake stop and return to idle during the combined
reset. The ``pclk`` copy is cleared then, so STATUS, the counters and
FIR_ADAPT read 0 until the first snapshot after the reset, and no snapshot
taken before the reset can land after it. The counters are also cleared by
the combined reset, so a ``presetn_ni`` reset returns them to 0 like every
other register.

6. Configuration lock
=====================

The ``pclk`` side counts each accepted DESC_PUSH with ``first``. The channel
provides its count of finished reads on ``reads_finished_i``, and the
snapshot brings it to ``pclk``. The block adds the ``first`` descriptors
that the FIFO dropped for an abort (section 7), which the channel never
sees. It counts them in ``clk`` as they leave the FIFO and clears that
count with the combined reset. STATUS.CFG_LOCKED is the inequality of the
two 8-bit counts, taken combinationally, so a CFG write in the access phase
that follows a push already sees the lock. Snapshot latency can only keep
the lock closed longer, never open it early.

Both counts are cleared by the combined reset. The ``pclk`` count is cleared
in the register file and the copy of the finished count with the snapshot.
The channel must clear its own finished count while ``desc_rst_o`` is
asserted. The counts wrap at 256, which is far above the number of reads
that can be outstanding.

7. Commands and ``presetn_ni`` abort
====================================

CTRL.ABORT, FIR_RELOAD and CNT_CLEAR each flip a toggle in ``pclk``. In
``clk`` the synchronized toggles are compared with their previous value,
registered once more, and masked while ``desc_rst_o`` is asserted. A reset
of either domain alone moves a toggle or its synchronizer without a command,
and the mask drops that false edge because both resets raise the combined
reset first.

An abort flushes exactly the descriptors pushed before its ABORT write, so
the write carries a mark. In the ``pclk`` cycle after the write, the FIFO
write position is copied into the mark register and a separate abort
request toggle is flipped. The request toggle, not the register file's
toggle, crosses to ``clk``. The ``clk`` side copies the mark at the edge of
the synchronized toggle, and its registered toggle returns to ``pclk`` as
the echo. The mark register holds its value until the echo matches the
request, so it is stable whenever ``clk`` samples it.

An ABORT write while a request is in flight is held as a waiting request
with its own mark. A later write replaces that mark with its newer
position, which covers the earlier write as well. The waiting request is
sent once the echo arrives, so every ABORT write is covered by a command
whose mark lies at or after its own, and none is lost. An ABORT write
during the ``pclk`` side's combined reset is dropped, and a waiting request
is cleared by that reset, because the reset has emptied the FIFO and either
reset the channel or raised the presetn abort.

In the cycle of ``abort_cmd_o`` the FIFO skips to the mark. Its read side
drops every descriptor before the mark and already shows the one at the
mark, so the channel judges a gate rise in that cycle against it.
``abort_count_o`` gives the distance from the read position to the mark,
which is the number of descriptors dropped. Both positions are counted with
four bits more than the FIFO pointer (8 bits at the default depth), because
a flush of the channel can carry the read head past a mark still in flight,
and on the pointer's own width a head eight entries past the mark would
read as eight ahead of it. A negative distance or one above the FIFO depth
means that the read side has already passed the mark, and it drops nothing
and gives a count of 0. A descriptor pushed before the write whose pointer
has not reached the read side yet, because its synchronizer resolved a
clock later than that of the toggle, is dropped when it arrives.

In a cycle of ``desc_flush_i``, which the sequencer asserts for the aborts
that the channel raises, the read side drops every descriptor that it sees
and shows none. With ``abort_cmd_o`` in the same cycle the head goes to the
farther of the two points. A mark beyond the entries seen stays pending, and
the entries up to it are dropped as they arrive. A pop in the cycle of a
skip or flush removes the head of the cycle before, so when the head moves
the FIFO takes that pop as one of the dropped descriptors.

The head jumps, but the pointer that crosses to ``pclk`` must change one
Gray bit at a time. The read side therefore keeps a release pointer, which
follows the head one entry per ``clk`` cycle and alone crosses to the write
side. The dropped entries stay in memory until it has passed them, and the
write side sees them free up to eight ``clk`` cycles later. Each dropped
entry leaves through the FIFO's drop port as the release pointer passes it,
and the block counts the ``first`` ones (section 6). ``desc_count_o`` gives
the number of entries that the read side sees after a skip or flush, and 0
during its combined reset.

``preset_abort_o`` is a one-cycle pulse in ``clk`` at the rise of the FIFO's
view of the ``pclk`` reset request while ``rst_ni`` is released. It is raised
only by ``presetn_ni`` alone, and never when both domains are reset. It
pulses whether or not a read is active, and the sequencer decides whether a
read is aborted.

8. Reset values
===============

The register reset values come from ``run_cfg_reset`` and the reset
constants of the register package, and they equal the values of the
interface datasheet, section 6.2. The regs case of ``make test-top`` reads
every mapped register after reset and compares it with these values, apart
from STATUS and BRANCH_M, whose fields it checks on their own.

9. Area
=======

The register block synthesizes to 15,434 cells in ``make synth``, 34.2 %
over its budget of 11,500 (Riffle-RDC Synthesis and Layout, section 3):
8,217 in ``rfl_regs_cfg``, 2,931 in ``rfl_regs_snapshot``, 2,096 in the
descriptor FIFO ``rfl_cdc_fifo``, 1,115 in ``rfl_regs_file`` and 1,095 in
``rfl_regs_counters``. The growth is the configuration registers added
after that budget was set: the loop normalization (TIM_NORM, TIM_SNR_THRESH,
TIM_SNR_GAIN and the eight TIM_SLOPE words), LLR_SCALE and ACQ_GEAR, each
held in flops with load enables, which cost a multiplexer per bit on ASAP7,
and the wider read multiplexer. The descriptor FIFO grew by the flush that
drops an abort's descriptors in one clock, with its Gray pointer stepping,
and the abort mark compared on positions four bits wider than the FIFO
pointer.
