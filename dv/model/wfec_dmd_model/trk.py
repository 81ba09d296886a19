from typing import NamedTuple

import numpy as np

FRAC_W = 24
POS_MASK = (1 << 56) - 1
PHASES = 64
D = 6 * 64**3


def interpolator_table():
    """Cubic Lagrange taps C[j][0..3] for the 64 intervals, 14 fraction bits."""
    table = np.zeros((PHASES, 4), dtype=np.int64)
    for j in range(PHASES):
        n = (-j * (j - 64) * (j - 128),
             3 * (j + 64) * (j - 64) * (j - 128),
             -3 * (j + 64) * j * (j - 128),
             (j + 64) * j * (j - 64))
        table[j] = [(2**15 * v + D) // (2 * D) for v in n]
    return table


C = interpolator_table()


class TrackResult(NamedTuple):
    i: np.ndarray
    q: np.ndarray
    err: np.ndarray
    rate: int
    positions: np.ndarray


def rnd(e, s):
    """Loop rounding: e for s = 0, else round half up of e / 2**s."""
    return e if s == 0 else (e + (1 << (s - 1))) >> s


def sat(value, bits):
    """Clamp to the signed range of the given width."""
    high = (1 << (bits - 1)) - 1
    return max(-high - 1, min(high, value))


def interpolate(x, base, j):
    """Interpolant of one rail at base b and interval j from samples b - 1 to b + 2."""
    acc = sum(int(C[j][i]) * int(x[(base - 1 + i) & 0xFFFF_FFFF]) for i in range(4))
    return sat((acc + 2**13) >> 14, 16)


def symbol_count(uw_length, ndata, pl, pp):
    """Symbols of a burst: UW, data and pilot blocks."""
    if pl == 0:
        return uw_length + ndata
    return uw_length + ndata + pl * ((ndata - 1) // pp)


def symbol_kinds(uw_length, ndata, pl, pp):
    """Kind of each burst symbol in order: 0 UW, 1 data, 2 pilot."""
    kinds = [0] * uw_length
    blocks = (ndata - 1) // pp if pl else 0
    for _ in range(blocks):
        kinds += [1] * pp + [2] * pl
    kinds += [1] * (ndata - (pp * blocks if pl else 0))
    return np.array(kinds, dtype=np.int64)


def track(xi, xq, start, frac, kp, ki, count, err=None):
    """Timing-corrected symbols and final rate V from the channel's buffer samples."""
    position = (start << FRAC_W) + (frac << 19)
    position &= POS_MASK
    rate = 0
    prev = (0, 0)
    out_i = np.zeros(count, dtype=np.int64)
    out_q = np.zeros(count, dtype=np.int64)
    out_err = np.zeros(count, dtype=np.int64)
    positions = np.zeros(count, dtype=np.int64)
    flags = None if err is None else np.asarray(err)
    for k in range(count):
        m = (position >> FRAC_W) & 0xFFFF_FFFF
        j = (position >> 18) & 63
        mid = (interpolate(xi, m - 1, j), interpolate(xq, m - 1, j))
        cur = (interpolate(xi, m, j), interpolate(xq, m, j))
        positions[k] = m
        out_i[k], out_q[k] = cur
        if flags is not None:
            out_err[k] = int(flags[[(m + t) & 0xFFFF_FFFF for t in range(-2, 3)]].any())

        e = 0 if k == 0 else mid[0] * (prev[0] - cur[0]) + mid[1] * (prev[1] - cur[1])
        p = sat(rnd(e, kp), 20)
        rate = sat(rate + sat(rnd(e, ki), 16), 16)
        position = (position + 2**25 + p + rate) & POS_MASK
        prev = cur
    return TrackResult(out_i, out_q, out_err, rate, positions)


def hold_after(position):
    """hold_idx after a loop update: sample m - 2 of the next position."""
    return ((position >> FRAC_W) - 2) & 0xFFFF_FFFF


def symbol_reads(m):
    """Word requests (first sample indices) of the symbol whose on-time sample is m."""
    first = (m - 2) & ~3 & 0xFFFF_FFFF
    return [first, (first + 4) & 0xFFFF_FFFF]


def track_burst(xi, xq, result, loop_gain, uw_length, ndata, pl, pp, err=None):
    """Symbols of a burst from an acquisition result and the LOOP_GAIN value."""
    frac = result.frac - 64 if result.frac >= 32 else result.frac
    count = symbol_count(uw_length, ndata, pl, pp)
    return track(xi, xq, result.start, frac, loop_gain & 63, (loop_gain >> 8) & 63, count, err)
