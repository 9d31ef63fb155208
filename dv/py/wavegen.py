#!/usr/bin/env python3
# =============================================================================
# wavegen.py : ADC waveform and trained registers of a scenario
# =============================================================================
"""Usage: wavegen.py case.scn case.wave case.regs"""

import sys

import numpy as np

from channel import adc, baseline_wander, synthesize
from scenario import lay_out, read_scenario
from training import GAIN_MAX, Training, write_registers


def write_wave(path, gate, samples, lanes):
    table = np.column_stack([gate, samples.reshape(-1, lanes)])
    np.savetxt(path, table, fmt="%d", delimiter=" ")


def generate(scn_path, wave_path, regs_path):
    scn = read_scenario(scn_path)
    bits_seed, wave_seed, train_seed = np.random.SeedSequence(scn.noise_seed).spawn(3)

    layout = lay_out(scn, bits_seed)
    analog = synthesize(scn.channel(), layout.a, layout.first_bit, layout.times,
                        layout.ta_events, wave_seed, layout.gain_events)
    if scn.wander[0] != 0:
        analog += baseline_wander(layout.times, *scn.wander)
    write_wave(wave_path, layout.gate, adc(analog, scn.dc), scn.lanes)

    training = Training(scn, train_seed)
    write_registers(regs_path, training.registers())

    # saturation depends on PW50/T and AGC_TARGET, not on the amplitude
    clipped = np.mean(np.abs(training.x) >= 127)
    if clipped > 0.05:
        sys.stderr.write(f"wavegen: warning: frontend output saturates on {100 * clipped:.1f} % "
                         "of the training samples, AGC_TARGET is high for this amplitude\n")
    if training.gain == GAIN_MAX:
        sys.stderr.write("wavegen: warning: GAIN_INIT saturated\n")


def main(argv):
    if len(argv) != 4:
        sys.stderr.write(__doc__ + "\n")
        return 2
    try:
        generate(*argv[1:])
    except (OSError, ValueError) as error:
        sys.stderr.write(f"wavegen: {error}\n")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
