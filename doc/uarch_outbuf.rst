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
* the sector queue, the read-end records and the truncated-sector groups,
  which describe what the port must send and when a read has ended,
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

The queue has ``sector_queue_depth`` entries and two spill entries. An entry
is made at the first beat of a sector and describes that sector (its own
sector) and a run of zero sectors that follow it. A stored sector can only
make an entry while fewer than ``sector_queue_depth`` entries are in use. The
spill entries take only sectors refused from their first beat, and only at a
length change (section 5.3). The fields are listed in the following table.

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

Read ends are kept apart from the entries, in a FIFO of
``sector_queue_depth`` records. A read end is a closing operation with
``read_end`` or an ``ObEnd``. A record holds a tag, which is the number of
sectors opened before its ends (it wraps, 21 bits at the default queue depth
of 8), and two 8-bit counts, one of ends that were not aborted and one of
aborted ends. Because a record is tied to a sector count and not to an
entry, a run of zero sectors can continue across a read end.

A read end makes a new record while a record is free at the start of its
clock or one is released in that clock. Otherwise it joins the newest
record, which then takes the new end's tag. The ends already in that record
are then reported after the later sectors, so they are late but never early,
and no end is lost however many reads end while the port is stalled.

4.3 Truncated run sectors
-------------------------

A run sector has no entry to hold its TRUNCATED flag. Its tag is written
instead to a FIFO of ``sector_queue_depth`` groups when it is closed with
``trunc``. A group holds the first and the last tag of consecutive truncated
run sectors, so a series of reads that are all aborted inside refused
sectors takes one group. The head group gives up its first tag when the tlast
beat of that sector is issued, and is released with its last tag.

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
by an abort. It never carries TA, because it holds no detected bit.

A run of refused sectors can cross a read end. The end is reported after the
sector that closed the read, and the next read's refused sectors join the
same run. A length change starts a new entry. Within the configuration lock
of the interface datasheet, section 6.5, a length change finds the queue
empty of the previous read. The lock counts are cleared by ``presetn_ni``
alone, however, while sectors of the previous read may still fill the
queue. A refused sector of the new length then takes a spill entry and
leaves with its own length.

5.4 Limits
----------

The limits are given in the following table. Each is caught by an
assertion in simulation. Beyond it the data of every sector is still sent
with its count of beats, but the effect given in the table follows.

=========================================  ==================================
Limit                                      Beyond the limit
=========================================  ==================================
two length changes among the waiting       a refused sector joins the run
sectors while ``sector_queue_depth``       of the newest entry and leaves
entries are in use                         with its length
65,535 run sectors behind one entry        the run count wraps
255 read ends waiting to be reported       a record's count wraps
``sector_queue_depth`` groups of           a truncated run sector loses
truncated run sectors waiting              TRUNCATED
=========================================  ==================================

In the terms of the interface datasheet, the first limit holds while
SECTOR_BITS is changed at most twice under ``presetn_ni`` alone before the
port has sent the sectors of the earlier reads. The third holds while at
most 255 reads are pushed ahead of the finished count, which the 8-bit lock
counts require in any case. The last holds while at most eight reads end
inside a refused sector before the first of those sectors has left, unless
they follow each other.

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

An end that joined a record (section 4.2) is due with the newest end of that
record, that is one clock after the tlast handshake of the last sector
opened before the newest end, or for an ``ObEnd`` as newest end once that
handshake lies a clock back. The ends of a record are reported in
consecutive clocks, those that were not aborted first.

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
prefetch FIFO, the port register, the queue head and the head group of
truncated run sectors within the clock, and no output.

Before placement the unit has +958.2 ps of setup slack at the slow corner
and +1,370.3 ps at the fast corner, both at ``sent_seq_q`` (``make synth``).
In the layout (``make pnr UNIT=rfl_outbuf``) the worst setup path at the WC
corner, +18.5 ps, runs from ``ob_ctl_i`` to ``trunc_last_q``, and most of its
delay is hold buffers on the input path. The figures of the layout are given
in section 4.3 of Riffle-RDC Synthesis and Layout.

9. Area
=======

``make synth`` counts 12,235 ASAP7 cells for the unit at the default build,
plus the nine macros, 52.9 % over its budget of 8,000 cells. The growth
comes from the parts that keep every read end and every TRUNCATED flag of a
run sector through long stalls, and from the spill entries of the sector
queue.

* The read-end records were a FIFO of eight tags, each with three flags.
  They are now eight records of a tag and two 8-bit counts of ends.
* The FIFO of eight groups of truncated run sectors is new. Each group holds
  two tags.
* The sector queue has two spill entries beside its eight entries.
* The tag grew from 20 to 21 bits, because the queue index now takes
  4 bits.

The flops that hold these parts at the default build (P = 8, queue depth
8), pointers and fill counts left out, are given in the following table,
counted from the declarations of the RTL before and after these changes.

=====================================  ========  ========
Part                                   Before    Now
=====================================  ========  ========
read-end records                       184       296
groups of truncated run sectors        0         336
sector queue entries, 45 bits each     360       450
write, issue and sent tags             60        63
total                                  604       1,145
=====================================  ========  ========

Each record also updates its two counts with an adder and a subtracter, and
each group steps its first tag with an incrementer. The head and the tail
group are read through multiplexers and compared with the tags of the issue
and the write side.

10. Verification
================

The unit testbench drives framer operations, checks every port beat against a
reference model of the rules in sections 5 to 7, and applies random and long
backpressure. Directed phases hold ``tready`` low while more reads end than
there are records, while reads are aborted inside refused sectors, and while
the sector length changes with the queue full. It runs for P = 8 and P = 4
with ``make unit-outbuf``. The assertions of the unit cover the AXI4-Stream rules, the framer protocol, the
beat accounting (occupancy equals the beats held in the beat FIFO) and the
limits of section 5.4. Each assertion is one expression over registers, so
that the same properties can be proved.

``make formal-outbuf`` proves them on a reduced build (P = 4, 16-bit
sectors, two queue entries). The framer may change the length while sectors
wait and may end up to five reads ahead of the port, inside the limits of
section 5.4. The AXI4-Stream rules, the refusals, the overflow pulse, the
sector statistics and the unit's own assertions are proved unbounded, as is
the beat FIFO, which keeps every stored beat in order and with its data.
Trackers of every beat, sector and read end are proved to a depth of 15
clocks, in one task for beats and sectors and one for read ends. A beat or
sector must leave once, in order and with its length and flags. A read end
must never be reported before its sectors have left, and must be reported
when due unless a later end joined its record. The ends held in the records
must equal the ends not yet reported, aborted ones counted apart, and every
end must be reported once the port has sent every sector. A clock that
reports a read end does not count as an idle port clock, since the tlast
beat waits for it. Every tracked case, a joined record, a spill entry and a
group of truncated run sectors included, is covered within 14 clocks.
