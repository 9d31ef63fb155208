=============================
Riffle-RDC Design Review Log
=============================

1. Findings
===========

Before design work, concrete cases were worked through the architecture plan
and its budgets were recomputed. Each finding below is a case that failed on
the plan, with its severity, the change made and the test or run that covers
it. The figures of a failing case are those of the plan, the model or the
RTL before the row's fix, and were not measured again after it. A finding
whose test does not exist or does not pass yet is marked so in the last
column, and it stands in the project's list of known issues. A case marked
xfail in its case list covers a finding only as a known failure, and the row
says xfail wherever it names one.

1.1 First review
----------------

The first review produced the following findings.

=====  ============================================  ===========  ============================================  ==========================================
Id     Failing case                                  Severity     Fix                                           Covered by
=====  ============================================  ===========  ============================================  ==========================================
DR-1   At +1,000 ppm with a 256-bit preamble, a      missed       DFT on the unequalized samples with the       not met: make test-acq (float model, 73
       phase measured after the equalizer and a      target       expected phase rotated by the FIR's own       and 80 of 100 locked, an expected
       frequency preset applied late left about 0.2               phase, frequency from a least-squares phase   failure), make test-targets (lock_plus,
       T of phase error at bit 256                                slope over every sub-window of the span, one  lock_minus, both xfail)
                                                                  combined correction
DR-2   The loop, closed right after the phase jump,  missed       Phase-detector outputs of words interpolated  make unit-timing: jump with the loop
       received detector outputs of words            target       before the jump are blanked                   closed at once, noiseless 2T preamble at
       interpolated before the jump and corrected                                                               ±1,000 ppm, P = 8 and 4. The probe trace
       it a second time                                                                                         lands within 0.004 T and moves at most
                                                                                                                0.049 T over the next 32 words against a
                                                                                                                quarter of the jump. A copy with the
                                                                                                                blanking forced off, run once outside the
                                                                                                                make targets, moved 0.28 to 0.34 T and
                                                                                                                failed
DR-3   A preamble AGC on the sum of magnitudes       missed       Power estimate (sum of squares over whole 2T  make test-targets (agc_phase over
       moves by 3 dB with the sampling phase         target       periods)                                      agc_phase_0 to agc_phase_7, sampling phase
                                                                                                                0 to 7/8 T): every settled preamble gain,
                                                                                                                read by the gain probe, within 1.02 % of
                                                                                                                the mean over the phases against ±2 %
DR-4   The loop latency by the stage rule is 18      lesser       Budget set to 18 clocks, gains and jitter     make unit-timing, 16 clocks measured
       clocks, not the 14 assumed for the gains                   analysis use the measured figure
DR-5   A long stall in a 64-sector read filled the   data loss    A sector refused from its first beat takes    make test-top (overflow, overflow_64,
       sector queue with refused sectors and the                  only a run count behind the newest entry      overflow_64_long, overflow_32k,
       next sector was lost                                       when it has that entry's length, or a spill   overflow_40k), make unit-outbuf, make
                                                                  entry at a length change (CR-59, CR-68), and  formal-outbuf
                                                                  a full queue refuses like a full RAM
DR-6   A format change after a read's last framed    data         Lock from the push of a read's first          make test-top (format)
       bit padded the draining sectors to the new    corruption   descriptor until its last sector has left,
       length, and a write could meet the capture                 and each queued sector keeps its own length
DR-7   A reset of one domain alone left the          corruption   Both FIFO sides reset by either domain's      make test-top (rst_apb, rst_chan, regs,
       descriptor FIFO pointers out of step, so      or hang      reset, pushes refused while it is active      rst_rise, apb_edge, apb_edge_late,
       stale descriptors replayed or pushes hung                                                                chan_edge, chan_edge_late, chan_drain)
DR-8   A descriptor pushed while an aborted read's   data         Without an active read, descriptors without   make test-top (drop_push, discard,
       flush was in progress framed sectors of a     corruption   first are discarded and counted               rg_drop)
       read that no longer existed
DR-9   The last U core bits of each SOVA block were  lesser       Window tail of D + U with U = D/2             make unit-sova-ref, no LLR differs at 23.5
       decided on unsettled states                                                                              dB, tolerance in the datasheet
DR-10  Multipliers per branch metric and engine      budget       Shift or shift-add weights, storage in RAM    make synth, SOVA within 10 % of its budget
       buffers in enable flops put the SOVA over                  wrappers or clock-gated storage. The first    (Riffle-RDC Synthesis and Layout, section
       its cell budget                                            budgets were replaced by the figures of the   3)
                                                                  first complete synthesis
DR-11  At the default the engine count has no        missed       Engines move between windows with no idle     make test-top (throughput_4kib), make
       slack, so one idle clock per window breaks    target       clock                                         test-targets (throughput_p4)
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
DR-12  After an abort, a ``first`` descriptor        data         NO_DESC inside a read aborts it. After any    make test-top (abort_push,
       pushed before firmware saw the event paired   corruption   abort every descriptor is discarded until     events_abort_push)
       with a fragment of the old read, and a late                one carries ``restart``
       push completed a split sector with the wrong
       fragment's bits
DR-13  A 4 KiB sector with LDPC parity does not fit  missing      Sector maximum 40,960 bits, buffer sized for  make test-top (sector_40k, overflow_40k)
       the 32,768-bit sector maximum or the buffer   function     two such sectors (10,240 beats at P = 8)
DR-14  A DC offset above the TA threshold asserts    hang         TA detection starts at ACQ_TA in the          make test-top (dc_offset)
       ``ta`` before the DC loop settles, which                   preamble, ``ta`` is limited to TA_MAX words
       then freezes every loop for good                           and the DC estimate reloads at the limit
DR-15  The single correction measured after the      missed       The timing unit measures at its input over    not met: make test-acq (an expected
       Farrow leaves too little span before bit 256  target       the whole preamble and delays the samples     failure), make test-targets (lock_plus,
       for the frequency estimate                                 into the interpolator                         lock_minus, both xfail)
DR-16  The configuration lock stays closed after a   hang or      Flushed and discarded ``first`` descriptors   make test-top (lock_flush, abort_early,
       flush, and opens early after ``presetn_ni``   corruption   count as finished, both counts reset with     rst_drain)
       alone                                                      the FIFO, reads begun before that reset are
                                                                  not counted
DR-17  An asynchronous reset of the far FIFO side    corruption   The other domain's reset asserts              partly: make test-top (apb_edge, chan_edge
       changes the running side's inputs inside                   synchronously in the running domain and       and their late forms sweep the reset over
       their setup window                                         blocks push and pop, pointers pass one more   ten clock offsets around a pop). A
                                                                  stage                                         zero-delay simulation cannot show a setup
                                                                                                                violation
=====  ============================================  ===========  ============================================  ==========================================

1.3 Code review
---------------

A reading of the landed design and its tests, and the cases that the new
tests found, gave the following rows. The fix is made at the cause, and the
last column names the test or run that covers it. A row whose fix is still
open says so.

=====  ============================================  ===========  ============================================  ==========================================
Id     Failing case                                  Severity     Fix                                           Covered by
=====  ============================================  ===========  ============================================  ==========================================
CR-1   Read B of rst_chan and no_desc at P = 4, 30   data         The fit had used two half sums over a         make test-top (rst_chan, rst_chan_end),
       dB: the zero-phase start's frequency preset   corruption   power-of-two count of sub-windows, so a       make test-builds (no_desc, rst_chan,
       was 902 and 778 ppm off, beyond the loop's                 240-bit span became 128 samples. A            offset_plus, offset_minus at P = 4), make
       pull-in, and the read slipped a bit                        least-squares line now runs through every     unit-timing (preset within 20 ppm, no slip
                                                                  whole sub-window of the span, the reset       after the jump, 750 ppm pull-in at P = 8,
                                                                  window is bits 16 to 256, the jump lands on   an expected failure at P = 4, see CR-55)
                                                                  the last word of the span and the gains step
                                                                  down every 256 bits
CR-2   23.6 dB, ±1,000 ppm, 4,096-bit reads: reads   data         Acquisition gains raised to KP 5 and KI 6     not met: make test-targets (lock_plus and
       slip in the data field, and a preset error    corruption   (LOOP_GAINS 0x9765). In the float model       lock_minus, both xfail, while jitter_zero
       of 900 ppm is not pulled in                                max-run slips fell from 45 to 6 of 400 reads  and jitter_minus pass), make test-acq (an
                                                                  and 900 ppm pull-in slips from 40 to 15 of    expected failure)
                                                                  40. The rest needs a shorter loop path and
                                                                  is open
CR-3   At P = 4 the loop's proportional shift was    data         The proportional shift is 14 - log2(P), so P  make unit-timing. Not met: make
       the same as at P = 8, which halved the phase  corruption   = 8 is unchanged                              test-targets-long (lock_plus_p4 and
       correction per bit: 70 of 100 reads locked                                                               lock_minus_p4, both xfail, 87 and 89 of
       and 9 slipped at 23.6 dB                                                                                 100 locked, none slipped)
CR-4   The data-mode AGC was held once the LMS ran,  missed       The decision-directed AGC runs through the    make test-targets (agc_ramp_up,
       so an amplitude change in a long read was     target       data field, and the LMS holds C - 1 as well   agc_ramp_down, agc_step: 0 errors, tap
       never corrected. With the gain free, the                   as the cursor pair C and C + 1                drift at most 7 LSB, phase drift at most
       free tap before the cursor let gain, taps                                                                0.0093 T), make test-top (main_4k_lms10,
       and phase drift together                                                                                 main_32k_lms10)
CR-5   From a start 3 dB low the preamble AGC ended  missed       The preamble AGC step is scaled by the        make test-top (agc_low_0, agc_low_3,
       about 2 dB low, and the first data bits took  target       target's leading power of two, and the        agc_low_5, wander, wander_b)
       errors                                                     preamble power leaves out the residual DC of
                                                                  each word (sum of y² less (sum of y)²/P)
CR-6   Synthesis built the gated clocks from a       lesser       The flow defines RFL_ASAP7_CELLS, the         make synth
       generic latch and an AND gate, because the                 netlist holds 37 ICGx1 cells and no latch,
       library's clock-gate cell was only used                    and the enable setup and hold checks are
       under a define that the flow did not set                   reported at both corners
CR-7   The clock crossings were only declared        data         Every path between the domains is bounded to  make synth, every crossing within its
       asynchronous, so after placement the bits of  corruption   2,500 ps with the clock latency ignored, and  2,500 ps bound (Riffle-RDC Synthesis and
       a Gray pointer or a handshake bus could                    hold is not checked across the clocks         Layout, section 3)
       arrive more than one period apart
CR-8   The SOVA dispatcher's tick drove the delay    missed       Every engine has its own delay RAM address    make synth, SOVA setup slack positive at
       RAM address of all 12 engines and the ring    target       counter, and its read address is taken from   both corners (Riffle-RDC Synthesis and
       read slots through one net of 2,460 ps,                    the same counter                              Layout, section 3), make unit-sova-ref
       leaving the ring read address 1,178 ps short
       of the clock before placement
CR-9   The first form of the per-engine address      lesser       The read address is derived from the          make test-top (every case, each starting
       counters kept read and write addresses in                  engine's own write counter                    from a random power-up state)
       two registers, which met in the first clock
       from a random power-up state and tripped the
       RAM's read-during-write assertion
CR-10  make test reported the expected failure of    lesser       Expected failures are counted and listed      make test summary
       the acquisition check as a pass, and a case                apart, and a case marked xfail that passes
       marked xfail that passed went unnoticed                    fails its target
CR-11  The per-unit area budgets of the plan         budget       The figures of the first complete synthesis   not met: make synth, the block and the
       (240,000 cells in all) were set before the                 stand as the budget, and a unit may grow      frontend, timing unit, output buffer,
       arithmetic was sized, so every complete                    past its figure by at most 10 % with a        registers and sequencer more than 10 %
       synthesis missed them                                      reason in its microarchitecture note          over, each unit with its reason
                                                                                                                (Riffle-RDC Synthesis and Layout, section
                                                                                                                3), known issue
CR-12  Nothing compared the equalizer output with    lesser       Bound FIR checker on the equalizer's ports    make test-top (every case)
       the FIR rule, so a rounding fault (mutant
       m02) passed every case
CR-13  A read aborted while its first fragment was   hang         Case only, the design already handles it      make test-top (abort_early)
       still queued ahead of the framer must count
       as finished, or CFG_LOCKED stays set (mutant
       m22 passed lock_flush)
CR-14  DC of 3 LSB plus a 3 LSB baseline drift over  missed       The DC trim of the equalizer, see CR-21       make test-top (wander_fast,
       4,096 T gave bit errors in a 32,768-bit       target                                                     wander_fast_neg, wander_3k).
       sector (wander_fast, see CR-21)                                                                          wander_2k, at a period of 2,048 T, and
                                                                                                                wander_6lsb, at twice the drift, fail
                                                                                                                (xfail)
CR-15  At P = 4 the reset TA_ASSERT of 4 words       lesser       None yet. Firmware must program TA_ASSERT to  make test-targets (throughput_p4 programs
       spans only 16 bits, so runs in random data                 8 or more at P = 4                            TA_THRESH 24)
       can raise ta on plain data
CR-16  lock_minus_p4 at P = 4: random backpressure   testbench    Sectors are taken in order and never before   make test-top (reads_held), make
       held a sector past the next gate rise, and    defect       their fragment's data has arrived, and a      test-targets-long (lock_minus_p4, xfail on
       the scoreboard, which tied sectors to                      sector whose mark outcome is open is tied to  its lock count)
       fragments by time, counted 4,169 wrong bits                the candidate fragment whose written bits it
       of 8,192                                                   matches
CR-17  The PDNP metric scale 1.5 x the smallest      lesser       The training searched the scale over one      make ber-detector, loss 0.068 dB mean over
       class variance rounded classes whose                       octave for the rounded weights that best      22.5 to 25 dB
       variances differ by 10 % to shift-add                      keep the class ratios (0.083 dB), and now
       weights 1.5 apart, a detector loss of 0.134                fixes it at 20 units per nat (DR-22)
       dB at 24.0 dB
CR-18  The BER check ran the floating-point chain    missed       The floating-point chain with the             make test-targets (ber, xfail against the
       on its own records at ideal timing, not on    target       acquisition model's timing loop is replayed   0.25 dB target)
       the RTL's waveforms                                        on each BER case's own waveform, and three
                                                                  waveforms are pooled at the points next to
                                                                  1e-3
CR-19  ber_230 at 23.0 dB, ω = 1: an integer y       data         A tie takes y itself as the phase detector's  make unit-timing (every used word sum
       exactly between two level magnitudes went to  corruption   decision, the mean of its two levels          bit-exact against a reference with the tie
       the smaller level, which cut the detector's                                                              rule), make test-targets (ber_230,
       restoring force by about a fifth, and a 287                                                              jitter_minus)
       ppm preset error walked the phase into a
       slip at bit 4,297
CR-20  The frontend's data-mode gain loop settles    lesser       Zero forcing on the decisions, see CR-23      make test-targets (agc_level_236,
       at the minimum slicer error, which leaves y                                                              agc_level_300)
       at 0.96 of the level scale at 23 dB and
       takes about 15 % more of the detector gain
CR-21  wander_fast: a baseline drift of 3 LSB over   data         A DC trim of y in the equalizer with an       make test-top (wander_fast,
       4,096 T gave 213 bit errors, because the      corruption   8-word loop, half of it added back to the     wander_fast_neg, wander_3k, ta, events_ta,
       data DC loop closes through the 33-word path               frontend's data DC error, held in the         ta_erase), make test-builds (ta and
       of the zero-phase start's delay line                       preamble and for 255 words after an asperity  events_ta at P = 4). wander_2k and
                                                                                                                wander_6lsb still fail (xfail)
CR-22  ber_240b at 24.0 dB: two detector errors      missed       Reset SYNC_TOL 2, see CR-25                   make test-targets (ber_240b, and ber,
       fell in the 16-bit mark, which the reset      target                                                     xfail)
       SYNC_TOL of 1 refuses, so the read was lost
       and the BER check formed no curve
CR-23  The data-mode gain loop descended the         lesser       Zero forcing on the decisions (-Σ e·ŷ) holds  make test-targets (agc_level_236,
       squared slicer error and left y at 0.946 of                y at 0.993 and 0.999 of the level scale. The  agc_level_300, agc_ramp_up, agc_ramp_down,
       the level scale at 23.6 dB and at 0.981 at                 adapted taps leak 2^-15 per update towards    agc_step, throughput_p4). The gain alone
       30 dB, read against the target levels of the               their loaded values, which bounds their       did not remove the slips of lock_plus read
       written bits                                               drift over a long read and costs no bit       19 and lock_minus read 68, CR-24 did
                                                                  errors
CR-24  lock_plus read 19 and lock_minus read 68      data         The gear counts the words at the phase        make unit-timing (gains of every used word
       slipped at ±1,000 ppm and 23.6 dB. The gear   corruption   detector. Reset ACQ_GEAR 640 and tracking     against the rule of the specification),
       was counted at the timing unit's input, 32                 KP 7, KI 10 (LOOP_GAINS 0xA765), chosen by    make test-targets (slip_plus_236 and
       words ahead of the word whose detector sum                 slips, then by lock count. The float model    slip_minus_236 without slip, lock_plus and
       the loop takes, so ACQ_GEAR 768 acted as 512               still slips 14 of 400 maximum-run reads       lock_minus without slip but xfail on their
                                                                                                                lock count)
CR-25  A case that counted bit errors still          missed       Reset SYNC_TOL 2, which the mark's least      make test-targets (ber_240b finds its mark
       expected STATUS.SYNC_ERRS 0, so a read whose  target       distance of 5 to the preamble allows. A       with 2 detector errors, and ber, xfail),
       mark held detector errors failed. At the                   probe at the framer's input gives the         make test-top (regs), make sync-mark
       reset SYNC_TOL of 1, 7.1e-3 of reads at                    decisions in the mark, and such a case
       23.6 dB lose their mark, because the                       expects the distance of the specified
       detector's errors come mostly in pairs                     search on them. The BER cases program
                                                                  SYNC_TOL 2
CR-26  36 reads of 40,960-bit sectors at 22.5 to     missed       None yet. The loss table splits the gap by    not met: make ber-loss (0.339 dB, 90 %
       25.5 dB, ω = 1: the RTL reaches BER 1e-3      target       stage, and the LMS rows hold 0.184 dB,        interval 0.302 to 0.373 dB)
       0.333 dB after the floating-point chain on                 mostly in reads sampled near mid-sample,
       the same waveforms (90 % interval 0.301 to                 where the free taps walk with the data-mode
       0.363 dB), against 0.25 dB                                 gain. LMS_MU from 10 to 15 and a slower
                                                                  data-mode gain do not close it. Open
CR-27  Maximum-run data (alternating 16-bit runs)    data         SNR and pattern normalization of the loop     make test-maxrun (0 of 400), make
       at 23.6 dB and ±1,000 ppm: 20 of 400 RTL      corruption   (DR-19 to DR-21), then the detector lane      test-maxrun-300 (0 of 400)
       reads slipped, after bits 1,108 to 4,043 and               mask (CR-44)
       preset errors of -728 to +508 ppm (the float
       model 14)
CR-28  A 64-bit asperity at preamble bit 160,        data         The zero-phase start fits its line over the   make unit-timing (ta in the window at P 8
       inside the DFT span: no jump and no preset,   corruption   clean sub-windows. The slips that remained    and 4), make test-targets
       and the loop does not acquire on the 2T                    came from the frontend's DC loop (CR-42) and  (ta_preamble_236, ta_preamble_300)
       preamble (9 of 20 reads slip at 30 dB with                 from the preset error of the run ahead of
       every mark lost, and 16 of 18 at 23.6 dB)                  the asperity (CR-43)
CR-29  make ber-loss compared model and RTL LLRs on  test defect  Each model piece starts with the block ahead  make ber-loss (0 of 18,022,400 differ, on
       87 (in a rerun 102) of 18,022,400 bits                     of it, the block phase comes from the         the RTL of CR-26), make unit-sova-ref
       apart: the model ran in pieces that                        record, and any difference or missing model   (model run in pieces, fails with the
       restarted from zero samples, and the block                 LLR fails                                     former script)
       phase was guessed from the RTL
CR-30  The ber line of make test-targets passed at   missed       The line passes only when the upper end of    make test-targets (ber, xfail, 0.282 dB,
       0.248 dB over 13 reads while 36 reads gave    target       its own 90 % bootstrap interval over sectors  interval up to 0.330 dB)
       0.333 dB                                                   is within 0.25 dB. The known issues state
                                                                  the target from make ber-loss alone
CR-31  An LLR of 0 on a data bit stopped the BER     test defect  An erased data bit counts as an error         make test-targets (ber and llr, both
       check on a count mismatch instead of                                                                     xfail)
       counting an error
CR-32  The LMS adapted one lane per word, and the    missed       A four-lane LMS on the mean of the lanes'     not met: make ber-loss, see CR-26
       loss table put 0.170 dB of the 0.333 dB gap   target       gradients took the gap to 0.224 dB, but gave
       on the LMS (lanes 0.079, held taps 0.045,                  bit errors at P = 4 (CR-41) and was taken
       leak 0.044, start 0.029 dB)                                out. The one-lane LMS stays
CR-33  The output buffer's tready reached            lesser       The read end fires from the registered count  make formal-outbuf, make unit-outbuf, make
       read_end_o and the sector statistics without               of sent sectors, one clock after the tlast    test-top (every case), make pnr
       a register (+59.2 ps at WC in its layout)                  handshake, and the statistics are registered  UNIT=rfl_outbuf (setup met, hold missed at
                                                                                                                BC, known issue)
CR-34  rd_gate_i reached the descriptor FIFO's read  lesser       The pop is registered, one clock after the    make test-top (every case), three
       pointer in the register block through the                  rise. A skip or flush of an abort in the      assertions. No case is directed at it
       sequencer's pop within one clock                           clock of the pop counts the popped
                                                                  descriptor among those that it drops (CR-67)
CR-35  Unit layouts took their port delays from the  lesser       A virtual port clock per unit with the        make pnr UNIT=rfl_framer,
       clock at the port, so hold repair added                    unit's tree latency as source latency, from   UNIT=rfl_sequencer and UNIT=rfl_outbuf
       2,136 buffers at the output buffer's inputs                a table in the constraints                    (Riffle-RDC Synthesis and Layout, sections
       and 135 at the framer's                                                                                  4.2 and 4.3). The other units have no
                                                                                                                entry
CR-36  The mantissa of the normalization had a       missed       The phase detector's last stage forms (4 +    make unit-timing (16 clocks at codes 0 and
       stage of its own, which added a loop clock    target       frac) times the word sum with two more LSBs,  3, P 8 and 4, bit-exact), make
       (17 with a factor on). jitter_zero rose from               the code is registered ahead of it and the    test-targets (jitter_zero)
       0.0291 to 0.0311 T                                         loop filter's shifts drop the two bits, so
                                                                  the loop keeps 16 clocks. A new pattern code
                                                                  reaches the loop two words into its block
CR-37  A fragment's SNR code was written while the   data         Two code slots chosen by fragment parity      make unit-timing (two-fragment runs)
       previous fragment's words were still in the   corruption
       loop
CR-38  The coherent SNR measure loses tone power to  lesser       None yet. A sum of sub-window powers would    not met: no make target measures the
       the frequency offset, so at +1,000 ppm and                 remove the offset from the measure            offset's effect. make unit-timing checks
       30 dB the factor stays at 0 or -1 in the                                                                 the SNR code bit-exact
       model (Riffle-RDC Timing Acquisition Note,
       section 9.2)
CR-39  With the PDNP metric fixed at 20 units per    lesser       The training caps the weight, now at 1.0      make test-py (PDNP weights)
       nat, classes with a variance below 6.7 LSB²                (CR-46), and the self-check expects the cap
       need a weight above the format's 1.5
CR-40  The RTL's LLRs at 23.6 dB overstate their     missed       None yet                                      not met: make test-targets (llr, xfail)
       confidence: magnitudes 3 and 4 carry 2.3 and  target
       2.7 times the errors that 1.28 nats per LSB
       implies, because the PDNP tables are trained
       on a record with less noise than the RTL's
       equalizer output
CR-41  throughput_p4 (64 sectors of 32,768 bits at   data         The four-lane LMS was taken out               make test-targets (throughput_p4)
       P = 4, 30 dB) with the four-lane LMS: 2 bit   corruption
       errors in sector 23, none with the one-lane
       LMS or with the former PDNP metric scale
       alone
CR-42  ta_preamble_300: 20 of 20 reads slipped at    data         When ta rises, the DC estimate and the gain   make test-targets (ta_preamble_300,
       30 dB (127 slips). Over the TA_ASSERT words   corruption   are loaded back with their values from        ta_preamble_236), assertion a_ta_restores
       before ta rose, the preamble DC loop                       before the first word over the threshold
       followed the asperity by 5.35 LSB, and the
       data DC loop, driven by the decisions, then
       held the error beyond the decision margin
CR-43  ta_preamble_236: 4 of 20 reads slipped at     data         The zero-phase start fits one line through    make unit-timing (clean-set slope against
       23.6 dB after presets 577 ppm RMS off,        corruption   every clean sub-window, with the reciprocal   a floating-point fit), make test-targets
       fitted over the 9 clean sub-windows ahead of               of its denominator from a 512-entry table     (ta_preamble_236)
       the asperity                                               and one product. The jump keeps its clock
CR-44  Maximum-run reads at 23.6 dB slipped 4 of     data         TIM_NORM.PD_MASK, set at reset: a lane whose  make test-maxrun and make test-maxrun-300
       400 with the 16-clock loop (5 with the        corruption   level pair has TIM_SLOPE weight 0 adds        (0 of 400 each), make test-targets
       17-clock loop of CR-36), and soak seeds                    nothing to the word sum                       (slip_minus_236_rand, slip_plus_236_rand),
       slipped random-data reads at ±1,000 ppm. The                                                             make unit-timing (mask set)
       integrator kept 215 to 520 ppm past bit
       1,024, and the lanes of a level pair of
       weight 0 add noise and no slope, so the
       maximum-run S-curve fell to zero at 0.4 T
CR-45  An asperity before preamble bit 128, the      data         Reset ACQ_TA of 16 bits                       no make target: the testbench's model
       former reset ACQ_TA, was never flagged, so    corruption                                                 refuses such an asperity, so no top-level
       its phases entered the fit: at bit 16, 148                                                               case has one. The acquisition model slips
       and 145 of 200 model reads slipped at 23.6                                                               no read with it at bits 16 to 200
       dB                                                                                                       (Riffle-RDC Timing Acquisition Note,
                                                                                                                section 8.8)
CR-46  dibit_30db: above about 25.5 dB the training  data         The training caps the weight at 1.0           make test-top (dibit_30db), make test-py
       gave PDNP weights of 1.5, so the branch       corruption                                                 (PDNP weights)
       metric reached its limit of 255 from a 13
       LSB error, inside the 16 LSB of a swapped
       pair, and bits 189 and 190 swapped
CR-47  dibit_30db_b: the taps are trained at the     data         None yet (train the taps on interpolated      not met: make test-top (dibit_30db_b,
       bit instants, and near half a sample y is up  corruption   samples)                                      xfail)
       to 1.3 dB noisier than with least-squares
       taps while LMS_MU 15 converges, so bits 1510
       and 1511 of sector 3 swap, as in the
       floating-point detector on the same y
CR-48  dibit_30db_p4: at P = 4 and 30 dB the         data         None yet (fraction bits in the prediction     make test-targets (dibit_30db_p4, passes
       integer prediction and the 8-bit BRANCH_M     corruption   and in BRANCH_M)                              since the reset ACQ_TA was lowered and
       turn a pair that the floating-point detector                                                             changed its read). The rounding is not
       keeps by 10 LSB² into a swap by 27 LSB²                                                                  fixed, known issue
CR-49  dc_offset_b: random data set ta at TA_THRESH  data         The reload is made only after a run of words  make test-top (dc_offset, dc_offset_b,
       8, and the TA_MAX release reloaded the DC     corruption   all over the threshold, otherwise the         dc_offset_c), assertion
       estimate from one data word's mean, 9.62 LSB               estimate is kept. The testbench model         a_dc_kept_at_release
       off, so ta cascaded and the loop lost lock                 follows the same rule
       (87 bit errors in make test-top before the
       fix)
CR-50  dc_offset_c checked no data bit, and          test defect  The model frees bits only from the first run  make test-top (dc_offset, dc_offset_c)
       dc_offset only 1,139 of 8,192, because the                 of possible ta words that reaches the data
       model freed every bit from the preamble to                 field (8,087 bits checked)
       the last possible ta word
CR-51  ta_twice and ta_erase_p4: an asperity's tail  test defect  The model runs the rule at every 1/16 LSB     make test-top (ta_twice), make
       cleared ta and set it again, as the                        within 2 LSB of TA_THRESH and keeps each run  test-targets (ta_erase_p4)
       datasheet's rule requires, and the model,                  of sure words apart. The datasheet says
       run at three thresholds and with one sure                  every rise is a TA event
       span, expected one event and erased words in
       the gap
CR-52  ram_init: the RAM read-during-write           lesser       The RAM wrapper takes its driver's reset for  make test-top (ram_init), make unit-sova,
       assertion fired at the first clock in reset,               the assertion only. The survivor delay RAM    make unit-sova-ref
       because the channel reset synchronizer can                 keeps the check on in reset
       power up low and the SOVA flops behind it
       saw no reset edge before that clock
CR-53  reset_sync_early: the testbench released      test defect  The start-up releases are nonblocking and     make test-top (reset_sync_early, regs,
       rst_ni exactly at a clock edge, which raced                land after the edge. The assertion still      rst_chan)
       the first synchronizer stage                               catches a one-stage synchronizer
CR-54  The sequencer's layout had 2,802 port pins,   lesser       The sequencer is laid out at 20 %             make pnr UNIT=rfl_sequencer
       more than its die edge held at 25 %                        utilization
       utilization, after the configuration grew
CR-55  With PD_MASK set and both normalization       missed       None yet                                      not met: make unit-timing (P = 4, XFAIL)
       factors off, the P = 4 pull-in of a forced    target
       750 ppm preset error holds 0.071 and 0.067 T
CR-56  zps_tap_neg: FIR_TAP[C+1] and FIR_TAP[C+2]    data         The class sums are held in an array of a      make unit-timing (FIR angle against atan2
       at -1/256 made two tap class sums negative,   corruption   signed element type, so each select           of the taps), make test-top (zps_tap_neg,
       and the zero-phase start took the FIR angle                sign-extends into the CORDIC. Every signed    zps_split_lms), make test-targets
       as +136° for -89.8°, so the jump missed by                 select of the RTL was read for the same       (zps_tap_neg_p4, zps_split_lms_p4)
       about half a bit. Split reads whose LMS had                fault
       left negative class sums did the same at
       their second fragment
CR-57  ta_data_loops: the equalizer feedback of the  data         Every data-field DC and gain step is dropped  make test-top (ta_data_loops), make
       words ahead of a TA flag reached the          corruption   for 46 clocks after a restore in the data     test-targets (ta_data_loops_p4)
       frontend about 34 clocks later, after the                  field, which covers the feedback latency
       restore, and moved the data-field DC and                   with margin whatever the asperity's length
       gain loops. At P = 4 with TA_ASSERT 8 the
       gain fell and bits were wrong to the end of
       the read
CR-58  ends_held: ten one-sector reads under a       lost event   The output buffer keeps one read-end record   make formal-outbuf (ends task, depth 15),
       stall wrote ten read-end records into a FIFO               for each of the reads_waiting reads that may  make unit-outbuf, make test-top
       of eight, so one READ_DONE was lost and the                be open (CR-69)                               (ends_held, ends_held_timeout), make
       configuration lock stayed closed. Ten reads                                                              test-builds (the same at P = 4)
       ending in SYNC_TIMEOUT behind one held
       sector did the same
CR-59  rst_format: after presetn_ni alone with the   protocol     Spill entries take a run of a new length      make formal-outbuf (sectors task), make
       sector queue full, refused sectors of a new                while the queue is full, one for each open    unit-outbuf, make test-top (rst_format),
       SECTOR_BITS joined the run of the old length               read but the newest stored one (CR-68)        make test-builds (rst_format at P = 4)
       and left with its beat count
CR-60  rate_restart: after a RATE_ERR abort the      data loss    At a rise the repacker drops the newest       make unit-timing (restart after an
       repacker still held 2P interpolants at the                 whole words it holds, so a fragment starts    overflow), make test-top (rate_restart,
       next rise, and the first restart read                      with fewer than P held, as after reset        rate_restart_b), make test-targets
       overflowed it again and gave no sector                                                                   (rate_restart_p4)
CR-61  abort_retry: a restart descriptor pushed up   data loss    The ABORT write carries the FIFO write        make unit-seq-abort (pclk 631 to 9,700 ps,
       to three clk cycles after a CTRL.ABORT write               position across with its toggle, held until   j 0 to 12), make test-top (abort_retry,
       crossed the FIFO as fast as the abort and                  the channel echoes it, and the FIFO drops     abort_retry_slow)
       was flushed with it, so its fragment found                 exactly the descriptors pushed before it
       no descriptor
CR-62  rst_pulse: after a presetn_ni pulse of two    lesser       The assertion is disabled during the write    make test-top (rst_pulse), make
       pclk cycles the write side's level assertion               side's combined reset                         unit-seq-abort
       of the descriptor FIFO fired, because its
       read-pointer synchronizer held the old
       pointer during the combined reset
CR-63  Timing of make synth cut every path from the  missed       The cut is removed. The release from each     make synth (reset release +528.8 ps WC,
       reset synchronizers, and no run timed the     check        synchronizer to a stand-in port buffer of     shell removal +98.2 ps BC). Not met in
       top-level release of the synchronized resets               every laid-out unit is bounded by the units'  part, known issue
       or the SOVA tick clock-gate enable                         30 % input budget, and the reset loads of
                                                                  the shells keep recovery, removal, setup and
                                                                  hold checks. The earliest release at a unit
                                                                  port and the top-level reset wires are timed
                                                                  in no run
CR-64  zps_split_lms_p4b: at the reset registers     data         AGC_TARGET resets to 256, the preamble power  make test-targets (zps_split_lms_p4b,
       the preamble AGC set the gain 1.37 times      corruption   of the reset target with the reset taps, and  zps_split_lms_p4c, 8 and 3 bit errors
       the data-field gain, both DC loops took the                the testbench loads the AGC_TARGET that its   before), make test-top (regs, rst_apb)
       gain error as DC on data of nonzero mean,                  gain was trained for
       and y moved by -6 LSB: 8 bits wrong at P = 4
CR-65  zps_no_clean_run: two asperities of 30 LSB    data         A window without a clean run of six takes a   make test-top (zps_no_clean_run, _b, _c),
       and 48 bits at preamble bits 70 and 170 left  corruption   phase-only jump from its last clean           make test-targets (zps_no_clean_run_p4,
       no clean run of six sub-windows, the loop                  sub-window, extrapolated at OMEGA_NOM, and    _p4b, _p4c), make unit-timing. At ±1,000
       closed at its old phase with the acquisition               the gear starts one step in. With no clean    ppm such reads still slip (model, known
       shifts and settled at a false frequency, and               run of two the jump is zero and the loop      issue)
       a third to a half of the data bits were                    keeps the tracking shifts
       wrong with no flag
CR-66  ta_unflagged: a clipping asperity of ±34 LSB  data         The data-field DC error is limited to a word  make test-top (ta_unflagged_pos,
       one word too short to raise ta moved the      corruption   mean of e of 8 Y LSB and the gain error to    ta_unflagged_pos_b, ta_unflagged_neg,
       data-field DC and gain loops into a false                  8P(\|G0\| + \|G1\| + \|G2\|)                  ta_unflagged_6w), make test-targets
       lock, and a quarter of the bits were wrong                                                               (ta_unflagged_pos_p4,
       to the end of the read                                                                                   ta_unflagged_pos_p4b, ta_unflagged_neg_p4,
                                                                                                                ta_unflagged_6w_p4)
CR-67  abort_rise: a restart descriptor pushed 4     data         Every abort drops its descriptors in its own  make unit-seq-abort (pclk 631 to 9,700 ps),
       to 11 clk cycles before a rise that met the   corruption   clock by moving the FIFO head, and a rise in  make test-top (abort_rise,
       CTRL.ABORT flush was left in the FIFO and                  that clock is judged in the state the abort   abort_rise_four, abort_rise_short)
       served the next fragment                                   leaves
CR-68  rst_format_three: a third SECTOR_BITS change  protocol     The sector queue holds the stored entries     make unit-outbuf, make formal-outbuf,
       by presetn_ni alone during one stall joined                and reads_waiting - 1 spill entries, so a     make test-top (rst_format_three)
       refused sectors to a run of another length                 refused sector joins only a run of its own
                                                                  length
CR-69  trunc_runs: ten reads each ending inside a    flag lost    A refused sector's TRUNCATED flag is kept in  make unit-outbuf, make formal-outbuf,
       refused sector overran the eight groups of                 its read's end record, and a rise that would  make test-top (trunc_runs, reads_open)
       truncated tags, and one sector left without                open more than reads_waiting (16) reads
       TRUNCATED                                                  raises NO_DESC and, with no read active,
                                                                  keeps its descriptor (DR-23)
CR-70  zps_partial_word: asperities from preamble    data         A look-ahead of one word more than the reset  make test-top (zps_partial_word, _b), make
       bits 110 and 170, the first one starting in   corruption   TA_ASSERT, five words while the marks came    test-targets (zps_partial_word_p4), make
       the last samples of a sub-window, whose last               from ta (four on hold since DR-30)            unit-timing
       word stayed under TA_THRESH. ta came on the
       fifth word after it, the four-word
       look-ahead counted the sub-window clean, and
       the fit took its phase: presets 1,100 to
       2,800 ppm off, and every read slipped
CR-71  zps_no_clean_pair: asperities from bits 30,   data         A window that is not fitted is measured       make test-top (zps_no_clean_pair, _b),
       110 and 190 left no clean run of two, and     corruption   again in a second window up to                make test-targets (zps_no_clean_pair_p4,
       the zero jump from a sampling phase of 0.5 T               SYNC_WIN_START and solved and jumped as a     _p4b), make unit-timing. Where no second
       hung near ±T/2 with the tracking shifts, so                first one                                     window fits the slips remain (known issue)
       the read was lost, also with a 1,200-bit
       preamble
CR-72  A CTRL.ABORT written less than about 3.25     protocol     None in the RTL: the datasheet gives the      a probe of 1,065 cases outside the make
       clk cycles before a gate rise with a first                 take-up of CTRL.ABORT, one pclk cycle and     targets, make test-top (abort_rise cases)
       descriptor waiting: the rise popped that                   three to four clk cycles, and the refused     from 4.1 cycles
       descriptor and the abort then ended its read               push to a full FIFO before it
       with no NO_DESC. With eight waiting, the
       restart push was refused until the abort was
       taken
CR-73  ta_alt_run: an asperity right after an        lesser       None in the RTL: the span of the datasheet    make test-top (ta_alt_run, _b), make
       alternating run of written bits, which the                 starts at the first bit of such a run, and    test-targets (ta_alt_run_p4, _p4b)
       target cannot tell from its one-bit shift.                 the scoreboard leaves it unchecked
       The run was decided shifted, with wrong bits
       up to 13 bits before the asperity against 8
       (C + 3)
CR-74  ta_late_flag: asperities of -24 LSB and 24    data         The frontend sets hold on runs of one sign    make test-top (ta_late_flag, _b, _pos,
       to 39 words at TA_ASSERT 8 dipped under       corruption   from their TA_ASSERT-th word over the         _c), make test-targets (ta_late_flag_p4,
       TA_THRESH, so ta rose on their last words                  threshold to TA_RELEASE words after the       _p4b, _p4_pos, _p4c)
       only. The trim, the data-field DC and gain                 last, no loop takes a word with hold, and
       loops, the LMS and the timing loop took the                the frontend restores DC and gain to their
       unflagged words, the frontend restored only                values before the run (DR-29)
       the words since the last restart of the
       count, and the loops settled one target
       level off: 1,233 and 2,179 wrong bits up to
       1,512 words past the span's end
CR-75  zps_zero_jump_450: asperities at preamble     data         After a zero jump, three hung words within a  make unit-timing, make test-top
       bits 20, 70 and 170 left the window no clean  corruption   span of 32/P + 1 words from the first word    (zps_zero_jump_450, _550, _minus), make
       run of two and no second window fitted, so                 the loop takes move the NCO phase by 3/8 or   test-targets (the same at P = 4)
       the loop closed with a zero jump at 0.45 T,                5/8 of a bit, once per fragment (DR-33,
       where the detector gives no error on the 2T                CR-78)
       preamble. It waited there until data came,
       with 12 wrong bits, and a slip at -500 ppm
CR-76  ta_unflagged_12: asperities of -12 LSB and    data         None yet: a hold threshold at TA_THRESH/2     make test-top (ta_unflagged_12, xfail),
       20 to 36 words, under TA_THRESH, raise        corruption   mended it but broke the tracking of baseline  make test-targets (ta_unflagged_12_p4,
       neither ta nor hold. The loops follow them,                wander (wander_6lsb 2,689 bit errors). An     xfail)
       and afterwards the DC estimate runs on to                  open defect, listed among the known issues
       about 8 ADC LSB off with the gain about 12 %
       low, where the slicer decides one level off:
       8,543 wrong bits up to 597 words past the
       span's end
CR-77  zps_no_clean_pair, zps_zero_jump_350 and      data         The DC step in flight when hold rises is      make test-top (zps_no_clean_run,
       others with the run-based hold: the DC step   corruption   dropped                                       zps_no_clean_pair, zps_zero_jump rows),
       of the run's word behind the hold word                                                                   make test-targets (the same at P = 4)
       landed on the restored estimate and moved it
       by about 1.7 LSB, which the
       decision-directed loop carried into the data
       field. 94 of 130 probe reads with preamble
       asperities at P = 8 failed, 43 of them with
       the mark missed
CR-78  zps_zero_jump_325: the loop closed with a     data         The run of hung words was replaced by a span  make test-top (zps_zero_jump_300, _325),
       zero jump at 0.325 T, near the lower edge of  corruption   of 32/P + 1 words from the first word the     make test-targets (zps_zero_jump_300_p4,
       the dead zone, where the hung pattern breaks               loop takes. A word is hung with more than a   _325_p4), make unit-timing (the noisy
       up, so the run of hung words completed late                quarter of its lanes, the third hung word of  run's lock check an expected failure at P
       and the move landed 56 bits into the data                  the span moves the NCO, and a span short of   = 8), and the forced phases of
       field, a one-bit slip with 4,100 wrong bits                three moves nothing, so no move lands later   acquisition.py --hang-sweep (Timing
       and no flag. In zps_zero_jump_300 the move                 than 15P + 32 bits past the first bit of the  Acquisition Note, section 8.11)
       landed in the sync mark, which was lost                    window's last word
CR-79  ta_unflagged_20_p4: a +20 LSB asperity of 25  data         None yet. An open defect, listed among the    make test-targets (ta_unflagged_20_p4,
       words at P = 4 and TA_ASSERT 12 stayed over   corruption   known issues                                  xfail)
       TA_THRESH for at most 9 words before 4 words
       under it ended each run, so it raised
       neither hold nor ta. Every loop took it, and
       the read slipped one bit and did not
       recover, 14,230 wrong bits from 5 bits past
       the span's end
=====  ============================================  ===========  ============================================  ==========================================

1.4 Review of the loop normalization and the reliability scale
--------------------------------------------------------------

A later reading of the plan's two new decisions, the timing loop normalized
by a measured detector slope and the SOVA reliability brought to LLR units
before its saturation, gave the following cases. The fix is in the interface datasheet, and the
last column names the test or run that covers it.

=====  ============================================  ===========  ============================================  ==========================================
Id     Failing case                                  Severity     Fix                                           Covered by
=====  ============================================  ===========  ============================================  ==========================================
DR-18  Reliability shifted by REL_SHIFT 5 at 23.6    missed       Output magnitude max(1, min(31,               make unit-sova-ref (small_delta, which
       dB: every final reliability under 32 metric   target       (LLR_SCALE·rel + 2) >> 2)) with LLR_SCALE     fails on the former RTL), make
       units truncates to 0, the erasure code, so                 unsigned 2.2, so 0 stays the erasure code of  test-targets (ber and llr, both xfail)
       the weakest detected bits lose their                       ta alone. The BER check counts an LLR of 0
       decision                                                   as an error
DR-19  A normalization that reads 1.5 times high at  missed       The SNR factor is 0 at 23.6 dB on random      make test-targets (jitter_zero,
       the operating point adds about 0.0017 T of    target       data at every offset (thresholds from 56,     jitter_plus and jitter_minus, 0.0280,
       jitter, past 0.03 T at 0 and -1,000 ppm                    highest measure 51) and only lowers the gain  0.0244 and 0.0284 T), CR-36
                                                                  above it
DR-20  Transition density taken as the slope: a      data         The slope that the decided levels predict,    make test-maxrun and make test-maxrun-300
       transition between long runs gives about 3.4  corruption   from a 64-entry table per lane, summed over   (0 of 400 each), make unit-timing (codes
       times the detector sum of a random-data                    blocks of 32 words outside the recursion,     bit-exact)
       transition, so a density gain over-drives                  within PAT_MIN 0 and PAT_MAX 6. Maximum runs
       maximum-run data                                           keep 0.49 of random data's slope at 23.6 dB.
                                                                  The slips that remained went with the lane
                                                                  mask (CR-44)
DR-21  Slicer error power as the SNR proxy: at 30    data         SNR measured on the preamble before the jump  make unit-timing (SNR code per fragment
       dB a phase swing after the jump reads as a    corruption   from the DFT tone and the power over the      bit-exact, ta in the window), make
       low SNR, and before the jump the power means               same samples, held for the fragment, 0 when   test-maxrun-300, make test-targets
       nothing                                                    ta was seen in the window                     (ta_preamble_236, ta_preamble_300)
DR-22  LLR calibration had no unit, a 1e6-bit run    lesser       20 metric units per nat in the PDNP format,   make unit-sova-llr (model, 11.0 % at 31,
       could check only the lowest bins, and a fine               1.28 nats per LSB at the reset REL_SHIFT 5    within 1.55), not met: make test-targets
       scale after the 5-bit saturation caps the                  and LLR_SCALE 1.25, a 7-bit reliability, and  (llr: 12.8 % at 31, magnitudes 3 and 4 at
       output                                                     a calibration check of bins with at least 20  2.3 and 2.7 times their implied errors,
                                                                  expected errors                               xfail)
=====  ============================================  ===========  ============================================  ==========================================

1.5 Review of the open-read limit and the abort flush
-----------------------------------------------------

A reading of the datasheet after the changes of CR-65 to CR-69, which worked
reads at the limit, aborts meeting rises, marks in flight and resets through
the new rules, gave the following cases.

=====  ============================================  ===========  ============================================  ==========================================
Id     Failing case                                  Severity     Fix                                           Covered by
=====  ============================================  ===========  ============================================  ==========================================
DR-23  Read 16 active with 15 reads waiting: a       protocol     The datasheet states that the NO_DESC abort   no test, documents only
       first descriptor refused by the read limit                 flushes the refused descriptor, so the read
       was said to stay in the FIFO, but the                      it would have started needs a restart
       NO_DESC abort of the next clock flushes it
DR-24  Two CTRL.ABORT writes, eight pushes and a     lesser       The mark is compared on read and write        make unit-seq-abort, make test-top
       RATE_ERR: the flush carried the head exactly               positions four bits wider than the FIFO       (abort_rise, abort_rise_four). The race
       eight entries past the second mark, which                  pointer, and a passed mark moves nothing      itself is not reached by any test
       the FIFO pointers read as eight ahead, so
       eight later descriptors would be dropped
DR-25  A stall of 65,536 refused sectors behind one  data         None: the datasheet states the limit (84 ms   no test, an assertion flags it, known
       stored sector wraps its 16-bit run count      corruption   of 4,096-bit sectors), and an assertion       issue
                                                                  flags a longer run
=====  ============================================  ===========  ============================================  ==========================================

1.6 Review of the second zero-phase window
------------------------------------------

A reading of the datasheet and the acquisition note after CR-70 and CR-71,
which worked register settings at their limits, asperities inside and
around the second window and the normalization through the new rule in the
floating-point model, gave the following cases.

=====  ============================================  ===========  ============================================  ==========================================
Id     Failing case                                  Severity     Fix                                           Covered by
=====  ============================================  ===========  ============================================  ==========================================
DR-26  SYNC_WIN_START 328 at P = 8 (308 at P = 4)    data         A second window is measured only when it      make unit-timing (room for 6 and for 5
       with the reset window and asperities at       corruption   holds at least 6 sub-windows, and otherwise   sub-windows), the acquisition model
       preamble bits 70 and 170: a clean second                   the first window is used as it is
       window of 2 sub-windows was fitted in full,
       with presets 1,761 to 2,500 ppm RMS off, and
       17 to 20 of 72 model reads slipped at 23.6
       dB
DR-27  A 384-bit preamble with SYNC_WIN_START at     data         The datasheet requires SYNC_WIN_START no      no test, documents only
       392, legal by the mark window rule: the       corruption   later than the preamble length less P bits
       second window took in the first 8 bits of                  where a second window can be measured
       the sync mark, and 18 of 72 model reads
       slipped
DR-28  A third asperity at preamble bit 330 inside   data         None: the datasheet states the case. Keeping  no test, known issue
       the second window left it no clean run of     corruption   the first window's last clean phase as a
       two, so it took the zero jump where the                    fallback still slipped 17 and 16 of 24 reads
       first window alone had a phase-only one: 19                at -1,000 ppm in the model
       of 72 model reads slipped against 6 at P = 8
=====  ============================================  ===========  ============================================  ==========================================

1.7 Review of the asperity hold and the hang-up move
----------------------------------------------------

A reading of the hold bit and the hang-up move after CR-74 and CR-75, which
worked maximum-run data, preamble asperities, the reset format, the second
window and noise through them in the floating-point model, gave the
following cases.

=====  ============================================  ===========  ============================================  ==========================================
Id     Failing case                                  Severity     Fix                                           Covered by
=====  ============================================  ===========  ============================================  ==========================================
DR-29  A hold on every word over TA_THRESH and the   data         hold only on runs of one sign that reach      the acquisition model (--data maxrun
       TA_RELEASE words after it: at PW50/T = 2 a    corruption   TA_ASSERT words over the threshold, because   --hold 1), make test-targets
       transition between long runs puts a word                   the words of successive transitions           (maxrun_hold_plus, maxrun_hold_minus, 80
       mean of 18 to 20 LSB over the reset                        alternate in sign and an asperity keeps one   slips in each read with the first rule)
       threshold, hold covered 84 to 98 % of
       maximum-run data words at P = 8, and 23 of
       36 model reads slipped at 23.6 dB against
       none without hold
DR-30  Marks from hold with a five-word look-ahead,  data         A look-ahead of four words, which gives hold  the acquisition model (the same lines as
       preamble asperities at bits 70 and 170 and    corruption   the marks that ta had with five. The second   with ta), make unit-timing, make test-top
       the first window alone: hold rises one word                window starts with the fifth word after the   (zps_no_clean_run, zps_partial_word)
       ahead of ta, so one more sub-window was                    first window's last, 16K + 4P bits after
       dirty, and 18 of 48 model reads slipped                    ACQ_DFT_START
       against 6 with ta
DR-31  The reset format (256-bit preamble, reset     data         None in the RTL: the datasheet states the     no test, known issue
       window and SYNC_WIN_START) with a zero jump:  corruption   preamble that the move needs after the
       the jump lands on the last preamble word and               window, 15P + 32 bits
       no 2T word is left for the hang-up move, so
       a loop closed in the dead zone stays there
       (638 to 1,025 wrong-phase bits in 1,024 data
       bits at 40 dB)
DR-32  A second window ending at bit 392 with a      data         None in the RTL: as DR-31, the move cannot    no test, known issue
       520-bit preamble and a zero jump: the move    corruption   land on such a preamble at P = 8
       lands after the start of the sync mark (bit
       544 at P = 8), and the mark is decided at
       the dead-zone phase
DR-33  Noise at 23.6 dB broke the strict word        data         A word counts as hung with fewer lanes, and   make unit-timing (noisy stimulus), the
       pattern of the first move rule: 17 of 30      corruption   a fragment takes one move at most. The run    acquisition model (--hang-sweep), make
       model reads at 0.30 to 0.40 T got no move,                 of hung words that this first took is         test-top and make test-targets
       and one read moved twice and ended at +0.295               replaced by the span of CR-78, whose model    (zps_zero_jump rows)
       T with 223 bad data bits                                   figures are given in the Riffle-RDC Timing
                                                                  Acquisition Note, section 8.11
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

The review of section 1.5 found the following to hold:

* 16 read-end records and 23 queue entries for 16 open reads. A refused
  sector of a new length at every spill entry in use needs a 17th open read,
  which is refused at its rise.
* The open count across a ``presetn_ni``-alone reset and across ``rst_ni``
  alone.
* An abort in the clock of a rise with the FIFO full.
* A CTRL.ABORT mark still in flight passed by one to seven entries.
* A DESC_PUSH refused as full while the released pointer catches up.
* The configuration lock's count of flushed first descriptors across a
  descriptor FIFO reset.
* The 8-bit read counts against the limit of 16.
* The frontend's two data-field limits against the datasheet's wording.

The review of section 1.6 found the following to hold: the second window's
start and size against the model, K2 = 0 at the reset SYNC_WIN_START, the
decision ahead of the first window's fire and jump, the second jump 20
clocks after the window's last word as for the first, the gear when the
second window ends as late as bit 528, asperities across the boundary
between the windows, across the end of the second window and just after it,
the preset limit, the timing probe's lane rule, the lock detector and the
pattern blocks after the jump.

The review of section 1.7 found the following to hold:

* On noiseless data on the [8, 16, 8] target the decided sequence
  ±L, 0, ∓L, 0 cannot occur, so the move cannot fire on data or the mark at
  a good phase.
* At 40 dB a move from 0.30 to 0.50 T lands between -0.21 and 0 T and locks
  before the mark.
* A DC offset at the gate rise takes the TA_MAX release and reload as
  before.

It did not work the frontend, LMS and trim under the new rule (they are not
in the model), asymmetric targets, or a move after a phase-only jump.
