#!/usr/bin/env python3
# =============================================================================
# ber_loss.py : BER gap interval and loss table per stage
# =============================================================================
"""Usage: ber_loss.py [--jobs N] [--replicas R] [--save file | --load file] case_dir ...

Each case directory holds one RTL run with its sector dump (case.dump), the
equalizer record (case.eq: equalizer input and output words, the taps and the
timing probe's instants) and the gain trace (case.gain). The chain of rows
below starts from the floating-point chain of replay.py and puts in one RTL
stage per row, so that the last row is the RTL itself and the shares add up
to the gap. Every row is counted over the same data bits, cut into the RTL's
sectors.

The LMS rows run the LMS model of replay.py on the recorded equalizer input
and trim, from an ideal LMS towards the design, one design aspect per row.
The model with every aspect gives the RTL's taps, which the notes check, so
the row after the last aspect takes the recorded taps.

The interval of each figure comes from a bootstrap over sectors: at each SNR
point the sectors of every case at that point are drawn with replacement, the
same draw for every row, and the crossings are found again.
"""

import argparse
import math
import os
import pickle
import sys
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass, replace

import numpy as np
from scipy.signal import correlate

import sova_model
from acquisition import LANES, Setup, farrow, run
from ber_check import COUNTS, crossing, read_dump
from detector import detect
from floatmodel import BER_POINT, train
from replay import (EDGE_BITS, LMS_IDEAL, LMS_LANES, MARGIN_WORDS, OMEGA_NOM, UPDATE_DELAY,
                    ReplayChannel, adapt, bit_errors, lms_replay, read_wave)
from scenario import lay_out, read_scenario
from training import Training, round_half_up, target_levels

MARGIN_DB     = 0.25
REPLICAS      = 2000
SEED          = 11
PERCENTILE    = (5, 95)
GROUP         = 4        # LLR magnitudes pooled per calibration point
ALIGN_SPAN    = 2000     # interpolants compared to place the probe's instants
DC_SPAN       = 256      # samples in the mean that stands for the DC correction
UNCAPPED_BITS = 81920
DELTA_BINS    = (1, 8, 16, 24, 32, 48, 64, 96, 128, 192, 256, 1 << 20)
FIT_SPAN      = (23.4, 24.6)
DEPTH         = 32
CHUNK_BLOCKS  = 256
ACQ_LMS_RESET = 0x200    # bits from the gate rise, register 0x068
START_SLACK   = 4        # words between the LMS start and the first tap change
START_WORDS   = 2048     # words after the nominal LMS start that place the start
FIR_TAP_BASE  = 0x100

# LMS variants of the rows lms_ideal to lms_acc, each adding one design aspect
LMS_STEPS = [LMS_IDEAL]
for change in ({"start": "rtl"}, {"held": "fixed"}, {"lanes": LMS_LANES}, {"leak": True},
               {"state": "rtl"}, {"error": "rtl"}):
    LMS_STEPS.append(replace(LMS_STEPS[-1], **change))

ROWS = (
    ("model",     "floating-point chain of replay.py on the case's waveform"),
    ("gain",      "RTL gain of each word (gain probe) for the trained gain"),
    ("instants",  "RTL sampling instants (timing probe), float Farrow"),
    ("dc",        "slow part of the RTL's interpolant error (DC correction)"),
    ("frontend",  "RTL equalizer input words (frontend, Farrow arithmetic)"),
    ("fir_quant", "fitted taps rounded to 2.8, output rounded to 8 bits"),
    ("lms_ideal", "float LMS of every lane from the fitted taps, 2.8 taps used"),
    ("lms_start", "LMS from the loaded taps at ACQ_LMS"),
    ("lms_held",  "held taps at their loaded values (no common scale)"),
    ("lms_lane",  "one lane per word in turn"),
    ("lms_leak",  "leak of 2^-15 towards the loaded taps"),
    ("lms_acc",   "22-bit accumulators, taps floor(acc / 4096)"),
    ("lms",       "e of the 8-bit y: RTL taps of each word"),
    ("dc_trim",   "RTL equalizer output (DC trim applied)"),
    ("detector",  "RTL SOVA decisions (the RTL itself)"),
)


# =============================================================================
# Records of one RTL run
# =============================================================================

@dataclass
class Record:
    z: np.ndarray          # equalizer input samples in stream order
    trim: np.ndarray       # DC trim of each input word, Q8.8
    y: np.ndarray          # equalizer output samples
    tap_words: np.ndarray  # first input word of each tap set
    taps: np.ndarray
    positions: np.ndarray  # probe instants, samples after the rise word's first
    starts: list


def read_record(path):
    words, outputs, tap_words, taps, positions, starts = [], [], [], [], [], []
    with open(path) as handle:
        for line in handle:
            kind, *values = line.split()
            if kind == "x":
                words.append([int(v) for v in values])
            elif kind == "y":
                outputs.append([int(v) for v in values])
            elif kind == "t":
                tap_words.append(len(words))
                taps.append([int(v) for v in values])
            elif kind == "p":
                positions.append(float(values[0]))
            elif kind == "f":
                starts.append(len(positions))
    if not words or not positions or not taps:
        raise ValueError(f"{path}: no equalizer word, instant or tap line")
    words = np.array(words, dtype=np.int64)
    return Record(words[:, 1:].reshape(-1), words[:, 0], np.array(outputs).reshape(-1),
                  np.array(tap_words), np.array(taps, dtype=np.int64), np.array(positions),
                  starts)


def read_gain(path):
    table = np.loadtxt(path, dtype=np.int64, ndmin=2)
    if table.shape[1] != 4 or np.any(table[:, 0] != 0):
        raise ValueError(f"{path}: expected one fragment of 'fragment word gain pre' rows")
    return table[:, 2] / 256.0


def read_llrs(path):
    sectors = []
    with open(path) as handle:
        for line in handle:
            if line.startswith("llr"):
                sectors.append(np.array(line.split()[1:], dtype=np.int64))
    return sectors


def read_regs(path):
    regs = {}
    with open(path) as handle:
        for line in handle:
            offset, value = line.split()
            regs[int(offset, 16)] = int(value, 16)
    return regs


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def tables_of(regs):
    """SOVA tables from the register writes of a case, LLR_SCALE and REL_SHIFT at reset
    unless written."""
    tables = sova_model.Tables()
    if 0x0C8 in regs:
        tables.llr_scale = regs[0x0C8] & 0xF
        tables.rel_shift = (regs[0x0C8] >> 8) & 7
    for c in range(8):
        pred = regs[0x200 + 4 * c]
        weight = regs[0x220 + 4 * c]
        tables.p1[c] = signed(pred, 8)
        tables.p2[c] = signed(pred >> 8, 8)
        tables.wshift[c] = weight & 7
        tables.wadd[c] = (weight >> 3) & 1
        tables.bias[c] = (weight >> 8) & 0xFF
    for t in range(32):
        tables.m[t] = signed(regs[0x280 + 4 * t], 8)
    return tables


# =============================================================================
# Chain pieces
# =============================================================================

def data_span(positions, scn, first, data_bits):
    """Index of the interpolant nearest the first data bit, and the medium bit of each."""
    nearest = np.floor(positions / scn.omega + scn.phase + 0.5).astype(np.int64)
    start = int(np.searchsorted(nearest, first))
    span = nearest[start:start + data_bits]
    slipped = bool(np.any(np.diff(span) != 1) or span[0] != first)
    return start, nearest, slipped


def float_fir(z, taps, delay):
    return np.convolve(z, taps)[delay:len(z)]


def integer_fir(z, taps, trim=None):
    """Equalizer output rule on integer samples: sat8(floor((sum + 128 - trim) / 256))."""
    if taps.ndim == 1:
        total = np.convolve(z, taps)[:len(z)]
    else:
        total = np.zeros(len(z), dtype=np.int64)
        for i in range(taps.shape[1]):
            shifted = np.concatenate([np.zeros(i, dtype=np.int64), z[:len(z) - i]])
            total += taps[:, i] * shifted
    if trim is not None:
        total = total - trim
    return np.clip((total + 128) >> 8, -128, 127)


def align(reference, stream):
    """Offset into stream where reference fits best, and the mean absolute difference."""
    stream = stream.astype(np.float64)
    score = correlate(stream, reference - reference.mean(), mode="valid", method="fft")
    best = None
    for where in np.argsort(score)[-8:]:
        error = float(np.mean(np.abs(stream[where:where + len(reference)] - reference)))
        if best is None or error < best[1]:
            best = (int(where), error)
    return best


def flags_of(y, start, scn, fit, data):
    decided = detect(y, scn.target, fit.p1, fit.p2, fit.variance)
    return bit_errors(decided, start, data)


# =============================================================================
# One case
# =============================================================================

@dataclass
class Case:
    name: str
    snr_db: float
    sector_bits: list
    errors: np.ndarray     # (rows, sectors)
    notes: list
    llr: np.ndarray        # |LLR| of every RTL data bit
    llr_wrong: np.ndarray  # decision wrong
    model_match: int       # LLRs where the SOVA model on the RTL's y agrees
    model_checked: int
    model_differ: list     # data bits where it does not, or gives no LLR
    delta: np.ndarray      # uncapped reliability of the first UNCAPPED_BITS bits
    power: np.ndarray      # mean squared error of y on the target levels, per row but the last


def measure(case_dir):
    name = os.path.basename(case_dir.rstrip("/"))
    scn = read_scenario(os.path.join(case_dir, "case.scn"))
    if len(scn.fragments) != 1:
        raise ValueError(f"{name}: the loss table takes one fragment per case")
    with open(os.path.join(case_dir, "run.log")) as handle:
        text = handle.read()
    found = COUNTS.findall(text)
    if not found or int(found[-1][0]) == 0:
        raise ValueError(f"{name}: no data bit checked")
    rtl = read_dump(os.path.join(case_dir, "case.dump"))
    if sum(len(s) for s in rtl) != int(found[-1][0]):
        raise ValueError(f"{name}: case.dump and run.log disagree on the bit count")
    record = read_record(os.path.join(case_dir, "case.eq"))
    if len(record.starts) != 1:
        raise ValueError(f"{name}: the timing probe saw {len(record.starts)} fragment starts")
    gains = read_gain(os.path.join(case_dir, "case.gain"))
    notes = []

    # waveform, layout and float training as replay.py takes them
    gate, samples = read_wave(os.path.join(case_dir, "case.wave"), scn.lanes)
    bits_seed, _, train_seed = np.random.SeedSequence(scn.noise_seed).spawn(3)
    layout = lay_out(scn, bits_seed)
    fit = train(scn, train_seed)
    registers = Training(scn, np.random.SeedSequence(scn.noise_seed).spawn(3)[2])
    channel = ReplayChannel(scn, fit)
    fragment = scn.fragments[0]
    rise = int(np.flatnonzero(np.diff(np.concatenate([[0], gate])) == 1)[0])
    k0 = layout.starts[0]
    first = k0 + fragment.preamble + fragment.sync_len
    data = fragment.data
    words = min(fragment.length // LANES + MARGIN_WORDS, len(gate) - rise - 1)
    levels_of = lambda nearest: target_levels(layout.a[nearest - layout.first_bit], scn.target)

    def fitted(z, positions):
        start, nearest, slipped = data_span(positions, scn, first, len(data))
        stop = min(start + len(data), len(z))
        rows = np.arange(start + EDGE_BITS, stop - EDGE_BITS)
        taps, _ = adapt(z, levels_of(nearest)[rows - fit.delay], rows, fit.taps)
        return start, taps, slipped

    medium = layout.a[first - layout.first_bit - 2:first - layout.first_bit + len(data)]
    wanted = target_levels(medium, scn.target)[2:]
    rows = []
    power = []

    def judge(y, start):
        """Error flags of the float detector on y, and the squared error of y on the data."""
        seen = np.asarray(y[start:start + len(data)], dtype=np.float64)
        power.append(float(np.sum((seen - wanted[:len(seen)]) ** 2)) / max(len(seen), 1))
        rows.append(flags_of(y, start, scn, fit, data))

    # model and RTL gain, each with the model's timing loop
    x_model = samples * fit.gain
    word_of = np.clip(np.arange(len(samples)) // LANES - rise, 0, len(gains) - 1)
    x_gain = samples * gains[word_of]
    for x in (x_model, x_gain):
        positions = run(channel, Setup(), x, rise, OMEGA_NOM, words, omega=scn.omega)[0]
        z = np.array([farrow(x, p) for p in positions])
        start, taps, slipped = fitted(z, positions)
        if slipped:
            notes.append(f"model loop slipped in row {ROWS[len(rows)][0]}")
        judge(float_fir(z, taps, fit.delay), start)

    # RTL instants with the float Farrow on the RTL-gain samples
    positions = record.positions + rise * LANES
    usable = positions < len(x_gain) - 3
    positions = positions[usable]
    z = np.array([farrow(x_gain, p) for p in positions])
    start, taps, slipped = fitted(z, positions)
    if slipped:
        notes.append("RTL instants slip against the medium bits")
    judge(float_fir(z, taps, fit.delay), start)

    # RTL equalizer input: place the instants in the recorded stream
    middle = start + len(data) // 2
    offset, _ = align(z[middle:middle + ALIGN_SPAN], record.z)
    offset -= middle
    z_rtl = record.z[offset:offset + len(positions)]
    error = z_rtl - z[:len(z_rtl)]
    slow = np.convolve(error, np.ones(DC_SPAN) / DC_SPAN, mode="same")
    data_part = slice(start, start + len(data))
    notes.append(f"equalizer input less float Farrow on the probe's instants over the data "
                 f"field: mean {error[data_part].mean():+.2f}, RMS {error[data_part].std():.2f} "
                 f"LSB, of which {slow[data_part].std():.2f} LSB RMS in the {DC_SPAN}-sample mean")

    # slow part of that difference alone, then all of it
    start, taps, _ = fitted(z[:len(z_rtl)] + slow, positions[:len(z_rtl)])
    judge(float_fir(z[:len(z_rtl)] + slow, taps, fit.delay), start)
    start, taps, _ = fitted(z_rtl.astype(np.float64), positions[:len(z_rtl)])
    judge(float_fir(z_rtl, taps, fit.delay), start)

    # fitted taps in 2.8 and the 8-bit output rule
    quantized = np.clip(round_half_up(256.0 * taps), -512, 511)
    y = integer_fir(z_rtl, quantized)[fit.delay:]
    judge(y, start)

    # RTL taps of every word, no trim, then with the trim
    stream = np.arange(len(record.z))
    which = np.searchsorted(record.tap_words, stream // LANES, side="right") - 1
    per_sample = record.taps[np.maximum(which, 0)]
    y_lms = integer_fir(record.z, per_sample)
    y_trim = integer_fir(record.z, per_sample, np.repeat(record.trim, LANES))
    count = min(len(y_trim), len(record.y))
    steady = np.ones(count, dtype=bool)
    for word in record.tap_words:
        steady[max(word * LANES - 32 * LANES, 0):(word + 1) * LANES + 16] = False
    differ = int(np.sum((y_trim[:count] != record.y[:count]) & steady))
    notes.append(f"equalizer output rule: {differ} of {int(steady.sum())} samples with steady "
                 f"taps differ from the recorded output")
    delay = registers.delay
    data_words = np.arange(offset + start, offset + start + len(data)) // LANES
    held = np.searchsorted(record.tap_words, data_words, side="right") - 1
    mean_taps = round_half_up(record.taps[np.maximum(held, 0)].mean(axis=0))
    spread = record.taps[np.maximum(held, 0)].std(axis=0)
    notes.append(f"RTL taps over the data field: mean {' '.join(str(int(v)) for v in mean_taps)}, "
                 f"RMS movement {' '.join(f'{v:.1f}' for v in spread)} LSB")

    # LMS model on the recorded input and trim, one design aspect added per row
    regs = read_regs(os.path.join(case_dir, "case.regs"))
    loaded = np.array([signed(regs[FIR_TAP_BASE + 4 * i], 10) for i in range(scn.taps)])
    loads = [n for n, row in enumerate(record.taps) if record.tap_words[n] > 0
             and np.array_equal(row, loaded)]
    if not loads:
        raise ValueError(f"{name}: the loaded taps never show in the equalizer record")
    read_word = int(record.tap_words[loads[0]]) - 1

    # The lms bit reaches the equalizer ACQ_LMS / P words after the read start, give or take
    # the word that the timing unit adds or drops, and a first update can leave every tap as it
    # was. The start is the candidate whose design model fits the recorded taps best over the
    # first START_WORDS words.
    nominal = read_word + regs.get(0x068, ACQ_LMS_RESET) // LANES
    candidates = {nominal}
    if loads[0] + 1 < len(record.tap_words):
        changed = int(record.tap_words[loads[0] + 1]) - UPDATE_DELAY
        if abs(changed - nominal) <= START_SLACK:
            candidates.update(range(changed - START_SLACK, changed + 1))
    probe_stop = min(len(record.trim), nominal + START_WORDS)
    probe_words = np.arange(read_word + 1, probe_stop)
    recorded = record.taps[np.searchsorted(record.tap_words, probe_words, side="right") - 1]

    def misfit(word):
        taps = lms_replay(record.z, record.trim, scn.target, loaded, read_word, word, word,
                          probe_stop, LMS_STEPS[-1])
        return int(np.sum(np.any(taps[probe_words] != recorded, axis=1)))

    lms_word = min(sorted(candidates), key=misfit)
    data_word = (offset + start) // LANES
    stop_word = min(len(record.trim),
                    (offset + delay + start + len(data)) // LANES + 2 * UPDATE_DELAY)
    for setup in LMS_STEPS:
        words = lms_replay(record.z, record.trim, scn.target, loaded, read_word, lms_word,
                           data_word, stop_word, setup, start_taps=quantized)
        if setup is not LMS_STEPS[-1]:
            y = integer_fir(record.z[:stop_word * LANES], np.repeat(words, LANES, axis=0))
            judge(y[offset + delay:].astype(np.float64), start)
    differ = int(np.sum(np.any(words[data_words] != record.taps[np.maximum(held, 0)], axis=1)))
    notes.append(f"LMS model with every design aspect: {differ} of {len(data_words)} data bits "
                 f"filtered with taps other than the RTL's")
    for y in (y_lms, record.y):
        judge(y[offset + delay:].astype(np.float64), start)

    # RTL decisions
    flat = np.concatenate(rtl)
    if len(flat) != len(data):
        raise ValueError(f"{name}: {len(flat)} RTL data bits, {len(data)} written")
    rows.append(flat)

    ends = np.cumsum([len(s) for s in rtl])[:-1]
    errors = np.array([[int(part.sum()) for part in np.split(r, ends)] for r in rows])

    # LLRs: the dump, and the SOVA model on the recorded equalizer output
    llrs = np.concatenate(read_llrs(os.path.join(case_dir, "case.dump")))
    tables = tables_of(read_regs(os.path.join(case_dir, "case.regs")))
    model_llr, phase = sova_llrs(record.y, tables, offset + delay + start, llrs)
    differ = np.flatnonzero(model_llr != llrs)
    delta = uncapped(record.y, tables, offset + delay + start, phase, min(UNCAPPED_BITS, len(data)))
    return Case(name, scn.snr_db, [len(s) for s in rtl], errors, notes, np.abs(llrs), flat,
                len(llrs) - len(differ), len(llrs), differ.tolist(), delta, np.array(power))


def uncapped(y, tables, first, phase, count):
    """Metric difference of the SOVA model, neither shifted nor clamped."""
    saved = sova_model.REL_MAX, sova_model.LLR_MAX
    sova_model.REL_MAX = sova_model.LLR_MAX = 1 << 20
    plain = sova_model.Tables(p1=tables.p1, p2=tables.p2, wshift=tables.wshift, wadd=tables.wadd,
                              bias=tables.bias, m=tables.m, llr_scale=4, rel_shift=0)
    try:
        lead = 2 * sova_model.BLOCK + phase
        return np.abs(sova_run(y, plain, first - lead, lead + count)[lead:])
    finally:
        sova_model.REL_MAX, sova_model.LLR_MAX = saved


def sova_run(y, tables, base, count):
    """Windowed SOVA model LLRs of y[base:base + count], blocks from base, in pieces."""
    return sova_model.sova_pieces(np.asarray(y, dtype=np.int64), tables, DEPTH, base, count,
                                  CHUNK_BLOCKS)


def sova_llrs(y, tables, first, rtl):
    """Model LLRs of the data bits from y[first] on, in the design's block phase.

    The record holds every word the detector took since reset, so the design's
    block k starts at y[k B]. Fitting the phase to the RTL's LLRs does not
    work, because the window placement changes an LLR only now and then.
    """
    llr = sova_model.sova_from(np.asarray(y, dtype=np.int64), tables, DEPTH, first, len(rtl),
                               CHUNK_BLOCKS)
    return llr, first % sova_model.BLOCK


# =============================================================================
# Curves, crossings and the bootstrap
# =============================================================================

def fitted_crossing(curve):
    """SNR of BER_POINT on a straight line through log BER of the points in FIT_SPAN."""
    points = [(snr, ber) for snr, ber in curve if FIT_SPAN[0] <= snr <= FIT_SPAN[1] and ber > 0]
    if len(points) < 2:
        return None
    slope, intercept = np.polyfit([p[0] for p in points], [math.log(p[1]) for p in points], 1)
    if slope >= 0:
        return None
    return (math.log(BER_POINT) - intercept) / slope


class Pool:
    """Sector error counts of every row, grouped by SNR point."""

    def __init__(self, cases):
        self.snrs = sorted({c.snr_db for c in cases})
        self.errors = []
        self.bits = []
        self.reads = []
        for snr in self.snrs:
            group = [c for c in cases if c.snr_db == snr]
            self.errors.append(np.concatenate([c.errors for c in group], axis=1))
            self.bits.append(np.concatenate([c.sector_bits for c in group]))
            self.reads.append(np.concatenate([np.full(len(c.sector_bits), n)
                                              for n, c in enumerate(group)]))

    def curves(self, draws=None):
        curves = [[] for _ in ROWS]
        for point, snr in enumerate(self.snrs):
            pick = slice(None) if draws is None else draws[point]
            bits = self.bits[point][pick].sum()
            totals = self.errors[point][:, pick].sum(axis=1)
            for row in range(len(ROWS)):
                curves[row].append((snr, totals[row] / bits))
        return curves

    def crossings(self, draws=None):
        curves = self.curves(draws)
        last = len(ROWS) - 1
        interpolated = [crossing(c, last=(row == last)) for row, c in enumerate(curves)]
        line = [fitted_crossing(c) for c in curves]
        return interpolated, line


def bootstrap(pool, replicas, seed, by_read=False):
    """Crossings of each replica, drawing sectors, or whole reads with their sectors."""
    rng = np.random.default_rng(seed)
    results = []
    for _ in range(replicas):
        if by_read:
            draws = []
            for reads in pool.reads:
                count = reads.max() + 1
                chosen = rng.integers(0, count, count)
                draws.append(np.concatenate([np.flatnonzero(reads == r) for r in chosen]))
        else:
            draws = [rng.integers(0, len(bits), len(bits)) for bits in pool.bits]
        results.append(pool.crossings(draws))
    return results


def interval(values):
    values = [v for v in values if v is not None]
    if not values:
        return None
    return tuple(np.percentile(values, PERCENTILE))


def differences(replicas, which, row, base):
    out = []
    for replica in replicas:
        snrs = replica[which]
        out.append(None if snrs[row] is None or snrs[base] is None else snrs[row] - snrs[base])
    return out


# =============================================================================
# Report
# =============================================================================

def text_of(value, width=7):
    return f"{value:{width}.3f}" if value is not None else f"{'none':>{width}s}"


def span_text(bounds):
    return f"{bounds[0]:+.3f} to {bounds[1]:+.3f}" if bounds else "none"


def print_cases(cases):
    print(f"{'case':10s} {'snr_db':>6s} {'sectors':>7s} {'bits':>8s} "
          + " ".join(f"{name:>9s}" for name, _ in ROWS))
    for c in cases:
        print(f"{c.name:10s} {c.snr_db:6.2f} {len(c.sector_bits):7d} {sum(c.sector_bits):8d} "
              + " ".join(f"{int(v):9d}" for v in c.errors.sum(axis=1)))
        for note in c.notes:
            print(f"{'':10s} {note}")


def print_points(pool):
    print()
    print("Cases of one SNR pooled, bit errors of each row")
    print(f"{'snr_db':>6s} {'sectors':>7s} {'bits':>8s} "
          + " ".join(f"{name:>9s}" for name, _ in ROWS))
    for point, snr in enumerate(pool.snrs):
        print(f"{snr:6.2f} {len(pool.bits[point]):7d} {int(pool.bits[point].sum()):8d} "
              + " ".join(f"{int(v):9d}" for v in pool.errors[point].sum(axis=1)))


def print_table(pool, replicas):
    points = pool.crossings()
    last = len(ROWS) - 1
    for which, title in ((0, "interpolated between the points next to it, as ber_check.py"),
                         (1, f"on a line fitted to log BER from {FIT_SPAN[0]} to {FIT_SPAN[1]} dB")):
        snrs = points[which]
        print()
        print(f"BER {BER_POINT:g} crossing {title}")
        print(f"{'row':10s} {'substitution':58s} {'SNR dB':>7s} {'share dB':>8s} "
              f"{'90 % interval of the share':>27s}")
        for row, (name, text) in enumerate(ROWS):
            share = (snrs[row] - snrs[row - 1] if row and snrs[row] is not None
                     and snrs[row - 1] is not None else None)
            bounds = interval(differences(replicas, which, row, row - 1)) if row else None
            print(f"{name:10s} {text:58s} {text_of(snrs[row])} "
                  f"{text_of(share, 8) if row else '':>8s} {span_text(bounds) if row else '':>27s}")
        gap = (snrs[last] - snrs[0] if snrs[last] is not None and snrs[0] is not None else None)
        spread = differences(replicas, which, last, 0)
        bounds = interval(spread)
        missing = sum(v is None for v in spread)
        print(f"gap RTL less model {text_of(gap)} dB, 90 % interval {span_text(bounds)} dB, "
              f"half width {(bounds[1] - bounds[0]) / 2:.3f} dB"
              + (f", {missing} of {len(spread)} replicas without a crossing" if missing else ""))
    return points


def print_power(cases):
    print()
    print("Mean squared error of the detector input y on the target levels over the data bits,")
    print("pooled over the cases of each SNR, in LSB^2 and in dB above the model row")
    snrs = sorted({c.snr_db for c in cases})
    print(f"{'row':10s} " + " ".join(f"{snr:>13.2f}" for snr in snrs))
    pooled = {}
    for snr in snrs:
        group = [c for c in cases if c.snr_db == snr]
        bits = np.array([sum(c.sector_bits) for c in group], dtype=np.float64)
        pooled[snr] = np.sum([c.power * b for c, b in zip(group, bits)], axis=0) / bits.sum()
    for row, (name, _) in enumerate(ROWS[:-1]):
        print(f"{name:10s} " + " ".join(
            f"{pooled[snr][row]:6.2f} {10 * math.log10(pooled[snr][row] / pooled[snr][0]):+6.2f}"
            for snr in snrs))


def print_llrs(cases):
    print()
    print("RTL LLR magnitudes (case.dump), error rate of each magnitude and")
    print("the log-likelihood ratio it stands for, ln((right + 1/2) / (wrong + 1/2))")
    for title, group in (("all cases", cases),
                         ("24.0 dB", [c for c in cases if c.snr_db == 24.0])):
        magnitude = np.concatenate([c.llr for c in group])
        wrong = np.concatenate([c.llr_wrong for c in group])
        count = np.bincount(magnitude, minlength=32)
        errors = np.bincount(magnitude, weights=wrong, minlength=32).astype(np.int64)
        print()
        print(f"{title}: {len(magnitude)} bits, mean |LLR| {magnitude.mean():.2f}, "
              f"at 31: {100 * np.mean(magnitude == 31):.2f} %, 99.9th percentile "
              f"{np.percentile(magnitude, 99.9):.0f}")
        print(f"{'|LLR|':>5s} {'bits':>9s} {'share %':>8s} {'errors':>7s} {'rate':>9s} {'nats':>6s}")
        for value in range(1, 32):
            if count[value] == 0:
                continue
            nats = math.log((count[value] - errors[value] + 0.5) / (errors[value] + 0.5))
            print(f"{value:5d} {count[value]:9d} {100 * count[value] / len(magnitude):8.3f} "
                  f"{errors[value]:7d} {errors[value] / count[value]:9.2e} {nats:6.2f}")
        print(f"{'|LLR|':>7s} {'bits':>9s} {'errors':>7s} {'nats':>6s} {'per LSB':>7s}")
        weights, products, squares = 0.0, 0.0, 0.0
        for low in range(1, 32, GROUP):
            high = min(low + GROUP - 1, 31) if low < 29 else 30
            if low > 30:
                break
            bits = int(count[low:high + 1].sum())
            wrong = int(errors[low:high + 1].sum())
            if bits == 0:
                continue
            centre = float(np.sum(np.arange(low, high + 1) * count[low:high + 1]) / max(bits, 1))
            nats = math.log((bits - wrong + 0.5) / (wrong + 0.5))
            print(f"{low:3d}-{high:<3d} {bits:9d} {wrong:7d} {nats:6.2f} {nats / centre:7.3f}")
            weight = bits * (wrong + 0.5) / (bits + 1.0)
            weights += weight
            products += weight * centre * nats
            squares += weight * centre * centre
        clamp = math.log((count[31] - errors[31] + 0.5) / (errors[31] + 0.5))
        if squares == 0:
            print("no magnitude below 31")
            continue
        print(f"below 31: {products / squares:.3f} nats per LSB on a line through the origin, "
              f"so 31 stands for {31 * products / squares:.2f} nats. Measured at 31: {clamp:.2f} nats")
    print()
    print(f"Metric difference of the SOVA model, neither shifted nor clamped (first "
          f"{UNCAPPED_BITS} bits of every case)")
    delta = np.concatenate([c.delta for c in cases])
    wrong = np.concatenate([c.llr_wrong[:len(c.delta)] for c in cases])
    print(f"{'delta':>9s} {'bits':>9s} {'share %':>8s} {'errors':>7s} {'nats':>6s} {'per unit':>8s}")
    for low, high in zip(DELTA_BINS, DELTA_BINS[1:]):
        pick = (delta >= low) & (delta < high)
        bits = int(pick.sum())
        if bits == 0:
            continue
        errors = int(wrong[pick].sum())
        nats = math.log((bits - errors + 0.5) / (errors + 0.5))
        centre = float(delta[pick].mean())
        print(f"{low:4d}-{min(high - 1, 9999):<4d} {bits:9d} {100 * bits / len(delta):8.3f} "
              f"{errors:7d} {nats:6.2f} {nats / centre:8.3f}")
    print(f"median {np.median(delta):.0f}, 1st percentile {np.percentile(delta, 1):.0f}, "
          f"0.1th percentile {np.percentile(delta, 0.1):.0f}")
    checked = sum(c.model_checked for c in cases)
    matched = sum(c.model_match for c in cases)
    print(f"SOVA model on the recorded equalizer output: {matched} of {checked} LLRs equal the RTL's")
    for c in cases:
        if c.model_differ:
            shown = " ".join(str(bit) for bit in c.model_differ[:8])
            print(f"{'':10s} {c.name}: {len(c.model_differ)} differ, data bits {shown}")


def main(argv):
    parser = argparse.ArgumentParser(description="BER gap interval and loss table")
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--replicas", type=int, default=REPLICAS)
    parser.add_argument("--save", help="file for the measured cases, to report again with --load")
    parser.add_argument("--load", help="report on cases saved by --save")
    parser.add_argument("cases", nargs="*")
    args = parser.parse_args(argv[1:])

    if args.load:
        with open(args.load, "rb") as handle:
            cases = pickle.load(handle)
    else:
        if len(args.cases) < 2:
            print("FAIL  ber-loss: a curve needs at least two cases")
            return 1
        with ProcessPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
            try:
                cases = sorted(pool.map(measure, args.cases), key=lambda c: (c.snr_db, c.name))
            except (OSError, ValueError, IndexError) as error:
                print(f"FAIL  ber-loss: {error}")
                return 1
        if args.save:
            with open(args.save, "wb") as handle:
                pickle.dump(cases, handle)

    print_cases(cases)
    points = Pool(cases)
    print_points(points)
    replicas = bootstrap(points, args.replicas, SEED)
    snrs = print_table(points, replicas)
    print_power(cases)
    by_read = bootstrap(points, args.replicas, SEED + 1, by_read=True)
    print()
    print("The same gap with whole reads drawn in place of sectors, which keeps the spread")
    print("between reads (sampling phase of the medium, timing) in the interval")
    for which, title in ((0, "interpolated"), (1, "fitted line")):
        spread = differences(by_read, which, len(ROWS) - 1, 0)
        print(f"{title:12s} 90 % interval {span_text(interval(spread))} dB, "
              f"{sum(v is None for v in spread)} replicas without a crossing")
    print_llrs(cases)

    print()
    differ = sum(len(c.model_differ) for c in cases)
    checked = sum(c.model_checked for c in cases)
    print(f"{'FAIL' if differ else 'pass'}  ber-loss: {differ} of {checked} RTL LLRs differ from "
          f"the SOVA model")
    model, rtl = snrs[0][0], snrs[0][-1]
    if model is None or rtl is None:
        print("FAIL  ber-loss: a curve does not cross 1e-3")
        return 1
    bounds = interval(differences(replicas, 0, len(ROWS) - 1, 0))
    passed = rtl - model <= MARGIN_DB
    print(f"{'pass' if passed else 'FAIL'}  ber-loss: BER {BER_POINT:g} at {rtl:.2f} dB (RTL) and "
          f"{model:.2f} dB (model), RTL {rtl - model:+.2f} dB, 90 % interval {span_text(bounds)} dB, "
          f"limit {MARGIN_DB} dB")
    return 0 if passed and not differ else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
