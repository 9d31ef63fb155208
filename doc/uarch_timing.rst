=====================================
Riffle-RDC Timing Recovery Unit
=====================================

1. Design
=========

``rfl_timing`` resamples the frontend output at the bit instants. An NCO
places the instants, a cubic Lagrange Farrow interpolator computes the
samples there, and a repacker groups them into words of P. A Mueller-Muller
phase detector on the equalizer's y and ŷ drives a PI loop filter that sets
the NCO step ω. At the start of every fragment a zero-phase start (ZPS)
measures the preamble phase and frequency on the frontend output and
corrects both in one clock, after which the loop closes. Two measured
factors can scale the loop's correction, an SNR factor taken on the preamble
and a pattern factor taken over blocks of data (section 3.9).

The unit is built from the modules below.

====================  ==========================================================
Module                Function
====================  ==========================================================
``rfl_timing``        input register, 16-word input delay, loop state, gear
``rfl_tim_zps``       DFT, CORDIC use, clean set under ``hold``, jump
``rfl_tim_lsq``       least-squares line, reciprocal, preset, jump offset
``rfl_tim_cordic``    pipelined vectoring CORDIC, 11 iterations, 6 stages
``rfl_tim_subfilt``   Farrow sub-filters for every base sample (shift-add)
``rfl_tim_nco``       instant recursion over P + 2 candidates
``rfl_tim_horner``    lane select and three Horner multiply-add stages
``rfl_tim_repack``    3P-sample repacker, rate error
``rfl_tim_pd``        MM phase detector, blanking, normalization mantissa
``rfl_tim_loop``      PI filter, integrator, ω register
``rfl_tim_lock``      lock detector
``rfl_tim_snr``       preamble energy and DFT total, SNR code per fragment
``rfl_tim_pattern``   slope table, block sum, pattern code
``rfl_tim_norm``      combined code register, shift fold
====================  ==========================================================

``rfl_tim_pd`` and ``rfl_tim_pattern`` take the four target level sums from
``rfl_target_levels`` of ``rfl_pkg``, and ``rfl_tim_snr`` and
``rfl_tim_pattern`` take their log code from ``rfl_log_code`` of the same package.

2. Ports
========

The ports follow the unit conventions. They are listed in the table below.

==============  ===  ============================  ==============================================
Port            Dir  Type                          Description
==============  ===  ============================  ==============================================
``valid_i``     in   logic                         frontend word valid, high every cycle
``data_i``      in   [P-1:0][7:0]                  frontend samples at Ts, signed
``side_i``      in   ``rfl_side_t``                frontend sideband
``cfg_i``       in   ``rfl_run_cfg_t``             run configuration
``eq_valid_i``  in   logic                         equalizer word valid
``eq_y_i``      in   [P-1:0][7:0]                  equalizer output y, signed
``eq_yhat_i``   in   [P-1:0][7:0]                  slicer decision ŷ, signed
``eq_side_i``   in   ``rfl_side_t``                sideband of the equalizer word
``taps_i``      in   [15:0][9:0]                   current FIR taps, signed 2.8
``valid_o``     out  logic                         word of P interpolants
``data_o``      out  [P-1:0][7:0]                  interpolants at the bit instants, signed
``side_o``      out  ``rfl_side_t``                sideband, section 3.4
``lock_o``      out  logic                         lock, section 3.7
``rate_err_o``  out  logic                         one-cycle pulse, repacker overflow
==============  ===  ============================  ==============================================

``valid_i`` must be high in every cycle after reset, which an assertion
checks. The phase detector, loop filter, ZPS and lock detector use only the
fields of ``cfg_i`` named in section 3.

3. Arithmetic
=============

3.1 NCO
-------

ω is unsigned 2.24 in samples per bit. The phase register ``nco_phase_q``
(unsigned 2.24) holds the position of the next instant in samples from lane 0
of the word at the NCO. Each cycle the candidates

``c_k = nco_phase_q + k·ω - P + J``,   k = 0 .. P + 1

are formed with one adder each from the registered steps ``k·ω - P + J``,
where J is the phase jump (section 3.8) in the one cycle it applies and zero
otherwise. The instants of the word are the candidates with ``c_k < 0``, in
order. The first candidate with ``c_k >= 0`` becomes the next phase. Every
candidate below zero gives at most P + 1 instants, and the next phase is then
zero. This case needs ω below P/(P+1) and is not supported.

Instant k lies at ``c_k + P`` samples. Its base sample is ``floor(c_k) + P``
(from -1 to P-1) and μ is bits 23:16 of ``c_k`` (truncated).

3.2 Farrow interpolator
-----------------------

For base sample m, with d, a, b, e the samples m-1, m, m+1, m+2, the cubic
Lagrange polynomial is ``c0 + c1·μ + c2·μ² + c3·μ³`` with

* ``c0 = a``
* ``c1 = b - a/2 - d/3 - e/6``
* ``c2 = (d + b)/2 - a``
* ``c3 = (e - d)/6 + (a - b)/2``

c1, c2 and c3 are rounded half up to 1/2 LSB. C1, C2 and C3 (the rounded
values in units of 1/2 LSB) never exceed ±510, so they fit 10 bits with no
saturation. The rounding of the thirds is exact: ``round(n/3)`` is computed
as ``floor((n + 385)·683 / 2048) - 128``. With μ = M/256 the three Horner
stages are

* ``V3 = sat10(floor((C3·M + 256·C2 + 128) / 256))``
* ``V2 = sat10(floor((V3·M + 256·C1 + 128) / 256))``
* ``y  = sat8(floor((V2·M + 512·c0 + 256) / 512))``

where V3 and V2 are in units of 1/2 LSB and ``sat10`` limits to -512 .. 511.
Each stage is one 10x9 signed multiply and one add. The sub-filters run on
the sample stream, one set per base sample, and base -1 of a word reuses
base P-1 of the word before.

3.3 Repacker
------------

The repacker holds up to 2P interpolants and takes up to P + 1 more each
cycle. A word leaves whenever P are present. When the held and new
interpolants exceed 3P the newest are dropped, and ``rate_err_o`` pulses if
the dropping word is inside a fragment. It pulses at most once per fragment
(the flag clears at the NCO word that carries ``rise``).

After reset the repacker holds fewer than P interpolants between words. An
overflow leaves it holding 2P, and because the NCO keeps its ω below 1
through the gap that follows, the next fragment would start full. Its first
word with P + 1 interpolants (a backward jump, or loop noise at ω = 1) would
then overflow again and abort a read at the correct rate. The word that
carries ``rise`` therefore takes in only the held interpolants beyond whole
words (the fill modulo P), and the newest whole words are dropped. With at
least two words of ``rg`` low before the rise, the dropped interpolants all
come from those words. Whole words are dropped so that every later
interpolant keeps its lane. The mask sits on the upper fill bits, one gate
in front of the merge.

3.4 Output sideband
-------------------

A word takes the sideband of the input word of its first interpolant, except
``rise``, which is set on the first output word with ``rg`` high after a word
with ``rg`` low. The input word that carries ``rise`` may give P-1 or P+1
interpolants, so its rise could otherwise be lost or doubled. Fragments must
be separated by at least two words with ``rg`` low. A drop of whole words at
the rise (section 3.3) counts as a word with ``rg`` low, because the dropped
interpolants may never have led an output word.

3.5 Phase detector
------------------

Per lane ``z_k = y_k·ŷ_(k-1) - y_(k-1)·ŷ_k``, where lane 0 pairs with the
last lane of the previous equalizer word. The word error is the sum over the
P lanes (21 bits). It is positive when the instants are early. A word error
is used only when the word has ``rg`` set, ``hold`` clear, is settled and is
not blanked after a hang-up move (below). A
word is settled when it and the word before it hold only instants produced
from the jump on (section 3.8). The first settled word of a fragment is
counted from ``rise`` at the output, and returning equalizer words are
counted from their own ``rise``, so the blanking needs no tag on the word.

The detector does not take the slicer decision as it is when y lies
exactly midway between two level magnitudes. The slicer gives such a y the
smaller magnitude. Because y is an integer and the levels of the reset
target are multiples of 16, this happens to about 4 % of the samples at
23 dB, and the bias toward the smaller level cuts the slope of the S-curve
by about a fifth and its value at 0.3 T by a third to a half (section 8.5
of the Timing Acquisition Note). A lane is a tie when ``|y| > |ŷ|`` and ``2|y| - |ŷ|``
equals one of the four level magnitudes ``|G0 + G1 + G2|``,
``|G0 + G1 - G2|``, ``|G0 - G1 + G2|`` and ``|-G0 + G1 + G2|``. A tie takes
y itself as its decision in both of its products, which is the mean of the
two levels it lies between. The magnitudes are registered from ``cfg_i``,
and the tie test sits in front of the products, so it adds no latency.

With TIM_NORM.PD_MASK set, a lane whose level pair has the TIM_SLOPE weight 0
is left out of the word sum (section 10.8 of the Riffle-RDC Interface
Datasheet). The detector forms the slots of the lanes from ``eq_yhat_i`` in
the same way as ``rfl_tim_pattern``, with the first matching level
magnitude and index 3 for none. A tie is therefore masked by the pair of the
slicer's smaller level, although its products use y. The floating-point
model slices a real y, which never lies exactly between two levels, so it
needs no tie rule and masks the same pairs. A 64-bit flag vector (PD_MASK
and a zero weight) is registered from ``cfg_i``, the first stage reads the
flag of each lane's pair beside the products, and the second stage zeroes
both products of a flagged lane ahead of the pair sums. The slot match and
the 64-to-1 read are shallower than the tie test and the multiply beside
them, and the zeroing is a gate in front of the pair adds, so the loop keeps
its 16 clocks. The slacks of the unit with the mask are given in section 3.9.

After a zero jump the loop can close more than about a quarter bit from the
bit centre. On the 2T preamble the slicer then decides (L, 0, -L, 0), every
pair of that sequence has the TIM_SLOPE weight 0, and the masked word sum is
exactly 0, so the loop would stay there until data arrives. The hang-up
detector watches the slicer levels ``eq_yhat_i`` of the used words. A lane
keeps the pattern when its level is the negated level two lanes back and is
zero exactly when the level before it is not, with the last two levels of
the previous valid word ahead of lane 0. A word is hung when more than a
quarter of its lanes keep the pattern (3 of 8, 2 of 4). Near the lower edge
of the dead zone the small samples lie just under the slicer threshold, so on
a clean channel as well many of them are decided as levels, and each such
decision breaks up to three lanes. Each zero level votes +1 when its y has
the sign of the level before it and -1 otherwise.

While ``gear_zero_q`` is set, the span opens at the first used word and
counts that word and every later valid word of the fragment in
``hang_span_q``, up to 32/P + 1 words. ``hang_count_q`` counts the hung used
words of the span and ``hang_vote_q`` adds their votes. The third hung word
raises ``hang_o`` for one clock with ``hang_late_o`` set when the votes sum
above 0. ``hang_done_q`` is set by the move or by the last word of the span,
so a fragment has one span and one move at most. A run that completes later
would land the move in the sync mark or the data field, where it slips the
bit index, so the span closes on a fixed word count instead of waiting.

``rfl_timing`` registers 5/8 and 3/8 of ω (two shifts and an add each) on
every clock and feeds the NCO's jump input with the one that ``hang_late_o``
selects. The move therefore takes ω one clock old, and the shift-add stays
off the NCO's step path. Either move is later, which lands a phase of 1/4 to
1/2 bit on either side within 1/8 bit of the centre and never gives a word
more than P + 1 instants. The move reaches the NCO 13 clocks after the NCO
decision of the last hung word, so up to 12 equalizer words after it were
interpolated before the move and one more can mix both sides. The detector
therefore leaves the next 16 valid words out of the loop and the pattern
block. The gains stay at KP_TRK and KI_TRK. A fragment with a fitted or a
phase-only jump never sets ``gear_zero_q`` and has no move.

3.6 Loop filter
---------------

The gear follows the words into the phase detector. Their valid and
``rise`` flags are delayed to the detector's second stage, where a counter
counts P bits per word from the word with ``rise`` (bit 0) and the shifts of
the word are registered, so they reach the loop filter in the cycle that
carries the word's sum. The sum of a word whose first bit is bit b takes the
acquisition gains (KP_ACQ, KI_ACQ) while b < ACQ_GEAR, and from there the
gains are geared down in steps of 256 bits. Step n = 1 + floor((b -
ACQ_GEAR)/256) uses

* ``Ki = min(KI_ACQ + n, KI_TRK)``
* ``Kp = min(KP_ACQ + floor(n/2), KP_TRK)``

until both shifts equal their tracking values, which are then held to the
end of the fragment. Raising Ki by two for every step of Kp keeps the
damping of the loop, so no step leaves a large phase transient. The gear
returns to the acquisition gains at the next ``rise``, and ACQ_GEAR = 0
starts the steps at the first word. The loop is open until the jump
(section 3.8), so in practice the acquisition gains run from the jump to
ACQ_GEAR. Note that a count at the input register would run 32 words ahead
of the word whose sum the loop takes and cut the acquisition gains short by
256 bits. With the reset gains (KP 5, KI 6 to KP 7, KI 10) and ACQ_GEAR of
640 bits the steps are KP 5 KI 7 from bit 640, KP 6 KI 8 from bit 896,
KP 6 KI 9 from bit 1,152 and KP 7 KI 10 from bit 1,408.

The two jumps without a fit of section 3.8 each set a flag that holds until
the next ``rise`` reaches the detector's second stage. After a phase-only
jump (``short_o``) the gear starts at step 1 (KP 5, KI 7 at reset). The
loop then starts at the right phase with no preset, and KI_ACQ + 1 slipped
fewer reads at frequency offsets in the model than KI_ACQ. After a zero
jump (``zero_o``) the gear holds KP_TRK and KI_TRK. The loop then starts
from an arbitrary phase, where the acquisition shifts overshoot through the
16-clock latency and the integrator can settle at a false frequency of
1,000 to 1,400 ppm. Either jump comes after the fragment's own ``rise`` has
reached the gear and before the next one, which an assertion checks, so a
flag always belongs to the fragment at the detector.

With err the word error, the loop filter computes

* ``freq += err · 2^(14 - Ki)`` in units of 2^-32, limited to ±2^-6
* ``prop  = err · 2^(14 - log2(P) - Kp)`` in units of 2^-24, limited to ±2^-7
* ``ω = ω_nom + freq + prop``, limited to 1/4 .. 4

ω is updated every cycle and ``prop`` is zero when no word error is used.
The word error arrives from the detector as (4 + frac)·err with two more
fraction bits (section 3.9), so both shifts of the filter are two smaller
than the exponents above, and a code of 0 gives the same ω bit for bit.
The integrator is cleared when a word with ``rise`` and ``first`` reaches the
NCO and is preset by the ZPS.

The proportional shift is 14 - log2(P) rather than the 11 of P = 8, so a word
error S moves the phase by S·2^-(10 + Kp) samples at every P. Because S sums
P lanes, the phase correction per bit is then the same at P = 4 as at P = 8,
as is the frequency step of S·2^-(18 + Ki) samples per bit. At P = 8 this is
the alignment of the floating-point acquisition model. The detector slope on random data falls
with the SNR because the slicer decisions feed it. With PD_MASK set the
model measures 1,580 per T per word at 23.6 dB and 2,684 at 30 dB with the
loop open (``acquisition.py --slope``), against 1,366 and 2,969 with it
clear. The loop gains that follow are listed below,
the frequency gain counting the P = 8 bits of a word.

=======  ==================  ==================  ====================  ====================
Shift    Phase gain          Phase gain          Frequency gain        Frequency gain
         23.6 dB (Kp)        30 dB (Kp)          23.6 dB (Ki)          30 dB (Ki)
=======  ==================  ==================  ====================  ====================
5        0.048               0.082               1.5e-3                2.6e-3
6        0.024               0.041               7.5e-4                1.3e-3
7        0.012               0.020               3.8e-4                6.4e-4
8        0.0060              0.010               1.9e-4                3.2e-4
9        0.0030              0.0051              9.4e-5                1.6e-4
=======  ==================  ==================  ====================  ====================

The decision-directed S-curve of the detector peaks at about ±0.2 T and
falls to near zero beyond about ±0.35 T. A residual frequency error after
the preset makes the phase drift for about 20 words (blanking and loop
latency) before the first correction arrives. The pull-in that results is
given in section 8.3 of the acquisition note.

3.7 Lock detector
-----------------

The metric is ``min(|err| / 16, 255)``, where err is the word sum after the
mask of section 3.5. The masked lanes carry no phase information, so the
lock metric then follows the same error as the loop, and no second sum of
the unmasked lanes is needed. It is averaged as
``avg += metric - avg/8`` with 3 fraction bits. ``lock_o`` is set once the
average has stayed below LOCK_THRESH for more than LOCK_COUNT used words and
cleared by a used word at or above it, or by a returning ``rise``.

3.8 Zero-phase start
--------------------

The DFT runs on the undelayed input words. I and Q of a word are
``x0 - x2 + x4 - x6`` and ``-x1 + x3 - x5 + x7``, summed over sub-windows of
16 samples. The window starts at the first word with ``dft`` and holds K
sub-windows, where K is the number of whole sub-windows in
ACQ_DFT_END - ACQ_DFT_START bits, at most 32. With fewer than two
sub-windows the ZPS does not run and the loop stays open for that fragment.

The CORDIC gives each sub-window phase in units of 2^-16 turn. Phases are
then handled in bit periods (UI), four times the angle modulo 1. The line
is fitted over a run of S sub-windows. Without ``hold`` the run is the whole
window (S = K). The sub-window phases φ_i are unwrapped from the first one
of the run, and two running sums are kept so that no multiply is needed per
sub-window: A = Σ φ_i and B = Σ A_i over all but the last partial sum. The
least-squares line through the phases then has the first moment
2N = (S - 1)·A - 2B = Σ (2i - S + 1)·φ_i. The centre phase, taken at sample
8S - 1/2 of the run, is ``u_c = A / S`` and the slope is
``ρ = 2N · 6 / (16·S·(S² - 1))`` UI per sample.

The constants 1/S and 96/(S(S² - 1)) (the second in 2^-24 UI) are held in
tables indexed by S, and 96(8S + 16g + 1 - P)/(S(S² - 1)) in a table
indexed by S and by the number g of sub-windows between the run and the end
of the window. Each entry is a 10-bit mantissa and a right shift, which
limits its relative error to 2^-10. A product of a 30-bit value and a
mantissa is formed as three 10-bit chunk products in one clock and summed
in the next. Every unwrap step is below half a bit, so abs(2N) stays below
2^29, which an assertion checks. The solve (``rfl_tim_lsq``) is listed in
the following table, in clocks after the last word of the window was on
``data_i``.

=====  ====================================================================
Clock  Step
=====  ====================================================================
12     (S - 1)·A as two 13-bit chunk products, expected phase
13     2N, extrapolation constant of S and g read from its table
14     moment passed on (moment of a clean set summed, see below)
15     chunk products of 2N and A with the three constants
16     chunk sums
17     rounded shifts: ρ, ρ·(8S + 16g + 1 - P) and u_c, NCO term
18     offset e - τ, frequency preset value, fire: jump computed from τ
20     jump applied at the NCO
=====  ====================================================================

The expected phase is ``u_exp = -1/2 + 4(arg G - arg H) + ZPS_TRIM/256`` UI,
with G = (g0 - g2) - j·g1 and H = Σ w_i·exp(-jπi/2), both put through the
same CORDIC. Tap i is taken to weight the sample i bits before the newest.
H is formed from the four class sums c_k of the taps with i ≡ k (mod 4) as
``(c0 - c2) + j·(c3 - c1)``. Each class sum is a signed 13-bit value, and a
negative one is sign-extended into the CORDIC input.
The error of the NCO lattice at the first instant of the jump cycle is

``e = τ + u_c - u_exp + ρ·(8S + 16g + 1 - P) + 2P·(ω - 1)``   (modulo 1)

where τ is ``nco_phase_q`` two cycles before the jump. The jump is ``J = -e``
in [-1/2, 1/2) and the integrator is preset to ``1 - ρ - ω_nom``, limited
to ±2^-6. ω takes the preset value in the same cycle as the jump. The terms
left out (ρ·(τ - 1/2), the second order of ω - 1 and the instant count over
the last two cycles) stay below 2·abs(ω - 1) UI.

An asperity corrupts the phase of every sub-window it touches. The frontend
sets ``hold`` from the word that brings a run of words over its threshold
to TA_ASSERT, and an asperity that starts late in a word can leave that
word under the threshold, so a sub-window is dirty when ``hold`` is set on
one of its words or on one of the four words after it (``TaLookahead``), the
reset TA_ASSERT. Words are still watched for four words past the window. The
dirty marks of a sub-window are complete six clocks before its phase reaches
the sums, provided ``valid_i`` stays high, and an assertion checks that no
mark arrives late. A dirty phase is left out of the sums, and the next clean
phase is unwrapped from the clean one before the gap. The longest clean run
and the last clean sub-window c are still tracked. A run shorter
than 6 sub-windows gets no preset, and the loop closes at ω_nom. With a
run of 2 to 5 the jump is phase-only. The least squares unit then takes c
alone (S = 1, the mean scale 1, no slope) and replaces the fitted
extrapolation by ``(1 - ω_nom)·(16g + 9 - P)`` with g = K - 1 - c, which
carries φ_c to the jump at ω_nom. The last clean phase is used because it
lies nearest the jump, so a frequency offset moves it least. Below a run of
2 the jump is zero. ``rfl_tim_zps`` pulses ``short_o`` or ``zero_o`` with
the jump for the gear (section 3.6). The model found no gain from also
marking the words after ``hold`` falls, so they are not marked.

A window that is not fitted is measured once more before either of those
jumps is taken. The marks of the last sub-window are complete at the fifth
word after the window, and in that word the unit decides from the marks
alone whether the window holds a clean run of six or none at all. If it
holds neither and the second window of the interface datasheet (section
10.6) has six sub-windows or more before SYNC_WIN_START, the solve of the
first window is dropped and that word starts the second window, with the
counters, marks, sums and moments cleared as at a first start. Phases of the
first window still in the CORDIC are dropped by their tag. The second
window is solved like a first one, and its jump comes at the same latency
after its own last word, which the delay line into the interpolator covers
as it does for the first. A first window that is used as it is, because the
second would be too short, keeps the rules above.

With a dirty sub-window in the window, one line is fitted through every
clean sub-window. With y = K - 1 - i counted back from the last sub-window,
A the sum of the clean phases and B the sum of A over every sub-window
before the last, the first moment is n·Σiφ - Σi·Σφ = Σy·A - n·B and the
determinant is D = n·Σy² - (Σy)², over the n clean sub-windows. The slope is
``ρ = 16·(Σy·A - n·B) / D``, in 2^-24 UI per sample from phases in 2^-16 UI,
the centre phase is ``u_c = A / n``, and the centre lies
``(16·Σy + (9 - P)·n) / n`` samples before the jump, which gives
8S + 1 - P for a whole window.

n, Σy, Σy² and that numerator E depend on the dirty marks alone. Each
sub-window adds to them four words after its end, once its marks are
complete, so they are final at clock 7, eight clocks before the fit reads
its scales. A pipeline of five clocks beside the solve forms the two scales
in that time, as listed in the following table.

=====  ====================================================================
Clock  Step
=====  ====================================================================
7      n·Σy², (Σy)², E times the mantissa of 1/n as two chunk products
8      D, and the distance E/n in samples with 4 fraction bits
9      leading ones of D and of the distance, 10-bit mantissas
10     reciprocal of the mantissa of D read from its table
11     reciprocal times the distance mantissa
12     slope scale 1024/D and the extrapolation scale, each a 10-bit
       mantissa and a shift, ready from clock 13
=====  ====================================================================

The reciprocal table holds 2^19/(f + 1/2) for the 512 mantissas f of 10 bits
with the leading one, and like the tables of S it is read by
compare-and-select. With D and the distance truncated to 10 bits and the
table rounded, the slope scale stays within 2^-9 of its value and the
extrapolation scale within about 2^-8, against 2^-10 for the tables of S.
The unit testbench compares the fitted slope with a floating-point fit of
the same sub-windows. The moment is summed from 9-bit chunks of A and B, at
clock 12 as six chunk products, at clock 13 as three differences and at
clock 14 as one sum, and 6 of its bits are dropped so that it fits the
30-bit chunk products. The extrapolation shift may be negative, and the term
is then shifted left.

The fit is pipelined rather than built on a serial divider because the jump
must keep its clock. The jump takes effect on the last word of the
preamble, so a jump about 20 clocks later would fall in the sync mark and
the first data bits, and the bits ahead of it would be sampled with the
phase error of the open loop. The determinant is known seven clocks before
the fit needs it, which leaves room for a table read, and no clock is added
to the solve. Every stage holds at most one product, the widest being 6 by
14 bits (n·Σy²), or at most two adds. A window with no dirty sub-window
takes the tables of S as before, and its jump and preset are unchanged.

Until the frontend took its loops back to their values from before an
asperity (section 1.8 of the frontend and equalizer note), an asperity ahead
of the jump left the DC estimate several ADC LSB off, and every read slipped
whatever the fit. In case ta_preamble_300 (64 bits of 60 LSB from preamble
bit 160, 20 reads at +1,000 ppm, 30 dB) no read slips, and the fit through
the longest run alone gave a preset error of 270 ppm RMS. Case
ta_preamble_236 (the same at 23.6 dB) finds every mark. With PD_MASK clear
it slipped in 1 of 20 reads (14 slips from bit 1,309 of read 0, preset
626 ppm off), and with the mask of section 3.5 no read slips. The longest
run alone gave 577 ppm RMS and 4 slipped reads. The preset errors of both
cases at the present RTL are given in section 8.3 of the Riffle-RDC
Top-Level Test Plan (``make test-targets``). The floating-point model, which
carries no DC loop and passes the asperity to the DFT unchanged, gives the
figures below over 200 reads (``acquisition.py --trials 200 --ta-preamble
160,64,60 --pd-mask 0``, with ``--ta-fit run`` for the longest run). Every
clean sub-window adds the two sub-windows after the asperity to the 9 ahead
of it.

======  ======  =====================  =====================
SNR     Offset  Longest run            Every clean sub-window
(dB)    (ppm)   slipped, preset RMS    slipped, preset RMS
======  ======  =====================  =====================
30.0    +1,000  0, 251 ppm             0, 175 ppm
30.0    -1,000  0, 242 ppm             0, 152 ppm
23.6    +1,000  15, 459 ppm            2, 292 ppm
23.6    -1,000  16, 447 ppm            0, 261 ppm
======  ======  =====================  =====================

The jump applies to the last word of the window. One word later, a backward
jump at -1,000 ppm could move the first bit after the window into the word
before the jump. The DFT assumes ω_nom near 1 (within about ±0.5 %). The FIR
taps are read two cycles after the last sub-window has been summed.

3.9 Loop normalization
----------------------

The codes and their use are defined in section 10.8 of the Riffle-RDC
Interface Datasheet. This section describes how the unit forms them. Both
factors are measured outside the loop's recursion. The mantissa is applied
in the detector's third stage and the shift in the gains registered beside
it, so the loop keeps its latency of 16 clocks.

The SNR measurement runs beside the zero-phase start on the same input
words. The squares of the samples are taken in the clock that forms the DFT
word sums, then summed in groups of four, per word and over the window. The
ZPS passes its word sums and window flags to ``rfl_tim_snr``, so the energy,
the coherent I and Q totals and the word count cover exactly the samples of
the DFT. After the window the stages below run freely every clock, and the
result is taken at the ZPS fire. One set of three multipliers forms the
squares of the magnitudes of I and Q (split at bit 9) and the word count
times E (E in 10-bit chunks) in turn, one of them per clock. An assertion
checks that the pipeline has been quiet for at least 10 clocks at the fire.
The stages are listed in the following table, in clocks after the last
window word was on ``data_i`` (as in section 3.8), at the latest.

=====  ====================================================================
Clock  Step
=====  ====================================================================
3      I and Q totals and word count complete
4      magnitudes of I and Q
5      energy E complete
8      chunk products of the magnitudes and of E, each in its turn
9      upper partial sums
10     I², Q² and the word count times E
11     tone = 2(I² + Q²), N·E
12     noise = N·E - tone
13     L(tone), L(noise) by leading-one detection
14     snr, limited to 0 .. 255
15     gain code from the thresholds
18     code written at the ZPS fire
=====  ====================================================================

No product is wider than 10 by 10 bits. The code is held in one of two
slots chosen by a fragment parity. The parity on the input side flips at
each ``rise`` and clears the new slot, and the fire of a fitted first window
with no ``hold`` on its words writes it. A fragment that measures a second
window keeps the code 0. ``rfl_tim_norm`` keeps its own parity, which flips with
the ``rise`` word at the detector's second stage. The last words of a
fragment still in the loop therefore keep their code while the next
fragment is measured.

The pattern factor follows the phase detector's input. Its stages are
listed in the following table, in clocks after the equalizer word.

=====  ====================================================================
Clock  Step
=====  ====================================================================
1      slots of every lane, table weights, sums of four lanes
2      block sum S and block word count
3      L(S), S = 0
4      pattern code
=====  ====================================================================

The pattern code of a block is out in clock 4 after the block's last word,
and ``rfl_tim_norm`` registers the combined code one clock later. A word is
in the detector's third stage in clock 2, so the new code reaches the word
sums from the third word after the block's last one. Taking the code one
clock earlier would put the pattern unit's log, subtraction and limits, the
code sum and its limits, and the operand selection in front of the word sum
in a single stage. A ``rise`` word travels the same stages and clears the
code in clock 4. L(R) + 2 is registered from the
configuration every clock. The counted words are those that the detector
marks as used (``use_o`` of ``rfl_tim_pd``), so blanked and frozen words are
left out in the same way as in the loop.

``rfl_tim_norm`` adds the codes, limits the sum and registers it, every
clock. The two low bits (frac) select the operands of the detector's third
stage, which forms (4 + frac) times the word sum exactly. Each lane pair p
enters as 4p plus 0, p or 2p, or as 8p minus p, so the stage sums P
operands in one carry-save tree and one carry-propagate add, against P/2
for the plain word sum. The shift is folded into the geared gains in the
clock the gear computes them, and the folded gains are registered with the
word sum. The fold is a 6-bit subtraction and limit behind the gear's 6-bit
addition. With both enables clear the code is 0, the scaled sum is four times
the word sum and the loop filter drops the two bits exactly, so the loop and
its results are the same as without the normalization. The lock detector
keeps taking the word sums before scaling.

Each of the three modules was also mapped alone onto the ASAP7 cells at the
slow corner (RVT SS, 2,500 ps, ideal clock, no wires, inputs taken as
register outputs) and timed with OpenSTA, outside ``make synth``. The worst
setup slack was 430 ps in ``rfl_tim_pattern``, on the path from a decision
through the slot match and the table read to the four-lane sum, 660 ps in
``rfl_tim_snr`` and 1,042 ps in ``rfl_tim_norm``, the last with the former
normalization stage in front of the loop filter. ``rfl_tim_pd`` with the
mantissa in its third stage was mapped by the flow's synthesis step alone
(``RFL_UNIT=rfl_tim_pd``) and timed in the same way. The worst setup slack
into the scaled sum was 1,164 ps, and 1,306 ps from the code bits. The plain
word sum had 1,159 ps and the lane pairs of the second stage, whose four
16-bit operands are the two adds of the stage rule, had 1,097 ps. The gear's
path through the shift fold was not timed. With the lane mask of section 3.5
the same run gives 985 ps into the plain word sum, 1,086 ps into the scaled
sum, 1,138 ps into the lane pairs behind the zeroing, 1,016 ps into the
products and 1,613 ps into the lane flags. These mappings were run once by
hand, and no make target repeats them.

At ±1,000 ppm the preamble tone turns by about 0.38 rad over the reset
window of 240 samples. About 1.2 % of its power then falls outside the
coherent total, so the measure cannot exceed about 19 dB (snr 102) at that
offset, whatever the noise. The unit testbench reads 102 on noiseless
preambles at both offsets and 136 to 138 at ω = 1 with noise at about
26 dB.

The target cases run at ω_nom 1.0012, so +1,000 ppm puts the tone about
2,200 ppm off a quarter of the sample rate, where it turns by about 0.83 rad
over the window. A trace of a scratch build, run once and repeated by no
make target, read snr 52 to 54 there at 30 dB without an asperity, below
the first reset threshold of 56, so the SNR code was 0. At ω = 1 the same
build read 71 to 74 (code -3 and -4). The SNR factor therefore left the loop
gain unscaled in every traced read at that offset, with or without an
asperity. The floating-point model reads 48 to 57 at that offset and 30 dB,
so some of its reads reach the first threshold there (section 9.2 of the
Timing Acquisition Note).

4. Latency and timeline
=======================

A word on ``data_i`` reaches the NCO 20 cycles later, 16 of them in the
input delay. The NCO to word out latency is 6 cycles. The loop latency, from
an NCO decision to the first NCO cycle that uses the correction, is 16
cycles with a 5-cycle equalizer (budget 18). It is made up of 6 in the unit,
5 in the equalizer, 3 in the phase detector, 1 in the loop filter and 1 for
the registered steps. It is the same with either normalization factor on.

The following table gives the acquisition at P = 8 with the reset values of
the acquisition registers. Cycle 0 is the cycle in which the word with
``rise`` is on ``data_i``. The bit count is that of the word on ``data_i``,
or of the word at the NCO where noted.

=====  ==========================================================================
Cycle  Event
=====  ==========================================================================
0      word with ``rise`` on ``data_i``
2      first ``dft`` word (bit 16), start of sub-window 0 of K = 15
12     sub-window 0 phase out of the CORDIC
20     ``rise`` word at the NCO, integrator cleared on a ``first`` fragment
31     last ``dft`` word (bit 248)
34     sub-window 14 summed, into the CORDIC
35     G into the CORDIC
36     H into the CORDIC (taps sampled)
40     sub-window 14 phase out
42     running sums complete, arg H out
43     (K - 1)·A products and expected phase
47     centre phase, slope and extrapolation
48     phase and NCO terms, frequency preset value
49     offset e - τ ready, fire: ω preset, jump computed from τ
51     jump applied at the NCO to the word of bit 248
57     first output word of post-jump instants only (approximate)
67     first ω update from a settled word (approximate)
68     first NCO cycle using it (word of bit 384)
100    word of bit 640 (ACQ_GEAR) at the NCO
115    first gear step (KP 5, KI 7) in the loop filter (approximate)
211    last gear step (KP 7, KI 10) in the loop filter (approximate)
=====  ==========================================================================

5. Probe signals
================

A testbench reads the sampling phase through the signals below, all in
instance ``u_nco`` of ``rfl_timing``. The word at the NCO in a cycle with
``valid_i`` set is the one that was on ``data_i`` 20 cycles before.

=================  ==================  ===============================================
Signal             Type                Meaning
=================  ==================  ===============================================
``valid_i``        logic               a word is at the NCO this cycle
``nco_phase_q``    unsigned 2.24       next instant, samples from lane 0 of the word
``inst_pos[k]``    signed, 2^-24       position of candidate k, samples from lane 0
``inst_count``     unsigned            number of instants in the word (first candidates)
``nco_omega_q``    unsigned 2.24       ω used by the candidates this cycle
``step_jump_q``    logic               the ZPS jump is applied this cycle
=================  ==================  ===============================================

6. Verification
===============

The unit testbench (``make unit-timing``) runs at P = 8 and P = 4. Its
reference for every interpolant is an independent model that builds the
Lagrange basis from the nodes -1, 0, 1, 2, forms the exact coefficients and
applies the rounding of section 3.2. The results at P = 8 are listed below.

==============================================  ============================================
Check                                           Result
==============================================  ============================================
Farrow, open loop, ω 1, 1.0012, 1.37, random    bit-exact, instants from i·ω in the testbench
Farrow, closed loop, all ZPS runs               bit-exact, including the jump cycle
Rate error at ω 0.998                           one pulse in the fragment
Restart after a rate error: a fragment at ω     one pulse in the first fragment, none in
0.995, then one at ω 0.9995 (4,000 bits each)   the second, at most P held after its rise
                                                word (none held at P = 8 and P = 4)
FIR angle arg H, every ZPS run                  within 24 of atan2 of the taps in 2^-16
                                                turn (2 at the reset taps)
ZPS with negative tap class sums, ω = 1, 2      error after the jump below 0.013 T, arg H
runs                                            -89.8° (FIR_TAP[C+1] and [C+2] at -1/256)
                                                and 90.2° (classes 0 and 1 negative)
ZPS at ω = 1, 8 initial phases                  error after the jump below 0.015 T
ZPS at ±1,000 ppm, 4 runs                       error after the jump below 0.003 T
ZPS frequency preset, every closed-loop run     within 20 ppm of ω (largest 12.4 ppm)
Slips after the jump, every closed-loop run     none, each instant samples the next bit
Pull-in of a preset forced ±750 ppm off         no slip, peak 0.15 T, within 0.03 T from
                                                400 clocks after the jump, ``lock_o`` set,
                                                expected failure at P = 4 with PD_MASK
                                                set: 0.067 and 0.071 T with the factors
                                                off, 0.114 and 0.119 T at reset, against
                                                the tolerance of 0.06 T
Hold over 1,600 to 4,000 data bits              error below 0.013 T, ``lock_o`` set
Gear steps, every closed-loop run               gear shifts registered with the sum of
                                                every used word against the rule of
                                                section 3.6 on the word's bit at the phase
                                                detector, acquisition, intermediate and
                                                tracking gains used
Phase-only jump, clean run of 2 (hold over      no preset, jump error within 0.04 T of
bits 64 to 224) and of 4 ending 11 sub-windows  (ρ_ref - 1 + ω_nom)·(16g + 9 - P) with
early (hold from bit 112), 3 runs               ρ_ref the reference slope of the clean set
                                                (0.001, 0.174 and 0.166 T), step 1 on 45
                                                to 48 used words
Gear after a zero jump (hold over the window)   KP_TRK and KI_TRK on every used word, 207
                                                sums at P = 8 and 396 at P = 4
Hang-up move after a zero jump, 4 runs: loop    move clock, side and size (3/8 or 5/8 of ω
closed 0.4 T late, 0.35 T early and, with       one clock old) against a reference that runs
Gaussian noise of 3.5 LSB on the samples, 0.3   the span rule of section 3.5 on the levels
T late at ω 1 with a 1,024-bit preamble, and    it feeds, the 16 words after it left out,
the zero-jump run above                         one move in each hang-up run (none and one
                                                in the zero-jump run at P = 8 and 4), then
                                                within 0.026 T from 150 clocks after the
                                                move and ``lock_o`` set at the end of the
                                                fragment. The noisy run at P = 8 fails the
                                                last check (a known issue), because its lock
                                                average reaches 131 against 128 at clock 369
                                                near the end of the fragment and ``lock_o``
                                                does not return
Phase detector, every used word                 word sum bit-exact against a reference
                                                with the tie rule and the mask of section
                                                3.5, 14,974 sums at P = 8 and 30,013 at
                                                P = 4, 185 and 173 with a tie (ties
                                                injected in one run), 56,018 and 44,709
                                                nonzero lane terms masked
Loop latency                                    16 cycles with both normalization
                                                factors off, and with both on at a
                                                combined code of 0 and of 3, budget 18
SNR measure and code, every ZPS run             bit-exact against a reference that sums
                                                the window samples, 28 fragments, 10 of
                                                them noisy, snr 69 to 255
Normalized loop inputs, 6 runs of 2 fragments   scaled sum, KP and KI of every used word
                                                bit-exact, 8,341 words
Pattern code, every block                       bit-exact, 134 blocks, codes 0 to 8
Limits of the codes                             combined code held at -32 on 528 words
                                                and at 31 on 459, 281 blocks with S = 0
Jump of 0.23 to 0.29 T on the 2T preamble at    one correction: landing within 0.004 T,
±1,000 ppm, loop closed at once, 4 runs         largest move over the next 32 words
                                                0.049 T against a quarter of the jump
==============================================  ============================================

A run with ``+pd_mask=0``, which no make target passes, gave word sums
bit-exact with PD_MASK clear (11,804 sums at P = 8 and 23,628 at P = 4), and
with the normalization off every earlier run gave the figures it had before
the normalization was added.

The input of the closed-loop runs is a 2T preamble of 320 bits followed by
random data, through a raised-cosine pulse (roll-off 0.5) shaped to the
target (8, 16, 8), with no noise. The equalizer model is an identity FIR and
an ideal slicer with a latency of 5 cycles.

The normalization runs add Gaussian noise of 0.4 to 3 LSB RMS to the samples
of each fragment, on random or maximum-run data (runs of 16 bits) at ω 1 and
±1,000 ppm. Each run holds two fragments of one read with different noise,
so both codes must restart at the second jump, and some have an asperity's
``hold`` on window words or on 24 data words. The reference in the
testbench computes the SNR code from the samples of the window, the pattern
code from the slicer decisions of the words that the loop takes, and the
scaled sum and shifts from the detector sum, the gear rule and a code that
takes effect three clocks after the block's last word at the detector
output. The run that drives the combined code to its limits slips 21 bits at
P = 8 and at P = 4 in its second fragment, at a gain of about 2^7.75 above
the gear, and is checked for exactness only. The table gives the figures at
P = 8. At P = 4 the same runs check 4,151 words and 66 blocks, with the
limits reached on 264 and 198 words and S = 0 in 133 blocks.

The top-level cases main_4k, offset_plus and offset_minus pass at the reset
TIM_NORM, with both factors and the lane mask on (``make test-top``).

Two copies of the unit were run once against the testbench at P = 8 and
failed it, one with the rounding term of the pattern code changed from 2 to
1 (9 errors) and one with I² formed with its upper chunk shifted by 17
rather than 18 bits (32 errors). No make target repeats these runs.

The single-correction check reads the instants from the probe signals of the
interface datasheet. At P = 4 the same runs moved the phase by at most
0.026 T after jumps of 0.33 to 0.38 T. A copy of the unit with the detector
outputs of the 16 words before the jump let through (``out_settled_i`` of
``rfl_tim_pd`` forced high) moved it by 0.28 to 0.34 T at P = 8 and 0.10 to
0.15 T at P = 4, and failed the check at both. No make target repeats that
run.

6.1 Top-level acquisition
-------------------------

The top-level testbench was run with the main scenario (four 4,096-bit
sectors, 288 to 352 preamble bits, PW50/T = 2, 30 dB) on seeds 5001 to 5040
with the reset loop gains. The DFT window of these runs is bits 64 to 192
(K = 8), which gave a frequency preset error of about 350 ppm RMS with the
earlier fit of two half sums. These runs predate the least-squares fit over
the whole span and the reset window of bits 16 to 256, and no make target
repeats them. A read fails when any bit is wrong. The results are listed
below.

=================================  ==========  ================================
Condition                          Passed      Failures
=================================  ==========  ================================
ω = 1, LMS off                     40/40
ω = 1, LMS_MU 15                   39/40       one isolated bit error, no slip
ω_nom 1.0012, +1,000 ppm, LMS off  39/40       slip, preset error -967 ppm
ω_nom 1.0012, -1,000 ppm, LMS off  39/40       slip, preset error +846 ppm
=================================  ==========  ================================

Before the gear shift and the proportional alignment, the same runs at ω = 1
passed 32/40 with LMS off and 31/40 with LMS_MU 15, and every failure with
more than two wrong bits was a cycle slip.

6.2 Loop at the operating point
-------------------------------

The lock cases of the target set (100 reads at ±1,000 ppm from ω_nom
1.0012, 256 preamble bits, random data, 23.6 dB) were compared with the
floating-point acquisition model on the same settings, with the former
acquisition gains KP 6 and KI 7 (LOOP_GAINS 0x9776)
(``acquisition.py --trials 100``). A read is locked when it does not slip and
its peak error from bit 256 on stays within 0.1 T. The results are listed
below.

==========================  ==========  ==========  ==========  ==========
Figure                      RTL         RTL         Model       Model
                            +1,000 ppm  -1,000 ppm  +1,000 ppm  -1,000 ppm
==========================  ==========  ==========  ==========  ==========
Locked (of 100)             84          82          78          88
Slipped (of 100)            5           6           0           0
Jitter mean (T)             0.036       0.038       0.029       0.028
Preset error RMS (ppm)      222                     224         201
Word error RMS, tracking    284                     273
==========================  ==========  ==========  ==========  ==========

The detector noise and the preset error of the RTL match the model, and the
gains and latency follow the alignment of section 3.6. Every read that
slipped had a preset error of 342 ppm or more (342, 380, 556, -578 and
628 ppm), and its integrator had not pulled in by the end of the data field.
The model with the preset forced 350 ppm off slipped in none of 80 reads,
and 550 ppm off in 28 of 80, so the RTL pulls in slightly less far than the
model. Holding the data-mode AGC (AGC_MU_DD 15), the DC loop (DC_MU_DD 15)
or the LMS left 5, 3 and 5 reads of 100 slipped at +1,000 ppm, which is
within the scatter of the counts. Raising AGC_TARGET to the model's 1,024
lowered the jitter mean to 0.032 T and left 6 reads slipped.

Before the least-squares fit and the stepped gear-down, the same cases
locked 40 and 29 reads of 100 and about half of them slipped. The preset
error of the earlier fit was about 350 ppm RMS, so about a third of the
reads started with a preset error of 342 ppm or more.

At P = 4 the proportional shift was once fixed at 11, which gave half the
phase correction per bit of P = 8 at the same integrator gain. The lock cases
at P = 4 then locked 70 reads of 100 at each sign with 9 slipped. With the
shift of section 3.6 they locked 86 of 100, with 6 and 7 slipped, at the
former acquisition gains.

The lock cases of the present RTL, at the reset gains (LOOP_GAINS 0xA765),
the gear counted at the phase detector from ACQ_GEAR 640, the reset
normalization and the 16-clock loop, are run by ``make test-targets`` at
P = 8 and by ``make test-targets-long`` at P = 4 (lock_plus_p4 and
lock_minus_p4). Their lock counts are given in section 8.3 of the
Riffle-RDC Top-Level Test Plan.

7. Area
=======

The timing unit synthesizes to 105,662 cells in ``make synth``, 64.1 % over
its budget of 64,406 cells, the count of the first complete synthesis. The
growth comes from parts that were each added to remove a failure seen in
simulation:

* the zero-phase start's least-squares solve (``rfl_tim_lsq``), with its
  constant tables, chunk products, 32-bit sums and the fit through every
  clean sub-window after an asperity, whose reciprocal table and clean-set
  products take most of the cells added last. The solve removed the preset
  error that slipped reads at 30 dB, and the clean-set fit the slips after
  an asperity in the preamble,
* the loop normalization, that is the SNR code (``rfl_tim_snr``, mostly the
  squares and chunk products of its measure), the pattern code
  (``rfl_tim_pattern``, the eight 64-entry table reads) and the scaled word
  sum and lane mask of the phase detector, which removed the maximum-run
  slips,
* the phase detector's tie rule (four level magnitudes, and in each lane two
  absolute values, a difference, five compares and a decision multiplexer),
  which removed the slips of long reads at a frequency offset,
* the delay line into the interpolator, which grew from 11 to 16 words to
  cover the longer solve,
* the phase detector's hang-up detector and move after a zero jump, which
  takes the loop out of the detector's dead zone on the preamble, with the
  move's two registers and multiplexer into the NCO in the unit top level.

The cells of each submodule in the same run are given in the following
table.

=========================  ========
Submodule                  Cells
=========================  ========
Farrow (``u_horner``)      22,880
least-squares solve        21,971
phase detector             15,304
sub-filters                9,069
SNR code                   6,887
zero-phase start           5,544
pattern code               5,471
NCO                        5,390
CORDIC                     5,251
unit top level             3,168
repacker                   2,623
loop filter                2,104
total                      105,662
=========================  ========

The normalization's code register and gain fold sit in the unit top level.
