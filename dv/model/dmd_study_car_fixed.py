#!/usr/bin/env python3
"""Carrier slip figure of the fixed-point carrier estimator on symbol-level bursts."""
import argparse
import math
import sys

import numpy as np

N_DATA = 2487
UW_LEN = 64
PILOT_LEN = 8
PILOT_PERIOD = 120
ESN0_DB = -0.43
FREQ_SPAN = 0.01
AMPLITUDE = 2.0 ** 12
STORE = 512
N_CAP = 32
SLIP_ANGLE = np.pi / 4
SLIP_SHARE = 0.02

CORDIC_A = [round(2 ** 16 * math.atan(2.0 ** -i) / (2 * math.pi)) for i in range(14)]
UW_R = {2: 32768, 3: 21845, 4: 16384}
UW_K = {2: 65536, 3: 32768, 4: 6554}
UW_W = {2: [-1, 1], 3: [-1, 0, 1], 4: [-3, -1, 1, 3]}


def rnd(x, k):
    return (x + (1 << (k - 1))) >> k


def wrap(x, n):
    return ((x + (1 << (n - 1))) % (1 << n)) - (1 << (n - 1))


def cordic(x, y):
    x = np.array(x, dtype=np.int64)
    y = np.array(y, dtype=np.int64)
    neg = x < 0
    x, y = np.where(neg, -x, x), np.where(neg, -y, y)
    a = np.where(neg, 32768, 0).astype(np.int64)
    for i, step in enumerate(CORDIC_A):
        up = y >= 0
        xn = np.where(up, x + (y >> i), x - (y >> i))
        yn = np.where(up, y - (x >> i), y + (x >> i))
        a = np.where(up, a + step, a - step)
        x, y = xn, yn
    return a % (1 << 16)


def normalize(x, y, width=22):
    """Arithmetic shift by the smallest k that brings both parts into width bits."""
    k = np.zeros_like(x)
    lim = 1 << (width - 1)
    while True:
        big = ((x >> k) >= lim) | ((x >> k) < -lim) | ((y >> k) >= lim) | ((y >> k) < -lim)
        if not big.any():
            return x >> k, y >> k
        k = k + big


def alpha(n):
    return (2 ** 17 * (2 * n - 1) + n * (n + 1)) // (2 * n * (n + 1))


def beta(n):
    return (6 * 2 ** 16 + n * (n + 1)) // (2 * n * (n + 1))


def layout(n_data, uw_len, pl, pp):
    kinds, known = [np.zeros(uw_len, int)], [np.arange(uw_len)]
    left = n_data
    while left > 0:
        g = left if pl == 0 else min(left, pp)
        kinds.append(np.ones(g, int))
        known.append(np.full(g, -1))
        left -= g
        if left > 0 and pl > 0:
            kinds.append(np.full(pl, 2))
            known.append(np.arange(pl))
    return np.concatenate(kinds), np.concatenate(known)


def lookahead(pp):
    for ahead in (3, 2, 1):
        if (ahead + 1) * pp <= STORE:
            return ahead
    return 0


def carrier_phase(zi, zq, uw_bits, n_data, uw_len, pl, pp):
    """Derotation phase in turns of 2**-28 at every data symbol, (B, n_data)."""
    a = 1 - 2 * uw_bits[:, 0].astype(np.int64)
    c = 1 - 2 * uw_bits[:, 1].astype(np.int64)

    def point(t0, count, k0=0):
        sl = slice(t0, t0 + count)
        ka, kc = a[k0:k0 + count], c[k0:k0 + count]
        re = np.sum(ka * zi[:, sl] + kc * zq[:, sl], axis=1)
        im = np.sum(ka * zq[:, sl] - kc * zi[:, sl], axis=1)
        return re, im

    u_count = uw_len // 16
    seg = [point(16 * u, 16, 16 * u) for u in range(u_count)]
    s = [cordic(*p) for p in seg]
    d = [np.zeros_like(s[0])]
    for u in range(1, u_count):
        d.append(d[-1] + wrap(s[u] - s[u - 1], 16))
    sd = sum(d)
    nsum = sum(w * dv for w, dv in zip(UW_W[u_count], d))
    th_uw = ((s[0] << 4) + rnd(sd * UW_R[u_count], 12)) % (1 << 20)
    w_uw = rnd(nsum * UW_K[u_count], 8)

    blocks = int(math.ceil(n_data / pp)) - 1 if pl else 0
    ahead = lookahead(pp)
    states = [(th_uw, w_uw, uw_len - 1)]
    if blocks:
        spacing = pp + pl
        r_s = (2 ** 25 + spacing) // (2 * spacing)
        th = (th_uw + rnd(w_uw * (uw_len - pl), 9)) % (1 << 20)
        wb = rnd(w_uw * spacing, 8)
        sums = [point(uw_len + j * pp + (j - 1) * pl, pl) for j in range(1, blocks + 1)]
        m0 = min(max(ahead, 1), blocks)
        if m0 >= 2:
            pr = sum(sums[j][0] * sums[j - 1][0] + sums[j][1] * sums[j - 1][1] for j in range(1, m0))
            pi = sum(sums[j][1] * sums[j - 1][0] - sums[j][0] * sums[j - 1][1] for j in range(1, m0))
            a_p = cordic(*normalize(pr, pi))
            wb = wb + wrap((a_p << 4) - (wb % (1 << 20)), 20)
        for j in range(1, blocks + 1):
            n = min(j + 1, N_CAP)
            pred = (th + wb) % (1 << 20)
            e = wrap((cordic(*sums[j - 1]) << 4) - pred, 20)
            th = (pred + rnd(alpha(n) * e, 15)) % (1 << 20)
            wb = wb + rnd(beta(n) * e, 15)
            centre = 2 * (uw_len + j * pp + (j - 1) * pl) + pl - 1
            states.append((th, rnd(wb * r_s, 16), centre))

    kinds, _ = layout(n_data, uw_len, pl, pp)
    t = np.flatnonzero(kinds == 1)
    group = np.minimum((np.arange(n_data) // pp) if pl else 0, blocks)
    out = np.zeros((zi.shape[0], n_data), dtype=np.int64)
    for g in range(blocks + 1):
        sel = group == g
        th, w, centre = states[min(g + ahead, blocks)]
        ph = ((th[:, None] << 9) + w[:, None] * (2 * t[sel][None, :] - centre)) >> 1
        out[:, sel] = ph % (1 << 28)
    return out


def run(trials, seed, esn0_db, chunk=500):
    rng = np.random.default_rng(seed)
    kinds, known = layout(N_DATA, UW_LEN, PILOT_LEN, PILOT_PERIOD)
    n = len(kinds)
    data = kinds == 1
    slips = touched = 0
    err_sq = 0.0
    for first in range(0, trials, chunk):
        b = min(chunk, trials - first)
        uw_bits = rng.integers(0, 2, (UW_LEN, 2))
        bits = rng.integers(0, 2, (b, n, 2))
        bits[:, known >= 0] = uw_bits[known[known >= 0]]
        sym = ((1 - 2 * bits[..., 0]) + 1j * (1 - 2 * bits[..., 1])) / np.sqrt(2)
        freq = rng.uniform(-FREQ_SPAN, FREQ_SPAN, b)
        phase0 = rng.uniform(0, 2 * np.pi, b)
        truth = phase0[:, None] + 2 * np.pi * freq[:, None] * np.arange(n)[None, :]
        sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
        noise = sigma * (rng.standard_normal((b, n)) + 1j * rng.standard_normal((b, n)))
        z = AMPLITUDE * (sym * np.exp(1j * truth) + noise)
        zi = np.clip(np.rint(z.real), -32768, 32767).astype(np.int64)
        zq = np.clip(np.rint(z.imag), -32768, 32767).astype(np.int64)
        ph = carrier_phase(zi, zq, uw_bits, N_DATA, UW_LEN, PILOT_LEN, PILOT_PERIOD)
        err = np.angle(np.exp(1j * (2 * np.pi * ph / 2 ** 28 - truth[:, data])))
        share = np.mean(np.abs(err) > SLIP_ANGLE, axis=1)
        slips += int(np.sum(share > SLIP_SHARE))
        touched += int(np.sum(share > 0))
        err_sq += float(np.sum(np.mean(err ** 2, axis=1)))
    return slips, touched, math.degrees(math.sqrt(err_sq / trials))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--trials', type=int, default=2000)
    parser.add_argument('--seed', type=int, default=4711)
    parser.add_argument('--esn0', type=float, default=ESN0_DB)
    args = parser.parse_args()
    slips, touched, rms = run(args.trials, args.seed, args.esn0)
    print(f'{args.trials} bursts at Es/N0 {args.esn0} dB: {slips} slipped '
          f'({slips / args.trials:.2e}), {touched} with any symbol beyond 45 degrees, '
          f'rms phase error {rms:.2f} degrees')
    return 0 if slips <= 1e-3 * args.trials else 1


if __name__ == '__main__':
    sys.exit(main())
