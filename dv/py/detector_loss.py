#!/usr/bin/env python3
# =============================================================================
# detector_loss.py : SNR loss of the fixed-point detector, step by step
# =============================================================================
"""Usage: detector_loss.py [--snr first:last:step] [--bits N] [--records R]
                        [--seed S] [--steps name ...]

Runs the floating-point chain of floatmodel.py (ideal timing, float FIR) and
feeds the same equalized samples to detectors that add the design's
quantization one step at a time, ending with the bit-exact windowed SOVA of
sova_model.py on the tables of training.py. Each step keeps the ones above
it. Every detector sees the same records. The errors of every step are
printed per SNR point, then the SNR of BER 1e-3 and the loss against the
floating-point detector, both at the crossing and as the mean over the points
of the SNR that the floating-point detector needs less for the same BER.
"""

import argparse
import sys

import numpy as np

import detector
import sova_model
from channel import seed_sequence
from floatmodel import crossing
from scenario import Scenario
from training import (TRAIN_PREAMBLE, Training, fir_output, frontend,
                      mmse_taps, pattern_index, predictor_fit, round_half_up, train_gain,
                      train_pdnp, training_record)

DEPTH     = 32
AMP       = 16.0
AGC       = 512
CHUNK     = 2048
LONG      = 2048
LONG_WARM = 64

STEPS = (
    ("float",     "floating-point detector, float y"),
    ("y8",        "y rounded and saturated to 8 bits"),
    ("pred",      "predictors in 1.6"),
    ("integer_d", "integer prediction and M_t"),
    ("weight",    "shift-add weights, exact bias"),
    ("bias",      "integer bias and shifts"),
    ("saturate",  "q at 63, BM at 255"),
    ("long_sova", "SOVA D = 32, windows of 2048"),
    ("sova",      "SOVA windows B = 128, A = 16"),
    ("rtl_fir",   "same, 2.8 taps on 8-bit x"),
)


# =============================================================================
# Metrics
# =============================================================================

def history(y):
    y = np.asarray(y)
    y1 = np.concatenate([[0], y[:-1]])
    y2 = np.concatenate([[0, 0], y[:-2]])
    return y1, y2


def integer_d(y, pdnp):
    """Design's d_t of every branch, shape (len(y), 32)."""
    y = np.asarray(y, dtype=np.int64)
    y1, y2 = history(y)
    c = np.arange(32) >> 2
    pred = (pdnp["p1"][c][None, :] * y1[:, None] + pdnp["p2"][c][None, :] * y2[:, None] + 32) >> 6
    return y[:, None] - pred - pdnp["m"][None, :]


def weights(pdnp):
    return 2.0 ** -pdnp["wshift"] * (1 + 0.5 * pdnp["wadd"])


def float_metrics(y, p1, p2, variance, target):
    m = detector.branch_levels(target, p1, p2)
    return detector.branch_metrics(y, p1, p2, m, variance)


def quantized_predictor_fit(y, a, target, p1, p2):
    """Residual variance of each class with fixed predictors, in float."""
    y = np.asarray(y, dtype=np.float64)
    m = detector.branch_levels(target, p1, p2)
    branch = pattern_index(a, 5)
    c = branch >> 2
    y1, y2 = history(y)
    z = y - p1[c] * y1 - p2[c] * y2 - m[branch]
    variance = np.zeros(8)
    for cls in range(8):
        k = np.nonzero(c == cls)[0]
        variance[cls] = np.mean(z[k[k >= 4]] ** 2)
    return variance


def step_metrics(step, y, tables):
    """Branch metrics of one step on y, shape (len(y), 32)."""
    target = tables["target"]
    if step in ("float", "y8"):
        return float_metrics(y, tables["p1f"], tables["p2f"], tables["varf"], target)
    if step == "pred":
        return float_metrics(y, tables["p1q"], tables["p2q"], tables["varq"], target)
    pdnp = tables["pdnp"]
    d = integer_d(y, pdnp)
    c = np.arange(32) >> 2
    if step == "integer_d":
        variance = pdnp["variance"][c]
        return d * d / variance + np.log(variance)
    w = weights(pdnp)[c]
    if step == "weight":
        return d * d * w + pdnp["scale"] * np.log(w.max() / w)
    s = d * d
    shift = pdnp["wshift"][c]
    weighted = (s >> shift) + np.where(pdnp["wadd"][c] != 0, s >> (shift + 1), 0) + pdnp["bias"][c]
    if step == "bias":
        return weighted.astype(np.float64)
    return sova_model.branch_metrics(y, *history(y), table_of(pdnp)).astype(np.float64)


def table_of(pdnp):
    return sova_model.Tables(p1=pdnp["p1"], p2=pdnp["p2"], wshift=pdnp["wshift"],
                             wadd=pdnp["wadd"], bias=pdnp["bias"], m=pdnp["m"])


# =============================================================================
# Detectors
# =============================================================================

def viterbi_long(metrics):
    """Hard decisions of detector.py's block Viterbi on precomputed metrics."""
    count = len(metrics)
    decided = np.zeros(count, dtype=np.int8)
    starts = list(range(2, count, detector.BLOCK))
    span = detector.WARMUP + detector.BLOCK + detector.TAIL
    for first in range(0, len(starts), detector.GROUP):
        group = starts[first:first + detector.GROUP]
        windows = np.zeros((len(group), span, 32))
        for row, start in enumerate(group):
            lo = max(start - detector.WARMUP, 2)
            hi = min(start + detector.BLOCK + detector.TAIL, count)
            offset = detector.WARMUP - (start - lo)
            windows[row, offset:offset + hi - lo] = metrics[lo:hi]
        bits = detector.viterbi(windows)
        for row, start in enumerate(group):
            stop = min(start + detector.BLOCK, count)
            decided[start:stop] = bits[row, detector.WARMUP:detector.WARMUP + stop - start]
    return decided


def sova_hard(y, pdnp, block, warmup):
    """Hard decisions of the model's SOVA recursion over windows of block core bits."""
    tables = table_of(pdnp)
    tables.check()
    steps = warmup + block + DEPTH + DEPTH // 2
    blocks = (len(y) - steps + warmup) // block + 1
    decided = np.zeros(len(y), dtype=np.int8)
    per_batch = max(1, (CHUNK * 64) // block)
    for first in range(0, blocks, per_batch):
        rows = range(first, min(first + per_batch, blocks))
        samples = np.stack([sova_model._history(y, k * block - warmup, steps) for k in rows])
        metrics = sova_model._metrics_of(samples, tables)
        rel, eta, spread = sova_model._detect_windows(metrics, DEPTH, warmup, block)
        if spread >= sova_model.SPREAD_LIMIT:
            raise ValueError(f"path-metric spread {spread}")
        decided[rows[0] * block:(rows[-1] + 1) * block] = eta.reshape(-1)
    return decided


# =============================================================================
# Records and training
# =============================================================================

def records(scn, seed, bits):
    """Float training and test y of the float chain, and the RTL-like test y."""
    train_seed, test_seed = seed_sequence(seed).spawn(2)
    channel = scn.channel()
    start = TRAIN_PREAMBLE + 64

    samples, a = training_record(channel, train_seed)
    gain = train_gain(samples, scn.agc_target) / 256.0
    taps, delay = mmse_taps(samples * gain, a, scn.target, scn.taps)
    y_train = np.convolve(samples * gain, taps)[delay:len(samples)]
    a_train = a[:len(y_train)]
    rtl = Training(scn, train_seed)

    samples, a = training_record(channel, test_seed, bits)
    y_test = np.convolve(samples * gain, taps)[delay:len(samples)]
    y_rtl = fir_output(frontend(samples, rtl.gain), rtl.taps)[rtl.delay:]
    count = min(len(y_test), len(y_rtl))
    return (y_train[start:], a_train[start:], y_test[start:count], y_rtl[start:count],
            a[start:count], rtl)


def quantize(y):
    return np.clip(round_half_up(y), -128, 127)


def train_tables(y_train, a_train, target):
    yq = quantize(y_train)
    p1f, p2f, varf = predictor_fit(y_train, a_train, target)
    p1y, p2y, vary = predictor_fit(yq, a_train, target)
    pdnp = train_pdnp(yq, a_train, target)
    p1q = pdnp["p1"] / 64.0
    p2q = pdnp["p2"] / 64.0
    varq = quantized_predictor_fit(yq, a_train, target, p1q, p2q)
    return {"target": target, "p1f": p1f, "p2f": p2f, "varf": varf,
            "p1y": p1y, "p2y": p2y, "vary": vary,
            "p1q": p1q, "p2q": p2q, "varq": varq, "pdnp": pdnp}


def decide(step, y_float, y_rtl, tables, rtl_pdnp):
    yq = quantize(y_float)
    if step == "float":
        return viterbi_long(step_metrics(step, y_float, tables))
    if step == "y8":
        metrics = float_metrics(yq, tables["p1y"], tables["p2y"], tables["vary"], tables["target"])
        return viterbi_long(metrics)
    if step == "long_sova":
        return sova_hard(yq, tables["pdnp"], LONG, LONG_WARM)
    if step == "sova":
        return sova_hard(yq, tables["pdnp"], sova_model.BLOCK, sova_model.WARMUP)
    if step == "rtl_fir":
        return sova_hard(y_rtl, rtl_pdnp, sova_model.BLOCK, sova_model.WARMUP)
    return viterbi_long(step_metrics(step, yq, tables))


def count_errors(decided, a, skip):
    """Errors over the bits that every detector decides."""
    b = (a > 0).astype(np.int8)
    return int(np.sum(decided[skip:-skip] != b[skip:-skip])), len(a) - 2 * skip


# =============================================================================
# Sweep
# =============================================================================

def run(args):
    first, last, step = (float(v) for v in args.snr.split(":"))
    snrs = np.arange(first, last + step / 2, step)
    names = [name for name, _ in STEPS if not args.steps or name in args.steps]
    skip = 2 * LONG + 2 * (DEPTH + DEPTH // 2)
    curves = {name: [] for name in names}
    print(f"{'snr_db':>7s} " + " ".join(f"{name:>10s}" for name in names))
    for snr in snrs:
        scn = Scenario(snr_db=float(snr), amp=AMP, agc_target=AGC)
        errors = np.zeros(len(names), dtype=np.int64)
        bits = 0
        for record in range(args.records):
            seed = [args.seed, int(round(100 * snr)), record]
            y_train, a_train, y_test, y_rtl, a, rtl = records(scn, seed, args.bits)
            tables = train_tables(y_train, a_train, scn.target)
            rtl_pdnp = train_pdnp(rtl.y[TRAIN_PREAMBLE + 64:],
                                  rtl.a_aligned[TRAIN_PREAMBLE + 64:], scn.target)
            for column, name in enumerate(names):
                count, checked = count_errors(decide(name, y_test, y_rtl, tables, rtl_pdnp),
                                              a, skip)
                errors[column] += count
            bits += checked
        for column, name in enumerate(names):
            curves[name].append((float(snr), errors[column] / bits))
        print(f"{snr:7.2f} " + " ".join(f"{e:10d}" for e in errors) + f"   of {bits} bits",
              flush=True)

    reference = crossing(curves[names[0]])
    print(f"\n{'step':10s} {'description':36s} {'SNR 1e-3':>9s} {'loss':>7s} {'mean':>7s}")
    for name, text in STEPS:
        if name not in curves:
            continue
        snr = crossing(curves[name])
        shown = f"{snr:9.2f}" if snr is not None else f"{'none':>9s}"
        loss = f"{snr - reference:+7.2f}" if snr is not None and reference is not None else ""
        print(f"{name:10s} {text:36s} {shown} {loss}  {mean_loss(curves[names[0]], curves[name])}")
    return curves


def mean_loss(reference, curve):
    """Mean over the points of the SNR the reference needs less for the same BER."""
    losses = []
    for snr, ber in curve:
        needed = snr_at(reference, ber)
        if needed is not None:
            losses.append(snr - needed)
    return f"{np.mean(losses):+7.3f}" if losses else f"{'none':>7s}"


def snr_at(curve, ber):
    for (snr0, ber0), (snr1, ber1) in zip(curve, curve[1:]):
        if ber0 >= ber > ber1 > 0:
            return snr0 + np.log(ber0 / ber) / np.log(ber0 / ber1) * (snr1 - snr0)
    return None


def main(argv):
    parser = argparse.ArgumentParser(description="detector loss against the float model")
    parser.add_argument("--snr", default="22.5:25.0:0.5", help="first:last:step in dB")
    parser.add_argument("--bits", type=int, default=400000, help="bits per SNR point")
    parser.add_argument("--records", type=int, default=1, help="records per SNR point")
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--steps", nargs="*", help="steps to run, all by default")
    args = parser.parse_args(argv[1:])
    curves = run(args)
    if any(crossing(curve) is None for curve in curves.values()):
        print("BER 1e-3 not crossed in the range by every detector")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
