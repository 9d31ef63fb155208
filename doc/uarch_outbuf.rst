==========================================
Riffle-RDC Output Buffer Microarchitecture
==========================================

1. Design
=========

The output buffer (``rfl_outbuf``) takes the framer's operations at up to one
beat per clock with no backpressure and sends sectors on the AXI4-Stream port
under LDPC backpressure. It holds two sectors of the largest format in a
single-port RAM and keeps a small queue of sector records beside it. When the
RAM or the queue is full, the rest of the sector being written is refused and
the sector is padded with zero LLRs, so every sector that is opened still
leaves with its full length.

The unit has three parts:

* a beat FIFO (``rfl_ob_data``) made of an input register, a hold register,
  the RAM and a six-beat prefetch FIFO,
* the sector queue and the read-end records, which describe what the port
  must send and when a read has ended,
* the issue logic and the port register, which form the AXI4-Stream beats.

Stored beats leave the beat FIFO in order. The issue logic decides for each
port beat whether it is the next stored beat or a zero beat, so zero beats
never take space in the RAM.

2. Ports
========

The ports are given in the following table. ``Cfg`` is the build
configuration of the interface datasheet, section 2.

======================  =====  ==============================  ==================================
Port                    Dir    Type                            Description
======================  =====  ==============================  ==================================
``clk_i``               in     logic                           channel clock
``rst_ni``              in     logic                           reset, active low, asynchronous
``ob_valid_i``          in     logic                           framer operation valid
``ob_ctl_i``            in     ``rfl_ob_ctl_t``                operation and its sideband
``ob_data_i``           in     [P-1:0][5:0]                    LLRs of an ``ObBeat``
``axis_req_o``          out    ``axis_req_t``                  tvalid, tdata, tlast, tuser
``axis_rsp_i``          in     ``axis_rsp_t``                  tready
``read_end_o``          out    logic                           pulse, a read has ended
``read_end_aborted_o``  out    logic                           with ``read_end_o``, read aborted
``overflow_o``          out    logic                           pulse, a sector began to be refused
``stat_o``              out    ``rfl_sector_stat_t``           pulses after every tlast handshake
======================  =====  ==============================  ==================================

No output depends on ``tready`` within the clock, so the path from
``tready`` ends at the flops of this unit. ``stat_o`` and every other output
but the read-end pair are registers. ``read_end_o`` and
``read_end_aborted_o`` are decoded from the head read-end record and the
count of sectors sent, both registers.

3. Data RAM
===========

3.1 Organisation
----------------

The buffer holds C = 2 x ``sector_bits_max`` / P beats. A RAM word holds two
beats, so the RAM is written once and read once every two clocks at full rate
and a single port is enough. The RAM is ``rfl_sp_ram``, which tiles
fakeram7_2048x39 macros in columns for width and rows for depth. The row is
decoded from the upper address bits, and the read data of the row that was
read is selected through a registered row index.

The organisation for the two lane counts is given below.

============================  ===========  ===========
Item                          P = 8        P = 4
============================  ===========  ===========
Capacity C (beats)            10,240       20,480
Beat width (bits)             48           24
RAM words x word width        5,120 x 96   10,240 x 48
Macro columns x rows          3 x 3        2 x 5
Macros                        9            10
Bits used of macro bits       491,520 of   491,520 of
                              718,848      798,720
============================  ===========  ===========

3.2 Beat path
-------------

An accepted beat is registered in the input register. From there it goes to
the port register directly, to the prefetch FIFO, or to the hold register,
whichever keeps the beats in order. The order from oldest to newest is the
prefetch FIFO, a RAM read in flight, the RAM words, the hold register and the
input register. A beat enters the prefetch FIFO only while the RAM holds no
word and no read is in flight. Otherwise it pairs with the beat in the hold
register and the pair is written as one word, the older beat in the low half.

A write has priority over a read on the RAM port. A read is started when the
prefetch FIFO has room for its two beats, counting a read already in flight.
Because writes come at most every second clock, a read is never delayed by
more than one clock, and the six-beat prefetch FIFO covers that delay at one
beat per clock.

4. Sector queue
===============

4.1 Entries
-----------

The queue has ``sector_queue_depth`` entries and ``reads_waiting`` - 1 spill
entries (8 and 15 at the default build). An entry is made at the first beat
of a sector and describes that sector (its own sector) and a run of zero
sectors that follow it. A stored sector can only make an entry while fewer
than ``sector_queue_depth`` entries are in use. The spill entries take only
sectors refused from their first beat, and only at a length change (section
5.3). The fields are listed in the following table.

==============  ==========  ===================================================
Field           Bits        Meaning
==============  ==========  ===================================================
``len``         13 (P = 8)  length of the own sector and of every run sector
``stored``      13 (P = 8)  beats of the own sector held in the beat FIFO
``overflow``    1           the own sector lost beats
``ta``          1           TA of the own sector
``trunc``       1           TRUNCATED of the own sector
``run``         16          sectors refused from their first beat after it
==============  ==========  ===================================================

The length is kept per entry, so a format change between reads does not
touch sectors that are still waiting. An entry is released in the clock its
last sector's tlast beat is first presented on the port.

4.2 Read-end records
--------------------

Read ends are kept apart from the entries, in a FIFO of ``reads_waiting``
records. A read end is a closing operation with ``read_end`` or an
``ObEnd``. A record holds a tag, which is the number of sectors opened before
the end (it wraps, 22 bits at the default build), the ``aborted`` flag and
the TRUNCATED flag of a run sector (section 4.3). Because a record is tied to
a sector count and not to an entry, a run of zero sectors can continue across
a read end.

Every read end takes a record of its own. A record belongs to a read that is
still open, since it is released in the clock its end is reported, and a
read has one end, so the bound on open reads of section 5.4 leaves a free
record for every end.

4.3 Truncated run sectors
-------------------------

A run sector has no entry to hold its TRUNCATED flag. A sector is closed with
``trunc`` only at the end of its read, either a normal end inside the sector
or an abort, so the flag of a truncated run sector is written to the record
of that read end. The record's tag is one more than the sector's own count.
When the tlast beat of a run sector is issued, every earlier read end has
been reported or is reported in that clock, so the record that the issue
logic looks at for the next end (section 6) is the one to read the flag
from.

5. Admission
============

5.1 Occupancy
-------------

The occupancy in a clock is the number of beats stored in earlier clocks that
have not been presented on the port by that clock. A stored beat therefore
stops counting in the clock it first appears with ``tvalid`` high, whether or
not it is accepted in that clock.

5.2 Rules
---------

Every ``ObBeat`` is admitted or refused by the following rules, applied with
the occupancy and the queue state at the start of its clock.

1. A first beat (``sos``) is refused when the occupancy is C or the queue
   holds ``sector_queue_depth`` entries. Otherwise it is stored and makes a
   new entry.
2. A later beat is refused when its sector is already being refused or the
   occupancy is C. Otherwise it is stored.
3. Once a beat of a sector is refused, every later beat of that sector is
   refused, so a sector never has holes.
4. ``overflow_o`` pulses once per sector, one clock after its first refused
   beat.

A sector whose first beat is refused takes no entry when the newest entry has
the same length. It adds one to that entry's run. With a different length it
makes a new entry with no stored beat, in a spill entry if
``sector_queue_depth`` entries are in use.

5.3 Refused sectors
-------------------

A sector that lost only its tail leaves with its stored beats, then zero
beats, and is flagged OVERFLOW. A sector refused from its first beat leaves
as ``len`` zero beats flagged OVERFLOW, and also TRUNCATED when it was closed
with ``trunc``. It never carries TA, because it holds no detected bit.

A run of refused sectors can cross a read end. The end is reported after the
sector that closed the read, and the next read's refused sectors join the
same run. A length change starts a new entry. Within the configuration lock
of the interface datasheet, section 6.5, a length change finds the queue
empty of the previous read. The lock counts are cleared by ``presetn_ni``
alone, however, while sectors of earlier reads may still fill the queue. A
refused sector of the new length then takes a spill entry and leaves with its
own length, however often this is repeated.

5.4 Sizes
---------

The queue and the records are sized from the bound on open reads, so that no
record is ever joined to another or dropped. A read is open from the
acceptance of its first fragment until its end is reported, and the
sequencer keeps at most ``reads_waiting`` (R) reads open (interface
datasheet, section 4.3). Every entry and record is held for an open read,
because its sectors leave before its end is reported. The sizes are given in
the following table, with Q for ``sector_queue_depth``.

=========================  ===========  ===============================================
Storage                    Size         Reason
=========================  ===========  ===============================================
read-end records           R            one end per read
sector queue entries       Q + R - 1    at most R - 1 spill entries in use
TRUNCATED of run sectors   in records   one truncated sector per read, at its end
=========================  ===========  ===============================================

A stored sector makes an entry only while fewer than Q entries are in use, so
at most Q entries are in use up to the newest stored entry, and every entry
after it is a spill entry. A spill entry is made only at the first sector of
a read, because every later sector of a read has the length of the tail
entry. The reads of these spill entries are therefore different reads, all
begun after the last sector of the newest stored entry, whose read is open
as well. This leaves at most R - 1 of them. With no stored entry in use, at
most R entries are held, which is not more than Q + R - 1.

The one limit that remains is the run count of an entry. More than 65,535
sectors refused behind one entry wrap the count, which an assertion catches.

6. Output
=========

The port sends the sectors in order. For each sector it sends ``len`` beats,
the stored ones first and then zero beats. ``tuser[0]`` is set on the first
beat. ``tlast`` and the flags OVERFLOW, TRUNCATED and TA are set on the last
beat, and the flags are zero on every other beat.

A stored beat is sent once it has reached the input register. A zero beat is
sent once the sector is closed or is being refused, because no stored beat
can follow it then. The tlast beat waits for the close, since the flags come
with it, and for every earlier read end to be reported. It can load in the
clock that reports the last of those ends, so the port loses no clock to the
registered report. The port register
follows the AXI4-Stream rules. ``tvalid`` is raised without waiting for
``tready`` and the beat is held unchanged until it is accepted.

7. Reports
==========

Each pulse is raised in the clock given in the following table.

======================  =====================================================
Output                  Clock of the pulse
======================  =====================================================
``read_end_o``          sector closed with ``read_end``: one clock after its
                        tlast handshake
``read_end_o``          ``ObEnd``: the first clock after the ``ObEnd`` that
                        follows the tlast handshake of every earlier sector
``stat_o``              one clock after every tlast handshake, with that
                        beat's flags
``overflow_o``          one clock after a sector's first refused beat
======================  =====================================================

Read ends are reported in order, at most one per clock. An end that becomes
due in the same clock as an earlier one is reported in the next clock.
``read_end_aborted_o`` is set with ``read_end_o`` when the read was aborted.

8. Timing
=========

The figures below hold for P = 4 and P = 8.

==========================================  ======================================
Event                                       Figure
==========================================  ======================================
beat written to the same beat on the port   2 clocks, when nothing is waiting
close to the tlast beat on the port         at least 2 clocks
sectors back to back, tready high           no idle clock inside or between them
sustained rate after a stall                one beat per clock
RAM read to the beat in prefetch            1 clock
==========================================  ======================================

The RAM enables and address depend on registers only. ``tready`` reaches the
prefetch FIFO, the port register and the queue head within the clock, and no
output. The TRUNCATED flag of a run sector passes two tag compares and the
record multiplexer on its way to the port register, the same depth as the
check for pending read ends.

Before placement the unit's worst setup path at both corners ends at
``sent_seq_q`` (``make synth``, Riffle-RDC Synthesis and Layout, section 3).
Its layout (``make pnr UNIT=rfl_outbuf``) has +250.8 ps of setup slack at
the WC corner and fails the hold check at the BC corner by 22.4 ps at an
output that comes straight from a flop, under the port latency of its own
tree. The figures of the layout are given in section 4.3 of Riffle-RDC
Synthesis and Layout.

9. Area
=======

``make synth`` counts 15,421 ASAP7 cells for the unit at the default build,
plus the nine macros, 92.8 % over its budget of 8,000 cells. The growth came
from the parts that keep every read end and the TRUNCATED flag of every run
sector through long stalls, and from the spill entries of the sector queue,
all sized from ``reads_waiting`` (section 5.4). The flops that hold these
parts at the default build (P = 8, queue depth 8, 16 reads waiting),
pointers and fill counts left out, are given in the following table,
counted from the declarations.

=====================================  ========
Part                                   Flops
=====================================  ========
read-end records, 16                   384
sector queue entries, 23 of 45 bits    1,035
write, issue and sent tags             66
total                                  1,485
=====================================  ========

10. Verification
================

The unit testbench drives framer operations, checks every port beat against a
reference model of the rules in sections 5 to 7, and applies random and long
backpressure. Like the sequencer, it holds back an operation that would open
more than ``reads_waiting`` reads, and its model fails if one gets through.
Directed phases hold ``tready`` low while ``reads_waiting`` reads wait, while
ten reads end inside refused sectors that lie apart from one another, and
while the sector length changes behind a full queue, first three times and
then at each of ``reads_waiting`` - 1 later reads. It runs for P = 8 and
P = 4 with ``make unit-outbuf``.

The assertions of the unit cover the AXI4-Stream rules, the framer protocol,
the beat accounting (occupancy equals the beats held in the beat FIFO), the
queue and the records (no overrun, a run joins only its own length) and the
run count. Each assertion is one expression within a clock, so that the same
properties can be proved.

``make formal-outbuf`` proves them on a reduced build (P = 4, 16-bit
sectors, two queue entries and at most four reads open, so five queue slots
and four records). The framer may change the length at the first sector of
any read and may end a read inside any sector. The AXI4-Stream rules, the
refusals, the overflow pulse and the sector statistics are proved unbounded,
as is the beat FIFO, which keeps every stored beat in order and with its
data. Trackers of every beat, sector and read end are proved to a depth of
15 clocks, in one task for beats and sectors and one for read ends, and the
task for read ends proves the unit's own assertions to the same depth. A
beat or sector must leave once, in order and with its length and flags. A
read end must never be reported before its sectors have left, and must be
reported when due. The ends held in the records must equal the ends not yet
reported, aborted ones counted apart, and every end must be reported once
the port has sent every sector. A clock that reports a read end does not
count as an idle port clock, since the tlast beat waits for it. Every
tracked case is covered within 14 clocks, the last spill entry, a full set
of records and a truncated run sector included.
