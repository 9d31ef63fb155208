#!/usr/bin/env python3
# =============================================================================
# replay.py : floating-point chain on a case's own ADC waveform
# =============================================================================
"""Usage: replay.py case_dir [sector_bits]

The floating-point detector chain is run on the ADC words that the RTL was
fed. The frontend applies the trained gain and no DC correction. Timing
recovery is the acquisition model (zero-phase start, MM loop and Farrow)
with the trained FIR in its loop. The FIR and the PDNP Viterbi follow as in
the ideal-timing chain, with every table fitted on the same training record
as the registers of the case.

The adapted chain stands for the LMS and the decision-directed gain loop at
their floating-point optimum. The taps other than the held ones, and one
gain, are the least-squares fit of the FIR output to the target levels over
the data field, with the held taps kept at their trained ratio. The PDNP
tables stay as trained, as the design's do. The fixed chain keeps the trained
taps and gain.

Data bit i of a fragment is the interpolant i places after the one nearest
the first data bit on the medium, counted in stream order as the framer
counts them from the mark.

lms_replay runs the equalizer's LMS, as designed or with some of its
fixed-point aspects made ideal, on the input words and trim of an RTL run.
"""

import os
import sys
from dataclasses import dataclass, field, replace

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

from acquisition import LANES, Readback, Setup, farrow, run
from detector import detect
from floatmodel import train
from scenario import lay_out, read_scenario
from training import target_levels

# Register values of the BER cases (OMEGA_NOM at reset)
OMEGA_NOM    = 1.0
MARGIN_WORDS = 8
EDGE_BITS    = 64       # data bits at each end left out of the tap fit


class ReplayChannel(Readback):
    """Loop equalizer and preamble phases of the chain, for the timing model."""

    def __init__(self, scn, fit):
        self.scn = scn
        self.gain = fit.gain
        self.taps = fit.taps
        self.levels = np.unique([self._level(t) for t in range(8)]).astype(np.float64)

        # preamble phase at 1/(4T) that puts the FIR output on the target
        quarter = (-1j) ** np.arange(len(self.taps))
        fir = np.angle(np.sum(self.taps * quarter)) / (np.pi / 2)
        target = np.angle(np.sum(np.array(scn.target) * quarter[:3])) / (np.pi / 2)
        self.fir_phase = fir - round(fir)
        self.target_phase = target - round(target)


@dataclass
class Fragment:
    data_bits: int
    errors: np.ndarray
    fixed_errors: np.ndarray
    slipped: bool
    jitter: float
    gain: float
    taps: np.ndarray


@dataclass
class Replay:
    fragments: list = field(default_factory=list)

    @property
    def errors(self):
        """Error flags of the adapted chain on every data bit, in read order."""
        return np.concatenate([f.errors for f in self.fragments])

    @property
    def fixed_errors(self):
        return np.concatenate([f.fixed_errors for f in self.fragments])

    @property
    def slipped(self):
        return any(f.slipped for f in self.fragments)

    @property
    def jitter(self):
        return max(f.jitter for f in self.fragments)


def read_wave(path, lanes):
    table = np.loadtxt(path, dtype=np.int64, ndmin=2)
    if table.shape[1] != lanes + 1:
        raise ValueError(f"{path}: {table.shape[1]} columns, expected {lanes + 1}")
    return table[:, 0], table[:, 1:].reshape(-1)


def adapt(z, levels, rows, taps):
    """Gain and free taps at their least-squares optimum, held taps in trained ratio."""
    count = len(taps)
    cursor = count // 2 - 1
    held = [cursor - 1, cursor, cursor + 1]
    free = [i for i in range(count) if i not in held]
    history = np.stack([z[rows - i] for i in range(count)], axis=1)
    basis = np.column_stack([history[:, held] @ taps[held], history[:, free]])
    solution = np.linalg.lstsq(basis, levels, rcond=None)[0]
    adapted = np.zeros(count)
    adapted[held] = solution[0] * taps[held]
    adapted[free] = solution[1:]
    return adapted, float(solution[0])


def bit_errors(decided, start, data):
    seen = decided[start:start + len(data)]
    errors = np.ones(len(data), dtype=bool)
    errors[:len(seen)] = seen != data
    return errors


# =============================================================================
# LMS of the equalizer on a recorded input stream
# =============================================================================

# Design values of the LMS
TAP_FRACTION = 12       # accumulator bits below the 2.8 tap LSB
TAP_RANGE    = 1 << 21  # accumulator saturates at +-2^21
LEAK_SHIFT   = 15
UPDATE_DELAY = 8        # words from the adapted word to the first word that sees its update
LMS_LANES    = 1        # lanes adapted per word


@dataclass
class LmsSetup:
    """One LMS variant. The defaults are the design's.

    lanes    lanes adapted per word k, in turn from lane k mod (P / lanes), with the mean
             of their gradients as the step
    error    "rtl": e of the 8-bit y and the slicer, "float": e of the unrounded y
    state    "rtl": 22-bit accumulators and taps floor(acc / 4096),
             "float": exact taps, used rounded to 2.8
    leak     leak of 2^-LEAK_SHIFT towards the loaded taps
    held     "fixed": held taps at their loaded values, "gain": their common scale adapts
    start    "rtl": loaded taps, updates from the ACQ_LMS word, "fitted": start_taps,
             updates from the first data word
    """
    lanes: int = LMS_LANES
    error: str = "rtl"
    state: str = "rtl"
    leak: bool = True
    leak_shift: int = LEAK_SHIFT
    held: str = "fixed"
    start: str = "rtl"
    mu: int = 12
    delay: int = UPDATE_DELAY


LMS_IDEAL = LmsSetup(lanes=8, error="float", state="float", leak=False, held="gain",
                     start="fitted")


class Slicer:
    """e = y - yhat against the nearest target level, the smaller magnitude on a tie."""

    def __init__(self, target):
        g0, g1, g2 = target
        self.mags = np.sort(np.abs([g0 + g1 + g2, g0 + g1 - g2, g0 - g1 + g2, -g0 + g1 + g2]))
        self.thresholds = self.mags[:-1] + self.mags[1:]

    def error(self, y):
        magnitude = np.abs(y)
        pick = np.sum(2 * magnitude[..., None] > self.thresholds, axis=-1)
        error = magnitude - self.mags[pick]
        return np.where(y < 0, -error, error)


def lms_replay(z, trim, target, loaded, read_word, lms_word, data_word, stop_word, setup,
               start_taps=None):
    """Taps (2.8) that filter each input word, for words 0 to stop_word.

    z holds the equalizer input samples in stream order and trim the DC trim
    of each word (Q8.8), both as recorded. Words before read_word keep the
    loaded taps. The words are taken in blocks of setup.delay, whose taps
    depend on the updates of the block before only.
    """
    lanes = len(z) // len(trim)
    count = len(loaded)
    delay = setup.delay
    slicer = Slicer(target)
    cursor = count // 2 - 1
    held = np.zeros(count, dtype=bool)
    held[cursor - 1:cursor + 2] = True
    free = ~held
    padded = np.concatenate([np.zeros(count - 1, dtype=np.int64), z.astype(np.int64)])
    history = sliding_window_view(padded, count)[:, ::-1]
    loaded = np.asarray(loaded, dtype=np.int64)
    loaded_acc = loaded << TAP_FRACTION
    stride = lanes // setup.lanes
    lane_set = np.arange(setup.lanes) * stride
    scale = 2.0 ** -(setup.mu + 8) / setup.lanes

    if setup.start == "fitted":
        first, weights = data_word, np.asarray(start_taps, dtype=np.float64) / 256.0
    else:
        first, weights = lms_word, loaded / 256.0
    weights = weights.copy()
    trio = loaded[held] / 256.0
    gain = 1.0
    if setup.start == "fitted" and setup.held == "gain":
        gain = float(weights[held] @ trio / (trio @ trio))
    acc = loaded_acc.copy()
    previous = acc.copy()

    def used():
        if setup.state == "float":
            taps = weights.copy()
            if setup.held == "gain":
                taps[held] = gain * trio
            return np.minimum(np.maximum(np.floor(256.0 * taps + 0.5), -512), 511).astype(np.int64)
        return acc >> TAP_FRACTION

    words = np.empty((stop_word, count), dtype=np.int64)
    words[:] = loaded
    steps = {}
    for block in range(read_word, stop_word, delay):
        ks = np.arange(block, min(block + delay, stop_word))

        # taps of the block, one update of the block before per word
        for k in ks:
            step = steps.pop(k - delay, None)
            if step is not None:
                if setup.state == "float":
                    weights[free] -= step[:count][free]
                    gain -= step[count]
                else:
                    leak = (previous - loaded_acc) >> setup.leak_shift if setup.leak else 0
                    previous = acc
                    acc = acc.copy()
                    acc[free] = np.minimum(np.maximum((acc - step - leak)[free], -TAP_RANGE),
                                           TAP_RANGE - 1)
            words[k] = used()

        # errors and steps of the adapted words of the block
        adapted = ks[(ks >= first) & (ks < stop_word - delay)]
        if len(adapted) == 0:
            continue
        samples = (adapted * lanes + adapted % stride)[:, None] + lane_set[None, :]
        rows = history[samples]
        total = np.einsum("wli,wi->wl", rows, words[adapted]) + 128 - trim[adapted][:, None]
        if setup.error == "float":
            y = (total - 128) / 256.0
        else:
            y = np.clip(total >> 8, -128, 127)
        error = slicer.error(y)
        gradient = np.einsum("wl,wli->wi", error, rows)
        if setup.state == "float":
            step = gradient * scale
            if setup.leak:
                step = step + 2.0 ** -setup.leak_shift * (weights - loaded / 256.0)
            trio_step = np.einsum("wl,wl->w", error, rows[:, :, held] @ trio) * scale
            if setup.held != "gain":
                trio_step[:] = 0.0
            step = np.concatenate([step, trio_step[:, None]], axis=1)
        else:
            if setup.error == "float":
                step = np.floor(gradient * 2.0 ** (TAP_FRACTION - setup.mu) / setup.lanes)
                step = step.astype(np.int64)
            else:
                step = ((gradient << TAP_FRACTION) // setup.lanes) >> setup.mu
        for k, row in zip(adapted, step):
            steps[k] = row
    return words


def replay(case_dir, omega_nom=OMEGA_NOM, setup=None):
    """Hard-decision error flags of the chain on the waveform of one case."""
    scn = read_scenario(os.path.join(case_dir, "case.scn"))
    if scn.lanes != LANES:
        raise ValueError(f"{case_dir}: the timing model has {LANES} lanes, the case {scn.lanes}")
    gate, samples = read_wave(os.path.join(case_dir, "case.wave"), scn.lanes)

    # Take the seeds as wavegen.py does. Spawning is stateful, so train_seed
    # is used once only, or its training record would differ from the one
    # behind the registers.
    bits_seed, _, train_seed = np.random.SeedSequence(scn.noise_seed).spawn(3)
    layout = lay_out(scn, bits_seed)
    if layout.words != len(gate) or np.any(layout.gate != gate):
        raise ValueError(f"{case_dir}: read gate of case.wave differs from the scenario layout")
    fit = train(scn, train_seed)
    channel = ReplayChannel(scn, fit)
    setup = setup or Setup()
    x = samples * fit.gain

    rises = np.flatnonzero(np.diff(np.concatenate([[0], gate])) == 1)
    result = Replay()
    for rise, k0, fragment in zip(rises, layout.starts, scn.fragments):
        words = min(fragment.length // LANES + MARGIN_WORDS, len(gate) - rise - 1)
        positions, _, _, _ = run(channel, setup, x, int(rise), omega_nom, words, omega=scn.omega)
        z = np.array([farrow(x, p) for p in positions])

        # data field from the interpolant nearest the first data bit
        nearest = np.floor(positions / scn.omega + scn.phase + 0.5).astype(np.int64)
        first = k0 + fragment.preamble + fragment.sync_len
        start = int(np.searchsorted(nearest, first))
        stop = min(start + fragment.data_bits, len(z))
        span = nearest[start:stop]
        slipped = bool(np.any(np.diff(span) != 1) or span[0] != first)
        offset = positions[start:stop] / scn.omega + scn.phase - span

        # converged equalizer against the medium bits at each interpolant
        levels = target_levels(layout.a[nearest - layout.first_bit], scn.target)
        rows = np.arange(start + EDGE_BITS, stop - EDGE_BITS)
        taps, gain = adapt(z, levels[rows - fit.delay], rows, fit.taps)

        flags = []
        for weights in (taps, fit.taps):
            y = np.convolve(z, weights)[fit.delay:len(z)]
            decided = detect(y, scn.target, fit.p1, fit.p2, fit.variance)
            flags.append(bit_errors(decided, start, fragment.data))
        result.fragments.append(Fragment(fragment.data_bits, flags[0], flags[1], slipped,
                                         float(np.std(offset)), gain, taps))
    return result


def main(argv):
    if len(argv) not in (2, 3):
        sys.stderr.write(__doc__ + "\n")
        return 2
    result = replay(argv[1])
    sector_bits = int(argv[2]) if len(argv) == 3 else len(result.errors)
    for name, errors in (("adapted", result.errors), ("fixed", result.fixed_errors)):
        counts = [int(np.sum(errors[i:i + sector_bits]))
                  for i in range(0, len(errors), sector_bits)]
        print(f"{name:8s} {len(errors)} bits, {int(np.sum(errors))} errors, per sector "
              + " ".join(str(c) for c in counts))
    print(f"jitter {result.jitter:.4f} T, {'slipped' if result.slipped else 'no slip'}, "
          f"gain x{result.fragments[0].gain:.4f}, taps {np.round(256 * result.fragments[0].taps)}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
