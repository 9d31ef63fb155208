#!/usr/bin/env python3
# =============================================================================
# ber_check.py : RTL BER curve against the floating-point model
# =============================================================================
"""Usage: ber_check.py [--jobs N] case_dir ...

Each case directory holds the scenario (case.scn), the ADC waveform the RTL
was fed (case.wave), the run log (run.log) and the sector dump (case.dump) of
one RTL run. The floating-point chain runs on the same waveform and counts
its errors over the same data bits, with its equalizer and gain adapted as
replay.py describes. The same chain with the trained taps and gain is printed
beside it. Cases of one SNR are pooled into one point of each curve.

Both curves are interpolated on log BER at 1e-3, and the RTL may need at
most 0.25 dB more SNR than the model. The RTL crossing is the last one in
SNR and the model crossing the first, so a slipped read above the crossing
moves the RTL figure and is never dropped. A run that did not pass fails the
check, because bits that never left the design are not counted. An LLR of 0
on a data bit is an erasure and counts as an error.

The gap is also found again on 2,000 bootstrap draws, in which the sectors
of every SNR point are drawn with replacement, the same draw for the RTL and
the model. The check passes only when the upper end of the 90 % interval
(the 95th percentile) is within the limit as well. A draw in which either
curve misses 1e-3 counts as beyond the limit.

The ideal-timing chain (floatmodel.chain, its own records sampled at the bit
instants) is printed as a second reference and does not take part.
"""

import argparse
import math
import os
import re
import sys
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass

import numpy as np

from floatmodel import BER_POINT, chain
from replay import replay
from scenario import read_scenario

MARGIN_DB     = 0.25
REPLICAS      = 2000
BOOT_SEED     = 11
PERCENTILE    = (5, 95)
MODEL_BITS    = 200000
FLOAT_SEED    = 3
EVENT_GAP     = 16        # bits, errors closer than this form one event
POSITION_BINS = 8
COUNTS        = re.compile(r"(\d+) bits checked, (\d+) bit errors")
SLIPS         = re.compile(r"TIMING slips (\d+) in")
JITTER        = re.compile(r"([\d.]+) T over all")


@dataclass
class Point:
    case_dir: str
    name: str
    snr_db: float
    bits: int
    errors: int
    clean: bool
    slips: int
    jitter: float
    rtl: list             # error flags of each sector
    model: list
    fixed: list
    model_slipped: bool
    model_jitter: float
    model_gain: float


def read_sectors(path):
    """Written bits and LLRs of every sector in the dump, in sector order."""
    sectors = []
    expected = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("exp "):
                expected = np.frombuffer(line[4:].strip().encode(), dtype=np.uint8) - ord("0")
            elif line.startswith("llr"):
                if expected is None:
                    raise ValueError(f"{path}:{number}: llr line without its exp line")
                sectors.append((expected, np.array(line.split()[1:], dtype=np.int64)))
                expected = None
    if expected is not None:
        raise ValueError(f"{path}: last sector has no llr line")
    return sectors


def error_flags(bits, llrs):
    """Bits decided wrongly, erased (LLR 0) or not delivered."""
    flags = np.ones(len(bits), dtype=bool)
    seen = llrs[:len(bits)]
    flags[:len(seen)] = (seen == 0) | ((seen < 0) != (bits[:len(seen)] == 1))
    return flags


def read_dump(path):
    """Error flags of every sector in the dump."""
    return [error_flags(bits, llrs) for bits, llrs in read_sectors(path)]


def zero_llrs(path):
    """Erased data bits of every sector in the dump."""
    return [int(np.sum(llrs[:len(bits)] == 0)) for bits, llrs in read_sectors(path)]


def measure(case_dir):
    scn = read_scenario(os.path.join(case_dir, "case.scn"))
    with open(os.path.join(case_dir, "run.log")) as handle:
        text = handle.read()
    found = COUNTS.findall(text)
    if not found:
        raise ValueError(f"{case_dir}: no bit count in run.log")
    bits, errors = (int(v) for v in found[-1])
    if bits == 0:
        raise ValueError(f"{case_dir}: no data bit checked")
    slips = SLIPS.search(text)
    jitter = JITTER.search(text)

    dump = os.path.join(case_dir, "case.dump")
    if not os.path.exists(dump):
        raise ValueError(f"{case_dir}: no case.dump, the BER cases run with +dump")
    rtl = read_dump(dump)
    erased = sum(zero_llrs(dump))

    # run.log leaves erased bits out of both counts
    if (sum(len(s) for s in rtl) != bits + erased
            or sum(int(s.sum()) for s in rtl) != errors + erased):
        raise ValueError(f"{case_dir}: case.dump holds {sum(len(s) for s in rtl)} bits and "
                         f"{sum(int(s.sum()) for s in rtl)} errors with {erased} erased, "
                         f"run.log {bits} and {errors}")
    bits += erased
    errors += erased

    # the model over the same data bits, cut into the same sectors
    result = replay(case_dir)
    if len(result.errors) != bits:
        raise ValueError(f"{case_dir}: the model counts {len(result.errors)} data bits, "
                         f"the RTL {bits}")
    ends = np.cumsum([len(s) for s in rtl])[:-1]
    return Point(case_dir, os.path.basename(case_dir.rstrip("/")), scn.snr_db, bits, errors,
                 "TEST PASSED" in text, int(slips.group(1)) if slips else -1,
                 float(jitter.group(1)) if jitter else math.nan, rtl,
                 np.split(result.errors, ends), np.split(result.fixed_errors, ends),
                 result.slipped, result.jitter, result.fragments[0].gain)


def ideal(args):
    case_dir, index, bits = args
    scn = read_scenario(os.path.join(case_dir, "case.scn"))
    return chain(scn, [FLOAT_SEED, index], max(bits, MODEL_BITS))


def crossing(curve, last):
    """SNR where a curve falls through BER_POINT, interpolated on log BER."""
    found = []
    for (snr0, ber0), (snr1, ber1) in zip(curve, curve[1:]):
        if ber0 >= BER_POINT > ber1 > 0:
            fraction = math.log(ber0 / BER_POINT) / math.log(ber0 / ber1)
            found.append(snr0 + fraction * (snr1 - snr0))
    if not found:
        return None
    return found[-1] if last else found[0]


def events(flags):
    """Error events (runs of errors closer than EVENT_GAP) as (start, count, span)."""
    where = np.flatnonzero(flags)
    if len(where) == 0:
        return []
    groups = np.split(where, np.flatnonzero(np.diff(where) >= EVENT_GAP) + 1)
    return [(int(g[0]), len(g), int(g[-1] - g[0] + 1)) for g in groups]


def snr_text(snr):
    return f"{snr:.2f} dB" if snr is not None else "no crossing"


def ber_text(errors, bits):
    return f"{errors / bits:10.3e}" if bits else f"{'none':>10s}"


# =============================================================================
# Report
# =============================================================================

def count(sectors):
    return sum(int(s.sum()) for s in sectors)


def print_curves(points):
    print("Same waveforms: the RTL and the floating-point chain on each case's case.wave.")
    print("The model is the adapted chain (LMS and gain loop at their float optimum) and")
    print("is checked. The fixed chain keeps the trained taps and gain and is not checked.")
    print()
    print(f"{'case':8s} {'snr_db':>6s} {'bits':>7s} {'rtl err':>7s} {'rtl ber':>10s} "
          f"{'model err':>9s} {'model ber':>10s} {'ratio':>5s} {'fixed err':>9s} "
          f"{'rtl jitter':>10s} {'model jitter':>12s} {'gain':>6s} {'rtl slips':>9s} "
          f"{'model slip':>10s}")
    for p in points:
        model = count(p.model)
        ratio = f"{p.errors / model:5.2f}" if model else f"{'-':>5s}"
        print(f"{p.name:8s} {p.snr_db:6.2f} {p.bits:7d} {p.errors:7d} {ber_text(p.errors, p.bits)} "
              f"{model:9d} {ber_text(model, p.bits)} {ratio} {count(p.fixed):9d} "
              f"{p.jitter:9.4f}T {p.model_jitter:11.4f}T {p.model_gain:6.3f} {p.slips:9d} "
              f"{'yes' if p.model_slipped else 'no':>10s}")


def pooled(points, errors_of):
    """BER curve with the cases of one SNR pooled."""
    totals = {}
    for p in points:
        bits, errors = totals.get(p.snr_db, (0, 0))
        totals[p.snr_db] = (bits + p.bits, errors + errors_of(p))
    return [(snr, errors / bits) for snr, (bits, errors) in sorted(totals.items())]


def print_pooled(points, snrs):
    print()
    print("Cases of one SNR pooled")
    print(f"{'snr_db':>6s} {'cases':>5s} {'bits':>8s} {'rtl err':>7s} {'rtl ber':>10s} "
          f"{'model err':>9s} {'model ber':>10s} {'ratio':>5s} {'fixed err':>9s}")
    for snr in snrs:
        group = [p for p in points if p.snr_db == snr]
        bits = sum(p.bits for p in group)
        rtl = sum(p.errors for p in group)
        model = sum(count(p.model) for p in group)
        ratio = f"{rtl / model:5.2f}" if model else f"{'-':>5s}"
        print(f"{snr:6.2f} {len(group):5d} {bits:8d} {rtl:7d} {ber_text(rtl, bits)} {model:9d} "
              f"{ber_text(model, bits)} {ratio} {sum(count(p.fixed) for p in group):9d}")


# =============================================================================
# Bootstrap over sectors
# =============================================================================

def bootstrap(points, replicas, seed):
    """Gap of each draw, infinite where a curve misses BER_POINT."""
    snrs = sorted({p.snr_db for p in points})
    bits, rtl, model = [], [], []
    for snr in snrs:
        group = [p for p in points if p.snr_db == snr]
        bits.append(np.array([len(s) for p in group for s in p.rtl]))
        rtl.append(np.array([int(s.sum()) for p in group for s in p.rtl]))
        model.append(np.array([int(s.sum()) for p in group for s in p.model]))

    rng = np.random.default_rng(seed)
    gaps = np.empty(replicas)
    for replica in range(replicas):
        rtl_curve, model_curve = [], []
        for point, snr in enumerate(snrs):
            draw = rng.integers(0, len(bits[point]), len(bits[point]))
            total = bits[point][draw].sum()
            rtl_curve.append((snr, rtl[point][draw].sum() / total))
            model_curve.append((snr, model[point][draw].sum() / total))
        rtl_snr = crossing(rtl_curve, last=True)
        model_snr = crossing(model_curve, last=False)
        gaps[replica] = math.inf if rtl_snr is None or model_snr is None else rtl_snr - model_snr
    return gaps


def interval(gaps):
    """90 % interval, widened to the next draw outward on either side."""
    return (float(np.percentile(gaps, PERCENTILE[0], method="lower")),
            float(np.percentile(gaps, PERCENTILE[1], method="higher")))


def print_sectors(points):
    print()
    print("Errors per sector, RTL/model")
    for p in points:
        pairs = [f"{int(r.sum())}/{int(m.sum())}" for r, m in zip(p.rtl, p.model)]
        print(f"{p.name:8s} " + " ".join(pairs))


def print_events(points):
    print()
    print(f"Error events (errors less than {EVENT_GAP} bits apart) and bits in error in both")
    print(f"{'case':8s} {'rtl events':>10s} {'per event':>9s} {'largest':>8s} {'span':>6s} "
          f"{'model events':>12s} {'per event':>9s} {'largest':>8s} {'shared bits':>11s}")
    for p in points:
        rtl = [e for s in p.rtl for e in events(s)]
        model = [e for s in p.model for e in events(s)]
        shared = sum(int(np.sum(r & m)) for r, m in zip(p.rtl, p.model))
        big = max(rtl, key=lambda e: e[1], default=(0, 0, 0))
        print(f"{p.name:8s} {len(rtl):10d} {p.errors / max(len(rtl), 1):9.2f} {big[1]:8d} "
              f"{big[2]:6d} {len(model):12d} "
              f"{sum(e[1] for e in model) / max(len(model), 1):9.2f} "
              f"{max((e[1] for e in model), default=0):8d} {shared:11d}")


def print_positions(points):
    print()
    print(f"Errors by position in the sector, in {POSITION_BINS} equal parts, RTL/model")
    for p in points:
        rtl = np.zeros(POSITION_BINS, dtype=np.int64)
        model = np.zeros(POSITION_BINS, dtype=np.int64)
        for r, m in zip(p.rtl, p.model):
            edges = np.linspace(0, len(r), POSITION_BINS + 1)
            rtl += np.histogram(np.flatnonzero(r), edges)[0]
            model += np.histogram(np.flatnonzero(m), edges)[0]
        print(f"{p.name:8s} " + " ".join(f"{a}/{b}" for a, b in zip(rtl, model)))


def main(argv):
    parser = argparse.ArgumentParser(description="RTL BER against the floating-point model")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("cases", nargs="+")
    args = parser.parse_args(argv[1:])
    if len(args.cases) < 2:
        print("FAIL  ber: a curve needs at least two cases")
        return 1

    with ProcessPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        try:
            points = sorted(pool.map(measure, args.cases), key=lambda p: p.snr_db)
        except (OSError, ValueError) as error:
            print(f"FAIL  ber: {error}")
            return 1
        snrs = sorted({p.snr_db for p in points})
        jobs = [(next(p.case_dir for p in points if p.snr_db == snr), index,
                 sum(p.bits for p in points if p.snr_db == snr))
                for index, snr in enumerate(snrs)]
        reference = list(pool.map(ideal, jobs))

    rtl = pooled(points, lambda p: p.errors)
    model = pooled(points, lambda p: count(p.model))
    fixed = pooled(points, lambda p: count(p.fixed))
    ideal_curve = [(snr, errors / bits) for snr, (errors, bits) in zip(snrs, reference)]
    rtl_snr = crossing(rtl, last=True)
    model_snr = crossing(model, last=False)

    print_curves(points)
    if len(snrs) < len(points):
        print_pooled(points, snrs)
    print()
    print(f"BER {BER_POINT:g} at {snr_text(rtl_snr)} (RTL), {snr_text(model_snr)} (model), "
          f"{snr_text(crossing(fixed, last=False))} (fixed chain)")
    print_sectors(points)
    print_events(points)
    print_positions(points)

    print()
    print("Ideal-timing reference: floatmodel.chain on its own records sampled at the bit")
    print("instants, for reading the timing loop apart from the detector (not checked)")
    print()
    print(f"{'snr_db':>6s} {'bits':>8s} {'errors':>8s} {'ber':>10s}")
    for snr, (errors, bits) in zip(snrs, reference):
        print(f"{snr:6.2f} {bits:8d} {errors:8d} {ber_text(errors, bits)}")
    print(f"BER {BER_POINT:g} at {snr_text(crossing(ideal_curve, last=False))} (ideal timing)")

    print()
    if rtl_snr is None or model_snr is None:
        which = "RTL" if rtl_snr is None else "model"
        print(f"FAIL  ber: the {which} curve does not cross {BER_POINT:g} in the range")
        return 1
    gap = rtl_snr - model_snr
    gaps = bootstrap(points, REPLICAS, BOOT_SEED)
    low, high = interval(gaps)
    missed = int(np.sum(np.isinf(gaps)))
    print(f"Bootstrap over sectors, {REPLICAS} draws: gap {gap:+.3f} dB, 90 % interval "
          f"{low:+.3f} to {high:+.3f} dB, {missed} draws without a crossing")
    print()

    unclean = [f"{p.snr_db:.2f}" for p in points if not p.clean]
    slipped = [f"{p.snr_db:.2f}" for p in points if p.slips > 0]
    passed = gap <= MARGIN_DB and high <= MARGIN_DB and not unclean
    note = f", runs not clean at {' '.join(unclean)} dB" if unclean else ""
    note += f", RTL read slipped at {' '.join(slipped)} dB" if slipped else ""
    print(f"{'pass' if passed else 'FAIL'}  ber: BER {BER_POINT:g} at {rtl_snr:.3f} dB (RTL) and "
          f"{model_snr:.3f} dB (model on the same waveforms), RTL {gap:+.3f} dB, 90 % interval "
          f"{low:+.3f} to {high:+.3f} dB over {len(points)} reads, limit {MARGIN_DB} dB on the "
          f"upper end{note}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
