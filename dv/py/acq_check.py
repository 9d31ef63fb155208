#!/usr/bin/env python3
# =============================================================================
# acq_check.py : lock and jitter check of the acquisition model
# =============================================================================

import math
import sys

import numpy as np

from dataclasses import replace

from acquisition import (JITTER_LIMIT, OMEGA_NOM, SNR_DB, Readback, Setup, cordic_angle,
                         estimate, log_code, pattern_code, registers, run, scaled_shifts,
                         snr_measure, trials)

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
# Normalization arithmetic against float formulas
# =============================================================================

def float_log_code(value):
    mantissa, exponent = math.frexp(value)
    return 16 * (exponent - 1) + math.floor(16 * (2 * mantissa - 1))


def check_arithmetic():
    values = [1, 2, 3, 15, 16, 17, 31, 1000, 65535, 123456789, 2 ** 40 + 2 ** 36]
    wrong = [v for v in values if log_code(v) != float_log_code(float(v))]
    check("log code", not wrong, f"{len(values)} values, mismatches {wrong}")

    # a quarter-rate tone of amplitude A over a DC of c has the ratio A^2 / (2 c^2)
    n = np.arange(240)
    tone = np.round(40 * np.cos(np.pi / 2 * n)).astype(np.int64)
    clean = snr_measure(tone)
    noisy = snr_measure(tone + 5)
    wanted = float_log_code(2.0 * (240 * 20) ** 2) - float_log_code(240.0 ** 2 * 25)
    check("SNR measure", clean == 255 and noisy == wanted,
          f"tone alone {clean} (needs 255), over a DC {noisy} (needs {wanted})")

    setup = Setup()
    wrong = []
    for code in range(-40, 40):
        mantissa, kp, ki = scaled_shifts(code, 7, 7)
        bounded = min(max(code, -32), 31)
        gain = 2.0 ** (bounded // 4) * (1 + (bounded % 4) / 4)
        if not (math.isclose(mantissa * 2.0 ** (7 - kp), gain) and kp == ki):
            wrong.append(code)
    limits = (scaled_shifts(31, 3, 4)[1:], scaled_shifts(-32, 12, 9)[1:])
    check("code to mantissa and shifts", not wrong and limits == ((0, 0), (15, 15)),
          f"codes -40 .. 39, mismatches {wrong}, shifts at the limits {limits}")

    words = 32 << setup.pat_window
    expected = setup.pat_ref * 8 * words // 16
    cases = [(expected, 0), (expected // 2, 4), (0, setup.pat_max),
             (expected * 4, max(-8, setup.pat_min))]
    got = [pattern_code(setup, total, words) for total, _ in cases]
    check("pattern code", got == [code for _, code in cases],
          f"codes {got} for S = R, R/2, 0 and 4R")

    fields = registers(setup)["TIM_NORM"]
    check("TIM_NORM fields", (fields & 1, fields >> 1 & 1, fields >> 2 & 1, fields >> 4 & 3,
                              fields >> 8 & 0xFF)
          == (setup.snr_norm, setup.pat_norm, setup.pd_mask, setup.pat_window, setup.pat_ref),
          f"0x{fields:08X}")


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

        # random data at the operating point must keep the loop gain as set
        factors = [r.factor for r in results]
        codes = [code for r in results for _, _, code in r.blocks]
        check(f"code 0 at {ppm:+.0f} ppm", not any(factors) and np.median(codes) == 0,
              f"{sum(1 for f in factors if f)} nonzero of {TRIALS} SNR factors, pattern code "
              f"median {np.median(codes):.0f}, {sum(1 for c in codes if c)} nonzero of "
              f"{len(codes)}")


def check_maxrun():
    channel = Readback(SNR_DB)
    setup = replace(Setup(), data="maxrun")
    results = trials(channel, setup, 1000.0, 10, FIRST_SEED)
    codes = [code for r in results for _, _, code in r.blocks[1:]]
    check("pattern code on maximum runs", min(codes) >= 1,
          f"codes {min(codes)} to {max(codes)} over {len(codes)} blocks (needs 1 or more)")


def main():
    check_estimator()
    check_arithmetic()
    check_latency()
    check_maxrun()
    check_lock()
    if failures:
        print(f"{len(failures)} checks failed")
        return 1
    print("all checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
