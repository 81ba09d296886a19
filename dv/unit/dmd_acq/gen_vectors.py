"""Bursts, service order and stops for the acquisition unit testbench.

Samples come from the demodulator model's channel generator and the expected
results from the model's acquisition function.
"""
import argparse
import sys

import numpy as np

from wfec_dmd_model.channel import Burst, Carrier, generate, uw_table
from wfec_dmd_model.float_rx import channelize, stream_origin

UW_LENGTHS = (32, 48, 64)
W_MAX = 8
R = 4
SPS = 4 * R
RESULT_FIELDS = ('found', 'err', 'start', 'frac', 'offset', 'freq', 'phase', 'amp', 'esn0',
                 'gain', 'metric', 'thr_prod')
RESULT_BITS = (1, 1, 32, 6, 16, 16, 16, 16, 16, 16, 32, 32)

STOP_NONE = 0
STOP_WAITING = 1
STOP_RUNNING = 2


def expected_result(yi, yq, err, s0, window, uw_idx, length, table, threshold):
    """The model's acquisition result for the samples y(s0 + t), t = 0 .. 4W + 2L."""
    from wfec_dmd_model import acq

    # the model indexes a channel's samples by buffer index, so the slice is placed at index 0
    result = acq.acquire(yi, yq, 2 * window + 1, window, table[uw_idx, :length], threshold, err)
    if result.found:
        result = result._replace(start=(result.start + s0) & 0xFFFFFFFF)
    return result._asdict()


def stream(rng, window, length, uw_idx, table, esn0_db, rms, edge):
    """Samples y(s0 .. s0 + 4W + 2L) of one burst, 16-bit rails."""
    origin = stream_origin(R)
    pad = 40
    nominal = pad + 2 * window + 4
    if edge:
        offset = window * rng.choice((-1.0, 1.0)) + rng.uniform(-0.2, 0.2)
    else:
        offset = rng.uniform(-window, window) if window else rng.uniform(-0.25, 0.25)
    start = origin + SPS * (nominal / 2 + offset)
    n_samples = int(start + SPS * (length + 2 * window + 48))
    carriers = []
    if esn0_db is not None:
        burst = Burst(start=start, n_data=16, esn0_db=esn0_db, uw_index=uw_idx, uw_len=length,
                      phase=rng.uniform(0, 2 * np.pi), freq=rng.uniform(-0.01, 0.01),
                      ppm=rng.uniform(-100, 100))
        carriers = [Carrier(nco=0, r=R, bursts=[burst])]
    x, _ = generate(carriers, n_samples, rng, table=table)
    y = channelize(x, 0, R)
    s0 = nominal - 2 * window - 1
    y = y[s0:s0 + 4 * window + 2 * length + 1]
    scale = rms / np.sqrt(np.mean(np.abs(y) ** 2) / 2)
    yi = np.clip(np.rint(y.real * scale), -32768, 32767).astype(np.int64)
    yq = np.clip(np.rint(y.imag * scale), -32768, 32767).astype(np.int64)
    return yi, yq


def table_words(table):
    """UW table registers, 16 words of 16 symbols, {b1, b0} per symbol."""
    words = []
    for slot in range(table.shape[0]):
        for k in range(4):
            value = 0
            for i in range(16):
                b0, b1 = table[slot, 16 * k + i]
                value |= (int(b0) | int(b1) << 1) << (2 * i)
            words.append(value)
    return words


def hexval(value, bits):
    return format(int(value) & ((1 << bits) - 1), 'x')


def make_round(rng, index, out):
    """One round: up to four channels wait together with their own deadlines."""
    table = rng.integers(0, 2, (4, 64, 2))
    if index % 7 == 3:
        threshold = int(rng.choice((0, 0xFFFF, 1024)))
    else:
        threshold = 0x0800 + int(rng.integers(0, 0x400))
    ready_mode = 0 if index % 3 == 0 else 1
    if index == 0:
        count = 1
    else:
        count = int(rng.integers(1, 5))
    channels = rng.permutation(8)[:count]
    base_deadline = int(rng.integers(0, 1 << 32))
    lines = [f'R {count} {threshold:x} {ready_mode}',
             'U ' + ' '.join(format(w, '08x') for w in table_words(table))]
    for n, ch in enumerate(channels):
        if index == 0:
            window, length, uw_idx, esn0_db, edge = W_MAX, 64, 0, 3.0, False
        else:
            window = int(rng.choice((0, W_MAX, int(rng.integers(0, W_MAX + 1)))))
            length = int(rng.choice(UW_LENGTHS))
            uw_idx = int(rng.integers(0, 4))
            esn0_db = rng.choice((None, -1.0, 3.0, 10.0, 20.0))
            edge = bool(rng.integers(0, 2))
        rms = float(rng.choice((2048.0, 2048.0, 300.0, 9000.0)))
        yi, yq = stream(rng, window, length, uw_idx, table, esn0_db, rms, edge)
        err = np.zeros(len(yi), dtype=bool)
        if rng.integers(0, 6) == 0:
            err[int(rng.integers(0, len(yi)))] = True
        nominal = int(rng.integers(0, 1 << 32))
        if rng.integers(0, 4) == 0:
            nominal = (int(rng.integers(-200, 200))) & 0xFFFFFFFF
        s0 = (nominal - 2 * window - 1) & 0xFFFFFFFF
        deadline = (base_deadline + int(rng.choice((0, 0, 1, -1, 500, 1 << 30,
                                                    int(rng.integers(-5000, 5000)))))) \
            & 0xFFFFFFFF
        req_cycle = 0 if n == 0 else int(rng.choice((0, 1, 2, int(rng.integers(0, 400)))))
        stop_mode = int(rng.choice((STOP_NONE,) * 6 + (STOP_WAITING, STOP_RUNNING)))
        if index == 0:
            stop_mode = STOP_NONE
        stop_delay = int(rng.integers(0, 4)) if stop_mode == STOP_WAITING else \
            int(rng.integers(0, 340))
        err_pos = int(np.flatnonzero(err)[0]) if err.any() else -1
        lines.append(f'B {ch} {window} {uw_idx} {length} {nominal:x} {deadline:x} {req_cycle} '
                     f'{stop_mode} {stop_delay} {len(yi)} {err_pos}')
        lines.append('S ' + ' '.join(format((int(i) & 0xFFFF) << 16 | (int(q) & 0xFFFF), '08x')
                                     for i, q in zip(yi, yq)))
        result = expected_result(yi, yq, err, s0, window, uw_idx, length, table, threshold)
        lines.append('E ' + ' '.join(hexval(result[f], b)
                                     for f, b in zip(RESULT_FIELDS, RESULT_BITS)))
    out.write('\n'.join(lines) + '\n')


def exact_quotient(yi, yq, bits):
    """The fractional timing quotient (32a + d) / 2d divides exactly and is 1 to 15."""
    from wfec_dmd_model import acq

    tr, ti = acq.candidate_sums(yi, yq, 0, 0, 1 - 2 * bits[:, 0], 1 - 2 * bits[:, 1])
    early, centre, late = (int(v) for v in (tr * tr + ti * ti).sum(axis=1))
    d = 2 * centre - early - late
    n = 32 * abs(late - early) + d
    return d > 0 and 2 * d <= n < 32 * d and n % (2 * d) == 0


def horner_half(yi, yq, bits, freq):
    """A real part of the phase recursion, before its rounding, is exactly half an LSB."""
    from wfec_dmd_model import acq

    tr, ti = acq.candidate_sums(yi, yq, 0, 0, 1 - 2 * bits[:, 0], 1 - 2 * bits[:, 1])
    cr, ci = acq.rotation(acq.ROTATE_X, -(freq << 4) % 2**20)
    xr, xi = int(tr[1, -1]), int(ti[1, -1])
    for g in range(tr.shape[1] - 2, -1, -1):
        if (xr * cr - xi * ci) % (1 << 14) == 1 << 13:
            return True
        xr, xi = (int(tr[1, g]) + acq.rnd(xr * cr - xi * ci, 14),
                  int(ti[1, g]) + acq.rnd(xr * ci + xi * cr, 14))
    return False


def directed_round(rng, out, length, amplitude, wanted):
    """One burst with W = 0, on-time symbols of one complex level per 16 and random samples
    between them, drawn until the model's estimate meets wanted(yi, yq, bits, result)."""
    from wfec_dmd_model import acq

    table = rng.integers(0, 2, (4, 64, 2))
    bits = table[0, :length]
    symbols = (1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])
    threshold = 0x800
    while True:
        level = rng.integers(-amplitude, amplitude + 1, (2, length // 16))
        y = np.zeros(2 * length + 1, dtype=complex)
        y[1::2] = np.repeat(level[0] + 1j * level[1], 16) * symbols
        y[0::2] = rng.integers(-amplitude, amplitude + 1, length + 1) + \
            1j * rng.integers(-amplitude, amplitude + 1, length + 1)
        yi, yq = y.real.astype(np.int64), y.imag.astype(np.int64)
        result = acq.acquire(yi, yq, 1, 0, bits, threshold)
        if result.found and wanted(yi, yq, bits, result):
            break
    nominal = 0x1000
    err = np.zeros(len(yi), dtype=bool)
    expected = expected_result(yi, yq, err, nominal - 1, 0, 0, length, table, threshold)
    lines = [f'R 1 {threshold:x} 1',
             'U ' + ' '.join(format(w, '08x') for w in table_words(table)),
             f'B 0 0 0 {length} {nominal:x} 0 0 {STOP_NONE} 0 {len(yi)} -1',
             'S ' + ' '.join(format((int(i) & 0xFFFF) << 16 | (int(q) & 0xFFFF), '08x')
                             for i, q in zip(yi, yq)),
             'E ' + ' '.join(hexval(expected[f], b) for f, b in zip(RESULT_FIELDS, RESULT_BITS))]
    out.write('\n'.join(lines) + '\n')


# exact ties of the divider and of a rounding, which random bursts almost never reach
DIRECTED = [
    (32, 40, lambda yi, yq, bits, result: exact_quotient(yi, yq, bits)),
    (64, 200, lambda yi, yq, bits, result: horner_half(yi, yq, bits, result.freq)),
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--rounds', type=int, default=60)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    with open(args.out, 'w') as out:
        out.write(f'{args.rounds + len(DIRECTED)}\n')
        for index in range(args.rounds):
            make_round(rng, index, out)
        directed = np.random.default_rng(args.seed + 1000)
        for length, amplitude, wanted in DIRECTED:
            directed_round(directed, out, length, amplitude, wanted)
    return 0


if __name__ == '__main__':
    sys.exit(main())
