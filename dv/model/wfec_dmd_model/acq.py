import math
from typing import NamedTuple

import numpy as np

CORDIC_STEPS = 16
Z_W = 20
ATAN = [round(math.atan(2.0**-i) * 2**20 / (2 * math.pi)) for i in range(CORDIC_STEPS)]
ROTATE_X = 9949
AMPC = {32: 56281, 48: 37521, 64: 28141}
RL = {32: 131072, 48: 87381, 64: 65536}
GAIN_SCALE = 46341
RCP = [(2**25 + (2 * i + 513)) // (2 * (2 * i + 513)) for i in range(256)]


class AcqResult(NamedTuple):
    found: int = 0
    err: int = 0
    start: int = 0
    frac: int = 0
    offset: int = 0
    freq: int = 0
    phase: int = 0
    amp: int = 0
    esn0: int = 0
    gain: int = 0
    metric: int = 0
    thr_prod: int = 0


def rnd(x, k):
    """Round half up of x / 2**k on integers."""
    return (x + (1 << (k - 1))) >> k if k > 0 else x


def nbits(v):
    """Bits of the binary form of v >= 0, zero for zero."""
    return int(v).bit_length()


def wrap(value, bits):
    """Two's complement wrap to the given width."""
    half = 1 << (bits - 1)
    return ((value + half) % (1 << bits)) - half


def vectoring(vx, vy):
    """CORDIC vectoring of (vx, vy): angle in 2**-16 turn (signed), final x and block shift."""
    h = max(0, nbits(max(abs(vx), abs(vy))) - 16)
    x, y = vx >> h, vy >> h
    z = 0
    if x < 0:
        x, y, z = -x, -y, 1 << 19
    for i in range(CORDIC_STEPS):
        dx, dy = y >> i, x >> i
        if y >= 0:
            x, y, z = x + dx, y - dy, z + ATAN[i]
        else:
            x, y, z = x - dx, y + dy, z - ATAN[i]
        z = wrap(z, Z_W)
    return wrap(rnd(z, 4), 16), x, h


def rotation(vx, za):
    """CORDIC rotation of (vx, 0) by the 20-bit angle za: final (x, y)."""
    z = wrap(za, Z_W)
    x, y = vx, 0
    if z >= 1 << 18 or z < -(1 << 18):
        x, z = -vx, wrap(z - (1 << 19), Z_W)
    for i in range(CORDIC_STEPS):
        dx, dy = y >> i, x >> i
        if z >= 0:
            x, y, z = x - dx, y + dy, z - ATAN[i]
        else:
            x, y, z = x + dx, y - dy, z + ATAN[i]
        z = wrap(z, Z_W)
    return x, y


def candidate_sums(yi, yq, s0, w, ur, uq):
    """Rounded segment sums Tr, Ti, shape (4W + 3, G), of every candidate."""
    length = len(ur)
    count = 4 * w + 3
    k = np.arange(count)[:, None]
    m = np.arange(length)[None, :]
    index = (s0 + k + 2 * m) & 0xFFFF_FFFF
    si = yi[index]
    sq = yq[index]
    sr = si * ur + sq * uq
    sm = sq * ur - si * uq
    groups = length // 16
    sr = sr.reshape(count, groups, 16).sum(axis=-1)
    sm = sm.reshape(count, groups, 16).sum(axis=-1)
    return (sr + 32) >> 6, (sm + 32) >> 6


def acquire(yi, yq, nominal, w, uw_bits, threshold, err=None):
    """Acquisition result of one burst from the channel's buffer samples (indexed by sample index)."""
    yi = np.asarray(yi, dtype=np.int64)
    yq = np.asarray(yq, dtype=np.int64)
    bits = np.asarray(uw_bits, dtype=np.int64)
    ur, uq = 1 - 2 * bits[:, 0], 1 - 2 * bits[:, 1]
    length = len(ur)
    groups = length // 16
    s0 = nominal - 2 * w - 1
    used = (s0 + np.arange(4 * w + 2 * length + 1)) & 0xFFFF_FFFF
    error = int(bool(err is not None and np.asarray(err)[used].any()))

    tr, ti = candidate_sums(yi, yq, s0, w, ur, uq)
    metric = (tr * tr + ti * ti).sum(axis=1)
    p = (yi * yi + yq * yq) >> 8
    count = 4 * w + 3
    index = (s0 + np.arange(count)[:, None] + 2 * np.arange(length)[None, :]) \
        & 0xFFFF_FFFF
    power = p[index].sum(axis=1)
    thr = np.minimum((int(threshold) * power) >> 12, 2**32 - 1)

    # window candidates only
    window = np.arange(1, 4 * w + 2)
    detected = window[metric[window] >= thr[window]]
    if len(detected) == 0:
        best = window[np.argmax(metric[window])]
        return AcqResult(err=error, metric=int(metric[best]),
                         thr_prod=int(thr[best]))
    kw = int(detected[np.argmax(metric[detected])])

    # fractional timing
    mm, mp, mc = int(metric[kw - 1]), int(metric[kw + 1]), int(metric[kw])
    d = 2 * mc - mm - mp
    a = abs(mp - mm)
    q = 0 if d <= 0 else min(16, (32 * a + d) // (2 * d))
    frac = q if mp >= mm else -q

    # frequency
    t_r = [int(v) for v in tr[kw]]
    t_i = [int(v) for v in ti[kw]]
    fr = sum(t_r[g] * t_r[g - 1] + t_i[g] * t_i[g - 1] for g in range(1, groups))
    fi = sum(t_i[g] * t_r[g - 1] - t_r[g] * t_i[g - 1] for g in range(1, groups))
    theta, _, _ = vectoring(fr, fi)

    # phase and amplitude
    cr, ci = rotation(ROTATE_X, -(theta << 4) % 2**20)
    xr, xi = t_r[-1], t_i[-1]
    for g in range(groups - 2, -1, -1):
        xr, xi = (t_r[g] + rnd(xr * cr - xi * ci, 14),
                  t_i[g] + rnd(xr * ci + xi * cr, 14))
    psi, xm, h = vectoring(xr, xi)
    phase = wrap(psi + (((groups - 1) * theta + 1) >> 1), 16)
    amp = min(65535, rnd((xm * AMPC[length]) << h, 16))

    # noise, es/n0 and gain
    pw = (int(power[kw]) * RL[length]) >> 22
    a2 = (amp * amp) >> 8
    noise = max(pw - a2, pw >> 10, 1)
    e = nbits(noise) - 1
    reciprocal = RCP[((noise << 8) >> e) - 256]
    esn0 = min(65535, rnd(a2 * reciprocal, 7 + e))
    gain = min(65535, rnd(amp * reciprocal * GAIN_SCALE, 19 + e))

    return AcqResult(found=1, err=error, start=(s0 + kw) & 0xFFFF_FFFF,
                     frac=frac, offset=32 * (kw - 2 * w - 1) + frac,
                     freq=theta, phase=phase, amp=amp, esn0=esn0, gain=gain,
                     metric=int(metric[kw]), thr_prod=int(thr[kw]))


def words_read(nominal, w, length):
    """First sample indices of the buffer words that acquisition reads, in order."""
    s0 = nominal - 2 * w - 1
    first = 4 * (s0 // 4)
    last = 4 * ((s0 + 4 * w + 2 * length) // 4)
    return [i & 0xFFFF_FFFF for i in range(first, last + 1, 4)]


def earliest(deadlines):
    """Channel taken next from {channel: deadline}, earliest by signed 32-bit difference."""
    best = None
    for channel in sorted(deadlines):
        if best is None:
            best = channel
            continue
        difference = (deadlines[channel] - deadlines[best]) & 0xFFFF_FFFF
        if difference >> 31:
            best = channel
    return best
