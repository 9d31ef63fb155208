# =============================================================================
# channel.py : readback waveform model of the recording channel
# =============================================================================
"""Readback model of a perpendicular recording channel.

Time is counted in bit periods T. Bit k of the medium occupies the cell
[k - 1/2, k + 1/2) and its instant is t = k, so sampling at omega = 1 and
phase 0 hits every bit instant. Written NRZ bit b gives magnetization a = 2b - 1.

Pulse. The head response to the magnetization is a unit-area Lorentzian of
width PW50, so the isolated transition response is a step
amp * (2/pi) * arctan(2t / PW50) from -amp to +amp, and amp is its peak.
Its derivative is the Lorentzian transition pulse h(t) = A / (1 + (2t/PW50)^2)
with A = 4 amp / (pi PW50). The response to one bit (a = 1) is the Lorentzian
integrated over the cell. At PW50/T = 2 it is 0.295, 0.165 and 0.066 of amp
at 0, 1 and 2 T, which suits the (1 + D)^2 family of targets. The Lorentzian
is cut at +-128 T, which loses about 0.5 % of the step height at PW50/T = 2
and changes nothing above 0.01/T.

Media noise. Every cell boundary moves by a Gaussian offset of RMS `jitter`
(in T), clipped to +-0.45 T so that transitions keep their order.

SNR. AWGN with variance sigma^2 in the band |f| < 1/(2T) is added at the head
output, and SNR = 10 log10(amp^2 / sigma^2). The noise is limited to that band
by a linear-phase low-pass before the CTF, so with the CTF off the samples at
the bit rate carry exactly sigma^2.

Analog chain. Baseline pulses of thermal asperities are added at the head
output. The CTF is a 4th-order Butterworth low-pass with its -3 dB corner at
`ctf`/T, and AC coupling a 1st-order high-pass at `ac`/T. Both are bilinear
designs on a grid of 16 points per T, applied in chunks with their state
carried over. The CTF delay at DC is removed (the samples are taken that much
later), so the bit instants stay at integer t.

Sampling. Sample n lies at t = n/omega + phase and is found by 4-point cubic
interpolation of the grid. The DC offset is added there, and the 6-bit ADC
rounds half up and saturates to -32..31.

Baseline wander. A slow drift of the baseline is a sine of a given amplitude
(ADC LSB) and period (T), added at the sample times with the DC offset.

Thermal asperity. The baseline pulse starts at the start of its first bit,
rises linearly over 4 T to its amplitude and then decays exponentially, down
to 5 % of the amplitude at the end of its length. A square asperity holds its
amplitude over its length and ends there.

Partial-response channel. In place of the head, the readback can be a clean
partial-response channel with a three-tap target (g0, g1, g2). Its bit
instants carry amp (g0 a_k + g1 a_k-1 + g2 a_k-2) / (|g0| + |g1| + |g2|), so
amp is its largest level, and a Hann-windowed sinc of +-32 T interpolates
between them. Its noise is white at the sample times with the sigma of the
SNR, and jitter, CTF and AC coupling do not apply to it.

Amplitude drift. A gain event (start in T, length in T, dB) scales the head
signal, not the noise or a thermal asperity, by a gain that moves linearly in
dB from 0 at its start to its full value at its end and holds it after. An
event of length 0 is a step. The gains of all events multiply.
"""

import math

import numpy as np
from scipy import signal

# =============================================================================
# Model constants
# =============================================================================

GRID        = 16        # fine grid points per T
CHUNK       = 1 << 20   # fine grid points per processing chunk
PULSE_SPAN  = 128       # Lorentzian kernel half length in T
NOISE_TAPS  = 16 * GRID + 1
CTF_ORDER   = 4
JITTER_CLIP = 0.45
TA_RISE     = 4.0
PR_SPAN     = 32        # half length of the partial-response interpolation pulse in T
ADC_MIN     = -32
ADC_MAX     = 31


class Channel:
    """Channel parameters of one scenario (times in T, levels in ADC LSB)."""

    def __init__(self, pw50, snr_db, jitter=0.0, ctf=0.0, ac=0.0, amp=20.0, pr=None):
        self.pr = None if pr is None else tuple(int(g) for g in pr)
        self.pw50 = float(pw50)
        self.snr_db = float(snr_db)
        self.jitter = float(jitter)
        self.ctf = float(ctf)
        self.ac = float(ac)
        self.amp = float(amp)

    @property
    def sigma(self):
        if not math.isfinite(self.snr_db):
            return 0.0
        return self.amp * 10.0 ** (-self.snr_db / 20.0)

    def ctf_sos(self):
        if self.ctf <= 0:
            return None
        return signal.butter(CTF_ORDER, self.ctf, "lowpass", fs=GRID, output="sos")

    def ac_sos(self):
        if self.ac <= 0:
            return None
        return signal.butter(1, self.ac, "highpass", fs=GRID, output="sos")

    def ctf_delay(self):
        """Group delay of the CTF at DC, in T."""
        sos = self.ctf_sos()
        if sos is None:
            return 0.0
        b, a = signal.sos2tf(sos)
        _, delay = signal.group_delay((b, a), w=[1e-4], fs=2 * np.pi)
        return float(delay[0]) / GRID

    def run_in(self):
        """Time in T that the filters need to settle before the first sample."""
        span = 64.0
        if self.ac > 0:
            span += min(5.0 / (2 * np.pi * self.ac), 16384.0)
        return span


def seed_sequence(seed):
    if isinstance(seed, np.random.SeedSequence):
        return seed
    return np.random.SeedSequence(seed)


def bit_span(channel, t_first, t_last):
    """Range of bit indices [lo, hi) that the samples in [t_first, t_last] depend on."""
    lo = math.floor(t_first - channel.run_in()) - PULSE_SPAN - 4
    hi = math.ceil(t_last + channel.ctf_delay()) + PULSE_SPAN + 4
    return lo, hi


# =============================================================================
# Fine-grid pieces
# =============================================================================

def _pulse_kernel(pw50):
    t = np.arange(-PULSE_SPAN * GRID, PULSE_SPAN * GRID + 1) / GRID
    return 2.0 / (np.pi * pw50 * GRID) / (1.0 + (2.0 * t / pw50) ** 2)


def _noise_filter():
    taps = signal.firwin(NOISE_TAPS, 0.5, window=("kaiser", 8.0), fs=GRID)
    return taps / np.sqrt(GRID * np.sum(taps ** 2))


def _magnetization(a, first_bit, edges, j_lo, j_hi):
    """Cell average of the magnetization at grid points j_lo .. j_hi-1."""
    count = j_hi - j_lo
    k_lo = math.floor(j_lo / GRID) - 1
    k_hi = math.ceil(j_hi / GRID) + 1
    start = a[k_lo - first_bit]
    steps = a[k_lo + 1 - first_bit:k_hi + 1 - first_bit].astype(np.float64) \
        - a[k_lo - first_bit:k_hi - first_bit]
    where = edges[k_lo + 1 - first_bit:k_hi + 1 - first_bit] * GRID - j_lo
    index = np.floor(where + 0.5).astype(np.int64)
    keep = (steps != 0) & (index < count)
    steps = steps[keep]
    where = where[keep]
    index = index[keep]

    # split each step between the two boxes it falls in
    left = steps * (index + 0.5 - where)
    right = steps - left
    early = index < 0
    left[early] = steps[early]
    right[early] = 0.0
    index[early] = 0
    impulses = np.bincount(index, left, minlength=count + 2)
    impulses += np.bincount(index + 1, right, minlength=count + 2)
    return start + np.cumsum(impulses[:count])


def _ta_baseline(events, j_lo, j_hi):
    return _ta_at(events, np.arange(j_lo, j_hi) / GRID)


def _ta_at(events, t):
    out = np.zeros(len(t))
    for start, length, level, *shape in events:
        if shape and shape[0] == "square":
            x = t - start
            out += np.where((x >= 0) & (x < length), level, 0.0)
            continue
        decay = max(length - TA_RISE, 1.0) / math.log(20.0)
        end = start + TA_RISE + 12.0 * decay
        if end < t[0] or start > t[-1]:
            continue
        x = t - start
        pulse = np.where(x < TA_RISE, x / TA_RISE, np.exp(-(x - TA_RISE) / decay))
        out += np.where((x >= 0) & (x < end - start), level * pulse, 0.0)
    return out


def _gain(events, j_lo, j_hi):
    """Signal gain at grid points j_lo .. j_hi-1."""
    return _gain_at(events, np.arange(j_lo, j_hi) / GRID)


def _gain_at(events, t):
    """Signal gain at times t (in T)."""
    level_db = np.zeros(len(t))
    for start, length, db in events:
        if length > 0:
            level_db += db * np.clip((t - start) / length, 0.0, 1.0)
        else:
            level_db += np.where(t >= start, db, 0.0)
    return 10.0 ** (level_db / 20.0)


def _cubic(values, position):
    """4-point Lagrange interpolation of values at fractional indices."""
    base = np.floor(position).astype(np.int64)
    x = position - base
    w0 = -x * (x - 1) * (x - 2) / 6
    w1 = (x + 1) * (x - 1) * (x - 2) / 2
    w2 = -(x + 1) * x * (x - 2) / 2
    w3 = (x + 1) * x * (x - 1) / 6
    return (w0 * values[base - 1] + w1 * values[base] + w2 * values[base + 1]
            + w3 * values[base + 2])


# =============================================================================
# Synthesis
# =============================================================================

def synthesize(channel, a, first_bit, times, ta_events=(), seed=0, gain_events=()):
    """Analog readback at the sample times (in T), before DC offset and ADC.

    a holds +-1 for bits first_bit .. first_bit + len(a) - 1 and must cover
    bit_span(channel, times[0], times[-1]). ta_events are (start time in T,
    length in T, amplitude in ADC LSB), with "square" as a fourth item for a
    square pulse, gain_events (start time in T, length in T, gain in dB).
    """
    jitter_seed, noise_seed = seed_sequence(seed).spawn(2)
    a = np.asarray(a, dtype=np.int8)
    times = np.asarray(times, dtype=np.float64)
    if channel.pr is not None:
        return _partial_response(channel, a, first_bit, times, ta_events, noise_seed, gain_events)

    # cell boundaries, edge k between bits k-1 and k
    edges = np.arange(first_bit, first_bit + len(a), dtype=np.float64) - 0.5
    if channel.jitter > 0:
        offset = np.random.default_rng(jitter_seed).normal(0.0, channel.jitter, len(a))
        edges += np.clip(offset, -JITTER_CLIP, JITTER_CLIP)

    kernel = _pulse_kernel(channel.pw50)
    half = PULSE_SPAN * GRID
    sigma = channel.sigma
    noise_rng = np.random.default_rng(noise_seed)
    noise_taps = _noise_filter()
    noise_history = noise_rng.standard_normal(NOISE_TAPS - 1) * sigma * np.sqrt(GRID)

    ctf = channel.ctf_sos()
    ac = channel.ac_sos()
    ctf_state = None if ctf is None else np.zeros((ctf.shape[0], 2))
    ac_state = None if ac is None else np.zeros((ac.shape[0], 2))

    positions = (times + channel.ctf_delay()) * GRID
    j_first = math.floor(positions[0] - channel.run_in() * GRID)
    j_end = math.ceil(positions[-1]) + 4
    out = np.empty(len(times))
    done = 0
    tail = np.zeros(0)
    tail_start = j_first

    for j_lo in range(j_first, j_end, CHUNK):
        j_hi = min(j_lo + CHUNK, j_end)

        # head output
        m = _magnetization(a, first_bit, edges, j_lo - half, j_hi + half)
        v = channel.amp * signal.oaconvolve(m, kernel, mode="valid")
        if gain_events:
            v *= _gain(gain_events, j_lo, j_hi)
        v += _ta_baseline(ta_events, j_lo, j_hi)

        # band-limited AWGN
        if sigma > 0:
            white = noise_rng.standard_normal(j_hi - j_lo) * sigma * np.sqrt(GRID)
            white = np.concatenate([noise_history, white])
            v += signal.oaconvolve(white, noise_taps, mode="valid")
            noise_history = white[-(NOISE_TAPS - 1):]

        # CTF and AC coupling
        if ctf is not None:
            v, ctf_state = signal.sosfilt(ctf, v, zi=ctf_state)
        if ac is not None:
            v, ac_state = signal.sosfilt(ac, v, zi=ac_state)

        # samples whose four neighbours are available
        values = np.concatenate([tail, v])
        base = tail_start
        stop = np.searchsorted(positions, j_hi - 3, side="left")
        if stop > done:
            out[done:stop] = _cubic(values, positions[done:stop] - base)
            done = stop
        tail = values[-4:]
        tail_start = j_hi - len(tail)

    if done != len(times):
        raise RuntimeError("sample grid not covered")
    return out


def _partial_response(channel, a, first_bit, times, ta_events, noise_seed, gain_events):
    """Clean partial-response readback at the sample times."""
    g = np.array(channel.pr, dtype=np.float64)
    levels = np.convolve(a.astype(np.float64), g)[:len(a)] * channel.amp / np.sum(np.abs(g))
    base = np.floor(times).astype(np.int64)
    out = np.zeros(len(times))
    for offset in range(-PR_SPAN, PR_SPAN + 1):
        bit = base + offset
        x = times - bit
        pulse = np.sinc(x) * np.where(np.abs(x) < PR_SPAN,
                                      np.cos(np.pi * x / (2 * PR_SPAN)) ** 2, 0.0)
        out += levels[bit - first_bit] * pulse
    if gain_events:
        out *= _gain_at(gain_events, times)
    out += _ta_at(ta_events, times)
    if channel.sigma > 0:
        out += np.random.default_rng(noise_seed).standard_normal(len(times)) * channel.sigma
    return out


def baseline_wander(times, amplitude, period):
    """Sinusoidal baseline drift in ADC LSB at the sample times (in T)."""
    return amplitude * np.sin(2.0 * np.pi * np.asarray(times, dtype=np.float64) / period)


def adc(analog, dc=0.0):
    """6-bit ADC: round half up and saturate."""
    return np.clip(np.floor(analog + dc + 0.5), ADC_MIN, ADC_MAX).astype(np.int64)
