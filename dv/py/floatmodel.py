#!/usr/bin/env python3
# =============================================================================
# floatmodel.py : floating-point detector chain, BER against SNR
# =============================================================================
"""Floating-point model of the detector chain.

The channel is the scenario's (the finish-line channel without --scn), sampled
at the true bit instants (omega = 1, phase 0) by the 6-bit ADC, with ideal DC
and AGC: x is the ADC sample times the trained gain, not rounded or
saturated. The FIR has the floating-point MMSE taps, and the detector is the
16-state PDNP Viterbi with floating-point predictors and variances fitted on
the training record. Every SNR point trains on its own record and counts hard
decision errors on an independent one. The SNR where the BER crosses 1e-3 is
interpolated on log BER.
"""

import argparse
import math
import sys
from dataclasses import dataclass

import numpy as np

from channel import seed_sequence
from detector import detect
from scenario import Scenario, read_scenario
from training import (TRAIN_PREAMBLE, mmse_taps, predictor_fit, train_gain,
                      training_record)

BER_POINT = 1e-3


@dataclass
class FloatTraining:
    """Floating-point gain, FIR and PDNP tables fitted on one training record."""
    gain: float
    taps: np.ndarray
    delay: int
    p1: np.ndarray
    p2: np.ndarray
    variance: np.ndarray


def train(scn, seed):
    """Fit the floating-point chain on the training record of seed."""
    samples, a = training_record(scn.channel(), seed)
    gain = train_gain(samples, scn.agc_target) / 256.0
    taps, delay = mmse_taps(samples * gain, a, scn.target, scn.taps)
    y = np.convolve(samples * gain, taps)[delay:len(samples)]
    start = TRAIN_PREAMBLE + 64
    p1, p2, variance = predictor_fit(y[start:], a[start:len(y)], scn.target)
    return FloatTraining(gain, taps, delay, p1, p2, variance)


def chain(scn, seed, bits):
    """Hard-decision errors and bit count of the floating-point chain at one SNR."""
    train_seed, test_seed = seed_sequence(seed).spawn(2)
    fit = train(scn, train_seed)
    start = TRAIN_PREAMBLE + 64

    samples, a = training_record(scn.channel(), test_seed, bits)
    y = np.convolve(samples * fit.gain, fit.taps)[fit.delay:len(samples)]
    y, a = y[start:], a[start:len(y)]
    decided = detect(y, scn.target, fit.p1, fit.p2, fit.variance)
    errors = int(np.sum(decided[4:-4] != (a[4:-4] > 0)))
    return errors, len(a) - 8


def crossing(points):
    """SNR where the BER falls through BER_POINT, by interpolation of log BER."""
    for (snr0, ber0), (snr1, ber1) in zip(points, points[1:]):
        if ber0 >= BER_POINT > ber1 and ber1 > 0:
            fraction = math.log(ber0 / BER_POINT) / math.log(ber0 / ber1)
            return snr0 + fraction * (snr1 - snr0)
    return None


def main(argv):
    parser = argparse.ArgumentParser(description="BER of the floating-point detector chain")
    parser.add_argument("--scn", help="scenario file for the channel parameters")
    parser.add_argument("--snr", default="18:27:1", help="first:last:step in dB")
    parser.add_argument("--bits", type=int, default=200000, help="bits per SNR point")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv[1:])

    scn = read_scenario(args.scn) if args.scn else Scenario()
    first, last, step = (float(v) for v in args.snr.split(":"))
    points = []
    print(f"{'snr_db':>7s} {'bits':>9s} {'errors':>8s} {'ber':>10s}")
    for index, snr in enumerate(np.arange(first, last + step / 2, step)):
        scn.snr_db = float(snr)
        errors, bits = chain(scn, [args.seed, index], args.bits)
        points.append((float(snr), errors / bits))
        print(f"{snr:7.2f} {bits:9d} {errors:8d} {errors / bits:10.3e}")

    snr = crossing(points)
    if snr is None:
        print("BER 1e-3 not crossed in the range")
        return 1
    print(f"BER 1e-3 at {snr:.2f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
