#!/usr/bin/env python3
# =============================================================================
# sova_llr.py : LLR magnitude histogram and calibration at reset
# =============================================================================

import argparse
import math
import os
import re
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.join(HERE, "..", "..", "..")
sys.path.insert(0, os.path.join(ROOT, "dv", "py"))

import sova_model as model                                          # noqa: E402
from sova_ref import TARGET, FIR_TAPS, channel_record, trained_tables  # noqa: E402

SNR_DB        = 23.6
RECORDS       = 10
RECORD_BITS   = 200000
DEPTH         = 32
SATURATED_MAX = 0.20       # share of LLRs at 31
EXPECTED_MIN  = 20         # expected errors that make a magnitude bin count
RATIO_MAX     = 2.0        # measured against expected errors, either way


# =============================================================================
# Reset values of the register package
# =============================================================================

def reset_fields(path):
    """LLR_SCALE and REL_SHIFT of the LLR_SCALE reset constant in the register package."""
    with open(path) as handle:
        text = handle.read()

    def number(pattern):
        match = re.search(pattern, text)
        if not match:
            raise ValueError(f"{path}: no match for {pattern}")
        return match.group(1)

    reset = int(number(r"LlrScaleReset\s*=\s*32'h([0-9a-fA-F_]+)\s*;").replace("_", ""), 16)
    fields = []
    for name in ("Scale", "RelShift"):
        low = int(number(rf"LlrScale{name}Lsb\s*=\s*(\d+)\s*;"))
        width = int(number(rf"LlrScale{name}Width\s*=\s*(\d+)\s*;"))
        fields.append((reset >> low) & ((1 << width) - 1))
    return tuple(fields)


def nats_per_lsb(llr_scale, rel_shift, metric_scale):
    return 2.0 ** rel_shift / (2.0 * metric_scale * llr_scale / 4.0)


# =============================================================================
# Histogram
# =============================================================================

def measure(seed, llr_scale, rel_shift):
    from scenario import Scenario
    from training import Training

    scn = Scenario(snr_db=SNR_DB, target=TARGET, taps=FIR_TAPS)
    training = Training(scn, seed)
    tables = trained_tables(training, llr_scale)
    tables.rel_shift = rel_shift
    magnitudes, wrong = [], []
    for record in range(RECORDS):
        y, bits = channel_record(training, scn, seed + 1 + record, RECORD_BITS)
        llr, covered, _ = model.sova_windowed(y, tables, DEPTH)
        magnitudes.append(np.abs(llr[:covered]))
        wrong.append((llr[:covered] < 0) != (bits[:covered] == 1))
    return np.concatenate(magnitudes), np.concatenate(wrong), training.pdnp["scale"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--regs", default=os.path.join(ROOT, "rtl", "rfl_reg_pkg.sv"))
    args = parser.parse_args()

    failures = []

    def check(name, passed, detail):
        print(f"{'pass' if passed else 'FAIL'}  {name:40s} {detail}")
        if not passed:
            failures.append(name)

    llr_scale, rel_shift = reset_fields(args.regs)
    check("model reset equals register reset",
          (llr_scale, rel_shift) == (model.LLR_SCALE, model.REL_SHIFT),
          f"register LLR_SCALE {llr_scale} REL_SHIFT {rel_shift}, model "
          f"{model.LLR_SCALE} {model.REL_SHIFT}")

    magnitude, wrong, metric_scale = measure(args.seed, llr_scale, rel_shift)
    unit = nats_per_lsb(llr_scale, rel_shift, metric_scale)
    count = np.bincount(magnitude, minlength=model.LLR_MAX + 1)
    errors = np.bincount(magnitude, weights=wrong, minlength=model.LLR_MAX + 1)
    print(f"{len(magnitude)} bits at {SNR_DB} dB, {int(wrong.sum())} errors, "
          f"{unit:.3f} nats per LSB")

    print(f"{'|LLR|':>5s} {'bits':>9s} {'share %':>8s} {'errors':>7s} {'expected':>9s} "
          f"{'ratio':>6s}")
    worst = 1.0
    for value in range(1, model.LLR_MAX + 1):
        if count[value] == 0:
            continue
        expected = count[value] / (1.0 + math.exp(value * unit))
        ratio = errors[value] / expected
        print(f"{value:5d} {count[value]:9d} {100 * count[value] / len(magnitude):8.3f} "
              f"{int(errors[value]):7d} {expected:9.2f} {ratio:6.2f}")
        if expected >= EXPECTED_MIN:
            worst = max(worst, ratio, 1.0 / ratio if ratio > 0 else math.inf)

    check("no LLR of 0", count[0] == 0, f"{count[0]} LLRs of 0")
    saturated = count[model.LLR_MAX] / len(magnitude)
    check("LLRs at 31", saturated <= SATURATED_MAX,
          f"{100 * saturated:.2f} %, limit {100 * SATURATED_MAX:.0f} %")
    check("errors against the magnitude", worst <= RATIO_MAX,
          f"worst factor {worst:.2f} over bins of at least {EXPECTED_MIN} expected errors, "
          f"limit {RATIO_MAX}")
    print(f"unit-sova-llr: {len(failures)} checks failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
