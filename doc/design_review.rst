=============================
Riffle-RDC Design Review Log
=============================

1. Findings
===========

Before design work, concrete cases were worked through the architecture plan
and its budgets were recomputed. Each finding below is a case that failed on
the plan, with its severity, the change made and the test or run that covers
it. A finding whose
test does not exist or does not pass yet is marked so in the last column, and
it stands in the known-issues list of the README.

1.1 First review
----------------

The first review produced the following findings.

=====  ============================================  ===========  ============================================  ==========================================
Id     Failing case                                  Severity     Fix                                           Covered by
=====  ============================================  ===========  ============================================  ==========================================
DR-1   At +1,000 ppm with a 256-bit preamble, a      missed       DFT on the unequalized samples with the       not met: make test-acq, float model, 93
       phase measured after the equalizer and a      target       expected phase rotated by the FIR's own       and 91 of 100 lock; RTL lock test not yet
       frequency preset applied late left about                   phase, frequency from the phase slope over    written
       0.2 T of phase error at bit 256                            the whole span, one combined correction
DR-2   The loop, closed right after the phase jump,  missed       Phase-detector outputs of words               partly: make unit-timing checks the jump
       received detector outputs of words            target       interpolated before the jump are blanked      and the hold after it; no directed
       interpolated before the jump and corrected                                                               single-correction trace yet
       it a second time
DR-3   A preamble AGC on the sum of magnitudes       missed       Power estimate (sum of squares over whole     not yet covered by a committed test
       moves by 3 dB with the sampling phase         target       2T periods)
DR-4   The loop latency by the stage rule is 18      lesser       Budget set to 18 clocks, gains and jitter     make unit-timing, 16 clocks measured
       clocks, not the 14 assumed for the gains                   analysis use the measured figure
DR-5   A long stall in a 64-sector read filled the   data loss    A sector refused from its first beat takes    make test-top (overflow, 20 sectors), make
       sector queue with refused sectors and the                  no queue entry, only a run count, and a       unit-outbuf, make formal-outbuf; a
       next sector was lost                                       full queue refuses like a full RAM            64-sector stall not yet run
DR-6   A format change after a read's last framed    data         Lock from the push of a read's first          make test-top (format)
       bit padded the draining sectors to the new    corruption   descriptor until its last sector has left,
       length, and a write could meet the capture                 and each queued sector keeps its own length
DR-7   A reset of one domain alone left the          corruption   Both FIFO sides reset by either domain's      partly: make test-top (rst_apb, regs,
       descriptor FIFO pointers out of step, so      or hang      reset, pushes refused while it is active      rst_rise pass; rst_chan fails on a timing
       stale descriptors replayed or pushes hung                                                                slip, known issue)
DR-8   A descriptor pushed while an aborted read's   data         Without an active read, descriptors without   make test-top (drop_push, discard,
       flush was in progress framed sectors of a     corruption   ``first`` are discarded and counted           rg_drop)
       read that no longer existed
DR-9   The last U core bits of each SOVA block were  lesser       Window tail of D + U with U = D/2             make unit-sova-ref, no LLR differs at 23.5
       decided on unsettled states                                                                              dB; tolerance in the datasheet
DR-10  Multipliers per branch metric and engine      budget       Shift or shift-add weights, storage in RAM    not met: make synth, SOVA 343.9k
       buffers in enable flops put the SOVA over                  wrappers or clock-gated storage, budgets
       its cell budget                                            re-split bottom-up
DR-11  At the default the engine count has no        missed       Engines move between windows with no idle     make test-top (throughput_4kib, 64 sectors
       slack, so one idle clock per window breaks    target       clock                                         of 32,768 bits)
       the 8 bits per clock
=====  ============================================  ===========  ============================================  ==========================================

1.2 Second review
-----------------

A second reading of the plan against the requirements gave the following
cases. Nothing was run for them at the time. The fix is in the interface
datasheet.

=====  ============================================  ===========  ============================================  ==========================================
Id     Failing case                                  Severity     Fix                                           Covered by
=====  ============================================  ===========  ============================================  ==========================================
DR-12  After an abort, a ``first`` descriptor        data         NO_DESC inside a read aborts it. After any    make test-top (abort_push)
       pushed before firmware saw the event paired   corruption   abort every descriptor is discarded until
       with a fragment of the old read, and a late                one carries ``restart``
       push completed a split sector with the wrong
       fragment's bits
DR-13  A 4 KiB sector with LDPC parity does not fit  missing      Sector maximum 40,960 bits, buffer sized for  make test-top (sector_40k)
       the 32,768-bit sector maximum or the buffer   function     two such sectors (10,240 beats at P = 8)
DR-14  A DC offset above the TA threshold asserts    hang         TA detection starts at ACQ_TA in the          make test-top (dc_offset)
       ``ta`` before the DC loop settles, which                   preamble, ``ta`` is limited to TA_MAX words
       then freezes every loop for good                           and the DC estimate reloads at the limit
DR-15  The single correction measured after the      missed       The timing unit may measure at its input      not met: make test-acq, float model; RTL
       Farrow leaves too little span before bit      target       over the whole preamble and delay the         measures at the interpolator input
       256 for the frequency estimate                             samples into the interpolator
DR-16  The configuration lock stays closed after a   hang or      Flushed and discarded ``first`` descriptors   partly: make test-top (lock_flush);
       flush, and opens early after ``presetn_ni``   corruption   count as finished, both counts reset with     presetn_ni alone during a drain not yet
       alone                                                      the FIFO, reads begun before that reset are
                                                                  not counted
DR-17  An asynchronous reset of the far FIFO side    corruption   The other domain's reset asserts              not yet covered; a zero-delay simulation
       changes the running side's inputs inside                   synchronously in the running domain and       cannot show it
       their setup window                                         blocks push and pop, pointers pass one
                                                                  more stage
=====  ============================================  ===========  ============================================  ==========================================

2. Checked and found to hold
============================

The reviews recomputed the following and found them to hold: the 12-bit
modulo path metrics (a spread of at most 4 x 255 plus one branch metric, 1,275
against 2,048), the engine-count formula, the one-stage recursions (NCO, ACS,
loop filter, LMS, pointers), back-to-back sector boundaries inside a fragment,
split sectors, the order-matched sideband FIFO beside the SOVA, the 2T tone
cancelling in the DC word mean, and the output buffer in fakeram7_2048x39
macros.
