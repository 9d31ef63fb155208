===================================================
Riffle-RDC Frontend and Equalizer Microarchitecture
===================================================

1. Frontend
===========

The frontend (``rfl_frontend``) registers the ADC word, subtracts a DC and
baseline-wander estimate, applies a 4.8 gain, and rounds and saturates every
lane to eight bits. Two loops update the estimate and the gain once per word.
On the preamble they work on the frontend's own samples, and on data they are
decision-directed from the equalizer's error. The DC that the data loop has not
yet followed is removed by a fast trim in the equalizer (section 2.6). A
thermal-asperity (TA) detector sets ``side.ta``, and ``side.hold`` keeps the
words of an asperity out of every loop once TA_ASSERT of them are over the
threshold with one sign.

1.1 Datapath
------------

The datapath is three stages after the input register, so ``data_o`` follows
the registered ADC word by 3 clocks. ``valid_o`` rises with the fourth clock
edge after reset and stays high. ``side_i`` belongs to the word in the input register, and
``side_o`` is that sideband three clocks later with ``ta_en`` replaced by
``hold`` and ``ta`` added. The stages
are listed below, with x the six-bit ADC sample, D the DC estimate truncated to
eighths of an ADC LSB (signed, Q6.3) and G the 12-bit gain.

=======  =============================================================================
Stage    Operation per lane
=======  =============================================================================
0        ADC word and sideband registered
1        d = 8x - D, signed 10 bits (eighths of an ADC LSB)
2        partial products d·G[11:6] and d·G[5:0], 17 bits each
3        s = 64·d·G[11:6] + d·G[5:0], y = sat8(floor((s + 1024) / 2048))
=======  =============================================================================

The output is therefore round-half-up of d·G / 2048, which is (x - dc) times
the gain in units of one ADC LSB at a gain of 1.0 (G = 256), saturated to
-128 and +127. The word that starts a read (``rise`` and ``first``) is
corrected with D = 0 in stage 1, and its gain is already GAIN_INIT in stage 2.

1.2 DC loop
-----------

The DC accumulator is signed Q6.16 (22 bits) and saturates at -32 and
32 - 2^-16 ADC LSB. Each word adds a step that is computed from a word sum S
in eighths of an ADC LSB:

* Preamble (``rg`` and ``pre`` of the word in stage 1, and no ``hold`` on it
  in stage 2): S = Σ d over the lanes.
  P samples are whole 2T periods, so the preamble tone cancels.
* Data (``rg`` and not ``pre`` of the word in stage 1, and a usable feedback
  word as defined in section 1.7): S = 8·clamp(Σ e, ±8P) + Σ 8(c/2) over the
  lanes of the feedback word, with c the equalizer's DC trim of that word
  (section 2.6) and c/2 rounded down to eighths of a Y LSB. The clamp limits
  the word mean of e to ±8 Y LSB, and the trim's share is added after it.

The step is ``(S << (13 - log2 P)) >>> MU`` in units of 2^-16 ADC LSB, with MU
from DC_CTRL.MU_PRE or DC_CTRL.MU_DD, which is the word mean times 2^-MU. On
data the equalizer error (Y LSB) is taken as one ADC LSB, so the data loop gain
also scales with the overall gain in front of the slicer. A word's step
reaches the accumulator 4 clocks after the word left stage 1, so the fifth
word after it is the first to see the new estimate. With that delay the
preamble loop is stable for MU_PRE of 2 and more.

The data loop is much slower to respond. A correction passes the rest of the
frontend, the timing unit (26 clocks, 16 of them the zero-phase start delay
line) and the equalizer before it shows in e. The round trip was about 33
words when the delay line held 11 words, and the phase margin below and the
loop analysis of section 2.7 were worked out for that round trip. The 5 words
that the delay line has grown since were not taken into them. The loop gain
per word is K·2^-MU_DD, with K the DC gain from an ADC LSB to the slicer input
(the frontend gain times the tap sum, about 2.2 at the testbench's operating
point). At the reset MU_DD of 6 this is 1/29, which leaves about 25 degrees of
phase margin. A sine drift of amplitude A ADC LSB and period N·T is followed
with an error at the slicer of about A·(2πP / N)·2^MU_DD Y LSB, independent of
K. For 3 LSB over 4,096 T that is 2.4 Y LSB against a decision margin of 8,
and a scratch trace showed the word mean of e swinging by that much. With this
loop alone, case wander_fast fails with short bursts of bit errors and no
timing slip (section 2.7). Doubling the data gain made it worse (1,402 errors
in wander_fast, and 1,024 in wander_b), so a faster drift needs a shorter
round trip rather than a larger MU_DD.

The equalizer's DC trim provides that round trip. The data loop adds half of
the trim back to e, so it takes over the DC that the trim holds and still
sets the DC estimate in front of the gain, while the trim follows the fast
part of the drift (section 2.7).

The limit on e is there for words that clip at the ADC without setting
``hold`` (section 1.8). On such a word y sits far beyond the outer level, e is
tens of Y LSB on every lane, and one word can move the estimate by more than
half an ADC LSB. With the limit a data word moves it by at most 8·2^-MU_DD
ADC LSB plus the trim's share. The limit is twice that of the trim because
the trim's limit cut into the drift of case wander_2k when it was tried here
(158 bit errors against 118). At 8 Y LSB it acted on no word of wander_2k or
of a 40,960-bit read at 23.6 dB (the scenario of case agc_level_236), and on
1 of 10,256 data words of the same read at P = 4. Those reads gave the same
bit errors as without the limit.

1.3 AGC loop
------------

The gain accumulator is unsigned Q4.20 (24 bits, the 4.8 gain and 12 more
fraction bits) and saturates at 0 and its full scale. The gain seen by the
multiplier is its top 12 bits. Each word forms an error E from the products of
a shared 8 x 8 multiplier per lane:

* Preamble (``rg`` and ``pre`` of the output word, and no ``hold``):
  E = P·T - Σ y² + (Σ y)² / P,
  with T the AGC_TARGET register (mean y² per sample at the output). E is
  limited to ±P·T, so the power error of one word counts at most one target
  either way.
* Data (``rg`` and not ``pre`` of the output word, and a usable feedback
  word): E = -Σ e·ŷ over the lanes of the feedback word, limited to
  ±8P·L with L = \|G0\| + \|G1\| + \|G2\| the outer target level. L is
  registered from the target, and the limit is a word mean of e of 8 Y LSB
  at the outer level.

A preamble word spans whole 2T periods, so (Σ y)² / P (truncated) is exactly
the power of the DC left in the word, and E measures the tone alone. The word
sum of y is formed next to the products, and its square is taken in the clock
of the half-word sums. Without this term the preamble loop lowers the gain
while the DC loop is still settling. On case wander_b (3 LSB of DC and
wander) the gain then fell to 1,427 in the first 24 words against about 1,900
settled.

The data error is zero forcing on the decisions. It settles where e is
uncorrelated with ŷ, which holds y at the level scale of the target, the scale
that the slicer, the detector's branch values and the phase detector assume.
The gradient of the squared slicer error, -Σ e·y, settles where E[e·y] = 0
instead. That shrinks y with the noise by about E[ŷ²] / (E[ŷ²] + E[e²]),
which is 0.96 at 23.6 dB, and it was the data error of the design before
this one. The level scale of y against the target levels of the written bits
is given in the following table for both errors, over data bits 8,192 to
40,959 of one sector (cases agc_level_236 and agc_level_300 of make
test-targets, the squared-error figures from a build of the earlier
frontend). The present design also leaks the adapted taps (section 2.3).

=======  ===============  ==============
SNR      -Σ e·y           -Σ e·ŷ
=======  ===============  ==============
23.6 dB  0.9459           0.9931
30 dB    0.9811           0.9987
=======  ===============  ==============

The LMS still descends the squared error, so at a fixed gain it shrinks the
response through the free taps, and the gain rises to make up for it. With
the cursor and both its neighbours held, the free taps reach the level at the
main cursor only through the residual ISI, and the pull is slow, at the pace
of the slowest LMS modes. The two loops then meet at a fixed point instead of
drifting apart, and the equalizer's leak (section 2.3) pulls that point back
towards the loaded taps. The following table compares the designs on a read of 64
sectors of 32,768 bits at 30 dB (the scenario of case throughput_4kib). The
gain is taken against its value at the end of the preamble, from bit 262,144
to the end of the read. None of the runs had a bit error.

=============================  ==========  ==========  ================
Figure over the read           -Σ e·y      -Σ e·ŷ      -Σ e·ŷ, leak
                                                       2^-15
=============================  ==========  ==========  ================
mean gain                      +6.8 %      +9.4 %      +8.1 %
gain around that mean          +1.3 %,     +1.9 %,     +1.0 %,
                               -1.5 %      -1.6 %      -1.4 %
largest move of an adapted     16 LSB      19 LSB      12 LSB
tap
level scale from bit 8,192     0.985       0.999       1.000
=============================  ==========  ==========  ================

The gain rose over the first 262,144 bits in every run, and the first column
is the design before this one. These runs were made once, on the RTL of
each design with ``+tap_watch`` and ``+level_report`` added to the case's
line, outside the make targets, and cannot be repeated.

The trained taps are the least-squares solution at the trained gain, which
already shrinks y with the noise, and the preamble loop returns to about that
gain. The data loop therefore starts each read below the level scale and
closes the gap with its time constant of about 1,300 bits. In cases lock_plus
and lock_minus (23.6 dB), on the RTL before the 16-clock timing loop and the
detector lane mask, the last gain of a read was 5.0 % and 2.0 % above the
settled preamble gain on average over the 100 reads, and read 19 of lock_plus
and read 68 of lock_minus slipped in that stretch. No read of either case
slips on the present RTL (``make test-targets``).

The data loop runs for the whole data field, while the LMS adapts, so the
gain follows amplitude changes during a long read. This relies on the
equalizer holding the cursor tap and both its neighbours (section 2.3). With
only C and C + 1 held, tap C - 1 is a second handle on the amplitude at the
target's main cursor and on the symmetry of the response around it. The gain,
that tap and the timing phase then drift together along a direction in which
the squared error hardly changes.

The step is ``(E << (22 - log2 P)) >>> R`` in units of 2^-20, with k the
position of the leading one of the current 12-bit gain (0 for a gain of zero)
and t that of AGC_TARGET. The shift R is MU_PRE + 11 + t - k on the preamble
and MU_DD + 21 - k on data, with MU_PRE and MU_DD from AGC_CTRL. In gain LSBs
the step is (E/P)·2^(k - t - MU_PRE - 1) on the preamble and
(E/P)·2^(k - MU_DD - 11) on data. Scaling by 2^k keeps the loop gain within a
factor of two over the whole gain range, and scaling the preamble step by 2^-t
does the same over the target range.

Near the target the preamble loop gain per word is (T / 2^t)·2^-MU_PRE / r,
where r = G / 2^k lies in [1, 2). The seventh word after a word is the first
to see the gain step that the word caused. With that delay the preamble loop
is stable for MU_PRE of 4 and more at any target, and for 3 when the target
is a power of two. It rings at a loop gain of 2^-2 / r.

Without the 2^-t scaling the preamble loop was twice as slow at the
testbench's AGC_TARGET of 512. From a GAIN_INIT 3 dB below the trained gain
(cases agc_low_3 and agc_low_5), the gain then ended ACQ_TRACK about 2 dB low,
and the slow data loop had not made up the rest before the first data bits,
which gave 2 and 3 bit errors. With the scaling, the gain of case agc_low_5
ended ACQ_TRACK at 1,692 instead of 1,517, against 1,895 trained, and both
cases were free of errors. These gains were read once from a trace of the
gain accumulator added to a scratch build of the RTL of that time, outside
the make targets, and cannot be repeated.

On data the loop gain per word is about (E[ŷ²] / G)·2^(k - MU - 11), with G
in gain LSBs. At the testbench's operating point (AGC_TARGET of 512, E[ŷ²] of
384 for the target (8, 16, 8), G of about 1,900 and MU_DD = 4) this is 1/160,
so the gain settles with a time constant of about 160 words (1,300 bits).

The limit on the data error has the same purpose as the one on the DC loop's
e (section 1.2). A word clipped at the ADC gives e·ŷ of more than a thousand
on every lane, and a few such words lowered the gain by 22 % in the reads of
section 1.8. With the limit a data word moves the gain by at most
8·L·2^(k - MU_DD - 11) gain LSBs, which is 4 LSB at the reset target and a
gain of 600. The limit is set at the outer level rather than at the word's
own decisions, so a word with correct decisions reaches it only in the far
tail of the noise. It acted on no data word of the 23.6 dB reads of section
1.2.

1.4 Amplitude tracking
----------------------

The runs below took the default build with the trained registers of the
testbench and the reset values of AGC_CTRL.MU_DD and LMS_MU, at PW50/T = 2,
30 dB and ω = 1. The amplitude of the waveform was scaled after the channel
model by a ramp from -1 dB to +1 dB across the fragment and a step of +0.5 dB
at its middle. These runs were made once, with that scaling added to a copy
of the waveform generator outside the make targets, and cannot be repeated.
The following table compares the previous design, in which the data loop
held once the LMS ran and tap C - 1 adapted, with the present one.

=============================================  ================  ============
Figure over one 40,960-bit sector              Previous design   This design
                                               (4 seeds)         (18 seeds)
=============================================  ================  ============
bit errors                                     0                 0
largest tap drift from the end of the          18 to 21 LSB      9.3 LSB
preamble
largest tap range from data bit 4,096 on       21 to 25 LSB      7.5 LSB
mean phase over the last 2,048 data bits       0.05 to 0.13 T    0.019 T
against data bits 4,096 to 6,143
=============================================  ================  ============

After a step of 0.5 dB alone (6 seeds), the gain made up half of the step
within 660 to 1,060 bits. From 6,144 bits after the step on, it stayed within
0.16 dB of the value that compensates the step.

A second set of runs, made once in the same way, used the amplitude events of
the testbench's own generator, which scale the signal but not the noise. It
took ramps from 0 to +1 dB and to -1 dB across the data field and +0.5 dB
steps at its middle, 6 seeds each. It gave at most 7.4 LSB of tap drift,
0.026 T of phase drift (as in the table), no bit error, and half of each step
made up within 710 to 1,070 bits. The previous design reached 15.6 LSB and
0.080 T on the ramps.

On a read of 64 sectors of 32,768 bits (the scenario of case throughput_4kib
and a second seed), the gain settled within the first sector, 6 % and 11 %
above its value at the end of the preamble, and then held within ±1 %. With
tap C - 1 adapted and the data loop running, the same read drifted by 20 % in
gain and 0.19 T in phase, and tap C - 1 by 26 LSB.

The runs above used the data error -Σ e·y. With the zero-forcing error of
section 1.3 and the leak of section 2.3, cases agc_ramp_up, agc_ramp_down and
agc_step of make test-targets move the adapted taps by at most 7 LSB and the
mean phase by at most 0.0093 T, without a bit error. In agc_step the gain
makes up 0.690 of the step within 2,048 bits and stays within 0.114 dB of the
compensating gain from 8,192 bits after the step on.
On the RTL of the zero-forcing change, the twelve BER cases of make
test-targets that found their sync mark (ber_225 to ber_255 without
ber_240b) had 8,522 bit errors in all, against 8,589 with -Σ e·y.

1.5 Phase independence of the preamble power
--------------------------------------------

The preamble error takes Σ y² over whole 2T periods, so the 1/(4T) tone
contributes the same power at every sampling phase. What remains is the third
harmonic of the 2T pattern, which folds onto 1/(4T) when it is sampled at the
bit rate. At PW50/T = 2 its amplitude is exp(-π)/3 of the fundamental, which
is about 1.4 %, so the settled gain moves by about ±1.4 % with the initial
phase. A sum of magnitudes would move by 3 dB.

This was checked once with a frontend-only simulation outside the make
targets, which cannot be repeated. It fed the frontend a 2T preamble from the
testbench's channel model at 30 dB, with 16 initial phases from 0 to 15/16 T
and two noise seeds. Started from a GAIN_INIT of 1,400 and of 2,600 alike, the
gain averaged over words 2,000 to 3,000 lay between 1,872 and 1,934, which is
±1.6 % around the mean. That run predates the (Σ y)² / P term and the 2^-t
scaling of the step. On a preamble free of DC the term takes off no more than
one P-th of the noise power, and the step size does not move the equilibrium.

1.6 Loads and blanking
----------------------

When the word in the input register has ``rise`` and ``first``, the DC
accumulator loads 0 and the gain accumulator loads AGC_CTRL.GAIN_INIT with zero
fraction bits. Later fragments of the read keep both values. Steps computed
from words that saw the old values are dropped: DC steps for 4 clocks after a
DC load and gain steps for 6 clocks after a gain load. After reset the gain
holds the GAIN_INIT reset value and the DC estimate holds 0.

1.7 Freezing and feedback
-------------------------

A step is dropped when the word it comes from has ``hold``, the word in
stage 2 or 3 on the preamble and the feedback word on data. A step is also
applied only while ``ta`` of the word in stage 3 is clear, so both loops hold
while ``ta`` is set and outside ``rg``. The equalizer feedback
(``eq_valid_i``, ``eq_err_i``, ``eq_yhat_i``, ``eq_trim_i`` and
``eq_side_i``) is registered once. The trim is delayed one more clock to
meet the half-word sums of e. A feedback word is usable when it is valid and
its sideband has ``rg`` set and ``pre`` and ``hold`` clear. The same registered feedback word feeds the
DC sum and the AGC products in the same clock. Words whose frontend side is
in the preamble never use feedback, so a preamble and the tail of the previous
fragment cannot mix.

The feedback of a word is registered here at most 34 clocks after the word
was on ``data_o``. The bound is made up as given in the following table. None
of the delays depends on P. At ω other than 1 the timing unit leaves out a
word in some clocks, but its pipeline and the equalizer run in clocks and
never stall, so only the wait in the repacker varies.

==================================================  ======
Part of the feedback path                           Clocks
==================================================  ======
timing unit, ``data_i`` to the NCO and on to the    26
output word
wait in the repacker, which holds at most 2P        2
interpolants and sends one word per clock
equalizer                                           5
feedback register                                   1
==================================================  ======

A data step is dropped for 46 clocks after a restore on a data word (section
1.8). That is the 34 clocks of the path, 4 more from the feedback register to
the gain accumulator, and a margin of 8. An assertion checks that every usable
data feedback word that is registered between such a restore and the first
feedback word with ``hold`` still finds more than 4 clocks of the hold left. In
scratch runs of asperities in the data field at P = 8 and P = 4, made once and
not repeatable, the last of those words was registered 32 or 33 clocks after
the restore at ω = 1 and with ω above 1 by 1,000 and 3,000 ppm, where the
timing unit leaves out words. It took 34 clocks with ω below 1 by 1,000 ppm,
where the repacker fills up.

1.8 TA detector
---------------

The detector judges each word in stage 3 by the word sum S = Σ d of section
1.2. The word is over the threshold when \|S\| > 8·P·TA_THRESH, which is a word
mean of the DC-corrected input above TA_THRESH ADC LSBs. Detection is active
for words with ``rg`` and ``ta_en`` set. Any other word clears ``ta`` and all
counters. The detector counts as follows.

* With ``ta`` clear, TA_ASSERT consecutive words over the threshold set ``ta``.
* With ``ta`` set, TA_RELEASE consecutive words not over the threshold clear it.
* With ``ta`` set for TA_MAX words, ``ta`` is cleared by force. If every
  word since ``ta`` rose was over the threshold, the DC accumulator is loaded
  with the raw mean of the last of those words (the estimate it was corrected
  with plus S / 8P). Otherwise the accumulator keeps its value.
* The 4 words after a DC load are not counted as over the threshold, so the
  words corrected before a forced release cannot assert ``ta`` again.

A count register of zero acts as one word, and TA_MAX of zero is 65,536 words.
The ``ta`` bit of an output word is the detector state after every earlier
word, so ``ta`` first appears on the word after the TA_ASSERT-th word over the
threshold and is last set on the TA_RELEASE-th word under it. ``ta_event_o``
is high with the first output word of each ``ta`` run.

The ``hold`` bit follows runs of words over the threshold, taken from the raw
comparison in stage 2, so a word that completes a run's count carries
``hold`` itself. The rule applies only where the detector is active. A run
starts at a word over the threshold when no run is open, or at one whose sign
differs from the open run's, and keeps that word's sign. It counts every word
over the threshold with its sign and ends on its TA_RELEASE-th consecutive
word not over the threshold. From the word on which the count reaches
TA_ASSERT to the run's last word, ``hold`` is set, and it is set on every
word with ``ta`` as well.
Because the raw comparison is used, the stale words after a DC load continue
a run although they are not counted towards ``ta``.

The sign decides which words are held on data. At PW50/T = 2 a transition
between long runs puts most of its pulse into one word, whose mean can pass
the reset TA_THRESH on maximum-run data at P = 8. The transitions alternate in
sign, so such words start new runs instead of adding to one, while the words
of an asperity keep one sign. Cases maxrun_hold_plus and maxrun_hold_minus
of ``make test-targets`` run maximum-run reads at largest signal levels of
30 and 24 LSB, where half or more of the words are over the threshold. With
a hold on every word over the threshold they slipped 80 times in each read.

Each accumulator has a mark. The mark takes the accumulator on every output
word outside a run and on the first word of each run, so through a run it
keeps the value from before the run's first word. In the clock in which
``hold`` rises, both accumulators are loaded from their marks, the DC step
still in flight is dropped, and gain steps are dropped for 6 clocks after
the load, as after a gain load. Without the dropped DC step, the step of a
preamble word of the run landed on the restored estimate and moved it by
about 1.7 LSB, which the decision-directed loop then carried into the data
field. A rise of
``ta`` inside a held run loads nothing. A DC load at a forced release also
loads the DC mark, and the read start loads both marks with the values that
the accumulators take.

The loops step on a run's words until it is held, which takes up to
(TA_ASSERT - 1)·TA_RELEASE words. The load takes those steps back from the
frontend's loops, but the LMS and the trim keep theirs. The trim moves by at
most 0.25 Y LSB per word (section 2.6), so by at most
0.25·(TA_ASSERT - 1)·TA_RELEASE Y LSB over those words, which is 3 Y LSB at
the reset values and 7 Y LSB at TA_ASSERT 8. A run that ends before its count
reaches TA_ASSERT is taken by every loop.

The data loops step on the equalizer feedback, 32 to 34 clocks after the
word left. A load on a data word takes back the data steps applied since the
run's first word, which came from the words up to 34 clocks ahead of it. The
feedback of the run's own words is still on its way, so the load also starts
a drop of every data step for the next 46 clocks, whether ``hold`` is still
set or not. Together they keep out the feedback of every word from about 34
clocks ahead of the run. The preamble steps are not dropped, because the
feedback of preamble words is never used.

A forced release in the data field used to reload the estimate from the mean
of a single data word. At TA_THRESH 8 the data itself can set ``ta``, because
the 8-sample word means of random data at the testbench's level have a spread
of about 4.4 ADC LSB and reach 13.75 LSB. In case dc_offset_b (14 LSB of DC)
four words from data bit 6,660 of the read set ``ta`` and the estimate was
restored to 13.97 LSB. TA_MAX then reloaded it from a word whose mean lay 9.62
LSB below the offset, which gave 4.35 LSB. That error set ``ta`` again 11
words later, and the next forced release loaded 20.40 LSB. The decisions then
took one sign and the timing loop lost lock, and ``make test-top`` found 87
bit errors in the checked bits of sector 1. The reload is
therefore made only after a run of words that were all over the threshold,
which is how a DC offset above TA_THRESH looks. A run set by the data usually
dips under the threshold within TA_MAX words, and the DC loops keep the
estimate they had. The cost is an offset that appears in the data field so
close to TA_THRESH that some of its words fall under it. Such an offset is not
reloaded, ``ta`` recurs on it, and the DC loops follow it only on the words
that the hold leaves them. The estimates in this paragraph were read
once from a trace of the accumulators in a scratch build of the testbench,
which cannot be repeated.

Without a restore an asperity inside the preamble cost the read. In case
ta_preamble_300 (64 bits of 60 LSB from preamble bit 160, 30 dB,
+1,000 ppm) the preamble DC loop moved the estimate of the first read from
0.13 to 5.35 ADC LSB over the four words before ``ta`` rose, against 0.16 LSB
in the same read without the asperity. ``ta`` fell 32 bits before ACQ_TRACK,
and the preamble loop brought the estimate back only to 4.67 LSB, while the
asperity at the ADC had decayed below 1.4 LSB and was gone by bit 270. With
the trained taps (tap sum 0.28) and a gain of 1,894 this is an offset of
about 9 Y LSB at the slicer, more than the decision margin of 8. The data
loop takes its error from the slicer decisions, and it held the estimate
between 3.9 and 4.9 LSB up to bit 2,000 of the read. The trim was resting
after the asperity and only pulled the estimate back once its 255 words had
passed. The phase detector took its sums from the wrong levels meanwhile,
and all 20 reads of the case slipped (127 slips). With the restore, on the
RTL before the hold, the estimate stayed at 0.13 LSB while ``ta`` was set and
was 0.77 LSB when the data loop took over. None of the 20 reads slips on the
present RTL (``make test-targets``). The
estimates and gains in this paragraph were read once from a trace of the
accumulators in a scratch build of the testbench, which cannot be repeated.

The tail of an asperity can clear ``ta`` and set it again. In case ta_twice
(60 LSB, 8 lanes) the corrected word means fell to between 13.0 and 15.6 LSB
for four words, 48 words after the rise, and then stayed above 16 LSB for
four words, so ``ta`` rose a second time. Case ta_erase_p4 (4 lanes) did the
same about 100 words after the rise, with ``ta`` clear for 17 words. The
restore had moved the DC estimate by at most 0.04 LSB at the first rise and
played no part. Both runs follow the detector's rule, and the testbench
model predicts them by running the rule at every 1/16 LSB within 2 LSB of
TA_THRESH.

An asperity shorter than TA_ASSERT words raises no ``ta`` and is not held, so
every loop takes its words. The limits of sections 1.2 and 1.3 bound what
each of them can move when it clips at the ADC. Without them a few such words moved the DC estimate from 0 to about 4 ADC LSB
and the gain from 604 to 470, the decisions then held both, and about one
data bit in four was wrong to the end of the read. The following table gives the reads with a wrong data bit more
than 256 words after the asperity, out of 12 per row. Each read had one
16,384-bit sector with a square asperity of ±34 LSB from a data bit between
600 and 2,000, TA_THRESH 16, TA_ASSERT 8 and the other registers at reset, on
the PR channel at 30 dB with an amplitude of 14 ADC LSB. The reads were run
by hand on the testbench with ``+ta_data`` and ``+ta_level``, with the
amplitude and the sign changed in the planned scenario file.

=====  =====  ===========  ==============  ===========
P      Words  Level (LSB)  Without limits  With limits
=====  =====  ===========  ==============  ===========
4      7      +34          5               0
4      7      -34          7               0
4      6      +34          1               0
4      6      -34          3               0
8      7      +34          7               0
8      7      -34          8               0
8      6      +34          0               0
8      6      -34          1               0
=====  =====  ===========  ==============  ===========

With the limits no wrong bit lay more than one word past the asperity's own
bits, and the gain fell by at most 6.0 % over the 64 words after it, against
24.5 % without them.

1.9 Latency
-----------

The frontend's clocks are summarized in the following table.

==========================================  ======
Path                                        Clocks
==========================================  ======
registered ADC word to ``data_o``           3
stage 1 register to DC accumulator          4
stage 2 register to gain accumulator        6
``eq_*_i`` sampled to DC accumulator        4
``eq_*_i`` sampled to gain accumulator      5
``data_o`` to the feedback register, bound  34
data steps dropped after a restore          46
DC loop delay, in words                     5
AGC loop delay, in words                    7
==========================================  ======

1.10 Area
---------

The frontend synthesizes to 18,164 cells in ``make synth``, 12.2 % over its
budget of 16,184 cells, the count of the first complete synthesis. It grew
by parts that were each added to remove a failure seen in simulation: the
restore of both accumulators when an asperity is held and the marks it
loads, the limits of the data-field DC and gain errors, and the run
tracking of ``hold`` (sign, count and quiet count of a run), which removed
the wrong bits after asperities whose ``ta`` rose late.

2. Equalizer
============

The equalizer (``rfl_equalizer``) filters the timing unit's words with an
N-tap FIR (N = ``Cfg.fir_taps``), slices the result to the nearest noiseless
target level and adapts the taps by LMS on one lane per word. It also removes
a DC trim from y, adapted from the word mean of e. Every output is
registered 5 clocks after its input word, and ``valid_o`` and ``side_o`` are
``valid_i`` and ``side_i`` delayed by 5 clocks.

2.1 FIR
-------

Let x be the stream of input samples, counted over valid words only, lane 0 of
a word being its earliest sample. Output lane l of the output word that comes
from input word k belongs to sample n = kP + l and is

  y[n] = sat8(floor((Σ_{i=0}^{N-1} w_i·x[n-i] + 128 - c) / 256))

with w_i the signed 2.8 taps (256 is 1.0) and c the DC trim of the word in
Q8.8 Y LSBs (section 2.6). A history register of N - 1 samples shifts by P
only when ``valid_i`` is high, so gaps do not disturb the filter. The products
are 10 x 8 bits. The rounding constant and -c are added to the product of tap
0, where they form one more row of its partial products and add no level to
the adder tree. The stages are listed below.

=======  =================================================================
Stage    Operation
=======  =================================================================
1        N products per lane from ``data_i``, the history and the taps,
         tap 0 with 128 - c added
2        adder tree, two levels (16 to 4 partial sums, unused taps zero)
3        adder tree, two levels, shift by 8 and saturate to y
4        slicer compare (section 2.2)
5        slicer select, ``y_o``, ``yhat_o`` and ``err_o`` registered
=======  =================================================================

2.2 Slicer
----------

The eight levels G0·a0 + G1·a1 + G2·a2 are four magnitudes with both signs:
\|G0 + G1 + G2\|, \|G0 + G1 - G2\|, \|G0 - G1 + G2\| and \|-G0 + G1 + G2\|. A
small pipeline sorts them and forms the sums of neighbours, so the slicer
uses a new target 5 clocks after it appears on ``cfg_i``. The slicer takes the sign of y
and the magnitude nearest to \|y\|. The tie rule is fixed:

* \|y\| exactly between two magnitudes takes the smaller one.
* y = 0 takes the positive sign.

The error is e = y - ŷ. It cannot leave the 8-bit range because ŷ is the
nearest level, and the saturation on ``err_o`` never acts.

2.3 LMS
-------

One lane is adapted per valid word, in turn 0, 1, ..., P - 1, counted over
valid words from reset. For that lane every tap other than the held taps
C - 1, C and C + 1 (C = N/2 - 1) updates as

  acc_i ← sat(acc_i - ((e·x[n-i] << 12) >>> LMS_MU) - ((acc_i - 4096·v_i) >>> 15))

where acc_i is the signed tap with 12 more fraction bits (22 bits, saturating
at the 2.8 range), w_i = floor(acc_i / 4096) and v_i is the tap's loaded
value. The step is subtracted because e is defined as y - ŷ. The last term
leaks 2^-15 of the tap's distance from its loaded value per update, and it is
formed from the accumulator of the clock before. The shift rounds towards
minus infinity, so a tap below its loaded value is pulled up by at least one
accumulator LSB per update, while one less than 8 LSB above it is not pulled. The held taps keep their loaded values. A word
adapts only when its output has ``rg`` and ``lms`` set and ``pre`` and ``hold``
clear. Its update is written 7 clocks after the word was sampled at the
input, so the first input word to see it is sampled 8 clocks after.

The trained equalizer is symmetric about C. The three held taps fix the
amplitude of the equalized response at the target's main cursor and its
symmetry about that cursor, which belong to the AGC and the timing loop. The
LMS shapes the rest of the response only, so neither loop has a partner that
can absorb its correction.

The free taps drift slowly towards a smaller response, because the LMS
descends the squared error while the gain holds y at the level scale (section
1.3), and the gain follows them upwards. The leak bounds that drift over a
long read. Its time constant of 32,768 updates is five times that of the
slowest LMS mode at the reset LMS_MU of 12 (6,100 updates, section 2.4), so
the LMS still corrects the taps for the sampling phase that the timing loop
settles to. A faster leak costs bit errors. On the RTL of the leak's
introduction, cases ber_240c, ber_245c, ber_250 and ber_255 of make
test-targets had 1,746 bit errors in all with -Σ e·y and no leak, and 1,708
with -Σ e·ŷ and no leak. A leak of 2^-10 held the taps within 4 LSB over a
read of 64 sectors but raised the four cases to 2,893, and a leak of 2^-13
gave 2,059. With 2^-15 they had 1,702. The leaks of 2^-10 and 2^-13 were
scratch builds, run once and not repeatable.

2.4 Step size
-------------

The step is μ = 2^-(LMS_MU + 8) per update, with taps counted in units of 1.0.
Seven words are filtered before an update reaches the taps, so a mode of the
input correlation matrix R with eigenvalue λ is stable only while
μλ < 2·sin(π/30) = 0.209. The excess squared error is about μ·tr(R)/2, and the
slowest mode settles in about 1/(μ·λmin) updates.

The figures below hold for the default build at PW50/T = 2 with an AGC_TARGET
of 1024. R is taken over the nine adapted taps of the equalizer trained by
the testbench's training script (noise seed 1), on random data at the trained
gain. Note that the data carries about four times the preamble power there
(E[x²] = 4,257), because the perpendicular channel passes low frequencies.
The eigenvalues are λmax = 15,001 and λmin = 173, and tr(R) is 38,304. The
following table gives the bounds for several values of LMS_MU, with the bit
errors of the scenarios of cases main_4k (six 4,096-bit sectors) and main_32k
(two 32,768-bit sectors) at 30 dB, run with ``+lms_mu``.

======  ========  ============  =============  ==============  ==============
LMS_MU  μ·λmax    μ·tr(R)/2     slowest mode   bit errors,     bit errors,
                                (words)        main_4k         main_32k
======  ========  ============  =============  ==============  ==============
8       0.229     0.29          380            223             393
9       0.114     0.15          760            0               2
10      0.057     0.073         1,500          0               0
11      0.029     0.037         3,000          0               0
12      0.014     0.018         6,100          0               0
15      0.0018    0.0023        48,000         0               0
======  ========  ============  =============  ==============  ==============

LMS_MU must be 9 or more for stability and 10 or more in closed loop. A fast
LMS still absorbs part of a phase error through the taps outside the held
ones before the MM loop corrects it. Cases main_4k_lms10 and main_32k_lms10
of make test-top run at 10. A read of 64 sectors of 32,768 bits at 10 showed
no bit error, and neither did one at the reset value of 12 (case
throughput_4kib).

2.5 Tap loads
-------------

All taps load ``cfg_i.fir_tap`` with zero fraction bits on ``reload_i`` and
when a valid word with ``rise`` and ``first`` enters. The entering word is
already filtered with the loaded taps. After reset the taps hold the reset
values of FIR_TAP. LMS updates are dropped in the clock of a load and for the
6 clocks after it, because they come from words filtered with the old taps.
``taps_o`` shows the current taps and is zero above N.

2.6 DC trim
-----------

The trim c is a signed Q8.8 value in Y LSBs (16 bits), kept in an
accumulator with 8 more fraction bits that saturates at the Q8.8 range. It is
subtracted from every lane of a word inside the FIR sum (section 2.1), so the
slicer, the SOVA, the timing loop and the AGC all see y after the trim. Each
word whose output has ``rg`` set and ``pre`` and ``hold`` clear adds a step of

  clamp(Σ e, ±4P) / (16·P)

which is the word mean of e, limited to ±4 Y LSB, times 2^-4. The gain is
fixed. The limit is meant for words without ``hold`` that clip or carry part
of an asperity, such as the words of a run before it is held (section 1.8). After a word with ``ta`` the trim rests
for 255 valid words, so the frontend recovers from the asperity on its own
error while the slicer still errs. The word that starts a read is filtered with
c = 0, and the accumulator loads 0 in the same clock. Steps from words that
were in the pipeline at that moment are dropped for 6 clocks. ``trim_o``
carries the trim of each output word, aligned with ``err_o``, for the
frontend's data DC loop.

The clocks of the trim loop are given in the following table.

=========================================  ======
Path                                       Clocks
=========================================  ======
accumulator to ``err_o``                   5
``err_o`` to the half-word sums of e       1
half-word sums to the step register        1
step register to the accumulator           1
trim loop delay, in words                  8
=========================================  ======

The trim acts on y directly, so its loop gain is 2^-4 per word whatever the
gain and the taps are. Alone, with 8 words of delay, it would be stable below
a gain of 2·sin(π/34) = 0.18, and 2^-4 leaves a phase margin of about 60
degrees.

2.7 Coupling of the trim and the frontend loop
----------------------------------------------

The frontend's data loop sums e + c/2 (section 1.2). With E the word mean of
e, D the DC at y before any correction, F the frontend's correction seen at y,
T(z) = 2^-4·z^-8 / (1 - z^-1) the trim loop and P(z) = K·2^-MU_DD·z^-33 /
(1 - z^-1) the frontend loop, the residual is

  E / D = 1 / (1 + T + P·(1 + a·T))

with a = 1/2 the share of the trim added back. The share was chosen from the
following table, which gives the largest closed-loop pole and the peak of
\|E / D\| at K·2^-MU_DD = 1/29, computed from this expression.

=======  ==================  =============  ==================================
Share a  Largest pole \|z\|  Peak \|E/D\|   Behaviour
=======  ==================  =============  ==================================
0        1                   2.32           the split of the DC between F
                                            and c is never settled
1/4      0.993               2.04
1/2      0.980               1.85
1        0.993               2.80           each loop keeps its own response
=======  ==================  =============  ==================================

With a = 1 the frontend loop sees the error it would see without the trim, and
for small errors the trim only follows the frontend's lag. When the slicer
errs, however, e is compressed while c still holds its integral, so the
frontend takes a larger error than it would alone. Cases ta_erase and
events_ta then failed, and a scratch trace of events_ta showed the frontend
DC swinging by up to 11 ADC LSB after the asperity while the gain fell by
3 dB.
With a = 0 the frontend loop no longer takes over the trim, so the trim
carries the whole drift, and the frontend output carries it into the gain and
the 8-bit saturation. For any a above 0, a constant c is drained into the
frontend's DC estimate.

The following table gives the bit errors of single 32,768-bit sectors at
30 dB with 3 LSB of DC (-3 for wander_fast_neg) and a sine baseline wander,
from make test-top, next to the same cases on the RTL before the trim. The
wander_2k count is that of the present design, with the zero-forcing gain,
the tap leak and the gear counted at the phase detector. Before those it was
435. Three data words of this read have word means of about 16.4 LSB, just
over TA_THRESH, but they start no run that reaches TA_ASSERT, so no word is
held. The wander_6lsb count is that of the present testbench, which writes
AGC_TARGET before the read, and the case is marked xfail. Its drift is twice
the one for which the datasheet states no bit error, and at that drift some
seeds pass and some fail.

================  =========  =========  ==========  ======================
Case              Wander     Period     Bit errors  Bit errors without
                  (ADC LSB)  (T)                    the trim
================  =========  =========  ==========  ======================
wander_b          3          8,192      0           0
wander_fast       3          4,096      0           213
wander_fast_neg   3          4,096      0           9
wander_3k         3          3,072      0           10,448
wander_6lsb       6          4,096      5           15,323
wander_2k         3          2,048      118         15,260
================  =========  =========  ==========  ======================

Case wander_2k is marked xfail. At a period of 2,048 T the frontend loop is
near its crossover, where its 25 degrees of phase margin leave a residual
about as large as the drift, and \|E/D\| is still 0.40 there. Scratch builds of
the other shares, run once and not repeatable, gave the following bit errors
on the same cases, together with seven asperity cases (ta, ta_erase,
events_ta and four more seeds of case ta). The row for a = 1 took the first
three only.

========  =============  ===========  ==========  ===================
Share a   Trim gain      wander_6lsb  wander_2k   Asperity cases
========  =============  ===========  ==========  ===================
0         2^-4           28           3           7 of 7 pass
1/4       2^-4           0            16          7 of 7 pass
1/2       2^-4           0            435         7 of 7 pass
1         2^-4           0            10,442      1 of 3 pass
========  =============  ===========  ==========  ===================

These rows predate the rest after an asperity. Without the rest, cases ta
and events_ta also failed on the 4-lane build, with about 1,700 bit errors
each after the asperity, where the RTL before the trim passes them. With the
rest they pass (make test-top LANES=4 TB_ONLY="ta events_ta ta_erase").

2.8 Submodules
--------------

The equalizer is built from five submodules, and ``rfl_equalizer`` only
connects them and forms the read start and the tap load from ``side_i`` and
``reload_i``. The FIR is split by output lane, so every submodule of the
default build is small enough to be laid out alone on the build machine,
which the eight-lane equalizer as one unit is not. Each is accepted by
``make pnr UNIT=<submodule>`` at its default parameters (8 lanes, 12 taps).
The submodules are listed in the following table.

===================  =========  ===========================================
Submodule            Instances  Contents
===================  =========  ===========================================
``rfl_eq_window``    1          history of N - 1 samples and the window of
                                P + N - 1 samples that the lanes and the
                                LMS read
``rfl_eq_fir_lane``  P          N products, adder tree, rounding and
                                saturation of one output lane (stages 1
                                to 3)
``rfl_eq_slicer``    1          levels from the target, stages 4 and 5, and
                                the delay of ``valid_i`` and ``side_i``
``rfl_eq_lms``       1          tap accumulators, tap loads, the taps used
                                by the lanes, and the LMS update
``rfl_eq_trim``      1          DC trim loop and ``trim_o``
===================  =========  ===========================================

The slicer forms its level sums with ``rfl_target_levels`` of ``rfl_pkg``,
the same function that the timing unit uses.

The cells of each submodule in its own layout run are given in Riffle-RDC
Synthesis and Layout, section 4.3, and the equalizer's count in ``make
synth`` in section 3 of the same note.

The split itself moved no register and changed no function. Cases main_4k and
bl_225 (of make ber-loss) gave byte-identical sector dumps and equalizer
records before and after it.

A submodule laid out alone takes the port delays of the whole block for its
ports. Several of its inputs come straight from a register of another
submodule (y of the lanes into the slicer, e into the LMS and the trim, the
taps into the lanes), so the layout timing of those paths is pessimistic by
the input delay.

2.9 Fixed-point loss of the LMS
-------------------------------

The loss table of make ber-loss splits the LMS share of the BER gap into the
aspects of the design. An LMS model runs on the equalizer input words and the
trim that each case recorded. Its first row is an ideal LMS: floating point,
the mean gradient of all eight lanes, no leak, the held taps scaled by an
adapted common gain, and a start from the least-squares taps at the first
data bit. Each further row adds one aspect of the design, and the model with
all of them reproduces the RTL's taps word for word over the data field. The
timing loop and the AGC of the recorded run do not react to the model's taps.

The word at which the updates start can differ by a word from ACQ_LMS / P
words after the read start, and a first update can leave every tap as it
was. The model therefore takes the start, among that word and the words just
before the first tap change, that fits the recorded taps best over 2,048
words. It then reproduced the RTL's taps in all 36 cases of both columns of the
table below.

The following table gives the share of each row in the crossing at BER 1e-3
(interpolated, with the 90 % interval of the bootstrap over sectors), for the
present design with one lane per word (``make ber-loss``, whose whole gap is
0.339 dB) and for a four-lane LMS that was built, measured and taken out
again. The four-lane column was measured on RTL before the 16-clock timing
loop, the detector lane mask and the asperity fixes.

===========  ==========================================  ========================  ========================
Row          Aspect added                                One lane (dB)             Four lanes (dB)
===========  ==========================================  ========================  ========================
lms_ideal    ideal LMS in place of the fitted taps       -0.000 (-0.014, +0.014)   +0.002 (-0.013, +0.017)
lms_start    loaded taps, updates from ACQ_LMS           +0.043 (+0.027, +0.063)   +0.031 (+0.015, +0.049)
lms_held     held taps at their loaded values            +0.036 (+0.016, +0.054)   +0.062 (+0.037, +0.081)
lms_lane     lanes adapted per word                      +0.075 (+0.052, +0.094)   -0.001 (-0.016, +0.013)
lms_leak     leak of 2^-15                               +0.054 (+0.038, +0.073)   +0.048 (+0.031, +0.064)
lms_acc      22-bit accumulators, taps floor(acc/4096)   -0.000 (-0.013, +0.013)   +0.003 (-0.010, +0.015)
lms          e of the 8-bit y and the slicer             -0.024 (-0.040, -0.009)   -0.041 (-0.058, -0.024)
sum                                                      +0.184                    +0.104
===========  ==========================================  ========================  ========================

One lane per word was the largest aspect. Its gradient comes from an eighth
of the samples, and its excess squared error is up to four times that of four
lanes at the same LMS_MU. With one lane the step is exact at an LMS_MU of 12,
so row lms_acc holds the accumulator's 12 fraction bits and the floor of the
used taps. Note that the model rounds the step of the floating-point error of
row lms_acc down, which adds a small bias that the design's integer step does
not have, so rows lms_acc and lms are best read together. Row lms_held also carries the
difference between the least-squares scale that the ideal rows choose and the
level scale that the zero-forcing AGC holds (section 1.3).

The four-lane LMS adapted lanes p, p + 2, p + 4 and p + 6 of every valid
word on the mean of their gradients, with one more clock in the update. It
took the whole gap of make ber-loss from 0.333 dB to 0.224 dB (90 % interval
0.183 to 0.254 dB) with the PDNP metric scale of that time, and to 0.263 dB
with the metric fixed at 20 units per nat. At P = 4, however, it gave 2 bit
errors in sector 23 of throughput_p4 (64 sectors of 32,768 bits at 30 dB),
which the one-lane LMS reads without error, and no cause was found. A bit
error at 30 dB is data corruption, so the one-lane LMS stays. The leak is
the next largest aspect. In model runs made once outside the make targets on
cases bl_240, bl_240c and bl_245, which cannot be repeated, a leak of 2^-17
took about 1.5 % off the bit errors of the four-lane LMS and no leak about
6 %, but the leak bounds the tap drift over long reads (section 2.3).

2.10 Trained taps and the sampling phase
----------------------------------------

The training fits the FIR on ADC samples taken at the bit instants (phase 0).
In a read the timing loop interpolates between samples at the medium's own
phase, and the interpolated samples need other taps, which the LMS has to
find. The mean squared error of y against the target levels, taken on the
equalizer record of 20 reads at 30 dB with LMS_MU at 15 (two 4,096-bit
sectors each, scenario of case dibit_30db), is given in the following table
against the medium's phase, counted from the nearest ADC sample.

===============  =====  ==============  ==============
Phase            Reads  Mean MSE        Range
===============  =====  ==============  ==============
below 0.1 T      5      5.28 LSB^2      5.19 to 5.39
0.1 to 0.25 T    7      5.81 LSB^2      5.43 to 6.10
0.25 to 0.5 T    8      6.94 LSB^2      6.36 to 7.52
===============  =====  ==============  ==============

On the recorded input of the three reads below (phases 0.41 to 0.70),
least-squares taps give 5.4 to 5.7 LSB^2, and the floating-point chain of
replay.py with its fitted taps gives 5.7 LSB^2 on dibit_30db. Near half a
sample the detector input is thus about 1.3 dB noisier than in that chain
until the LMS has converged, which at an LMS_MU of 15 takes longer than a
4,096-bit sector.

Case dibit_30db_b (phase 0.49, LMS_MU 15) of the test plan swaps one pair
of adjacent bits at 30 dB with LLRs of magnitude 1, and case dibit_30db_p4
(P = 4, phase 0.70, LMS_MU 12) did the same before the reset ACQ_TA was
lowered. In dibit_30db_b the RTL's y has 7.8 LSB^2 against 5.7 LSB^2 with
least-squares taps, and the floating-point PDNP detector on the RTL's y makes
the same swap, so the cause lies ahead of the detector. In dibit_30db_p4 the
RTL's y had 6.0 LSB^2 against 5.4 LSB^2. There the floating-point detector
on the RTL's y kept the pair by a margin of about 10 LSB^2 in the squared
prediction error, and the integer prediction and the rounded BRANCH_M of the
detector (Riffle-RDC SOVA Detector Microarchitecture, section 5.1) turned it
into a swap by 27 LSB^2. Case dibit_30db_b stays marked xfail. Case
dibit_30db_p4 passes since the lower ACQ_TA changed its read, but the
rounding is not fixed. Training the taps on interpolated samples, or at the
phase that the read settles to, would remove the phase dependence of the
table above.
