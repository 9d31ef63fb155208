==========================================
Riffle-RDC Framer and Sequencer Datasheet
==========================================

1. Sequencer
============

The sequencer (``rfl_sequencer``) watches ``rd_gate_i`` at the frontend,
pops descriptors, drives the word sideband, captures the configuration and
keeps the in-flight queue that hands fragments to the framer. It also
collects the aborts of the channel and counts finished reads. In this
document cycle *t* is the clock in which ``rd_gate_i`` is first sampled high
for a fragment (the rise).

1.1 Front half
--------------

At a rise while ``enable_i`` is set, the front half takes one of the actions
in the following table, in priority order. The decision is taken in cycle
*t*, and ``desc_pop_o`` is asserted from a register in cycle *t* + 1 for
every action that pops, so ``rd_gate_i`` reaches no other unit within the
clock. In cycle *t* + 1 the FIFO still shows the popped descriptor. A
descriptor FIFO reset in cycle *t* + 1 drops the pop.

=====================================================  =====  ========  =========================
Condition at the rise                                  Pop    Fragment  Event
=====================================================  =====  ========  =========================
no descriptor, no read active                          no     ignored   NO_DESC
no descriptor, read active                             no     ignored   NO_DESC, read aborted
discard state, descriptor without ``restart``          yes    ignored   DISCARD
no read active, descriptor without ``first``           yes    ignored   DISCARD
queue full or reads limit, no read active              no     ignored   NO_DESC
queue full or reads limit, read active                 no     ignored   NO_DESC, read aborted
otherwise                                              yes    accepted
=====================================================  =====  ========  =========================

The reads limit applies to a descriptor that would start a read (section
1.8). With a full queue or at the limit and no read active the descriptor
stays in the FIFO. With a read active, the NO_DESC abort of the next clock
flushes it with every other descriptor that the channel sees. A
rise in the cycle of an abort is judged in the state that the abort leaves,
that is with no read active and in the discard state, so a ``restart``
descriptor can be accepted in that cycle. The FIFO already shows the first
descriptor after the flushed ones then (section 1.5), which after an abort
raised here is none. An accepted descriptor with ``first`` or ``restart``
starts a read and leaves the discard state. A read stays active at the
front half until a descriptor with ``last`` is accepted. A ``first``
descriptor accepted while a read is active starts the new read, and the
framer then ends the old one as aborted (section 2.5). No event is raised
for this case.

With ``enable_i`` low a rise does nothing.

1.2 Sideband
------------

``side_o`` is registered. In cycle *t* + 1 it describes the ``adc_i`` word
of cycle *t*. The schedule count is 0 for the rise word and grows by P for
each later word of the fragment. It saturates above 65,535, so the flags
driven by large counts stay stable. The flags are set as in the following
table, and every field is zero while ``rg`` is zero.

=========  ====================================================================
Bit        Value for a word of an accepted fragment
=========  ====================================================================
``rg``     1 from the rise word to the last word with ``rd_gate_i`` high
``rise``   1 on the rise word
``first``  1 for every word of a fragment that started a read
``pre``    count < ACQ_TRACK
``dft``    ACQ_DFT_START <= count < ACQ_DFT_END
``lms``    count >= ACQ_LMS
``ta_en``  count >= ACQ_TA
``ta``     always 0 (set by the frontend)
=========  ====================================================================

For the rise word of a fragment that starts a read, the flags are compared
with ``cfg_regs_i`` because that is the value being captured.

1.3 Configuration capture
-------------------------

``cfg_o`` loads ``cfg_regs_i`` at the end of cycle *t* of an accepted
fragment that starts a read, so the new copy is valid together with the rise
word at the frontend. At reset ``cfg_o`` holds
``rfl_reg_pkg::run_cfg_reset(Cfg.fir_taps)``. No other event changes it.

1.4 In-flight queue
-------------------

The queue (``rfl_seq_inflight``) holds ``Cfg.inflight_depth`` descriptors in
flops. An accepted descriptor is pushed in cycle *t* and shows at
``frag_o`` from cycle *t* + 1. The framer pops the head when it sees the rise
word of that fragment.

An abort does not remove entries. It marks every held entry as flushed, and
a flushed head reads as all zero on ``frag_o``, so a fragment length of zero
identifies it. The framer still pops it at the matching rise and ignores the
fragment. Keeping the entries is what keeps each pop aligned with its rise,
because the rise words of flushed fragments are still in the datapath. The
mark also applies combinationally in the cycle of the abort, so the framer
cannot start a flushed fragment in that cycle. An entry pushed in the cycle
of an abort is not marked.

The queue limits how many accepted rises can be between the frontend and
the framer at once. A read format whose fragments are shorter than a quarter
of the datapath latency can fill it, and the next rise then sees a full
queue (section 1.1).

1.5 Aborts
----------

An abort is taken in the cycle in which one of the following holds.

=====================  ===============================================================
Source                 Condition
=====================  ===============================================================
framer failure         ``frag_done_i`` with SYNC_TIMEOUT or RG_DROP
``abort_cmd_i``        a read is active (``busy_o``) or ``abort_count_i`` is above the
                       number of pops in flight
``preset_abort_i``     a read is active (``busy_o``)
``rate_err_i``         a read is active (``busy_o``)
NO_DESC in a read      one cycle after the rise that found no descriptor
=====================  ===============================================================

In the cycle *c* of an abort, ``abort_o`` is asserted unless the framer
reported the failure itself, every in-flight entry is marked flushed, and
the unflushed ``first`` entries are counted as finished reads. From *c* + 1
the front half is in the discard state with no read active.

The abort also flushes the descriptors that the FIFO holds at the abort,
and no others. The FIFO removes them itself in cycle *c* and already shows
the descriptor after them (Riffle-RDC Register Block and Clock Crossings,
section 7). For ``abort_cmd_i`` these are the descriptors before the mark of
the ABORT write, and ``abort_count_i`` gives their number, counting a head
whose pop leaves in cycle *c*. For the aborts raised here the sequencer
asserts ``desc_flush_o`` in cycle *c*, and the FIFO removes every descriptor
that its read side sees. When both meet in one cycle, the FIFO goes to the
farther of the two points. The presetn abort flushes nothing itself,
because the FIFO reset that comes with it has emptied the FIFO.
Descriptors pushed after the abort stay in the FIFO and are handled by the
discard state.

A pop that leaves in cycle *c* removes the head shown in *c* - 1. When the
flush moves the head, which it does for every abort raised here and for a
command with a non-zero ``abort_count_i``, the FIFO takes that pop as one
of the removed descriptors. The popped descriptor was already counted by
the front half, so it does not leave through the drop port.

Several sources in one cycle make a single abort. Sources in consecutive
cycles repeat the actions harmlessly.

1.6 Finished-read count
-----------------------

``reads_finished_o`` counts finished reads modulo 256. It increments in the
cases of the following table, several of which can add in the same clock.

===========================================================  ==================================
Case                                                         Increment
===========================================================  ==================================
a popped ``first`` descriptor is discarded                   1
an abort marks in-flight entries                             number of ``first`` entries marked
``read_end_i`` of a read popped since the last FIFO reset    1
===========================================================  ==================================

A ``first`` descriptor that the FIFO removes for an abort never reaches the
sequencer. The register block adds it to this count (Riffle-RDC Register
Block and Clock Crossings, section 6).

The framer pops a read's ``first`` fragment before that read can end, and
reads end at ``read_end_i`` in the order they were popped. The sequencer
counts popped reads that have not ended. When ``desc_rst_i`` is active, all
of them become stale, and so do the in-flight entries. The next ``read_end_i``
pulses, one per stale read, are not counted, and stale ``first`` entries are
not counted when flushed. While ``desc_rst_i`` is active the count is held at
zero.

``busy_o`` is high while a read is active at the front half, while the queue
holds an unflushed entry, or while a popped read has not ended.

The output buffer raises ``read_end_i`` from its own registers, one clock
after the ``tlast`` handshake of the read's last sector. The finished count
and ``busy_o`` therefore change two clocks after that handshake, and the
configuration lock opens one clock later than it would with an end taken at
the handshake. No other logic here depends on that clock.

1.7 Events
----------

``event_o`` is registered, so each bit pulses in the cycle after its cause.
The bits are set as in the following table. ``ta`` and ``overflow`` are
always 0 here.

================  ================================================================
Bit               Cause
================  ================================================================
``read_done``     ``read_end_i`` without ``read_end_aborted_i``
``no_desc``       no usable descriptor, a full queue or the reads limit
``discard``       a descriptor was popped and discarded at a rise
``sync_timeout``  ``frag_done_i`` with SYNC_TIMEOUT
``rg_drop``       ``frag_done_i`` with RG_DROP
``rate_err``      ``rate_err_i``, whether or not a read was aborted
``cmd_abort``     ``abort_cmd_i`` or ``preset_abort_i`` while an abort is possible
================  ================================================================

Each bit stands for at most one occurrence. This holds because there is one
rise, one descriptor pop, one framer report and one ``read_end_i`` per clock
at most. The same bit can pulse in consecutive clocks (READ_DONE of two
reads whose ends fall in consecutive clocks, for example), so the event
logic downstream must register every pulse.

1.8 Open reads
--------------

A read is open from the acceptance of its ``first`` descriptor until
``read_end_i`` reports its end, or until an abort marks its entry in the
queue. The open count is the popped reads that have not ended plus the
unflushed ``first`` entries of the queue (``live_firsts_o``). In the cycle
of an abort the queue entries are left out, because the abort finishes
them. A rise whose descriptor would start a read (``first``, or ``restart``
in the discard state) while ``Cfg.reads_waiting`` reads are open is handled
as one with a full queue. The count of popped reads is not cleared by a FIFO
reset, so reads that began before the reset still count until they end. An
assertion checks that the open count never exceeds ``Cfg.reads_waiting``.

2. Framer
=========

The framer (``rfl_framer``) searches for the sync mark, aligns the data to
the first data bit and writes beats, sector closes and read ends to the
output buffer. It works only on words with ``valid_i`` high, so gaps in the
stream do not disturb it.

2.1 Pipeline
------------

The framer has three stages. The following table gives them for a word at
``valid_i`` in cycle *t*.

=======  =========  ================================================================
Stage    Cycle      Work
=======  =========  ================================================================
1        *t*        hard decisions, history, Hamming distance per lane, input register
2        *t* + 1    window, match, state, counters, aligner, operation select
3        *t* + 2    LLR erasure, output register
=======  =========  ================================================================

``ob_valid_o`` for a word's operation is high in cycle *t* + 3, which is the
latency of 3 clocks. ``frag_pop_o`` is combinational in cycle *t* + 1 for a
rise word. ``frag_done_o``, ``frag_status_o``, ``sync_found_o`` and
``sync_errs_o`` are registered and show in cycle *t* + 2. ``sync_errs_o``
holds its value until the next match.

2.2 States
----------

The framer has the following states.

===============  =================================================================
State            Meaning
===============  =================================================================
``StIdle``       no fragment. A rise word pops the queue head
``StSync``       searching for the mark
``StData``       writing beats. Counts the fragment's FRAG_BITS/P beats
``StPad``        waiting for the word with ``rg`` low. Also used for ignored fragments
===============  =================================================================

A rise word in ``StIdle`` or ``StPad`` pops the head. The fragment is started
(``StSync``) if the head is not flushed and is either ``first`` or continues
an open read. Otherwise it is ignored in ``StPad``. The search runs on the
rise word itself.

2.3 Sync search
---------------

Bit position 0 is lane 0 of the rise word, and positions count P per valid
word. In each word, lane *j* is a candidate for the mark's last bit. Its
distance is the number of mismatches between the last SYNC_LEN hard
decisions ending at lane *j* and the last SYNC_LEN bits of SYNC_PATTERN,
where pattern bit 0 is the mark's last bit. The hard-decision history runs
across every valid word, so a mark that starts before the rise word is still
compared. The distance saturates at 3, and a distance of 3 never matches.

A candidate matches if its distance is at most SYNC_TOL and its position *b*
satisfies SYNC_WIN_START <= *b* < SYNC_WIN_END. The lowest matching lane of
the word wins and ``sync_found_o`` pulses with its distance. If the word
that holds position SYNC_WIN_END - 1 has no match, the fragment fails with
SYNC_TIMEOUT. That check is skipped on the rise word, so SYNC_WIN_END must
be above P.

2.4 Alignment and beats
-----------------------

If the mark ends in lane *m*, beat lane *i* takes bit *m* + 1 + *i* of the
pair formed by the mark word (lanes 0 to P - 1) and the next word (lanes P
to 2P - 1). Every later beat takes the same lanes of the next pair. A beat
is therefore written with the word that holds its last bit, one beat per
valid word. A fragment writes exactly FRAG_BITS/P beats, and the last one
returns the framer to ``StPad`` with ``frag_done_o`` and FragOk.

2.5 Sectors and read end
------------------------

The sector counter runs across the fragments of a read and restarts when a
``first`` fragment is started. The first beat of a sector carries ``sos``
and ``len_beats`` = SECTOR_BITS/P. The beat that completes SECTOR_BITS/P
beats carries ``eos``. Every operation carries ``len_beats``.

At the last beat of a ``last`` fragment the read ends in one of two ways.

* The beat completes a sector. It carries ``eos`` and ``read_end``.
* The beat is inside a sector. In the next clock an ``ObClose`` follows with
  ``trunc`` and ``read_end`` and without ``aborted``. This is a normal end
  and gives READ_DONE.

An aborted end of an open read is ``ObClose`` with ``trunc``, ``read_end``
and ``aborted`` when a sector is open, and ``ObEnd`` with ``read_end`` and
``aborted`` when none is. A sector is open from its ``sos`` beat until its
``eos`` beat or its close. The cases that end a read as aborted are listed
in the following table.

=====================================================  ===============  =====================
Case                                                   ``frag_done_o``  Next state
=====================================================  ===============  =====================
``rg`` low in ``StSync`` or ``StData``                 RG_DROP          ``StIdle``
no match at position SYNC_WIN_END - 1                  SYNC_TIMEOUT     ``StPad``
``abort_i``                                            none             ``StPad`` or ``StIdle``
a ``first`` fragment starts while a read is open       none             ``StSync``
=====================================================  ===============  =====================

A drop or timeout on a fragment writes nothing after the failing word. With
``abort_i`` in cycle *c*, the word in stage 2 in cycle *c* (at ``valid_i``
in *c* - 1) is not framed, and the close or end shows at ``ob_valid_o`` in
*c* + 2. A word in ``StSync`` or ``StData`` goes on to ``StPad`` (or to
``StIdle`` when it has ``rg`` low). If there is no open read, ``abort_i``
writes nothing.

At most one operation is written per clock. A pending normal close cannot
meet another operation because the read is already ended and the framer is
in ``StPad``.

2.6 Thermal asperity
--------------------

A beat lane is set to 0 when TA_ERASE is set and the word that held its bit
had ``ta``. A sector's TA flag is set if any beat of the sector took a bit
from a word with ``ta``. It is written on the ``eos`` beat or on the close.

3. Limits
=========

The design relies on the following, which register checks do not enforce.

* The read gate stays low for at least two clocks between fragments, so at
  least one word with ``rg`` low reaches the framer between two fragments.
  A rise word seen in ``StSync`` or ``StData`` is treated as RG_DROP of the
  running fragment, and the new entry is popped and ignored. An assertion
  flags it.
* SYNC_WIN_END is above P.

The in-flight queue needs no such limit. A rise that finds it full is taken
as one without a descriptor (section 1.1), so no more than
``Cfg.inflight_depth`` accepted fragments are ever between the frontend and
the framer.

4. Area
=======

Neither unit holds a macro. Their cell counts in ``make synth``, which
synthesizes the whole block at the default build, are given against their
budgets in Riffle-RDC Synthesis and Layout, section 3, and those of ``make
pnr``, which lays each unit out on its own, with the utilization after
layout in section 4.3 of that note. The sequencer is more than 10 % over its
budget because its captured configuration grew with the registers added
after the budget was set (the loop normalization, LLR_SCALE and ACQ_GEAR).
The captured configuration is now 1,353 flops with load enables, which
cost a multiplexer each on ASAP7.

The sequencer is laid out at 20 % core utilization, because its die edge
cannot hold its port bits at 40 % or 25 % (Riffle-RDC Synthesis and Layout,
section 4.3).
