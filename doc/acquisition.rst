==================================
Riffle-RDC Timing Acquisition Note
==================================

1. Algorithm
============

Timing acquisition measures the phase and frequency of the 2T preamble once,
applies both to the NCO in a single clock and then closes the Mueller-Muller
loop. The floating-point model ``dv/py/acquisition.py`` runs the schedule
below clock by clock at P = 8. Every figure in this note names the command
that produced it. The commands are run from ``dv/py``.

1.1 Measurement
---------------

A DFT at 1/(4T) runs on the frontend output, which is the interpolator
input, from ACQ_DFT_START = 16 to ACQ_DFT_END = 256 bits after the read gate
rise. I and Q are sums of plus and minus samples, so no multiplier is needed.
The span is cut into sub-windows of 16 samples (two words), which gives 15
phases. The frontend output reaches the Farrow through a delay line of 13
clocks that lies outside the timing loop. The estimate is therefore ready
before the interpolator reaches the end of the measured span.

Samples are taken at Ts rather than T. The reference turns by exactly a
quarter period per sample, so the sub-window phases carry a slope of
2π(1/(4ω) - 1/4) per sample, and the frequency is read from that slope.

1.2 Estimate
------------

Each sub-window phase comes from a 12-iteration vectoring CORDIC. The phases
are unwrapped, and a straight line is fitted to them over the sub-window
centres by least squares. The slope gives ω directly. Two short windows are
never used for the frequency.

At the bit instants the preamble tone has a phase of -π/4 modulo π/2. The
expected phase adds the fractional phases of the target and of the FIR at
1/(4T), so the jump lands where the FIR output matches the target, plus
ZPS_TRIM. With the trained 12 taps the FIR term is 0.005 T. The phase error at
the NCO's next position is wrapped to ±T/2.

1.3 Correction
--------------

In one clock the NCO phase jumps by the error extrapolated to that clock with
the measured frequency, and the frequency integrator is preset with the
measured ω. The jump is taken in the NCO decision for word 31, so preamble
bit 256 is interpolated after it at every offset. Word 32 is not early enough
at -1,000 ppm, because a backward jump can move bit 256 into the word before.

Phase detector outputs of words decided before the jump are blanked, and so
are those of the next two words. Blanking must cover the two later words
because the 12-tap FIR still holds interpolants from before the jump.

1.4 Loop
--------

The loop is a PI filter on the per-word sum S of the Mueller-Muller outputs
(y and ŷ in FIR output LSBs). KP and KI are right shifts from the fixed
alignment given in the following table. The timing unit must use the same
alignment for the shift values of this note to apply.

=================  =========================================  =========================
Path               Step per word                              Gain at the chosen shift
=================  =========================================  =========================
phase              S · 2^-(10 + KP) sample                    0.026 per word at KP = 6
frequency          S · 2^-(18 + KI) sample per bit            2.0e-4 per word² at KI = 8
=================  =========================================  =========================

The gains in the last column use the measured detector slope of about 1,700
per T per word on random data (about 1,900 on the preamble).

1.5 Settings
------------

The settings that gave the best lock count are listed below.

=====================  ===============  ================================================
Setting                Value            Register or model constant
=====================  ===============  ================================================
DFT span               16 to 256 bits   ACQ_DFT = 0x01000010
sub-window             16 samples       fixed in the timing unit
delay to the Farrow    13 clocks        fixed in the timing unit
acquisition gains      KP 6, KI 8       LOOP_GAINS[7:0] = 0x86
tracking gains         KP 7, KI 12      LOOP_GAINS[15:8] = 0xC7
gain switch            1,024 bits       ACQ_TRACK = 0x400
ZPS trim               0                ZPS_TRIM = 0x00
blanking               jump plus 2      words after the jump, fixed in the timing unit
=====================  ===============  ================================================

2. Model Conditions
===================

The channel is the project's readback model with PW50/T = 2, the 8 16 8
target and the trained 12-tap FIR. The floating-point detector was run again
to place the operating point. It gave BER 1e-3 at 23.46 dB with 200,000 bits
per point (``floatmodel.py --snr 22.5:25:0.5``) and at 23.56 dB with
1,000,000 bits per point (``floatmodel.py --snr 23:24:0.25 --bits 1000000
--seed 2``). The model runs at 23.6 dB.

Each trial is one fragment with a 256-bit preamble, the 16-bit mark 0xA1B7
and 4,096 random data bits. The sampling phase, the lead, the data and the
noise are drawn from the trial's seed. The NCO runs at ω_nom = 1.0012 and the
medium at ω_nom(1 + ppm · 10^-6). The tables of sections 5 and 6 use
seeds 1 to 100, and ``acq_check.py`` uses seeds 5001 to 5100.

The following are modelled exactly: the clock of every NCO decision, the
18-clock loop latency as a delay of 18 words, the repacking into words of P
interpolants, blanking, the gain switch by the word's bit count and the
cubic Lagrange Farrow. The frontend is ideal (trained gain, no DC), the FIR
is fixed with LMS off, and the NCO, Farrow, FIR and loop filter are in
floating point. The CORDIC and the 8-bit frontend output are modelled only
with ``--cordic 12``, which leaves the lock counts within one trial.

The phase error of a bit is the time of its interpolant less the bit's true
instant. The static offset is the mean error over the data field of the
trial. A trial is locked when, with that offset removed, every bit from
preamble bit 256 to the end of the data stays within ±0.10 T and no bit is
slipped. Jitter is the RMS of the same error over the data field.

3. Timeline at P = 8
====================

The timeline below counts clocks from the first clock in which
``rd_gate_i`` is high (``acquisition.py --timeline``).

=====  =========================================================================
Clock  Event
=====  =========================================================================
0      ``rd_gate_i`` high, word 0 at ``adc_i``. The NCO runs open at ω_nom
4      word 0 at the frontend output
6      first DFT word (word 2, bit 16)
17     word 0 at the Farrow input after the delay line, first NCO decision
35     last DFT word (word 31, bit 255)
37     last sub-window sum registered
43     last sub-window phase out of the CORDIC
48     unwrap, fit, extrapolation and scaling done. Phase jump and frequency
       preset in the NCO decision for word 31. Loop closed
50     first NCO decision of a word that is not blanked (word 33)
68     first correction from an unblanked word
145    first NCO decision of a word at bit 1,024 (tracking sideband)
163    first correction with tracking gains
=====  =========================================================================

The estimator takes 13 clocks from the last DFT word to the jump: 2 for the
DFT, 6 for the CORDIC at two iterations per clock and 5 for unwrapping,
weighting, accumulation, extrapolation and scaling. The delay line adds 13
clocks to the latency from the ADC to the AXI4-Stream port.

4. Measurement Site
===================

The jump must land on word 31. Measuring at the Farrow output puts the NCO,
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

5. Lock Statistics
==================

The table gives the lock statistics at the chosen settings and 23.6 dB
(``acquisition.py``). The peak is the largest error from bit 256 on with the
static offset removed.

==========  ========  ===========  ===========  ============  ===========  ============
Offset      Locked    Peak median  Peak max     Jitter mean   Jump error   Preset error
                      (T)          (T)          (T)           RMS (T)      RMS
==========  ========  ===========  ===========  ============  ===========  ============
+1,000 ppm  92/100    0.051        0.72         0.027         0.029        224 ppm
0 ppm       98/100    0.050        0.20         0.019         0.029        193 ppm
-1,000 ppm  97/100    0.050        0.73         0.020         0.031        201 ppm
==========  ========  ===========  ===========  ============  ===========  ============

The jitter mean includes trials that slipped. ``acq_check.py`` on its own
seeds found 93 and 91 of 100 locked at +1,000 and -1,000 ppm.

6. Residual Phase Error against SNR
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
required, the model locks 92 at +1,000 ppm and 97 at -1,000 ppm, and 93 and 91
on the check seeds. The jitter target is met by the locked trials with 1.9 %
of T against 3 %, so its margin is about 1.1 % of T.

The limit is the frequency measured on 240 preamble samples. Its error is
about 200 ppm RMS at this SNR whatever the true offset, which is why 0 ppm
fails too. The first correction from the loop lands 144 bits after the jump,
and until then the phase drifts with the frequency error. A trial with a
frequency error near 450 ppm passes 0.10 T before the loop has pulled it in.
Failing trials either stay near 0.1 to 0.2 T while the slow tracking
integrator removes the residual frequency or slip in the data field.

The following runs show what closes the target. Each ran 100 trials at
+1,000 and at -1,000 ppm with the settings of section 1.5.

=====================================  ===========  ===========  ==============
Change                                 +1,000 ppm   -1,000 ppm   Jitter mean
=====================================  ===========  ===========  ==============
none (23.6 dB, 256-bit preamble)       92/100       97/100       0.027, 0.020 T
SNR 26 dB                              100/100      100/100      0.015 T
SNR 28 dB                              100/100      100/100      0.013 T
512-bit preamble, DFT 16 to 512,       100/100      100/100      0.017 T
ACQ_TRACK 1,280, lock from bit 512
=====================================  ===========  ===========  ==============

The runs were ``acquisition.py --snr 26 --ppm 1000,-1000``, the same with
``--snr 28``, and ``acquisition.py --preamble 512 --dft 16,512 --track 1280
--ppm 1000,-1000``. The target is therefore met at 26 dB, 2.4 dB above the
operating point, or with a 512-bit preamble at 23.6 dB. SNRs between 23.6 and
26 dB and a shorter loop latency were not run.
