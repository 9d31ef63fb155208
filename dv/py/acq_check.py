#!/usr/bin/env python3
# =============================================================================
# acq_check.py : lock and jitter check of the acquisition model
# =============================================================================

import math
import sys

import numpy as np

from acquisition import (JITTER_LIMIT, OMEGA_NOM, SNR_DB, Readback, Setup, cordic_angle,
                         estimate, run, trials)

TRIALS      = 100
FIRST_SEED  = 5001
LOCK_NEEDED = 99
failures = []


def check(name, passed, detail):
    print(f"{'pass' if passed else 'FAIL'}  {name:34s} {detail}")
    if not passed:
        failures.append(name)


# =============================================================================
# Estimator and CORDIC against constructed inputs
# =============================================================================

def check_estimator():
    setup = Setup()
    for omega, phase in ((1.0, 0.3), (1.0012 * 1.001, -2.0), (1.0012 * 0.999, 1.1)):
        n = np.arange(setup.dft_start, setup.dft_end, dtype=np.float64)
        tone = 5.0 * np.cos(np.pi / 2 * n / omega + phase)
        intercept, slope, mean = estimate(tone, n, setup)
        wanted = np.pi / 2 * mean / omega + phase
        phase_error = abs((intercept - wanted + np.pi) % (2 * np.pi) - np.pi)
        ppm_error = abs((np.pi / 2) / slope / omega - 1) * 1e6
        # the image at -1/(4T) leaks a few ppm into windows off the quarter rate
        check(f"estimator omega={omega:.6f}", phase_error < 1e-3 and ppm_error < 20,
              f"phase error {phase_error:.2e} rad, frequency error {ppm_error:.2f} ppm")

    rng = np.random.default_rng(3)
    worst = 0.0
    for _ in range(2000):
        i, q = rng.integers(-2048, 2048, 2)
        if math.hypot(i, q) < 64:
            continue
        error = abs((cordic_angle(i, q, 12) - math.atan2(q, i) + math.pi) % (2 * math.pi)
                    - math.pi)
        worst = max(worst, error)
    # last micro-rotation plus the truncation of the shifts
    check("CORDIC 12 iterations", worst < 3 * math.atan(2.0 ** -11),
          f"largest error {worst:.2e} rad")


# =============================================================================
# Loop latency in clocks
# =============================================================================

def check_latency():
    channel = Readback(SNR_DB)
    setup = Setup()
    x, scn, rise, k0 = channel.readback(1000, 1, OMEGA_NOM)
    log = []
    run(channel, setup, x, rise, OMEGA_NOM, 80, log)
    delays = {applied - decided for decided, applied in log}
    check("loop latency", delays == {setup.latency} and len(log) > 10,
          f"{len(log)} corrections, delays {sorted(delays)} clocks")


# =============================================================================
# Lock and jitter at +-1,000 ppm
# =============================================================================

def check_lock():
    channel = Readback(SNR_DB)
    setup = Setup()
    for ppm in (1000.0, -1000.0):
        results = trials(channel, setup, ppm, TRIALS, FIRST_SEED)
        locked = [r for r in results if r.locked]
        peak = np.array([r.peak for r in results])
        check(f"lock at {ppm:+.0f} ppm", len(locked) >= LOCK_NEEDED,
              f"{len(locked)} of {TRIALS} within 0.10 T from bit {setup.preamble} "
              f"(needs {LOCK_NEEDED}), largest {np.max(peak):.3f} T")
        if locked:
            jitter = math.sqrt(np.mean([r.jitter ** 2 for r in locked]))
        else:
            jitter = math.inf
        check(f"jitter at {ppm:+.0f} ppm", jitter < JITTER_LIMIT,
              f"{100 * jitter:.2f} % of T RMS over the data field of locked trials")


def main():
    check_estimator()
    check_latency()
    check_lock()
    if failures:
        print(f"{len(failures)} checks failed")
        return 1
    print("all checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
