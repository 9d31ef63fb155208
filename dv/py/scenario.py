# =============================================================================
# scenario.py : scenario file reader and medium layout
# =============================================================================
"""Scenario files and the layout of a read on the medium.

Sample n lies at t = n/omega + phase (in T). The read gate rises on the word
that holds the sample nearest to the start of a fragment's first preamble bit
(t = k0 - 1/2). It falls on the first word that begins at or after the
sample nearest to the end of the last pad bit. Each fragment's first bit is
placed so that the gate rises exactly `lead` words into the file, or exactly
`gap_clocks_after` words after the previous fall. Lead, gap and pad bits are
random. The file ends 4,000 words after the last fall, and the last
fragment's gap is not used. The `ta`, `amp_ramp` and `amp_step` lines of a
fragment count bits from its first preamble bit.

A fragment with an `omega` line of its own is sampled at that rate. The rate
changes in the middle of the gap before it, with the sample times kept
continuous, and holds for the fragments after it until another change.
"""

import math
from dataclasses import dataclass, field

import numpy as np

from channel import Channel, bit_span

TAIL_WORDS = 4000

KEYS = ("lanes", "omega", "phase", "pw50", "snr_db", "jitter", "ctf", "ac", "dc",
        "amp", "target", "taps", "agc_target", "noise_seed", "lead")


@dataclass
class Fragment:
    preamble: int
    sync_len: int
    sync_pattern: int
    data_bits: int
    pad: int
    gap: int
    data: np.ndarray = None
    omega: float = None
    ta: list = field(default_factory=list)
    gain: list = field(default_factory=list)

    def bits(self):
        preamble = np.resize(np.array([1, 1, 0, 0], dtype=np.int8), self.preamble)
        sync = np.array([(self.sync_pattern >> i) & 1
                         for i in range(self.sync_len - 1, -1, -1)], dtype=np.int8)
        return np.concatenate([preamble, sync, self.data])

    @property
    def length(self):
        return self.preamble + self.sync_len + self.data_bits + self.pad


@dataclass
class Scenario:
    lanes: int = 8
    omega: float = 1.0
    phase: float = 0.0
    pw50: float = 2.0
    snr_db: float = 30.0
    jitter: float = 0.0
    ctf: float = 0.0
    ac: float = 0.0
    dc: float = 0.0
    amp: float = 20.0
    target: tuple = (8, 16, 8)
    taps: int = 12
    agc_target: int = 1024
    noise_seed: int = 1
    lead: int = 0
    wander: tuple = (0.0, 1.0)
    pr: tuple = None
    fragments: list = field(default_factory=list)

    def channel(self):
        return Channel(self.pw50, self.snr_db, self.jitter, self.ctf, self.ac, self.amp, self.pr)


def hex_bits(text, count):
    digits = text.strip()
    if len(digits) * 4 != count:
        raise ValueError(f"bits line has {len(digits)} digits for {count} bits")
    nibbles = np.array([int(d, 16) for d in digits], dtype=np.uint8)
    return np.unpackbits(nibbles[:, None], axis=1)[:, 4:].reshape(-1).astype(np.int8)


def read_scenario(path):
    scn = Scenario()
    fragment = None
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            words = raw.split("#", 1)[0].split()
            if not words:
                continue
            key, args = words[0], words[1:]
            try:
                if key == "frag":
                    pre, slen, pattern, dbits, pad, gap = args
                    fragment = Fragment(int(pre), int(slen), int(pattern, 16), int(dbits),
                                        int(pad), int(gap))
                    scn.fragments.append(fragment)
                elif key == "bits":
                    fragment.data = hex_bits(args[0], fragment.data_bits)
                elif key == "ta":
                    shape = tuple(args[3:4])
                    fragment.ta.append((int(args[0]), int(args[1]), float(args[2])) + shape)
                elif key == "omega" and fragment is not None:
                    fragment.omega = float(args[0])
                elif key == "amp_ramp":
                    fragment.gain.append((int(args[0]), int(args[1]), float(args[2])))
                elif key == "amp_step":
                    fragment.gain.append((int(args[0]), 0, float(args[1])))
                elif key == "target":
                    scn.target = tuple(int(v) for v in args)
                elif key == "pr":
                    scn.pr = tuple(int(v) for v in args)
                elif key == "wander":
                    scn.wander = (float(args[0]), float(args[1]))
                elif key in ("lanes", "taps", "agc_target", "noise_seed", "lead"):
                    setattr(scn, key, int(args[0]))
                elif key in KEYS:
                    setattr(scn, key, float(args[0]))
                else:
                    raise ValueError(f"unknown key {key}")
            except (ValueError, IndexError, AttributeError) as error:
                raise ValueError(f"{path}:{number}: {error}") from None
    for fragment in scn.fragments:
        if fragment.data is None:
            raise ValueError(f"{path}: fragment without a bits line")
    return scn


# =============================================================================
# Layout
# =============================================================================

@dataclass
class Layout:
    words: int
    gate: np.ndarray
    times: np.ndarray
    first_bit: int
    a: np.ndarray
    starts: list
    ta_events: list
    gain_events: list = field(default_factory=list)


class Clock:
    """Sample times in T, as runs of samples that each keep one rate.

    A run is (first sample, time of that sample, omega), and the runs are
    kept in the order of their first samples.
    """

    def __init__(self, scn):
        self.runs = [(0, scn.phase, scn.omega)]

    def change(self, sample, omega):
        first, start, rate = self.runs[-1]
        self.runs.append((sample, start + (sample - first) / rate, omega))

    def run_of_time(self, t):
        for run in reversed(self.runs):
            if t >= run[1]:
                return run
        return self.runs[0]

    def run_of_sample(self, sample):
        for run in reversed(self.runs):
            if sample >= run[0]:
                return run
        return self.runs[0]

    def nearest_sample(self, t):
        first, start, rate = self.run_of_time(t)
        return first + math.floor((t - start) * rate + 0.5)

    def times(self, count):
        if len(self.runs) == 1:
            return np.arange(count) / self.runs[0][2] + self.runs[0][1]
        times = np.empty(count)
        for index, (first, start, rate) in enumerate(self.runs):
            stop = self.runs[index + 1][0] if index + 1 < len(self.runs) else count
            times[first:stop] = np.arange(stop - first) / rate + start
        return times


def nearest_sample(clock, t):
    return clock.nearest_sample(t)


def first_bit_at(clock, sample, earliest):
    """Smallest bit k >= earliest whose start is nearest to a sample >= sample."""
    first, start, rate = clock.run_of_sample(sample)
    k = max(earliest, math.ceil((sample - first - 0.5) / rate + start + 0.5) - 2)
    while nearest_sample(clock, k - 0.5) < sample:
        k += 1
    return k


def lay_out(scn, seed):
    P = scn.lanes
    placed = []
    word = scn.lead
    next_bit = -10**9
    gate_spans = []
    clock = Clock(scn)
    for index, fragment in enumerate(scn.fragments):
        if fragment.omega is not None and fragment.omega != clock.runs[-1][2]:
            middle = word - scn.fragments[index - 1].gap // 2 if index > 0 else 0
            clock.change(middle * P, fragment.omega)
        k0 = first_bit_at(clock, word * P, next_bit)
        end = k0 + fragment.length
        rise = nearest_sample(clock, k0 - 0.5) // P
        fall = -(-nearest_sample(clock, end - 0.5) // P)
        gate_spans.append((rise, fall))
        placed.append(k0)
        next_bit = end
        if index + 1 < len(scn.fragments):
            if fragment.gap < 1:
                raise ValueError("a fragment needs a gap of at least one clock")
            word = fall + fragment.gap
    words = (gate_spans[-1][1] if gate_spans else scn.lead) + TAIL_WORDS

    gate = np.zeros(words, dtype=np.int8)
    for rise, fall in gate_spans:
        gate[rise:fall] = 1
    times = clock.times(words * P)

    lo, hi = bit_span(scn.channel(), times[0], times[-1])
    bits = np.random.default_rng(seed).integers(0, 2, hi - lo, dtype=np.int8)
    ta_events = []
    gain_events = []
    for k0, fragment in zip(placed, scn.fragments):
        written = fragment.bits()
        bits[k0 - lo:k0 - lo + len(written)] = written
        for start, length, level, *shape in fragment.ta:
            ta_events.append((k0 + start - 0.5, float(length), level, *shape))
        for start, length, db in fragment.gain:
            gain_events.append((k0 + start - 0.5, float(length), db))
    return Layout(words, gate, times, lo, 2 * bits - 1, placed, ta_events, gain_events)
