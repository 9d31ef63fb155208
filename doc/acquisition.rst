==================================
Riffle-RDC Timing Acquisition Note
==================================

1. Algorithm
============

Timing acquisition measures the phase and frequency of the 2T preamble once,
or twice when an asperity spoils the first window (section 8.10), applies
both to the NCO in a single clock and then closes the Mueller-Muller loop.
The floating-point model ``dv/py/acquisition.py`` runs the schedule below
clock by clock at P = 8. Every figure in this note names the make target or
the model command that produced it. The commands are run from ``dv/py``, and
``make test-acq`` is the only make target that runs the model.

1.1 Measurement
---------------

A DFT at 1/(4T) runs on the frontend output, which is the interpolator
input, from ACQ_DFT_START = 16 to ACQ_DFT_END = 256 bits after the read gate
rise. I and Q are sums of plus and minus samples, so no multiplier is needed.
The span is cut into sub-windows of 16 samples (two words), which gives 15
phases. The timing unit uses every whole sub-window of the span, up to 32.
The frontend output reaches the Farrow 20 clocks later, through a delay
line of 16 words that lies outside the timing loop. The estimate is
therefore ready when the interpolator reaches the last word of the measured
span.

Samples are taken at Ts rather than T. The reference turns by exactly a
quarter period per sample, so the sub-window phases carry a slope of
2π(1/(4ω) - 1/4) per sample, and the frequency is read from that slope.

1.2 Estimate
------------

Each sub-window phase comes from an 11-iteration vectoring CORDIC. The phases
are unwrapped, and a straight line is fitted to them over the sub-window
centres by least squares. The slope gives ω directly, and the line's value
at the centre of the span gives the phase. Two short windows are never used
for the frequency.

At the bit instants the preamble tone has a phase of -π/4 modulo π/2. The
expected phase adds the fractional phases of the target and of the FIR at
1/(4T), so the jump lands where the FIR output matches the target, plus
ZPS_TRIM. With the trained 12 taps the FIR term is 0.005 T. The phase error at
the NCO's next position is wrapped to ±T/2.

1.3 Accuracy of the estimate
----------------------------

The 2T preamble at the frontend output is a tone at 1/(4T). The Lorentzian
step response has the transfer function e^(-π·PW50·abs(f)), so the tone's
amplitude is A = (4/π)·e^(-π/2)·amp = 0.265·amp at PW50/T = 2. The noise at
the samples has the variance σ² = amp²·10^(-SNR/10), to which the 6-bit ADC
adds 1/12 LSB². With η = A²/(2σ²) per sample, the Cramér-Rao bound for the
frequency of a real tone from N samples is var(ω) = 12/(η·N³) in
(rad per sample)², and the relative error of ω is its square root divided by
π/2. A least-squares phase slope over the sub-windows comes within about
15 % of the bound in the model, and a fit of two half sums has 2/√3 times
the error of the least-squares fit. The bound at amp = 20 LSB is given in
the following table, next to the preset error measured by the model in the
runs of section 8.2.

======  =============  ==========================  ==========================  ===============
SNR     η              Bound, N = 240              Bound, N = 128              Model, N = 240
(dB)    (dB)           (ppm RMS)                   (ppm RMS)                   (ppm RMS)
======  =============  ==========================  ==========================  ===============
23.6    8.8            214                         550                         225
30.0    14.6           110                         283                         126
======  =============  ==========================  ==========================  ===============

A preset error of 900 ppm at 30 dB is eight times the RMS error of a
240-sample fit and cannot be noise there. It is, however, about three times
the RMS error of a 128-sample fit of two half sums (327 ppm). The timing unit
used to fit two half sums over the largest power of two of sub-windows, so a
240-bit span was cut to 128 samples, and the reset DFT window was bits 64 to
192. In the top-level cases rst_chan and no_desc at P = 4, the reads that
slipped had presets of -902 and -778 ppm. The same fit computed in Python
on the ADC samples of those reads agrees within 20 ppm, and a 240-sample
fit on the same samples gives -56 and -11 ppm. The error was therefore the
noise of the short fit and not a bias of the datapath. These four figures
come from a one-off debug simulation that prints the preset, and no make
target reproduces them. The unit now fits a
least-squares line through every whole sub-window of the span, and the reset
window is bits 16 to 256.

1.4 Correction
--------------

In one clock the NCO phase jumps by the error extrapolated to that clock with
the measured frequency, and the frequency integrator is preset with the
measured ω. The jump is taken in the NCO decision for word 31, the last
word of the span, so preamble bit 256 is interpolated after it at every
offset. Word 32 is not early enough at -1,000 ppm, because a backward jump
can move bit 256 into the word before.

Phase detector outputs of words decided before the jump are blanked, and so
are those of the next two words. Blanking must cover the two later words
because the 12-tap FIR still holds interpolants from before the jump.

1.5 Loop
--------

The loop is a PI filter on the per-word sum S of the Mueller-Muller outputs
(y and ŷ in FIR output LSBs). KP and KI are right shifts from the fixed
alignment given in the following table. The timing unit must use the same
alignment for the shift values of this note to apply.

=================  ====================================  ===================  ===================
Path               Step per word                         Gain at 23.6 dB      Gain at 30 dB
=================  ====================================  ===================  ===================
phase              S · 2^-(10 + KP) sample               0.021 per word       0.045 per word
                                                         at KP = 6            at KP = 6
frequency          S · 2^-(18 + KI) sample per bit       1.6e-4 per word²     3.5e-4 per word²
                                                         at KI = 8            at KI = 8
=================  ====================================  ===================  ===================

The gains use the detector slope measured with the loop open on random data
(``acquisition.py --slope --snr 23.6 --trials 10 --pd-mask 0`` and the same
at 30 dB), 1,370 per T per word at 23.6 dB and 2,970 at 30 dB. The detector
mask of section 9.8 gives 1,580 and 2,684. The slope falls with
the SNR because the slicer decisions feed the detector. The frequency gain
counts the P = 8 bits of a word. The detector output stays near zero beyond
about ±0.35 T, so a loop that is pushed that far can hang or slip.

The gains are geared down in steps rather than switched. From ACQ_GEAR bits
on, KI moves one shift toward its tracking value every 256 bits and KP one
shift every two steps. The bits are those of the word whose detector sum
the loop takes, in the model and in the timing unit alike. A single switch
halves the proportional gain while the integrator may still carry a large
preset error, and the phase error then doubles.

The acquisition gains set how fast a preset error is pulled in. A 900 ppm
error moves the phase by 0.007 T per word, and at KP 6 the proportional path
corrects only 0.021 of the phase error per word, so the phase runs through
the S-curve before the integrator at KI 7 has caught up. The maximum-run
pattern cuts the detector gain further, because only the words that hold a
run boundary carry timing information. The slips of that pattern therefore
come from preset errors of 300 to 600 ppm that drift through the data field
long after the gear steps. The loop latency of 18 words sets the upper limit
of the gains, because the detector slope at 30 dB is twice that at 23.6 dB.
At KP 4 the loop is unstable at 30 dB and slips with random data.

The settings compared at 23.6 dB are listed in the following table. Max-run
counts the slips of 30 reads at each of ±1,000 ppm with the pattern of
section 8.1, pull-in the slips of 20 reads at each sign of a 900 ppm preset
error (section 8.3), and the lock column the locked reads of 26 at each of
±1,000 ppm with random data on the check seeds. The tracking gains are KP 7
and KI 9 and the gear step is 256 bits unless the row names others.

==========================================  ===========  ===========  ===========
Acquisition gains, gear start               Max-run      Pull-in      Locked
and other changes                           slips        900 ppm      (of 52)
                                            (of 60)      (of 40)
==========================================  ===========  ===========  ===========
KP 6 KI 7, 768 (earlier setting)            7            40           42
KP 6 KI 7, 768, tracking KP 6 KI 7          6            40           37
KP 6 KI 7, 768, tracking KP 6 KI 8          7            40           38
KP 6 KI 7, 768, tracking KP 7 KI 8          7            40           39
KP 6 KI 7, 1,536                            6            40           36
KP 6 KI 6, 768                              6            35           29
KP 5 KI 7, 768                              6            37           38
KP 5 KI 6, 768 (reset setting)              1            15           27
KP 5 KI 6, 1,536, step 512                  0            12           13
KP 5 KI 6, 768, step 128                    2            18           30
KP 5 KI 6, 768, tracking KP 7 KI 8          0            15           27
KP 5 KI 6, 768, tracking KP 6 KI 8          0            15           25
KP 5 KI 6, 1,024, tracking KP 6 KI 9        0            12           23
KP 5 KI 6, 512, tracking KP 6 KI 8          4            26           32
KP 5 KI 5, 768                              5            11           12
KP 5 KI 5, 512                              2            7            20
KP 4 KI 5, 512                              1            3            4
KP 4 KI 4, 384                              0            1            3
KP 5 KI 6, 768, loop latency 2              0            3            50
KP 4 KI 5, 768, loop latency 2              0            0            14
==========================================  ===========  ===========  ===========

The rows were run with ``acquisition.py --gains KP,KI,KPT,KIT --track START
--gear-step STEP`` and ``--data maxrun --trials 30 --ppm 1000,-1000`` for
max-run, ``--trials 20 --ppm 1000 --preset-error E`` with E = ±900 for
pull-in and ``--seed 5001 --trials 26 --ppm 1000,-1000`` for lock. The last
two rows add ``--latency 2``.

No setting reaches zero slips in both columns. Higher acquisition gains
remove the max-run slips and most pull-in failures, but the phase noise they
add during acquisition breaks the ±0.10 T lock limit in more reads. KP 4
would pull in 900 ppm but is unstable at 30 dB. The rows with a loop latency
of 2 clocks show that the latency and not the detector is the limit. With
such a loop, KP 5 KI 6 slips in 3 of 40 pulls and locks 50 of 52. Holding
KP 6 and KI 7 to 1,536 bits or lowering the tracking gains changed the slips
little. In the reads that slip, the loop at KP 6 never pulls the preset
error in, and the phase drifts through the whole data field.

The reset setting is KP 5, KI 6 with the gear-down from 640 bits and the
tracking gains KP 7, KI 10. It was chosen on the RTL, first by slips and
then by the lock count (section 8.6), because the RTL slipped in random data
where the model did not. In the model it slips in 14 of the 400 maximum-run
reads of section 8.2, against 6 for the earlier setting of 768 bits and
KI 9, so it trades maximum-run slips in the model for random-data slips in
the RTL. In the RTL that
setting either slipped (while the gear counted 256 bits early) or broke the
jitter limit (once counted on the measured word). The tracking KI of 10
lowers the jitter of the data field, and KP 7 holds the reads with the
largest preset errors. At 30 dB the acquisition peaks of KP 5 at the higher
detector slope still exceed 0.10 T in some reads (section 8.7).

1.6 Settings
------------

The settings of the model are those of the register reset values. They are
listed below.

=====================  ===============  ================================================
Setting                Value            Register or model constant
=====================  ===============  ================================================
DFT span               16 to 256 bits   ACQ_DFT = 0x01000010
sub-window             16 samples       fixed in the timing unit
delay to the Farrow    20 clocks        16-word delay line, fixed in the timing unit
acquisition gains      KP 5, KI 6       LOOP_GAINS[7:0] = 0x65
tracking gains         KP 7, KI 10      LOOP_GAINS[15:8] = 0xA7
gear-down start        640 bits         ACQ_GEAR = 0x280
gear step              256 bits         fixed in the timing unit
ZPS trim               0                ZPS_TRIM = 0x00
blanking               jump plus 2      words after the jump, fixed in the timing unit
short-run jump         phase-only       section 8.9, fixed in the timing unit
loop latency           16 clocks        model constant LOOP_DELAY
loop normalization     section 9        TIM_NORM, TIM_SNR_THRESH, TIM_SNR_GAIN, TIM_SLOPE
detector lane mask     on, section 9.8  TIM_NORM[2] = 1 (PD_MASK)
=====================  ===============  ================================================

2. Model conditions
===================

The channel is the project's readback model with PW50/T = 2, the 8 16 8
target and the trained 12-tap FIR. The floating-point detector was run again
to place the operating point. It gave BER 1e-3 at 23.46 dB with 200,000 bits
per point (``floatmodel.py --snr 22.5:25:0.5``) and at 23.56 dB with
1,000,000 bits per point (``floatmodel.py --snr 23:24:0.25 --bits 1000000
--seed 2``). The model runs at 23.6 dB.

Each trial is one fragment with a 256-bit preamble, the 16-bit mark 0xA1B7
and 4,096 data bits, random unless the maximum-run pattern of section 8 is
named. The sampling phase, the lead, the data and the noise are drawn from
the trial's seed. The NCO runs at ω_nom = 1.0012 and the
medium at ω_nom(1 + ppm · 10^-6). The tables of sections 5 and 6 use
seeds 1 to 100, and ``make test-acq`` uses seeds 5001 to 5100.

The following are modelled exactly: the clock of every NCO decision, the
16-clock loop latency as a delay of 16 words, the repacking into words of P
interpolants, blanking, the gear steps by the word's bit count, the loop
normalization of section 9 and the cubic Lagrange Farrow. The frontend is
ideal (trained gain, no DC), the FIR is fixed with LMS off, and the NCO,
Farrow, FIR and loop filter are in floating point. The CORDIC and the 8-bit
frontend output are modelled only with ``--cordic N``. A run with 12
iterations, one more than the timing unit's 11, left the lock counts within
one trial.

Sections 4 and 6 and the first table of section 7 were measured with the
earlier 13-clock estimator, one gain switch at 1,024 bits and a tracking KI
of 12. They were not run again with the settings above. Sections 1 to 8
were measured with a loop latency of 18 clocks and without the loop
normalization, unless they name other conditions. The timing unit measures
16 clocks (``make unit-timing``), and its other delays agree with the
model's, so section 9 and the check ``make test-acq`` use 16.

The phase error of a bit is the time of its interpolant less the bit's true
instant. The static offset is the mean error over the data field of the
trial. A trial is locked when, with that offset removed, every bit from
preamble bit 256 to the end of the data stays within ±0.10 T and no bit is
slipped. Jitter is the RMS of the same error over the data field.

3. Timeline at P = 8
====================

The timeline below counts clocks from the first clock in which
``rd_gate_i`` is high, with the settings of section 1.6
(``acquisition.py --timeline``).

=====  =========================================================================
Clock  Event
=====  =========================================================================
0      ``rd_gate_i`` high, word 0 at ``adc_i``. The NCO runs open at ω_nom
4      word 0 at the frontend output
6      first DFT word (word 2, bit 16)
24     word 0 at the Farrow input after the delay line, first NCO decision
35     last DFT word (word 31, bit 255)
37     last sub-window sum registered
43     last sub-window phase out of the CORDIC
55     unwrap, fit, scaling and extrapolation done. Phase jump and frequency
       preset in the NCO decision for word 31. Loop closed
57     first NCO decision of a word that is not blanked (word 33)
73     first correction from an unblanked word
104    first NCO decision of a word at bit 640 (ACQ_GEAR)
120    first correction with the first gear step
=====  =========================================================================

The estimator takes 20 clocks from the last DFT word to the jump: 2 for the
DFT, 6 for the CORDIC at two iterations per clock and 12 for unwrapping, the
running sums, the least-squares scaling, extrapolation and the jump. The
scaling multiplies by constants of the sub-window count as 10-bit mantissa
products, which takes four of those clocks. The delay line adds 16 clocks to
the latency from the ADC to the AXI4-Stream port.

4. Measurement site
===================

The jump must land on word 31. The comparison below was made with the
earlier 13-clock estimator and a 13-clock delay line. Measuring at the
Farrow output puts the NCO,
the Farrow and the estimator in series, so the span ends at bit 88. Measuring
at the interpolator input without the delay line ends it at bit 152. The
table compares the three cases at 23.6 dB over 100 trials each.

=====================  ===========  ==========  ===========  ===========  ============
Site                   Span (bits)  Jump error  Preset       Locked at    Locked at
                                    RMS (T)     error RMS    +1,000 ppm   -1,000 ppm
=====================  ===========  ==========  ===========  ===========  ============
Farrow output          16 to 88     0.26        1,620 ppm    18           17
input, no delay        16 to 152    0.096       540 ppm      57           57
input, 13-clock delay  16 to 256    0.030       210 ppm      92           97
=====================  ===========  ==========  ===========  ===========  ============

The rows were measured with ``acquisition.py --site farrow --delay 0 --dft
16,88 --ppm 1000,-1000``, ``acquisition.py --delay 0 --dft 16,152 --ppm
1000,-1000`` and ``acquisition.py``.

5. Lock statistics
==================

The table gives the lock statistics at the chosen settings and 23.6 dB
(``acquisition.py``). The peak is the largest error from bit 256 on with the
static offset removed.

==========  ========  ===========  ===========  ============  ===========  ============
Offset      Locked    Peak median  Peak max     Jitter mean   Jump error   Preset error
                      (T)          (T)          (T)           RMS (T)      RMS
==========  ========  ===========  ===========  ============  ===========  ============
+1,000 ppm  62/100    0.087        0.18         0.027         0.029        224 ppm
0 ppm       65/100    0.088        0.16         0.027         0.029        193 ppm
-1,000 ppm  64/100    0.091        0.16         0.027         0.031        201 ppm
==========  ========  ===========  ===========  ============  ===========  ============

No trial slipped. The jitter mean includes the trials that did not lock.
The median peak is close to the lock limit because of the phase noise of
the acquisition gains, and no unlocked trial peaks above 0.20 T.

6. Residual phase error against SNR
===================================

The table gives the RMS phase error over the data field of the locked trials
at ω_nom = 1 and no offset, 50 trials per point
(``acquisition.py --jitter-snr 20,22,23.6,26,30 --trials 50``).

======  ========  ==========  ==========  ==========
SNR     Locked    RMS (T)     90th        Largest
(dB)                          percentile  trial
======  ========  ==========  ==========  ==========
20.0    10/50     0.027       0.034       0.035
22.0    31/50     0.021       0.028       0.036
23.6    48/50     0.019       0.025       0.031
26.0    50/50     0.016       0.020       0.028
30.0    50/50     0.011       0.013       0.017
======  ========  ==========  ==========  ==========

7. Assessment
=============

The lock target is not met at 23.6 dB. Against the 99 of 100 trials
required, the model with the settings of section 9 locks 73 at
+1,000 ppm and 80 at -1,000 ppm on the check seeds (``make test-acq``).
Before the loop normalization and with a loop latency of 18 clocks the
counts were 57 and 53.
The acquisition gains of KP 6 and KI 7 locked 76 and 82 but slipped far
more often (section 8).
With the earlier settings (tracking KI 12, one gain switch) the counts were
92 and 97 on seeds 1 to 100 and 93 and 91 on the check seeds, at the cost of
far more slips (section 8). The jitter target is met by the locked trials
with 2.25 % and 2.33 % of T against 3 % (``make test-acq``).

The limit is the frequency measured on 240 preamble samples. Its error is
about 225 ppm RMS at this SNR whatever the true offset (section 1.3), which
is why 0 ppm fails too. The first correction from the loop lands 160 bits
after the jump, counting the blanked words,
and until then the phase drifts with the frequency error. A trial with a
frequency error near 450 ppm passes 0.10 T before the loop has pulled it in.
Failing trials either stay near 0.1 to 0.2 T while the slow tracking
integrator removes the residual frequency or slip in the data field.

The following runs show what closes the target. Each ran 100 trials at
+1,000 and at -1,000 ppm with the earlier settings.

=====================================  ===========  ===========  ==============
Change                                 +1,000 ppm   -1,000 ppm   Jitter mean
=====================================  ===========  ===========  ==============
none (23.6 dB, 256-bit preamble)       92/100       97/100       0.027, 0.020 T
SNR 26 dB                              100/100      100/100      0.015 T
SNR 28 dB                              100/100      100/100      0.013 T
512-bit preamble, DFT 16 to 512,       100/100      100/100      0.017 T
ACQ_GEAR 1,280, lock from bit 512
=====================================  ===========  ===========  ==============

The runs were ``acquisition.py --snr 26 --ppm 1000,-1000``, the same with
``--snr 28``, and ``acquisition.py --preamble 512 --dft 16,512 --track 1280
--ppm 1000,-1000``. The target is therefore met at 26 dB, 2.4 dB above the
operating point, or with a 512-bit preamble at 23.6 dB. SNRs between 23.6 and
26 dB were not run.

Two changes were tried at 23.6 dB. The first concerns the extrapolation of
the jump. The phase of the fitted line is most precise at the span's centre,
and the jump is taken d = 112 samples later, at the last word of the span.
The first correction of the loop arrives T = 160 bits after the jump. Until
then the phase error is c + s·(d + t), with c the error of the centre phase
(0.015 T RMS) and s the slope error (214 ppm RMS), so the slope term reaches
0.058 T RMS at the first correction. The least-squares line is the
minimum-variance estimate of the phase at any point, and evaluating it at
another point only adds a known offset that does not depend on s, so the
extrapolation cannot be improved. The timing unit extrapolates over
8K + 1 - P samples from the centre, and its unit testbench finds the phase
after the jump within 0.003 T without noise at ±1,000 ppm, so it has no
error of its own.

The second shortens the delay to the first correction. A preamble phase
detector on the interpolator output would skip the 5 clocks of the
equalizer and 3 of the detector, but the jump lands on word 31 of the
256-bit preamble, so no preamble is left for such a detector to act on.
As an upper bound for any shorter path, the model was run with a loop
latency of 10 clocks and no blanking after the jump (``acquisition.py --seed
5001 --trials 100 --ppm 1000,-1000 --latency 10 --blank 0``). It locked
89 and 90 of 100. Even that path misses 99, so no detector change was
carried into the RTL, and ``make test-acq`` stays an expected failure.

8. Slips
========

8.1 Maximum run
---------------

The format carries no run-length code of its own. This note assumes that
the data field never holds more than 16 equal bits in a row, which the
encoder ahead of the channel must ensure. The maximum-run pattern fills the
4,096-bit data field with alternating runs of 16 ones and 16 zeros
(``acquisition.py --data maxrun``). A run gives the detector no timing
information, so this pattern leaves the loop with the lowest detector gain
that the format allows.

8.2 Slips at ±1,000 ppm
-----------------------

A read slips when any interpolant from preamble bit 256 to the end of the
data field lands on another bit than the one it belongs to. The table gives
the reads that slipped out of 200 per offset with the maximum-run pattern
and the settings of section 1.6 (``acquisition.py --snr 23.6 --trials 200
--ppm 1000,-1000 --data maxrun`` and the same at 30 dB).

======  ==========  =============  =============  =================
SNR     Offset      Slipped        Locked         Preset error RMS
(dB)    (ppm)       (of 200)       (of 200)       (ppm)
======  ==========  =============  =============  =================
23.6    +1,000      9              160            236
23.6    -1,000      5              172            213
30.0    +1,000      0              191            137
30.0    -1,000      0              196            115
======  ==========  =============  =============  =================

The requirement of no slip is met at 30 dB and missed at the operating
point by 14 reads of 400. Every slipped read is listed by
``acquisition.py --list-slips``. They slip between bits 1,428 and 4,190
after preset errors of -662 to +480 ppm, 12 of the 14 below the true ω. The
earlier setting (768 bits, tracking KI 9) slipped 3 and 3 reads. A run of 16
bits carries no timing information, and at 23.6 dB the detector slope is
already half of that at 30 dB, so a residual frequency error from the preset
drifts the phase through the runs until it passes the peak of the S-curve.
The acquisition gains of KP 6 and KI 7 slipped 30 and 15 reads of 200 at
23.6 dB, and the settings before them (KP 6, KI 8 to KP 7, KI 12 in one
switch at 1,024 bits) slipped 58 and 45.

8.3 Pull-in
-----------

The loop must pull in, without a slip, a preset error of four times the RMS
error of the estimate at the operating point, that is about 900 ppm. The
table gives the slips out of 40 reads at +1,000 ppm, 20 at each sign, when
the preset is forced off the true ω by the given error (``acquisition.py
--snr 23.6 --trials 20 --ppm 1000 --preset-error E`` with E of either sign,
and the same at 30 dB), with random data and the settings of section 1.6.

======  ===========  ===========  ===========  ===========  ===========
SNR     ±250 ppm     ±500 ppm     ±750 ppm     ±900 ppm     ±1,000 ppm
(dB)
======  ===========  ===========  ===========  ===========  ===========
23.6    0/40         0/40         3/40         15/40        24/40
30.0    0/40         0/40         0/40         0/40         0/40
======  ===========  ===========  ===========  ===========  ===========

The requirement is met at 30 dB, where four times the RMS error is about
500 ppm, and missed at the operating point, where the loop pulls in 500 ppm
without a slip but not 900 ppm. The acquisition gains of KP 6 and KI 7
slipped 2, 39 and 40 reads of 40 at 500, 750 and 1,000 ppm. The first
correction arrives 160 bits after the jump, and a 900 ppm error has then
moved the phase by 0.14 T. Section 1.5 shows that higher gains would pull in
900 ppm but make the loop unstable at 30 dB with its latency of 18 words.
A loop that pulls in 900 ppm at the operating point therefore needs a
shorter path to its first correction or a detector gain that does not
double from 23.6 to 30 dB.

The RTL unit testbench (``make unit-timing``) forces the frequency preset
±750 ppm off the true ω without noise, at P = 8 and P = 4, and requires the
phase error to stay within 0.06 T from 400 clocks after the jump. At P = 4
the hold misses that tolerance at the reset registers, and also with the
detector lane mask of section 9.8 and the normalization factors off, so both
checks are expected failures. The figures are given in section 6 of
the Riffle-RDC Timing Recovery Unit note.

8.4 Loop latency
----------------

The table below gives the reads that locked and slipped out of 400 (200 at
each of ±1,000 ppm, seeds 1 to 200) at 23.6 dB for model loop latencies from
18 words, the model's figure for the RTL of that time, down to 8 words
(``acquisition.py --latency L --trials 200 --ppm 1000,-1000``, with
``--data maxrun`` for the maximum-run columns). The other settings are those
of section 1.6.

=========  ===============  ===============  ===============  ===============
Latency    Max-run          Max-run          Random data      Random data
(words)    locked           slipped          locked           slipped
=========  ===============  ===============  ===============  ===============
18         272              6                202              0
16         302              9                not run          not run
14         319              4                not run          not run
12         327              3                284              0
10         337              5                302              0
8          355              3                329              0
=========  ===============  ===============  ===============  ===============

A shorter loop raises the lock count, because the drift of the preset error
is caught earlier and the acquisition gains ring less, but no latency that a
Farrow, a 12-tap FIR and a detector can reach at the stated clock brings it
to 99 of 100. The maximum-run slips do not fall with the latency. In the
reads that slip, the integrator still holds 150 to 200 ppm of the preset
error when the gains step down, and the proportional path at KP 7 cannot
hold that drift on the low detector gain of the runs. Every slipped read had
a preset error of 400 to 660 ppm below the true ω. A loop path shorter than
the present one is therefore not carried into the RTL.

The RTL used to slip on random data too, which the model does not. Section
8.5 gives the cause.

8.5 Detector decisions in the RTL
---------------------------------

The RTL's timing loop takes its detector input from the equalizer, whose y
is an integer and whose slicer gives a y exactly midway between two level
magnitudes the smaller one. With the reset target (8, 16, 8) the levels are
multiples of 16, so every y of ±8 and ±24 is such a tie, about 4 % of the
samples at 23 dB. The frontend's data-mode gain loop, as it was then, also
settled at the minimum squared slicer error, which left y at 0.96 of the
level scale at this SNR (the factor 384 / (384 + 16) of a 4 LSB RMS slicer
error). The loop now forces e·ŷ to zero and holds y at the level scale. The
model slices an unquantized y at the trained gain and has neither effect.
Both push decisions toward the smaller level and flatten the S-curve. The
table gives the mean word sum of the detector at a fixed phase error, on the
waveform of case ber_230 (20,000 data bits, trained taps, loop open). The
columns are the model's slicer, the RTL rule (y rounded, ties to the smaller
magnitude) and the same with a tie taking y as its decision, first at the
trained gain and then with y at 0.96.

=========  =========  =========  =========  =========  =========  =========
Phase      Model      Ties to    Ties to    Model,     Ties to    Ties to
error (T)             smaller    midpoint   y × 0.96   smaller,   midpoint,
                                                       y × 0.96   y × 0.96
=========  =========  =========  =========  =========  =========  =========
-0.30      68         49         70         66         37         65
-0.15      140        111        139        120        87         119
+0.15      -129       -102       -128       -108       -69        -104
+0.30      -60        -34        -57        -44        -16        -46
=========  =========  =========  =========  =========  =========  =========

With both effects the detector kept about half of the model's restoring
force at 0.15 T and a quarter to a half at 0.3 T. Its noise stays the
same, so the loop pulls in a preset error much more slowly than the model, and a preset
error of a few hundred ppm walks the phase past the S-curve peak. In case
ber_230 (ω = 1, 23.0 dB) the preset was 287 ppm off in both the RTL and the
model. The model pulled it in by bit 512. The RTL integrator still held
about 100 ppm at bit 2,800, and the phase drifted from 0.11 T at bit 768 to
0.46 T at bit 3,840 and slipped at bit 4,297. A float detector computed on
the RTL's own interpolation instants, with the RTL's decisions put in place
of its own, gave the RTL's word sums, and with its own decisions gave the
model's. The decisions were therefore the difference, and neither the
interpolants, the FIR output nor the detector arithmetic. The phase, the
word sums, the gain and the DC were read from a trace added to a scratch copy
of the testbench, and the table above from a scratch script. No make target
repeats them.

The detector now gives a tie y itself as its decision (section 3.5 of the
Timing Recovery Unit note). The same scratch script, which no make target
repeats either, put both effects into the model and replayed the two lock
reads that slipped. With ties to the smaller magnitude and y at 0.96, read
19 of lock_plus slipped. With the tie rule it
did not, and read 68 of lock_minus slipped with either rule, and also with
y at 0.96 alone. The gain loop's share is not removed by the tie rule and
belongs to the frontend.

The target cases were run before and after the change with their lines
of ``make test-targets``. The results are listed below.

============  =====================  =====================  ======================
Case          Before                 After                  Float model on the
                                                            same waveform
============  =====================  =====================  ======================
lock_plus     70 locked, read 19     74 locked, read 19     read 19 does not slip
              slips at bit 1,656     slips at bit 2,889
lock_minus    67 locked, read 68     75 locked, read 68     read 68 does not slip
              slips at bit 1,169     slips at bit 4,227
jitter_minus  1 read slips,          no slip,               not run
              0.0334 T over 29       0.0306 T over 30
jitter_zero   0.0303 T over 30       0.0288 T over 30       not run
              (earlier run)
ber_230       slips at bit 4,297,    no slip,               no slip,
              161,082 bit errors     1,623 bit errors       1,027 bit errors
============  =====================  =====================  ======================

The two reads that still slipped had preset errors of -575 and -562 ppm,
near three times the RMS error of the estimate. The RTL stepped its gains
down on the bit count of the word at its input register, which is 32 words
(256 bits) ahead of the word whose detector sum the loop filter takes,
whereas the model steps on the measured word. Section 8.6 gives the RTL
after that was changed.

8.6 Gear start and tracking gains in the RTL
--------------------------------------------

The timing unit now counts the gear on the words whose detector sums the
loop takes, as the model does (section 3.6 of the Timing Recovery Unit
note). The frontend's data-mode gain loop now holds y at the level scale,
which raises the detector gain. The reset gear start and gains were chosen
again on the RTL, slips first and the lock count second, with the aim of
keeping every target case that passed. The table gives the slipped reads and the jitter
of the target cases at 23.6 dB for each setting tried. The acquisition gains
are KP 5 and KI 6 in every row, and the rows marked 0.96 ran with y at 0.96
of the level scale, before the frontend change.

========  ========  ======  ===========  ===========  ===========  =======================
ACQ_GEAR  Tracking  y       lock_plus    lock_minus   slip_*_236   Jitter zero, plus,
(bits)    KP, KI    scale   locked       locked       slipped      minus (T)
                            (slipped)    (slipped)    reads
========  ========  ======  ===========  ===========  ===========  =======================
512       7, 9      0.96    79 (1)       75 (1)       2, 0         0.0284, 0.0252, 0.0307
640       7, 9      0.96    70 (0)       62 (0)       0, 0         0.0299, 0.0258, 0.0333
768       7, 9      0.96    63 (0)       53 (0)       0, 0         0.0312, 0.0272, 0.0346
768       7, 9      1       65 (0)       54 (0)       0, 0         0.0316, 0.0277, 0.0343
640       7, 9      1       68 (0)       60 (0)       0, 0         0.0307, 0.0262, 0.0325
640       7, 8      1       69 (0)       57 (0)       1, 0         0.0341, not run, 0.0368
640       8, 9      1       not run      not run      not run      0.0306, not run, 0.0338
640       8, 10     1       66 (0)       66 (1)       1, 0         0.0278, 0.0236, 0.0298
768       7, 10     1       64 (0)       51 (0)       0, 0         0.0307, 0.0265, 0.0333
640       7, 10     1       68 (0)       62 (0)       0, 0         0.0291, 0.0251, 0.0307
576       7, 10     1       69 (0)       68 (0)       1, 0         0.0276, 0.0239, 0.0289
608       7, 10     1       68 (0)       66 (0)       1, 0         0.0283, 0.0245, 0.0294
========  ========  ======  ===========  ===========  ===========  =======================

The row of 640 bits with KP 7 and KI 10 is the reset setting, measured with
``make test-targets`` after the equalizer's adapted taps were made to leak
toward their loaded values and before the loop normalization of section 9.
The other rows, run before the tap leak, ran the same case lines on builds
whose reset values were changed. In the rows with a tracking KP or KI of 8,
LOOP_GAINS was written through the testbench option ``+loop_gains``
instead. ACQ_GEAR of 512 bits counted at the detector is close to
the earlier reset of 768 bits counted at the input, and it slipped reads 19
and 68 of the lock cases and reads 25 and 29 of slip_plus_236.

A later gear start removes those slips but raises the jitter, because the
acquisition gains run further into the data field, and the frontend change
raises it again. The jitter of the data field follows the tracking KI more
than any other setting. At 640 bits, KI 8, 9 and 10 gave 0.0341, 0.0307 and
0.0288 T in jitter_zero. KP 8 in tracking slipped read 68 of lock_minus,
whose residual frequency error needs KP 7 to be held, and KI 8 slipped read
25 of slip_plus_236. Gear steps of 128 bits instead of 256 raised the
jitter of jitter_zero to 0.0323 T at 640 bits and 0.0334 T at 768 bits.

With KP 7 and KI 10, a start at 640 bits slips in none of the four cases and
keeps the jitter of jitter_zero and jitter_plus within the limit, so it is
the reset setting. Its margins are small. With LOOP_GAINS written through
``+loop_gains``, which starts the reads a few clocks later on the same
waveforms, read 0 of maxrun_minus at 30 dB peaked at 0.1029 T at bit 801 and
missed its lock check, whereas with the reset value it peaked at 0.0605 T.
At P = 4 the unit testbench's pull-in of a preset forced 750 ppm off held
within 0.0588 T against its bound of 0.06 T on the RTL of these runs, before
the loop normalization and the lane mask (section 8.3 gives the present
check). Starts at 576 and 608 bits slipped read 29 of slip_plus_236 (at bit
3,301 after a preset error of -315 ppm at 608 bits, read from a probe of the
frequency preset added to a scratch build, which no make target repeats),
and 608 and 624 bits broke the unit pull-in bound at P = 4 (0.0636 and
0.0620 T). A start at 768 bits with KP 7 and KI 10 slips in none of the four
cases but misses the jitter limit in jitter_zero.

Before the tap leak, the start at 640 bits gave 2 bit errors in sector 23
of throughput_p4 (64 sectors of 32,768 bits at P = 4 and 30 dB), with
tracking KI 9 as well as 10, and none with a start at 768 bits. With the
leak the case has no bit error. The cause of the two errors was not found.

8.7 Detector slope at the two ends
----------------------------------

The detector slope at 30 dB is twice that at 23.6 dB (section 1.5), so a
set of shifts that pulls in fast enough at the operating point overshoots
at 30 dB. With the reset setting, slip_plus and slip_minus lock 38 and 36
reads of 40 at 30 dB, and no read slips. Scaling the shifts by a detector
slope measured in each read, or giving the detector better decisions than the
symbol slicer of the equalizer, would let the acquisition gains rise at the
operating point without the overshoot at 30 dB. The scaling that was built
is described in section 9.

8.8 Asperity in the preamble
----------------------------

An asperity in the preamble corrupts the phases of the sub-windows it
touches. The frontend flags it with ``ta`` only after TA_ASSERT words over
its threshold. Words over the threshold also form runs of one sign, and
``hold`` is set from the word that brings a run to TA_ASSERT words to the
run's last word, and on every word with ``ta``. A run ends on the
TA_RELEASE-th word in a row under the threshold, which still belongs to it,
or before a word over the threshold of the other sign, which starts the next
run. The model sets ``ta`` and ``hold`` on the words that the frontend
detector would flag from the word means of the readback (threshold 16 LSB,
TA_ASSERT and TA_RELEASE of 4 words, no DC correction), with the asperity of
the channel model added where a read has one. The loop takes no word with
``hold``. A sub-window is dirty when ``hold`` is set on one of its words or
on one of the four words after it (section 8.10). The line is then fitted
through every clean sub-window, each clean phase unwrapped from the clean
one before it, and extrapolated to the jump. The longest run of clean
sub-windows only decides whether there is a fit. Below the shortest run the
preset is left out, as it is for every asperity in the window without the
fit, and the jump is taken as given in section 8.9. Reads without a dirty
sub-window are fitted over the whole window as before, and the random-data
lock run (``acquisition.py`` with its defaults) gives the same figures as
before the change. ``--ta-fit run`` restores the fit over the longest clean
run alone.

The following table compares the fits with the behaviour before them and
with the same reads without an asperity. Every read has a 64-bit asperity
of 60 LSB from preamble bit 160 and the reset DFT window of bits 16 to 256,
which leaves sub-windows 9 to 12 dirty, a clean run of 9 ahead of them and
two clean sub-windows after them. The runs were ``acquisition.py --trials
200 --ppm 1000,-1000 --snr 30 --ta-preamble 160,64,60`` and the same at
23.6 dB, with ``--ta-min-run 0`` for the behaviour before the fit, ``--ta-fit
run`` for the clean-run fit and without ``--ta-preamble`` for the reads
without an asperity. The figures give the locked and slipped reads of 200
and the RMS preset error of the two fits. The clean-set column was run with
the 16-clock loop and the loop normalization of section 9, with the mask
off, and the other columns under the conditions of section 2. Section 3.8 of
the Riffle-RDC Timing Recovery Unit note gives the clean-run fit under the
same conditions as the clean-set column.

======  ======  ===============  ===============  ===============  ===============  ==========
SNR     Offset  No fit           Clean-run fit    Clean-set fit    No asperity      Preset RMS
(dB)    (ppm)   locked, slipped  locked, slipped  locked, slipped  locked, slipped  (ppm)
======  ======  ===============  ===============  ===============  ===============  ==========
30.0    +1,000  0, 126           83, 0            143, 0           137, 0           251, 175
30.0    -1,000  0, 140           93, 0            157, 0           145, 0           242, 152
23.6    +1,000  0, 179           65, 17           106, 2           104, 0           459, 292
23.6    -1,000  0, 188           72, 21           111, 0           120, 0           447, 261
======  ======  ===============  ===============  ===============  ===============  ==========

Without an asperity the preset error is 136, 117, 234 and 208 ppm. A run of
9 sub-windows measures the slope about (15/9)^1.5 = 2.2 times less
precisely than the whole window, and its jump error is 0.080 T RMS at
23.6 dB against 0.032 T. The clean-run fit removes every slip at 30 dB, and
at 23.6 dB 38 of 400 reads still slip, all after the jump, as the larger
preset error drifts the phase through the preamble and the data field. The
two clean sub-windows after the asperity lengthen the line to the whole
window, so the clean-set fit lowers the preset error by more than a third
and leaves 2 of 400 reads slipped at 23.6 dB.

The frontend detector watches words from ACQ_TA bits after the gate rise.
At the former reset of 128 bits an asperity at bit 16 or 64 was never
flagged, its corrupted phases entered a fit over the whole window, and 148
and 145 (bit 16) and 12 and 33 (bit 64) of 200 reads slipped at 23.6 dB
with the detector lane mask on. The reset ACQ_TA is therefore 16 bits. The
preamble's 2T tone has no mean over a word at P = 8 or P = 4, so a
word mean over TA_THRESH this early is an asperity or a DC offset of the
same size. The following table gives the clean-set fit with the asperity at
other places in the preamble at the reset ACQ_TA and with the lane mask, as
reads slipped of 200 at +1,000 and -1,000 ppm and the RMS preset error at
23.6 dB, from the same runs with ``--ta-preamble B,64,60``.

======  ==============  ==============  ==================
Bit     Slipped         Slipped         Preset RMS at
        at 30 dB        at 23.6 dB      23.6 dB (ppm)
======  ==============  ==============  ==================
16      0, 0            0, 0            375, 335
64      0, 0            0, 0            251, 232
120     0, 0            0, 0            249, 224
160     0, 0            0, 0            292, 261
200     0, 0            0, 0            371, 348
======  ==============  ==============  ==================

A transition between the runs of the maximum-run pattern puts a word mean of
18 to 20 LSB into one word on the PW50/T = 2 channel, so a rule that held
every word over the threshold covered most data words of those reads. The
runs of one sign rarely reach TA_ASSERT, because such words alternate in
sign. The following table gives the maximum-run reads with ``hold`` in the
loop and with ``ta`` alone, 40 reads at each of ±1,000 ppm around ω_nom
1.0012 (``acquisition.py --data maxrun --trials 40 --ppm 1000,-1000 --snr S
--hold H``, with ``--lanes 4 --ta-assert 8`` at P = 4). Each cell gives the
locked and slipped reads at +1,000 and -1,000 ppm.

===  ======  =====================  =====================
P    SNR     ``hold`` in the loop   ``ta`` alone
     (dB)
===  ======  =====================  =====================
8    23.6    24, 0 and 16, 0        24, 0 and 16, 0
8    30.0    38, 0 and 40, 0        38, 0 and 40, 0
4    23.6    27, 0 and 23, 0        27, 0 and 23, 0
4    30.0    40, 0 and 40, 0        40, 0 and 40, 0
===  ======  =====================  =====================

No read slips either way, and the other figures of the two runs agree but
for the settling of the reads at P = 8, 23.6 dB and -1,000 ppm (median 704
bits with ``hold`` against 680), where a few data words are held.

An asperity over the end of the window, from which the jump is extrapolated
over four sub-windows, has the largest preset error but no longer slips.
Marking the 8 words after ``ta`` falls as dirty too (``--ta-settle 8``)
changed no figure over 20 reads at each offset at 30 dB, because the fitted
run lies ahead of the asperity, so those words are not marked.

The shortest run was chosen from the estimate alone. A long asperity
(1,024 bits of 60 LSB) from bit 16 + 16R leaves a single clean run of R
sub-windows at the start of the window, the worst place, because the jump
is extrapolated over the rest of it. The next table gives the jump and
preset errors at 23.6 dB over 40 reads at each of ±1,000 ppm
(``acquisition.py --trials 40 --ppm 1000,-1000 --snr 23.6 --ta-preamble
48,1024,60 --ta-min-run 2`` for R = 2, and so on). Those reads slip anyway,
because the asperity covers the rest of the preamble.

====  ==================  =================
R     Jump RMS (T)        Preset RMS (ppm)
====  ==================  =================
2     0.285, 0.296        5,137, 5,790
3     0.282, 0.273        2,692, 2,897
4     0.252, 0.286        1,907, 1,848
6     0.159, 0.153        835, 799
8     0.103, 0.098        568, 545
====  ==================  =================

Up to 4 sub-windows the jump is no better than a random phase (0.29 T RMS)
and the preset error exceeds the 1,000 ppm it replaces. From 6 sub-windows
both are better than no preset, so the shortest run is 6.

Before the frontend restored its DC and gain after an asperity, the reads of
the top-level cases ta_preamble_300 and ta_preamble_236 of ``make
test-targets`` slipped whatever the fit (20 of 20 at 30 dB), also with a
512-bit preamble and the DFT span moved past the asperity
(``+acq_dft=02000120``). With the restore, the clean-set fit and the
detector lane mask of section 9.8, neither case slips a read (section 3.8 of
the Riffle-RDC Timing Recovery Unit note).

8.9 Short clean runs
--------------------

A window with a dirty sub-window and no clean run of 6 is measured again in
a second window where the preamble leaves room for one before SYNC_WIN_START
(section 8.10). Otherwise it gets no preset, and the loop closes at ω_nom.
With a clean run of 2 to 5 the jump is phase-only.
The phase of the last clean sub-window is carried to the jump at ω_nom, and
the gear starts at step 1 (KP 5, KI 7 at reset) instead of the acquisition
shifts. With no clean run of 2 the jump is zero and every word takes the
tracking shifts (KP_TRK, KI_TRK). The model selects the jump with
``--zero-jump`` (``last`` by default) and the gear start with
``--short-step`` (1) and ``--zero-step`` (30, which reaches any tracking
shift).

A zero jump closes the loop from an arbitrary phase. The 2T preamble then
gives word sums about twice those of random data, the SNR factor is 0
because the asperity fills the window, and KP 5 overshoots through the
16-clock latency. With the acquisition shifts the integrator swings to about
1,000 ppm within 20 words and in most reads settles at a false frequency
that the gear steps keep. The tracking shifts avoid that at 0 ppm, a read
that closes where the detector has no slope is moved off that phase
(section 8.11), and without a preset the proportional path at KP 7 cannot
hold a drift of 1,000 ppm inside the S-curve. The phase-only jump
starts every read near the bit instant, so the acquisition gear can pull
the frequency. The last clean phase lies nearest the jump, so a frequency
offset moves it least.

The following table compares the jumps and gears, with the look-ahead of
four words that the dirty marks then used, on a 520-bit preamble,
8,192 data bits and two square asperities of 30 LSB and 48 bits at preamble
bits 70 and 170 on the partial-response channel of the target. This leaves
clean runs of 3, 2 and 2 sub-windows in the reset window, the last two at
its end. The runs were ``acquisition.py --pr-channel --preamble 520
--data-bits 8192 --ta-preamble 70,48,30,square --ta-preamble
170,48,30,square --lanes P --snr S`` with ω_nom 1.0012, 48 reads at 0 ppm
and 24 at each offset, with ``ta`` in place of ``hold`` and without the
hang-up move of section 8.11. Each cell gives the slipped reads, then the median
and the largest bit from the preamble start after which the phase error
stays within ±0.10 T (8,728 is the end of the data field).

===  ======  ========  ====================  ====================  ====================  ====================  ====================
P    SNR     Offset    Zero jump             Zero jump             Last phase            Last phase            Last phase
     (dB)    (ppm)     acquisition           tracking              acquisition           tracking              step 1
===  ======  ========  ====================  ====================  ====================  ====================  ====================
8    30.0    0         31 / 8,728 / 8,728    0 / 520 / 4,035       0 / 791 / 1,358       0 / 520 / 520         0 / 651 / 1,366
8    30.0    +500      19 / 8,728 / 8,728    4 / 1,881 / 2,731     1 / 1,122 / 8,728     0 / 1,234 / 1,605     0 / 999 / 1,468
8    30.0    -500      13 / 8,728 / 8,728    2 / 1,526 / 4,101     3 / 1,479 / 3,677     0 / 603 / 1,487       0 / 1,103 / 1,327
8    30.0    +1,000    15 / 8,728 / 8,728    24 / 8,728 / 8,728    2 / 1,262 / 8,728     24 / 8,728 / 8,728    1 / 1,246 / 8,728
8    30.0    -1,000    11 / 1,715 / 8,728    24 / 8,728 / 8,728    5 / 1,196 / 8,728     24 / 8,728 / 8,728    3 / 1,276 / 8,728
8    23.6    0         23 / 1,890 / 8,728    1 / 531 / 3,180       0 / 938 / 1,262       0 / 520 / 520         0 / 918 / 1,342
8    23.6    +500      18 / 8,728 / 8,728    4 / 2,205 / 6,062     0 / 1,107 / 1,470     0 / 1,410 / 1,877     0 / 995 / 1,286
8    23.6    -500      11 / 1,423 / 8,728    1 / 1,722 / 4,317     0 / 1,203 / 1,703     0 / 1,287 / 1,591     0 / 1,067 / 1,319
8    23.6    +1,000    13 / 8,728 / 8,728    24 / 8,728 / 8,728    1 / 1,194 / 8,701     24 / 8,728 / 8,728    2 / 1,226 / 8,716
8    23.6    -1,000    11 / 1,311 / 8,728    24 / 8,728 / 8,728    4 / 1,208 / 8,728     24 / 8,728 / 8,728    4 / 1,252 / 8,728
4    30.0    0         5 / 671 / 8,728       0 / 520 / 1,298       0 / 520 / 520         0 / 520 / 520         0 / 520 / 520
4    30.0    +500      9 / 872 / 8,728       3 / 1,700 / 2,739     0 / 520 / 520         0 / 1,136 / 1,573     0 / 520 / 520
4    30.0    -500      2 / 689 / 8,728       2 / 1,307 / 2,726     0 / 520 / 520         0 / 1,169 / 1,611     0 / 520 / 520
4    30.0    +1,000    12 / 3,354 / 8,725    24 / 8,724 / 8,725    0 / 520 / 719         24 / 8,720 / 8,725    0 / 520 / 960
4    30.0    -1,000    6 / 668 / 8,728       22 / 8,556 / 8,728    0 / 520 / 520         22 / 8,316 / 8,728    0 / 520 / 2,279
4    23.6    0         8 / 631 / 8,728       0 / 532 / 1,346       0 / 520 / 639         0 / 520 / 520         0 / 520 / 607
4    23.6    +500      7 / 834 / 8,728       2 / 1,819 / 2,935     0 / 520 / 639         0 / 1,401 / 1,657     0 / 520 / 615
4    23.6    -500      1 / 606 / 8,728       1 / 1,562 / 2,822     0 / 520 / 604         0 / 1,433 / 1,771     0 / 520 / 594
4    23.6    +1,000    9 / 1,042 / 8,725     24 / 8,725 / 8,726    0 / 540 / 730         24 / 8,724 / 8,725    0 / 520 / 803
4    23.6    -1,000    8 / 644 / 8,728       24 / 8,728 / 8,728    0 / 520 / 804         24 / 8,528 / 8,728    0 / 520 / 2,407
===  ======  ========  ====================  ====================  ====================  ====================  ====================

The step-1 gear slips no read at 0 ppm and 10 of 384 at the offsets, against
16 with the acquisition shifts and 190 with the tracking shifts. Every slip
is at P = 8 and ±1,000 ppm, against 11 to 15 of 24 with the zero jump and
the acquisition shifts. On 48 further reads from seed 101 at P = 8 and
±1,000 ppm, step 1 slipped 13 of 192 reads and the acquisition shifts 19.
With ω_nom = 1, step 1 slipped no read of 48 at 0 ppm at either P and SNR.
The mean of every clean sub-window at ω_nom in place of the last one
(``--zero-jump clean``) slipped 27 reads at the offsets with the acquisition
shifts. The line fitted through the clean set without its preset
(``--zero-jump fit``) slipped 4 and 8 of 48 reads at 0 ppm and P = 8 with
the acquisition shifts. Starting the gear 2 steps in slipped 35 reads at the
offsets. With a zero jump, starting the gear 1, 2 or 3 steps in slipped 12,
3 and 2 of 24 reads at 0 ppm, P = 8 and 30 dB, and holding the integrator
for 32 to 128 words settled the median read only by bit 1,150 to 1,280. The
full fit with its preset through the same clean set (``--ta-min-run 3``)
gave a preset error of 480 to 850 ppm RMS, so the shortest fitted run stays
at 6.

8.10 Second window
------------------

A first window that is not fitted leaves the loop open, and the unit
measures a second window of K2 sub-windows from the fifth word after the
first one's last word up to SYNC_WIN_START, where K2 is at least 6. The
second window is judged and jumped as a first one would be. The sub-window
look-ahead is four words, the reset TA_ASSERT. The marks come from
``hold``, which rises on the TA_ASSERT-th word over the threshold, and an
asperity that starts in the last samples of a word leaves that word under
it. When the marks came from ``ta``, which rises one word later, a
look-ahead of four words counted such a sub-window clean, and with
asperities at preamble bits 110 and 170 its phase entered the fit and gave
presets 1,100 to 2,800 ppm off.

The following table compares the second window with the first window alone
on the preamble of section 8.9 (520 bits, 8,192 data bits, the
partial-response channel). Square asperities of 30 LSB and 48 bits sit at
preamble bits 70 and 170, which leaves the first window no clean run of six,
or at 30, 110 and 190, which leaves it no clean run of two. With
SYNC_WIN_START at 400 the second window of these runs holds 6 sub-windows at
P = 8 and 7 at P = 4 (7 and 8 with the look-ahead of four words) and is
clean in both layouts, and in the layout with asperities at 110 and 170, so
the three give the same reads. The first window alone is the model at the
reset SYNC_WIN_START of 256, which leaves no room for a second window. The
runs were ``acquisition.py --pr-channel --preamble 520 --data-bits 8192
--ta-preamble B,48,30,square ... --lanes P --snr S --sync-start 400`` (or
without ``--sync-start``) with ω_nom 1.0012, 48 reads at 0 ppm and 24 at
each offset, with ``ta`` in place of ``hold`` and without the hang-up move.
Each cell gives the slipped reads, then the median and the largest bit from
the preamble start after which the phase error stays within ±0.10 T (8,728
is the end of the data field).

===  ======  ========  ====================  ====================  ====================
P    SNR     Offset    Second window         First window          First window
     (dB)    (ppm)                           70 and 170            30, 110 and 190
===  ======  ========  ====================  ====================  ====================
8    30.0    0         0 / 520 / 1,215       0 / 520 / 1,246       0 / 520 / 4,035
8    30.0    +500      0 / 520 / 1,190       1 / 1,058 / 4,050     4 / 1,913 / 2,803
8    30.0    -500      0 / 520 / 1,159       0 / 1,055 / 1,511     1 / 1,526 / 2,934
8    30.0    +1,000    0 / 520 / 1,134       6 / 1,465 / 8,728     24 / 8,728 / 8,728
8    30.0    -1,000    0 / 520 / 1,088       3 / 1,296 / 8,728     24 / 8,728 / 8,728
8    23.6    0         0 / 520 / 1,406       0 / 564 / 1,278       1 / 531 / 3,172
8    23.6    +500      0 / 926 / 1,214       0 / 1,026 / 1,286     4 / 2,236 / 5,894
8    23.6    -500      0 / 520 / 1,240       0 / 1,039 / 1,319     1 / 1,726 / 4,453
8    23.6    +1,000    0 / 520 / 1,158       2 / 1,349 / 8,716     24 / 8,728 / 8,728
8    23.6    -1,000    0 / 520 / 1,176       4 / 1,255 / 8,728     24 / 8,728 / 8,728
4    30.0    0         0 / 520 / 520         0 / 520 / 520         0 / 520 / 1,298
4    30.0    +500      0 / 520 / 520         0 / 520 / 520         3 / 1,700 / 2,739
4    30.0    -500      0 / 520 / 520         0 / 520 / 520         2 / 1,307 / 2,726
4    30.0    +1,000    0 / 520 / 520         0 / 520 / 960         24 / 8,724 / 8,725
4    30.0    -1,000    0 / 520 / 520         0 / 520 / 2,279       22 / 8,556 / 8,728
4    23.6    0         0 / 520 / 600         0 / 520 / 607         0 / 532 / 1,346
4    23.6    +500      0 / 520 / 520         0 / 520 / 615         2 / 1,819 / 2,935
4    23.6    -500      0 / 520 / 620         0 / 520 / 594         1 / 1,562 / 2,822
4    23.6    +1,000    0 / 520 / 520         0 / 520 / 803         24 / 8,725 / 8,726
4    23.6    -1,000    0 / 520 / 520         0 / 520 / 2,407       24 / 8,728 / 8,728
===  ======  ========  ====================  ====================  ====================

The second window slips no read of the 576 in the table. Its preset from 6
sub-windows is 108 to 167 ppm RMS off at 30 dB and 223 to 318 ppm at
23.6 dB. The first window alone slips 16 of 288 reads in the layout with a
phase-only jump, all at P = 8, and every read at ±1,000 ppm with the zero
jump. A preamble too short for a second window therefore keeps those slips.

A second window of fewer than 6 sub-windows is not measured. The following
runs took the layout of 70 and 170 at 23.6 dB with 24 reads at each of 0
and ±1,000 ppm, a second window of any size from 2 sub-windows on, and
``--sync-start`` set as given. Fitted in full, 2 sub-windows (328 at P = 8,
308 at P = 4) gave presets 1,761 to 2,500 ppm RMS off and slipped 17 to 20
of the 72 reads, against 6 of 72 for the first window alone, and 3
sub-windows gave 981 to 1,161 ppm and 2 slips. The second window must also
end before the sync mark. With a 384-bit preamble and SYNC_WIN_START at 392
its last sub-window took in the first 8 bits of the mark, and 18 of 72 reads
slipped. An asperity inside the second window can leave it no clean run of
two. With a third asperity at preamble bit 330 and ``--sync-start 400`` it
took the zero jump and slipped 19 of 72 reads at P = 8, against 6 for the
first window alone, and none at P = 4.

The tables of sections 8.9 and 8.10 were measured with marks from ``ta``
and a look-ahead of five words, which mark the same sub-windows of a square
asperity as ``hold`` with four. In the layout of 70 and 170 with the first
window alone, over 24 reads at each of ±1,000 ppm with 8,192 data bits at
23.6 dB (``acquisition.py --pr-channel --preamble 520 --data-bits 8192
--ta-preamble 70,48,30,square --ta-preamble 170,48,30,square --trials 24
--ppm 1000,-1000 --hold H``), both give the same lines, with 6 of 48 reads
slipped, and so do 24 reads at each offset with the asperity of 64 bits and
60 LSB at bit 160 at P = 4 (``--ta-preamble 160,64,60 --lanes 4 --data-bits
2048``, none slipped). With ``hold`` and a look-ahead of five words the
first layout slipped 18 of 48 reads, because sub-window 2 became dirty.

8.11 Hang-up move after a zero jump
-----------------------------------

On the noiseless 2T preamble with the target (8, 16, 8), the masked word sum
against a held phase error restores the phase up to about 0.25 to 0.28 T,
depending on the read's FIR. Beyond it the slicer decides (16, 0, -16, 0)
instead of (16, 16, -16, -16), every pair of that sequence has the TIM_SLOPE
weight 0, and the masked sum is exactly 0 up to 0.5 T. Without the mask the
sum pushes toward 0.5 T instead. A zero jump that closes the loop in this
dead zone leaves it there until data arrives, and the integrator can then
swing far enough to corrupt data bits. The sequence cannot occur in
noiseless data on this target, because a 0 needs an alternating bit triple,
which contradicts the level before it.

After a zero jump the model checks every lane of the words the loop takes.
A lane keeps the pattern when its decision is the negated one two lanes
back and is zero exactly when the one before it is not, across the word
boundary, and a word is hung when more than a quarter of its lanes keep it
(3 of 8, 2 of 4). The span opens at the first word the loop takes and holds
32/P + 1 words. At the third hung word of the span the NCO moves later, 13
clocks after the NCO decision of that word, and the loop takes none of the
next 16 words. Each zero decision of the three hung words votes +1 when y
has the sign of the decision before it, and the move is 5/8 of a bit when
the votes sum above 0 and 3/8 otherwise, with the loop's step one clock
before the move. This lands a phase between 1/4 and 1/2 bit on either side
within 1/8 bit of the centre. A span with fewer than three hung words gives
no move, and a fragment has one span. A fixed move of half a bit leaves no
margin, because the restoring span is only about half the bit. The gains
stay at KP_TRK and KI_TRK after the move. Starting the gear at step 0 there
(``--hang-step 0``) slipped 1 of 40 reads at 0 ppm, P = 8 and 60 dB.

Near the lower edge of the dead zone the small samples of the preamble lie
just under the slicer threshold, so noise, and in the RTL a clean channel as
well, decides many of them as levels, and each such decision breaks up to
three lanes. A rule that waits for a run of hung words
then completes late, and its move lands in the sync mark or the data field,
where it slips the bit index. The span closes on a word count instead, so
the move applies at the latest to the word that starts 15P + 32 bits past
the first bit of the window's last word (bit 400 at P = 8 and 344 at P = 4
here), and the low lane count makes the span see three hung words across
the dead zone and at its edges.

The following table gives the reads that the span moves and where they end.
Every read has the three asperities of the next table, so its window gives a
zero jump, and the loop closes at a phase forced to 0, 0.1 and 0.15 T, in
steps of 0.025 T from 0.2 to 0.8 T, and at 0.85 and 0.9 T (30 phases, 20
reads each), at ω_nom 1.0 and 0 ppm with 2,048 data bits. A read is dead
when its mean phase error over the last 16 preamble bits is above 0.25 T.
The move bit of a read is the bit nearest to its first moved instant, which
lies in the word that starts at the bound or earlier, so it can exceed the
bound by up to P bits. A move is late when its move bit lies further out.
The runs were ``acquisition.py --preamble 520 --data-bits 2048 --ta-preamble
20,48,30,square --ta-preamble 70,48,30,square --ta-preamble 170,48,30,square
--ppm 0 --omega-nom 1.0 --lanes P --snr S --trials 20 --hang-sweep PHASES``
(``--pr-channel`` for the target), with ``--hang-words 0`` for no move. Each
cell without the move gives the dead reads and the slipped reads of 600.
Each cell with the move gives the moved reads, the last move bit, the late
moves, the dead reads, the slipped reads and the data bits beyond ±0.25 T in
all.

===  ======================  =============  ====================================
P    Channel                 No move        With the span
===  ======================  =============  ====================================
8    target, 23.6 dB         343, 20        425, 408, 0 late, 1, 0, 0
8    target, 60 dB           376, 14        405, 392, 0 late, 0, 0, 0
8    PW50/T = 2, 23.6 dB     351, 21        476, 408, 0 late, 1, 0, 216
4    target, 23.6 dB         305, 22        429, 348, 0 late, 0, 0, 0
4    target, 60 dB           377, 14        405, 324, 0 late, 0, 0, 0
4    PW50/T = 2, 23.6 dB     310, 18        496, 348, 0 late, 7, 0, 296
===  ======================  =============  ====================================

No move is late, and no read slips with the span. The moved reads include
phases from about 0.2 T and up to 0.8 T, outside the dead zone, where the
loop would also restore the phase by itself, and the move lands within 1/8
bit of the centre there as well. The one dead read on the target at P = 8,
closed at 0.3 T, took no move and ends at 0.252 T with no data bit beyond
0.25 T. On the PW50/T = 2 channel one read at P = 8 closed at 0.1 T and one
at P = 4 closed at 0 T moved the wrong way and carry 216 and 296 data bits
beyond 0.25 T. The other six dead reads at P = 4 end just outside 0.25 T
with no data bit beyond it.

Of 50 reads closed where the loop is (no ``--zero-phase``, ``--trials 50
--list-reads``), the span moved 31 and 32 on the target at P = 8 and 4, with
no dead read, against 24 and 23 dead reads and 9,481 and 7,338 data bits
beyond 0.25 T without the move. On the PW50/T = 2 channel it moved 34 and 38
and left 1 and 2 dead reads with 112 and 320 data bits beyond 0.25 T, against
24 and 22 dead reads and 12,029 and 10,711 bits without the move. After a
zero jump at a good phase (0, ±0.1 and ±0.2 T, 50 reads each, target at
23.6 dB, ``--data random`` and ``--data maxrun``), 8 reads at 0.2 T and 3
and 4 at -0.2 T moved at P = 8 and 4 with either data, and no read ended
dead, slipped or had a data bit beyond 0.25 T. A fitted or phase-only jump never
sets the zero flag the rule needs.

The following table gives the layout of three square asperities of 30 LSB
and 48 bits at preamble bits 20, 70 and 170 on a 520-bit preamble, which
leaves the window no clean run of two and gives every read a zero jump. The
runs were ``acquisition.py --pr-channel --snr 60 --preamble 520
--data-bits 2048 --ta-preamble 20,48,30,square --ta-preamble
70,48,30,square --ta-preamble 170,48,30,square --trials 40 --lanes P
--ppm D --omega-nom W`` (``--snr 23.6`` without ``--pr-channel`` for the
operating point), with ``--hang-words 0`` for the loop without the move, and
ω_nom 1.0 at 0 ppm and 1.0012 at ±1,000 ppm. Each cell gives the slipped
reads, then the median and the largest bit after which the phase error
stays within ±0.10 T (2,584 is the end of the data field), and then the
reads that moved.

===  ======================  ========  =====================  ========================
P    Channel                 Offset    Without the move       With the move
                             (ppm)
===  ======================  ========  =====================  ========================
8    target, 60 dB           0         0 / 768 / 2,584        0 / 520 / 609, 24
8    target, 60 dB           +1,000    40 / 2,584 / 2,584     40 / 2,584 / 2,584, 23
8    target, 60 dB           -1,000    38 / 2,584 / 2,584     38 / 2,584 / 2,584, 21
8    PW50/T = 2, 23.6 dB     0         0 / 868 / 2,584        0 / 520 / 968, 26
8    PW50/T = 2, 23.6 dB     +1,000    40 / 2,584 / 2,584     40 / 2,584 / 2,584, 24
8    PW50/T = 2, 23.6 dB     -1,000    40 / 2,584 / 2,584     40 / 2,584 / 2,584, 25
4    target, 60 dB           0         0 / 598 / 2,584        0 / 520 / 520, 24
4    target, 60 dB           +1,000    38 / 2,584 / 2,584     37 / 2,584 / 2,584, 22
4    target, 60 dB           -1,000    37 / 2,584 / 2,584     36 / 2,584 / 2,584, 23
4    PW50/T = 2, 23.6 dB     0         2 / 696 / 2,584        0 / 520 / 2,584, 29
4    PW50/T = 2, 23.6 dB     +1,000    40 / 2,584 / 2,584     40 / 2,584 / 2,584, 26
4    PW50/T = 2, 23.6 dB     -1,000    40 / 2,584 / 2,584     40 / 2,584 / 2,584, 29
===  ======================  ========  =====================  ========================

At 0 ppm the move settles the median read at the preamble end at both P and
on both channels, and it removes the two slips at P = 4. One read of 40 at
P = 4 on the PW50/T = 2 channel does not settle within ±0.10 T. At
±1,000 ppm no read acquires with or without the move, because the loop
closes at ω_nom and the tracking shifts cannot pull the frequency
(section 8.9). The random-data lock run of section 5 has no zero jump and
gives the same figures as before.

9. Loop normalization
=====================

The detector slope changes with the SNR and with the data pattern, while
the loop shifts are fixed. Two codes scale the word error of the detector
so that the loop keeps its gain. Both codes are in quarter octaves, so a
code c is a gain of 2^(c/4). The SNR code is measured once per fragment on
the preamble, and the pattern code once per block of data words. Their sum,
limited to -32 .. 31, is applied as a mantissa of 1, 1.25, 1.5 or 1.75 on
the word error (code & 3) and a shift of code >>> 2 that is subtracted from
the geared KP and KI, each limited to 0 .. 15. The timing unit forms
(4 + (code & 3)) times the word error exactly, with two more fraction bits
that the loop shifts drop, and the model does the same, so the mantissa is
rounded nowhere but in the loop filter's shifts. Random data at 23.6 dB
gets the SNR code 0 in every read and the pattern code 0 in most blocks, so
the shifts of section 1.6 apply there.

9.1 Detector slope of long runs
-------------------------------

The maximum-run pattern of section 8.1 keeps about half of the detector
slope of random data, not one eighth. The slopes measured with the loop
open (``acquisition.py --slope --trials 10 --snr S``, with ``--data
maxrun`` for the pattern) are given in the following table, in word sum per
T per word.

======  ===========  ===========  ==========
SNR     Random       Maximum      Fraction
(dB)    data         run
======  ===========  ===========  ==========
23.6    1,366        671          0.49
26.5    2,314        not run      not run
30.0    2,969        1,332        0.45
======  ===========  ===========  ==========

9.2 SNR code
------------

The SNR code uses the samples of the ACQ_DFT window at the timing unit's
input, N = 240 at the reset window. With E the sum of x², and I and Q the
DFT sums at 1/(4T) over the whole window, the tone is 2(I² + Q²) and the
noise N·E - tone, both N² times the power per sample. With L(v) = 16
floor(log2 v) plus the 4 bits below the leading one, the measure is
L(tone) - L(noise), limited to 0 .. 255 and 255 when the noise is not
positive. Its unit is 1/16 octave (0.188 dB). Below 16 the bits under the
leading one are filled with zeros, and the model takes L(0) as 0. The model takes the samples
rounded to integers, as on ``data_i``. The factor is TIM_SNR_GAIN[i] of the
highest i whose threshold the measure reaches, and 0 below the first
threshold or when ``ta`` is set on a word of the window.

The measure depends on the frequency offset as well as on the SNR, because
the coherent total over 240 samples loses tone power when the tone turns
against the reference. At ω_nom(1 + ppm) = 1.0022 (+1,000 ppm) the tone
turns by 0.83 rad over the window. The measures of 25 reads per offset
(``acquisition.py --codes --trials 25 --ppm 1000,0,-1000 --snr S``) are
listed below.

======  ============  ============  ============
SNR     +1,000 ppm    0 ppm         -1,000 ppm
(dB)
======  ============  ============  ============
23.6    33 to 40      39 to 47      42 to 51
30.0    48 to 57      64 to 72      70 to 81
======  ============  ============  ============

The thresholds are 56, 62, 68 and 74 with the gain codes -1, -2, -3 and -4.
The first threshold lies 5 above the highest measure at 23.6 dB, so random
data at the operating point keeps the factor 0 at every offset. From 23.6
to 30 dB the measure rises by 27 to 30 at 0 and -1,000 ppm and the slope by
4.5 quarter octaves, which gives one gain step for every 6 of the measure.
At 30 dB the factor is -3 or -4 at -1,000 ppm, -2 to -4 at 0 ppm and 0 or
-1 at +1,000 ppm. The SNR code cannot correct the gain at +1,000 ppm and
30 dB, so the loop shifts must stay stable at 30 dB without it, and the
acquisition shifts were not raised. Section 3.9 of the Riffle-RDC Timing
Recovery Unit note gives the measure that the RTL read in the +1,000 ppm
target cases at 30 dB.

A sum of the sub-window powers in place of the coherent total would remove
the offset from the measure. In a script run once on the same reads, with
the tone taken as 2K times the sum of the K sub-window powers, it gave 46
to 56 at 23.6 dB and 72 to 87 at 30 dB over all three offsets. No make
target repeats these figures, and the model keeps the coherent total.

9.3 Pattern code
----------------

Each lane adds a weight TIM_SLOPE[8·slot(ŷ_k) + slot(ŷ_k-1)] to the block
sum S, where the slot of a decision is 4·sign + m, with m the first of the
level magnitudes 32, 16, 0 and 16 that equals abs(ŷ). The slots are taken
from the slicer level, so a lane that the tie rule of the timing unit
decides as y still uses its slicer level. Words that the loop takes are
counted, and a block holds 32 << PAT_WINDOW of them from the first word
after the jump. At the end of a block the code is (L(R) - L(S) + 2) >>> 2,
limited to PAT_MIN .. PAT_MAX, with R = PAT_REF·8·words/16 and PAT_MAX when
S = 0. It serves the words of the next block from the third one on, and
it is 0 in the first block. The timing unit registers the combined code
ahead of the detector's last stage, so the first two words of a block keep
the code before (``CODE_LAG``).

The weights come from the mean detector output of every decision pair at
±0.05 T with the loop open on random data at 23.6 dB, 20 reads
(``acquisition.py --measure-table --trials 20``). The slope of a pair is
scaled by 15/536, the largest slope of a pair held by at least 1 % of the
lanes, rounded and limited to 0 .. 15. The common pairs are listed in the
following table.

==============  =========  ===========  ============  ==========
ŷ_k, ŷ_k-1      Index      Share of     Slope         Weight
                           the lanes    (per T)
==============  =========  ===========  ============  ==========
+32, +32        0          0.061        167           0
+32, +16        1          0.059        526           15
+16, +32        8          0.058        493           14
+16, +16        9          0.071        239           7
+16, -16        13         0.054        524           15
+16, 0          10         0.066        -125          0
0, +16          17         0.066        -99           0
0, 0            18         0.120        0             0
-32, -32        36         0.062        183           0
-32, -16        37         0.059        536           15
-16, +16        41         0.053        506           14
-16, -32        44         0.058        502           14
-16, -16        45         0.071        251           7
==============  =========  ===========  ============  ==========

The pairs 0, -16 and -16, 0 have the slopes -79 and -129 and the weight 0,
and the pairs held by fewer than 0.3 % of the lanes keep their scaled
slopes (weight 8 for index 33, 15 for index 40, 0 for the rest). The two
pairs of +32 and -32 would get a weight of 5. Their slope on random data
comes from the bits outside the pair, which a long run makes equal, so it
is zero inside a run. With the weight 5 the maximum-run pattern reads 6.69
per lane against 6.66 for random data and the code stays at 0, so both
weights are 0.

With these weights random data reads 6.01 per lane on the mean and
maximum runs 2.80, a ratio of 0.47 against the slope fraction of 0.49. The
block statistics at PAT_WINDOW 0 (``acquisition.py --codes --trials 60
--ppm 1000,-1000``, and ``--trials 20 --data maxrun``) are listed in the
following table.

=============  ==========  ==========  ==========  ===================================
Data           Mean per    Std per     Lowest      Codes of the blocks after
               lane        lane        block       the first
=============  ==========  ==========  ==========  ===================================
random         6.01        0.52        4.05        0 in 1,798 of 1,920 blocks, +1 in
                                                   120, +2 in 2
maximum run    2.80        0.22        1.56        +2 to +6 in 640 blocks, 76 % +4
=============  ==========  ==========  ==========  ===================================

PAT_REF is 0x58 (5.5), 8 % below the random mean, so that the mean random
block reads 1.09 R. PAT_MIN is 0, so a random block with more transitions
than usual never lowers the gain. At PAT_WINDOW 0, R is 1,408 and the code
rises to +1 when S falls below 1,344 (0.95 R), which 6.4 % of the random
blocks do. Maximum runs get +4, a gain of 2, close to the inverse of their
slope fraction. A PAT_REF of 0x3E (3.875) keeps every random block at code
0, but maximum runs then get only +2 or +3, and they slipped more often
(section 9.6). PAT_WINDOW is 0, so the first code arrives about 520 bits
into the read, before the gear start at 640 bits. Longer blocks bring the
code after the gains have stepped down, which is too late for the preset
errors that maximum runs fail to pull in. PAT_MAX is 6 (a gain of
2.8). It limits the gain on data without transitions, for which S is 0.

9.4 Chosen setting
------------------

The loop shifts stay at KP 5, KI 6 in acquisition and KP 7, KI 10 in
tracking, with the gear start at 640 bits and steps of 256 bits. A faster
acquisition integrator and a later gear start both added slips on maximum
runs (section 9.6). The register words are printed by ``acquisition.py
--registers`` and given in the following table.

================  ============  ===========================================================
Register          Word          Fields
================  ============  ===========================================================
LOOP_GAINS        0x0000A765    KP_ACQ 5, KI_ACQ 6, KP_TRK 7, KI_TRK 10
ACQ_GEAR          0x00000280    640 bits
TIM_NORM          0x06005807    SNR_EN 1, PAT_EN 1, PD_MASK 1, PAT_WINDOW 0, PAT_REF 0x58,
                                PAT_MIN 0, PAT_MAX 6
TIM_SNR_THRESH    0x4A443E38    56, 62, 68, 74
TIM_SNR_GAIN      0xFCFDFEFF    -1, -2, -3, -4
TIM_SLOPE0        0x000000F0    weights of indices 0 to 7
TIM_SLOPE1        0x00F0007E    weights of indices 8 to 15
TIM_SLOPE2        0x00000000    weights of indices 16 to 23
TIM_SLOPE3        0x00000000    weights of indices 24 to 31
TIM_SLOPE4        0x00F00080    weights of indices 32 to 39
TIM_SLOPE5        0x007E00EF    weights of indices 40 to 47
TIM_SLOPE6        0x00000000    weights of indices 48 to 55
TIM_SLOPE7        0x00000000    weights of indices 56 to 63
================  ============  ===========================================================

9.5 Results
-----------

The slip and jitter figures of the chosen setting, taken before the detector
mask of section 9.8, come from 200 reads per offset (``acquisition.py
--trials 200 --ppm 1000,0,-1000 --snr S``, with ``--data maxrun`` and the
offsets ±1,000 ppm for maximum runs). Jitter is the RMS over the data field
of every read that did not slip (column ``jit_rms``). The results are listed
in the following table.

=============  ======  ===========  ===========  ===========  ===========
Data           SNR     Offset       Slipped      Locked       Jitter
               (dB)    (ppm)        (of 200)     (of 200)     (T RMS)
=============  ======  ===========  ===========  ===========  ===========
maximum run    23.6    +1,000       1            95           0.0366
maximum run    23.6    -1,000       0            89           0.0372
maximum run    30.0    +1,000       0            184          0.0195
maximum run    30.0    -1,000       0            197          0.0155
random         23.6    +1,000       0            125          0.0284
random         23.6    0            0            129          0.0280
random         23.6    -1,000       0            126          0.0281
random         30.0    +1,000       0            166          0.0216
random         30.0    -1,000       0            200          0.0114
=============  ======  ===========  ===========  ===========  ===========

The slip requirement is missed by maximum runs at 23.6 dB. Read 64 at +1,000
ppm slips at bit 3,080 after a preset error of -204 ppm. The setting was
chosen on seeds 1 to 200, so the same runs on seeds 201 to 400 (``--seed
201``) measure it without that bias. There it slips in 3 of 400 maximum-run
reads, reads 308 (bit 1,603 after +305 ppm) and 312 (bit 893 after +814 ppm)
at +1,000 ppm and read 269 (bit 1,342 after +551 ppm) at -1,000 ppm, against
19 without the normalization. The lag of the pattern code (section 9.3)
accounts for read 269. With ``CODE_LAG`` set to 0 the check seeds slip only
reads 308 and 312, and seeds 1 to 200 slip the same read as with the lag and
lock 85 and 93 maximum-run reads at ±1,000 ppm. The jitter requirement is
met at all three offsets. Lock on the check seeds, 100 reads per offset with
random data, is 71 and 62 at ±1,000 ppm and 23.6 dB (``acquisition.py --seed
5001 --trials 100 --ppm 1000,-1000 --pd-mask 0``, the lock run of ``make
test-acq`` with the mask off), and 83 and 100 at 30 dB (the same with
``--snr 30``), against 99 of 100. Without the SNR code (``--snr-norm 0``),
random data at 30 dB locks 162 and 165 of 200 at ±1,000 ppm and does not
slip, so the SNR code raises the lock count at -1,000 ppm, where it measures
the SNR well.

9.6 Settings tried
------------------

The settings below were compared on the maximum-run slips at 23.6 dB, 200
reads at each of ±1,000 ppm, with the SNR code, the weights and the loop
shifts of section 9.4 unless the row names others. Seeds 1 to 200 were used
for the choice, and seeds 201 to 400 were run afterwards on three rows.

=========================================================  ===========  ===========
Setting                                                    Slipped,     Slipped,
                                                           seeds 1 to   seeds 201
                                                           200          to 400
=========================================================  ===========  ===========
no normalization (``--snr-norm 0 --pat-norm 0``)           12           19
PAT_WINDOW 2, PAT_REF 0x5C, PAT_MAX 6                      6            not run
PAT_WINDOW 1, PAT_REF 0x50, PAT_MAX 4                      5            not run
PAT_WINDOW 0, PAT_REF 0x58, PAT_MAX 6 (chosen)             1            2
PAT_WINDOW 0, PAT_REF 0x58, PAT_MAX 4                      1            not run
PAT_WINDOW 0, PAT_REF 0x5C, PAT_MAX 8                      1            not run
PAT_WINDOW 0, PAT_REF 0x42, PAT_MAX 4                      1            not run
PAT_WINDOW 0, PAT_REF 0x3E, PAT_MAX 6                      1            7
PAT_WINDOW 0, PAT_REF 0x58, PAT_MAX 6, ACQ_GEAR 768        4            not run
PAT_WINDOW 0, PAT_REF 0x3E, PAT_MAX 6, KI_ACQ 5            15           not run
=========================================================  ===========  ===========

A code from the first 32 words removes most of the slips that follow a
large preset error. The remaining slip of each PAT_WINDOW 0 row comes from
a different read. In reads 64 and 115 of those rows, traced once with a
scratch script that no make target repeats, the phase error rested between
0.2 and 0.48 T for more than 1,000 bits before it slipped. The noise of a
lane's detector output grows with the decisions it multiplies, and maximum
runs hold mostly decisions of ±32, so a higher gain on them also raises
their phase noise. The maximum-run jitter at 23.6 dB is 0.037 and 0.038 T at
the chosen setting against 0.032 T at PAT_REF 0x3E.

9.7 Thermal asperity in the preamble
------------------------------------

The model adds an asperity to the readback (``--ta BIT,LENGTH,LSB``, from
the start of the preamble) and sets ``ta`` on the words after four words
whose mean exceeds 16 ADC LSB from bit 16 on, as the frontend does with
its reset values (from bit 128 before ACQ_TA's reset was lowered, when the
figures of this section were taken). The asperity of 48 LSB at bit 130, 96
bits long, sets ``ta`` in the DFT window. The SNR code then falls back to 0
at 30 dB (10 reads per offset, ``acquisition.py --codes --ta 130,96,48
--trials 10 --ppm 1000,-1000 --snr 30``), and the measure itself is 0
because the asperity dominates E. As in the timing unit the jump and the
frequency preset are then skipped, and the loop must acquire the phase and
the full offset alone. Because the first bit is then left to the framer,
only steps of the bit index count as slips. The slipped reads of 50 per
offset (``acquisition.py --ta 130,96,48 --trials 50 --ppm 1000,0,-1000
--snr S``, and the same with ``--snr-norm 0 --pat-norm 0``) are listed
below.

======  ===============  ============  ============  ============
SNR     Normalization    +1,000 ppm    0 ppm         -1,000 ppm
(dB)
======  ===============  ============  ============  ============
23.6    on               41            19            46
23.6    off              43            17            47
30.0    on               30            17            34
30.0    off              31            8             36
======  ===============  ============  ============  ============

An asperity in the preamble therefore costs most reads at ±1,000 ppm with or
without the normalization. The loop starts from an arbitrary phase with the
full offset, and the model's frontend has no DC loop, so the tail of the
asperity (about 1 LSB at bit 256) reaches the first data words. The share
of each cause was not measured. At 30 dB and 0 ppm the normalization
doubles the slips. The SNR factor is 0 there, while the pattern code rises
as the phase error thins out the weighted decision pairs, so the loop runs
above its gain at 30 dB without a reduction. Holding the pattern code at 0
while the SNR factor has fallen back for ``ta`` would avoid that, and it
was not built.

9.8 Maximum-run slips
---------------------

Without the detector mask (PD_MASK 0, ``--pd-mask 0``), the other settings
of section 9.4 let maximum runs slip at 23.6 dB. Over 1,600 reads, 200 at
each of ±1,000 ppm on seeds 1 to 200 and 1,001 to 1,200 with loop latencies
of 16 and 17 clocks, 21 reads slip at first slipped bits from 1,092 to
4,199. On seeds 201 to 400 the setting slips 3 of 400 reads at either
latency. No read slips at 30 dB.

The slipped reads were printed with ``acquisition.py --trace SEED --ppm P
--data maxrun --latency 17``, which gives the mean phase error, the
frequency error of the integrator, the mean word sum and the codes every
64 bits. Every read that slips still holds 215 to 520 ppm in the integrator
at bit 1,024. Of the 1,579 reads that do not slip, 99 % hold less than
194 ppm at that bit. In the five slipped reads traced (41, 183, 1,026,
1,137 and 1,174 at latency 17), the phase then rests between 0.2 and
0.48 T for 550 to 1,550 bits before the slip.

The error reaches the data field in two ways. In 9 of the 21 reads the
preset error is larger than 400 ppm (-777 to +704 ppm). The pattern code is
0 until the first block ends near bit 520, so up to then the loop runs on
maximum runs at half of its random-data gain. At KP 5 the proportional path
then holds about 290 ppm at the peak of the S-curve, and the phase passes
the peak before the code arrives. In the other 12 reads the preset error is
at most 347 ppm. In 10 of them the noise of the word sums drives the
integrator at the acquisition gains away from zero by 110 to 390 ppm
between bits 640 and 900, and in the other 2 a preset error near 300 ppm
stays. Read 1,026 at +1,000 ppm is an example. Its phase stays near +0.11 T
from bit 384 to bit 640 while the integrator falls only from +338 to
+244 ppm, and the phase passes 0.2 T at bit 768 with +346 ppm left.

The loop does not recover because the S-curve of long runs is narrow. The
mean word sum against a phase error held with the loop open, its standard
deviation per word and the mean pattern weight per lane are given in the
following table (``acquisition.py --scurve --trials 6 --data maxrun`` at
23.6 dB, with ``--pd-mask 0`` for the unmasked columns).

=========  =========  =========  =========  =========  ==========
Phase      Mean       Std        Mean       Std        Pattern
error (T)  sum        per word   sum,       per word,  weight
                                 masked     masked     per lane
=========  =========  =========  =========  =========  ==========
0.05       39         249        38         184        2.76
0.10       62         256        68         176        2.59
0.15       76         268        88         175        2.40
0.20       70         276        94         168        2.11
0.30       35         276        76         154        1.52
0.40       2          259        36         121        1.08
=========  =========  =========  =========  =========  ==========

Beyond its peak at 0.15 T the curve falls to half at 0.3 T and to zero at
0.4 T, while the noise stays near 270 per word. At 0.3 T the pattern code
is at PAT_MAX, and the integrator at KI_TRK then removes about 6 ppm per
128 bits, whereas 250 ppm moves the phase by 0.03 T over the same bits.
The phase walks out and slips.

The tracking gains and the SNR code take no part. With KP_TRK 6 or KI_TRK 9
seeds 1 to 200 slip 4 and 1 or 5 and 1 reads at latencies 17 and 16,
against 4 and 1 at the reset shifts, and the SNR code is 0 in every read
at 23.6 dB. The register settings of the following table move reads
between the two ways, but none removes both. A lower PAT_REF lowers the
gain on maximum runs, which cuts the integrator noise and slows the
pull-in. An earlier gear start shortens the noisy acquisition and leaves
the large presets. The last register row doubles the gain of the first
block only, with all shifts one lower and the pattern code one octave
lower after the first block. It removes most slips of large presets, but
random data then locks in a third of the reads and slips.

The lanes of a pair whose TIM_SLOPE weight is 0 hold no timing information
inside a run, and at large phase errors the pairs with a decision of 0
appear and pull the word sum toward zero. With those lanes dropped from the
word sum (PD_MASK), the maximum-run curve keeps 76 at 0.3 T and
its noise falls by a third to a half (table above). Random data gains as
well. Its peak rises from 166 to 228, and its noise at zero phase error
falls from 285 to 248 per word (``--scurve --trials 6`` without
``--data``, with and without ``--pd-mask 0``).

The candidates are compared in the following table. The slips are those of
maximum runs at ±1,000 ppm, 400 reads per cell at 23.6 dB and 800 at 30 dB.
The doubled first block is LOOP_GAINS 0x9654 with PAT_REF 0x2C, PAT_MIN -4
and PAT_MAX 2. Lock counts random data at
23.6 dB on seeds 1 to 100 at +1,000, 0 and -1,000 ppm, and jitter is the
RMS over the reads that locked at ω = 1 and 23.6 dB, 100 reads. Every row
but the last two has the mask off.

=====================  ========  ========  ========  ========  ==========  ========
Setting                Latency   Slips,    Slips,    Slips,    Locked      Jitter
                       (clocks)  23.6 dB,  23.6 dB,  30 dB,    (of 100)    (T RMS)
                                 seeds 1   seeds     both
                                           1,001     seeds
=====================  ========  ========  ========  ========  ==========  ========
mask off               17        4         8         0         70, 65, 64  0.0241
mask off               16        1         8         0         75, 72, 66  0.0238
PAT_REF 0x48           17        2         6         0         72, 68, 66  0.0238
PAT_REF 0x48           16        1         7         0         74, 73, 68  0.0238
ACQ_GEAR 512           17        3         10        0         79, 81, 77  0.0230
ACQ_GEAR 512           16        3         8         0         81, 83, 82  0.0225
doubled first block    17        0         6         0         26, 29, 23  0.0243
doubled first block    16        0         4         0         23, 26, 24  0.0257
detector mask          17        0         0         0         73, 73, 76  0.0221
detector mask          16        0         0         0         75, 78, 81  0.0214
=====================  ========  ========  ========  ========  ==========  ========

The reads are those of ``acquisition.py --data maxrun --trials 200 --ppm
1000,-1000 --latency L`` and the same with ``--seed 1001``, at 23.6 and
30 dB, of ``acquisition.py --latency L`` for lock and of ``acquisition.py
--jitter-snr 23.6 --latency L`` for jitter, each with the row's options
(``--pat-ref``, ``--track``, ``--gains 4,5,6,9 --pat-ref 0x2C
--pat-clamp=-4,2``), and with ``--pd-mask 0`` on every row but those of the
mask. A scratch script ran the model's trials of these command lines in
three processes. The rows of the mask were run again with
``acquisition.py`` itself, all cells at latency 17 and the 23.6 dB cells,
lock and jitter at latency 16, and gave the same figures. The row of the
doubled first block slips 3 and 2 random reads at latencies 17 and 16.
Random data at 30 dB locks 85, 100 and 100 reads with the mask at latency
17, against 77, 100 and 100 with the mask off.

The detector mask is the chosen fix. It removes every maximum-run slip of
the table, and also of seeds 201 to 400 at both latencies, and it raises
the lock count and lowers the jitter of random data. On the check seeds it
raises the random-data lock at ±1,000 ppm from 71 and 62 of 100 to the
counts of section 7 (``make test-acq``).
The pull-in of section 8.3 improves as well. With a preset forced 900 ppm
off on either side, no read of 40 slips against 15 with the mask off
(``acquisition.py --trials 20 --ppm 1000 --preset-error E``).
The static offset of maximum runs at 30 dB falls from 0.026 and 0.029 T to
0.017 and 0.018 T at ±1,000 ppm (``acquisition.py --data maxrun --snr 30
--trials 100 --ppm 1000,-1000``, column ``offset``).

Three further cases compare the mask with the setting without it. The asperity
row gives the reads at +1,000, 0 and -1,000 ppm, and the last row the
locked reads and the jitter in T RMS. They are listed in the following
table.

=======================================  ==============  ==============
Case                                     Mask off        Detector mask
=======================================  ==============  ==============
18-bit runs, 23.6 dB, slipped of 400     3               0
asperity, 23.6 dB, slipped of 50         16, 15, 14      8, 6, 5
random data, ω = 1, 30 dB, 50 reads      50, 0.0104      50, 0.0106
=======================================  ==============  ==============

The runs were ``acquisition.py --data maxrun --max-run 18 --trials 200
--ppm 1000,-1000 --latency 17``, ``acquisition.py --ta 130,96,48 --trials
50 --ppm 1000,0,-1000`` and ``acquisition.py --jitter-snr 20,22,26,30
--trials 50``, each also with ``--pd-mask 0``. At 30 dB the jitter of
random data is 0.0002 T higher with the mask. At 20, 22 and 26 dB it is
lower, and more reads lock (29, 37 and 43 of 50 against 13, 29 and 41).

The mask also narrows the change of the detector slope with the SNR. With
the mask the slope is 1,580 per T per word at 23.6 dB and 2,684 at 30 dB,
against 1,366 and 2,969 without it, and 721 on maximum runs at 23.6 dB
(``acquisition.py --slope --trials 10``, with ``--snr 30`` or
``--data maxrun``). The slope therefore rises by a factor of 1.7 from 23.6
to 30 dB instead of 2.2. The SNR gain codes of section 9.2 were set for the
larger rise and were not chosen again with the mask.

The mask is the TIM_NORM field PD_MASK, set at reset, and the model runs
with it unless ``--pd-mask 0`` is given. A lane's detector output is
replaced by 0 when the TIM_SLOPE weight of its pair is 0, with the same
slicer slots that the pattern sum uses. The figures of sections 9.5 to 9.7
were taken with the mask off.

When the mask was added, the RTL with the mask was run on both maximum-run
sets and on the target cases whose figures the mask changes. The figures
without the mask are those recorded for the same cases on the RTL just
before it, with the 16-clock loop and the loop normalization, and for the
two random-data cases those of a build with PD_MASK clear at reset. They are
listed in the following table (``make test-maxrun``, ``make
test-maxrun-300`` and ``make test-targets``). The figures of these cases on
the present RTL are given in sections 8.3 and 8.4 of the Riffle-RDC
Top-Level Test Plan.

===============================  ======  =====  ===============  ===============
Case                             SNR     Reads  Mask off         Mask on
                                 (dB)
===============================  ======  =====  ===============  ===============
maximum runs, ±1,000 ppm         23.6    400    4 slipped        0 slipped
maximum runs, ±1,000 ppm         30.0    400    0 slipped        0 slipped
lock_plus, lock_minus            23.6    100    66, 60 locked    74, 66 locked
jitter_minus                     23.6    30     0.0307 T         0.0280 T
ta_preamble_236                  23.6    20     1 slipped        0 slipped
random data, -1,000 ppm          23.6    32     1 slipped        0 slipped
random data, +1,000 ppm          23.6    24     1 slipped        0 slipped
===============================  ======  =====  ===============  ===============

The random-data reads are those of seeds 24006 and 29013. Without the mask
read 31 of the first slips after bit 3,078 at a preset error of +217 ppm,
and read 23 of the second after bit 2,317 at -843 ppm. The other slip and
jitter cases of the list kept their marks with the mask, and no read of
them slipped.
