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
"""

import os
import sys
from dataclasses import dataclass, field

import numpy as np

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
