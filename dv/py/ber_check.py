#!/usr/bin/env python3
# =============================================================================
# ber_check.py : RTL BER curve against the floating-point model
# =============================================================================
"""Usage: ber_check.py case_dir ...

Each case directory holds the scenario (case.scn) and the run log (run.log) of
one RTL point. The floating-point chain runs the same channel at the same SNR
with at least as many bits. Both curves are interpolated at BER 1e-3, and the
RTL may need at most 0.25 dB more SNR than the model. A point whose run did
not pass (a read aborted or cut short) still gives its count, but the check
fails, because bits that never left the design are not counted.
"""

import math
import os
import re
import sys

from floatmodel import BER_POINT, chain, crossing
from scenario import read_scenario

MARGIN_DB = 0.25
MODEL_BITS = 200000
FLOAT_SEED = 3
COUNTS = re.compile(r"(\d+) bits checked, (\d+) bit errors")


def rtl_point(case_dir):
    scn = read_scenario(os.path.join(case_dir, "case.scn"))
    with open(os.path.join(case_dir, "run.log")) as handle:
        text = handle.read()
    found = COUNTS.findall(text)
    if not found:
        raise ValueError(f"{case_dir}: no bit count in run.log")
    bits, errors = (int(v) for v in found[-1])
    clean = "TEST PASSED" in text
    return scn, bits, errors, clean


def snr_at(curve, ber):
    """SNR where a falling curve reaches ber, by interpolation of log BER."""
    for (snr0, ber0), (snr1, ber1) in zip(curve, curve[1:]):
        if ber0 >= ber > ber1 > 0:
            fraction = math.log(ber0 / ber) / math.log(ber0 / ber1)
            return snr0 + fraction * (snr1 - snr0)
    return None


def main(argv):
    if len(argv) < 3:
        sys.stderr.write(__doc__ + "\n")
        return 2
    try:
        points = sorted((rtl_point(d) for d in argv[1:]), key=lambda p: p[0].snr_db)
    except (OSError, ValueError) as error:
        print(f"FAIL  ber: {error}")
        return 1

    rtl = []
    model = []
    unclean = []
    print(f"{'snr_db':>7s} {'rtl bits':>9s} {'errors':>7s} {'rtl ber':>10s} "
          f"{'model bits':>10s} {'errors':>7s} {'model ber':>10s}")
    for index, (scn, bits, errors, clean) in enumerate(points):
        if not clean:
            unclean.append(f"{scn.snr_db:.2f}")
        model_errors, model_bits = chain(scn, [FLOAT_SEED, index], max(bits, MODEL_BITS))
        model.append((scn.snr_db, model_errors / model_bits))
        if bits > 0:
            rtl.append((scn.snr_db, errors / bits))
        rtl_ber = f"{errors / bits:10.3e}" if bits > 0 else f"{'none':>10s}"
        print(f"{scn.snr_db:7.2f} {bits:9d} {errors:7d} {rtl_ber} "
              f"{model_bits:10d} {model_errors:7d} {model_errors / model_bits:10.3e}")

    # SNR the model needs for the BER of each clean RTL point, for reading
    # the detector apart from the timing loop
    for (scn, bits, errors, clean) in points:
        if clean and errors > 0:
            needed = snr_at(model, errors / bits)
            if needed is not None:
                print(f"clean point at {scn.snr_db:.2f} dB: the model reaches its BER at "
                      f"{needed:.2f} dB, {scn.snr_db - needed:+.2f} dB")

    rtl_snr = crossing(rtl)
    model_snr = crossing(model)
    if rtl_snr is None or model_snr is None:
        which = "RTL" if rtl_snr is None else "model"
        print(f"FAIL  ber: the {which} curve does not cross {BER_POINT:g} in the range")
        return 1
    gap = rtl_snr - model_snr
    passed = gap <= MARGIN_DB and not unclean
    note = f", runs not clean at {' '.join(unclean)} dB" if unclean else ""
    print(f"{'pass' if passed else 'FAIL'}  ber: BER {BER_POINT:g} at {rtl_snr:.2f} dB (RTL) and "
          f"{model_snr:.2f} dB (model), RTL {gap:+.2f} dB, limit {MARGIN_DB} dB{note}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
