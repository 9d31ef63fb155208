# =============================================================================
# training.py : gain, FIR and PDNP training for the register file
# =============================================================================
"""Training of the frontend gain, the FIR taps and the PDNP tables.

The training record is generated with the scenario's channel at omega = 1,
phase 0, no DC offset and no thermal asperity: a 2T preamble of 512 bits and
then 40,000 random bits. The gain is set so that the mean x^2 of the preamble
at the frontend output (ADC sample times the 4.8 gain, rounded half up and
saturated to 8 bits) equals AGC_TARGET.

FIR. The taps are the least-squares (MMSE) solution over the random bits for
y[n] = sum w_i x[n-i] against the target levels of bit n - D, with every tap
free. D is the delay with the lowest error among those whose largest tap is
the cursor C = N/2 - 1. The taps are rounded to signed 2.8. The design's FIR
output is round((sum w_i x[n-i]) / 256), half up, saturated to 8 bits.

PDNP. With y_k aligned to bit k, the noise y_k - yhat_k of each pattern class
{b_k, b_k-1, b_k-2} is fitted by a 2-tap predictor (least squares, rounded to
signed 1.6). The residual variance sigma_c^2 is then measured with the
design's integer branch metric on the true branch. The metric
K (z - m)^2 / sigma_c^2 + K ln sigma_c^2 is mapped onto the shift-add weight
and the bias. Each weight is rounded in the log domain, and the bias uses the
variance that the rounded weight stands for, relative to the smallest.

K is fixed at 10, so the metric holds 2K = 20 units per nat and the SOVA's
reliabilities have a known scale. A branch on the true path then stays below
255 out to about five sigma. The weight is capped at 1.0, although the format
holds 1.5, so a class with a variance below K (10 LSB^2) gets weight 1.0 and
fewer units per nat than the format states. At 1.5 the clip of the branch
metric at 255 sits at a branch error of 13 LSB, inside the 16 LSB that the
competing path of an adjacent-bit error has on its first branches at the
target (8, 16, 8). The clip then shortens that event by about 13 % at high
SNR and swaps bit pairs that the unclipped metric decides correctly.
"""

import math

import numpy as np

from channel import adc, bit_span, seed_sequence, synthesize

TRAIN_PREAMBLE = 512
TRAIN_BITS     = 40000
GAIN_MAX       = 4095
MU_PRE         = 4
MU_DD          = 4
METRIC_SCALE   = 10.0    # K, half the metric units per nat
VARIANCE_FLOOR = 0.25
WEIGHT_MAX     = 1.0     # a 16 LSB branch error just reaches the clip at 255

FIR_TAP     = 0x100
TARGET      = 0x0C4
AGC_TARGET  = 0x0A0
AGC_CTRL    = 0x0A4
PDNP_PRED   = 0x200
PDNP_WEIGHT = 0x220
BRANCH_M    = 0x280


def round_half_up(value):
    return np.floor(np.asarray(value, dtype=np.float64) + 0.5).astype(np.int64)


def target_levels(a, target):
    """Noiseless target level of every bit k (a[k], a[k-1], a[k-2]); the first two are 0."""
    g0, g1, g2 = target
    levels = np.zeros(len(a), dtype=np.int64)
    levels[2:] = g0 * a[2:] + g1 * a[1:-1] + g2 * a[:-2]
    return levels


# =============================================================================
# Training record and frontend
# =============================================================================

def training_record(channel, seed, bits=TRAIN_BITS):
    """ADC samples and NRZ symbols of the training record, sample k at bit k."""
    bit_seed, wave_seed = seed_sequence(seed).spawn(2)
    count = TRAIN_PREAMBLE + bits
    times = np.arange(count, dtype=np.float64)
    lo, hi = bit_span(channel, times[0], times[-1])
    b = np.random.default_rng(bit_seed).integers(0, 2, hi - lo, dtype=np.int8)
    b[-lo:-lo + TRAIN_PREAMBLE] = np.resize([1, 1, 0, 0], TRAIN_PREAMBLE)
    a = 2 * b.astype(np.int64) - 1
    analog = synthesize(channel, a, lo, times, seed=wave_seed)
    return adc(analog), a[-lo:-lo + count]


def frontend(samples, gain):
    return np.clip((samples * gain + 128) >> 8, -128, 127)


def train_gain(samples, agc_target):
    preamble = samples[64:TRAIN_PREAMBLE - 64].astype(np.float64)
    power = np.mean(preamble ** 2)
    if power <= 0:
        raise ValueError("no preamble signal to train the gain on")
    gain = int(round_half_up(256.0 * math.sqrt(agc_target / power)))
    return min(max(gain, 1), GAIN_MAX)


# =============================================================================
# FIR
# =============================================================================

def fir_output(x, taps):
    acc = np.convolve(x, taps)[:len(x)]
    return np.clip((acc + 128) >> 8, -128, 127)


def mmse_taps(x, a, target, count):
    """Floating-point MMSE taps and the decision delay."""
    cursor = count // 2 - 1
    rows = np.arange(TRAIN_PREAMBLE + 64, len(x) - 64)
    matrix = np.stack([x[rows - i] for i in range(count)], axis=1).astype(np.float64)
    levels = target_levels(a, target)
    gram = matrix.T @ matrix

    best = None
    for delay in range(count + 2):
        wanted = levels[rows - delay].astype(np.float64)
        taps = np.linalg.solve(gram, matrix.T @ wanted)
        error = np.mean((matrix @ taps - wanted) ** 2)
        candidate = (np.argmax(np.abs(taps)) != cursor, error, delay, taps)
        if best is None or candidate[:2] < best[:2]:
            best = candidate
    off_cursor, _, delay, taps = best
    if off_cursor:
        raise ValueError("no decision delay puts the largest tap on the cursor")
    return taps, delay


def train_fir(x, a, target, count):
    """MMSE taps in 2.8 LSB and the decision delay."""
    taps, delay = mmse_taps(x, a, target, count)
    return np.clip(round_half_up(256.0 * taps), -512, 511), delay


# =============================================================================
# PDNP
# =============================================================================

def weight_fields(weight):
    """WSHIFT and WADD whose shift-add weight, at most WEIGHT_MAX, is nearest in the log domain."""
    best = None
    for shift in range(8):
        for add in (0, 1):
            value = 2.0 ** -shift * (1.5 if add else 1.0)
            if value > WEIGHT_MAX:
                continue
            distance = abs(math.log(value / weight))
            if best is None or distance < best[0]:
                best = (distance, shift, add, value)
    return best[1:]


def branch_constants(target, p1, p2):
    """M_t for the 32 branches t = {b_k .. b_k-4}, b_k the MSB."""
    table = np.zeros(32, dtype=np.int64)
    g0, g1, g2 = target
    for t in range(32):
        a = [2 * ((t >> (4 - j)) & 1) - 1 for j in range(5)]
        level = [g0 * a[j] + g1 * a[j + 1] + g2 * a[j + 2] for j in range(3)]
        c = t >> 2
        value = level[0] - p1[c] / 64.0 * level[1] - p2[c] / 64.0 * level[2]
        table[t] = min(max(int(round_half_up(value)), -128), 127)
    return table


def pattern_index(a, width):
    """Pattern of bits k .. k-width+1 at every k (b_k the MSB); early entries are partial."""
    b = (a > 0).astype(np.int64)
    index = np.zeros(len(a), dtype=np.int64)
    for j in range(width):
        shifted = np.zeros(len(a), dtype=np.int64)
        shifted[j:] = b[:len(b) - j]
        index |= shifted << (width - 1 - j)
    return index


def branch_error(y, a, target, p1, p2, table):
    """Design's d_t on the true branch at every k (the first four are not valid)."""
    branch = pattern_index(a, 5)
    c = branch >> 2
    y1 = np.roll(y, 1)
    y2 = np.roll(y, 2)
    prediction = (p1[c] * y1 + p2[c] * y2 + 32) >> 6
    return y - prediction - table[branch]


def predictor_fit(y, a, target):
    """Floating-point predictors and residual variances of the 8 pattern classes."""
    levels = target_levels(a, target)
    noise = np.asarray(y, dtype=np.float64) - levels
    c = pattern_index(a, 3)
    coef = np.zeros((8, 2))
    variance = np.zeros(8)
    for cls in range(8):
        k = np.nonzero(c == cls)[0]
        k = k[k >= 4]
        if len(k) < 16:
            raise ValueError(f"too few samples of pattern class {cls}")
        basis = np.stack([noise[k - 1], noise[k - 2]], axis=1)
        coef[cls], *_ = np.linalg.lstsq(basis, noise[k], rcond=None)
        variance[cls] = np.mean((noise[k] - basis @ coef[cls]) ** 2)
    return coef[:, 0], coef[:, 1], variance


def fit_predictors(y, a, target):
    p1, p2, _ = predictor_fit(y, a, target)
    return (np.clip(round_half_up(64.0 * p1), -128, 127),
            np.clip(round_half_up(64.0 * p2), -128, 127))


def train_pdnp(y, a, target):
    """Predictors, weights, biases and branch constants from aligned y and a."""
    y = np.asarray(y, dtype=np.int64)
    p1, p2 = fit_predictors(y, a, target)
    table = branch_constants(target, p1, p2)
    d = branch_error(y, a, target, p1, p2, table)
    c = pattern_index(a, 3)
    variance = np.zeros(8)
    for cls in range(8):
        k = np.nonzero(c == cls)[0]
        k = k[k >= 4]
        variance[cls] = max(np.mean(d[k].astype(np.float64) ** 2), VARIANCE_FLOOR)

    scale = METRIC_SCALE
    fields = [weight_fields(scale / v) for v in variance]
    stands_for = np.array([scale / value for _, _, value in fields])
    bias = np.clip(round_half_up(scale * np.log(stands_for / stands_for.min())), 0, 255)
    return {
        "p1": p1, "p2": p2, "m": table, "variance": variance, "scale": scale,
        "wshift": np.array([f[0] for f in fields]), "wadd": np.array([f[1] for f in fields]),
        "bias": bias,
    }


# =============================================================================
# Whole training and register file
# =============================================================================

class Training:
    """Trained register values of one scenario."""

    def __init__(self, scn, seed):
        channel = scn.channel()
        samples, a = training_record(channel, seed)
        self.target = tuple(scn.target)
        self.agc_target = scn.agc_target
        self.gain = train_gain(samples, scn.agc_target)
        self.x = frontend(samples, self.gain)
        self.a = a
        self.taps, self.delay = train_fir(self.x, a, self.target, scn.taps)
        y = fir_output(self.x, self.taps)
        self.y = y[self.delay:]
        self.a_aligned = a[:len(self.y)]
        start = TRAIN_PREAMBLE + 64
        self.pdnp = train_pdnp(self.y[start:], self.a_aligned[start:], self.target)

    def registers(self):
        writes = [(FIR_TAP + 4 * i, int(w) & 0x3FF) for i, w in enumerate(self.taps)]
        g0, g1, g2 = self.target
        writes.append((TARGET, (g0 & 0x3F) | (g1 & 0x3F) << 8 | (g2 & 0x3F) << 16))
        writes.append((AGC_TARGET, self.agc_target & 0xFFFF))
        writes.append((AGC_CTRL, self.gain | MU_PRE << 16 | MU_DD << 20))
        pdnp = self.pdnp
        for c in range(8):
            writes.append((PDNP_PRED + 4 * c, (pdnp["p1"][c] & 0xFF) | (pdnp["p2"][c] & 0xFF) << 8))
        for c in range(8):
            writes.append((PDNP_WEIGHT + 4 * c,
                           int(pdnp["wshift"][c]) | int(pdnp["wadd"][c]) << 3
                           | int(pdnp["bias"][c]) << 8))
        for t in range(32):
            writes.append((BRANCH_M + 4 * t, int(pdnp["m"][t]) & 0xFF))
        return writes


def write_registers(path, writes):
    with open(path, "w") as handle:
        for offset, value in writes:
            handle.write(f"0x{offset:03x} 0x{value:08x}\n")
