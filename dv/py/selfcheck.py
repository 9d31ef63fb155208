#!/usr/bin/env python3
# =============================================================================
# selfcheck.py : checks of the channel model and training
# =============================================================================

import math
import os
import subprocess
import sys

import numpy as np
from scipy import signal

from channel import CTF_ORDER, synthesize
from detector import detect
from scenario import Fragment, Scenario, lay_out, read_scenario
from training import (TRAIN_PREAMBLE, Training, branch_constants, fir_output, frontend,
                      target_levels, train_pdnp, training_record)

HERE = os.path.dirname(os.path.abspath(__file__))
failures = []


def check(name, passed, detail):
    print(f"{'pass' if passed else 'FAIL'}  {name:34s} {detail}")
    if not passed:
        failures.append(name)


def finish_line_scenario(**changes):
    scn = Scenario(lanes=8, omega=1.0, phase=0.0, pw50=2.0, snr_db=30.0, amp=20.0,
                   target=(8, 16, 8), taps=12, agc_target=1024, noise_seed=5, lead=40)
    for key, value in changes.items():
        setattr(scn, key, value)
    return scn


# =============================================================================
# Preamble tone at 1/(4T)
# =============================================================================

def analog_ctf(ctf, f):
    """Response and DC group delay (in T) of the analog CTF prototype."""
    if ctf <= 0:
        return np.ones_like(f, dtype=complex), 0.0
    b, a = signal.butter(CTF_ORDER, 2 * np.pi * ctf, analog=True)
    _, response = signal.freqs(b, a, 2 * np.pi * f)
    step = 1e-5
    _, near = signal.freqs(b, a, [2 * np.pi * step])
    return response, -np.angle(near[0]) / (2 * np.pi * step)


def expected_preamble(amp, pw50, ctf, times, centre):
    """Square wave of period 4 T through the Lorentzian and the CTF, harmonics 1 to 7."""
    total = np.zeros_like(times)
    _, delay = analog_ctf(ctf, np.array([0.0]))
    for h in (1, 3, 5, 7):
        f = h / 4.0
        response, _ = analog_ctf(ctf, np.array([f]))
        size = 4.0 / (np.pi * h) * math.sin(h * np.pi / 2) * math.exp(-np.pi * pw50 * f)
        total += amp * size * np.abs(response[0]) * np.cos(
            2 * np.pi * f * (times + delay - centre) + np.angle(response[0]))
    return total


def check_preamble():
    for omega, phase, ctf in ((1.0, 0.0, 0.0), (1.0, 0.3, 0.45), (1.0005, 0.75, 0.35)):
        scn = finish_line_scenario(omega=omega, phase=phase, ctf=ctf, snr_db=math.inf)
        scn.fragments = [Fragment(2048, 16, 0xA1B7, 64, 64, 10,
                                  data=np.zeros(64, dtype=np.int8))]
        layout = lay_out(scn, 1)
        k0 = layout.starts[0]
        analog = synthesize(scn.channel(), layout.a, layout.first_bit, layout.times, seed=2)

        # middle of the preamble, whole 2T periods
        inside = (layout.times > k0 + 512) & (layout.times < k0 + 1536)
        times = layout.times[inside]
        wanted = expected_preamble(scn.amp, scn.pw50, ctf, times, k0 + 0.5)
        error = np.max(np.abs(analog[inside] - wanted))
        tone = np.abs(np.mean(wanted * np.exp(-0.5j * np.pi * times))) * 2
        got = np.mean(analog[inside] * np.exp(-0.5j * np.pi * times))
        exp = np.mean(wanted * np.exp(-0.5j * np.pi * times))
        phase_error = math.degrees(abs(np.angle(got / exp)))
        check(f"preamble omega={omega} phase={phase} ctf={ctf}",
              error < 0.01 * tone and phase_error < 0.2,
              f"tone {tone:.3f} LSB, max error {error:.4f} LSB, phase error {phase_error:.3f} deg")

        # read gate placement
        rise = int(np.argmax(layout.gate))
        fall = rise + int(np.argmin(layout.gate[rise:]))
        first = math.floor((k0 - 0.5 - phase) * omega + 0.5)
        last = math.floor((k0 + scn.fragments[0].length - 0.5 - phase) * omega + 0.5) - 1
        check(f"read gate omega={omega} phase={phase}",
              rise == scn.lead and rise == first // 8 and fall == last // 8 + 1
              and len(layout.gate) == fall + 4000,
              f"rise {rise}, fall {fall}, words {len(layout.gate)}")


def check_thermal_asperity():
    scn = finish_line_scenario(snr_db=math.inf)
    fragment = Fragment(256, 16, 0xA1B7, 1024, 64, 10, data=np.zeros(1024, dtype=np.int8))
    scn.fragments = [fragment]
    layout = lay_out(scn, 3)
    clean = synthesize(scn.channel(), layout.a, layout.first_bit, layout.times, seed=4)
    fragment.ta = [(300, 400, 12.0)]
    layout = lay_out(scn, 3)
    hit = synthesize(scn.channel(), layout.a, layout.first_bit, layout.times,
                     layout.ta_events, seed=4)
    pulse = hit - clean
    start = layout.starts[0] + 300 - 0.5
    onset = layout.times[np.argmax(pulse > 1e-9)]
    peak = np.max(pulse)
    late = pulse[np.argmin(np.abs(layout.times - (start + 400)))]
    check("thermal asperity pulse",
          abs(onset - start) <= 1 and abs(peak - 12) < 0.1 and abs(late - 0.6) < 0.1,
          f"onset {onset - start:+.2f} T, peak {peak:.2f} LSB, {late:.2f} LSB after 400 bits")


# =============================================================================
# FIR on a noiseless channel
# =============================================================================

def equalized_record(scn, training, seed):
    samples, a = training_record(scn.channel(), seed)
    y = fir_output(frontend(samples, training.gain), training.taps)[training.delay:]
    start = TRAIN_PREAMBLE + 64
    return y[start:], a[start:start + len(y) - start]


def check_fir():
    scn = finish_line_scenario(snr_db=math.inf)
    training = Training(scn, 21)
    y, a = equalized_record(scn, training, 22)
    error = (y - target_levels(a, scn.target))[2:]
    rms = math.sqrt(np.mean(error.astype(np.float64) ** 2))
    cursor = scn.taps // 2 - 1

    # the rounding of the 6-bit ADC, amplified by gain and FIR, sets the floor
    check("FIR noiseless to target",
          rms < 1.25 and np.max(np.abs(error)) <= 5
          and np.argmax(np.abs(training.taps)) == cursor,
          f"rms {rms:.3f} LSB, max {np.max(np.abs(error))} LSB (limits 1.25 and 5), "
          f"cursor tap {training.taps[cursor]}")

    power = np.mean(frontend(training_record(scn.channel(), 23)[0], training.gain)
                    [64:TRAIN_PREAMBLE - 64].astype(np.float64) ** 2)
    check("gain to AGC target", abs(power / scn.agc_target - 1) < 0.05,
          f"preamble mean x^2 {power:.0f} for target {scn.agc_target}")


# =============================================================================
# PDNP on synthetic coloured noise
# =============================================================================

def check_pdnp():
    rng = np.random.default_rng(31)
    count = 400000
    target = (8, 16, 8)
    p1 = np.array([32, 24, 16, 8, 0, -8, 20, 12])
    p2 = np.array([-16, -8, 0, 8, 16, -20, -12, 4])
    sigma = np.array([1.5, 2.0, 2.5, 3.0, 3.5, 4.0, 2.2, 2.8])

    a = 2 * rng.integers(0, 2, count) - 1
    b = (a > 0).astype(np.int64)
    c = np.zeros(count, dtype=np.int64)
    c[2:] = 4 * b[2:] + 2 * b[1:-1] + b[:-2]
    noise = np.zeros(count)
    innovation = rng.standard_normal(count) * sigma[c]
    for k in range(2, count):
        noise[k] = (p1[c[k]] * noise[k - 1] + p2[c[k]] * noise[k - 2]) / 64 + innovation[k]
    y = np.floor(target_levels(a, target) + noise + 0.5).astype(np.int64)

    trained = train_pdnp(y[100:], a[100:], target)
    worst = max(np.max(np.abs(trained["p1"] - p1)), np.max(np.abs(trained["p2"] - p2)))
    check("PDNP predictors recovered", worst <= 2,
          f"largest error {worst} LSB of 1/64 (limit 2)")


    # rounding of y, of the prediction and of m_t adds about 1/4 LSB^2
    ratio = trained["variance"] / (sigma ** 2 + 0.25)
    check("PDNP variances recovered", np.all(np.abs(ratio - 1) < 0.1),
          f"variance ratios {np.round(ratio, 3)}")

    # branch constants against a direct sum over the branch bits
    table = branch_constants(target, trained["p1"], trained["p2"])
    wrong = 0
    for t in range(32):
        bits = [(t >> (4 - j)) & 1 for j in range(5)]
        s = [2 * v - 1 for v in bits]
        level = [8 * s[j] + 16 * s[j + 1] + 8 * s[j + 2] for j in range(3)]
        cls = t >> 2
        value = (64 * level[0] - trained["p1"][cls] * level[1]
                 - trained["p2"][cls] * level[2]) / 64
        wrong += table[t] != max(-128, min(127, math.floor(value + 0.5)))
    check("PDNP branch constants", wrong == 0, f"{wrong} of 32 differ")

    # weights against the ideal metric scale of each class, which the
    # training caps at 1.0 (Riffle-RDC Interface Datasheet, section 10.3)
    weight = 2.0 ** -trained["wshift"] * (1 + 0.5 * trained["wadd"])
    ideal = np.minimum(trained["scale"] / trained["variance"], 1.0)
    spread = np.max(np.abs(np.log2(weight / ideal)))
    check("PDNP weights", spread <= 0.3 and np.all(trained["bias"] <= 255)
          and np.min(trained["bias"]) == 0,
          f"largest weight error {spread:.2f} octave, bias {trained['bias']}")


# =============================================================================
# Detector on the trained chain
# =============================================================================

def check_detector():
    for snr, limit in ((30.0, 0), (14.0, None)):
        scn = finish_line_scenario(snr_db=snr)
        training = Training(scn, 41)
        y, a = equalized_record(scn, training, 42)
        pdnp = training.pdnp
        bits = detect(y.astype(np.float64), scn.target, pdnp["p1"] / 64.0, pdnp["p2"] / 64.0,
                      pdnp["variance"])
        errors = int(np.sum(bits[4:-4] != (a[4:-4] > 0)))
        if limit is None:
            check(f"detector sees errors at {snr:.0f} dB", errors > 0,
                  f"{errors} errors in {len(a) - 8} bits")
        else:
            check(f"detector at {snr:.0f} dB", errors <= limit,
                  f"{errors} errors in {len(a) - 8} bits")


# =============================================================================
# Command line on a hand-written scenario
# =============================================================================

def check_command_line():
    rng = np.random.default_rng(51)
    data = "".join(f"{v:x}" for v in rng.integers(0, 16, 1024))
    with open("selfcheck.scn", "w") as handle:
        handle.write("lanes 8\nomega 1.0\nphase 0.0\npw50 2.0\nsnr_db 30.0\njitter 0.02\n"
                     "ctf 0.45\nac 0.001\ndc 2\namp 20\ntarget 8 16 8\ntaps 12\n"
                     "agc_target 1024\nnoise_seed 9\nlead 20\n"
                     f"frag 256 16 A1B7 4096 64 30\nbits {data}\nta 1000 300 10\n"
                     f"frag 256 16 A1B7 4096 64 30\nbits {data}\n")
    result = subprocess.run([sys.executable, os.path.join(HERE, "wavegen.py"), "selfcheck.scn",
                             "selfcheck.wave", "selfcheck.regs"], capture_output=True, text=True)
    if result.returncode != 0:
        check("wavegen command line", False, result.stderr.strip())
        return

    wave = np.loadtxt("selfcheck.wave", dtype=np.int64)
    regs = [line.split() for line in open("selfcheck.regs")]
    scn = read_scenario("selfcheck.scn")
    gate = wave[:, 0]
    edges = np.flatnonzero(np.diff(gate)) + 1
    offsets = [int(r[0], 16) for r in regs]
    expected = ([0x100 + 4 * i for i in range(12)] + [0x0C4, 0x0A0, 0x0A4]
                + [0x200 + 4 * c for c in range(8)] + [0x220 + 4 * c for c in range(8)]
                + [0x280 + 4 * t for t in range(32)])
    samples = wave[:, 1:]
    check("wavegen command line",
          wave.shape[1] == 9 and samples.min() >= -32 and samples.max() <= 31
          and len(edges) == 4 and edges[0] == scn.lead and edges[2] - edges[1] == 30
          and len(gate) - edges[3] == 4000 and offsets == expected
          and int(regs[13][1], 16) == 1024 and int(regs[14][1], 16) >> 16 == 0x44,
          f"{len(wave)} words, gate edges {edges.tolist()}, {len(regs)} register writes")


def main():
    check_preamble()
    check_thermal_asperity()
    check_fir()
    check_pdnp()
    check_detector()
    check_command_line()
    if failures:
        print(f"{len(failures)} checks failed")
        return 1
    print("all checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
