import math

import numpy as np

WINDOW = 32
KN_MAX = 6144


def native_size(k):
    kn = max(16, -(-k // 16) * 16)
    while kn % 7 == 0:
        kn += 16
    return kn


def turbo_sizes(k):
    kn = native_size(k)
    f = kn - k
    return kn, f, kn // 4, 3 * kn - f


def conv_ncb(k, rate3):
    return (3 if rate3 else 2) * k


def num_windows(m):
    return -(-m // WINDOW)


def arp_check(kn, p0, q):
    if p0 % 2 == 0 or p0 >= kn:
        return 10
    if math.gcd(p0, kn) != 1:
        return 11
    if any(v >= kn for v in q):
        return 12
    if len({(p0 * i + q[i]) % 4 for i in range(4)}) != 4:
        return 13
    return 0


def interleaver(kn, p0, q):
    j = np.arange(kn, dtype=np.int64)
    return (p0 * j + np.asarray(q, dtype=np.int64)[j % 4]) % kn


def pick_arp(kn, rng):
    while True:
        p0 = int(rng.integers(0, kn // 2)) * 2 + 1
        if math.gcd(p0, kn) == 1:
            break
    residues = rng.permutation(4)
    q = []
    for i in range(4):
        base = int(rng.integers(0, kn // 4)) * 4
        q.append(base + (int(residues[i]) - p0 * i) % 4)
    return p0, q
