#!/usr/bin/env python3
# =============================================================================
# agc_phase_check.py : preamble gain over the initial sampling phase
# =============================================================================
"""Usage: agc_phase_check.py case_dir ...

Each case directory holds the scenario (case.scn) and the run log (run.log) of
one read that differs from the others in its initial sampling phase. The gain
that the preamble loop settled to in the first fragment must lie within 2 % of
the mean over all the cases. A log without that figure fails the check.
"""

import os
import re
import sys

TOLERANCE = 0.02
FIGURE = re.compile(r"GAIN preamble fragment 0: ([0-9.]+) at bit (\d+)")
PHASE = re.compile(r"^phase\s+(\S+)", re.MULTILINE)


def read_case(case_dir):
    with open(os.path.join(case_dir, "case.scn")) as handle:
        phase = PHASE.search(handle.read())
    with open(os.path.join(case_dir, "run.log")) as handle:
        found = FIGURE.search(handle.read())
    if not phase or not found:
        raise ValueError(f"{case_dir}: no {'phase' if not phase else 'preamble gain'} figure")
    return os.path.basename(case_dir), float(phase.group(1)), float(found.group(1)), \
        int(found.group(2))


def main(argv):
    if len(argv) < 3:
        sys.stderr.write(__doc__ + "\n")
        return 2
    try:
        cases = [read_case(d) for d in argv[1:]]
    except (OSError, ValueError) as error:
        print(f"FAIL  agc_phase: {error}")
        return 1

    mean = sum(gain for _, _, gain, _ in cases) / len(cases)
    worst = 0.0
    print(f"{'case':16s} {'phase T':>8s} {'gain':>8s} {'at bit':>7s} {'from mean':>10s}")
    for name, phase, gain, at_bit in sorted(cases, key=lambda c: c[1]):
        away = gain / mean - 1.0
        worst = max(worst, abs(away))
        print(f"{name:16s} {phase:8.3f} {gain:8.5f} {at_bit:7d} {100 * away:+9.2f}%")
    passed = worst <= TOLERANCE
    print(f"preamble gain {mean:.5f} mean over {len(cases)} phases, {100 * worst:.2f} % "
          f"from it at most, bound {100 * TOLERANCE:g} %")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
