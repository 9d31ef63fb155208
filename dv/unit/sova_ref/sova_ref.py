#!/usr/bin/env python3
# =============================================================================
# sova_ref.py : stimuli and model comparison for tb_sova_ref
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "py"))

import sova_model as model                                          # noqa: E402

# =============================================================================
# Test figures
# =============================================================================

SNR_DB          = 23.5      # about BER 1e-3 with the trained FIR and tables
TARGET          = (8, 16, 8)
FIR_TAPS        = 12
CHANNEL_SETTLE  = 64
LEAD_IDLE       = 5
BUBBLE_RATE     = 0.05
BUBBLE_SCALE    = 6
BER_LOW         = 5e-5
BER_HIGH        = 1e-2
MISMATCH_SHOWN  = 10
PIECE_BLOCKS    = 4         # blocks per piece of the model run in pieces
PIECE_FIRST     = 1000      # first bit of that run, inside block 7
SMALL_NOISE     = 10.0      # LSB, small_delta stream
SMALL_SHARE_MIN = 0.2       # final reliabilities of 0 the small_delta stream must reach

# Proposed block-boundary tolerance at the operating point
EDGE_DIFFER_MAX = 1e-3


class Stream:
    def __init__(self, name, y, tables, bits=None, bubbles=False, boundary=False, small=False):
        self.name = name
        self.y = np.asarray(y, dtype=np.int64)
        self.tables = tables
        self.bits = bits
        self.bubbles = bubbles
        self.boundary = boundary
        self.small = small


# =============================================================================
# Tables and sample streams
# =============================================================================

def noiseless_y(bits):
    a = 2 * np.asarray(bits, dtype=np.int64) - 1
    padded = np.concatenate([[-1, -1], a])
    g0, g1, g2 = TARGET
    return g0 * padded[2:] + g1 * padded[1:-1] + g2 * padded[:-2]


def random_tables(rng):
    return model.Tables(p1=rng.integers(-128, 128, 8), p2=rng.integers(-128, 128, 8),
                        wshift=rng.integers(0, 8, 8), wadd=rng.integers(0, 2, 8),
                        bias=rng.integers(0, 256, 8), m=rng.integers(-128, 128, 32),
                        llr_scale=int(rng.integers(0, 16)), rel_shift=int(rng.integers(0, 8)))


def near_tables(rng):
    p1 = rng.integers(-64, 65, 8)
    p2 = rng.integers(-64, 65, 8)
    m = model.target_branch_levels(TARGET, p1, p2) + rng.integers(-4, 5, 32)
    return model.Tables(p1=p1, p2=p2, wshift=rng.integers(0, 5, 8), wadd=rng.integers(0, 2, 8),
                        bias=rng.integers(0, 41, 8), m=np.clip(m, -128, 127),
                        llr_scale=int(rng.integers(0, 16)), rel_shift=int(rng.integers(0, 8)))


def tie_tables(rng):
    return model.Tables(wshift=rng.integers(6, 8, 8), wadd=rng.integers(0, 2, 8),
                        m=model.target_branch_levels(TARGET), llr_scale=int(rng.integers(1, 16)),
                        rel_shift=int(rng.integers(0, 8)))


def small_delta_tables(rng):
    """Fine weights on the target, so that most metric differences stay below 2^REL_SHIFT."""
    return model.Tables(wshift=rng.integers(3, 6, 8), wadd=rng.integers(0, 2, 8),
                        bias=rng.integers(0, 4, 8), m=model.target_branch_levels(TARGET),
                        llr_scale=int(rng.integers(1, 16)), rel_shift=int(rng.integers(5, 8)))


def tie_y(bits, rng):
    """Noisy levels cut by runs of 0, on which the two alternating paths tie."""
    y = noiseless_y(bits) + rng.integers(-12, 13, len(bits))
    start = 0
    while start < len(y):
        start += int(rng.integers(40, 400))
        length = int(rng.integers(20, 400))
        y[start:start + length] = 0
        start += length
    return y


def trained_tables(training, llr_scale=model.LLR_SCALE):
    pdnp = training.pdnp
    return model.Tables(p1=pdnp["p1"], p2=pdnp["p2"], wshift=pdnp["wshift"], wadd=pdnp["wadd"],
                        bias=pdnp["bias"], m=pdnp["m"], llr_scale=llr_scale)


def channel_record(training, scn, seed, count):
    """FIR output aligned to the written bits, preamble and settling dropped."""
    from training import TRAIN_PREAMBLE, fir_output, frontend, training_record

    skip = TRAIN_PREAMBLE + CHANNEL_SETTLE
    samples, a = training_record(scn.channel(), seed, bits=count + skip)
    y = fir_output(frontend(samples, training.gain), training.taps)[training.delay:]
    a = a[:len(y)]
    return y[skip:skip + count], (a[skip:skip + count] > 0).astype(np.int64)


def build_streams(count, seed, channel):
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, count)
    (y_first, bits_first), (y_second, bits_second), training = channel
    near = np.clip(noiseless_y(bits) + np.rint(rng.normal(0.0, 6.0, count)), -128, 127)
    weak = np.clip(noiseless_y(bits) + np.rint(rng.normal(0.0, SMALL_NOISE, count)), -128, 127)
    return [
        Stream("clean_reset", noiseless_y(bits), model.reset_tables(), bits=bits),
        Stream("noisy_reset", y_first, model.reset_tables(), bits=bits_first, boundary=True),
        Stream("noisy_trained", y_second[:count], trained_tables(training),
               bits=bits_second[:count], boundary=True),
        Stream("random", rng.integers(-128, 128, count), random_tables(rng)),
        Stream("near", near, near_tables(rng)),
        Stream("ties", tie_y(bits[::-1], rng), tie_tables(rng)),
        Stream("small_delta", weak, small_delta_tables(rng), small=True),
        Stream("bubbles", y_second[count:], trained_tables(training, BUBBLE_SCALE),
               bits=bits_second[count:], bubbles=True, boundary=True),
    ]


# =============================================================================
# Stimulus files
# =============================================================================

def write_stream(folder, stream, lanes, rng):
    tables = stream.tables
    with open(os.path.join(folder, stream.name + ".cfg"), "w") as handle:
        handle.write(f"{tables.llr_scale} {tables.rel_shift}\n")
        for c in range(model.CLASSES):
            handle.write(f"{tables.p1[c]} {tables.p2[c]} {tables.wshift[c]} "
                         f"{tables.wadd[c]} {tables.bias[c]}\n")
        handle.write(" ".join(str(v) for v in tables.m) + "\n")

    def idle():
        junk = int(rng.integers(0, 1 << 62)) & ((1 << (8 * lanes)) - 1)
        return f"0 {rng.integers(0, 256):02x} {junk:0{2 * lanes}x}"

    lines = [idle() for _ in range(LEAD_IDLE)]
    for word in stream.y.reshape(-1, lanes) & 0xFF:
        while stream.bubbles and rng.random() < BUBBLE_RATE:
            lines.append(idle())
        value = sum(int(v) << (8 * lane) for lane, v in enumerate(word))
        lines.append(f"1 {rng.integers(0, 256):02x} {value:0{2 * lanes}x}")
    with open(os.path.join(folder, stream.name + ".stim"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    with open(os.path.join(folder, stream.name + ".info"), "w") as handle:
        handle.write(f"bubbles {int(stream.bubbles)}\nboundary {int(stream.boundary)}\n"
                     f"small {int(stream.small)}\n")
        if stream.bits is not None:
            handle.write("bits " + "".join(str(int(b)) for b in stream.bits) + "\n")


def generate(args):
    from scenario import Scenario
    from training import Training

    scn = Scenario(snr_db=SNR_DB, target=TARGET, taps=FIR_TAPS)
    training = Training(scn, args.seed)
    channel = (channel_record(training, scn, args.seed + 1, args.bits),
               channel_record(training, scn, args.seed + 2, 2 * args.bits), training)

    for build in args.builds:
        lanes, depth = (int(v) for v in build.split("x"))
        folder = os.path.join(args.out, f"p{lanes}_d{depth}")
        os.makedirs(folder, exist_ok=True)
        streams = build_streams(args.bits, [args.seed, lanes, depth], channel)
        rng = np.random.default_rng([args.seed, lanes, depth, 1])
        for stream in streams:
            write_stream(folder, stream, lanes, rng)
        with open(os.path.join(folder, "streams"), "w") as handle:
            handle.write("\n".join(stream.name for stream in streams) + "\n")
    return 0


# =============================================================================
# File readers
# =============================================================================

def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def hex_or_none(text):
    try:
        return int(text, 16)
    except ValueError:
        return None


def read_cfg(path):
    with open(path) as handle:
        values = [int(v) for v in handle.read().split()]
    if len(values) != 2 + 5 * model.CLASSES + model.BRANCHES:
        raise ValueError(f"{path}: {len(values)} values")
    classes = np.array(values[2:2 + 5 * model.CLASSES]).reshape(model.CLASSES, 5)
    return model.Tables(p1=classes[:, 0], p2=classes[:, 1], wshift=classes[:, 2],
                        wadd=classes[:, 3], bias=classes[:, 4],
                        m=np.array(values[2 + 5 * model.CLASSES:]), llr_scale=values[0],
                        rel_shift=values[1])


def read_stim(path, lanes):
    y, side = [], []
    with open(path) as handle:
        for line in handle:
            valid, side_hex, y_hex = line.split()
            if valid == "1":
                value = int(y_hex, 16)
                y.extend(signed((value >> (8 * lane)) & 0xFF, 8) for lane in range(lanes))
                side.append(int(side_hex, 16))
    return np.array(y, dtype=np.int64), side


class Log:
    def __init__(self, path, lanes, info):
        self.info = info
        self.inputs = []
        self.outputs = []
        self.unknown = 0
        self.end = None
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if not fields:
                    continue
                if fields[0] == "I":
                    self.inputs.append(int(fields[1]))
                elif fields[0] == "X":
                    self.unknown += 1
                elif fields[0] == "O":
                    value = hex_or_none(fields[3])
                    llr = None if value is None else \
                        [signed((value >> (6 * lane)) & 0x3F, 6) for lane in range(lanes)]
                    self.outputs.append((int(fields[1]), hex_or_none(fields[2]), llr))
                elif fields[0] == "E":
                    self.end = (int(fields[1]), int(fields[2]))


def read_info(path):
    info = {}
    with open(path) as handle:
        for line in handle:
            key, value = line.split()
            info[key] = value
    return info


# =============================================================================
# Checks
# =============================================================================

class Result:
    def __init__(self):
        self.failures = []

    def check(self, name, passed, detail):
        print(f"{'pass' if passed else 'FAIL'}  {name:46s} {detail}")
        if not passed:
            self.failures.append(name)


def latency_figures(lanes, depth):
    """Collector read delay L_r, latency L_r + 3 and the limit W + B/P + 16."""
    steps = model.window_length(depth)
    read_delay = steps - model.BLOCK // lanes + 3 * lanes + 14
    return read_delay, read_delay + 3, steps + model.BLOCK // lanes + 16


def block_parts(depth):
    update = depth // 2
    return (("first", slice(0, update)), ("middle", slice(update, model.BLOCK - update)),
            ("last", slice(model.BLOCK - update, model.BLOCK)))


def check_llrs(tag, name, seed, y, side_in, log, tables, lanes, depth, result):
    """Every logged word against the windowed model; returns the LLRs seen."""
    expected, covered, spread = model.sova_windowed(y, tables, depth)

    # the vectorized model against the step-by-step procedure on a few blocks
    blocks = covered // model.BLOCK
    agree = blocks > 0
    for k in sorted({0, 1, blocks // 2, blocks - 1} & set(range(blocks))):
        literal = model.sova_block_literal(y, tables, depth, k)
        agree &= bool(np.array_equal(literal, expected[k * model.BLOCK:(k + 1) * model.BLOCK]))
    result.check(f"{tag} model self-check", agree, f"{min(blocks, 4)} blocks step by step")

    # logged words
    seen = np.zeros(len(y), dtype=np.int64)
    mismatches = []
    side_errors = 0
    for n, (_, side, llr) in enumerate(log.outputs):
        if n >= len(side_in) or side != side_in[n]:
            side_errors += 1
        for lane in range(lanes):
            bit = n * lanes + lane
            want = int(expected[bit]) if bit < covered else None
            got = None if llr is None else llr[lane]
            if got is not None and bit < len(seen):
                seen[bit] = got
            if want is None or got != want:
                mismatches.append((bit, want, got))

    _, _, limit = latency_figures(lanes, depth)
    compared = len(log.outputs) * lanes
    least = max((len(side_in) - limit) * lanes, 1)
    result.check(f"{tag} LLRs bit-exact", compared >= least and not mismatches,
                 f"{compared} LLRs compared, {len(mismatches)} differ, PM spread {spread}")
    for bit, want, got in mismatches[:MISMATCH_SHOWN]:
        print(f"      stream {name} seed {seed} bit {bit}: expected {want}, seen {got}")
    # the model as the loss table runs it: from a bit inside a block, in pieces
    reach = min(compared, covered) - PIECE_FIRST
    pieces = model.sova_from(y, tables, depth, PIECE_FIRST, max(reach, 0), PIECE_BLOCKS)
    differ = PIECE_FIRST + np.flatnonzero(pieces != seen[PIECE_FIRST:PIECE_FIRST + len(pieces)])
    result.check(f"{tag} model from bit {PIECE_FIRST} in pieces", reach > 0 and len(differ) == 0,
                 f"{len(differ)} LLRs differ, first at bits {differ[:4].tolist()}")

    result.check(f"{tag} sideband of each word", len(log.outputs) > 0 and side_errors == 0,
                 f"{side_errors} of {len(log.outputs)} words wrong")

    if log.info.get("small") == "1":
        rel, _, _, _ = model.windowed_reliability(y, tables, depth)
        share = float(np.mean(rel == 0)) if len(rel) else 0.0
        result.check(f"{tag} reliabilities below 2^REL_SHIFT", share >= SMALL_SHARE_MIN,
                     f"{100 * share:.1f} % of rel at 0, REL_SHIFT {tables.rel_shift}, "
                     f"LLR_SCALE {tables.llr_scale}")

    if "bits" in log.info and name.startswith("noisy"):
        bits = np.array([int(ch) for ch in log.info["bits"]])
        ber = np.mean((expected[:covered] < 0) != (bits[:covered] == 1))
        result.check(f"{tag} operating point", BER_LOW <= ber <= BER_HIGH,
                     f"model BER {ber:.2e}")
    return seen


def check_timing(tag, log, bubbles, lanes, depth, result):
    read_delay, latency, limit = latency_figures(lanes, depth)
    out_cycles = [cycle for cycle, _, _ in log.outputs]
    if not out_cycles:
        result.check(f"{tag} output timing", False, "no output word")
        return

    # with bubbles, word n leaves two clocks after input word n + L_r + 1
    if bubbles:
        due = [log.inputs[n + read_delay + 1] + 2
               for n in range(len(out_cycles)) if n + read_delay + 1 < len(log.inputs)]
        late = sum(1 for want, got in zip(due, out_cycles) if want != got)
        result.check(f"{tag} output L_r + 1 words behind input",
                     len(due) == len(out_cycles) and late == 0,
                     f"{late} of {len(out_cycles)} words off, "
                     f"{len(log.inputs) - len(out_cycles)} held at the end")
        return

    gaps = sum(1 for a, b in zip(out_cycles, out_cycles[1:]) if b != a + 1)
    result.check(f"{tag} no output bubble", gaps == 0, f"{gaps} gaps in {len(out_cycles)} words")
    delays = sorted({out_cycles[n] - log.inputs[n] for n in range(len(out_cycles))})
    result.check(f"{tag} latency", delays == [latency] and latency <= limit,
                 f"{delays[:3]} clocks, note {latency}, limit {limit}")


def check_boundaries(tag, boundary, depth, result):
    """LLRs of whole blocks against a continuous SOVA of the same D and U."""
    if not boundary:
        result.check(f"{tag} block boundaries", False, "no noisy stream logged")
        return
    continuous = model.sova_continuous([(y, tables) for y, tables, _, _ in boundary], depth)
    parts = {part: [] for part, _ in block_parts(depth)}

    # block 0 starts the stream and has no boundary ahead of it
    for (_, _, seen, covered), (reference, reach) in zip(boundary, continuous):
        for k in range(1, min(covered, reach) // model.BLOCK):
            block = slice(k * model.BLOCK, (k + 1) * model.BLOCK)
            difference = np.abs(seen[block] - reference[block])
            flipped = (seen[block] < 0) != (reference[block] < 0)
            for part, where in block_parts(depth):
                parts[part].append((difference[where], flipped[where]))

    if not parts["first"]:
        result.check(f"{tag} block boundaries", False, "no block compared")
        return
    rates = {}
    for part, _ in block_parts(depth):
        difference = np.concatenate([d for d, _ in parts[part]])
        flipped = int(sum(f.sum() for _, f in parts[part]))
        rates[part] = float(np.mean(difference > 0))
        counts = np.bincount(np.minimum(difference, 3), minlength=4)
        print(f"      {part:6s} {len(difference):6d} LLRs  |diff| 0/1/2/3+ "
              f"{counts[0]}/{counts[1]}/{counts[2]}/{counts[3]}  mean {difference.mean():.4f}  "
              f"max {difference.max()}  sign {flipped}")
    edge = max(rates["first"], rates["last"])
    result.check(f"{tag} block boundaries vs continuous",
                 edge <= EDGE_DIFFER_MAX and rates["middle"] == 0,
                 f"{len(parts['first'])} blocks, edge LLRs differing {edge:.2e}, "
                 f"middle {rates['middle']:.2e}")


def compare(args):
    folder = args.folder.rstrip("/")
    build = os.path.basename(folder)
    lanes, depth = (int(v[1:]) for v in build.split("_"))
    result = Result()
    names_path = os.path.join(folder, "streams")
    names = open(names_path).read().split() if os.path.exists(names_path) else []
    result.check(f"{build} streams", len(names) > 0, f"{len(names)} streams")
    boundary = []

    for name in names:
        tag = f"{build} {name}"
        tables = read_cfg(os.path.join(folder, name + ".cfg"))
        y, side_in = read_stim(os.path.join(folder, name + ".stim"), lanes)
        log_path = os.path.join(folder, name + ".log")
        if not os.path.exists(log_path):
            result.check(f"{tag} simulation", False, "no log")
            continue
        log = Log(log_path, lanes, read_info(os.path.join(folder, name + ".info")))
        complete = log.end is not None and log.end[0] == len(side_in) == len(log.inputs)
        result.check(f"{tag} simulation", complete and log.unknown == 0,
                     f"{len(log.inputs)} words in, {len(log.outputs)} out, "
                     f"{log.unknown} unknown valid")

        seen = check_llrs(tag, name, args.seed, y, side_in, log, tables, lanes, depth, result)
        check_timing(tag, log, log.info["bubbles"] == "1", lanes, depth, result)
        if log.info["boundary"] == "1":
            boundary.append((y, tables, seen, len(log.outputs) * lanes))

    check_boundaries(build, boundary, depth, result)
    print(f"{build}: {len(result.failures)} checks failed")
    return 1 if result.failures else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    gen = commands.add_parser("gen")
    gen.add_argument("--out", required=True)
    gen.add_argument("--builds", nargs="+", required=True)
    gen.add_argument("--bits", type=int, required=True)
    gen.add_argument("--seed", type=int, required=True)
    check = commands.add_parser("check")
    check.add_argument("folder")
    check.add_argument("--seed", type=int, required=True)
    args = parser.parse_args()
    return generate(args) if args.command == "gen" else compare(args)


if __name__ == "__main__":
    sys.exit(main())
