#!/usr/bin/env python3
# =============================================================================
# llr_check.py : LLR magnitudes against the written bits
# =============================================================================
"""Usage: llr_check.py case_dir ...

Each case directory holds the run log (run.log) and the sector dump
(case.dump) of one RTL run. The data bits of all cases are pooled and
sorted by the magnitude of their LLR. A magnitude m stands for a wrong
decision with probability 1 / (1 + exp(m * u)), with u the unit of the LLR
in nats per LSB, so each magnitude bin has an expected error count that the
measured count is held against.

The check fails when more than 20 % of the LLRs sit at 31, or when a bin
with at least 20 expected errors shows a measured count outside a factor of
2 of the expected one. An LLR of 0 on a data bit is an erasure and counts as
an error. A run that did not pass, or whose dump disagrees with its log,
fails the check.
"""

import math
import os
import sys

import numpy as np

from ber_check import COUNTS, read_sectors

# Unit of the LLR at the reset REL_SHIFT 5 and LLR_SCALE 1.25 (Riffle-RDC
# Interface Datasheet, section 10.3)
U_NATS_PER_LSB = 1.28

LLR_MAX        = 31
SATURATED_MAX  = 0.20
MIN_EXPECTED   = 20.0
FACTOR         = 2.0


def measure(case_dir):
    """Magnitude and error flag of every data bit of one case."""
    with open(os.path.join(case_dir, "run.log")) as handle:
        text = handle.read()
    if "TEST PASSED" not in text:
        raise ValueError(f"{case_dir}: the run did not pass")
    found = COUNTS.findall(text)
    if not found:
        raise ValueError(f"{case_dir}: no bit count in run.log")
    bits, errors = (int(v) for v in found[-1])
    if bits == 0:
        raise ValueError(f"{case_dir}: no data bit checked")

    dump = os.path.join(case_dir, "case.dump")
    if not os.path.exists(dump):
        raise ValueError(f"{case_dir}: no case.dump, the case runs with +dump")
    magnitudes, wrong = [], []
    for written, llrs in read_sectors(dump):
        if len(llrs) != len(written):
            raise ValueError(f"{case_dir}: a sector of {len(written)} bits has {len(llrs)} LLRs")
        magnitudes.append(np.abs(llrs))
        wrong.append((llrs == 0) | ((llrs < 0) != (written == 1)))
    if not magnitudes:
        raise ValueError(f"{case_dir}: case.dump holds no sector")
    magnitudes = np.concatenate(magnitudes)
    wrong = np.concatenate(wrong)

    # run.log leaves erased bits out of both counts
    erased = int(np.sum(magnitudes == 0))
    if len(magnitudes) != bits + erased or int(wrong.sum()) != errors + erased:
        raise ValueError(f"{case_dir}: case.dump holds {len(magnitudes)} bits and "
                         f"{int(wrong.sum())} errors with {erased} erased, "
                         f"run.log {bits} and {errors}")
    if magnitudes.max() > LLR_MAX:
        raise ValueError(f"{case_dir}: LLR magnitude {magnitudes.max()} beyond {LLR_MAX}")
    return magnitudes, wrong


def main(argv):
    if len(argv) < 2:
        print(__doc__.strip().splitlines()[0])
        print("FAIL  llr: no case")
        return 1
    try:
        cases = [measure(case_dir) for case_dir in argv[1:]]
    except (OSError, ValueError) as error:
        print(f"FAIL  llr: {error}")
        return 1
    magnitudes = np.concatenate([c[0] for c in cases])
    wrong = np.concatenate([c[1] for c in cases])

    # histogram
    values = np.arange(LLR_MAX + 1)
    count = np.bincount(magnitudes, minlength=LLR_MAX + 1)
    errors = np.bincount(magnitudes, weights=wrong, minlength=LLR_MAX + 1).astype(np.int64)
    expected = count / (1.0 + np.exp(values * U_NATS_PER_LSB))
    total = len(magnitudes)
    saturated = count[LLR_MAX] / total

    print(f"{total} data bits in {len(cases)} cases, {int(wrong.sum())} errors "
          f"(BER {wrong.mean():.3e}), u = {U_NATS_PER_LSB} nat per LSB")
    print()
    print("Histogram of |LLR|")
    print(f"{'|LLR|':>5s} {'bits':>9s} {'share %':>8s}")
    for value in values:
        if count[value]:
            print(f"{value:5d} {count[value]:9d} {100 * count[value] / total:8.3f}")

    # per-bin table
    print()
    print(f"Errors of each bin against 1 / (1 + exp(|LLR| u)), checked where at least "
          f"{MIN_EXPECTED:g} are expected")
    print(f"{'|LLR|':>5s} {'bits':>9s} {'errors':>7s} {'expected':>10s} {'ratio':>7s}  verdict")
    outside = []
    checked = 0
    for value in values:
        if count[value] == 0:
            continue
        ratio = errors[value] / expected[value]
        if expected[value] < MIN_EXPECTED:
            verdict = "not checked"
        elif 1.0 / FACTOR <= ratio <= FACTOR:
            verdict = "within"
            checked += 1
        else:
            verdict = "OUTSIDE"
            checked += 1
            outside.append(f"{value} ({errors[value]} for {expected[value]:.1f})")
        print(f"{value:5d} {count[value]:9d} {errors[value]:7d} {expected[value]:10.1f} "
              f"{ratio:7.3f}  {verdict}")

    print()
    passed = saturated <= SATURATED_MAX and not outside and checked > 0
    notes = []
    if saturated > SATURATED_MAX:
        notes.append(f"{100 * saturated:.1f} % of the LLRs at {LLR_MAX}, "
                     f"limit {100 * SATURATED_MAX:.0f} %")
    if outside:
        notes.append(f"{len(outside)} of {checked} checked bins outside a factor of "
                     f"{FACTOR:g}: |LLR| {', '.join(outside)}")
    if checked == 0:
        notes.append(f"no bin with {MIN_EXPECTED:g} expected errors")
    summary = "; ".join(notes) if notes else (
        f"{100 * saturated:.1f} % of the LLRs at {LLR_MAX}, {checked} checked bins within a "
        f"factor of {FACTOR:g}")
    print(f"{'pass' if passed else 'FAIL'}  llr: {summary}, u {U_NATS_PER_LSB} nat per LSB")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
