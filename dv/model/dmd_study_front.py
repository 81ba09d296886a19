#!/usr/bin/env python3
"""Front-end study: sine table spurs, CIC and filter group delay, queue depths.

Run: python3 dv/model/dmd_study_front.py
"""

import numpy as np

TABLE_BITS = 10
QUARTER = 1 << (TABLE_BITS - 2)
AMPLITUDE = 32767


def sine_table():
    i = np.arange(QUARTER)
    return np.floor(AMPLITUDE * np.sin(2 * np.pi * (i + 0.5) / (1 << TABLE_BITS)) + 0.5).astype(np.int64)


def nco_cos_sin(phase, table):
    a = (phase >> (32 - TABLE_BITS)) & ((1 << TABLE_BITS) - 1)
    quadrant = a >> (TABLE_BITS - 2)
    i = a & (QUARTER - 1)
    low = table[i]
    high = table[QUARTER - 1 - i]
    odd = (quadrant & 1) == 1
    sin = np.where(odd, high, low)
    cos = np.where(odd, low, high)
    sin = np.where(quadrant >= 2, -sin, sin)
    cos = np.where((quadrant == 1) | (quadrant == 2), -cos, cos)
    return cos, sin


def nco_spur_dbc(freq_word, count=1 << 16):
    table = sine_table()
    phase = (np.arange(count, dtype=np.int64) * freq_word) % (1 << 32)
    cos, sin = nco_cos_sin(phase, table)
    spectrum = np.abs(np.fft.fft((cos - 1j * sin) * np.blackman(count)))
    peak = np.argmax(spectrum)
    guard = 8
    others = np.concatenate([spectrum[:max(peak - guard, 0)], spectrum[peak + guard + 1:]])
    return 20 * np.log10(others.max() / spectrum[peak])


def cic_response(r):
    # registered integrators: I1 <- I1 + x, Ik <- Ik + I(k-1), old values
    h = np.ones(r)
    for _ in range(3):
        h = np.convolve(h, np.ones(r))
    return np.concatenate([np.zeros(3), h])


def total_response(r, coef, n):
    """weight of input sample u (from enable) in filter output n, u from 0"""
    cic = cic_response(r)
    taps = np.concatenate([coef, coef[::-1]])
    length = (2 * n + 2) * r
    weight = np.zeros(length + len(cic))
    for k in range(32):
        j = 2 * n + 1 - k
        if j < 0:
            continue
        m = j * r + r - 1
        for d, value in enumerate(cic):
            if m - d >= 0:
                weight[m - d] += taps[k] * value
    return weight[:length]


def group_delay_check():
    rng = np.random.default_rng(1)
    coef = rng.integers(-2000, 2000, 16).astype(float)
    worst = 0.0
    for r in (4, 5, 7, 8, 13, 64, 255, 256):
        n = 40
        w = total_response(r, coef, n)
        u = np.arange(len(w))
        nz = np.nonzero(w)[0]
        center = (nz[0] + nz[-1]) / 2
        symmetric = np.allclose(w[nz[0]:nz[-1] + 1], w[nz[0]:nz[-1] + 1][::-1])
        expected = 2 * n * r - 15.5 * r - 2
        worst = max(worst, abs(center - expected))
        print(f"R={r:3d} center {center:9.1f} rule {expected:9.1f} symmetric {symmetric}")
        assert symmetric and center == expected, "group delay rule broken"
        del u
    return worst


def arbiter_queues(rates, phases, cycles, gap_prob, rng):
    channels = len(rates)
    queue = [0] * channels
    count = [0] * channels
    pointer = 0
    most = [0] * channels
    total_most = 0
    for _ in range(cycles):
        # grant among requests present at the start of the cycle
        grant = -1
        for k in range(channels):
            c = (pointer + k) % channels
            if queue[c] > 0:
                grant = c
                break
        if grant >= 0:
            queue[grant] -= 1
            pointer = (grant + 1) % channels
        if rng.random() >= gap_prob:
            for c, r in enumerate(rates):
                if count[c] % r == phases[c]:
                    queue[c] += 1
                count[c] += 1
        for c in range(channels):
            most[c] = max(most[c], queue[c])
        total_most = max(total_most, sum(queue))
    return most, total_most


def load_ok(rates):
    return sum(-(-(1 << 24) // r) for r in rates) <= 1 << 24


def random_mix(rng):
    while True:
        count = rng.integers(1, 9)
        rates = list(rng.integers(4, 33, count))
        if load_ok(rates):
            return rates


def queue_study():
    rng = np.random.default_rng(7)
    mixes = [[4, 4, 4, 4], [8] * 8, [4] + [28] * 7, [4, 4, 4] + [20] * 5, [5] * 5, [4, 8, 8, 8, 8, 16, 16, 16],
             [6] * 6, [7] * 7]
    mixes = [m for m in mixes if load_ok(m)]
    mixes += [random_mix(rng) for _ in range(150)]
    worst_channel = 0
    worst_total = 0
    for rates in mixes:
        for trial in range(4):
            if trial == 0:
                phases = [r - 1 for r in rates]
            else:
                phases = [int(rng.integers(0, r)) for r in rates]
            most, total = arbiter_queues(rates, phases, 3000, 0.0 if trial < 2 else 0.3, rng)
            worst_channel = max(worst_channel, max(most))
            worst_total = max(worst_total, total)
    print(f"arbiter: largest queue {worst_channel}, largest total {worst_total} over {len(mixes)} mixes")
    assert worst_total <= 8


def pair_fifo_study():
    """pair completions into a service that starts at most every second cycle"""
    rng = np.random.default_rng(3)
    worst = 0
    for _ in range(300):
        channels = 8
        half = [0] * channels
        fifo = 0
        last = -2
        for cycle in range(4000):
            if fifo > 0 and cycle - last >= 2:
                fifo -= 1
                last = cycle
            c = int(rng.integers(0, channels)) if rng.random() < 0.97 else -1
            if c >= 0:
                half[c] ^= 1
                if half[c] == 0:
                    fifo += 1
            worst = max(worst, fifo)
    print(f"filter pair queue: largest {worst}")


def main():
    table = sine_table()
    print(f"sine table: {len(table)} entries, max {table.max()}, min {table.min()}")
    for word in (0x0123_4567, 0x1000_0000, 0x0555_5555, 0x7FFF_FFFF):
        print(f"  NCO word {word:08x}: largest spur {nco_spur_dbc(word):6.1f} dBc")
    group_delay_check()
    queue_study()
    pair_fifo_study()


if __name__ == "__main__":
    main()
