# =============================================================================
# detector.py : floating-point 16-state PDNP Viterbi detector
# =============================================================================
"""Floating-point 16-state PDNP Viterbi detector.

The state is {b_k-1 .. b_k-4} and branch t = {b_k .. b_k-4}, b_k the MSB, as
in the design. The branch metric is the Gaussian log-likelihood of the
prediction residual, (y_k - p1_c y_k-1 - p2_c y_k-2 - m_t)^2 / sigma_c^2 +
ln sigma_c^2, with c = t >> 2. The record is cut into blocks that are decoded
independently, each with a warm-up before its core and a tail after it, which
is how the design's SOVA windows work too.
"""

import numpy as np

BLOCK  = 2048
WARMUP = 64
TAIL   = 64
GROUP  = 64


def branch_levels(target, p1, p2):
    """Floating-point m_t of the 32 branches."""
    g0, g1, g2 = target
    table = np.zeros(32)
    for t in range(32):
        a = [2 * ((t >> (4 - j)) & 1) - 1 for j in range(5)]
        level = [g0 * a[j] + g1 * a[j + 1] + g2 * a[j + 2] for j in range(3)]
        c = t >> 2
        table[t] = level[0] - p1[c] * level[1] - p2[c] * level[2]
    return table


def branch_metrics(y, p1, p2, m, variance):
    """Metric of every branch at every k, shape (len(y), 32); k below 2 is not valid."""
    y = np.asarray(y, dtype=np.float64)
    y1 = np.concatenate([[0.0], y[:-1]])
    y2 = np.concatenate([[0.0, 0.0], y[:-2]])
    z = y[:, None] - p1[None, :] * y1[:, None] - p2[None, :] * y2[:, None]
    c = np.arange(32) >> 2
    d = z[:, c] - m[None, :]
    return d * d / variance[c] + np.log(variance[c])


def viterbi(metrics):
    """Hard decisions b_k of blocks of branch metrics, shape (blocks, steps, 32)."""
    blocks, steps, _ = metrics.shape
    lane = np.arange(blocks)
    even = 2 * np.arange(16)
    odd = even + 1
    paths = np.zeros((blocks, 16))
    choice = np.empty((steps, blocks, 16), dtype=np.int64)
    for k in range(steps):
        bm = metrics[:, k, :]
        from_even = paths[:, even & 15] + bm[:, even]
        from_odd = paths[:, odd & 15] + bm[:, odd]
        pick = from_odd < from_even
        paths = np.where(pick, from_odd, from_even)
        paths -= paths.min(axis=1, keepdims=True)
        choice[k] = pick

    state = np.argmin(paths, axis=1)
    bits = np.empty((blocks, steps), dtype=np.int8)
    for k in range(steps - 1, -1, -1):
        bits[:, k] = state >> 3
        state = (2 * state + choice[k, lane, state]) & 15
    return bits


def detect(y, target, p1, p2, variance, m=None):
    """Hard decisions for every k of y (y aligned to the bits, k from 2 on)."""
    p1 = np.asarray(p1, dtype=np.float64)
    p2 = np.asarray(p2, dtype=np.float64)
    variance = np.asarray(variance, dtype=np.float64)
    if m is None:
        m = branch_levels(target, p1, p2)
    count = len(y)
    decided = np.zeros(count, dtype=np.int8)
    starts = list(range(2, count, BLOCK))
    for first in range(0, len(starts), GROUP):
        group = starts[first:first + GROUP]
        span = WARMUP + BLOCK + TAIL
        windows = np.zeros((len(group), span, 32))
        for row, start in enumerate(group):
            lo = max(start - WARMUP, 2)
            hi = min(start + BLOCK + TAIL, count)
            metrics = branch_metrics(y[lo - 2:hi], p1, p2, m, variance)[2:]
            offset = WARMUP - (start - lo)
            windows[row, offset:offset + hi - lo] = metrics
        bits = viterbi(windows)
        for row, start in enumerate(group):
            stop = min(start + BLOCK, count)
            decided[start:stop] = bits[row, WARMUP:WARMUP + stop - start]
    return decided
