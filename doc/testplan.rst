==============================
Riffle-RDC Top-Level Test Plan
==============================

1. Testbench
============

The top-level testbench ``rfl_tb_top`` instantiates ``rfl_rdc`` with the
build set by its integer parameters ``LANES``, ``TAPS`` and ``DEPTH``, and
builds ``Cfg`` with ``rfl_pkg::rfl_cfg_make``. The build with four lanes
passes its own AXI4-Stream request type with 4 x 6-bit ``tdata``. ``clk``
runs at 400 MHz and ``pclk`` at a period of 9.7 ns with an unrelated phase,
or at the period that a case sets with ``+pclk_ps``.

The classes live in ``rfl_tb_pkg``. Their roles are given in the following
table.

=======================  ================================================================
Class                    Role
=======================  ================================================================
``rfl_tb_scenario``      randomizes a read under constraints and writes the scenario file
``rfl_tb_model``         predicts sectors, events, counters and status from the scenario
``rfl_tb_afe_driver``    plays the waveform file on ``adc_i`` and ``rd_gate_i``
``rfl_tb_apb_agent``     APB4 accesses, each checked for ``pready`` and ``pslverr``
``rfl_tb_axis_agent``    AXI4-Stream sink with random and long backpressure, and monitor
``rfl_tb_scoreboard``    compares every observed sector with the model
``rfl_tb_coverage``      covergroups on scenarios and observed sectors
``rfl_tb_env``           firmware sequence, resets, end-of-run checks
=======================  ================================================================

The module ``rfl_tb_port_sva`` is bound into ``rfl_rdc`` and checks the
port rules of section 3.

1.1 Three-step flow
-------------------

Every case runs in three steps. The simulation binary is started with
``+plan=<dir>/case.scn +seed=<n>`` and writes the scenario file. The waveform
generator then writes the ADC waveform and the trained register values. The
binary runs again with ``+run=<dir>/case +seed=<n>`` and rebuilds the same
scenario from the seed. Payload bits come from a splitmix64 generator seeded
by the case seed, so both runs hold the same bits.

In the run step the testbench resets both domains, programs its own register
setup and then every line of the register file, sets CTRL.ENABLE, pushes the
descriptors and plays the waveform. After the start-up reset no access is
started until three ``pclk`` edges after ``presetn_ni`` rises, because the
register block refuses accesses for two edges. The run step is started with
``--x-initial unique`` in the build and ``+verilator+rand+reset+2``, so every
flop starts at a random value.

1.2 Scenario figures
--------------------

The scenario fixes the medium and register figures below. The case list
fixes the sector size, the sector count and the kind. OMEGA_NOM is written
from ω_nom and the medium runs at ω_nom(1 + ppm·10^-6), so ω is 1.0 in every
case except the offset and rate cases. The main-path
cases main_4k and main_32k keep LMS_MU at its reset value. Most other cases
set LMS_MU to 15, so that their sequencing checks do not depend on the
adaptation of the equalizer.

================  ===============  ==========================================
Figure            Value            Note
================  ===============  ==========================================
ω                 1.0              OMEGA_NOM = 0x1000000
PW50/T            2.0
SNR               30 dB            as defined by the waveform generator
amp               16 ADC LSB       peak of the isolated transition response,
                                   or as the case sets it
target            8, 16, 8         TARGET reset value
preamble          288 to 352 bits  multiple of 4, random per case
sync mark         0xA1B7, 16 bits  SYNC_TOL 1, or as the case sets it
sync window       256 to 576 bits  SYNC_WINDOW reset value, or as the case
                                   sets it
pad               D + U + 64 bits
gap               1,500 to 2,500   clocks after each fragment
TA_CTRL           0x00040410       TA_THRESH 16, or 8 in ``dc_offset``
TA_MAX            0x400            4 words in ``dc_offset``
ACQ_TA            0x10             0 in ``dc_offset``
================  ===============  ==========================================

The kinds that change the medium or the register setup are listed below.

==============  ==============================================================
Kind            Settings
==============  ==============================================================
offset cases    ω_nom 1.0012, medium at +1,000 or -1,000 ppm around it,
                512-bit preamble
rate            ω_nom 1.0, medium at ω 0.995, one 40,960-bit sector
dc              DC offset of 14 LSB, TA_THRESH 8, ACQ_TA 0, TA_MAX 4 words,
                DC_CTRL.MU_PRE 8, ACQ_DFT 96 to 224 bits
ta_sync         asperity of 60 LSB peak and 64 bits from the fourth mark bit
sync_err        SYNC_TOL 2 and 2 bit errors in the mark, or as the case sets
                them
sync_timeout    mark of fragment 1 written with 3 bit errors, SYNC_TOL 1
lock_flush,     mark of the first fragment written with 3 bit errors,
abort_push      SYNC_TOL 1
format          gap of 6,000 clocks after each fragment, SECTOR_BITS 8,192
                for the second read
agc cases       sampling phase fixed at k/8 of a sample, GAIN_INIT the
                trained value, or 70 % or 141 % of it in agc_low and agc_high
wander cases    DC offset of 3 LSB, or -3 LSB in wander_fast_neg, plus a sine
                drift of the baseline with the amplitude and period of the
                case (section 4)
rst_drain       gap of 9,000 clocks, ``tready`` low from the first data bit
                until 4,000 clocks after the last one has had 400 clocks to
                reach the port
chan_drain      gap of 6,000 clocks, ``tready`` low as in rst_drain but only
                1,500 clocks past that point
edge cases      gap of 4,000 clocks after each fragment
split_reads     reads of one sector in two fragments of half a sector, each
                read pushed after the previous one with ``restart``
rate_restart    rounds of a read at ω 0.995 with ω_nom 0.995, then two restart
                reads of 8,192-bit sectors at ω 1.0 with ω_nom 1.0
PR cases        clean partial-response channel at the reset target, and no
                register file (``+pr_channel``, ``+reset_regs``)
==============  ==============================================================

With ``+pr_channel`` the waveform generator writes a clean partial-response
readback in place of the Lorentzian head. Its bit instants carry the levels
of the target (8, 16, 8) scaled so that the largest equals amp, a
Hann-windowed sinc of ±32 T interpolates between them, and white noise at
the sample times sets the SNR. The reset FIR taps equalize this channel, so
these cases leave out the trained register file with ``+reset_regs``, and
every register that the testbench does not set keeps its reset value.

In rate_restart the medium changes its rate in the middle of the gap before
the first restart read and again before the next read at ω 0.995. The model
times the bits of each fragment at its own rate. OMEGA_NOM and SECTOR_BITS
are written once every pushed read has finished, and the restart read is
pushed after them.

No register reads back the frontend gain. The agc_high and agc_low cases
judge the AGC by the bits alone, and the gain bounds are checked by the
target cases of section 8.2 through the gain probe.

The waveform generator adds the baseline drift at the sample times together
with the DC offset. The model's thermal-asperity rule then takes the drift as
already removed by the DC loop, because the loop follows a drift this slow.

The ``dc`` settings make ``ta`` assert in the preamble for certain, because
the slowed DC loop cannot remove the offset before detection starts. Only the
TA_MAX release with its DC reload can then clear ``ta``, and the DFT window
starts after that release.

2. Reference model
==================

The model replays the read at transaction level, fragment by fragment, in
the order of the read gate rises found in the waveform file. Descriptor
pushes, resets and aborts are placed on the same clock axis. At each rise it
applies the rules of the front half: no descriptor, discard state, a
descriptor without ``first`` outside a read, a read that would exceed the
open-read limit, a ``first`` descriptor, or a continuation. An accepted
fragment delivers its data bits to the open sector and opens a new sector
every SECTOR_BITS bits. Every abort closes the open sector as TRUNCATED,
flushes the model's descriptor FIFO and enters the discard state.

CTRL.ABORT with no read in progress raises ABORT for certain when a
descriptor waits in the FIFO. With the FIFO empty the model accepts ABORT
either way, because the sectors of an ended read may still be in the buffer.
A descriptor pushed after the CTRL.ABORT write is kept and serves the next
gate rise, so a case must end that push at least four clk cycles before the
edge that first samples the gate high (interface datasheet, section 4.3).

A read is open from its gate rise until its end is reported, one clock after
the ``tlast`` of its last sector. A rise whose descriptor would start a read
(``first``, or ``restart`` in the discard state) while 16 reads are open
(``reads_waiting``) raises NO_DESC. With no read active the descriptor stays
in the FIFO, and a read that is active is aborted. Under a long stall a read
whose last sector holds data from within the stall is open at least until
the stall ends, and at most until every sector held by the stall up to its
own has left. A scenario in which the count at a rise may lie on either side
of the limit is rejected. After every rise the model records the FIFO level
and the last clock to which it holds, for the DESC_LEVEL checks of section
3.2.

The sync search is run on the written bits. A scenario is rejected unless
the mark is the only match in the search window for every framer bit count
from 2 bits before to P + 2 bits after the medium index. The distance of
that match is the expected STATUS.SYNC_ERRS. A fragment written to time out
must have no match anywhere in the window, and the model then raises
SYNC_TIMEOUT and aborts the read with the open sector closed where it stands.
STATUS.SYNC_ERRS keeps the distance of the last match.

When an asperity covers the mark, the design may find the mark or time out.
The data after the mark are drawn so that no later position of the window
comes within SYNC_TOL + 2 errors of the mark, so these are the only two
outcomes. The model predicts a timeout. If the first sector seen ends before
the next gate rise, the mark was found, and the model is replayed with it
found before that sector is checked.

A reset of either domain within 16 clocks of a gate rise meets the
descriptor pop, so the descriptor is either popped, and its read aborted at
once, or flushed first. The model sends nothing for that fragment either
way. After ``presetn_ni`` it accepts NO_DESC and ABORT either way, and also
neither, because CTRL.ENABLE returns to 0 with the reset and a rise seen
without it pops nothing. After ``rst_ni`` it expects no event.

``presetn_ni`` alone while no read is in progress aborts nothing. The model
then accepts ABORT either way. A read that ended before the reset and still
has sectors in the stalled buffer raises READ_DONE after the reset, when its
last sector leaves. ``rst_ni`` alone at such a time drops the read from the
buffer, so none of its sectors may leave and it raises no READ_DONE.

A repacker overflow has no predicted time. The model closes the open sector
TRUNCATED with its zero tail anywhere, raises RATE_ERR and aborts the read.
Bits up to 2 x 32 x P + 64 bits before the observed tail are checked, because
bits after the first dropped interpolant can reach the framer before the
abort does.

The ABORT of ``presetn_ni`` alone clears the event set and the counters in
the model. The sector counters are then checked against the port: CNT_SECTORS,
CNT_TRUNC and CNT_OVERFLOW must lie between the sectors sent from 32 clocks
after the reset ended and those sent from the moment it began. A gate that
rises one clock after ``rst_ni`` ends may be seen while the synchronized
channel reset still holds, so its NO_DESC is accepted either way.

The model keeps the configuration lock as the interface datasheet defines it
in section 6.5. Every ``presetn_ni`` alone starts a new count on both sides,
so a read that finishes after it is not counted. The testbench counts the reads pushed, one for every
accepted DESC_PUSH with ``first``. The model records every finished read with
a clock window and, where the output buffer reports it, the number of
sectors of the stream that must have left the port first. A read ended by
its ``last`` fragment finishes when its last sector has left. An aborted
read finishes within its abort window once its open sector, or with none
open every sector written before it, has left. A ``first`` descriptor that is
discarded finishes at its gate rise, and one flushed by an abort within that
abort's window. Apart from the push after a CTRL.ABORT write, a push that
falls inside an abort window is rejected by the model, because it may be
flushed or kept.

2.1 Timing bounds
-----------------

The model does not know the latency of the design. Where a prediction
depends on it, the model gives a range from the bounds below.

========================  ==========  =========================================
Bound                     Value       Use
========================  ==========  =========================================
ADC to AXIS latency       400 clocks  stated with the waveform format
timing slack              32 clocks   synchronizers and the status snapshot
guaranteed buffer         2 sectors   no OVERFLOW below this backlog
largest buffer            8 sectors   sector queue, or 2 x 40,960 bits of RAM
========================  ==========  =========================================

An abort at clock t closes the open sector between the data bit that reached
the ADC at t - 432 and the one at t + 32. A case places the abort so that
this range lies inside one sector, or wholly before the first data bit of the
read, in which case the read sends nothing. A channel reset cuts the read's
output.
Every sector whose last bit reached the ADC 432 clocks plus the stall budget
before the reset must have left the port.

Under a long stall a sector is expected to leave without OVERFLOW when its
last beat enters the buffer with a backlog below two sectors, or when at
most two sectors, itself included, can be in the buffer since the stall
began. The same holds when at most eight sectors, which together fit in
2 x 40,960 bits, can be in the buffer since the stall began, because the
sector queue holds eight stored sectors. It is expected
to leave with OVERFLOW when its first beat enters after more beats than the
largest buffer holds, while the stall still lasts. It is also expected to
leave as zero beats with OVERFLOW when eight sectors whose first bits
reached the ADC after the stall began are ahead of it and its own first
beat enters while the stall lasts, because no queue entry is released
during the stall. Other sectors may carry either flag.

The ``ta`` sideband of a thermal asperity is predicted from the waveform
itself. The word mean of the ADC samples, less a DC estimate, is run through
the detection rule of the datasheet from ACQ_TA bits after the rise: ``ta``
rises after N = 4 words whose corrected mean has a magnitude above
TA_THRESH, falls after M = 4 words not above it, and is cleared by force
after TA_MAX words. The DC estimate is zero at the rise and takes the word
mean at a forced release that follows a run of words all above TA_THRESH.
Because a word mean close to the threshold may fall either way, the rule is
run at every 1/16 LSB from TA_THRESH - 2 to TA_THRESH + 2. Three levels are
not enough, because a tail that hovers near the threshold can clear ``ta``
and set it again at one level and not at the levels beside it. A word
flagged in every run must carry ``ta`` and a word flagged in any run may
carry it, with one word of slack at each end of every run of sure words. A
case whose asperity is flagged in none of the runs at TA_THRESH + 2 is
rejected. A sector holding a sure ``ta`` bit must carry TA, a sector holding
only possible ``ta`` bits may carry it, and with TA_ERASE set the sure bits
must be erased. CNT_TA and the count of TA events must lie between the
smallest and the largest count of the runs.

An asperity that starts in the data field leaves its bits unchecked over
the span of the interface datasheet (section 10.2), from C + 3 bits before
the word that holds its first sample to 256 words after its last word with
``ta``, or after its own last word when it raised no ``ta``. The ports do
not show ``ta`` word by word, so its last word with ``ta`` is taken as the
word after the last one that the detection rule flags at any level of the
sweep. For a square pulse its own last word is the one that holds its last
sample, and for a decaying pulse the word in which the waveform generator
cuts the decay. Every asperity has its own span, and the bits between two
spans are checked.

In any other read, such as one with an asperity in the preamble or over the
mark or one with a DC offset, bit signs are not checked from the asperity's
first word until its tail has decayed below 2 LSB over 16 words or until
256 words after the last possible ``ta`` word, whichever is later, and for
64 words beyond that, because the DC loop only starts to follow the tail
when ``ta`` falls. A DC offset released by TA_MAX leaves no tail, so only
the possible ``ta`` words and 4 words after them are left unchecked,
starting from the first run of possible ``ta`` words that reaches the data
field. With ``+check_from_mark`` this range is checked as well, so every
data bit from the mark on is compared.

Asperities placed with ``+ta_data`` or ``+ta_pre_square`` are square pulses.
With several of them in the data field the detection rule is applied to each
on its own, over the words from halfway after the start of the asperity
before it to halfway to the start of the next, so that each gets its own
``ta`` prediction. With ``+check_ta_gain`` the mean frontend gain over the 64
words after the last possible ``ta`` word of each asperity must lie within
0.2 dB of its mean over the 64 words that end a word before the pulse. The
DC estimate and the gain are loaded back when ``hold`` rises, and no loop
takes a word with ``hold`` (interface datasheet, section 10.2), so the
asperity must leave the gain where it was, and 0.2 dB is the bound of the
settled gain after a step in section 10.1.

3. Checks
=========

3.1 Per sector
--------------

The scoreboard checks the items below on every sector that leaves the port.

* The sector has SECTOR_BITS/P beats, ``sos`` is set on the first beat only
  and ``tlast`` on the last beat only.
* OVERFLOW, TRUNCATED and TA flags are zero before ``tlast`` and equal the
  prediction on ``tlast``.
* Every bit before the zero tail is a non-zero LLR whose sign equals the
  written bit. A single bit error or erasure fails the case.
* The zero tail starts where the model predicts. A sector with OVERFLOW may
  start its zero tail anywhere, and every LLR after its start is zero. Unless
  it is also TRUNCATED, its tail starts on a beat boundary and covers at
  least one beat, so OVERFLOW marks exactly the sectors that lost beats.
* Sectors leave in order and none is missing or extra.

When the LDPC is always ready, three more checks apply to every sector that
lies within one fragment and is not truncated: no idle clock between its
first and last beat, at most one idle clock after the previous sector of the
same fragment, and its last beat within 320 clocks (plus 2 clocks of
bookkeeping slack) of the ADC word that held its last bit. The longest such
latency is printed in the run log.

3.2 End of run
--------------

After the last expected sector the testbench waits 64 pclk cycles for the
status snapshot and checks the following.

* IRQ_STATUS equals the predicted event set exactly, apart from the bits the
  model leaves open, and ``irq_o`` equals its OR with IRQ_ENABLE.
* CNT_SECTORS, CNT_TRUNC, CNT_SYNC_TIMEOUT, CNT_TA and CNT_DISCARD equal the
  model. CNT_SECTORS also equals the sectors seen since the last channel
  reset, and CNT_OVERFLOW the sectors seen with OVERFLOW. After an APB reset
  alone the sector counters are checked against the port as in section 2.
* DESC_LEVEL equals the model, STATUS.CHAN_RESET and STATUS.CFG_LOCKED are
  clear, and STATUS.SYNC_ERRS equals the distance of the last match.
* A W1C write clears IRQ_STATUS and ``irq_o``, and CTRL.CNT_CLEAR clears the
  counters.

In the cases run with ``+irq_poll`` the firmware reads IRQ_STATUS without
pause while it waits, counts every bit it finds set and clears it. At the end
the count of each event must equal the model's number of instances: one
NO_DESC per ignored gate rise, one DISCARD per discarded descriptor, one
READ_DONE per read that ends normally, one OVERFLOW per sector seen with
OVERFLOW, and the range of CNT_TA for TA. The READ_DONE count is exact also
under a stall, because the output buffer keeps a read-end record for each of
the 16 reads that may be open and reports the ends one per clock.

In the cases run with ``+level_poll`` the testbench reads DESC_LEVEL once,
shortly after every gate rise, and compares it with the level that the model
recorded for that rise. The level holds until the next push or action, or
until the gate falls. A fragment that may abort inside its gate (a mark
that is not certain to be found, or a repacker overflow) flushes the FIFO at
a clock that the model does not know, so its level holds only at the rise. A
read made later than the timing slack before the level may change is not
judged, and the case fails unless at least one read was judged. The
abort_rise cases read DESC_LEVEL after the rise of every fragment that their
abort is timed against, and fail when the model has no certain level there.

Every test with a ``first`` descriptor also checks that STATUS.CFG_LOCKED is
set after the push and that a CFG write then ends with PSLVERR and changes
nothing.

In the lock cases lock_flush, format, abort_push, drop_push and abort_early,
and in every case run with ``+lock_poll``, the testbench reads STATUS without
pause while it waits for the next action, and once more at the end. With
``+lock_poll`` a CFG write must also be taken at the end, and with
``+irq_poll`` as well each STATUS read is followed by an IRQ_STATUS poll.
CFG_LOCKED must be set when fewer reads can have finished at the end of the
access than were pushed, and clear when all of them had finished for certain
32 clocks before its start. Other reads are not judged, nor is a read that
spans the planned clock of an APB reset, because the reset is applied only
after that read. Each of these cases fails unless the flag was judged both set
and clear at least once. The abort windows are the following.

==========================  ==============================================================
Abort                       Window in clocks
==========================  ==============================================================
no descriptor, read active  from the gate rise to 432 clocks after it
no sync mark                from the gate rise to SYNC_WIN_END/P + 433 clocks after it
read gate drop              from the gate fall to 432 clocks after it
repacker overflow           from the gate rise to 432 clocks after the fall
CTRL.ABORT, APB reset       from the action to 432 clocks after it
==========================  ==============================================================

A watchdog fails the run 40,000 clocks after the end of the
waveform.

3.3 Port assertions
-------------------

The bound assertions are listed below.

==========================  ==========================================================
Assertion                   Rule
==========================  ==========================================================
a_axis_idle_in_reset        ``tvalid`` low while ``rst_ni`` is low
a_axis_valid_held           ``tvalid`` stays high until ``tready``
a_axis_payload_stable       ``tdata``, ``tlast`` and ``tuser`` stable while stalled
a_axis_flags_on_last        ``tuser[3:1]`` zero on beats without ``tlast``
a_axis_llr_range            no LLR of -32
a_axis_known                no unknown value on a valid beat
a_apb_ready                 ``pready`` high in every access phase
a_apb_response_known        ``pready`` and ``pslverr`` known in an access phase
a_apb_irq_known             ``irq_o`` known out of APB reset
a_apb_setup_then_access     requester rule, setup followed by access
a_apb_request_stable        requester rule, request held from setup to access
==========================  ==========================================================

3.4 Equalizer output
--------------------

The module ``rfl_tb_fir_check`` is bound into ``rfl_equalizer``. It keeps the
samples of the valid input words and computes every output word from them
and from ``taps_o`` by the FIR rule of the interface datasheet, section 10.1,
then compares ``y_o`` bit by bit. A word is compared only when ``taps_o`` held
still from 32 clocks before the word entered until it left, because the clock
at which the FIR takes up a new tap is internal. The first words after
``rst_ni``, whose history would hold samples from before the reset, are not
compared. Every case that carries data fails unless at least one word was
compared, and the run log gives the count.

4. Test cases
=============

The cases are listed with their seeds and plusargs in the top-level case
list. They are described in the following table.

====================  ==============================================================
Case                  Scenario and checks
====================  ==============================================================
main_4k               one fragment of six 4,096-bit sectors, random backpressure
                      within two sectors, every beat and flag, READ_DONE only,
                      counters
main_32k              the same with two 32,768-bit sectors
main_4k_slow_lms      main_4k with LMS_MU of 15
main_4k_lms10,        main_4k and main_32k on the same seeds with LMS_MU of 10
main_32k_lms10
main_4k_no_lms        main_4k with ACQ_LMS of 0xFFF8, so the taps never adapt
throughput            64 contiguous 4,096-bit sectors, LDPC always ready, idle
                      clocks and latency
throughput_4kib       the same with 64 sectors of 32,768 bits at the reset LMS_MU
main_no_lms_slip      a further seed of main_4k_no_lms with a timing slip
split                 three fragments of one read cut inside sectors, split sectors
                      intact
sync_err2             SYNC_TOL 2 and two bit errors in the written mark,
                      STATUS.SYNC_ERRS of 2, data intact
sync_err1             SYNC_TOL 1 and one bit error in the written mark,
                      STATUS.SYNC_ERRS of 1, data intact
sync_tol0             main path with SYNC_TOL 0 and a clean mark
overflow              twenty 4,096-bit sectors with ``tready`` low for 7,000 clocks,
                      full length of every sector, OVERFLOW on the predicted
                      sectors, data before every zero tail intact, CNT_OVERFLOW
rg_drop               the read gate falls inside a sector of fragment 1, the pushed
                      continuation is discarded, a restart read follows intact,
                      RG_DROP, DISCARD and READ_DONE
no_desc               a fragment with no descriptor is ignored, then a read loses
                      its second descriptor and its split sector is closed
                      TRUNCATED at the fragment boundary, a restart read follows
discard               a continuation descriptor with no read active is discarded
                      and its fragment ignored, the next read is intact
rst_chan              ``rst_ni`` alone inside a sector, AXIS idle in reset,
                      CHAN_RESET seen, DESC_PUSH refused and the FIFO empty in
                      reset, released with the gate still high (not a rise), a
                      push from the first pclk cycle after the reset, restart
                      read intact, counters cleared by the reset
rst_apb               ``presetn_ni`` alone inside a sector, ABORT, open sector
                      TRUNCATED, a DESC_PUSH in the first pclk cycle after the
                      reset refused with nothing pushed, registers back to reset
                      values, counters cleared, restart read intact
abort                 CTRL.ABORT inside a sector, ABORT, open sector TRUNCATED,
                      restart read intact
abort_early           CTRL.ABORT one clock after the gate rise of a read's first
                      fragment, while it is queued ahead of the framer, nothing
                      of that read sent, the read finished for the lock, restart
                      read intact
overflow_drop         the overflow stall with the read gate falling halfway through
                      sector 12 of a 20-sector read, that sector with both OVERFLOW
                      and TRUNCATED, RG_DROP
rst_chan_end          ``rst_ni`` alone inside a sector as in rst_chan, with no
                      restart read, so the cut read ends the run and the next
                      fragment is ignored with NO_DESC
ta                    a thermal asperity of 60 LSB peak with a 1,024-bit decay,
                      early in a sector, TA on that sector only, TA event, CNT_TA,
                      data outside the asperity and its recovery intact
ta_erase              the same with TA_ERASE set, LLRs erased where ``ta`` is sure
                      and nowhere outside the possible range
regs                  reset values (FIR_ADAPT as FIR_TAP), field masks, byte
                      strobes, every PSLVERR case of the datasheet, configuration
                      lock, full FIFO, each reset alone with the FIFO full and an
                      access in its first cycle, FIR_ADAPT back to the FIR_TAP
                      reset values after ``rst_ni``
sync_timeout          fragment 1 of a split read carries a mark with 3 errors,
                      SYNC_TIMEOUT, open sector TRUNCATED, a later read without
                      restart discarded, a restart read intact
sync_timeout_b        a further seed of sync_timeout
read_tail             a read whose data end 1,536 bits into its third sector,
                      that sector TRUNCATED, READ_DONE
offset_plus,          ω_nom 1.0012 with the medium at +1,000 and -1,000 ppm,
offset_minus          512-bit preamble, every bit intact
rate_err              medium at ω 0.995 with ω_nom 1.0, RATE_ERR, the sector
                      TRUNCATED, no READ_DONE
sector_40k            two 40,960-bit sectors, every beat and flag
main_slip_2           a further seed of a two-sector read
rst_rise              ``rst_ni`` alone between reads, released one clock before a
                      gate rise with the gate low, the fragment ignored, the next
                      read intact, counters cleared
rst_rise_b,           further seeds of rst_rise
rst_rise_c
dc_offset             DC offset above TA_THRESH from the rise, ``ta`` in the
                      preamble released by TA_MAX, TA event, and every bit intact
                      outside the words whose data may set ``ta`` itself
dc_offset_b,          further seeds of dc_offset, dc_offset_b with a data run
dc_offset_c           that sets ``ta`` and a forced release in the data field
ta_sync               asperity over the sync mark, either the mark found and the
                      data intact or SYNC_TIMEOUT, then a restart read intact
ta_sync_b             a further seed of ta_sync
lock_flush            read A of two fragments and read B pushed before A starts,
                      A's first mark with 3 errors, SYNC_TIMEOUT, the abort
                      flushes A's second descriptor and B's, CFG_LOCKED clear
                      after the abort and a CFG write taken, the next fragment
                      ignored with NO_DESC, a restart read intact
format                read A of two 4,096-bit sectors with ``tready`` low until
                      1,000 clocks after its last data bit, CFG writes refused
                      while its sectors sit in the buffer, then SECTOR_BITS set
                      to 8,192 once they have left and read B pushed, A's
                      sectors 4,096 bits long and intact, B's 8,192 bits long
abort_push            read A of three fragments, its first mark with 3 errors,
                      read B's ``first`` descriptor without restart pushed after
                      the timeout, A's second and third descriptors flushed, B's
                      discarded at A's second fragment (DISCARD), A's third
                      fragment ignored (NO_DESC), nothing of A sent, a restart
                      read intact
drop_push             the read gate falls inside fragment 1 of a read, a
                      continuation pushed during that fragment is flushed by the
                      abort, one pushed after it is discarded, the split sector
                      TRUNCATED, a retry read with restart intact
overflow_64           64 sectors of 4,096 bits with ``tready`` low for 12 sector
                      times early in the read, every sector full length, data
                      intact up to each zero tail, OVERFLOW only on sectors that
                      lost beats, each OVERFLOW event counted once
overflow_64_long      the same with 12,000 clocks of stall from sector 30
overflow_32k          eight 32,768-bit sectors with ``tready`` low for five
                      sector times, the stall of the first review of the
                      Riffle-RDC Design Review Log (section 1.1)
overflow_40k          four 40,960-bit sectors with ``tready`` low for three sector
                      times, so the RAM fills before the sector queue
rg_drop_mark          fragment 1 carries one word of data after its mark, then
                      the gate falls, RG_DROP, the split sector TRUNCATED
rg_drop_pad,          fragment 1 carries all its data and the gate falls D + U
rg_drop_pad_b         bits into the pad, no error, both reads intact
rg_drop_short_pad     the same with one word of pad, no error and every flag as
                      for a full pad, the last D + U bits of the fragment not
                      checked
agc_high_0,           a two-sector read at the sampling phases 0, 1/4, 1/2 and
agc_high_2,           3/4 of a sample with GAIN_INIT 3 dB above the trained gain,
agc_high_4,           every bit intact
agc_high_6
agc_low_0,            the same at the phases 0, 3/8 and 5/8 with GAIN_INIT 3 dB
agc_low_3,            below the trained gain
agc_low_5
wander                four 32,768-bit sectors at 30 dB with a DC offset of 3 LSB
                      and a baseline drift of 3 LSB over 8,192 T, every bit
                      intact
wander_b              the same drift in one sector on another seed
wander_fast           one 32,768-bit sector with a drift of 3 LSB over 4,096 T
wander_fast_neg       wander_fast with a DC offset of -3 LSB
wander_3k             a drift of 3 LSB over 3,072 T
wander_6lsb           a drift of 6 LSB over 4,096 T, marked xfail with 5 bit
                      errors
wander_2k             a drift of 3 LSB over 2,048 T, marked xfail with 118 bit
                      errors
events_no_desc,       no_desc, discard, sync_timeout, abort_push, ta, rate and
events_discard,       abort with every event counted as it reaches IRQ_STATUS
events_timeout,
events_abort_push,
events_ta,
events_rate,
events_abort
rst_drain             ``presetn_ni`` alone while read A's two sectors sit in the
                      stalled buffer, accesses during the reset refused, a push
                      in the first cycle after it refused, read B pushed before
                      A's sectors leave, CFG_LOCKED held by B until B's last
                      sector has left, A and B intact, READ_DONE
apb_edge,             ``presetn_ni`` alone at 5 clock offsets from the rise of
apb_edge_late         read A's gate (-4 to 4 and 1 to 9), accesses during the reset
                      refused, nothing of A sent, read B pushed after the reset
                      intact in every round
chan_edge,            the same with ``rst_ni`` alone, B pushed from the first pclk
chan_edge_late        cycle after the reset and exactly one descriptor taken
fifo_full             a read of eight fragments pushed before it starts fills the
                      FIFO, a ninth push ends with PSLVERR and DESC_LEVEL stays
                      8, the read and a following one intact
chan_drain            ``rst_ni`` alone while read A's two sectors sit in the
                      stalled buffer, ``tvalid`` low in reset, none of A's
                      sectors sent and no READ_DONE for A, read B pushed from
                      the first pclk cycle after the reset intact
reads_held            six one-sector reads whose marks may be found or missed, an
                      LDPC stall of 600 clocks from data bit 2,048 of the first
                      read that holds its sector past the next gate rise, the
                      outcome settled from the sectors, every sector intact
cfg_writes,           main_4k, split and overflow with a random CFG register
cfg_writes_split,     written while a read holds the lock, every such write
cfg_writes_ovf        refused and read back unchanged, IRQ_ENABLE rewritten
                      between them, at least one write refused
enable_off,           read A, then CTRL.ENABLE cleared and read B pushed, the next
enable_off_b          fragment ignored with B's descriptor kept (DESC_LEVEL 1),
                      ENABLE set again after its gate falls and B intact from the
                      fragment after it, enable_off with ``+irq_poll``
ram_init,             further seeds of regs whose random initial state once fired
reset_sync_early      an assertion at start-up, in the RAM of the SOVA dispatch
                      ring and in the channel reset synchronizer
dibit_30db            a two-sector read at 30 dB, phase 0.41 and LMS_MU 15, every
                      bit intact (a pair of adjacent bits was swapped while the
                      training gave PDNP weights of 1.5)
dibit_30db_b          fifo_full at 30 dB, phase 0.49 and LMS_MU 15, marked xfail
                      with one swapped pair of bits
ta_twice              case ta on another seed, whose tail clears ``ta`` and sets it
                      again at TA_THRESH, two TA events and CNT_TA 2 inside the
                      range of the threshold sweep
zps_tap_neg           three one-sector reads of 8,192 bits with a 320-bit preamble
                      on the PR channel, FIR_TAP[C + 1] and FIR_TAP[C + 2] at
                      -1/256 so that two tap class sums are negative, every mark
                      found and every bit intact. The zero-phase jump is moved by
                      the FIR phase at 1/(4T) (interface datasheet, section 10.6)
zps_split_lms         eight reads of one 4,096-bit sector in two fragments of 2,048
                      bits on the PR channel at the reset taps and LMS_MU, whose
                      second fragments start with the taps that the LMS left, every
                      mark found and every split sector intact
ta_data_loops         one read of five 8,192-bit sectors on the PR channel with
                      square asperities of 34 LSB lasting 10, 14, 18, 20 and 12
                      words from data bits 4,000, 12,000, 20,000, 28,000 and
                      36,000, TA on each of their sectors, every bit outside their
                      spans intact, and the gain after each asperity within 0.2 dB
                      of the gain before it (section 2.1)
rate_restart,         two rounds of a read at ω 0.995 aborted with RATE_ERR and two
rate_restart_b        restart reads at ω 1.0, each restart read with its sector
                      intact and READ_DONE, and the second round's read at ω 0.995
                      aborted again with its sector TRUNCATED (interface datasheet,
                      section 4.5)
ends_held             ten one-sector reads with ``first`` and ``last`` and
                      ``tready`` low from the first data bit until 600 clocks
                      after the last gate fall, eight sectors intact and two
                      refused whole as zero beats with OVERFLOW, ten READ_DONE
                      events counted, CFG_LOCKED clear and a CFG write taken
                      once the last sector has left, also on the 4-lane build
ends_held_timeout     the same stall over one read of one sector and ten restart
                      reads that end with SYNC_TIMEOUT, one READ_DONE, ten
                      SYNC_TIMEOUT events, the lock open once the sector has left,
                      also on the 4-lane build
rst_format            read A of twelve 4,096-bit sectors under a stall, eight
                      stored and four refused, ``presetn_ni`` alone for 20 clocks
                      after A's data, SECTOR_BITS set to 8,192 and restart read B
                      of two sectors refused while the queue is full, B's sectors
                      8,192 bits of zero LLRs with OVERFLOW, CFG_LOCKED held by B
                      until its sectors have left, also on the 4-lane build
abort_retry           thirteen rounds with ``pclk`` at 631 ps, each with a
                      ``first`` descriptor waiting and no read active, CTRL.ABORT,
                      and a restart read pushed 0 to 12 pclk cycles after the
                      access phase of the ABORT write, the waiting descriptor
                      flushed, the fragment 300 clocks later read by the restart
                      read, no NO_DESC and a READ_DONE per round
abort_retry_slow      four such rounds with ``pclk`` at 2,503 ps and the push in
                      the cycle after the ABORT write
rst_pulse             two reads, then ``presetn_ni`` alone for two pclk cycles of
                      631 ps with no clk edge inside the pulse, a push in the first
                      cycle after it refused, DESC_LEVEL 0, registers at their
                      reset values, a restart read intact
zps_no_clean_run,     one 8,192-bit sector on the PR channel with a 520-bit
zps_no_clean_run_b,   preamble, SYNC_WINDOW from 400 to 700 bits and square
zps_no_clean_run_c    asperities of 30 LSB and 48 bits from preamble bits 70 and
                      170. They leave the zero-phase window no clean run of six
                      sub-windows, so a second window is measured from bit 288
                      up to SYNC_WIN_START (interface datasheet, section 10.6).
                      The mark found and every data bit intact from the mark on
zps_partial_word,     the same with asperities from preamble bits 110 and 170, whose
zps_partial_word_b    first samples fall in the last word of a sub-window and leave
                      it under TA_THRESH, the sampling phase at 0.75 T in the
                      second case. The four-word look-ahead on ``hold`` marks
                      that sub-window
zps_no_clean_pair,    the same with asperities from bits 30, 110 and 190 (48 bits)
zps_no_clean_pair_b   or 20, 100 and 180 (40 bits), which leave no clean run of
                      two, and the sampling phase at 0.5 T, where the detector
                      has no slope
zps_zero_jump_350,    asperities from bits 20, 70 and 170 (48 bits) and
zps_zero_jump_450,    SYNC_WINDOW from 256 to 700, so no second window fits and
zps_zero_jump_550,    the jump is zero, with the sampling phase at 0.35, 0.45,
zps_zero_jump_650,    0.55 and 0.65 T, and at 0.5 T with -500 ppm around ω_nom
zps_zero_jump_minus   1.0012: every data bit intact from the mark on
zps_zero_jump_300,    the same at 0.300 and 0.325 T, near the lower edge of the
zps_zero_jump_325     dead zone, where a run of hung words completes late: the
                      move comes within its span and every data bit is intact
                      from the mark on
ta_unflagged_pos,     one 16,384-bit sector on the PR channel with a largest
ta_unflagged_pos_b,   signal level of 13.6 LSB, which puts the gain near 2.35,
ta_unflagged_neg,     TA_ASSERT 8 and a square asperity of 34 LSB that clips the
ta_unflagged_6w       ADC for 7 whole words from the first word boundary at or
                      after data bit 650 or 1,250. It is -34 LSB from data bit
                      800 in ta_unflagged_neg, and lasts 6 words from data bit
                      1,700 in ta_unflagged_6w. No ``ta``, TA flag or TA event,
                      and every data bit outside the asperity's span intact
                      (section 2.1)
ta_alt_run,           five 8,192-bit sectors with square asperities of 24 LSB
ta_alt_run_b          right after an alternating run of written bits, which the
                      detector decides shifted by one bit. Every data bit outside
                      the span intact, the span starting at the first bit of the
                      run (interface datasheet, section 10.2)
ta_late_flag          five 8,192-bit sectors with asperities of -24 LSB and 24 to
                      39 words at TA_ASSERT 8, whose word means dip under
                      TA_THRESH so that ``ta`` rises late, every data bit outside
                      the spans intact
ta_late_flag_b,       ta_late_flag with asperities of -20 and 24 LSB at TA_ASSERT 8
ta_late_flag_pos,     and of -28 LSB at TA_ASSERT 12
ta_late_flag_c
ta_unflagged_12       the same with asperities of -12 LSB, which raise neither
                      ``ta`` nor ``hold``. Expected failure with its reason in
                      the cases file
ta_unflagged_short,   five 8,192-bit sectors with asperities too short (28 LSB and 3
ta_unflagged_8        to 6 words at TA_ASSERT 8) or too weak (-8 LSB and 25 to 39
                      words) to raise ``ta``, every data bit outside the spans
                      intact
abort_rise,           five, eight and three rounds with ``pclk`` at 631 ps, each
abort_rise_four,      with one ``first`` descriptor waiting (four in
abort_rise_short      abort_rise_four) and no read active, CTRL.ABORT and a
                      restart read pushed in the next access, timed so that the
                      push ends 4.5 to 5 clk cycles before the edge that first
                      samples fragment A's gate high, or 4.1 to 10.8 cycles in
                      abort_rise_four so that the rise meets the flush. ABORT,
                      the waiting descriptors flushed, A read by the restart read
                      with READ_DONE, DESC_LEVEL after A's rise, and fragment B,
                      rising 300 clocks after A's gate falls, ignored with
                      NO_DESC. In abort_rise_short A's gate falls 1,024 data bits
                      after its mark, with RG_DROP and A's sector TRUNCATED
rst_format_three      rst_format with three ``presetn_ni`` pulses under one
                      stall, each followed by a restart read of two sectors at
                      SECTOR_BITS 8,192, 12,288 and 16,384, each read's sectors
                      refused whole as zero LLRs with OVERFLOW and the length of
                      its own SECTOR_BITS, CFG_LOCKED held until the last has left
trunc_runs            a read of ten 4,096-bit sectors that fills the sector queue
                      under a stall, then ten reads of 6,144 bits without restart
                      that each end inside their second sector, their sectors
                      refused whole with OVERFLOW and each second sector
                      TRUNCATED as well, CNT_TRUNC, every READ_DONE counted and
                      DESC_LEVEL after every rise
reads_open            seventeen one-sector reads without restart under a stall
                      from the first data bit until 600 clocks after the last
                      read's gate fall, so that sixteen reads are open at the
                      seventeenth rise, which raises NO_DESC and keeps its
                      descriptor, a spare fragment that rises once the stall is
                      over read by that descriptor, DESC_LEVEL after every rise
====================  ==============================================================

4.1 Error cases
---------------

Every row of the error table of the interface datasheet (section 4.5) is
covered by the cases below.

===========================================  ===============================================
Error case                                   Cases
===========================================  ===============================================
gate rise with no descriptor, no read        no_desc, lock_flush, events_no_desc,
                                             abort_rise, reads_open
gate rise with no descriptor, read active    no_desc, abort_push, events_no_desc
descriptor without ``first``, no read        discard, events_discard, rg_drop
descriptor without ``restart``, discard      sync_timeout, abort_push, drop_push,
                                             events_timeout
no sync mark in the window                   sync_timeout, lock_flush, abort_push,
                                             events_timeout
read gate falls before FRAG_BITS             rg_drop, rg_drop_mark, drop_push,
                                             abort_rise_short
thermal asperity                             ta, ta_erase, ta_sync, dc_offset, events_ta,
                                             ta_data_loops, zps_no_clean_run
output buffer or sector queue full           overflow, overflow_64, overflow_64_long,
                                             overflow_32k, overflow_40k, rst_format_three,
                                             trunc_runs
repacker overflow                            rate_err, events_rate, rate_restart
CTRL.ABORT, or ``presetn_ni`` alone          abort, rst_apb, events_abort, apb_edge,
                                             abort_rise, abort_rise_four
===========================================  ===============================================

The limit of 16 open reads in the front half (interface datasheet, section
4.3) is covered by reads_open. The span of an asperity that raises no ``ta``
(the same datasheet, section 10.2) is covered by the ta_unflagged cases.

A push or write in the first cycle after a reset is started so that the
first pclk edge after the reset input rises samples its setup phase. After
``presetn_ni`` it must end with PSLVERR and change nothing, and the same
access made afterwards must be taken. After ``rst_ni`` the descriptor FIFO's
combined reset ends at a time the port cannot see, so a refused push is
repeated and must be taken within 64 accesses.

5. Cover points
===============

The covergroups sample once per case and once per observed sector. Their
points are given below. Verilator writes them to ``coverage.dat`` in each
case folder. The top-level testbench is built with line and branch coverage
as well, and ``make coverage`` reads the case runs of ``make test-top`` on
the default build, so it runs no case of its own. It also merges the cover
points of main_4k on the 4-lane build, as run by ``make test-builds``, but
not its line and branch points, because Verilator keys those by the instance
path, which differs between the builds.
The line and branch figures are those of the default build. A failing case
ends before Verilator writes its coverage file, so a case marked ``xfail``
that fails is left out of the figures and named in the report. Any other case
without a coverage file fails the target.

====================  ==================================================================
Point                 Bins
====================  ==================================================================
cp_kind               every case kind but ``reads``, ``split_reads``,
                      ``rate_restart``, ``rst_format``, ``abort_retry`` and
                      ``rst_pulse``
cp_sector_bits        4,096, between, 32,768 and above
cp_frags              none, one, two or three, four or more
cp_backpressure       always ready, random within budget, long stall
cp_sync_tol           0, 1, 2
cp_sync_errs          0, 1, 2
cp_lanes              4, 8
cp_overflow           sector flag
cp_trunc              sector flag
cp_ta                 sector flag
cp_stalled            ``tready`` low during the sector
cp_split              sector spans two fragments
cp_ending             read ended normally, aborted, cut by a channel reset
x_flags               OVERFLOW by TRUNCATED
x_split_stalled       split by stalled
====================  ==================================================================

``make coverage`` is part of ``make ci``. On the present RTL it reached
96.7 % of the RTL lines (827 of 855) and 96.2 % of the branches (966 of
1,004), and every bin of these points was hit.

The report itself takes seconds. The line and branch points add about 5 %
to the compile time of the default build (102 s of processor time against
97 s without them, C++ compile only).

6. Running
==========

``make test-top`` builds the testbench and runs every case.
The plusargs of the case list are given in the following table.

==========================  ==============================================================
Plusarg                     Meaning
==========================  ==============================================================
``+kind=<name>``            main, split, sync_err, overflow, rg_drop, no_desc, discard,
                            rst_chan, rst_apb, abort, ta, regs, sync_timeout, rate,
                            rst_rise, dc, ta_sync, lock_flush, format, abort_push,
                            drop_push, rst_drain, apb_edge, chan_edge, fifo_full,
                            chan_drain, enable, split_reads, rate_restart,
                            rst_format, abort_retry, rst_pulse or reads (section 8.2)
``+sector_bits=<n>``        SECTOR_BITS of every read
``+sectors=<n>``            sectors of the main read
``+bp=<percent>``           probability of ``tready`` low while the stall budget lasts
``+snr_db=<x>``             SNR in dB written to the scenario file
``+amp=<lsb>``              largest signal level at the ADC, 16 LSB by default
``+ta_erase=1``             TA_ERASE set
``+lms_mu=<n>``             LMS_MU written after the register file
``+acq_lms=<n>``            ACQ_LMS written after the register file
``+ready``                  LDPC always ready, with the throughput checks
``+preamble=<n>``           preamble bits of every fragment
``+tail_bits=<n>``          data bits of the main read after its whole sectors
``+mark_errors=<n>``        errors in the timed-out mark, 3 by default
``+sync_tol=<n>``           SYNC_TOL of every read
``+sync_window=<a>:<b>``    SYNC_WINDOW start and end in bits
``+sync_errors=<n>``        errors in the found mark of ``sync_err``, 2 by default
``+drop_sector=<n>``        in ``overflow``, the read gate falls halfway through
                            sector n
``+restart=0``              no restart read after the reset or abort, and in ``reads``
                            descriptors without ``restart``
``+abort_early=1``          in ``abort``, CTRL.ABORT one clock after the first gate rise
``+omega_nom_ppm=<n>``      ω_nom = 1 + n·10^-6
``+ppm=<n>``                medium offset from ω_nom in ppm
``+phase=<milli>``          sampling phase in thousandths of a sample
``+gain_init=<pct>``        GAIN_INIT as a share of the trained gain
``+stall_bits=<n>``         data bit at which the long stall starts
``+stall_clocks=<n>``       clocks of the long stall
``+expect_held``            at least one sector ends after the gate rise of the
                            fragment that follows its own
``+dc=<lsb>``               DC offset in ADC LSB
``+wander=<lsb>``           amplitude of the baseline drift in ADC LSB
``+wander_period=<T>``      period of the baseline drift in bit periods
``+drop_at=<where>``        ``mark``, ``pad`` or ``short_pad`` for ``rg_drop``
``+edge_first=<n>``         clock offset of the first reset from the gate rise
``+edge_step=<n>``          clocks added to the offset in every round
``+edge_rounds=<n>``        rounds of the edge cases. In ``abort_retry`` without
                            ``+push_lead_ps`` the three give the pclk cycles from the
                            ABORT write to the push
``+pclk_ps=<n>``            ``pclk`` period in ps
``+push_lead_ps=<n>``       in ``abort_retry``, rounds whose restart push after
                            CTRL.ABORT ends this many ps before the clk edge that
                            first samples fragment A's gate high
``+push_lead_step_ps=<n>``  ps added to that lead in every round
``+waiting=<n>``            ``first`` descriptors waiting at the ABORT write, 1 by
                            default
``+short_bits=<n>``         data bits after the mark at which fragment A's gate falls
``+formats=<n>``            in ``rst_format``, ``presetn_ni`` pulses, each followed by a
                            restart read, 1 by default. With more than one, the n-th
                            read after A has SECTOR_BITS of n + 1 times A's
``+timeout_reads``          in ``reads``, every mark after the first read's written with
                            3 bit errors
``+stall_reads``            in ``reads``, ``tready`` low from the first data bit until
                            600 clocks after the last read's gate fall
``+lead_sectors=<n>``       in ``reads``, sectors of the first read, 1 by default
``+read_bits=<n>``          in ``reads``, data bits of every later read, one sector by
                            default
``+spare_frags=<n>``        in ``reads``, fragments without a descriptor after the last
                            read, each rising once the stall is over
``+lock_poll``              STATUS.CFG_LOCKED polled and judged as in the lock cases
``+level_poll``             DESC_LEVEL read after every gate rise and judged as in
                            section 3.2
``+irq_poll``               firmware counts and clears every event
``+cfg_poke``               random CFG writes while a read holds the lock, each checked refused
``+dump=<file>``            observed and expected bits and the LLRs of every sector
``+reset_regs``             no register file, every register the testbench does not set
                            at its reset value
``+pr_channel``             clean partial-response channel at the target (section 1.2)
``+fir_reset``              every FIR_TAP written with its reset value after the register
                            file
``+fir_tap=<list>``         FIR_TAP writes after the register file, as index:hex pairs
                            separated by commas
``+ta_data=<list>``         square asperities in the data field, as pairs of the first
                            data bit and the length in words, separated by commas
``+ta_level=<lsb>``         amplitude of the asperities of ``+ta_data`` and
                            ``+ta_pre_square``, negative for a negative pulse, 60 LSB by
                            default
``+ta_pre_square=<list>``   square asperities in the preamble of the main read, as
                            pairs of the first preamble bit and the length in bits,
                            separated by commas
``+ta_align``               every asperity of ``+ta_data`` moved to the next word
                            boundary, with the medium at ω 1
``+ta_assert=<n>``          TA_ASSERT, 4 words by default
``+check_ta_gain``          gain around every asperity of ``+ta_data`` (section 2.1)
``+check_from_mark``        every data bit from the mark on checked, also after an
                            asperity outside the data field (section 2.1)
``+rounds=<n>``             rounds of ``rate_restart``, and of ``abort_retry`` with
                            ``+push_lead_ps``
``+restart_bits=<n>``       SECTOR_BITS of the restart reads of ``rate_restart``, 8,192 by
                            default
==========================  ==============================================================

The measurements of the following table run outside ``make ci``.

======================  ==============================================================
Target                  What it runs
======================  ==============================================================
``test-lock-snr``       lock_plus and lock_minus at 24.5, 25 and 26 dB, and the lowest
                        SNR at which both lock at least 99 of 100 reads. It fails if
                        none does
``test-maxrun``         the maximum-run cases at 23.6 dB (section 8.2), with a list of
                        every slipped read, its last bit before the break and its
                        preset error. It fails on any slip
``test-maxrun-300``     the same at 30 dB
``sync-mark``           the least distance of the sync mark to every window before it,
                        and the reads lost or misframed at SYNC_TOL 0 to 2 from the
                        floating-point chain and from the BER cases' decisions
``ber-loss``            the BER gap with its interval and the loss table of section 9
======================  ==============================================================

The build is selected with ``LANES``, ``TAPS`` and ``DEPTH``, for example
``make test-top LANES=8 TAPS=12 DEPTH=16``. ``TB_ONLY`` limits the run to the
named cases. A case marked ``xfail`` that fails is reported as XFAIL and does
not fail the target. A case marked ``xfail`` that passes is reported as XPASS
and fails the target, so that its mark gets removed. Any other failing case
fails it.

``make test-builds``, part of ``make test``, runs main_4k, main_32k and
split on every parameter build other than the default. On the 4-lane build
it also runs no_desc, rst_chan, offset_plus, offset_minus, ta, events_ta,
ends_held, ends_held_timeout and rst_format. No other case of section 4 is
run on a build other than the default.

The error, reset and event cases (those then listed in section 4.1, the edge, drain
and events cases, overflow_64, overflow_40k, the rg_drop variants and
fifo_full, 31 cases) were run once by hand on the 4-lane build with
``make test-top LANES=4 TB_ONLY="..."``, on the RTL before the 16-clock
timing loop and the detector lane mask. No target repeats that run. Of
these, 26 passed. The cases no_desc, rg_drop_short_pad, apb_edge_late and
fifo_full failed on a timing slip in one read, and no_desc has passed on
the 4-lane build since, in ``make test-builds``. The model refused
overflow_64, because at P = 4 runs in the data give word means near
TA_THRESH for four words in a row, where the ``ta`` of the design cannot
be predicted.

7. Mutants
==========

The mutant table holds 30 deliberate test bugs, one RTL line each, drawn by
a script from a fixed list of operators. None of them is ever applied to the
product. ``make mutants`` copies the tree once per row, replaces the row's
line with its new text and runs the row's test on the copy. It runs
alongside the other targets of ``make ci``. The columns of the table are
given below.

==========  ==================================================================
Column      Content
==========  ==================================================================
id          row name, m01 upward, never reused
unit        unit of the drawn file
class       control or data, as the draw classified the line
file, line  RTL file and line number of the fault
old, new    the whole line before and after the fault
test        make target, a target narrowed to cases as ``test-top:a+b``, or
            ``equiv``
status      result of the last recorded run
reason      reason of a waiver, empty otherwise
==========  ==================================================================

A narrowed test runs the target with ``TB_ONLY`` set to the listed cases.
The rows of one target share a baseline, one run on an unmodified copy of
every case their tests name, which must pass. A row then gets four times
that baseline time plus two minutes. An ``equiv`` row is
checked with Yosys's equivalence passes on the mutated module against the
original one. The copies build the top-level testbench without the line and
branch points of ``make coverage``. The statuses are listed below.

================  ===========================================================
Status            Meaning
================  ===========================================================
killed            the test failed through a check, an assertion or its
                  cycle watchdog
equivalent        the mutated module was proved equivalent
survived          the test passed, which fails the target unless waived
no-build          the copy did not build, so the row may leave the table
line-gone         the line no longer holds the old text, so the row may leave
timeout           the wall-clock limit was reached, which fails the target
pending           the row's test was not run
================  ===========================================================

At most two rows may be waived. The variables of the run are given below.

==================  ==========================================================
Variable            Meaning
==================  ==========================================================
``MUTANTS_SLOTS``   copies that exist at a time, by default one per 2 GB of
                    free memory
``MUTANTS_JOBS``    job slots when ``run.sh`` runs on its own, by default the
                    cores. Under make, the baselines, rows and cases take the
                    job slots of make.
``MUTANTS_ONLY``    row ids or units to run, the others stay pending
``MUTANTS_RECORD``  set to 1 to write the statuses back into the table
==================  ==========================================================

7.1 Results
-----------

The table holds the statuses below. Rows m11, m23, m25 and m30 left the
table because their lines were rewritten, and m31 to m34 were drawn in
their place. The equalizer's DC trim then rewrote the line of m02, and m35
was drawn in its place and proved equivalent. When the equalizer was split
into its submodules, the line of m35 went, m36 was drawn in its place (an
adder of an FIR lane, killed by main_4k), and m03 and m04 moved with their
lines into the slicer.

==========  =====================================================
Status      Rows
==========  =====================================================
killed      m01, m05 to m07, m09, m10, m12 to m22, m24,
            m26 to m29, m31, m32, m34, m36
equivalent  m03, m04, m08
survived    m33, waived (below)
==========  =====================================================

A ``make mutants`` step of ``make ci`` on a clean clone, pinned to two cores
alongside the other targets, gave the same verdicts on the table before m36
in 1,592 s. The time per row of that run is given in the following table,
with the baseline of each test.

=================  ====  ===============  =============
Test               Rows  Baseline (s)     Per row (s)
=================  ====  ===============  =============
test-top cases     11    84               69 to 79
unit-outbuf        7     52               28 to 53
unit-timing        6     54               54 to 57
unit-sova-ref      2     127              109
equiv              4     none             2 to 20
=================  ====  ===============  =============

Every copy of a top-level row spends most of its time building the
testbench, so narrowing those rows to fewer cases saves little.

Row m33 survives and is waived with the reason given in the table.

8. Target measurements
======================

8.1 Timing probe
----------------

The module ``rfl_tb_timing_probe`` is bound to ``rfl_timing`` and follows the
signals that the interface datasheet lists for the timing probe. For every
fragment it records the sampling position of each interpolant, in ADC
samples after the first sample of the rise word, in the order of the
fragment's output bits. The checker turns each position into a time with the
waveform's sample times t = n/ω + phase, using ω and the phase as the
generator reads them from the scenario file. The first preamble bit of each
fragment is placed by the generator's own rule (the bit whose start is
nearest to the first sample of the rise word), and a fragment for which that
rule does not give the observed rise fails the run.

The phase error of a bit is the time of its interpolant less the bit's true
instant, in T. Each interpolant is assigned to the nearest bit after a first
estimate of the static offset has been removed, and the static offset is
the mean error over the data field of the read. The figures of a read are
given in the following table.

=============  =================================================================
Figure         Definition
=============  =================================================================
peak           largest error from preamble bit 256 to the last data bit,
               static offset removed
slips          breaks in the bit sequence of the interpolants over that span
slip bit       the last bit before the first break, counted from the first
               preamble bit, or 256 when preamble bit 256 is already missed
locked         no slip and a peak of at most 0.10 T
jitter         RMS error over the data field, static offset removed
drift          mean error over the last 2,048 data bits less that over data
               bits 4,096 to 6,143 (data fields of 8,192 bits and more)
preset error   spacing of the interpolants from 2 to 14 words after the end
               of the DFT span, relative to the true ω, in ppm
=============  =================================================================

The interpolants between the phase jump on the last word of the DFT span
and the first loop correction, 20 words later in the timeline of the timing
acquisition note (section 3), are spaced by the NCO's frequency preset. The preset error is the least-squares slope of their
positions over 12 words that start two words after the jump. When a
position strays more than 2/256 sample from that line, the preset of the
read is given as unknown. A read without ``ta`` in its DFT span that shows
-1,000 ppm at +1,000 ppm has therefore not been preset.

Each probe start is given to the last fragment whose gate rose at most 64
clocks before it. A fragment that the sequencer ignored, after a flush of
its descriptor, is then left out of the figures and logged as not measured,
while the differing count of starts still fails the run.

Jitter is pooled over the reads that did not slip. A jitter figure only
stands when at most one read in a hundred slipped, so the jitter check also
fails when more reads slipped.

8.2 Cases
---------

The cases are listed in the target case list, with a column that
puts each in the short set (``make test-targets``, part of ``make test``) or
the long set (``make test-targets-long``), and a column for the lane count of
the build. The kind ``reads`` plays one-sector reads back to back, each with
its own acquisition and a descriptor with ``restart`` pushed after the
previous fragment. With ``+sync_either`` each read may find or miss its
mark, and the scoreboard settles the outcome from the sectors seen. Sectors
leave in order and never before the last data bit of their fragment, but
LDPC backpressure can hold a sector past later gate rises. Each sector is
therefore weighed, by the hard decisions that agree with the written bits,
against a sector still due from an earlier fragment and against the first
sector of every later fragment whose data it can hold. Open marks before
the best match were missed, and an open mark that is the best match was
found. The cases are
described in the following table.

======================  ===============================================================
Case                    Scenario and check
======================  ===============================================================
lock_plus,              100 reads of 4,096 bits, 256-bit preamble, ω_nom 1.0012, medium
lock_minus              at ±1,000 ppm, 23.6 dB: at least 99 reads locked
jitter_zero,            30 such reads at 0 and ±1,000 ppm: jitter below 0.03 T
jitter_plus,
jitter_minus
slip_plus,              40 reads at ±1,000 ppm and 30 dB whose random data carries a
slip_minus              pair of 18-bit runs every 128 bits: no slip, every bit right
slip_plus_236,          the same 40 reads at 23.6 dB, bit errors counted and every
slip_minus_236          mark either found or missed: no slip
slip_minus_236_rand     32 reads at -1,000 ppm and 23.6 dB of random data without
                        forced runs, bit errors counted and every mark either found
                        or missed, on a seed that slipped before the detector lane
                        mask: no slip
slip_plus_236_rand      the same with 24 reads at +1,000 ppm on another such seed
maxrun_plus,            two 40,960-bit reads at ±1,000 ppm and 30 dB made of 18-bit runs
maxrun_minus            only: every read locked, no slip, every bit right
maxrun_hold_plus,       the same at a largest signal level of 30 and 24 LSB and
maxrun_hold_minus       TA_ASSERT 8, where half or more of the words have a mean
                        over TA_THRESH with alternating signs: no slip, every bit
                        right
ber_225, ber_230,       one read of 8 to 24 sectors of 40,960 bits at ω = 1, from 22.5
ber_235, ber_235b,      to 25.5 dB in steps of 0.5 dB, SYNC_TOL 2, bit errors counted,
ber_235c, ber_240,      and STATUS.SYNC_ERRS equal to the distance that the specified
ber_240b,               search finds on the decisions probed at the framer's input.
ber_240c, ber_245,      The cases with a letter are further seeds of their point
ber_245b,
ber_245c, ber_250,
ber_255
ber                     the RTL curve against the floating-point model (below)
llr_236                 one read of 16 sectors of 40,960 bits at ω = 1 and 23.6 dB,
                        SYNC_TOL 2, bit errors counted, sector dump written
llr                     the LLR magnitudes of llr_236 against the written bits, with
                        the limits of the interface datasheet, section 10.7 (below)
ta_preamble_236,        20 reads at +1,000 ppm, at 23.6 dB with bit errors counted and
ta_preamble_300         at 30 dB, with a 64-bit asperity of 60 LSB from preamble bit
                        160, inside the DFT span: no slip, and every mark either
                        found with its sector right or missed with SYNC_TIMEOUT
maxrun_plus_236_1       200 reads at each of ±1,000 ppm in cases of 50, 23.6 dB, bit
to _4,                  errors counted, every mark found or missed, the data field
maxrun_minus_236_1      made of alternating 16-bit runs: no slip
to _4                   (``make test-maxrun``)
maxrun_plus_300_1       the same reads at 30 dB (``make test-maxrun-300``)
to _4,
maxrun_minus_300_1
to _4
lock_plus_p4,           the lock cases on the 4-lane build, in the long set for their
lock_minus_p4           simulation time
throughput_p4           64 contiguous 32,768-bit sectors at ω = 1, LDPC always ready,
                        on the 4-lane build with TA_THRESH 24 (below)
dibit_30db_p4           eight 32,768-bit sectors at 30 dB on the 4-lane build, no bit
                        error. It swapped a pair of bits before the reset ACQ_TA was
                        lowered, and the rounding behind that swap is still open
ta_erase_p4             case ta_erase on the 4-lane build, whose tail clears ``ta``
                        for 17 words, LLRs erased on every sure run of ``ta`` words,
                        every data bit outside the span of the interface datasheet
                        (section 10.2) intact
zps_tap_neg_p4,         the cases zps_tap_neg, zps_split_lms, ta_data_loops and
zps_split_lms_p4,       rate_restart on the 4-lane build. ta_data_loops_p4 sets
ta_data_loops_p4,       TA_ASSERT to 8, so that the words that set ``ta`` span 32
rate_restart_p4         bits as at P = 8 (below)
zps_split_lms_p4b,      two further seeds of zps_split_lms_p4, no bit error. At the
zps_split_lms_p4c       former reset AGC_TARGET of 512 they had 8 and 3 data bits
                        wrong
zps_no_clean_run_p4,    zps_no_clean_run on the 4-lane build on three seeds, the mark
zps_no_clean_run_p4b,   found and every data bit intact from the mark on
zps_no_clean_run_p4c
ta_unflagged_pos_p4,    the ta_unflagged cases on the 4-lane build, with their
ta_unflagged_pos_p4b,   asperities from data bits 800, 1,100, 950 and 1,100 in
ta_unflagged_neg_p4,    turn: no ``ta``, and every data bit outside the asperity's
ta_unflagged_6w_p4      span intact
zps_partial_word_p4,    zps_partial_word and zps_no_clean_pair on the 4-lane build,
zps_no_clean_pair_p4,   with the second asperity from bit 190 in the first and the
zps_no_clean_pair_p4b   phase at 0.52 T in the last, every data bit intact from the
                        mark on
ta_alt_run_p4,          ta_alt_run and ta_late_flag on the 4-lane build, with
ta_alt_run_p4b,         asperities of 34 and -24 LSB behind alternating runs
ta_late_flag_p4
zps_zero_jump_300_p4,   the zps_zero_jump cases on the 4-lane build, with the
zps_zero_jump_325_p4,   sampling phase at 0.30, 0.325, 0.35, 0.45, 0.55 and 0.65 T,
zps_zero_jump_350_p4,   and at 0.4 T with -500 ppm
zps_zero_jump_450_p4,
zps_zero_jump_550_p4,
zps_zero_jump_650_p4,
zps_zero_jump_minus_p4
ta_late_flag_p4b,       ta_late_flag_b, ta_late_flag_pos, ta_late_flag_c,
ta_late_flag_p4_pos,    ta_unflagged_12, ta_unflagged_8 and ta_unflagged_short on
ta_late_flag_p4c,       the 4-lane build, with their own layouts and the opposite sign
ta_unflagged_12_p4,     in the last four. ta_unflagged_12_p4 is marked xfail with
ta_unflagged_8_p4,      its reason
ta_unflagged_short_p4
ta_unflagged_20_p4      five 8,192-bit sectors on the 4-lane build with asperities of
                        20 LSB and 23 to 40 words at TA_ASSERT 12, whose runs of
                        words over TA_THRESH end before TA_ASSERT, so they raise
                        neither ``ta`` nor ``hold``. Expected failure with its
                        reason in the cases file
agc_ramp_up,            one 40,960-bit sector at 30 dB with a ramp of +1 dB or -1 dB
agc_ramp_down,          across the data field, or a 0.5 dB step at its middle: no bit
agc_step                error, every adapted tap within 12 LSB of its value at the end
                        of the preamble, phase drift at most 0.04 T, and for the step
                        the two gain bounds of the interface datasheet
agc_phase_0 to          a two-sector read at 30 dB at the sampling phases 0 to 7/8
agc_phase_7             of a sample, every bit intact
agc_phase               the gain that the preamble loop settles to in each
                        agc_phase case, within 2 % of the mean over the eight
agc_level_236,          one 40,960-bit sector at 23.6 and 30 dB: the level scale of y
agc_level_300           against the target levels of the written bits, from data bit
                        8,192 on, within ±2 % of 1.0
======================  ===============================================================

The interface datasheet states no run-length limit for the data. The
maximum-run cases use 18 bits, the longest run found in one 4,096-bit field
of the random data of lock_plus.

The maximum-run sets use the 16-bit runs of the timing acquisition note
(section 8.1), starting at data bit 0 with a polarity drawn for each read.
They cannot take the trial seeds of the floating-point model, because every
read of a case comes from the case seed and the waveform of a case is one
file with one noise seed. The reads are therefore other draws of the same
format, and only the slip rate and the preset error can be compared with the
model. A case at 30 dB has the seed of one at 23.6 dB, so its reads differ
from their twins only in the noise level. The targets write every slipped
read to a list in their build folder and fail on any slip, whether its case
is marked xfail or not.

For an asperity in the preamble the scoreboard gives bit signs no check from
its first word to at least 320 words after its last possible ``ta`` word
(section 2.1). In the ta_preamble cases that leaves about the first 2,500 bits of
each 4,096-bit data field unchecked, while slips are taken over the whole
field.

At P = 4 the four words of TA_ASSERT span only 16 bits. A run of that length
in random data brings the word mean close to the reset TA_THRESH of 16 LSB,
where the model cannot tell whether ``ta`` is set, and 64 sectors of random
data always hold such runs. throughput_p4 therefore sets TA_THRESH to 24,
and ta_data_loops_p4 sets TA_ASSERT to 8.

The BER check replays the ADC waveform of each BER case through the
floating-point chain of ``replay.py``: the timing loop of the acquisition
model, the FIR and gain at their least-squares optimum over the data field
with the held taps in their trained ratio, and the trained PDNP tables. It
counts errors over the data bits of the case's sector dump, pools the cases
of one SNR, interpolates both curves on log BER at 1e-3 and allows the RTL
at most 0.25 dB more SNR. The same chain with fixed trained taps and the
ideal-timing chain of ``floatmodel.py`` are printed and not checked. A read
that slips still counts its errors, and a missing dump or a dump that
disagrees with the run log fails the check. An LLR of 0 on a data bit is an
erasure and counts as an error.

Thirteen reads give a wide spread, so the gap at the point estimate alone
could pass on a lucky draw. The check therefore also draws the sectors of
every SNR point with replacement 2,000 times, the same draw for the RTL and
the model, and finds the gap again on each draw. It passes only when the
95th percentile of these gaps is within 0.25 dB as well, and it prints the
point estimate with the 90 % interval. A draw in which either curve does not
cross 1e-3 counts as beyond the limit. The target is judged met or missed
from ``make ber-loss`` (section 9), and the ber line is marked xfail for as
long as that target misses it.

The LLR check reads the sector dump and the run log of llr_236. It prints
the histogram of the LLR magnitudes and, for every magnitude, the measured
error count against the count that the magnitude implies. A run that did not
pass, a dump that disagrees with the run log, or a run without a single bin
of 20 expected errors fails the check.

The adapted taps are read over APB from FIR_ADAPT 64 clocks apart, from
the end of the preamble to the end of the data field (``+tap_watch``).

The gain probe (``rfl_tb_gain_probe``) is bound into ``rfl_frontend`` and
reads the 4.8 gain of every word of a fragment as the interface datasheet
describes. Every run writes the trace to ``case.gain`` beside its log, one
line per word (fragment, word, gain in 1/256, ``pre``, ``ta``), and logs the
settled preamble gain of each fragment. The run also fails when ``pre`` does
not fall at the word of ACQ_TRACK, because the figure would then not be the
one the loop left. Bits are placed in words by the waveform generator's
sampling rule. With ``+check_gain_step`` the run checks the two step bounds,
and it logs the gain around the step. A ramp case logs the gain at five
points of the data field and its largest distance from the start gain moved
by the inverse of the ramp, which has no bound. The agc_phase check reads the
settled gain from the eight logs and fails when a log lacks it.

The plusargs that the target cases add to those of section 6 are given in
the following table.

==========================  ==========================================================
Plusarg                     Meaning
==========================  ==========================================================
``+reads=<n>``              reads of the kind ``reads``
``+max_run=<n>``            data made of runs of n bits of alternating sign
``+run_mix``                only one pair of such runs at the start of every 128 bits
``+sync_either``            every read of the kind ``reads`` may miss its mark
``+count_errors``           bit errors are counted and do not fail the run
``+amp_ramp_db=<x>``        amplitude ramp in dB across the data field of every
                            fragment
``+amp_step_db=<x>``        amplitude step in dB at the middle of every data field
``+acq_dft=<hex>``          ACQ_DFT written after the register file
``+loop_gains=<hex>``       LOOP_GAINS written after the register file
``+ta_thresh=<n>``          TA_THRESH of the scenario and the model
``+check_lock``             lock count of section 8.1
``+check_jitter``           jitter of section 8.1
``+check_slips``            no slip in any read
``+phase_window=<mT>``      largest error over every data field, in 1/1000 T
``+phase_drift_max=<mT>``   largest drift, in 1/1000 T
``+timing_report``          timing figures without a check
``+tap_watch``              FIR_ADAPT readouts
``+tap_drift_max=<n>``      largest tap change from the end of the preamble, in LSB
``+check_gain_step``        gain bounds after the amplitude step
``+ta_preamble=<bit>``      asperity of 64 bits and 60 LSB in every read of the kind
                            ``reads``, from that preamble bit on
``+check_level``            level scale of y within ±2 % of 1.0
``+level_report``           level scale of y without a check
``+dump``                   sector dump in the case folder, for the ber and llr
                            lines
==========================  ==========================================================

8.3 Results on the current design
---------------------------------

The figures below are those of the present RTL at the reset loop
normalization, on the default build and on the 4-lane build where the case
says so. The two 4-lane lock rows come from ``make test-targets-long`` and
every other row from the case runs of ``make test-targets``. A read counts
as locked as defined in section 8.1.

=====================  =====================================================  ========
Case                   Figure                                                 Target
=====================  =====================================================  ========
lock_plus              73 of 100 locked, no read slipped                      missed
lock_minus             65 of 100 locked, no read slipped                      missed
jitter_zero            0.0280 T over 30 reads, none slipped                   met
jitter_plus            0.0244 T over 30 reads, none slipped                   met
jitter_minus           0.0284 T over 30 reads, none slipped                   met
slip_plus              no slip in 40 reads, no bit error                      met
slip_minus             no slip in 40 reads, no bit error                      met
slip_plus_236          no slip in 40 reads                                    met
slip_minus_236         no slip in 40 reads                                    met
slip_minus_236_rand    no slip in 32 reads                                    met
slip_plus_236_rand     no slip in 24 reads                                    met
maxrun_plus            both reads locked, no slip, no bit error               met
maxrun_minus           both reads locked, no slip, no bit error               met
maxrun_hold_plus       no slip, no bit error                                  met
maxrun_hold_minus      no slip, no bit error                                  met
ta_preamble_236        no slip in 20 reads, preset error 256 ppm RMS          met
ta_preamble_300        no slip in 20 reads, preset error 249 ppm RMS          met
ber                    BER 1e-3 at 24.234 dB (RTL) and 23.951 dB (model),     missed
                       gap 0.282 dB with a 90 % interval of 0.230 to 0.330
                       dB over sectors
llr_236, llr           12.8 % of the LLRs at 31, \|LLR| 3 and 4 with 2.3 and  missed
                       2.7 times the errors that their magnitude implies
                       (below)
throughput_p4          64 sectors, no idle clock inside a sector, at most 1   met
                       between sectors, no bit error
agc_ramp_up,           no bit error, taps within 7 LSB, phase drift at most   met
agc_ramp_down,         0.0093 T
agc_step
agc_step (gain)        0.690 of the step made up within 2,048 bits, then      met
                       within 0.114 dB of the expected gain
agc_phase              every phase within 1.02 % of the mean preamble gain    met
agc_level_236,         level scale 0.9931 at 23.6 dB and 0.9987 at 30 dB      met
agc_level_300
lock_plus_p4           87 of 100 locked, no read slipped                      missed
lock_minus_p4          89 of 100 locked, no read slipped                      missed
=====================  =====================================================  ========

The read of llr_236 holds 1,100 errors (BER 1.68e-3) and no erased data
bit. The histogram of its LLR magnitudes is given in the following table.
Magnitudes 2, 7, 12, 17, 22 and 27 do not occur at LLR_SCALE 1.25.

==========  ==========  ========  ========
\|LLR|      Bits        Share     Errors
                        (%)
==========  ==========  ========  ========
1 to 4      10,579      1.614     1,024
5 to 8      31,605      4.823     76
9 to 12     77,544      11.832    0
13 to 16    171,608     26.185    0
17 to 20    119,102     18.174    0
21 to 24    79,523      12.134    0
25 to 28    51,046      7.789     0
29 to 30    30,306      4.624     0
31          84,047      12.825    0
==========  ==========  ========  ========

12.8 % of the LLRs sit at 31, which meets its limit (interface datasheet,
section 10.7). The bins with at least 20 expected errors are given in the
following table, and bins 3 and 4 miss their limit.

======  ==========  ========  ==========  =======
\|LLR|  Bits        Errors    Expected    Ratio
======  ==========  ========  ==========  =======
1       3,428       824       745.8       1.10
3       2,683       128       56.5        2.27
4       4,468       72        26.5        2.71
======  ==========  ========  ==========  =======

Three data-field asperity cases fail the span of the interface datasheet
(section 10.2) and are marked xfail. In ta_unflagged_12 of ``make test-top``
(asperities of -12 LSB and 20 to 36 words, TA_ASSERT 8) 8,543 bits are
wrong, up to 597 words past the span's end. The loops follow such an
asperity, which stays under TA_THRESH, and after it the DC estimate runs on
to about 8 ADC LSB off with the gain about 12 % low, where the slicer
decides one level off and the mean slicer error is small. The loops leave
that state only after about 1,000 to 1,500 words. These estimates were read
once from a trace of the accumulators in a scratch build of the testbench,
outside the make targets. ta_unflagged_12_p4 (12 LSB, 23 to 35 words) has
3,093 wrong bits, up to 1,351 words past the span's end.

In ta_unflagged_20_p4 (TA_ASSERT 12) the first asperity, of 20 LSB and 25
words, is over TA_THRESH, but its runs of words over the threshold last at
most 9 words before 4 words under it end them. It therefore raises neither
``hold`` nor ``ta``, and every loop takes it. The read slips one bit and
never recovers, with 14,230 wrong bits from 5 bits past the first span's end
to the end of the read.

On the design before the data-mode gain used zero forcing, the ramp cases
of ``make test-targets`` logged -0.76 dB of gain over the +1 dB ramp and
+1.12 dB over the -1 dB ramp, at most 0.27 and 0.25 dB from the start gain
moved by the inverse of the ramp. This figure has no bound and was not
taken again.

The BER points that kept lock in a run of the ber cases of ``make
test-targets`` on the design before the zero-forcing gain give the
detector's own loss against the floating-point model. The following table
lists them with the SNR at which the model reaches the same BER,
interpolated between its points.

======  ==========  ==========  ==========  ============
SNR     RTL bits    RTL BER     Model BER   Loss (dB)
(dB)
======  ==========  ==========  ==========  ============
22.5    327,680     5.2e-3      3.9e-3      out of range
24.5    655,360     4.1e-4      3.4e-4      0.12
25.0    655,360     3.1e-4      2.0e-4      0.41
======  ==========  ==========  ==========  ============

The following diagnostic runs of 30 reads at +1,000 ppm were made once by
hand outside the case list with the same plusargs as lock_plus, on the
design before its data-mode AGC was set running through the data field, and
no make target repeats them. They locked 23 of 30 at 26 dB, 29 of 30 at 28
dB and 30 of 30 at 30 dB. At ω = 1 and 23.6 dB they locked 12 of 30, so the
slips did not come from the frequency offset. Writing ACQ_DFT = 0x01000010
and LOOP_GAINS = 0xC786, the settings of the timing acquisition note, or
LMS_MU = 15 changed the count by at most two reads.

8.4 Maximum-run reads and preamble asperities
---------------------------------------------

On the present RTL ``make test-maxrun`` and ``make test-maxrun-300`` find
no slip in the 400 reads of either set. The figures of the following table
were measured with the same targets on the default build at the reset loop
normalization, before the detector lane mask (TIM_NORM.PD_MASK). The model
column gives the floating-point model for 200 reads at each offset with the
16-clock loop, run once by hand before the model had the mask
(``acquisition.py --data maxrun --trials 200 --ppm 1000,-1000 --snr S``).

======  ==========  ========  ========  =============  ===========  ===========
SNR     Offset      Slipped   Locked    Preset error   Marks found  Model
(dB)    (ppm)                           RMS (ppm)                   slipped,
                                                                    locked
======  ==========  ========  ========  =============  ===========  ===========
23.6    +1,000      1         82        215            196          1, 95
23.6    -1,000      3         92        241            195          0, 89
30.0    +1,000      0         144       128            200          0, 184
30.0    -1,000      0         191       126            200          0, 197
======  ==========  ========  ========  =============  ===========  ===========

Without the mask, 4 of the 400 reads at 23.6 dB slipped, against 5 with
the 17-clock loop of the former normalization stage and 20 before the
normalization. At 30 dB no read slipped, every mark was found and the
819,200 data bits of each offset had no error. The reads that slipped
without the mask are listed below. The read is counted from 0 within its
case.

==================  ======  ==========  ==========  ==============
Case                Read    Offset      Slip bit    Preset error
                            (ppm)                   (ppm)
==================  ======  ==========  ==========  ==============
maxrun_plus_236_3   47      +1,000      2,577       +331
maxrun_minus_236_1  39      -1,000      1,265       -601
maxrun_minus_236_2  8       -1,000      1,082       -728
maxrun_minus_236_4  38      -1,000      1,202       -589
==================  ======  ==========  ==========  ==============

Three of the four slips followed a preset below the true ω by 589 ppm or more.
These three reads slipped with the 17-clock loop as well, later in their
data field, and reads 5 and 8 of maxrun_minus_236_2 and maxrun_minus_236_4
no longer slipped. Read 47 of maxrun_plus_236_3 did not slip before.
Before the normalization the same reads gave 20 slips, 8 at +1,000 ppm and
12 at -1,000 ppm, between bits 1,108 and 4,043.

On the present RTL neither ta_preamble case slips (section 8.3). The
paragraphs below describe the RTL before the zero-phase start fitted its
line over the sub-windows clean of ``ta``. With that fit alone the jump and
the preset were taken and the reads still slipped, 20 of 20 in
ta_preamble_300 and 18 of 19 measured in ta_preamble_236, until the
frontend loaded its DC estimate and gain back when ``ta`` rises (Riffle-RDC
Frontend and Equalizer Microarchitecture, section 1.8).

In ta_preamble_236 and ta_preamble_300 every read showed a preset error of
-996 to -1,002 ppm, so the NCO stayed at ω_nom after ``ta`` in the DFT span,
as the interface datasheet then specified. The loop did not pull the
offset in afterwards. At 30 dB, 9 of 20 reads slipped with 31 breaks, none
locked, the other 11 kept 0.16 T RMS over the data field, and every read
missed its mark and ended with SYNC_TIMEOUT. At 23.6 dB, 16 of the 18
measured reads slipped with 4 to 10 breaks each and 0.26 T RMS over all,
which is the error of a loop that does not follow the offset at all. Two
reads were misframed by a match in the decisions after the slip and ended
with RG_DROP. Each flushed the descriptor of the next read, whose fragment
was then ignored with NO_DESC. The scoreboard does not predict such a match,
so the run also failed on the flags and counters of those reads. Each case
took about 25 s.

The following diagnostic runs of 20 reads were made once by hand on that
RTL, outside the case list and the make targets, with the plusargs of
ta_preamble_300 (30 dB) and one change each. No target repeats them. With
the medium at ω_nom, so that the missing preset costs nothing, 8 reads
slipped and no mark was found, and at 23.6 dB 11 slipped. With a 512-bit
preamble, 19 reads slipped at +1,000 ppm and 14 at ω_nom. With the asperity
placed after the DFT span of a 512-bit preamble (from bit 288 or 320), the
jump and the preset were taken, no read slipped and every mark was found
with its sector right. With TA_THRESH at 200, so that ``ta`` never rose, the
pulse entered the estimate, the preset error reached 585 ppm RMS and 13
reads slipped. The loop therefore failed to acquire from the phase it had
without the jump, whatever the offset, while the frontend recovered from the
asperity in time for the mark.

9. BER gap and loss table
=========================

The gap between the RTL and the floating-point chain at BER 1e-3 is measured
with its interval by ``make ber-loss``, which runs outside ``make ci``. The
same target splits the gap into one share per stage. The testbench is built
a second time with ``rfl_tb_eq_record`` bound to ``rfl_equalizer`` on the
signals that the equalizer checker of section 3.4 uses. For every run it
writes the equalizer input words with their DC trim, the output words, the
taps whenever they change and, at the end, the instants of the timing probe.
The gain probe's trace and the sector dump with its LLRs are written as in
the other cases. With three slots, on the 8-core machine at a load average
of 17 to 30, the 36 runs took about 9 minutes and the analysis 23 to 28
minutes. The target fails when the gap at the point estimate exceeds 0.25 dB.

9.1 Cases
---------

The cases are listed in the loss-table case list. Twelve of them
repeat the seeds of the BER cases of the target set that deliver data, so
they run on the same waveforms, and 24 more reads of 12 sectors are added
at 23.5, 24.0 and 24.5 dB. Every read is one fragment of 40,960-bit sectors
at ω = 1. Every run passed, no read slipped and every sync mark was found.
The points are given in the following table.

======  =====  =======  ==========  ==========================================
SNR     Reads  Sectors  Bits        Cases
(dB)
======  =====  =======  ==========  ==========================================
22.5    1      8        327,680     bl_225
23.0    1      8        327,680     bl_230
23.5    11     120      4,915,200   bl_235, bl_235b to bl_235k
24.0    10     120      4,915,200   bl_240, bl_240c to bl_240k
24.5    11     144      5,898,240   bl_245, bl_245b to bl_245k
25.0    1      16       655,360     bl_250
25.5    1      24       983,040     bl_255
======  =====  =======  ==========  ==========================================

ber_240b has no twin here, because it did not deliver its data when the
list was made (Riffle-RDC Design Review Log, section 1.3).

9.2 Rows of the loss table
--------------------------

The first row is the floating-point chain of the BER check (section 8.2),
run on each case's own waveform. Each later row puts one RTL stage into the
chain and keeps the ones above it, so the last row is the RTL and the shares
add up to the gap. Every row is counted over the same data bits and cut into
the RTL's sectors. Up to the ``dc_trim`` row the bits are decided by the
floating-point PDNP Viterbi with the tables of the floating-point training.
The rows are defined in the following table.

=========  ======================================================================
Row        Detector input
=========  ======================================================================
model      ADC samples times the trained gain, instants of the timing model's
           loop, floating-point Farrow, taps fitted by least squares to the
           target levels over the data field with the held taps kept in their
           trained ratio
gain       ADC samples times the gain of each word from the gain probe, with
           the timing model's loop run again on them
instants   the instants of the timing probe in place of the model's loop
dc         the mean over 256 interpolants of the difference between the RTL's
           equalizer input words and the row above, added to it, which stands
           for the frontend's DC correction
frontend   the RTL's equalizer input words, which adds the frontend's and the
           Farrow's rounding
fir_quant  the fitted taps rounded to signed 2.8 and the output rule of the
           interface datasheet, section 10.1, without the trim
lms_ideal  a floating-point LMS on the mean gradient of every lane, started
           from the fitted taps, with the taps rounded to 2.8
lms_start  the LMS started from the loaded taps at ACQ_LMS
lms_held   the held taps at their loaded values
lms_lane   one lane adapted per word in turn
lms_leak   the leak of 2^-15 towards the loaded taps
lms_acc    22-bit accumulators with the taps taken as floor(acc / 4096)
lms        the error of the 8-bit y, which gives the RTL's taps of each word
dc_trim    the RTL's equalizer output words
detector   the RTL's decisions from the sector dump
=========  ======================================================================

The rows lms_ideal to lms are described in the Riffle-RDC Frontend and
Equalizer Microarchitecture, section 2.9. The older tables of section 9.3
come from earlier designs, whose loss table had one row lms_mean (the RTL's
taps averaged over the data field and rounded) in place of the rows
lms_ideal to lms_acc.

Two figures check the record. The output rule with the recorded taps and
trim gives the recorded output on every sample whose taps held still, and
the SOVA model of the detector microarchitecture on the recorded output, with
the block phase taken from the record, gives the RTL's LLR on all
18,022,400 bits. Each piece of the model starts with the block ahead of it,
and any difference or missing LLR fails the target.

9.3 Gap and shares
------------------

Each crossing of 1e-3 is interpolated on log BER between the points on either
side, as in the BER check. The interval comes from a bootstrap of 2,000
draws. In each draw the sectors of every SNR point are drawn with
replacement, the same draw for every row, and the crossings are found again.
The 5th and 95th percentiles give the 90 % interval. The present RTL gives
the following table (``make ber-loss``).

=========  ==========  =========  ==================
Row        SNR at      Share      90 % interval
           1e-3 (dB)   (dB)       (dB)
=========  ==========  =========  ==================
model      23.869
gain       23.881      +0.012     +0.005 to +0.019
instants   23.880      -0.000     -0.005 to +0.005
dc         23.889      +0.008     +0.003 to +0.014
frontend   23.902      +0.013     +0.005 to +0.022
fir_quant  23.943      +0.041     +0.029 to +0.054
lms_ideal  23.943      -0.000     -0.014 to +0.014
lms_start  23.986      +0.043     +0.027 to +0.063
lms_held   24.022      +0.036     +0.016 to +0.054
lms_lane   24.097      +0.075     +0.052 to +0.094
lms_leak   24.152      +0.054     +0.038 to +0.073
lms_acc    24.151      -0.000     -0.013 to +0.013
lms        24.127      -0.024     -0.040 to -0.009
dc_trim    24.134      +0.007     -0.009 to +0.022
detector   24.207      +0.073     +0.057 to +0.096
gap        24.207      +0.339     +0.302 to +0.373
=========  ==========  =========  ==================

The RTL needs 0.339 dB more SNR than the floating-point chain, against the
0.25 dB target, and the whole interval lies above the target. With the
crossing taken from a straight line through log BER from 23.4 to 24.6 dB the
gap is also 0.339 dB (0.314 to 0.368 dB), and drawing whole reads in place
of sectors widens the interval to 0.214 to 0.424 dB. The LMS rows hold
0.184 dB, the FIR's rounding 0.041 dB and the detector 0.073 dB. The LMS
rows are described in the Riffle-RDC Frontend and Equalizer
Microarchitecture, section 2.9.

The tables and runs below were measured on earlier designs, before the
16-clock timing loop, the detector lane mask and the asperity fixes. The
first of them is of the design before the zero-forcing data-mode gain and
the leak of the adapted taps.

=========  ==========  =========  ==================
Row        SNR at      Share      90 % interval
           1e-3 (dB)   (dB)       (dB)
=========  ==========  =========  ==================
model      23.874
gain       23.879      +0.005     -0.002 to +0.013
instants   23.881      +0.003     -0.003 to +0.008
dc         23.890      +0.009     +0.003 to +0.015
frontend   23.901      +0.011     +0.004 to +0.018
fir_quant  23.939      +0.037     +0.026 to +0.049
lms_mean   23.995      +0.056     +0.038 to +0.078
lms        24.099      +0.105     +0.079 to +0.124
dc_trim    24.122      +0.023     +0.008 to +0.038
detector   24.164      +0.041     +0.027 to +0.056
gap        24.164      +0.290     +0.264 to +0.314
=========  ==========  =========  ==================

That design needed 0.290 dB more SNR than the floating-point chain. With
the crossing taken from a straight line through log BER at 23.5, 24.0 and
24.5 dB, the gap was 0.286 dB (0.267 to 0.308 dB). Drawing
whole reads in place of sectors keeps the spread between reads in the
interval and widens it to 0.211 to 0.340 dB.

The LMS rows hold 0.161 dB of the gap, more than any other stage. Their
loss sits in the reads whose sampling phase is within a quarter sample of
mid-sample (16 of the 32 reads at 23.5 to 24.5 dB). There the mean RTL taps
raise the errors by 12 % and their motion by a further 14 %, against 3 % and
9 % in the other reads. In those reads the free taps next to the held ones
move by 2 to 4 LSB RMS over the data field (taps 2, 3, 7 and 8). In the
four of them that were looked at (ber_loss cases bl_240c, bl_240e, bl_240i
and bl_245h), tap 2 walks from between -1 and 2 to between 10 and 14, and
the walk follows the data-mode gain with a correlation of 0.73 to 0.80. The floating-point chain fits its taps to the
whole data field at once, so it has no such walk. The step size is not the
lever. The ten reads at 24.0 dB were run again once by hand outside the
case list and the make targets, on their own waveforms and registers, with
``+lms_mu`` or with MU_DD changed in the register file, and no target
repeats these runs. The errors are given in the following table.

=====================  ==============
Setting                Bit errors
=====================  ==============
reset (LMS_MU 12)      5,956
LMS_MU 10              10,876
LMS_MU 11              6,908
LMS_MU 14              5,932
LMS_MU 15              6,086
AGC_CTRL.MU_DD 15      6,635
=====================  ==============

A start nearer the walk's end helps only in part. In a further run by hand,
with FIR_TAP written with each read's own taps at the end of its data
field, the four mid-sample reads bl_240c, bl_240e, bl_240i and bl_240k gave
2,968 errors instead of 3,203 (2,093 in the model row), and the near-sample
reads bl_240f and bl_240g gave 782 instead of 801.

The detector's share of 0.041 dB on these waveforms is smaller than the
0.083 dB mean loss that ``make ber-detector`` gave with the detector tables
of that design, which is measured at ideal timing on the model's own
records. The two were not reconciled. The loss of the present tables is
given in the Riffle-RDC SOVA Detector Microarchitecture, section 5.1. The
mean squared error of the detector input rises by 0.19 dB from the model row
to the ``dc_trim`` row at 24.0 dB, 0.08 dB of it in the two LMS rows.

The figures above were measured on the design before the data-mode gain
loop was changed to zero forcing and the adapted taps were given their leak.
The same target on the design with both changes gave the following table.

=========  ==========  =========  ==================
Row        SNR at      Share      90 % interval
           1e-3 (dB)   (dB)       (dB)
=========  ==========  =========  ==================
model      23.871
gain       23.884      +0.013     +0.005 to +0.022
instants   23.887      +0.003     -0.003 to +0.009
dc         23.892      +0.005     -0.000 to +0.010
frontend   23.898      +0.006     -0.002 to +0.015
fir_quant  23.952      +0.054     +0.042 to +0.066
lms_mean   24.020      +0.068     +0.045 to +0.092
lms        24.122      +0.102     +0.073 to +0.128
dc_trim    24.137      +0.015     -0.001 to +0.032
detector   24.203      +0.067     +0.050 to +0.086
gap        24.203      +0.333     +0.301 to +0.363
=========  ==========  =========  ==================

The gap grew by 0.043 dB, mostly in the rows of the FIR rounding and the
detector, which saw y at the full level scale. The LMS rows still held the
largest share (0.170 dB). The BER check of ``make test-targets`` gave
0.248 dB on its 13 reads of that design (0.201 to 0.285 dB over sectors),
inside the spread that the whole-read interval above shows. A last run
before the 16-clock loop, the lane mask and the asperity fixes gave 0.346 dB
(0.314 to 0.379 dB).

9.4 LLR magnitudes
------------------

The LLR report of ``make ber-loss`` sorts the LLRs of the sector dumps by
magnitude and compares each magnitude with the share of its bits decided
wrongly. The present scale of the RTL is given in the Riffle-RDC SOVA
Detector Microarchitecture, section 3.10, and the llr line of section 8.2
checks it against its limits. On the SOVA model's own decisions the
calibration holds (the same note, section 3.10).

Over the 36 reads, a line through the origin over the magnitudes below 31
gives 0.83 nats per LSB against the stated 1.28, so the RTL's LLRs overstate
their confidence. The PDNP tables are trained on a record with less noise
than the RTL's equalizer output, so the metric differences overstate the
nats.

The table below was measured over the 36 reads on the design before the
reliability shift, when the reliability was five bits wide and the LLR at
LLR_SCALE 4 equalled the path-metric difference limited to 31. 99.80 % of
the LLRs then sat at 31, and the bits below 31 gave the following
calibration.

=========  ==========  ========  ===========
\|LLR|     Bits        Errors    ln(right /
                                  wrong)
=========  ==========  ========  ===========
1 to 4     4,996       2,365     0.11
5 to 8     4,386       1,931     0.24
9 to 12    4,592       1,791     0.45
13 to 16   4,670       1,693     0.56
17 to 20   4,496       1,488     0.70
21 to 24   5,114       1,413     0.96
25 to 28   4,970       1,332     1.00
29 to 30   2,761       616       1.25
31         17,986,415  13,261    7.21
=========  ==========  ========  ===========

Below 31 one LSB stood for 0.040 nat (0.037 to 0.045 in every group), so 31
stood for 1.24 nats on that scale, while the bits at 31 were worth 7.21
nats. With the limit of 31 lifted in the SOVA model, the path-metric
difference had a median of 447 and a first percentile of 90, at 0.036 to
0.046 nat per unit from 8 to 255. The limit lay in the width of the
reliability and not in LLR_SCALE, which led to the 7-bit reliability and
REL_SHIFT (Riffle-RDC Design Review Log, section 1.4).
