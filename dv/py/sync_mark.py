#!/usr/bin/env python3
# =============================================================================
# sync_mark.py : sync-mark distances and loss against SYNC_TOL
# =============================================================================
"""Usage: sync_mark.py [--snr DB] [--bits N] [--seed S] [case_dir ...]

Prints the Hamming distance between the reset mark and every window of the
search that overlaps the preamble or the data after the mark, and for
SYNC_TOL 0, 1 and 2 the probability that a read misses its mark, matches
early in the preamble, or matches late in the data after a miss. The
detector errors are those of the floating-point chain at the given SNR, so
their bursts are the PR channel's own. Case folders with a sector dump
(+dump) add the RTL's own error bursts as a second record.
"""

import argparse
import os
import sys

import numpy as np

from ber_check import read_dump
from channel import seed_sequence
from detector import detect
from floatmodel import train
from scenario import Scenario
from training import TRAIN_PREAMBLE, training_record

# =============================================================================
# Medium and search, reset values and the testbench's preamble range
# =============================================================================

PATTERN      = 0xA1B7
LENGTH       = 16
WIN_START    = 256
WIN_END      = 576
PREAMBLES    = (288, 352)
SLACK        = 10          # framer bit count against the medium, -2 to P + 2
TOLERANCES   = (0, 1, 2)
DATA_DRAWS   = 20000


def mark_bits():
    return np.array([(PATTERN >> (LENGTH - 1 - i)) & 1 for i in range(LENGTH)], dtype=np.uint8)


def preamble(bits):
    return np.array([1 if i % 4 < 2 else 0 for i in range(bits)], dtype=np.uint8)


def distances(medium, mark, ends):
    return np.array([int(np.sum(medium[e - LENGTH + 1:e + 1] != mark)) for e in ends])


# =============================================================================
# Error records
# =============================================================================

def float_errors(snr_db, bits, seed):
    """Hard-decision error flags of the floating-point chain on random data."""
    scn = Scenario()
    scn.snr_db = snr_db
    train_seed, test_seed = seed_sequence(seed).spawn(2)
    fit = train(scn, train_seed)
    start = TRAIN_PREAMBLE + 64
    samples, a = training_record(scn.channel(), test_seed, bits)
    y = np.convolve(samples * fit.gain, fit.taps)[fit.delay:len(samples)]
    y, a = y[start:], a[start:len(y)]
    decided = detect(y, scn.target, fit.p1, fit.p2, fit.variance)
    return (decided[4:-4] != (a[4:-4] > 0)).astype(np.uint8)


def dump_errors(case_dirs):
    """Error flags of the RTL sectors in the dumps, sectors joined end to end."""
    sectors = []
    for case_dir in case_dirs:
        path = os.path.join(case_dir, "case.dump")
        if not os.path.exists(path):
            raise ValueError(f"{case_dir}: no case.dump")
        sectors += read_dump(path)
    if not sectors:
        raise ValueError("the dumps hold no sector")
    return np.concatenate(sectors).astype(np.uint8)


# =============================================================================
# Probabilities
# =============================================================================

def window_sums(errors):
    return np.convolve(errors, np.ones(LENGTH, dtype=np.int64), mode="valid")


def miss_rate(errors, tolerance):
    """Share of 16-bit windows with more than SYNC_TOL errors."""
    return float(np.mean(window_sums(errors) > tolerance))


def early_rate(errors, tolerance, bits):
    """Share of record offsets at which the errors make a window before the
    mark match, for a preamble of the given length."""
    mark = mark_bits()
    medium = np.concatenate([preamble(bits), mark])
    true_end = bits + LENGTH - 1
    first = max(LENGTH - 1, WIN_START - SLACK)
    offsets = len(errors) - len(medium) + 1
    in_window = window_sums(errors)
    hit = np.zeros(offsets, dtype=bool)
    for end in range(first, true_end):
        differ = (medium[end - LENGTH + 1:end + 1] != mark).astype(np.int64)
        lo = end - LENGTH + 1
        agree = np.correlate(errors.astype(np.int64), differ, mode="valid")[lo:lo + offsets]
        dist = int(differ.sum()) + in_window[lo:lo + offsets] - 2 * agree
        hit |= dist <= tolerance
    return float(np.mean(hit)), offsets


def late_rate(tolerance, bits, rng):
    """Chance that random data after a missed mark holds a match in the window."""
    mark = mark_bits()
    true_end = bits + LENGTH - 1
    last = WIN_END + SLACK
    data = rng.integers(0, 2, size=(DATA_DRAWS, last - true_end), dtype=np.uint8)
    medium = np.concatenate([np.tile(mark, (DATA_DRAWS, 1)), data], axis=1)
    hit = np.zeros(DATA_DRAWS, dtype=bool)
    for end in range(LENGTH, medium.shape[1]):
        dist = np.sum(medium[:, end - LENGTH + 1:end + 1] != mark, axis=1)
        hit |= dist <= tolerance
    return float(np.mean(hit))


def rate_text(value, count):
    return f"{value:9.2e}" if value > 0 else f"<{3.0 / count:8.1e}"


# =============================================================================
# Report
# =============================================================================

def print_distances():
    mark = mark_bits()
    bits = PREAMBLES[0]
    medium = np.concatenate([preamble(bits), mark, np.zeros(LENGTH, dtype=np.uint8)])
    true_end = bits + LENGTH - 1
    early = distances(medium, mark, range(true_end - LENGTH, true_end))
    periodic = distances(medium, mark, range(true_end - LENGTH - 3, true_end - LENGTH + 1))
    late_overlap = []
    for shift in range(1, LENGTH):
        late_overlap.append(int(np.sum(mark[shift:] != mark[:LENGTH - shift])))
    print(f"Mark 0x{PATTERN:04X}, {LENGTH} bits, preamble 1100 repeated, whole periods")
    print(f"{'shift':>5s} " + " ".join(f"{s:3d}" for s in range(1, LENGTH + 1)))
    print(f"{'early':>5s} " + " ".join(f"{d:3d}" for d in early[::-1]))
    print(f"{'late':>5s} " + " ".join(f"{d:3d}" for d in late_overlap) + "   (mark part only)")
    print(f"windows inside the preamble: {' '.join(str(d) for d in periodic)} "
          f"(four phases), least {int(periodic.min())}")
    least = int(min(early.min(), periodic.min()))
    print(f"least distance to a window before the mark: {least}")
    return least


def print_rates(name, errors, least, rng_seed):
    rng = np.random.default_rng(rng_seed)
    print()
    print(f"{name}: {len(errors)} bits, {int(errors.sum())} errors, BER {errors.mean():.3e}")
    print(f"{'tol':>3s} {'margin':>6s} {'miss':>9s} {'early':>9s} {'late|miss':>9s} "
          f"{'lost':>9s}")
    for tolerance in TOLERANCES:
        miss = miss_rate(errors, tolerance)
        early = max(early_rate(errors, tolerance, bits)[0] for bits in PREAMBLES)
        offsets = len(errors) - PREAMBLES[-1] - LENGTH + 1
        late = max(late_rate(tolerance, bits, rng) for bits in PREAMBLES)
        print(f"{tolerance:3d} {least - tolerance:6d} {rate_text(miss, len(errors))} "
              f"{rate_text(early, offsets)} {late:9.3f} {rate_text(miss + early, offsets)}")


def main(argv):
    parser = argparse.ArgumentParser(description="sync-mark distances and loss per SYNC_TOL")
    parser.add_argument("--snr", type=float, default=23.6)
    parser.add_argument("--bits", type=int, default=1000000)
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("cases", nargs="*")
    args = parser.parse_args(argv[1:])

    least = print_distances()
    print_rates(f"floating-point chain at {args.snr:.1f} dB", float_errors(args.snr, args.bits,
                                                                        args.seed),
                least, args.seed)
    if args.cases:
        try:
            errors = dump_errors(args.cases)
        except (OSError, ValueError) as error:
            print(f"FAIL  sync_mark: {error}")
            return 1
        print_rates("RTL sector dumps", errors, least, args.seed)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
