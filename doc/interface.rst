===============================
Riffle-RDC Interface Datasheet
===============================

1. Overview
===========

Riffle-RDC is the detector datapath of a hard-disk read channel. It takes P
six-bit ADC samples per clock, corrects DC and gain, recovers bit timing by
interpolation, equalizes to a three-tap partial-response target, detects the
bits with a 16-state pattern-dependent noise-predictive SOVA, finds the sync
mark, frames sectors and delivers P six-bit LLRs per clock on an AXI4-Stream
master port to an LDPC decoder. Firmware configures it over APB4 and pushes
one descriptor per fragment. P is 8 in the default build, which gives
3.2 GS/s at 400 MHz.

The datapath is a single stream in the ``clk`` domain with no stall from the
ADC to the output buffer. Every word carries a sideband that tells each unit
what mode applies to it, so mode changes are aligned with the data they apply
to. The output buffer absorbs LDPC backpressure of up to two sectors.

.. code-block:: text

   adc_i ──► frontend ──► timing ──► equalizer ──► sova ──► framer ──► outbuf ──► axis
   rd_gate_i    ▲  DC/AGC    ▲  MM PD   │  y, ŷ, e             ▲            │
      │         └────────────┴──────────┘                      │            │
      └──► sequencer (front half) ── in-flight queue ──────────┘            │
                ▲   descriptors, commands, capture           read end ◄─────┘
   apb ──► regs (pclk) ── CDC FIFO, toggles, snapshot ──► irq

2. Build parameters
===================

The build is set by one structure, ``rfl_cfg_t``, the ``Cfg`` parameter of
``rfl_rdc``. The following table gives its fields.

======================  ========  =============  ==========================================
Field                   Default   Range          Meaning
======================  ========  =============  ==========================================
``lanes``               8         4, 8           P, samples and LLRs per clock
``fir_taps``            12        8 to 16        FIR taps N
``sova_depth``          32        16 to 64       SOVA survivor depth D (multiple of 16)
``sova_block``          128       128            SOVA core block B in bits
``sova_warmup``         16        16             SOVA warm-up A in bits
``sector_bits_max``     40960     40960          largest sector in bits
``desc_depth``          8         8              descriptor FIFO entries
``inflight_depth``      4         4              in-flight fragment queue entries
``sector_queue_depth``  8         8              output-buffer sector queue entries
``reads_waiting``       16        16             reads that may wait at the output port
======================  ========  =============  ==========================================

The SOVA update depth is U = D/2, the window is W = A + B + D + U bits and the
number of engines is N_E = ceil(P·W/B). At the default W is 192 and N_E is 12.

3. Ports
========

The top module is ``rfl_rdc``. Its type parameters default to the structures
of ``rfl_pkg`` for P = 8. A build with P = 4 passes an AXI4-Stream request
type whose ``tdata`` field has 4 x 6 bits. The ports are listed below.

==================  =====  ================  =======  ================================================
Port                Dir    Type              Clock    Description
==================  =====  ================  =======  ================================================
``clk_i``           in     logic                      channel clock, one ADC word per cycle
``rst_ni``          in     logic             async    channel reset, active low
``adc_i``           in     [P-1:0][5:0]      clk      ADC samples, two's complement, lane 0 earliest
``rd_gate_i``       in     logic             clk      read gate, high during a fragment
``axis_req_o``      out    ``axis_req_t``    clk      AXI4-Stream master: tvalid, tdata, tlast, tuser
``axis_rsp_i``      in     ``axis_rsp_t``    clk      AXI4-Stream master: tready
``pclk_i``          in     logic                      APB clock
``presetn_ni``      in     logic             async    APB reset, active low
``apb_req_i``       in     ``apb_req_t``     pclk     APB4 request: paddr, pprot, psel, penable,
                                                      pwrite, pwdata, pstrb
``apb_rsp_o``       out    ``apb_rsp_t``     pclk     APB4 response: prdata, pready, pslverr
``irq_o``           out    logic             pclk     interrupt, level, high while an enabled
                                                      IRQ status bit is set
==================  =====  ================  =======  ================================================

``adc_i`` and ``rd_gate_i`` are sampled on every rising edge of ``clk_i``.
There is no valid and no backpressure on the ADC side. ``clk_i`` and
``pclk_i`` are asynchronous to each other.

3.1 AXI4-Stream output
----------------------

Each beat carries P LLRs in ``tdata``, LLR 0 in bits 5:0 and earliest on the
medium. An LLR is a six-bit two's-complement value from -31 to +31. A negative
LLR is a hard decision of 1 and a positive LLR a hard decision of 0. Zero is
an erasure. The detector never emits zero for a detected bit, so every
non-erased LLR carries its hard decision in its sign.

=============  ======================================================================
Signal         Meaning
=============  ======================================================================
``tvalid``     beat valid. Once asserted it stays asserted until ``tready``
``tdata``      P LLRs, stable while ``tvalid`` is high and ``tready`` low
``tlast``      last beat of a sector
``tuser[0]``   first beat of a sector (SOS)
``tuser[1]``   OVERFLOW, valid on the ``tlast`` beat, zero on other beats
``tuser[2]``   TRUNCATED, valid on the ``tlast`` beat, zero on other beats
``tuser[3]``   TA, valid on the ``tlast`` beat, zero on other beats
=============  ======================================================================

Every sector that is opened leaves the port with exactly SECTOR_BITS/P beats,
whatever happens to its data. SECTOR_BITS is the value captured for the
sector's own read (section 6.5), also when ``presetn_ni`` alone lets later
reads take other values while its sectors wait. Sectors leave in order. There
is no ``tkeep``. The output buffer counts the sectors refused whole behind
one sector of the same length in 16 bits, so a stall of the port may refuse
at most 65,535 of them in a row (84 ms of sectors of 4,096 bits at P = 8 and
400 MHz), and an assertion flags a longer one.

3.2 APB4
--------

The APB slave has a 12-bit byte address and 32-bit data. ``pready`` is always
1, so every access takes the two APB cycles. ``pprot`` is ignored. ``pstrb``
selects the bytes written in read-write registers. A refused access ends with
``pslverr`` and changes nothing. Reads of write-only registers return 0. The
cases of ``pslverr`` are given in section 6.3.

4. Read format and sequencing
=============================

4.1 Fragments on the medium
---------------------------

A read is a list of fragments, one per period in which ``rd_gate_i`` is high.
Servo wedges split a read into fragments. A fragment on the medium is a 2T
preamble (NRZ 1100 repeated), a sync mark of SYNC_LEN bits, FRAG_BITS data
bits and a pad of at least D + U bits. ``rd_gate_i`` rises at the start of the
preamble and falls after the pad, and it stays low for at least two clk
cycles between fragments. Written NRZ bit b maps to a = 2b - 1.

The data bits of a read are cut into sectors of SECTOR_BITS bits
continuously across fragments. A fragment may hold many sectors or part of
one (a split sector). The total data of a read is expected to be a whole
number of sectors. When a read's last fragment ends inside a sector, that
sector is closed as TRUNCATED.

4.2 Descriptors
---------------

Firmware writes one descriptor per fragment to DESC_PUSH. Descriptors cross
to the channel through an 8-entry clock-crossing FIFO. A descriptor holds the
following fields.

=============  ======  ==========================================================
Field          Bits    Meaning
=============  ======  ==========================================================
``frag_bits``  23:0    data bits of the fragment, a non-zero multiple of P
``first``      24      the fragment starts a read
``last``       25      the fragment ends the read
``restart``    26      accepted after an abort. Valid only together with ``first``
=============  ======  ==========================================================

4.3 Front half
--------------

The front half of the sequencer sits at the frontend. On each rise of
``rd_gate_i`` while CTRL.ENABLE is set it pops one descriptor and acts as
follows, in this order.

* No descriptor and no read active: the fragment is ignored (NO_DESC).
* No descriptor while a read is active: the read is aborted (NO_DESC, the
  open sector is closed as TRUNCATED).
* In the discard state, a descriptor without ``restart`` is discarded
  (DISCARD) and the fragment is ignored. A descriptor with ``restart``
  leaves the discard state and is handled as a ``first``.
* A descriptor without ``first`` while no read is active is discarded
  (DISCARD) and the fragment is ignored.
* Four accepted fragments in flight, or a descriptor that would start a read
  (``first``, or ``restart`` in the discard state) while ``reads_waiting``
  reads are open: the rise is handled as one without a descriptor. With no
  read active the descriptor stays in the FIFO. With a read active that read
  is aborted, and the abort flushes the descriptor with the others that the
  channel sees, so the read it would have started needs a ``restart``.
* A ``first`` descriptor captures the whole configuration and starts a read.
  A read that is still active ends as aborted, with its open sector closed
  as TRUNCATED, no event and no discard state.
* Otherwise the descriptor continues the active read.

A read is active from the acceptance of its ``first`` descriptor until a
descriptor with ``last`` is accepted or the read is aborted. The discard state
is entered by every abort and left only by a ``restart`` descriptor. A read is
open from the acceptance of its ``first`` descriptor until the output buffer
reports its end, or until an abort drops it before its first fragment has
reached the framer. A discarded or flushed ``first`` descriptor counts as a
finished read for the configuration lock. An accepted fragment's descriptor is
pushed into the in-flight queue toward the framer, and the fragment's words
carry ``rg`` high in their sideband. An ignored fragment's words carry ``rg``
low, so every later unit sees it as a gap. An accepted fragment is in flight
from its rise until its first word reaches the framer, also when an abort has
dropped it, so at most four lie between the frontend and the framer.

A descriptor serves a rise when its DESC_PUSH access phase ended at least
four clk cycles before the clk edge that first samples the gate high. One
whose access phase ended less than three cycles before that edge is left for
the next rise. This holds for every rise and every descriptor that no abort
has flushed (section 4.5). A rise in the clock in which an abort is taken is
judged in the state that the abort leaves (no read active, discard state,
flushed descriptors removed).

CTRL.ENABLE must stay set while a read is active. CTRL.ABORT stops a read. A
rise while CTRL.ENABLE is clear pops nothing, so a fragment skipped that way
pairs the next descriptor with the wrong fragment. After ``rst_ni`` alone, a
gate first sampled high at the fifth clk edge after the release or later is
a rise. A gate high at an earlier edge is not, and must be seen low first.

The acquisition schedule is a set of bit counts from the rise of the read
gate, all multiples of P. It drives the sideband bits listed in section 5.2.
The timing loop closes at its zero-phase correction with the acquisition
gains, which are then geared down in steps of 256 bits. The gear counts the
bits of the words whose phase detector sums the loop takes, that is the
interpolated words at the equalizer output, P bits to a word, with bit 0 the
first bit of the word that carries ``rise``. The sum of a word whose first
bit is bit b takes KP_ACQ and KI_ACQ while b < ACQ_GEAR, and otherwise the
shifts of step n = 1 + floor((b - ACQ_GEAR)/256), which are
min(KI_ACQ + n, KI_TRK) and min(KP_ACQ + floor(n/2), KP_TRK). They hold once
both reach their tracking values. After a phase-only jump (section 10.6)
the words below ACQ_GEAR take the shifts of step 1, and after a zero jump
every word takes KP_TRK and KI_TRK, also after a hang-up move (section
10.6). When a normalization factor is enabled, its code moves these shifts
and scales the word sums as given in section 10.8. The figures stated for
the timing loop hold for the reset values of LOOP_GAINS, ACQ_GEAR, TIM_NORM
and TIM_SLOPE, and other settings carry no bound.

4.4 Back half
-------------

The framer takes the next in-flight descriptor at each ``rg`` rise it sees.
It searches for the sync mark from SYNC_WIN_START to SYNC_WIN_END bits after
the rise, counts FRAG_BITS data bits from the bit after the mark, and waits
in PAD until ``rg`` falls. Sector boundaries fall every SECTOR_BITS data bits
of the read. A read ends after the data of its ``last`` fragment.

SYNC_WIN_START and SYNC_WIN_END count from the first bit of the interpolated
word that carries ``rise``, taken at the framer input. SYNC_WIN_START also
bounds the second window of the zero-phase start (section 10.6). The first
written preamble bit falls at bit d of this count, where d changes from
fragment to fragment with the place of the rise word in the interpolant
stream (section 10.4). With a preamble of L bits the mark's last bit is
found at bit L + SYNC_LEN - 1 + d, and the window must hold it at every d
with a margin at each end. The range of d is given in the following table.
It was read from the framer's match against the written mark in reads at
23.6 dB with a 256-bit preamble, at 0 and ±1,000 ppm.

====  ========  =========  ====================================================
P     d         Fragments  Cases
====  ========  =========  ====================================================
8     -3 to +5  190        jitter_zero, jitter_plus, jitter_minus and lock_plus
                           (``make test-targets``)
4     0 to +4   194        lock_plus_p4 and lock_minus_p4
                           (``make test-targets-long``). The three jitter
                           cases also gave +5 at P = 4, in one run outside
                           the make targets that is not repeatable.
====  ========  =========  ====================================================

The sync mark is the last SYNC_LEN bits of SYNC_PATTERN, sent most
significant bit first. The search compares the last SYNC_LEN hard decisions
with the mark at every bit position. A match is a Hamming distance of at most
SYNC_TOL. Of several matches in one clock the earliest bit position wins. The
distance of the match is shown in STATUS.SYNC_ERRS. The first data bit is the
bit after the mark's last bit, and it becomes LLR 0 of the fragment's first
beat.

The search uses the detector's decisions and ignores ``ta``, so a mark under
an asperity is found if at most SYNC_TOL of its bits are decided wrong.
Otherwise the read times out or matches falsely later (section 4.6).

4.5 Errors
----------

An abort acts at the framer in the clock in which it is taken. The open
sector keeps the data that has reached the framer and is closed as TRUNCATED
(the output buffer pads it to its length). Accepted fragments still in the
pipeline are dropped, and sectors already in the buffer still drain. The
abort enters the discard state and flushes the descriptors that the FIFO
holds at the abort. Descriptors pushed later are kept and handled by the
discard state. Descriptors removed by the flush raise no DISCARD and are not
counted in CNT_DISCARD.

For CTRL.ABORT the flush removes the descriptors whose DESC_PUSH completed
before the ABORT write. The channel takes a CTRL.ABORT one pclk cycle and
three to four clk cycles after the access phase of the ABORT write ends,
because the request leaves a pclk register before it crosses into the clk
domain. An ABORT whose access phase ended at least one pclk cycle and four
clk cycles before the clk edge that first samples the gate high is taken
before that rise, and one whose access phase ended less than one pclk cycle
and three clk cycles before it is taken after it. A rise judged before
the abort pops a waiting descriptor as if no ABORT had been written, and the
abort then ends the read that this descriptor started, with no NO_DESC.
Until the abort is taken the FIFO still holds the descriptors that it will
flush, so a DESC_PUSH to a full FIFO in that time is refused (PSLVERR). For
an abort that the channel raises (NO_DESC in a
read, SYNC_TIMEOUT, RG_DROP and RATE_ERR) it removes the descriptors that the
channel sees in the clock of the abort. These include every descriptor whose
DESC_PUSH access phase ended at least four clk cycles before the clk edge
that samples the abort, and none whose access phase ended less than three
cycles before it. When both kinds meet in one clock, both sets are removed.
Every flush takes effect in the clock in which the abort is taken, so the
rule of section 4.3 holds for each descriptor that it keeps. DESC_LEVEL then
falls by one per clk cycle.

CTRL.ABORT is taken while the channel is busy (STATUS.BUSY, section 6.2) or
a descriptor pushed before the ABORT write waits in the FIFO, and otherwise
has no effect. ``presetn_ni`` alone aborts only while the channel is busy.

Every error case of a read is handled as in the following table.

===========================================  ===============================  =========  ============
Case                                         Action                           Flag       Event
===========================================  ===============================  =========  ============
gate rise with no descriptor, no read        fragment ignored                            NO_DESC
gate rise with no descriptor, read active    read aborted                     TRUNCATED  NO_DESC
descriptor without ``first``, no read        discarded, counted                          DISCARD
descriptor without ``restart``, discard      discarded, counted                          DISCARD
no sync mark in the window                   no data, read aborted            TRUNCATED  SYNC_TIMEOUT
read gate falls before FRAG_BITS             read aborted                     TRUNCATED  RG_DROP
thermal asperity                             loops frozen, LLRs erased when   TA         TA
                                             TA_ERASE is set
output buffer or sector queue full           rest of the sector refused,      OVERFLOW   OVERFLOW
                                             padded with zero LLRs
repacker overflow (ω below 1)                read aborted                     TRUNCATED  RATE_ERR
CTRL.ABORT, or ``presetn_ni`` alone          read aborted                     TRUNCATED  ABORT
===========================================  ===============================  =========  ============

The TRUNCATED flag is set only on a sector that was open when the read was
aborted. An abort between sectors closes nothing. A sector refused by the
output buffer keeps its TRUNCATED flag beside OVERFLOW, however many refused
sectors wait at the port.
A restart read after a RATE_ERR abort starts with the repacker as after
reset. The TA flag is set on every
sector that holds at least one bit of a word whose sideband had ``ta`` set.

4.6 Sync-mark tolerance
-----------------------

A read misses its mark when the detector makes more than SYNC_TOL errors in
the mark's bits. A window of the search that lies at distance d from the mark
matches falsely when d - SYNC_TOL detector errors fall on the right bits.
Because the earliest match wins, a false match before the mark misframes the
read even when the mark itself is clean. A false match after the mark can
only follow a miss.

The following table gives the distance between the reset mark (0xA1B7,
SYNC_LEN 16) and the windows that end s bits before the mark's last bit, over
a preamble of whole 1100 periods. The late row counts only the mark bits of a
window that ends s bits after the mark's last bit, because its other bits are
data.

=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
s      1    2    3    4    5    6    7    8    9    10   11   12   13   14   15   16
=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
early  9    8    6    9    8    7    8    8    11   9    6    11   9    6    7    11
late   8    7    5    7    6    5    5    3    5    5    2    3    1    1    0
=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===

Windows wholly inside the preamble have distances 7, 5, 9 and 11 at the four
phases of the period, so the least distance d_min to any window before the
mark is 5. SYNC_TOL must not exceed (d_min - 1)/2. A false early match then
needs at least as many detector errors as a miss, and at bits fixed by the
pattern rather than anywhere in the mark. A mark programmed in SYNC_PATTERN
must be checked against the preamble in the same way. The reset mark allows
SYNC_TOL 2, which is the reset value.

At the operating point (23.6 dB, detector BER about 1e-3) the errors of the
PR channel come in bursts, mostly pairs, so a tolerance of 1 saves few reads
over 0. The following table gives the chance per read of a miss, of a false
match before the mark and of a false match in the data after a miss. The
model figures come from one million bits of the floating-point chain at
23.6 dB (BER 9.8e-4). The RTL figures come from the RTL's own errors in the
three BER reads at 24.0 dB (1.47 million bits, BER 1.5e-3), whose bursts are
longer. A read is lost on a miss or an early match.

========  =======  =======  ==========  ==========  ==========  =======  =======
SYNC_TOL  Miss     Miss     Early       Early       Late after  Lost     Lost
          (model)  (RTL)    (model)     (RTL)       a miss      (model)  (RTL)
========  =======  =======  ==========  ==========  ==========  =======  =======
0         8.1e-3   1.1e-2   below 3e-6  below 2e-6  0.005       8.1e-3   1.1e-2
1         7.1e-3   1.0e-2   below 3e-6  below 2e-6  0.068       7.1e-3   1.0e-2
2         1.8e-4   1.0e-3   below 3e-6  7.5e-6      0.44        1.8e-4   1.0e-3
========  =======  =======  ==========  ==========  ==========  =======  =======

Where a record held no early match, the table gives the bound of three in
the record's length. SYNC_TOL 2 loses 10 to 40 times fewer reads than 1. After
a missed mark at SYNC_TOL 2, the data hold a match inside the window in 44 %
of reads, so such a read is misframed rather than ended with SYNC_TIMEOUT,
and the LDPC decoder fails its sectors. The misframed share of all reads is
still lower than at 1 (4.4e-4 against 6.8e-4 in the RTL). The figures were
measured by ``make sync-mark`` on RTL before the soft output and the
four-lane LMS trial, and were not measured again since.

5. Internal interfaces
======================

5.1 Word streams
----------------

Units pass words as ``valid``, ``data`` (P lanes, lane 0 earliest) and
``side`` (``rfl_side_t``). Everything upstream of the output buffer has no
backpressure. Each unit keeps word order and count. The streams are listed in
the following table.

=====================  ====================  ===========  ===============================
From, to               Data                  Valid        Notes
=====================  ====================  ===========  ===============================
sequencer, frontend    ADC word, 6 bits      every cycle  side from ``rd_gate_i``
frontend, timing       sample, 8 bits        every cycle  DC corrected, gain applied
timing, equalizer      interpolant, 8 bits   gaps at ω>1  repacked to P per word
equalizer, sova        y, 8 bits             follows in
equalizer, timing      y, ŷ, 8 bits each     follows in   phase detector
equalizer, frontend    e, ŷ, 8 bits each,    follows in   decision-directed DC and AGC
                       DC trim, 16 bits
sova, framer           LLR, 6 bits           follows in   bits out equal bits in
=====================  ====================  ===========  ===============================

5.2 Sideband
------------

The sequencer sets the sideband of every word (``rfl_seq_side_t``). The
frontend drops ``ta_en``, adds ``hold`` and ``ta`` (``rfl_side_t``), and every
later unit carries that sideband unchanged. The bit counts below are measured
in bits from the word in which ``rd_gate_i`` was seen high first, at the
frontend input. The bits are listed in the following table.

===========  =========  ======================================================
Bit          Set by     Meaning
===========  =========  ======================================================
``rg``       sequencer  the word belongs to an accepted fragment
``rise``     sequencer  first word of an accepted fragment
``first``    sequencer  the fragment starts a read (constant over the fragment)
``pre``      sequencer  bit count below ACQ_TRACK: the frontend's preamble
                        estimators
``dft``      sequencer  bit count from ACQ_DFT_START to below ACQ_DFT_END: ZPS
                        window
``lms``      sequencer  bit count at or above ACQ_LMS: LMS adaptation allowed
``ta_en``    sequencer  bit count at or above ACQ_TA: TA detection allowed
                        (sequencer's sideband only)
``hold``     frontend   the word is in a held run over TA_THRESH or has ``ta``,
                        and no loop takes it (section 10.2)
``ta``       frontend   thermal asperity (section 10.2)
===========  =========  ======================================================

All sideband bits except ``rg`` are zero when ``rg`` is zero.

5.3 Framer to output buffer
---------------------------

The framer writes one operation per cycle at most, as ``valid``,
``rfl_ob_ctl_t`` and P LLRs. There is no backpressure. The operations are:

* ``ObBeat``: one beat of data. ``sos`` marks the first beat of a sector and
  carries the sector's length in beats (``len_beats``). ``eos`` marks its last
  beat and carries the flags ``ta`` and ``read_end``.
* ``ObClose``: the open sector ends here, with flags ``trunc``, ``ta`` and
  ``read_end``. The buffer pads it to ``len_beats`` with zero LLRs.
* ``ObEnd``: the read has ended with no sector open. The buffer reports the
  read's end once every sector written before it has left.

``aborted`` is set with ``read_end`` when the read was aborted. The output
buffer reports the end of a read (``read_end`` with ``aborted``) one clock
after the ``tlast`` beat of a sector marked ``read_end`` is accepted, or for
``ObEnd`` in the first clock after the ``ObEnd`` once the ``tlast`` handshake
of every sector ahead of it lies at least one clock back. The sector
statistics reach the counters one clock after each ``tlast`` handshake.

6. Registers
============

6.1 Access types
----------------

The access types are RO (read only, a write ends with PSLVERR), RW, W1C
(write one to clear), W1P (write one to pulse, reads 0) and WO (write only,
reads 0). CFG marks a configuration register, which refuses writes while the
configuration lock is closed.

6.2 Register map
----------------

The register map is given below. Unlisted addresses end with PSLVERR.
Reserved bits read 0 and ignore writes.

========  ================  ======  ===========  =============================================
Offset    Name              Access  Reset        Fields
========  ================  ======  ===========  =============================================
0x000     ID                RO      0x52464C01   identifier and version
0x004     BUILD             RO      build        [7:0] LANES, [15:8] TAPS, [23:16] DEPTH
0x008     CTRL              RW/W1P  0x0          [0] ENABLE (RW), [1] ABORT (W1P),
                                                 [2] FIR_RELOAD (W1P), [3] CNT_CLEAR (W1P)
0x00C     STATUS            RO      0x4          [0] BUSY, [1] LOCK, [2] CHAN_RESET,
                                                 [3] CFG_LOCKED, [5:4] SYNC_ERRS
0x010     IRQ_STATUS        W1C     0x0          [8:0] one bit per event, section 6.4
0x014     IRQ_ENABLE        RW      0x0          [8:0]
0x018     DESC_PUSH         WO      0x0          descriptor, section 4.2
0x01C     DESC_LEVEL        RO      0x0          [3:0] descriptors in the FIFO, pclk view
0x020     CNT_SECTORS       RO      0x0          sectors sent on AXI4-Stream
0x024     CNT_OVERFLOW      RO      0x0          sectors sent with OVERFLOW
0x028     CNT_TRUNC         RO      0x0          sectors sent with TRUNCATED
0x02C     CNT_SYNC_TIMEOUT  RO      0x0          SYNC_TIMEOUT events
0x030     CNT_TA            RO      0x0          TA events
0x034     CNT_DISCARD       RO      0x0          discarded descriptors
0x040     SECTOR_BITS       CFG     0x8000       [15:0] 4,096 to 40,960, multiple of P
0x044     SYNC_PATTERN      CFG     0x0000A1B7   [31:0] mark, last SYNC_LEN bits used
0x048     SYNC_CTRL         CFG     0x210        [5:0] SYNC_LEN (8 to 32), [9:8] SYNC_TOL (0 to 2)
0x04C     SYNC_WINDOW       CFG     0x02400100   [15:0] SYNC_WIN_START, [31:16] SYNC_WIN_END
0x060     ACQ_DFT           CFG     0x01000010   [15:0] ACQ_DFT_START, [31:16] ACQ_DFT_END
0x064     ACQ_TRACK         CFG     0x100        [15:0] ACQ_TRACK
0x068     ACQ_LMS           CFG     0x200        [15:0] ACQ_LMS
0x06C     ACQ_TA            CFG     0x10         [15:0] ACQ_TA
0x070     ACQ_GEAR          CFG     0x280        [15:0] ACQ_GEAR
0x080     OMEGA_NOM         CFG     0x1000000    [25:0] ω_nom, unsigned 2.24
0x084     LOOP_GAINS        CFG     0xA765       [3:0] KP_ACQ, [7:4] KI_ACQ, [11:8] KP_TRK,
                                                 [15:12] KI_TRK (right shifts)
0x088     LOCK_CTRL         CFG     0x2010       [7:0] LOCK_THRESH, [15:8] LOCK_COUNT
0x08C     ZPS_TRIM          CFG     0x0          [7:0] signed, 1/256 of T
0x090     TIM_NORM          CFG     0x06005807   [0] SNR_EN, [1] PAT_EN, [2] PD_MASK,
                                                 [5:4] PAT_WINDOW, [15:8] PAT_REF (unsigned 4.4),
                                                 [23:16] PAT_MIN, [31:24] PAT_MAX (signed)
0x094     TIM_SNR_THRESH    CFG     0x4A443E38   [8i+7:8i] SNR_THRESH[i], i 0 to 3, unsigned
0x098     TIM_SNR_GAIN      CFG     0xFCFDFEFF   [8i+7:8i] SNR_GAIN[i], i 0 to 3, signed
0x0A0     AGC_TARGET        CFG     0x100        [15:0] mean x² of the preamble at the
                                                 frontend output
0x0A4     AGC_CTRL          CFG     0x440200     [11:0] GAIN_INIT (unsigned 4.8),
                                                 [19:16] MU_PRE, [23:20] MU_DD (right shifts)
0x0A8     DC_CTRL           CFG     0x64         [3:0] MU_PRE, [7:4] MU_DD (right shifts)
0x0AC     TA_CTRL           CFG     0x00040410   [7:0] TA_THRESH (ADC LSB), [15:8] TA_ASSERT (N words),
                                                 [23:16] TA_RELEASE (M words), [31] TA_ERASE
0x0B0     TA_MAX            CFG     0x400        [15:0] longest ``ta`` in words
0x0C0     LMS_MU            CFG     0xC          [3:0] right shift of the LMS step
0x0C4     TARGET            CFG     0x081008     [5:0] G0, [13:8] G1, [21:16] G2, signed
0x0C8     LLR_SCALE         CFG     0x505        [3:0] LLR_SCALE, unsigned 2.2,
                                                 [10:8] REL_SHIFT
0x0E0+4r  TIM_SLOPE[r]      CFG     see text     [4j+3:4j] slope entry 8r + j, unsigned, r 0 to 7
0x100+4i  FIR_TAP[i]        CFG     see text     [9:0] initial tap i, signed 2.8, i below N
0x140+4i  FIR_ADAPT[i]      RO      0x0          [9:0] adapted tap i, i below N
0x200+4c  PDNP_PRED[c]      CFG     0x0          [7:0] P1, [15:8] P2, signed 1.6
0x220+4c  PDNP_WEIGHT[c]    CFG     0x2          [2:0] WSHIFT, [3] WADD, [15:8] BIAS
0x280+4t  BRANCH_M[t]       CFG     see text     [7:0] signed branch constant of branch t
========  ================  ======  ===========  =============================================

FIR_TAP[i] resets to 256 (1.0) at the cursor tap C = N/2 - 1 and to 0
elsewhere. FIR_ADAPT[i] reads 0 until the first status snapshot after either
reset, and then shows the equalizer's current tap, which holds the FIR_TAP
reset values after ``rst_ni``. The counters CNT_* are cleared by ``rst_ni``,
by ``presetn_ni`` and by CTRL.CNT_CLEAR. BRANCH_M[t] resets to the noiseless
target level of branch t with the reset target and zero predictors. The held
taps are C - 1, C and C + 1. TIM_SLOPE[0], [1], [4] and [5] reset to
0x000000F0, 0x00F0007E, 0x00F00080 and 0x007E00EF and the other four to 0.

STATUS.BUSY is set while a read is active, an accepted fragment that no abort
has dropped is in flight, or a read has sectors still to send. STATUS.LOCK
is set once the mean of min(abs(err)/16, 255), where err is the phase
detector's word sum, has stayed below LOCK_THRESH for more than LOCK_COUNT
words. The mean takes each word that the timing loop takes with a weight of
1/8 and restarts at 255 with every fragment. LOCK is cleared by a word whose
mean is at or above LOCK_THRESH, and by the next fragment.

6.3 Refused accesses
--------------------

An access ends with PSLVERR and changes nothing in the following cases.

* The address is unmapped, or it is FIR_TAP or FIR_ADAPT with i of N or more.
* A write to an RO register.
* A write to a CFG register while STATUS.CFG_LOCKED is set.
* A write with a bad field value: SECTOR_BITS outside 4,096 to 40,960 or not
  a multiple of P, SYNC_LEN outside 8 to 32, SYNC_TOL above 2, SYNC_WIN_START
  not below SYNC_WIN_END, ACQ_DFT_START not below ACQ_DFT_END, or
  ACQ_DFT_START, ACQ_DFT_END, ACQ_TRACK, ACQ_LMS, ACQ_TA or ACQ_GEAR not a
  multiple of P.
* A write to DESC_PUSH with ``pstrb`` not 0xF, with ``frag_bits`` zero or not
  a multiple of P, with ``restart`` but not ``first``, while the FIFO is full,
  or while the descriptor FIFO's combined reset is active.

* Any access whose setup phase falls while the register block is still in
  reset, which lasts until two ``pclk_i`` edges after ``presetn_ni`` is
  released.

A write to a CFG register with a partial ``pstrb`` is checked on the merged
value.

6.4 Events and interrupts
-------------------------

Events are pulses in the ``clk`` domain. Each sets its bit in IRQ_STATUS
through the status snapshot, and none is lost. ``irq_o`` is the OR of
IRQ_STATUS and IRQ_ENABLE. The bits are listed below.

=====  ==============  =============================================================
Bit    Event           Raised when
=====  ==============  =============================================================
0      READ_DONE       a read whose data all passed the framer before any abort
                       has its last sector sent
1      NO_DESC         the read gate rose with no descriptor, with four
                       fragments in flight, or with a descriptor that would
                       start a read while ``reads_waiting`` reads are open
2      DISCARD         a descriptor was discarded
3      SYNC_TIMEOUT    no sync mark in the window
4      RG_DROP         the read gate fell before FRAG_BITS
5      TA              ``ta`` rose during a fragment
6      OVERFLOW        a sector began to be refused by the output buffer
7      RATE_ERR        the repacker overflowed
8      ABORT           CTRL.ABORT, or ``presetn_ni`` alone, was taken (section 4.5)
=====  ==============  =============================================================

A CTRL.ABORT or ``presetn_ni`` abort taken while a read whose data all
passed the framer still has sectors waiting at the port raises ABORT, and
that read raises READ_DONE as well, because its sectors leave whole.

READ_DONE follows the ``tlast`` handshake of the read's last sector by the
timing of section 5.3. Read ends are reported in the order the reads ended,
at most one per clock, and the next sector's ``tlast`` waits for every
earlier end to be reported. No end is lost or held back by a later read,
because the output buffer keeps a record for each of the ``reads_waiting``
reads that may be open at once (section 2).

6.5 Configuration lock and capture
----------------------------------

The pclk side counts reads pushed (each accepted DESC_PUSH with ``first``)
and the channel counts reads finished. A read is finished when its end is
reported, which is never before its last sector has left the port (or,
when it was aborted, its open sector), and when its ``first`` descriptor was
discarded or flushed. The lock therefore opens once the last sector of the
last read has left. At most 255 reads may be pushed ahead of the finished
count. The finished count reaches the pclk side through the snapshot.
CFG_LOCKED is set while the two counts differ. Both counts are cleared by
the descriptor FIFO's combined reset, and a read that began before that
reset is not counted when it finishes.

The channel captures every CFG register into its own registers at the rise of
the read gate of a ``first`` fragment. It keeps that copy until the next
capture, so ``presetn_ni`` alone does not change a running configuration.

7. Resets and clock crossing
============================

7.1 Resets
----------

``rst_ni`` and ``presetn_ni`` are asserted asynchronously and released
through a synchronizer in their own domain. The following table gives what a
reset of one domain alone does.

==================  ==================================================================
Reset               Effect
==================  ==================================================================
``rst_ni`` alone    The datapath, sequencer and output buffer return to reset. The
                    AXI4-Stream port idles with ``tvalid`` low. The descriptor FIFO is
                    flushed. APB stays usable, STATUS.CHAN_RESET is set and
                    DESC_PUSH ends with PSLVERR until the channel is out of reset.
``presetn_ni``      Registers return to their reset values. The descriptor FIFO is
alone               flushed. A read in progress is aborted (ABORT). The channel keeps
                    its captured configuration until the next read.
==================  ==================================================================

A reset of one domain alone may be of any length. A pulse shorter than a
clock period of the other domain still flushes the descriptor FIFO, and a
``presetn_ni`` pulse also aborts a read in progress.

The descriptor FIFO has a combined reset. In each domain it is that domain's
own reset, or the other domain's reset brought through a synchronizer, so it
asserts synchronously in the running domain. While the combined reset is
active the FIFO refuses pushes and pops and both of its pointers return to
zero. Incoming Gray pointers pass one more flop stage than the reset
indication, so the block arrives before any pointer change.

7.2 Clock crossing
------------------

Every crossing between ``clk`` and ``pclk`` goes through one of the following.

* Descriptors: ``rfl_cdc_fifo``, Gray-coded pointers.
* Commands ABORT, FIR_RELOAD and CNT_CLEAR: a toggle per command, two flops.
  The ABORT toggle also carries the FIFO write position at the write, held
  until the channel echoes the toggle. Every ABORT write is covered by a
  command that carries its write position or a later one, and one written
  during the FIFO's combined reset is dropped.
* CTRL.ENABLE: a level through two flops.
* Status, counters, events, the finished-read count and the adapted taps: a
  free-running toggle handshake that copies a ``clk`` snapshot into pclk
  registers. Events stay pending in the ``clk`` domain until a snapshot
  carries them.
* CFG registers: read by the ``clk`` domain only at the capture, while the
  configuration lock holds them stable.
* Channel reset state: a level through two flops.

8. Latency and throughput
=========================

The block carries P bits per clock at ω = 1 with no internal stall. Inside a
fragment, back-to-back sectors leave the port with at most one idle clock
between them while ``tready`` is high. The latencies are given below in clocks
of ``clk_i`` at the default build. The frontend-to-timing figure is over its
budget because the zero-phase start measures at the interpolator input and
delays the samples into the interpolator by 16 words, which lies outside the
timing loop.

==========================================  ========  ========================================
Path                                        Budget    Figure
==========================================  ========  ========================================
ADC word to frontend output                 4         4 by design, registered input plus 3
frontend to timing output                   8         26 by design, 16 of them the delay line
timing to equalizer output                  5         5 by design
timing loop, NCO decision to correction     18        16 (make unit-timing)
SOVA input to output, W + B/P + 16          224       217 (make unit-sova-ref)
SOVA output to output buffer                3         3 by design
output buffer, cut-through                  2         2 (make unit-outbuf)
ADC word to AXI4-Stream, LDPC ready         320       258 at most (make test-top,
                                                      throughput_4kib)
==========================================  ========  ========================================

9. Area
=======

The budget of each unit is its cell count in the first complete synthesis of
the block. The bottom-up budgets set before the arithmetic was sized
(240,000 cells in all) were replaced by these figures. A unit may grow past
its budget by at most 10 % without a reason in its microarchitecture note.
The budgets are given in the following table, macros not counted. The cell
counts of ``make synth`` (the OpenROAD flow's synthesis at the slow corner)
against them are given in Riffle-RDC Synthesis and Layout, section 3. The
budgets of the framer, the output buffer, the register block and the
sequencer are rounded, so the rows add up to 529,302, and the total is the
count of the first synthesis.

===============  ========  ============================================
Unit             Budget    Main items
===============  ========  ============================================
frontend         16,184    multiplies for gain and power, loops, TA
timing           64,406    9 Farrow outputs with 3 multiplies each,
                           repacker, NCO candidates, DFT, CORDIC,
                           least-squares solve, loop normalization,
                           16-word delay line
equalizer        75,287    96 multiplies 10x8, 8 adder trees, LMS,
                           DC trim
SOVA             343,925   12 engines of branch metrics, ACS, register
                           exchange and reliability, plus 41
                           fakeregfile
framer           4,300     8 Hamming distances of 32 bits, aligner
output buffer    8,000     staging, sector queue, plus 9
                           fakeram7_2048x39
registers        11,500    configuration registers, snapshot, counters,
                           descriptor FIFO
sequencer        5,700     captured configuration
total            530,646
===============  ========  ============================================

10. Signal processing rules
===========================

The rules below are the ones a model of the block needs at its ports and
registers. Unit notes give the internal arithmetic in full.

10.1 Gain and equalizer
-----------------------

The FIR output for sample n of the timing unit's output stream is
y[n] = sat8(floor((Σ w_i·x[n-i] + 128 - c) / 256)) over the N taps, with the
taps in signed 2.8 and c the equalizer's DC trim in signed Q8.8 Y LSBs. The
taps are loaded from FIR_TAP at ``rst_ni`` (reset values), at the capture of
every read, and on CTRL.FIR_RELOAD from the values captured at the last read
start. LMS adapts every tap except the held taps C - 1, C and
C + 1 (C = N/2 - 1), from ACQ_LMS bits after the gate rise, outside the
preamble and on words without ``hold``. Each update also pulls an adapted tap
back towards its loaded value by 2^-15 of the distance between them, rounded
towards minus infinity in units of 2^-12 of the tap LSB. The slicer gives ŷ,
the nearest of the eight levels G0·a0 + G1·a1 + G2·a2 with a = ±1, and
e = y - ŷ.

The DC estimate of the frontend starts each read at 0. Over the first
ACQ_TRACK bits it follows the word mean of the frontend input with
DC_CTRL.MU_PRE. For the rest of the fragment it follows the word mean of
e + c/2 with DC_CTRL.MU_DD, where the word mean of e is limited to ±8 Y LSB
before c/2 is added. The trim c starts each read at 0 and, outside the
preamble, adds the word mean of e, limited to ±4, times 2^-4 per word, a
fixed gain. Neither takes a word with ``hold``, the estimate also holds
while ``ta`` is set, and the trim holds for 255 more words after the last
word with ``ta``. With 3 LSB of DC and a
sine baseline wander of 3 LSB and a period of 4,096 T or 8,192 T, a
32,768-bit sector at 30 dB has no bit error.

The gain starts each read at AGC_CTRL.GAIN_INIT. Over the first ACQ_TRACK
bits it drives the mean y² of the frontend output towards AGC_TARGET, with
AGC_CTRL.MU_PRE. The power is taken per word with the square of the word's
mean removed, so a DC error does not count as signal. For the rest of the
fragment it drives the correlation of the slicer error e with the decision ŷ
to zero with AGC_CTRL.MU_DD, while the LMS adapts, which holds y at the level
scale of the target. The word sum of e·ŷ is limited to ±8P(\|G0\| + \|G1\| +
\|G2\|), a word mean of e of 8 Y LSB at the outer level. Neither loop takes a
word with ``hold``, both hold while ``ta`` is set, and later fragments of a
read keep the gain.

The two data-field limits keep words that clip at the ADC without setting
``hold``, which drive y to its rails, from moving the DC estimate and the gain
so far that the decisions go wrong and hold them there.

The reset AGC_TARGET of 256 is the preamble power that the reset target
gives with the reset FIR taps (a 2T preamble gives y = ±16). Firmware that
loads trained taps and a target must load the AGC_TARGET that they were
trained with. A preamble gain above the data-field gain is taken as DC by
both DC loops wherever the data has a nonzero mean level.

The following table gives the bounds that the gain and the adaptation meet
at the default build. They hold with the trained FIR_TAP, GAIN_INIT and
target, the reset values of the other registers, PW50/T = 2, 30 dB and
ω = 1. A 40,960-bit sector is taken with its amplitude ramped linearly in dB
by ±1 dB across the data field, or with a step of 0.5 dB at its middle. The
sampling phase is the position of each interpolant against the true bit
instant, and the gain is the frontend's 4.8 gain, which only a testbench
probe can see.

=====================================================  ===========================
Quantity                                               Bound
=====================================================  ===========================
bit errors in the sector                               0
drift of each adapted tap from its value at the end    12 LSB of the 2.8 tap
of the preamble, over the whole sector
change of the mean sampling phase from data bits       0.04 T
4,096 to 6,143 to the last 2,048 data bits
gain after a 0.5 dB step, part of the step made up     at least half
within 2,048 bits
gain from 8,192 bits after a 0.5 dB step to the end    within 0.2 dB of the gain
of the sector                                          before the step scaled by
                                                       the step
gain that the preamble loop settles to on a 2T         within ±2 % of its mean
preamble, over the initial sampling phase              over the phase
level scale of y against the target levels of the      within ±2 % of 1.0
written bits (section 10.5), from data bit 8,192 to
the end of the sector, at 30 dB and also at 23.6 dB
=====================================================  ===========================

10.2 Thermal asperity
---------------------

The detector takes the mean of the P DC-corrected samples of a word in ADC
LSBs. A word is over the threshold when the magnitude of that mean is strictly
above TA_THRESH. Detection runs from ACQ_TA bits after the gate rise.
TA_ASSERT consecutive words over the threshold set ``ta``, TA_RELEASE
consecutive words not over it clear ``ta``, and a ``ta`` that has lasted
TA_MAX words is cleared by force. If every word of that ``ta`` run was over
the threshold, the DC estimate is reloaded from the word mean at the forced
release. Otherwise the estimate is kept, because the mean of a data word also
carries the data's own low-frequency content. ``ta`` is clear outside a
fragment.

From ACQ_TA bits after the gate rise, inside a fragment, the words over the
threshold also form runs, which set ``hold``. A run starts at a word over the
threshold when no run is open, and it takes the sign of that word's mean.
Every later word over the threshold with the same sign is counted in the run.
The run ends at a word over the threshold with the other sign, which starts a
new run, or at the TA_RELEASE-th consecutive word not over the threshold,
which is the run's last word. ``hold`` is set from the word on which the
count of a run reaches TA_ASSERT up to the run's last word, and on every word
with ``ta``. A TA_ASSERT or TA_RELEASE of zero acts as one here. No loop
takes a word with ``hold``. This applies to the frontend's DC and gain loops
on the preamble and on the data field, where the feedback word carries its
own sideband, to the LMS, to the equalizer's DC trim, and to the timing loop
and the zero-phase start.

The sign keeps the data out of the hold. At PW50/T = 2 a transition between
two long runs puts most of its pulse into one word, whose mean can pass the
reset TA_THRESH, but such words alternate in sign from one transition to the
next, while the words of an asperity keep one sign. An asperity whose word
means dip under the threshold for fewer than TA_RELEASE words stays in one
run, however often the dips restart the count towards ``ta``.

When ``hold`` rises, the DC estimate and the gain are loaded back with the
values they held before the first word of the run. A rise of ``ta`` inside a
held run loads nothing more, and a forced release that reloads the DC
estimate inside a run moves the value loaded back to the reloaded one. When
``hold`` rises on a data word, both loops also drop every data-field step for
the next 46 clocks. The load takes back the steps that came from the feedback
of the words up to about 34 clocks ahead of the run, and the drop keeps out
the feedback of the run's own words, which is still in flight.

A run is held only from its TA_ASSERT-th word over the threshold on. The
frontend's loops take back the earlier words of the run when ``hold`` rises,
but the LMS and the trim keep what they took from them. These are at most
TA_ASSERT - 1 words over the threshold and the dips between them, which is
at most (TA_ASSERT - 1)·TA_RELEASE words. The trim's limit allows at most
0.25 Y LSB per word, so they move the trim by at most
0.25·(TA_ASSERT - 1)·TA_RELEASE Y LSB (3 Y LSB at the reset values). A run
that ends before its count reaches TA_ASSERT is taken by every loop.

The DC estimate starts each read at 0, so a DC offset above TA_THRESH at the
gate rise raises ``ta``, which holds for TA_MAX words until the forced
release reloads the estimate.

Every rise of ``ta`` is a TA event and is counted in CNT_TA. A decaying tail
whose word means hover near TA_THRESH can clear ``ta`` and set it again, so
one asperity can give more than one event, and its LLRs are erased only on
the words that carry ``ta``.

An asperity that ends before its ``ta`` has lasted TA_MAX words, or that
raises no ``ta`` at all, can leave wrong data bits from bit b0 to 256 words
after its last word with ``ta``, or after its own last word when it raised
none. Bit b0 lies C + 3 bits before the first bit of the word that holds the
asperity's first sample, because the decision of a bit takes in the samples
up to C bits after it through the FIR and two more through the target. When
the written bits up to b0 end in an alternating run (every bit differs from
the one before it), the span starts instead at the first bit of that run.
The target has a null at half the bit rate, so it gives an alternating run
and the same run shifted by one bit the same output, and the detector can
decide such a run shifted when the asperity hides its end. No data bit
outside that span is wrong, except where the asperity's own tail goes on
below TA_THRESH after ``ta`` clears. Such a tail can leave wrong bits past
the span while it lasts. This is the span that the testbench leaves unchecked
in the data-field asperity cases of ``make test-top`` (ta, ta_data_loops,
the ta_unflagged cases, the two ta_alt_run cases and the four ta_late_flag
cases) and ``make test-targets`` (ta_data_loops_p4, ta_erase_p4, the same
cases at P = 4 and ta_unflagged_20_p4). Every one of them passes except
ta_unflagged_12, ta_unflagged_12_p4 and ta_unflagged_20_p4, which are
expected failures. The late-flag cases hold asperities of ±20 to ±28 LSB and
7 to 40 words at TA_ASSERT 8 or 12, and the word means of the longer ones
dip under TA_THRESH several times, so ``ta`` rises only on their last few
words. An asperity that outlasts TA_MAX has no stated span. After the forced
release the DC estimate is wrong when the asperity ends, ``ta`` can rise
again for another TA_MAX words, and data bits can stay wrong to the end of
the read.

The span is not met by an asperity that stays under TA_THRESH and still
shifts y by about one target level, nor by an asperity over TA_THRESH whose
runs of words over it end before TA_ASSERT.

10.3 Detector
-------------

Bits b are 0 or 1 and a = 2b - 1. The trellis state is
s = {b_{k-1}, b_{k-2}, b_{k-3}, b_{k-4}} with b_{k-1} as the most significant
bit. Branch t = {b_k, s} has five bits with b_k as the most significant, so
BRANCH_M[t] belongs to the pattern b_k ... b_{k-4}, the next state is t >> 1
and the pattern class is c = t >> 2 = {b_k, b_{k-1}, b_{k-2}}. The branch
metric of branch t is computed from the FIR outputs y as follows.

* pred_c = (P1_c·y_{k-1} + P2_c·y_{k-2} + 32) >>> 6, with P1 and P2 from
  PDNP_PRED[c] in signed 1.6.
* z_c = y_k - pred_c and d_t = z_c - BRANCH_M[t].
* q_t = min(abs(d_t), 63) and s_t = q_t².
* BM_t = min(255, (s_t >> WSHIFT_c) + (WADD_c ? s_t >> (WSHIFT_c + 1) : 0)
  + BIAS_c), with the fields of PDNP_WEIGHT[c].

The noiseless value of branch t is
M_t = ŷ_k - (P1_c·ŷ_{k-1} + P2_c·ŷ_{k-2}) / 64 with
ŷ_j = G0·a_j + G1·a_{j-1} + G2·a_{j-2}, rounded half up and saturated to
eight bits, which is what BRANCH_M[t] is meant to hold.

The PDNP tables are scaled to 20 metric units per nat. With σ_c² the residual
variance of class c, the shift-add weight of PDNP_WEIGHT[c] is meant to hold
10/σ_c² and BIAS_c to hold 10·ln(σ_c²/σ_min²), rounded as the training does,
so that a path metric is 20 times the negative log-likelihood of the path in
nats. The weight is programmed at most 1.0, so a class variance below 10 LSB²
gets 1.0, with fewer units per nat. A weight of 1.5 would clip the branch
metric at 255 from a branch error of 13 LSB on, below the 16 LSB by which an
adjacent-bit error event differs from the true path.

At every add-compare-select the metric difference g of the two paths into a
state gives rel = min(g >> REL_SHIFT, 127), and a bit's reliability is the
smallest rel of the competitors that decide it otherwise. The output LLR of a
bit has the magnitude max(1, min(31, round(LLR_SCALE·rel))), with LLR_SCALE
in unsigned 2.2 and a half rounded up, and it is negative for a decided 1.
A detected bit never gets 0. One LSB of the LLR stands for
2^REL_SHIFT / (5·LLR_SCALE) nats with LLR_SCALE as its 4-bit code, which is
1.28 nats at the reset values REL_SHIFT = 5 and LLR_SCALE = 5 (1.25).

The detector decides each core block of B bits in its own window. At the
operating point where the hard-decision BER is 1e-3, at most 0.1 % of the LLRs
in the first and in the last U bits of a block may differ from those of a
continuous SOVA with the same D and U, and none in the rest of the block.

10.4 Timing probe
-----------------

The sampling instants of the timing unit can be observed on internal signals
of ``rfl_timing``, which keep their names and meaning. They are listed in the
following table.

================  ================================  ==============================================
Signal            Type                              Meaning
================  ================================  ==============================================
``word_valid``    logic                             a word of P samples enters the NCO
``word_side``     ``rfl_side_t``                    sideband of that word, ``rise`` on the first
                                                    word of a fragment
``inst_valid``    logic [P:0]                       instant k of the word is interpolated
``inst_base``     logic [P:0][clog2(P+1)-1:0]       base sample index of instant k
``inst_mu``       logic [P:0][7:0]                  fractional position of instant k, 1/256 sample
================  ================================  ==============================================

The NCO registers its outputs, so ``inst_valid``, ``inst_base`` and
``inst_mu`` in cycle t belong to the word that had ``word_valid`` in cycle
t - 1. Let w count the words with ``word_valid``, with w = 0 for the word
whose ``word_side.rise`` is set. The sampling position of instant k of word w,
in ADC samples after the first sample of the rise word, is

  t(w, k) = P·w + inst_base[k] - 1 + inst_mu[k] / 256

The constant -1 holds because base 0 interpolates between the last sample of
the previous word and sample 0 of the current one. At ``inst_mu`` = 0 the
interpolant equals the sample exactly. The position is the one the
interpolator uses, with the NCO phase truncated to eight fractional bits.

The valid instants of a word always form a prefix of ``inst_valid``. Taken
in word order, and in order of k within a word, they form the interpolant
stream one for one, so the repacker neither drops nor adds an interpolant,
except after an overflow, and except that at the word that carries ``rise``
it drops the newest whole words of P that it holds when it holds P or more.
Dropped interpolants count in n, so the lane rule below holds across such a
drop. Let n be the index of a valid
instant in that stream, counted from reset, and n0 the index of the first
valid instant of the rise word. Instant n becomes lane n mod P of an output
word. The fragment's first output word (the one with ``side.rise`` at the
timing output) starts at the first index at or after n0 that is a multiple
of P, so bit i of the fragment, in stream order, is the instant with

  n = n0 + ((P - n0 mod P) mod P) + i

The first few instants of the rise word can therefore fall in the last
output word before the fragment. The zero-phase start jump changes only
``inst_base`` and ``inst_mu`` of the word it is applied to, and the rule
above holds across it. An instant reaches the repacker four clocks after it
is valid, and it leaves in the output word registered in that clock or in a
later one, depending on how many interpolants the repacker holds.

10.5 Gain probe
---------------

The gain of the frontend can be observed on an internal register of
``rfl_frontend``, which keeps its name and meaning. It is listed in the
following table.

==============  ================  ==============================================
Signal          Type              Meaning
==============  ================  ==============================================
``gain_acc_q``  logic [23:0]      gain with 12 fraction bits below the 4.8 gain,
                                  so bits [23:12] hold the 4.8 gain (256 = 1.0)
==============  ================  ==============================================

Let w count the words at the frontend input, with w = 0 for the word whose
``side.rise`` is set, so that word w starts at bit count P·w. The gain of
word w is the value the register holds in the cycle that word w is at the
frontend input. The bounds of section 10.1 are read from it as follows.

* The gain that the preamble loop settles to is the gain of word
  ACQ_TRACK/P + 24. The last update of the preamble loop has landed by then,
  and the slicer error of the first word after the preamble has not yet
  returned to the frontend.
* The gain before a step is the mean gain over the 2,048 bits before the
  step. The part of the step made up within 2,048 bits is taken from the gain
  of the word that holds the bit 2,048 bits after the step.
* From 8,192 bits after the step to the last data bit, the gain of every
  word is compared with the gain before the step divided by the amplitude
  ratio of the step.

The level scale is read from the equalizer output at the frontend's feedback
ports, y = ``eq_yhat_i`` + ``eq_err_i``, taken lane by lane from every word
with ``eq_valid_i`` and ``eq_side_i.rg`` from the word with
``eq_side_i.rise`` on. The j-th y of a fragment is the FIR output of the
j-th interpolant of the fragment in the order of section 10.4. Each
interpolant is given the written bit whose instant lies nearest to its
sampling position, after the mean offset over the fragment is taken off.
For a lag m, y is compared with L = G0·a_{k+1} + G1·a_k + G2·a_{k-1}, where k
is the bit of the interpolant m places earlier. The level scale is
s = Σ y·L / Σ L² over every y whose bits k - 1 to k + 1 lie in the data
field from data bit 8,192 on, with m from 0 to 20 chosen for the largest
correlation Σ y·L / (Σ y²·Σ L²)^½. At least half of those data bits must be
matched.

10.6 Zero-phase start
---------------------

The zero-phase start measures the 2T preamble on the frontend output over K
sub-windows of 16 samples, where K is the number of whole sub-windows in
ACQ_DFT_END - ACQ_DFT_START bits, at most 32. With K below 2 it does not run
and the loop stays open for the fragment. Sub-window i holds I and Q of its
samples against the sequence 1, -j, -1, j, and its phase φ_i is taken in
bits. The frequency preset is ω = 1 - ρ, limited to ω_nom ± 2^-6, where ρ is
the least-squares slope of the unwrapped φ_i in bits per sample. The phase
jump is applied to the last word of the window, so that its first instant
lies on the line fitted through the φ_i, moved by the target and FIR phases
at 1/(4T) and by ZPS_TRIM.

A sub-window is dirty when ``hold`` is set on one of its words or on one of
the four words after it. The frontend sets ``hold`` from the word that
brings a run of words over its threshold to TA_ASSERT (section 10.2), and
the first word of an asperity can stay under the threshold. With a
dirty sub-window in the window, the line is fitted through every clean
sub-window, each clean φ_i unwrapped from the clean one before it, and
extrapolated to the last word of the window. The jump keeps its clock.

A window with a dirty sub-window and no clean run of at least 6
sub-windows is not fitted. It is then measured again, once per fragment, in
a second window that starts with the fifth word after the last word of the
first, that is 16K + 4P bits after ACQ_DFT_START. The second window holds
K2 = min(K, floor((SYNC_WIN_START - ACQ_DFT_START - 16K - 4P)/16)) whole
sub-windows, with SYNC_WIN_START counted from the gate rise as the ACQ_DFT
bounds are, and K2 = 0 when that difference is not positive. With K2 of 6
or more the first window gives no preset and no jump, the loop stays open,
and the second window is marked, fitted and jumped exactly as a first
window of K2 sub-windows would be, with its jump at the same latency after
its own last word. The SNR measure of section 10.8 keeps the first window.
With K2 below 6 the first window is used as it is. The second window must
hold preamble only, so where one can be measured SYNC_WIN_START must not
exceed the preamble length less P bits. An asperity inside the second
window can leave it no clean run of two, and it then gets a zero jump even
where the first window alone would have had a phase-only jump. A word
without ``rg`` ends either window with no jump, and a ``rise`` starts the
zero-phase start again.

A window that is used and not fitted gets no preset and the loop closes at
ω_nom. With a clean run of 2 to 5 it gets a phase-only jump. The phase φ_c
of the last clean sub-window c is carried to the last word of the window at
ω_nom, over 16(K - 1 - c) + 9 - P samples (K2 in place of K for a second
window), and the jump keeps its clock. With no clean run of 2 the jump is
zero. The gear after either jump is given in section 4.3. A wholly clean
window is fitted at any K from 2.

After a zero jump the loop can close more than about a quarter bit from the
bit centre, where the 2T preamble gives the decisions (L, 0, -L, 0), the
masked word sum is 0 and the loop does not move. Within a fragment that took
a zero jump, a lane of a word the loop takes keeps the pattern when its
slicer decision is the negated decision two bits earlier and is zero exactly
when the decision one bit earlier is not, the earlier decisions reaching
back into the previous word. The word is hung when more than P/4 of its
lanes keep the pattern (3 of 8, 2 of 4). Every zero decision votes +1 when
its y has the sign of the decision before it and -1 otherwise.

The hang-up span opens at the first word the loop takes after the zero jump
and holds that word and every later word of the fragment up to 32/P + 1
words (5 at P = 8, 9 at P = 4), including words under ``hold``. At the third
hung word of the span the NCO instants move later by 5ω/8 samples when the
votes of the three hung words sum above 0 and by 3ω/8 otherwise, with ω the
loop's step one clock before the move. The move applies to the NCO decision
13 clocks after the NCO decision of the third hung word. The loop takes none
of the next 16 words at the phase detector, which hold every word
interpolated before the move. A span that ends with fewer than three hung
words gives no move. A fragment has one span, so it takes one move at most,
and a fragment whose window was fitted or took a phase-only jump takes none.

The move must land on the preamble. A move in the sync mark or the data field
shifts the bit index of every later instant, which the framer does not take
up. The loop takes its first word two words after the window's last word, so
the latest move applies to the word that starts 15P + 32 bits (152 at P = 8,
92 at P = 4) after the first bit of the window's last word. The preamble must
therefore extend at least 15P + 32 bits past the first bit of the last word
of the window that gave the zero jump. Words that the loop does not take
before the span opens, under ``hold`` for example, delay the span and this
bound by as many words. The second window ends closer to the mark, and with
the window ending at bit 392 and a 520-bit preamble a move cannot land on the
preamble at P = 8.

K below 6, or ACQ_DFT_START below 16 bits, is outside the range for which
the figures of this datasheet hold.

10.7 LLR calibration
--------------------

An LLR of magnitude m stands for a wrong hard decision with probability
1 / (1 + exp(m·u)), where u is the unit of the LLR in nats per LSB at the
reset LLR_SCALE. At 23.6 dB, where the floating-point model reaches BER
1e-3, the LLRs of the data bits must meet two limits.

* At most 20 % of them have magnitude 31.
* Each magnitude forms a bin, whose expected error count is the sum of
  1 / (1 + exp(m·u)) over its bits. In every bin with at least 20 expected
  errors, the measured count lies within a factor of 2 of the expected one.

An erased data bit (LLR 0) counts as an error. The unit u is 1.28 nats per
LSB at the reset REL_SHIFT and LLR_SCALE (section 10.3).

The check is made by ``make test-targets`` (cases llr_236 and llr) over one
read of 16 sectors of 40,960 bits at ω = 1, which holds 655,360 data bits.
Its results are given in the Riffle-RDC Top-Level Test Plan, section 8.3.

10.8 Timing loop normalization
------------------------------

The correction of the timing loop can be scaled by two measured factors, an
SNR factor taken once per fragment on the preamble and a pattern factor
taken over blocks of data words. Each is a signed code c in quarter octaves,
which stands for a gain of 2^(c/4). TIM_NORM.SNR_EN and TIM_NORM.PAT_EN
enable them. A disabled factor has the code 0. With both disabled the loop
is exactly the loop without the normalization. The normalization adds no
clock to the loop latency.

Both factors use the log code L(v) = 16·floor(log2 v) plus the four bits
below the leading one of v, a piecewise-linear log2 in 1/16 octave. L(0) is
taken as 0.

The SNR code is measured over the samples of the zero-phase start window
(N = 16K samples, section 10.6). E is the sum of the squared samples, and I
and Q are the sums of the samples against the sequence 1, -j, -1, j over the
whole window. With tone = 2(I² + Q²) and noise = N·E - tone, the measure is
snr = min(max(L(tone) - L(noise), 0), 255), or 255 when noise is 0 or
less. Its unit is 1/16 octave of power ratio (0.188 dB). The code is
TIM_SNR_GAIN[i] for the highest i with snr ≥ TIM_SNR_THRESH[i], and 0 when
snr is below every threshold. The thresholds must ascend. The code is 0 for
a fragment whose first window saw ``hold`` on one of its words or is not
fitted, and for one where the zero-phase start does not run. It applies from
the jump to the next ``rise``.

The pattern code is formed from the slicer decisions ŷ at the phase
detector. A decision has the 3-bit slot {s, m}, where s is 1 when ŷ is
negative and m is the first of the four level magnitudes ``|G0 + G1 + G2|``,
``|G0 + G1 - G2|``, ``|G0 - G1 + G2|`` and ``|-G0 + G1 + G2|`` that equals
``|ŷ|``. Lane k of a word adds the weight TIM_SLOPE[8·slot(ŷ_k) +
slot(ŷ_(k-1))] to the block sum S, where lane 0 pairs with lane P-1 of the
word before. Only the words whose detector sums the loop takes are counted.
A block holds 32·2^PAT_WINDOW counted words and the first block of a
fragment starts at its first counted word after the jump. At the end of a
block, with R = PAT_REF·P·(words in the block)/16, the code is

  ``pat = min(max(floor((L(R) - L(S) + 2) / 4), PAT_MIN), PAT_MAX)``

and PAT_MAX when S is 0. PAT_MIN must not exceed PAT_MAX. The code applies
to the words of the next block whose sums leave the phase detector at least
three clocks after the sum of the block's last word. With a counted word in
every clock, the first two words of the next block therefore keep the code
before. The code is 0 from the ``rise`` until the first block of the
fragment ends, and a block left open at the end of a fragment is dropped.

For each counted word the codes are added and limited, code =
min(max(snr + pat, -32), 31), and split into shift = floor(code/4) and
frac = code - 4·shift. The loop filter takes (4 + frac)·err in place of the
word sum err of the detector, exactly and with two more fraction bits, which
its shifts drop. The geared shifts of section 4.3 become
min(max(Kp - shift, 0), 15) and min(max(Ki - shift, 0), 15). Both paths of
the loop filter then see err·m·2^shift with m = 1, 1.25, 1.5 or 1.75, rounded
only by the shifts. The lock detector takes err itself.

With TIM_NORM.PD_MASK set, lane k adds nothing to the detector's word sum
err when TIM_SLOPE[8·slot(ŷ_k) + slot(ŷ_(k-1))] is 0. The slots are those of
the pattern code, taken from the slicer decisions, so a lane at a slicer tie
is masked by the pair of the smaller level even though the detector takes y
as its decision there. The mask acts on the sum of the loop and of the lock
detector alike. It does not change the pattern code, whose masked lanes add
their weight of 0 in any case. With the reset table the masked pairs include
the two pairs of equal outer levels, which carry no timing information
inside a long run and only add noise, and the pairs with a decision of 0,
whose slope is zero or negative. Note that with PD_MASK set a TIM_SLOPE
entry of 0 removes its pair from the loop, and a table of zeros leaves the
loop without correction.

The following cases need care.

* Words without transitions usually add 0 to S but still count toward the
  block, whose R is set by its length. Only the ratio R/S matters, so a
  block of long runs gives a high code and a block with S = 0 gives
  PAT_MAX.
* Words under ``ta`` are not counted and do not advance the block.
* Both codes restart at every fragment. The SNR code of the previous
  fragment stays with that fragment's words still in the loop.
* R scales with P and a block holds the same number of words at every P, so
  at P = 4 a block spans half as many bits as at P = 8.
