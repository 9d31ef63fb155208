#!/usr/bin/env python3
# =============================================================================
# acquisition.py : floating-point model of timing acquisition
# =============================================================================
"""Usage: acquisition.py [--snr DB] [--trials N] [--ppm LIST] [--site SITE] ..."""

import argparse
import math
import sys
from dataclasses import dataclass, replace

import numpy as np

from channel import adc, synthesize
from scenario import Fragment, Scenario, lay_out
from training import Training

# =============================================================================
# Pipeline, read format and targets
# =============================================================================

LANES          = 8
FRONTEND_DELAY = 4        # clocks, ADC word to frontend output
FARROW_DELAY   = 8        # clocks, NCO decision to interpolant word out
LOOP_DELAY     = 16       # clocks, NCO decision to its correction
DFT_DELAY      = 2        # clocks, word sum and sub-window accumulator
CORDIC_DELAY   = 6        # clocks, 12 vectoring iterations
FIT_DELAY      = 12       # clocks, unwrap, sums, least-squares scaling, extrapolation

PREAMBLE       = 256
SYNC_LEN       = 16
SYNC_PATTERN   = 0xA1B7
DATA_BITS      = 4096
PAD_BITS       = 64
LEAD_WORDS     = 16

OMEGA_NOM      = 1.0012
SNR_DB         = 23.6
LOCK_LIMIT     = 0.10
JITTER_LIMIT   = 0.03
MAX_RUN        = 16       # bits, longest run of equal bits the format allows

# hold comes on the word that brings an asperity's run to TA_ASSERT words over
# the threshold, and its first word can stay under it, so a sub-window is
# dirty when hold is set on one of its words or on one of this many words
# after it. The unit takes the reset TA_ASSERT of 4.
TA_LOOKAHEAD   = 4

# A window that is not fitted is measured again from the word after the
# look-ahead of its last sub-window, up to SYNC_WIN_START.
SYNC_WIN_START = 256

# The word sum enters the phase path with its LSB at 2^-KP_POINT sample and
# the frequency integrator at 2^-KI_POINT sample per bit, ahead of the shifts.
KP_POINT       = 10
KI_POINT       = 18

# After a zero jump the loop starts from an arbitrary phase, where the
# acquisition shifts overshoot. The gear then starts this many steps in,
# enough to reach any tracking shift.
ZERO_STEP      = 30

# Gear start after a phase-only jump (clean run of 2 to 5 sub-windows)
SHORT_STEP     = 1

# Hang-up move after a zero jump. On the 2T preamble a sampling phase more
# than about 0.27 T from the bit centre decides (L, 0, -L, 0), whose pairs
# all have weight 0, so the masked word sum is exactly 0 there. A word is
# hung when more than a quarter of its lanes keep that pattern. The span
# opens at the first word the loop takes and holds that word and the words
# of the next HANG_SPAN bits. At its HANG_WORDS-th hung word the NCO moves by
# about half a bit, HANG_LAG clocks after the NCO decision of that word, and
# a span short of it moves nothing. The loop takes none of the next
# HANG_BLANK words, which holds every word interpolated before the move and
# two after it.
HANG_WORDS     = 3
HANG_SPAN      = 32
HANG_LAG       = 13
HANG_BLANK     = 16
HANG_MOVE      = (0.375, 0.625)
HANG_STEP      = ZERO_STEP

# =============================================================================
# Loop normalization registers (reset values)
# =============================================================================

CODE_MIN       = -32      # combined code, quarter octaves
CODE_MAX       = 31
MANTISSA       = (1.0, 1.25, 1.5, 1.75)
BLOCK_WORDS    = 32       # pattern block at PAT_WINDOW = 0
CODE_LAG       = 2        # words, block end to the first word with its code

SNR_NORM       = True
SNR_THRESH     = (56, 62, 68, 74)
SNR_GAIN       = (-1, -2, -3, -4)

PAT_NORM       = True
PAT_WINDOW     = 0
PAT_REF        = 0x58     # unsigned 4.4
PAT_MIN        = 0
PAT_MAX        = 6
PD_MASK        = True

# Indexed by 8 * slot(yhat_k) + slot(yhat_k-1), slot = {sign, level index}. The pairs
# (+32, +32) and (-32, -32) are set to 0 instead of their random-data weight of 5,
# because that slope comes from bits outside the pair, and inside a long run it is gone.
SLOPE_TABLE    = (0, 15, 0, 0, 0, 0, 0, 0,
                  14, 7, 0, 0, 0, 15, 0, 0,
                  0, 0, 0, 0, 0, 0, 0, 0,
                  0, 0, 0, 0, 0, 0, 0, 0,
                  0, 8, 0, 0, 0, 15, 0, 0,
                  15, 14, 0, 0, 14, 7, 0, 0,
                  0, 0, 0, 0, 0, 0, 0, 0,
                  0, 0, 0, 0, 0, 0, 0, 0)

# frontend TA detector, reset values of ACQ_TA and TA_CTRL
TA_START_BITS  = 16
TA_THRESH      = 16       # ADC LSB
TA_ASSERT      = 4        # words
TA_RELEASE     = 4        # words


@dataclass
class Setup:
    """Acquisition schedule, estimator and loop settings."""
    site: str = "input"
    delay: int = 20
    dft_start: int = 16
    dft_end: int = 256
    window: int = 16
    sync_start: int = SYNC_WIN_START
    kp_acq: int = 5
    ki_acq: int = 6
    kp_trk: int = 7
    ki_trk: int = 10
    track: int = 640
    gear_step: int = 256
    trim: float = 0.0
    cordic: int = 0
    blank: int = 2
    preamble: int = PREAMBLE
    latency: int = LOOP_DELAY
    preset_error: float = None
    data: str = "random"
    max_run: int = MAX_RUN
    snr_norm: bool = SNR_NORM
    snr_thresh: tuple = SNR_THRESH
    snr_gain: tuple = SNR_GAIN
    pat_norm: bool = PAT_NORM
    pat_window: int = PAT_WINDOW
    pat_ref: int = PAT_REF
    pat_min: int = PAT_MIN
    pat_max: int = PAT_MAX
    slope: tuple = SLOPE_TABLE
    ta: tuple = None
    ta_preamble: tuple = None
    ta_min_run: int = 6
    ta_settle: int = 0
    ta_fit: str = "clean"
    pd_mask: bool = PD_MASK
    zero_step: int = ZERO_STEP
    zero_hold: int = 0
    zero_jump: str = "last"
    short_step: int = SHORT_STEP
    hang_words: int = HANG_WORDS
    hang_lag: int = HANG_LAG
    hang_blank: int = HANG_BLANK
    hang_step: int = HANG_STEP
    hang_lanes: int = None
    hang_span: int = HANG_SPAN
    hold: bool = True
    zero_phase: float = None

    def gains(self, bit_count, first_step=0):
        """KP and KI shifts for a word at bit_count: KI steps by one every gear_step bits, KP every two.

        The gear of a fragment without a fitted jump starts first_step steps in.
        """
        steps = 0
        if bit_count >= self.track:
            if self.gear_step == 0:
                return self.kp_trk, self.ki_trk
            steps = 1 + (bit_count - self.track) // self.gear_step
        steps = max(steps, first_step)
        if steps == 0:
            return self.kp_acq, self.ki_acq
        return min(self.kp_acq + steps // 2, self.kp_trk), min(self.ki_acq + steps, self.ki_trk)

    def jump_clock(self):
        """Clock of the NCO decision that takes the jump, rd_gate_i rise at clock 0."""
        estimate = DFT_DELAY + CORDIC_DELAY + FIT_DELAY
        if self.site == "input":
            return self.dft_end // LANES - 1 + FRONTEND_DELAY + estimate
        last = self.dft_end // LANES - 1 + FRONTEND_DELAY + self.delay
        return last + FARROW_DELAY + estimate

    def jump_word(self):
        """First input word (from the rise) whose interpolants follow the jump."""
        return self.jump_clock() - FRONTEND_DELAY - self.delay


@dataclass
class Trial:
    ppm: float
    seed: int
    snr_db: float
    errors: np.ndarray = None
    bits: np.ndarray = None
    offset: float = 0.0
    peak: float = 0.0
    peak_bit: int = 0
    jitter: float = 0.0
    jump_error: float = 0.0
    ppm_error: float = 0.0
    slipped: bool = False
    slip_bit: int = -1
    snr: int = 0
    factor: int = 0
    blocks: list = None
    ta_words: int = 0
    zero: bool = False
    moves: int = 0
    move_bit: int = -1
    settle_bit: int = 0
    end_phase: float = 0.0
    dead_bits: int = 0

    @property
    def locked(self):
        return not self.slipped and self.peak <= LOCK_LIMIT


# =============================================================================
# Channel, training and readback
# =============================================================================

class Readback:
    """Finish-line channel at one SNR with its trained gain and FIR."""

    def __init__(self, snr_db, seed=1, pr=False):
        self.scn = Scenario(lanes=LANES, pw50=2.0, snr_db=snr_db, amp=20.0, target=(8, 16, 8),
                            taps=12, agc_target=1024, pr=(8, 16, 8) if pr else None)
        training = Training(self.scn, [seed, 99])
        self.gain = training.gain / 256.0
        self.taps = training.taps / 256.0
        self.levels = np.unique([self._level(t) for t in range(8)]).astype(np.float64)

        # preamble phase at 1/(4T) that puts the FIR output on the target
        quarter = (-1j) ** np.arange(len(self.taps))
        fir = np.angle(np.sum(self.taps * quarter)) / (np.pi / 2)
        target = np.angle(np.sum(np.array(self.scn.target) * quarter[:3])) / (np.pi / 2)
        self.fir_phase = fir - round(fir)
        self.target_phase = target - round(target)

    def _level(self, t):
        g0, g1, g2 = self.scn.target
        a = [2 * ((t >> j) & 1) - 1 for j in range(3)]
        return g0 * a[0] + g1 * a[1] + g2 * a[2]

    def readback(self, ppm, seed, omega_nom, preamble=PREAMBLE, data="random", run=MAX_RUN,
                 ta=None):
        """Frontend output, scenario, rise word and first preamble bit of one fragment.

        ta is a thermal asperity (first bit from the preamble start, length in
        bits, amplitude in ADC LSB, and "square" for a square pulse), a list
        of them, or None.
        """
        rng = np.random.default_rng([seed, 7])
        scn = replace(self.scn, omega=omega_nom * (1 + ppm * 1e-6), phase=rng.uniform(0, 1),
                      lead=LEAD_WORDS + int(rng.integers(0, LANES)), noise_seed=seed)
        bits = rng.integers(0, 2, DATA_BITS, dtype=np.int8)
        if data == "maxrun":
            # runs of the longest allowed length, starting with a random polarity
            bits = ((np.arange(DATA_BITS) // run + bits[0]) % 2).astype(np.int8)
        scn.fragments = [Fragment(preamble, SYNC_LEN, SYNC_PATTERN, DATA_BITS, PAD_BITS, 1,
                                  data=bits)]
        for event in asperities(ta):
            scn.fragments[0].ta.append(event)
        bits_seed, wave_seed = np.random.SeedSequence([seed, 11]).spawn(2)
        layout = lay_out(scn, bits_seed)
        rise = int(np.argmax(layout.gate))
        count = (rise + (preamble + SYNC_LEN + DATA_BITS + PAD_BITS) // LANES + 8) * LANES
        times = layout.times[:count]
        analog = synthesize(scn.channel(), layout.a, layout.first_bit, times,
                            ta_events=layout.ta_events, seed=wave_seed)
        x = adc(analog) * self.gain
        return x, scn, rise, layout.starts[0]


def asperities(ta):
    if ta is None:
        return []
    if isinstance(ta, list):
        return ta
    return [ta]


def cordic_angle(i, q, iterations):
    """Vectoring CORDIC on integer I and Q, angle in radians."""
    x, y = int(i) << 4, int(q) << 4
    angle = 0.0
    if x < 0:
        x, y = -x, -y
        angle = math.pi
    for k in range(iterations):
        if y > 0:
            x, y = x + (y >> k), y - (x >> k)
            angle += math.atan(2.0 ** -k)
        else:
            x, y = x - (y >> k), y + (x >> k)
            angle -= math.atan(2.0 ** -k)
    return wrap(angle, 2 * math.pi)


def clean_run(dirty, shortest):
    """First and end sub-window of the longest run without a dirty one, the later of equals.

    None when that run is shorter than shortest.
    """
    best, first, length = (0, 0), 0, 0
    for j, bad in enumerate(dirty):
        if bad:
            length = 0
            continue
        if length == 0:
            first = j
        length += 1
        if length >= best[1] - best[0]:
            best = (first, j + 1)
    if best[1] - best[0] < max(shortest, 2):
        return None
    return best


def dirty_windows(flags, setup):
    """Sub-windows of the DFT span that an asperity touches, for the input site."""
    subs = (setup.dft_end - setup.dft_start) // setup.window
    dirty = np.zeros(subs, dtype=bool)
    for j in range(subs):
        first = (setup.dft_start + j * setup.window) // LANES
        last = (setup.dft_start + (j + 1) * setup.window - 1) // LANES
        lo = max(first - setup.ta_settle, 0)
        dirty[j] = np.any(flags[lo:last + TA_LOOKAHEAD + 1])
    return dirty


def second_window(setup):
    """Setup of the second window of a fragment whose first window is not fitted, or None."""
    subs = (setup.dft_end - setup.dft_start) // setup.window
    start = setup.dft_start + subs * setup.window + TA_LOOKAHEAD * LANES
    count = min(subs, (setup.sync_start - start) // setup.window) if setup.sync_start > start else 0
    if count < max(setup.ta_min_run, 2):
        return None
    return replace(setup, dft_start=start, dft_end=start + count * setup.window)


def estimate(values, positions, setup, dirty=None, nominal=None, take="clean"):
    """Intercept, slope (rad per sample) and mean position of the preamble tone phase.

    values are the DFT input samples, positions their places in samples, and
    the reference turns by -pi/2 per sample of the stream. With a dirty
    sub-window, None is returned when the longest clean run is shorter than
    setup.ta_min_run. Otherwise every clean sub-window is fitted, its phase
    unwrapped from the clean one before it, or only the longest clean run
    with ta_fit "run". A nominal slope replaces the fitted one, and take
    "last" keeps only the last clean sub-window.
    """
    count = len(values) // setup.window * setup.window
    values = np.asarray(values[:count]).reshape(-1, setup.window)
    positions = np.asarray(positions[:count]).reshape(-1, setup.window)
    index = np.arange(count).reshape(-1, setup.window)
    reference = (-1j) ** (index % 4)
    sums = np.sum(values * reference, axis=1)
    if setup.cordic:
        word = np.clip(np.floor(values + 0.5), -128, 127)
        sums = np.sum(word * reference, axis=1)
        phases = np.array([cordic_angle(s.real, s.imag, setup.cordic) for s in sums])
    else:
        phases = np.angle(sums)

    # every clean sub-window once the longest clean run is long enough
    if dirty is not None and np.any(dirty):
        run = clean_run(dirty[:len(phases)], setup.ta_min_run)
        if run is None:
            return None
        keep = ~dirty[:len(phases)]
        if setup.ta_fit == "run" or take == "run":
            keep = slice(run[0], run[1])
        phases, index, positions = (v[keep] for v in (phases, index, positions))

    # tone phase at each sub-window centre, then a straight line through them
    tone = np.unwrap(phases) + np.pi / 2 * np.mean(index, axis=1)
    centre = np.mean(positions, axis=1)
    if take == "last":
        tone, centre = tone[-1:], centre[-1:]
    mean = np.mean(centre)
    if nominal is not None:
        return np.mean(tone), nominal, mean
    slope = np.sum((centre - mean) * (tone - np.mean(tone))) / np.sum((centre - mean) ** 2)
    return np.mean(tone), slope, mean


def wrap(phase, period):
    return (phase + period / 2) % period - period / 2


# =============================================================================
# Loop normalization
# =============================================================================

def log_code(value):
    """Piecewise-linear log2 in 1/16 octave: exponent and the 4 bits below the leading one."""
    value = int(value)
    if value < 1:
        return 0
    exponent = value.bit_length() - 1
    return 16 * exponent + (((value << 4) >> exponent) & 15)


def clamp(value, low, high):
    return max(low, min(high, value))


def snr_measure(samples):
    """Tone to noise ratio of the DFT window in 1/16 octave, 0 .. 255."""
    words = [int(v) for v in samples]
    count = len(words)
    energy = sum(v * v for v in words)
    i = sum(words[0::4]) - sum(words[2::4])
    q = sum(words[3::4]) - sum(words[1::4])
    tone = 2 * (i * i + q * q)
    noise = count * energy - tone
    if noise <= 0:
        return 255
    return clamp(log_code(tone) - log_code(noise), 0, 255)


def snr_factor(setup, snr):
    factor = 0
    for thresh, gain in zip(setup.snr_thresh, setup.snr_gain):
        if snr >= thresh:
            factor = gain
    return factor


def pattern_code(setup, total, words):
    if total == 0:
        return setup.pat_max
    expected = setup.pat_ref * LANES * words // 16
    return clamp((log_code(expected) - log_code(total) + 2) >> 2, setup.pat_min, setup.pat_max)


def level_slots(channel):
    """Slot {sign, index} of every slicer level."""
    g0, g1, g2 = channel.scn.target
    magnitudes = [abs(g0 + g1 + g2), abs(g0 + g1 - g2), abs(g0 - g1 + g2), abs(-g0 + g1 + g2)]
    return {level: 4 * (level < 0) + magnitudes.index(abs(level)) for level in channel.levels}


def scaled_shifts(code, kp, ki):
    """Mantissa and geared shifts of a word for the combined code."""
    code = clamp(code, CODE_MIN, CODE_MAX)
    shift = code >> 2
    return MANTISSA[code & 3], clamp(kp - shift, 0, 15), clamp(ki - shift, 0, 15)


def ta_words(samples, rise, count, ta):
    """Frontend ta flag of the words from the rise on, from the ADC word means."""
    flags = np.zeros(count, dtype=bool)
    state = False
    over_run = under_run = 0
    for w in range(count):
        flags[w] = state
        if w * LANES < TA_START_BITS:
            continue
        over = abs(np.mean(samples[(rise + w) * LANES:(rise + w + 1) * LANES])) > TA_THRESH
        over_run = over_run + 1 if over else 0
        under_run = 0 if over else under_run + 1
        if not state and over_run >= TA_ASSERT:
            state = True
        elif state and under_run >= TA_RELEASE:
            state = False
    return flags


def hold_words(samples, rise, count, ta):
    """Frontend hold flag: the held part of every run of words over the threshold, and ta.

    A run starts on a word over the threshold when none is open and takes its
    sign. It counts the words over the threshold of that sign and ends on the
    TA_RELEASE-th word in a row under the threshold, or before a word over it
    of the other sign, which starts the next run. It is held from the word
    that brings its count to TA_ASSERT to its last word.
    """
    flags = ta_words(samples, rise, count, ta)
    needed = max(TA_ASSERT, 1)
    release = max(TA_RELEASE, 1)
    sign = 0
    counted = 0
    quiet = 0
    for w in range(count):
        if w * LANES < TA_START_BITS:
            continue
        mean = np.mean(samples[(rise + w) * LANES:(rise + w + 1) * LANES])
        over = abs(mean) > TA_THRESH
        side = 1 if mean > 0 else -1

        if over and side != sign:
            sign, counted, quiet = side, 1, 0
        elif over:
            counted += 1
            quiet = 0
        elif sign != 0:
            quiet += 1
        if sign != 0 and counted >= needed:
            flags[w] = True
        if sign != 0 and quiet >= release:
            sign, counted, quiet = 0, 0, 0
    return flags


# =============================================================================
# Timing loop
# =============================================================================

def farrow(x, position):
    base = math.floor(position)
    mu = position - base
    xm, x0, x1, x2 = x[base - 1], x[base], x[base + 1], x[base + 2]
    return (-mu * (mu - 1) * (mu - 2) / 6 * xm + (mu + 1) * (mu - 1) * (mu - 2) / 2 * x0
            - (mu + 1) * mu * (mu - 2) / 2 * x1 + (mu + 1) * mu * (mu - 1) / 6 * x2)


def run(channel, setup, x, rise, omega_nom, words, log=None, omega=None, sums=None, hold=None,
        codes=None, lanes=None, moves=None, origin=None):
    """Clocked timing loop: interpolant positions (samples) and decision clocks."""
    taps = channel.taps[::-1]
    span = len(taps)
    levels = channel.levels
    slots = level_slots(channel)
    jump_clock = setup.jump_clock()
    window = setup
    second = False
    first_clock = FRONTEND_DELAY + setup.delay
    if hold is None:
        hold = np.zeros(words, dtype=bool)

    positions = []
    clocks = []
    z = []
    y_prev = 0.0
    decided_prev = 0.0
    slot_prev = slots[0.0]
    word_sum = 0.0
    word_slope = 0
    word_blank = False
    word_gains = setup.gains(0)
    pending = {}

    # hang-up detector
    decided_back = 0.0
    word_misses = 0
    hung_words = 0
    span_words = 0
    hang_open = setup.hang_words > 0
    hang_left = 0
    hang_vote = 0
    word_vote = 0
    span_length = setup.hang_span // LANES + 1
    moves_due = {}

    # normalization state
    factor = 0
    pat = 0
    pat_used = [0] * CODE_LAG
    block_total = 0
    block_words = 0
    block_size = BLOCK_WORDS << setup.pat_window

    tau = rise * LANES + 0.5
    step = omega_nom
    closed = False
    first_after_jump = None
    dft_values = []
    dft_positions = []
    jump = None
    preset = None
    zero = False
    first_step = 0
    taken = 0

    for w in range(words):
        clock = first_clock + w
        bit_count = w * LANES

        # zero-phase start
        if clock == jump_clock:
            win = window
            if win.site == "input":
                lo = rise * LANES + win.dft_start
                hi = rise * LANES + win.dft_end
                values = x[lo:hi]
                where = np.arange(lo, hi, dtype=np.float64)
            else:
                values = dft_values
                where = dft_positions
            seen_ta = bool(np.any(hold[win.dft_start // LANES:win.dft_end // LANES]))
            count = len(values) // setup.window * setup.window
            samples = np.clip(np.floor(np.asarray(values[:count]) + 0.5), -128, 127)
            if not second:
                snr = snr_measure(samples)
                factor = snr_factor(setup, snr) if setup.snr_norm and not seen_ta else 0
                if codes is not None:
                    codes["snr"] = snr
                    codes["factor"] = factor
                    codes["blocks"] = []
                    codes["skipped"] = seen_ta
            dirty = None
            if win.site == "input":
                dirty = dirty_windows(hold, win)
                if setup.ta_min_run == 0:
                    # no fit at all once ta is set on a word of the span
                    dirty = np.full(len(dirty), seen_ta)
            fit = estimate(values, where, win, dirty)
            phase_only = False

            # a window that is not fitted is measured again, once, with the loop still open
            again = second_window(setup) if fit is None and not second else None
            if again is not None:
                second = True
                window = again
                jump_clock = again.jump_clock()
                continue_open = True
            else:
                continue_open = False
            if not continue_open and fit is None and setup.zero_jump != "none":
                nominal = None if setup.zero_jump == "fit" else np.pi / 2 / omega_nom
                fit = estimate(values, where, replace(setup, ta_min_run=2), dirty, nominal,
                               setup.zero_jump)
                phase_only = fit is not None

            # with no clean run the loop closes at omega_nom from where it is
            if continue_open:
                pass
            elif fit is None:
                jump = 0.0
                zero = True
                first_step = setup.zero_step
                if setup.zero_phase is not None and origin is not None:
                    now = tau / omega + origin
                    tau += (setup.zero_phase - (now - math.floor(now + 0.5))) * omega
            else:
                intercept, slope, mean = fit
                wanted = -np.pi / 4 + np.pi / 2 * (channel.target_phase - channel.fir_phase
                                                   + setup.trim)
                error = wrap(intercept + slope * (tau - mean) - wanted, np.pi / 2)
                jump = -error / slope
                tau += jump
                step = (np.pi / 2) / slope if not phase_only else step
                first_step = setup.short_step if phase_only else 0
                if setup.preset_error is not None:
                    step = omega * (1 + setup.preset_error * 1e-6)
            if not continue_open:
                preset = step
                closed = True
                first_after_jump = len(positions)
                if codes is not None:
                    codes["zero"] = zero
                    codes["first_step"] = first_step
                    codes["second"] = second

        # The hang-up move takes the step of the clock before, which the unit
        # registers ahead of the NCO.
        if clock in moves_due:
            if moves is not None:
                moves.append(tau)
            tau += step * moves_due.pop(clock)

        # loop corrections due in this clock
        if clock in pending:
            phase_step, freq_step, decided = pending.pop(clock)
            if log is not None:
                log.append((decided, clock))
            tau += phase_step
            step += freq_step

        # interpolants of this word
        end = (rise + w + 1) * LANES
        while tau < end:
            k = len(positions)
            value = farrow(x, tau)
            positions.append(tau)
            clocks.append(clock)
            z.append(value)
            if setup.site == "farrow" and setup.dft_start <= bit_count < setup.dft_end:
                dft_values.append(value)
                dft_positions.append(tau)

            # equalizer, slicer and Mueller-Muller detector
            if k >= span:
                y = float(np.dot(taps, z[k - span + 1:k + 1]))
            else:
                y = 0.0
            decided = levels[np.argmin(np.abs(levels - y))]
            pd = y * decided_prev - y_prev * decided
            slot = slots[decided]
            pair = 8 * slot + slot_prev
            if decided != -decided_back or (decided == 0) == (decided_prev == 0):
                word_misses += 1
            if decided == 0:
                word_vote += 1 if (y >= 0) == (decided_prev > 0) else -1
            decided_back = decided_prev
            y_prev, decided_prev, slot_prev = y, decided, slot

            # A pair of weight 0 holds no timing information on long runs, and at large
            # phase errors its lanes pull the wrong way, so the mask drops them.
            if setup.pd_mask and setup.slope[pair] == 0:
                pd = 0.0

            word_sum += pd
            word_slope += setup.slope[pair]
            if lanes is not None and closed:
                lanes.append((bit_count, pair, pd))
            if first_after_jump is None or k < first_after_jump + setup.blank * LANES:
                word_blank = True
            if k % LANES == 0:
                word_gains = setup.gains(bit_count, first_step)
            if k % LANES == LANES - 1:
                taken_word = closed and not word_blank and not hold[w] and hang_left == 0
                if hang_left > 0:
                    hang_left -= 1

                # after a zero jump, half a bit away from a phase where the word sum is 0
                word_hung = LANES - word_misses >= (setup.hang_lanes or LANES // 4 + 1)
                if zero and hang_open and (span_words > 0 or taken_word):
                    span_words += 1
                    if taken_word and word_hung:
                        hung_words += 1
                        hang_vote += word_vote
                    if taken_word and word_hung and hung_words == setup.hang_words:
                        moves_due[clock + setup.hang_lag] = HANG_MOVE[hang_vote > 0]
                        first_step = min(first_step, setup.hang_step)
                        hang_left = setup.hang_blank
                        hang_open = False
                    elif span_words == span_length:
                        hang_open = False
                if taken_word:
                    if sums is not None:
                        sums.append((bit_count, word_sum))
                    # The detector's last stage adds (4 + frac) copies of the word sum, and the
                    # loop filter takes the two extra bits back with its shifts. The code is
                    # registered ahead of that stage, so a block's code reaches the word sums
                    # CODE_LAG words after the block.
                    pat_used.append(pat)
                    mantissa, kp, ki = scaled_shifts(factor + pat_used.pop(0), *word_gains)
                    error = word_sum * round(4 * mantissa)
                    integral = error if not zero or taken >= setup.zero_hold else 0.0
                    taken += 1
                    due = clock + setup.latency
                    old = pending.get(due, (0.0, 0.0, clock))
                    pending[due] = (old[0] + error * 2.0 ** -(KP_POINT + 2 + kp),
                                    old[1] + integral * 2.0 ** -(KI_POINT + 2 + ki), old[2])

                    # pattern block, its code serves the next block
                    block_total += word_slope
                    block_words += 1
                    if block_words == block_size:
                        if setup.pat_norm:
                            pat = pattern_code(setup, block_total, block_words)
                        if codes is not None:
                            codes["blocks"].append((bit_count, block_total, pat))
                        block_total = 0
                        block_words = 0
                word_sum = 0.0
                word_slope = 0
                word_blank = False
                word_misses = 0
                word_vote = 0
            tau += step

    return np.array(positions), np.array(clocks), jump, preset


# =============================================================================
# One trial and its figures
# =============================================================================

def landing_bit(position, scn, k0):
    """Written bit nearest to an NCO position."""
    return int(math.floor(position / scn.omega + scn.phase - k0 + 0.5))


def trial(channel, setup, ppm, seed, omega_nom=OMEGA_NOM):
    x, scn, rise, k0 = channel.readback(ppm, seed, omega_nom, setup.preamble, setup.data,
                                        setup.max_run, setup.ta_preamble or setup.ta)
    preamble = setup.preamble
    words = (preamble + SYNC_LEN + DATA_BITS) // LANES + 4
    asperity = setup.ta_preamble or setup.ta
    ta = ta_words(x / channel.gain, rise, words, asperity)
    hold = hold_words(x / channel.gain, rise, words, asperity) if setup.hold else ta
    codes = {}
    moves = []
    positions, clocks, jump, preset = run(channel, setup, x, rise, omega_nom, words,
                                          omega=scn.omega, hold=hold, codes=codes, moves=moves,
                                          origin=scn.phase - k0)
    result = Trial(ppm, seed, channel.scn.snr_db)
    result.snr = codes["snr"]
    result.factor = codes["factor"]
    result.blocks = codes["blocks"]
    result.ta_words = int(np.sum(ta))
    result.zero = codes["zero"]
    result.moves = len(moves)
    if moves:
        result.move_bit = landing_bit(moves[0], scn, k0)

    # interpolant times against the nearest bit instants, from bit 256 on
    times = positions / scn.omega + scn.phase - k0
    end = preamble + SYNC_LEN + DATA_BITS
    tail = (times > preamble - 16.5) & (times < preamble - 0.5)
    result.end_phase = float(np.mean(times[tail] - np.floor(times[tail] + 0.5)))
    keep = (times > preamble - 0.5) & (times < end - 0.5)
    times = times[keep]
    bits = np.floor(times + 0.5)
    error = times - bits
    data = bits >= preamble + SYNC_LEN

    # Without the jump (ta in the DFT window) the first bit is left to the framer, so only
    # steps of the bit index count as slips.
    misplaced = bool(bits[0] != preamble) and not codes["skipped"]
    result.slipped = misplaced or bool(np.any(np.diff(bits) != 1))
    if result.slipped:
        result.slip_bit = int(preamble if misplaced else bits[np.argmax(np.diff(bits) != 1)])
    result.offset = float(np.mean(error[data]))
    centred = error - result.offset
    worst = int(np.argmax(np.abs(centred)))
    result.errors = centred
    result.bits = bits.astype(np.int64)
    result.peak = float(abs(centred[worst]))
    outside = np.flatnonzero(np.abs(centred) > LOCK_LIMIT)
    result.settle_bit = int(bits[outside[-1]]) + 1 if len(outside) else preamble
    result.peak_bit = int(bits[worst])
    result.jitter = float(np.sqrt(np.mean(centred[data] ** 2)))
    result.dead_bits = int(np.sum(np.abs(error[data]) > 0.25))
    result.jump_error = float(error[0])
    result.ppm_error = (preset / scn.omega - 1) * 1e6
    return result


def trials(channel, setup, ppm, count, first_seed=1, omega_nom=OMEGA_NOM):
    return [trial(channel, setup, ppm, first_seed + n, omega_nom) for n in range(count)]


# =============================================================================
# Timeline
# =============================================================================

def timeline(setup):
    """Clock-by-clock events from the rd_gate_i rise (clock 0) to tracking."""
    start = setup.dft_start // LANES
    last = setup.dft_end // LANES - 1
    jump = setup.jump_clock()
    word = setup.jump_word()
    nco = FRONTEND_DELAY + setup.delay
    if setup.site == "input":
        seen, done = start + FRONTEND_DELAY, last + FRONTEND_DELAY
    else:
        seen, done = start + nco + FARROW_DELAY, last + nco + FARROW_DELAY
    closed = jump + setup.blank
    track = setup.track // LANES + nco
    return sorted([
        (0, "rd_gate_i high, word 0 at adc_i; the NCO runs open at omega_nom"),
        (FRONTEND_DELAY, "word 0 at the frontend output"),
        (nco, "word 0 at the Farrow input, first NCO decision"),
        (seen, f"first DFT word (word {start}, bit {setup.dft_start})"),
        (done, f"last DFT word (word {last}, bit {setup.dft_end - 1})"),
        (done + DFT_DELAY, "last sub-window sum registered"),
        (done + DFT_DELAY + CORDIC_DELAY, "last sub-window phase out of the CORDIC"),
        (jump, f"phase jump and frequency preset, NCO decision for word {word}; loop closed"),
        (closed, f"first NCO decision whose word is not blanked (word {word + setup.blank})"),
        (closed + setup.latency, "first correction from an unblanked word"),
        (track, f"first NCO decision of a word at bit {setup.track} (tracking sideband)"),
        (track + setup.latency, "first correction with tracking gains"),
    ], key=lambda row: row[0])


# =============================================================================
# Command line
# =============================================================================

def print_lock(channel, setup, ppms, count, first_seed, omega_nom, list_slips=False,
               list_reads=False):
    print(f"{'ppm':>6s} {'locked':>8s} {'peak_med':>9s} {'peak_max':>9s} {'jit_mean':>9s} "
          f"{'jit_max':>8s} {'jit_rms':>8s} {'offset':>8s} {'jump_rms':>9s} {'preset_ppm':>10s} "
          f"{'slipped':>8s} {'zero':>4s} {'moved':>5s} {'settle_med':>10s} {'settle_max':>10s}")
    for ppm in ppms:
        results = trials(channel, setup, ppm, count, first_seed, omega_nom)
        jump = np.array([r.jump_error for r in results])
        preset = np.array([r.ppm_error for r in results])
        peak = np.array([r.peak for r in results])
        jitter = np.array([r.jitter for r in results])
        offset = np.array([r.offset for r in results])
        locked = sum(r.locked for r in results)
        slipped = sum(r.slipped for r in results)
        kept = [r.jitter ** 2 for r in results if not r.slipped]
        rms = math.sqrt(np.mean(kept)) if kept else math.nan
        print(f"{ppm:+6.0f} {locked:4d}/{count:<3d} {np.median(peak):9.4f} {np.max(peak):9.4f} "
              f"{np.mean(jitter):9.4f} {np.max(jitter):8.4f} {rms:8.4f} {np.mean(offset):+8.4f} "
              f"{np.sqrt(np.mean(jump ** 2)):9.4f} {np.sqrt(np.mean(preset ** 2)):10.0f} "
              f"{slipped:4d}/{count:<3d} {sum(r.zero for r in results):4d} "
              f"{sum(r.moves > 0 for r in results):5d} "
              f"{np.median([r.settle_bit for r in results]):10.0f} "
              f"{max(r.settle_bit for r in results):10d}")
        if list_slips:
            for r in results:
                if r.slipped:
                    print(f"  slip: ppm {ppm:+.0f} seed {r.seed} bit {r.slip_bit} "
                          f"preset error {r.ppm_error:+.0f} ppm")
        if list_reads:
            for r in results:
                print(f"  read: ppm {ppm:+.0f} seed {r.seed} zero {int(r.zero)} moves {r.moves} "
                      f"move bit {r.move_bit} "
                      f"slipped {int(r.slipped)} preamble end {r.end_phase:+.3f} T "
                      f"data bits beyond 0.25 T {r.dead_bits}")


def print_hang(channel, setup, phases, count, first_seed, omega_nom):
    """Hang-up moves of zero-jump reads closed at forced phases, at 0 ppm.

    A move is late when its first moved instant lies past the word that starts
    15P + HANG_SPAN bits after the first bit of the window's last word.
    """
    bound = setup.dft_end - LANES + 15 * LANES + setup.hang_span
    print(f"{'phase_T':>7s} {'reads':>5s} {'moved':>5s} {'first':>5s} {'last':>5s} {'late':>4s} "
          f"{'dead':>4s} {'slipped':>7s} {'beyond':>6s}")
    totals = np.zeros(5, dtype=int)
    for phase in phases:
        results = trials(channel, replace(setup, zero_phase=phase), 0.0, count, first_seed,
                         omega_nom)
        bits = [r.move_bit for r in results if r.moves]
        row = np.array([len(bits), sum(b > bound + LANES for b in bits),
                        sum(abs(r.end_phase) > 0.25 for r in results),
                        sum(r.slipped for r in results), sum(r.dead_bits for r in results)])
        totals += row
        print(f"{phase:7.2f} {count:5d} {row[0]:5d} {min(bits) if bits else '-':>5} "
              f"{max(bits) if bits else '-':>5} {row[1]:4d} {row[2]:4d} {row[3]:7d} {row[4]:6d}")
    print(f"{'all':>7s} {count * len(phases):5d} {totals[0]:5d} {'':5s} {'':5s} {totals[1]:4d} "
          f"{totals[2]:4d} {totals[3]:7d} {totals[4]:6d}")


def print_jitter(setup, snrs, count, first_seed):
    print(f"{'snr_db':>7s} {'locked':>8s} {'jit_rms':>8s} {'jit_p90':>8s} {'jit_max':>8s}")
    for snr in snrs:
        channel = Readback(snr)
        results = trials(channel, setup, 0.0, count, first_seed, 1.0)
        jitter = np.array([r.jitter for r in results if r.locked])
        if len(jitter) == 0:
            jitter = np.array([math.nan])
        print(f"{snr:7.1f} {len(results) - np.sum([not r.locked for r in results]):4d}/{count:<3d} "
              f"{np.sqrt(np.mean(jitter ** 2)):8.4f} {np.percentile(jitter, 90):8.4f} "
              f"{np.max(jitter):8.4f}")


def print_slope(channel, setup, count, first_seed):
    """Detector word sum against a fixed phase error, loop open, over the data field."""
    print(f"{'early_T':>8s} {'mean_S':>8s}")
    errors = np.array([-0.1, -0.05, 0.0, 0.05, 0.1])
    means = []
    for error in errors:
        # the trim moves the jump target, and no correction ever arrives
        held = replace(setup, trim=-error, latency=1 << 30, preset_error=0.0)
        sums = []
        for seed in range(first_seed, first_seed + count):
            x, scn, rise, _ = channel.readback(0.0, seed, 1.0, held.preamble, held.data)
            words = (held.preamble + SYNC_LEN + DATA_BITS) // LANES
            log = []
            run(channel, held, x, rise, 1.0, words, omega=scn.omega, sums=log)
            sums += [value for bit, value in log if bit >= held.preamble + SYNC_LEN]
        means.append(np.mean(sums))
        print(f"{error:+8.2f} {means[-1]:8.1f}")
    slope = np.polyfit(errors, means, 1)[0]
    print(f"slope {slope:.0f} per T per word, phase gain {slope * 2.0 ** -(KP_POINT + setup.kp_acq):.4f} "
          f"per word at KP {setup.kp_acq}")


def print_slope_table(channel, setup, count, first_seed, error=0.05):
    """Mean detector slope of every decided-level pair, loop open, over the data field."""
    totals = np.zeros((2, 64))
    lanes = np.zeros((2, 64))
    for side, early in enumerate((error, -error)):
        held = replace(setup, trim=-early, latency=1 << 30, preset_error=0.0)
        for seed in range(first_seed, first_seed + count):
            x, scn, rise, _ = channel.readback(0.0, seed, 1.0, held.preamble, held.data)
            words = (held.preamble + SYNC_LEN + DATA_BITS) // LANES
            log = []
            run(channel, held, x, rise, 1.0, words, omega=scn.omega, lanes=log)
            for bit, pair, pd in log:
                if bit >= held.preamble + SYNC_LEN:
                    totals[side, pair] += pd
                    lanes[side, pair] += 1
    used = np.min(lanes, axis=0) > 0
    slope = np.zeros(64)
    means = totals[:, used] / lanes[:, used]
    slope[used] = (means[0] - means[1]) / (2 * error)
    share = np.sum(lanes, axis=0) / np.sum(lanes)

    # scale on the largest slope of a pair seen in at least 1 % of the lanes
    common = share >= 0.01
    scale = 15.0 / np.max(slope[common])
    table = np.clip(np.round(slope * scale), 0, 15).astype(int)
    print(f"{'pair':>4s} {'yhat_k':>7s} {'yhat_k-1':>8s} {'share':>7s} {'slope':>8s} {'entry':>5s}")
    names = {slot: level for level, slot in level_slots(channel).items()}
    for pair in np.flatnonzero(share > 0):
        print(f"{pair:4d} {names.get(pair >> 3, math.nan):+7.0f} {names.get(pair & 7, math.nan):+8.0f} "
              f"{share[pair]:7.4f} {slope[pair]:8.1f} {table[pair]:5d}")
    mean = float(np.sum(share * table))
    print(f"mean entry per lane {mean:.3f} (0x{round(mean * 16):02X} in 4.4)")
    print("slope table " + ",".join(str(v) for v in table))


def print_codes(channel, setup, ppms, count, first_seed, omega_nom):
    """SNR measure, SNR factor and pattern codes of the reads."""
    print(f"{'ppm':>6s} {'snr_min':>7s} {'snr_med':>7s} {'snr_max':>7s}  factor counts      "
          f"pattern codes of the blocks after the first")
    for ppm in ppms:
        results = trials(channel, setup, ppm, count, first_seed, omega_nom)
        snr = np.array([r.snr for r in results])
        factors = np.unique([r.factor for r in results], return_counts=True)
        pats = [pat for r in results for _, _, pat in r.blocks]
        per_lane = [total / (LANES * (BLOCK_WORDS << setup.pat_window))
                    for r in results for _, total, _ in r.blocks]
        codes = np.unique(pats, return_counts=True)
        print(f"{ppm:+6.0f} {snr.min():7d} {int(np.median(snr)):7d} {snr.max():7d}  "
              + " ".join(f"{f:+d}:{n}" for f, n in zip(*factors)).ljust(18)
              + " ".join(f"{c:+d}:{n}" for c, n in zip(*codes))
              + f"  (entry per lane {np.mean(per_lane):.3f} mean, {np.std(per_lane):.3f} std, "
              f"{np.min(per_lane):.3f} lowest)")


def print_scurve(channel, setup, count, first_seed):
    """Mean detector word sum and pattern weight per lane against a held phase error."""
    print(f"{'early_T':>8s} {'mean_S':>8s} {'std_S':>7s} {'weight':>7s}")
    for error in np.round(np.arange(-0.45, 0.451, 0.05), 2):
        held = replace(setup, trim=-error, latency=1 << 30, preset_error=0.0)
        sums = []
        weights = []
        for seed in range(first_seed, first_seed + count):
            x, scn, rise, _ = channel.readback(0.0, seed, 1.0, held.preamble, held.data,
                                               held.max_run)
            words = (held.preamble + SYNC_LEN + DATA_BITS) // LANES
            log = []
            codes = {}
            run(channel, held, x, rise, 1.0, words, omega=scn.omega, sums=log, codes=codes)
            sums += [value for bit, value in log if bit >= held.preamble + SYNC_LEN]
            weights += [total / (LANES * (BLOCK_WORDS << held.pat_window))
                        for bit, total, _ in codes["blocks"] if bit >= held.preamble + SYNC_LEN]
        print(f"{error:+8.2f} {np.mean(sums):8.1f} {np.std(sums):7.1f} {np.mean(weights):7.2f}")


def print_trace(channel, setup, ppm, seed, omega_nom, every=64):
    """Phase error, integrator error, word sum and codes of one read over spans of bits."""
    asperity = setup.ta_preamble or setup.ta
    x, scn, rise, k0 = channel.readback(ppm, seed, omega_nom, setup.preamble, setup.data,
                                        setup.max_run, asperity)
    words = (setup.preamble + SYNC_LEN + DATA_BITS) // LANES + 4
    hold = hold_words(x / channel.gain, rise, words, asperity)
    if not setup.hold:
        hold = ta_words(x / channel.gain, rise, words, asperity)
    sums = []
    codes = {}
    moves = []
    positions, _, _, preset = run(channel, setup, x, rise, omega_nom, words, omega=scn.omega,
                                  sums=sums, hold=hold, codes=codes, moves=moves,
                                  origin=scn.phase - k0)
    times = positions / scn.omega + scn.phase - k0
    bits = np.floor(times + 0.5)
    error = times - bits

    # inside a word the interpolants are one integrator step apart
    drift = (np.diff(positions) / scn.omega - 1) * 1e6
    landing = [landing_bit(m, scn, k0) for m in moves]
    print(f"seed {seed}, ppm {ppm:+.0f}, preset error {(preset / scn.omega - 1) * 1e6:+.0f} ppm, "
          f"SNR measure {codes['snr']}, SNR code {codes['factor']}, zero jump {codes['zero']}, "
          f"hang-up moves at bits {landing}")
    print(f"{'bit':>5s} {'phase_T':>8s} {'min_T':>7s} {'max_T':>7s} {'freq_ppm':>8s} "
          f"{'mean_S':>7s} {'pat':>4s} {'KP':>3s} {'KI':>3s}")
    end = setup.preamble + SYNC_LEN + DATA_BITS
    for start in range(setup.dft_end, end, every):
        span = np.flatnonzero((bits >= start) & (bits < start + every))
        span = span[span < len(drift)]
        if len(span) == 0:
            continue
        word_sums = [value for bit, value in sums if start <= bit < start + every]
        pat = 0
        for bit, _, code in codes["blocks"]:
            if bit < start:
                pat = code
        kp, ki = setup.gains(start, codes["first_step"])
        print(f"{start:5d} {np.mean(error[span]):+8.3f} {np.min(error[span]):+7.3f} "
              f"{np.max(error[span]):+7.3f} {np.median(drift[span]):+8.0f} "
              f"{np.mean(word_sums) if word_sums else math.nan:+7.0f} {pat:+4d} {kp:3d} {ki:3d}")


def registers(setup):
    """Register words of the loop and normalization settings."""
    words = {
        "LOOP_GAINS": setup.kp_acq | setup.ki_acq << 4 | setup.kp_trk << 8 | setup.ki_trk << 12,
        "ACQ_GEAR": setup.track,
        "TIM_NORM": (int(setup.snr_norm) | int(setup.pat_norm) << 1 | int(setup.pd_mask) << 2
                     | setup.pat_window << 4 | setup.pat_ref << 8 | (setup.pat_min & 0xFF) << 16
                     | (setup.pat_max & 0xFF) << 24),
        "TIM_SNR_THRESH": sum(t << 8 * i for i, t in enumerate(setup.snr_thresh)),
        "TIM_SNR_GAIN": sum((g & 0xFF) << 8 * i for i, g in enumerate(setup.snr_gain)),
    }
    for r in range(8):
        words[f"TIM_SLOPE{r}"] = sum(setup.slope[8 * r + j] << 4 * j for j in range(8))
    return words


def numbers(text, kind=float):
    return [kind(v) for v in text.split(",") if v]


def main(argv):
    global LANES, DATA_BITS, TA_ASSERT, TA_RELEASE
    parser = argparse.ArgumentParser(description="timing acquisition model")
    parser.add_argument("--snr", type=float, default=SNR_DB, help="dB")
    parser.add_argument("--trials", type=int, default=100)
    parser.add_argument("--seed", type=int, default=1, help="first trial seed")
    parser.add_argument("--ppm", default="1000,0,-1000", help="offsets from omega_nom")
    parser.add_argument("--omega-nom", type=float, default=OMEGA_NOM)
    parser.add_argument("--site", choices=("input", "farrow"), default=Setup.site)
    parser.add_argument("--delay", type=int, default=Setup.delay, help="clocks ahead of the Farrow")
    parser.add_argument("--dft", default=f"{Setup.dft_start},{Setup.dft_end}",
                        help="ACQ_DFT_START,ACQ_DFT_END in bits")
    parser.add_argument("--window", type=int, default=Setup.window, help="sub-window in samples")
    parser.add_argument("--sync-start", type=int, default=Setup.sync_start,
                        help="SYNC_WIN_START in bits, the end of a second window")
    parser.add_argument("--gains", default=f"{Setup.kp_acq},{Setup.ki_acq},{Setup.kp_trk},"
                        f"{Setup.ki_trk}", help="KP_ACQ,KI_ACQ,KP_TRK,KI_TRK")
    parser.add_argument("--track", type=int, default=Setup.track, help="ACQ_GEAR in bits")
    parser.add_argument("--gear-step", type=int, default=Setup.gear_step,
                        help="bits per gear step after ACQ_GEAR, 0 for one switch")
    parser.add_argument("--preset-error", type=float, default=None,
                        help="force the frequency preset this many ppm off the true omega")
    parser.add_argument("--data", choices=("random", "maxrun"), default=Setup.data,
                        help="data field content")
    parser.add_argument("--max-run", type=int, default=MAX_RUN,
                        help="run length of the maxrun data field, bits")
    parser.add_argument("--trim", type=float, default=Setup.trim, help="ZPS trim in T")
    parser.add_argument("--cordic", type=int, default=Setup.cordic,
                        help="CORDIC iterations on 8-bit samples, 0 for atan2")
    parser.add_argument("--blank", type=int, default=Setup.blank,
                        help="words after the jump also blanked")
    parser.add_argument("--preamble", type=int, default=PREAMBLE, help="bits, lock counted from its end")
    parser.add_argument("--latency", type=int, default=LOOP_DELAY, help="loop clocks")
    parser.add_argument("--ta-preamble", action="append",
                        help="asperity BIT,LENGTH,LSB[,square] from the preamble start, "
                        "repeated for more than one")
    parser.add_argument("--ta-min-run", type=int, default=Setup.ta_min_run,
                        help="shortest clean run of sub-windows fitted, 0 for no fit under ta")
    parser.add_argument("--ta-settle", type=int, default=Setup.ta_settle,
                        help="words after ta falls that still make a sub-window dirty")
    parser.add_argument("--ta-fit", choices=("run", "clean"), default=Setup.ta_fit,
                        help="sub-windows fitted under ta: every clean one, or the longest "
                        "clean run")
    parser.add_argument("--zero-step", type=int, default=ZERO_STEP,
                        help="gear steps taken from the start by a fragment whose window gave "
                        "no fit")
    parser.add_argument("--zero-hold", type=int, default=Setup.zero_hold,
                        help="words after a zero jump whose sums leave the integrator alone")
    parser.add_argument("--zero-jump", choices=("none", "fit", "clean", "last", "run"),
                        default=Setup.zero_jump,
                        help="phase jump without a preset on a window with a clean run of 2 "
                        "to 5: none, the clean-set line, or the mean of every clean "
                        "sub-window, the last one or the longest run at omega_nom")
    parser.add_argument("--hang-words", type=int, default=HANG_WORDS,
                        help="hung words in the span after a zero jump that move the NCO by "
                        "about half a bit, 0 for no move")
    parser.add_argument("--hang-lag", type=int, default=HANG_LAG,
                        help="clocks from the NCO decision of the last hang-up word to the move")
    parser.add_argument("--hang-blank", type=int, default=HANG_BLANK,
                        help="words after the last hang-up word that the loop does not take")
    parser.add_argument("--hang-step", type=int, default=HANG_STEP,
                        help="gear steps taken from the start after a hang-up move")
    parser.add_argument("--hold", type=int, choices=(0, 1), default=1,
                        help="the loop and the dirty marks take hold, or ta alone")
    parser.add_argument("--ta-assert", type=int, default=TA_ASSERT, help="TA_ASSERT in words")
    parser.add_argument("--ta-release", type=int, default=TA_RELEASE, help="TA_RELEASE in words")
    parser.add_argument("--hang-lanes", type=int, default=None,
                        help="lanes of a hung word that keep the pattern, P/4 + 1 if not given")
    parser.add_argument("--hang-span", type=int, default=HANG_SPAN,
                        help="bits of the hang-up span after its first word")
    parser.add_argument("--zero-phase", type=float, default=None,
                        help="phase error in T that a zero jump closes the loop at, instead of "
                        "where it is")
    parser.add_argument("--hang-sweep",
                        help="list of phases in T: hang-up moves of zero-jump reads closed there")
    parser.add_argument("--short-step", type=int, default=SHORT_STEP,
                        help="gear steps taken from the start after a phase-only jump")
    parser.add_argument("--lanes", type=int, choices=(4, 8), default=LANES, help="P")
    parser.add_argument("--data-bits", type=int, default=DATA_BITS, help="data field, bits")
    parser.add_argument("--pr-channel", action="store_true",
                        help="partial-response channel on the target instead of PW50/T = 2")
    parser.add_argument("--timeline", action="store_true", help="print the clock timeline only")
    parser.add_argument("--list-slips", action="store_true",
                        help="print the seed, first slipped bit and preset error of every slip")
    parser.add_argument("--list-reads", action="store_true",
                        help="print the moves, slip, preamble-end phase and data bits beyond "
                        "0.25 T of every read")
    parser.add_argument("--jitter-snr", help="list of SNRs for the jitter table at omega = 1")
    parser.add_argument("--slope", action="store_true",
                        help="detector slope with the loop open, at omega = 1")
    parser.add_argument("--snr-norm", type=int, choices=(0, 1), default=int(SNR_NORM),
                        help="TIM_NORM[0], SNR factor enable")
    parser.add_argument("--snr-thresh", default=",".join(map(str, SNR_THRESH)),
                        help="TIM_SNR_THRESH, four ascending thresholds in 1/16 octave")
    parser.add_argument("--snr-gain", default=",".join(map(str, SNR_GAIN)),
                        help="TIM_SNR_GAIN, four gain codes in quarter octaves")
    parser.add_argument("--pat-norm", type=int, choices=(0, 1), default=int(PAT_NORM),
                        help="TIM_NORM[1], pattern factor enable")
    parser.add_argument("--pd-mask", type=int, choices=(0, 1), default=int(PD_MASK),
                        help="TIM_NORM[2], detector lanes of a TIM_SLOPE pair of weight 0 add "
                        "nothing")
    parser.add_argument("--pat-window", type=int, choices=range(4), default=PAT_WINDOW,
                        help="pattern block of 32 << PAT_WINDOW words")
    parser.add_argument("--pat-ref", type=lambda v: int(v, 0), default=PAT_REF,
                        help="expected table value per lane, unsigned 4.4")
    parser.add_argument("--pat-clamp", default=f"{PAT_MIN},{PAT_MAX}",
                        help="PAT_MIN,PAT_MAX in quarter octaves")
    parser.add_argument("--table", default=",".join(map(str, SLOPE_TABLE)),
                        help="TIM_SLOPE, 64 entries of 0 .. 15")
    parser.add_argument("--ta", help="thermal asperity BIT,LENGTH,LSB from the preamble start")
    parser.add_argument("--measure-table", action="store_true",
                        help="slope of every decided-level pair with the loop open, at omega = 1")
    parser.add_argument("--codes", action="store_true",
                        help="SNR measure and normalization codes of the reads")
    parser.add_argument("--registers", action="store_true",
                        help="print the register words of the settings")
    parser.add_argument("--scurve", action="store_true",
                        help="detector word sum and pattern weight against a held phase error, "
                        "at omega = 1")
    parser.add_argument("--trace", type=int, metavar="SEED",
                        help="phase error, integrator error and codes of one read at the first "
                        "offset of --ppm")
    parser.add_argument("--trace-bits", type=int, default=64, help="bits per line of --trace")
    args = parser.parse_args(argv[1:])
    LANES = args.lanes
    DATA_BITS = args.data_bits
    TA_ASSERT = args.ta_assert
    TA_RELEASE = args.ta_release

    start, end = numbers(args.dft, int)
    kp_acq, ki_acq, kp_trk, ki_trk = numbers(args.gains, int)
    setup = Setup(site=args.site, delay=args.delay, dft_start=start, dft_end=end,
                  window=args.window, sync_start=args.sync_start, kp_acq=kp_acq, ki_acq=ki_acq, kp_trk=kp_trk,
                  ki_trk=ki_trk, track=args.track, trim=args.trim, cordic=args.cordic,
                  blank=args.blank, preamble=args.preamble, latency=args.latency,
                  gear_step=args.gear_step, preset_error=args.preset_error, data=args.data,
                  max_run=args.max_run, ta_min_run=args.ta_min_run, ta_settle=args.ta_settle,
                  ta_fit=args.ta_fit, zero_step=args.zero_step, zero_hold=args.zero_hold,
                  zero_jump=args.zero_jump, short_step=args.short_step,
                  hang_words=args.hang_words, hang_lag=args.hang_lag, hang_blank=args.hang_blank,
                  hang_step=args.hang_step, hang_lanes=args.hang_lanes,
                  hang_span=args.hang_span, hold=bool(args.hold),
                  zero_phase=args.zero_phase)
    pat_min, pat_max = numbers(args.pat_clamp, int)
    table = tuple(numbers(args.table, int))
    if len(table) != 64 or min(table) < 0 or max(table) > 15:
        parser.error("--table needs 64 entries of 0 .. 15")
    setup = replace(setup, snr_norm=bool(args.snr_norm),
                    snr_thresh=tuple(numbers(args.snr_thresh, int)),
                    snr_gain=tuple(numbers(args.snr_gain, int)), pat_norm=bool(args.pat_norm),
                    pat_window=args.pat_window, pat_ref=args.pat_ref, pat_min=pat_min,
                    pat_max=pat_max, slope=table, pd_mask=bool(args.pd_mask),
                    ta=tuple(numbers(args.ta)) if args.ta else None)
    if args.ta_preamble:
        events = []
        for text in args.ta_preamble:
            fields = text.split(",")
            bit, length, level = numbers(",".join(fields[:3]))
            events.append((int(bit), int(length), level, *fields[3:]))
        setup.ta_preamble = events[0] if len(events) == 1 else events

    if args.registers:
        for name, word in registers(setup).items():
            print(f"{name:16s} 0x{word:08X}")
        return 0

    if args.timeline:
        for clock, event in timeline(setup):
            print(f"{clock:5d}  {event}")
        return 0
    if args.jitter_snr:
        print_jitter(setup, numbers(args.jitter_snr), args.trials, args.seed)
        return 0

    channel = Readback(args.snr, pr=args.pr_channel)
    if args.slope:
        print_slope(channel, setup, args.trials, args.seed)
        return 0
    if args.measure_table:
        print_slope_table(channel, setup, args.trials, args.seed)
        return 0
    if args.codes:
        print_codes(channel, setup, numbers(args.ppm), args.trials, args.seed, args.omega_nom)
        return 0
    if args.scurve:
        print_scurve(channel, setup, args.trials, args.seed)
        return 0
    if args.hang_sweep:
        print_hang(channel, setup, numbers(args.hang_sweep), args.trials, args.seed,
                   args.omega_nom)
        return 0
    if args.trace is not None:
        print_trace(channel, setup, numbers(args.ppm)[0], args.trace, args.omega_nom,
                    args.trace_bits)
        return 0
    print(f"snr {args.snr} dB, omega_nom {args.omega_nom}, site {setup.site}, delay {setup.delay}, "
          f"DFT {setup.dft_start}..{setup.dft_end} in {setup.window}-sample windows, "
          f"jump at clock {setup.jump_clock()} (word {setup.jump_word()}), gains {args.gains}, "
          f"gear {setup.track} step {setup.gear_step}, data {setup.data}")
    print_lock(channel, setup, numbers(args.ppm), args.trials, args.seed, args.omega_nom,
               args.list_slips, args.list_reads)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
