import math
from typing import NamedTuple

import numpy as np

from .trk import symbol_kinds

CORDIC_STEPS = 14
A = [round(2**16 * math.atan(2.0**-i) / (2 * math.pi)) for i in range(CORDIC_STEPS)]
R_MEAN = {2: 32768, 3: 21845, 4: 16384}
K_SLOPE = {2: 65536, 3: 32768, 4: 6554}
WEIGHTS = {2: (-1, 1), 3: (-1, 0, 1), 4: (-3, -1, 1, 3)}
STORE = 512
COS = [round(2**14 * math.cos(2 * math.pi * k / 1024)) for k in range(1024)]
SIN = [round(2**14 * math.sin(2 * math.pi * k / 1024)) for k in range(1024)]


class Layout(NamedTuple):
    uw_length: int
    ndata: int
    pl: int
    pp: int
    blocks: int
    spacing: int
    lookahead: int


class CarrierResult(NamedTuple):
    i: np.ndarray
    q: np.ndarray
    err: np.ndarray
    states: list


def rnd(x, k):
    """Round half up of x / 2**k."""
    return (x + (1 << (k - 1))) >> k if k > 0 else x


def wrap(x, n):
    """Map x into [-2**(n-1), 2**(n-1))."""
    return ((x + (1 << (n - 1))) % (1 << n)) - (1 << (n - 1))


def sat16(x):
    """Clamp to [-32768, 32767]."""
    return max(-32768, min(32767, x))


def cordic(x, y):
    """Angle of (x, y) in 2**-16 turn, 0 to 65535, by the carrier unit's CORDIC."""
    a = 0
    if x < 0:
        x, y, a = -x, -y, 32768
    for i in range(CORDIC_STEPS):
        if y >= 0:
            x, y, a = x + (y >> i), y - (x >> i), a + A[i]
        else:
            x, y, a = x - (y >> i), y + (x >> i), a - A[i]
    return a % 2**16


def layout(uw_length, ndata, pl, pp):
    """Pilot blocks J, spacing S and look-ahead L of a burst."""
    blocks = -(-ndata // pp) - 1 if pl >= 1 else 0
    spacing = pp + pl
    if pl == 0:
        lookahead = 0
    elif 4 * pp <= STORE:
        lookahead = 3
    elif 3 * pp <= STORE:
        lookahead = 2
    elif 2 * pp <= STORE:
        lookahead = 1
    else:
        lookahead = 0
    return Layout(uw_length, ndata, pl, pp, blocks, spacing, lookahead)


def block_start(lay, j):
    """Symbol position p(j) of the first symbol of pilot block j."""
    return lay.uw_length + j * lay.pp + (j - 1) * lay.pl


def correlate(zi, zq, bits):
    """Exact phase-point sum (real, imaginary) of received symbols against known bits."""
    a = 1 - 2 * np.asarray(bits)[:, 0]
    c = 1 - 2 * np.asarray(bits)[:, 1]
    zi = np.asarray(zi, dtype=np.int64)
    zq = np.asarray(zq, dtype=np.int64)
    return int((a * zi + c * zq).sum()), int((a * zq - c * zi).sum())


def uw_estimate(zi, zq, uw_bits):
    """UW line: phase th_uw (2**-20 turn) at C(0) and frequency w_uw (2**-28 turn per symbol)."""
    count = len(uw_bits) // 16
    angles = [cordic(*correlate(zi[16 * u:16 * u + 16], zq[16 * u:16 * u + 16],
                                uw_bits[16 * u:16 * u + 16]))
              for u in range(count)]
    d = [0]
    for u in range(1, count):
        d.append(d[-1] + wrap(angles[u] - angles[u - 1], 16))
    total = sum(d)
    slope = sum(w * v for w, v in zip(WEIGHTS[count], d))
    th_uw = ((angles[0] << 4) + rnd(total * R_MEAN[count], 12)) % 2**20
    w_uw = rnd(slope * K_SLOPE[count], 8)
    return th_uw, w_uw


def fit_gains(n):
    """Fit gains AL(n) and BE(n) of the pilot line."""
    alpha = (2**17 * (2 * n - 1) + n * (n + 1)) // (2 * n * (n + 1))
    beta = (6 * 2**16 + n * (n + 1)) // (2 * n * (n + 1))
    return alpha, beta


def carrier_states(zi, zq, uw_bits, lay):
    """Fit states (th, w, doubled centre) 0 to J of a burst from all its symbols."""
    th_uw, w_uw = uw_estimate(zi[:lay.uw_length], zq[:lay.uw_length],
                              uw_bits[:lay.uw_length])
    states = [(th_uw, w_uw, lay.uw_length - 1)]
    if lay.blocks == 0:
        return states

    pilot_bits = uw_bits[:lay.pl]
    sums = [None]
    for j in range(1, lay.blocks + 1):
        p = block_start(lay, j)
        sums.append(correlate(zi[p:p + lay.pl], zq[p:p + lay.pl], pilot_bits))

    th = (th_uw + rnd(w_uw * (lay.uw_length - lay.pl), 9)) % 2**20
    wb = wrap(rnd(w_uw * lay.spacing, 8), 32)

    # frequency from consecutive look-ahead blocks
    first = min(max(lay.lookahead, 1), lay.blocks)
    if first >= 2:
        pr = pi = 0
        for j in range(2, first + 1):
            (br, bi), (cr, ci) = sums[j], sums[j - 1]
            pr += br * cr + bi * ci
            pi += bi * cr - br * ci
        shift = 0
        while not (-2**21 <= pr >> shift < 2**21 and -2**21 <= pi >> shift < 2**21):
            shift += 1
        angle = cordic(pr >> shift, pi >> shift)
        wb = wrap(wb + wrap((angle << 4) - (wb % 2**20), 20), 32)

    reciprocal = (2**25 + lay.spacing) // (2 * lay.spacing)
    for j in range(1, lay.blocks + 1):
        n = min(j + 1, 32)
        alpha, beta = fit_gains(n)
        predicted = (th + wb) % 2**20
        error = wrap((cordic(*sums[j]) << 4) - predicted, 20)
        th = (predicted + rnd(alpha * error, 15)) % 2**20
        wb = wrap(wb + rnd(beta * error, 15), 32)
        p = block_start(lay, j)
        states.append((th, rnd(wb * reciprocal, 16), 2 * p + lay.pl - 1))
    return states


def derotate_one(zi, zq, t, state):
    """One derotated data symbol at position t with state (th, w, C)."""
    th, w, centre = state
    ph = (((th << 9) + w * (2 * t - centre)) >> 1) % 2**28
    k = rnd(ph, 18) % 1024
    co, si = COS[k], SIN[k]
    return sat16(rnd(zi * co + zq * si, 14)), sat16(rnd(zq * co - zi * si, 14))


def carrier(zi, zq, uw_bits, ndata, pl, pp, err=None):
    """Derotated data symbols (i, q, err) of a burst from its timing-corrected symbols."""
    uw_bits = np.asarray(uw_bits, dtype=np.int64)
    uw_length = len(uw_bits)
    lay = layout(uw_length, ndata, pl, pp)
    kinds = symbol_kinds(uw_length, ndata, pl, pp)
    zi = [int(v) for v in zi]
    zq = [int(v) for v in zq]
    flags = np.zeros(len(kinds), dtype=np.int64) if err is None else np.asarray(err)
    states = carrier_states(zi, zq, uw_bits, lay)

    # known-symbol errors taint every state built from them
    first = min(max(lay.lookahead, 1), lay.blocks)
    uw_bad = bool(flags[:uw_length].any())
    block_bad = [False] + [bool(flags[block_start(lay, j):block_start(lay, j) + pl].any())
                           for j in range(1, lay.blocks + 1)]

    out_i, out_q, out_err = [], [], []
    group = 0
    for t, kind in enumerate(kinds):
        if kind == 2 and (t == 0 or kinds[t - 1] != 2):
            group += 1
        if kind != 1:
            continue
        m = min(group + lay.lookahead, lay.blocks)
        i, q = derotate_one(zi[t], zq[t], t, states[m])
        bad = flags[t] or uw_bad or (m >= 1 and any(block_bad[1:max(m, first) + 1]))
        out_i.append(i)
        out_q.append(q)
        out_err.append(int(bool(bad)))
    return CarrierResult(np.array(out_i, dtype=np.int64), np.array(out_q, dtype=np.int64),
                         np.array(out_err, dtype=np.int64), states)
