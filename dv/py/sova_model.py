# =============================================================================
# sova_model.py : bit-exact fixed-point model of the SOVA detector
# =============================================================================
"""Fixed-point model of the 16-state PDNP SOVA detector.

The windowed model is the detection algorithm of Riffle-RDC SOVA Detector
Microarchitecture, section 3, bit for bit: each block of B core bits is
detected in its own window of W = A + B + D + U steps, starting from zero
path metrics. The continuous model runs the same recursion once over the
whole stream and serves as the reference near block boundaries.

Sample x is y[x], counted from the first valid word. LLR arrays hold one
signed value per bit and 0 where the model gives none.
"""

from dataclasses import dataclass, field

import numpy as np

WARMUP       = 16
BLOCK        = 128
STATES       = 16
BRANCHES     = 32
CLASSES      = 8
PM_MODULUS   = 4096
REL_MAX      = 127
Q_MAX        = 63
BM_MAX       = 255
LLR_MAX      = 31
LLR_SCALE    = 5               # reset LLR_SCALE, 1.25 in 2.2
REL_SHIFT    = 5               # reset REL_SHIFT
SPREAD_LIMIT = 2048 - 255      # modulo and unwrapped metrics agree below this


# =============================================================================
# Register tables
# =============================================================================

@dataclass
class Tables:
    """Detector fields of the run configuration."""

    p1: np.ndarray = field(default_factory=lambda: np.zeros(CLASSES, dtype=np.int64))
    p2: np.ndarray = field(default_factory=lambda: np.zeros(CLASSES, dtype=np.int64))
    wshift: np.ndarray = field(default_factory=lambda: np.full(CLASSES, 2, dtype=np.int64))
    wadd: np.ndarray = field(default_factory=lambda: np.zeros(CLASSES, dtype=np.int64))
    bias: np.ndarray = field(default_factory=lambda: np.zeros(CLASSES, dtype=np.int64))
    m: np.ndarray = field(default_factory=lambda: np.zeros(BRANCHES, dtype=np.int64))
    llr_scale: int = LLR_SCALE
    rel_shift: int = REL_SHIFT

    def check(self):
        ranges = (("p1", self.p1, -128, 127), ("p2", self.p2, -128, 127),
                  ("wshift", self.wshift, 0, 7), ("wadd", self.wadd, 0, 1),
                  ("bias", self.bias, 0, 255), ("m", self.m, -128, 127))
        for name, values, low, high in ranges:
            values = np.asarray(values)
            if values.min() < low or values.max() > high:
                raise ValueError(f"{name} outside {low} to {high}")
        if not 0 <= self.llr_scale <= 15:
            raise ValueError("LLR_SCALE outside 0 to 15")
        if not 0 <= self.rel_shift <= 7:
            raise ValueError("REL_SHIFT outside 0 to 7")


def target_branch_levels(target, p1=None, p2=None):
    """Integer noiseless M_t of the 32 branches for integer predictors in 1.6."""
    g0, g1, g2 = target
    p1 = np.zeros(CLASSES, dtype=np.int64) if p1 is None else np.asarray(p1)
    p2 = np.zeros(CLASSES, dtype=np.int64) if p2 is None else np.asarray(p2)
    table = np.zeros(BRANCHES, dtype=np.int64)
    for t in range(BRANCHES):
        a = [2 * ((t >> (4 - n)) & 1) - 1 for n in range(5)]
        level = [g0 * a[n] + g1 * a[n + 1] + g2 * a[n + 2] for n in range(3)]
        c = t >> 2
        value = level[0] - (p1[c] * level[1] + p2[c] * level[2]) / 64.0
        table[t] = min(max(int(np.floor(value + 0.5)), -128), 127)
    return table


def reset_tables():
    """Register reset values: zero predictors, WSHIFT 2, the target (8, 16, 8), LLR_SCALE and
    REL_SHIFT at reset."""
    return Tables(m=target_branch_levels((8, 16, 8)))


# =============================================================================
# Branch metrics
# =============================================================================

def branch_metrics(y, y1, y2, tables):
    """BM_t for samples y with history y1 = y_(x-1), y2 = y_(x-2); shape (..., 32)."""
    y = np.asarray(y, dtype=np.int64)[..., None]
    y1 = np.asarray(y1, dtype=np.int64)[..., None]
    y2 = np.asarray(y2, dtype=np.int64)[..., None]
    c = np.arange(BRANCHES) >> 2
    p1 = np.asarray(tables.p1, dtype=np.int64)[c]
    p2 = np.asarray(tables.p2, dtype=np.int64)[c]
    shift = np.asarray(tables.wshift, dtype=np.int64)[c]
    add = np.asarray(tables.wadd, dtype=np.int64)[c]
    bias = np.asarray(tables.bias, dtype=np.int64)[c]
    m = np.asarray(tables.m, dtype=np.int64)

    pred = (p1 * y1 + p2 * y2 + 32) >> 6
    d = y - pred - m
    q = np.minimum(np.abs(d), Q_MAX)
    s = q * q
    weighted = (s >> shift) + np.where(add != 0, s >> (shift + 1), 0) + bias
    return np.minimum(weighted, BM_MAX)


def reliability(difference, rel_shift):
    """rel = min(|M1 - M0| >> REL_SHIFT, RelMax)."""
    return np.minimum(np.abs(np.asarray(difference, dtype=np.int64)) >> int(rel_shift), REL_MAX)


def llr_values(rel, eta, llr_scale):
    """max(1, min(31, round(LLR_SCALE * rel))), LLR_SCALE in 2.2, half rounded up."""
    scaled = int(llr_scale) * np.asarray(rel, dtype=np.int64)
    magnitude = np.clip((scaled + 2) >> 2, 1, LLR_MAX)
    return np.where(np.asarray(eta) != 0, -magnitude, magnitude)


# =============================================================================
# Trellis recursion over a batch of windows
# =============================================================================

_P0 = 2 * (np.arange(STATES) % 8)


def _detect_windows(metrics, depth, first_out, count_out, rel_shift=0):
    """Run every row of metrics (rows, steps, 32) from zero path metrics.

    Returns rel and eta of window offsets first_out .. first_out + count_out - 1,
    and the largest path-metric spread seen.
    """
    rows, steps, _ = metrics.shape
    update = depth // 2
    r_mask = np.int64((1 << (depth - 2)) - 1)
    c_mask = np.int64((1 << (update - 1)) - 1)
    row = np.arange(rows)
    diff_shift = np.arange(update - 1, dtype=np.int64)

    pm = np.zeros((rows, STATES), dtype=np.int64)
    survivor = np.zeros((rows, STATES), dtype=np.int64)
    competitor = np.zeros((rows, STATES), dtype=np.int64)
    rho = np.zeros((rows, update), dtype=np.int64)
    eta = np.zeros((rows, update), dtype=np.int64)
    best = np.zeros(rows, dtype=np.int64)
    decisions = np.zeros((steps, rows, STATES), dtype=np.int64)
    deltas = np.zeros((steps, rows, STATES), dtype=np.int64)
    rel_out = np.zeros((rows, count_out), dtype=np.int64)
    eta_out = np.zeros((rows, count_out), dtype=np.int64)
    spread = 0

    for i in range(steps):

        # add-compare-select
        metric0 = pm[:, _P0] + metrics[:, i, 0::2]
        metric1 = pm[:, _P0 + 1] + metrics[:, i, 1::2]
        dec = (metric1 < metric0).astype(np.int64)
        pm = np.minimum(metric0, metric1)
        delta = reliability(metric1 - metric0, rel_shift)
        decisions[i] = dec
        deltas[i] = delta
        spread = max(spread, int((pm.max(axis=1) - pm.min(axis=1)).max()))

        # survivors and the maximum-likelihood path
        previous = np.take_along_axis(survivor, _P0[None, :] + dec, axis=1)
        survivor = ((previous << 1) | dec) & r_mask
        r = survivor[row, best]
        ml_state = (8 * ((r >> (depth - 7)) & 1) + 4 * ((r >> (depth - 6)) & 1)
                    + 2 * ((r >> (depth - 5)) & 1) + ((r >> (depth - 4)) & 1))
        hard = (r >> (depth - 3)) & 1
        best = np.argmin(pm, axis=1)

        # reliability update on the delayed decisions
        j = i - depth + 3
        dec_j = decisions[j] if j >= 0 else np.zeros((rows, STATES), dtype=np.int64)
        delta_j = deltas[j] if j >= 0 else np.zeros((rows, STATES), dtype=np.int64)
        base = 2 * (ml_state % 8)
        diff = competitor[row, base] ^ competitor[row, base + 1]
        d = delta_j[row, ml_state]
        differs = ((diff[:, None] >> diff_shift[None, :]) & 1) != 0
        shifted = np.where(differs, np.minimum(rho[:, :-1], d[:, None]), rho[:, :-1])
        rho = np.concatenate([d[:, None], shifted], axis=1)
        eta = np.concatenate([hard[:, None], eta[:, :-1]], axis=1)
        previous = np.take_along_axis(competitor, _P0[None, :] + dec_j, axis=1)
        competitor = ((previous << 1) | dec_j) & c_mask

        # final entry
        w = i - depth - update - first_out
        if 0 <= w < count_out:
            rel_out[:, w] = rho[:, update - 1]
            eta_out[:, w] = eta[:, update - 1]

    return rel_out, eta_out, spread


def _history(y, start, count):
    """Samples y_(start-2) .. y_(start+count-1), 0 outside the stream."""
    y = np.asarray(y, dtype=np.int64)
    index = np.arange(start - 2, start + count)
    inside = (index >= 0) & (index < len(y))
    out = np.zeros(len(index), dtype=np.int64)
    out[inside] = y[index[inside]]
    return out


def _metrics_of(samples, tables):
    return branch_metrics(samples[..., 2:], samples[..., 1:-1], samples[..., :-2], tables)


# =============================================================================
# Windowed and continuous detectors
# =============================================================================

def window_length(depth):
    return WARMUP + BLOCK + depth + depth // 2


def windowed_reliability(y, tables, depth):
    """rel and eta of every block whose window lies inside y, the bits covered and the spread."""
    tables.check()
    steps = window_length(depth)
    blocks = (len(y) - steps + WARMUP) // BLOCK + 1 if len(y) >= steps - WARMUP else 0
    if blocks <= 0:
        return np.zeros(0, dtype=np.int64), np.zeros(0, dtype=np.int64), 0, 0
    samples = np.stack([_history(y, k * BLOCK - WARMUP, steps) for k in range(blocks)])
    rel, eta, spread = _detect_windows(_metrics_of(samples, tables), depth, WARMUP, BLOCK,
                                       tables.rel_shift)
    if spread >= SPREAD_LIMIT:
        raise ValueError(f"path-metric spread {spread} breaks the 12-bit invariant")
    return rel.reshape(-1), eta.reshape(-1), blocks * BLOCK, spread


def sova_windowed(y, tables, depth):
    """LLRs of every block whose window lies inside y, the bits covered and the PM spread."""
    rel, eta, covered, spread = windowed_reliability(y, tables, depth)
    llr = np.zeros(len(y), dtype=np.int64)
    llr[:covered] = llr_values(rel, eta, tables.llr_scale)
    return llr, covered, spread


def sova_pieces(y, tables, depth, base, count, piece_blocks):
    """LLRs of y[base:base + count] with blocks from base, run piece by piece.

    Each piece is run with the block ahead of it, whose LLRs are dropped, so
    that its first window gets the same warm-up samples and predictor history
    as in the stream. Samples before x = 0 are 0 as in the design. Bits whose
    window runs past the end of y get no LLR (0).
    """
    y = np.asarray(y, dtype=np.int64)
    llr = np.zeros(count, dtype=np.int64)
    piece = piece_blocks * BLOCK
    extra = window_length(depth)
    for lo in range(0, count, piece):
        first = base + lo - BLOCK
        stop = min(first + BLOCK + piece + extra, len(y))
        segment = np.concatenate([np.zeros(max(-first, 0), dtype=np.int64), y[max(first, 0):stop]])
        part, covered, _ = sova_windowed(segment, tables, depth)
        reach = min(piece, count - lo, max(covered - BLOCK, 0))
        llr[lo:lo + reach] = part[BLOCK:BLOCK + reach]
    return llr


def sova_from(y, tables, depth, first, count, piece_blocks):
    """LLRs of bits first .. first + count - 1 in the design's block phase, in pieces.

    y must hold every sample since the first valid word, so that block k
    starts at y[k B].
    """
    phase = first % BLOCK
    return sova_pieces(y, tables, depth, first - phase, phase + count, piece_blocks)[phase:]


def sova_continuous(streams, depth):
    """One unwindowed recursion per (y, tables) from x = -A, run as one batch.

    Returns the LLRs of each stream, valid for bits 0 .. len(y) - D - U - 1.
    """
    update = depth // 2
    longest = max(len(y) for y, _ in streams)
    metrics = []
    for y, tables in streams:
        tables.check()
        samples = _history(np.pad(np.asarray(y, dtype=np.int64), (0, longest - len(y))),
                           -WARMUP, longest + WARMUP)
        metrics.append(_metrics_of(samples, tables))
    count = max(longest - depth - update, 0)
    shifts = {tables.rel_shift for _, tables in streams}
    if len(shifts) != 1:
        raise ValueError("the streams of one batch must share REL_SHIFT")
    rel, eta, _ = _detect_windows(np.stack(metrics), depth, WARMUP, count, shifts.pop())
    result = []
    for row, (y, tables) in enumerate(streams):
        llr = np.zeros(len(y), dtype=np.int64)
        reach = max(len(y) - depth - update, 0)
        llr[:reach] = llr_values(rel[row, :reach], eta[row, :reach], tables.llr_scale)
        result.append((llr, reach))
    return result


# =============================================================================
# Literal per-block procedure with 12-bit path metrics
# =============================================================================

def _modulo_less(a, b):
    return (a - b) % PM_MODULUS >= PM_MODULUS // 2


def sova_block_literal(y, tables, depth, k):
    """LLRs of block k, step by step with wrapping path metrics."""
    update = depth // 2
    steps = window_length(depth)
    start = k * BLOCK - WARMUP
    samples = _history(y, start, steps)
    metrics = _metrics_of(samples, tables)
    pm = [0] * STATES
    survivor = [0] * STATES
    competitor = [0] * STATES
    rho = [0] * update
    eta = [0] * update
    best = 0
    decisions = []
    deltas = []
    out = []

    for i in range(steps):
        new_pm, new_survivor, dec, delta = [0] * STATES, [0] * STATES, [0] * STATES, [0] * STATES
        for state in range(STATES):
            p0 = 2 * (state % 8)
            metric0 = (pm[p0] + int(metrics[i, 2 * state])) % PM_MODULUS
            metric1 = (pm[p0 + 1] + int(metrics[i, 2 * state + 1])) % PM_MODULUS
            e = (metric1 - metric0) % PM_MODULUS
            dec[state] = 1 if e >= PM_MODULUS // 2 else 0
            new_pm[state] = metric1 if dec[state] else metric0
            delta[state] = min(REL_MAX, (PM_MODULUS - e if dec[state] else e) >> tables.rel_shift)
            new_survivor[state] = (((survivor[p0 + dec[state]] << 1) | dec[state])
                                   % (1 << (depth - 2)))
        pm, survivor = new_pm, new_survivor
        decisions.append(dec)
        deltas.append(delta)

        r = survivor[best]
        ml_state = sum(((r >> (depth - 7 + n)) & 1) << (3 - n) for n in range(4))
        hard = (r >> (depth - 3)) & 1
        best = 0
        for state in range(1, STATES):
            if _modulo_less(pm[state], pm[best]):
                best = state

        j = i - depth + 3
        dec_j = decisions[j] if j >= 0 else [0] * STATES
        delta_j = deltas[j] if j >= 0 else [0] * STATES
        diff = competitor[2 * (ml_state % 8)] ^ competitor[2 * (ml_state % 8) + 1]
        d = delta_j[ml_state]
        rho = [d] + [min(rho[n - 1], d) if (diff >> (n - 1)) & 1 else rho[n - 1]
                     for n in range(1, update)]
        eta = [hard] + eta[:-1]
        competitor = [((competitor[2 * (state % 8) + dec_j[state]] << 1) | dec_j[state])
                      % (1 << (update - 1)) for state in range(STATES)]

        w = i - depth - update
        if WARMUP <= w < WARMUP + BLOCK:
            out.append((rho[update - 1], eta[update - 1]))

    rel = [value for value, _ in out]
    hard = [value for _, value in out]
    return llr_values(rel, hard, tables.llr_scale)
