from typing import NamedTuple

import numpy as np

from .crc import CRC_BITS, crc_pass
from .params import WINDOW, interleaver, num_windows, turbo_sizes

METRIC_MOD = 1024
EXTR_MAX = 63


def _trellis():
    nxt = np.zeros((8, 2), dtype=np.int64)
    par = np.zeros((8, 2), dtype=np.int64)
    for s in range(8):
        r1, r2, r3 = (s >> 2) & 1, (s >> 1) & 1, s & 1
        for u in range(2):
            a = u ^ r2 ^ r3
            par[s, u] = a ^ r1 ^ r3
            nxt[s, u] = 4 * a + 2 * r1 + r2
    return nxt, par


NEXT, PARITY = _trellis()


class SisoState(NamedTuple):
    a_end: np.ndarray
    b_bound: np.ndarray
    b_start: np.ndarray


def wrap(x, bits):
    half = 1 << (bits - 1)
    return ((x + half) & ((1 << bits) - 1)) - half


def _unwrap(v):
    return v[..., :1] + wrap(v - v[..., :1], 10)


def _transition_tables():
    # transition (state, a) goes to (state >> 1) + 4 * a
    branch = np.zeros((8, 2), dtype=np.int64)
    for s in range(8):
        r1, r2, r3 = (s >> 2) & 1, (s >> 1) & 1, s & 1
        for a in range(2):
            u = a ^ r2 ^ r3
            branch[s, a] = 2 * u + (a ^ r1 ^ r3)
    forward = np.zeros((2, 8), dtype=np.int64)
    for nxt in range(8):
        for r3 in range(2):
            forward[r3, nxt] = branch[2 * (nxt & 3) + r3, nxt >> 2]
    groups = [[(s, a) for s in range(8) for a in range(2) if branch[s, a] == b]
              for b in range(4)]
    return branch, forward, groups


TRANS_BRANCH, FWD_BRANCH, BRANCH_GROUPS = _transition_tables()


def _reduce(values, combine):
    while len(values) > 1:
        values = [combine(values[i], values[i + 1])
                  for i in range(0, len(values), 2)]
    return values[0]


def map_kernel(lsa, lp, a0, b_end, combine):
    m, lanes = lsa.shape
    nw = b_end.shape[0]
    gamma = np.stack([lsa + lp, lsa, lp, np.zeros_like(lp)], axis=1)

    # forward
    fwd = [gamma[:, FWD_BRANCH[r3]].reshape(m, 2, 4, lanes) for r3 in range(2)]
    alpha = np.empty((m + 1, 8, lanes), dtype=lsa.dtype)
    alpha[0] = a0
    for t in range(m):
        a = alpha[t]
        alpha[t + 1].reshape(2, 4, lanes)[...] = combine(
            a[0::2][None] + fwd[0][t], a[1::2][None] + fwd[1][t])

    # backward, every window at once
    padded = nw * WINDOW
    gpad = np.zeros((padded, 4, lanes), dtype=lsa.dtype)
    gpad[:m] = gamma
    bwd = [gpad[:, TRANS_BRANCH[:, a]].reshape(nw, WINDOW, 4, 2, lanes)
           for a in range(2)]
    valid = (np.arange(padded) < m).reshape(nw, WINDOW)
    beta_next = np.empty((nw, WINDOW, 8, lanes), dtype=lsa.dtype)
    b = b_end.copy()
    for j in range(WINDOW - 1, -1, -1):
        beta_next[:, j] = b
        new = combine(b[:, None, :4, None] + bwd[0][:, j][:, None],
                      b[:, None, 4:, None] + bwd[1][:, j][:, None])
        new = new.reshape(nw, 8, lanes)
        if valid[:, j].all():
            b = new
        else:
            b = np.where(valid[:, j, None, None], new, b)
    beta_next = beta_next.reshape(padded, 8, lanes)[:m]
    return alpha, beta_next, b


def map_extrinsic(lp, alpha, beta_next, combine):
    best = []
    for group in BRANCH_GROUPS:
        terms = [alpha[:-1, s] + beta_next[:, (s >> 1) + 4 * a]
                 for s, a in group]
        best.append(_reduce(terms, combine))
    m0 = combine(best[0] + lp, best[1])
    m1 = combine(best[2] + lp, best[3])
    return m0 - m1


def to_lanes(x, m):
    x = np.asarray(x)
    lead = x.shape[:-1]
    return x.reshape((-1, 4, m)).transpose(2, 0, 1).reshape(m, -1), lead


def from_lanes(x, m, lead):
    return x.reshape(m, -1, 4).transpose(1, 2, 0).reshape(lead + (4 * m,))


def initial_values(state, first, frames, m, dtype=np.int32):
    nw = num_windows(m)
    if first or state is None:
        return (np.zeros((8, frames * 4), dtype=dtype),
                np.zeros((nw, 8, frames * 4), dtype=dtype))
    state = SisoState(*state)
    a_end = np.asarray(state.a_end).reshape(frames, 4, 8)
    b_bound = np.asarray(state.b_bound).reshape(frames, 4, nw - 1, 8)
    b_start = np.asarray(state.b_start).reshape(frames, 4, 8)
    a0 = _unwrap(np.roll(a_end, 1, axis=1).astype(np.int64))
    b_end = np.concatenate(
        [b_bound, np.roll(b_start, -1, axis=1)[:, :, None, :]], axis=2)
    b_end = _unwrap(b_end.astype(np.int64))
    a0 = a0.reshape(frames * 4, 8).T
    b_end = b_end.transpose(2, 3, 0, 1).reshape(nw, 8, frames * 4)
    return a0.astype(dtype), b_end.astype(dtype)


def siso_half_iteration(sys, par, apri, m, state, first):
    ls, lead = to_lanes(np.asarray(sys, dtype=np.int32), m)
    lp, _ = to_lanes(np.asarray(par, dtype=np.int32), m)
    la, _ = to_lanes(np.asarray(apri, dtype=np.int32), m)
    frames = ls.shape[1] // 4
    nw = num_windows(m)
    lsa = ls + la
    a0, b_end = initial_values(state, first, frames, m)
    alpha, beta_next, b_start = map_kernel(lsa, lp, a0, b_end, np.maximum)

    # metrics are unbounded here, so the A(0) and B(0) offsets cancel in Le
    le = map_extrinsic(lp, alpha, beta_next, np.maximum)
    extr = np.clip((3 * le) >> 2, -EXTR_MAX, EXTR_MAX)
    hard = ((lsa + le) < 0).astype(np.int32)

    a_end = (alpha[m] % METRIC_MOD).T.reshape(lead + (4, 8))
    starts = (b_start % METRIC_MOD).reshape(nw, 8, -1, 4).transpose(2, 3, 0, 1)
    new_state = SisoState(
        a_end=a_end,
        b_bound=starts[:, :, 1:].reshape(lead + (4, nw - 1, 8)),
        b_start=starts[:, :, 0].reshape(lead + (4, 8)))
    return from_lanes(extr, m, lead), from_lanes(hard, m, lead), new_state


class TurboResult(NamedTuple):
    decisions: np.ndarray
    iters_used: np.ndarray
    crc_checked: np.ndarray
    crc_ok: np.ndarray


def turbo_decode(ys, y1, y2, k, p0, q, max_iter, stop_on_crc, crc_len,
                 crc_poly):
    ys = np.asarray(ys, dtype=np.int64)
    single = ys.ndim == 1
    ys = np.atleast_2d(ys)
    y1 = np.atleast_2d(np.asarray(y1, dtype=np.int64))
    y2 = np.atleast_2d(np.asarray(y2, dtype=np.int64))
    frames = ys.shape[0]
    kn, f, m, _ = turbo_sizes(k)
    pi = interleaver(kn, p0, q)
    crc_bits = CRC_BITS[crc_len]

    ext = np.zeros((frames, kn), dtype=np.int64)
    hd = np.zeros((frames, kn), dtype=np.int64)
    states = [None, None]
    crc_prev = np.zeros(frames, dtype=bool)
    crc_now = np.zeros(frames, dtype=bool)
    done = np.zeros(frames, dtype=bool)
    decisions = np.zeros((frames, k), dtype=np.int64)
    iters = np.zeros(frames, dtype=np.int64)
    crc_ok = np.zeros(frames, dtype=bool)
    natural = np.arange(kn)

    for h in range(1, 2 * max_iter + 1):
        live = np.flatnonzero(~done)
        dec = (h - 1) % 2
        index = natural if dec == 0 else pi
        par = y1 if dec == 0 else y2
        state = states[dec]
        if state is not None and len(live) < state.a_end.shape[0]:
            state = SisoState(*(v[live] for v in state))
        ext_live = ext[live]
        extr, hard, new_state = siso_half_iteration(
            ys[live][:, index], par[live], ext_live[:, index], m, state,
            h <= 2)
        if states[dec] is None:
            states[dec] = new_state
        else:
            for field, value in zip(states[dec], new_state):
                field[live] = value
        filler = index < f
        extr[:, filler] = EXTR_MAX
        hard[:, filler] = 0
        ext_live[:, index] = extr
        ext[live] = ext_live
        hd_live = np.empty_like(hard)
        hd_live[:, index] = hard
        hd[live] = hd_live

        if crc_bits:
            crc_now[live] = crc_pass(hd_live[:, f:], crc_bits, crc_poly)
        stop = np.zeros(frames, dtype=bool)
        if stop_on_crc and h >= 2:
            stop[live] = crc_prev[live] & crc_now[live]
        if h == 2 * max_iter:
            stop[live] = True
        decisions[stop] = hd[stop, f:]
        iters[stop] = h
        crc_ok[stop] = crc_now[stop]
        done |= stop
        crc_prev[:] = crc_now
        if done.all():
            break

    checked = np.full(frames, crc_bits > 0)
    crc_ok &= checked
    result = TurboResult(decisions, iters, checked, crc_ok)
    if single:
        return TurboResult(decisions[0], int(iters[0]), bool(checked[0]),
                           bool(crc_ok[0]))
    return result
