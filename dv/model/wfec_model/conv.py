from typing import NamedTuple

import numpy as np

STATES = 256


def _parity(x):
    x = np.asarray(x)
    for shift in (8, 4, 2, 1):
        x = x ^ (x >> shift)
    return x & 1


def branch_outputs(polys):
    """Outputs c[u, state, j] of input u from a state."""
    reg = (np.arange(2)[:, None] << 8) | np.arange(STATES)[None, :]
    return np.stack([_parity(reg & g) for g in polys], axis=-1)


def branch_metrics(x, polys):
    """Metric of every (step, u, state) pair from the de-matched values."""
    rate = len(polys)
    values = np.asarray(x)
    kind = np.float64 if np.issubdtype(values.dtype, np.floating) else np.int64
    llr = values.astype(kind).reshape(-1, rate)
    zero = (branch_outputs(polys) == 0).astype(kind)
    return np.einsum('tj,usj->tus', llr, zero)


def _predecessors():
    nxt = np.arange(STATES)
    s0 = (nxt & 0x7F) << 1
    return s0, s0 | 1, nxt >> 7


PRED0, PRED1, PRED_INPUT = _predecessors()


class ViterbiResult(NamedTuple):
    bits: np.ndarray
    tb_ok: int
    passes: int
    end_state: int


def _pass(metric, bm):
    k = bm.shape[0]
    start = np.arange(STATES)
    survivors = np.empty((k, STATES), dtype=np.int8)
    for t in range(k):
        c0 = metric[PRED0] + bm[t, PRED_INPUT, PRED0]
        c1 = metric[PRED1] + bm[t, PRED_INPUT, PRED1]
        pick = (c0 < c1).astype(np.int8)
        survivors[t] = pick
        metric = np.where(pick, c1, c0)
        start = np.where(pick, start[PRED1], start[PRED0])
    return metric, start, survivors


def traceback(survivors, end_state):
    k = survivors.shape[0]
    bits = np.empty(k, dtype=np.int64)
    state = int(end_state)
    for t in range(k - 1, -1, -1):
        bits[t] = state >> 7
        state = ((state & 0x7F) << 1) | int(survivors[t, state])
    return bits


def viterbi_decode(x, k, polys, max_passes):
    bm = branch_metrics(x, polys)[:k]
    metric = np.zeros(STATES, dtype=np.int64)
    for p in range(1, max_passes + 1):
        metric, start, survivors = _pass(metric, bm)
        best = int(np.argmax(metric))
        if start[best] == best:
            return ViterbiResult(traceback(survivors, best), 1, p, best)
    biting = np.flatnonzero(start == np.arange(STATES))
    if len(biting):
        end = int(biting[np.argmax(metric[biting])])
        return ViterbiResult(traceback(survivors, end), 1, max_passes, end)
    return ViterbiResult(traceback(survivors, best), 0, max_passes, best)


def path_metric(bits, x, polys):
    bits = np.asarray(bits, dtype=np.int64)
    k = len(bits)
    state = 0
    for i in range(1, 9):
        state |= int(bits[k - i]) << (8 - i)
    bm = branch_metrics(x, polys)
    total = 0
    for t in range(k):
        total += int(bm[t, bits[t], state])
        state = (int(bits[t]) << 7) | (state >> 1)
    return total


def ml_decode(x, k, polys):
    """Best tail-biting path: one Viterbi run per start state."""
    bm = branch_metrics(x, polys)[:k]
    if np.issubdtype(bm.dtype, np.floating):
        floor = -np.inf
    else:
        floor = np.iinfo(np.int64).min // 4
    metric = np.full((STATES, STATES), floor, dtype=bm.dtype)
    metric[np.arange(STATES), np.arange(STATES)] = 0
    survivors = np.empty((k, STATES, STATES), dtype=np.int8)
    for t in range(k):
        c0 = metric[:, PRED0] + bm[t, PRED_INPUT, PRED0]
        c1 = metric[:, PRED1] + bm[t, PRED_INPUT, PRED1]
        pick = (c0 < c1).astype(np.int8)
        survivors[t] = pick
        metric = np.where(pick, c1, c0)
    closing = metric[np.arange(STATES), np.arange(STATES)]
    start = int(np.argmax(closing))
    best = closing[start]
    return traceback(survivors[:, start], start), (
        float(best) if np.issubdtype(bm.dtype, np.floating) else int(best))
