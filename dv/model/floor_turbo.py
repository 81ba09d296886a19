#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from accuracy_turbo import FILLER_LLR, float_turbo_decode
from wfec_model.channel import LLR_SCALE, awgn_llr, quantize
from wfec_model.crc import CRC_BITS, crc_append
from wfec_model.encode import rate_match, turbo_circular_buffer
from wfec_model.params import turbo_sizes
from wfec_model.ratematch import dematch, llr_from_bytes, turbo_split
from wfec_model.turbo import turbo_decode

K = 256
E = 600
P0 = 253
Q = (15, 139, 27, 151)
CRC_POLYS = {0: 0, 1: 0x1021, 2: 0x864CFB}


# independent description of the code, written from the specification

def native(k):
    kn = 16 * max(1, (k + 15) // 16)
    while kn % 7 == 0:
        kn += 16
    return kn


def arp(kn, p0, q):
    return [(p0 * j + q[j % 4]) % kn for j in range(kn)]


def step(state, u):
    r1, r2, r3 = state >> 2 & 1, state >> 1 & 1, state & 1
    a = u ^ r2 ^ r3
    return 4 * a + 2 * r1 + r2, a ^ r1 ^ r3


def run(u, start):
    state, parity = start, []
    for bit in u:
        state, p = step(state, bit)
        parity.append(p)
    return state, parity


def circulation_encode(u):
    # the circulation state is the one start that the block leads back to
    found = [s for s in range(8) if run(u, s)[0] == s]
    assert len(found) == 1
    return run(u, found[0])[1]


def circular_buffer(bits, k, p0, q):
    kn = native(k)
    f = kn - k
    u = [0] * f + [int(b) for b in bits]
    pi = arp(kn, p0, q)
    p1 = circulation_encode(u)
    p2 = circulation_encode([u[pi[j]] for j in range(kn)])
    cb = u[f:]
    for j in range(kn):
        cb += [p1[j], p2[j]]
    return cb


def transmitted(bits, k, p0, q, rv_start, e):
    cb = circular_buffer(bits, k, p0, q)
    return [cb[(rv_start + i) % len(cb)] for i in range(e)]


# circular log-MAP turbo decoder without segments or windows

def _trellis():
    nxt = np.zeros((8, 2), dtype=int)
    par = np.zeros((8, 2), dtype=int)
    for s in range(8):
        for u in range(2):
            nxt[s, u], par[s, u] = step(s, u)
    return nxt, par


NEXT, PARITY = _trellis()


def circular_siso(ls, lp, la, laps=3):
    frames, kn = ls.shape
    sign_u = np.array([1.0, -1.0])
    lsa = ls + la
    gamma = np.empty((frames, kn, 8, 2))
    for u in range(2):
        gamma[:, :, :, u] = 0.5 * sign_u[u] * lsa[:, :, None] + \
            0.5 * (1 - 2 * PARITY[None, None, :, u]) * lp[:, :, None]

    # the start vector of each lap is the end vector of the lap before
    alpha = np.zeros((frames, kn + 1, 8))
    start = np.zeros((frames, 8))
    for _ in range(laps):
        alpha[:, 0] = start
        for t in range(kn):
            cand = np.full((frames, 8), -np.inf)
            for s in range(8):
                for u in range(2):
                    n = NEXT[s, u]
                    cand[:, n] = np.logaddexp(
                        cand[:, n], alpha[:, t, s] + gamma[:, t, s, u])
            alpha[:, t + 1] = cand - cand.max(axis=1, keepdims=True)
        start = alpha[:, kn]
    beta = np.zeros((frames, kn + 1, 8))
    end = np.zeros((frames, 8))
    for _ in range(laps):
        beta[:, kn] = end
        for t in range(kn - 1, -1, -1):
            cand = np.full((frames, 8), -np.inf)
            for s in range(8):
                for u in range(2):
                    cand[:, s] = np.logaddexp(
                        cand[:, s],
                        beta[:, t + 1, NEXT[s, u]] + gamma[:, t, s, u])
            beta[:, t] = cand - cand.max(axis=1, keepdims=True)
        end = beta[:, 0]
    app = np.full((frames, kn, 2), -np.inf)
    for s in range(8):
        for u in range(2):
            app[:, :, u] = np.logaddexp(
                app[:, :, u],
                alpha[:, :-1, s] + gamma[:, :, s, u]
                + beta[:, 1:, NEXT[s, u]])
    lapp = app[:, :, 0] - app[:, :, 1]
    return lapp - lsa, lapp


def circular_turbo_decode(ys, y1, y2, k, p0, q, iterations):
    kn = native(k)
    f = kn - k
    pi = np.array(arp(kn, p0, q))
    ext = np.zeros_like(ys)
    lapp = np.zeros_like(ys)
    for _ in range(iterations):
        le, _ = circular_siso(ys, y1, ext)
        ext = le
        le2, app2 = circular_siso(ys[:, pi], y2, ext[:, pi])
        ext = np.empty_like(le2)
        ext[:, pi] = le2
        lapp[:, pi] = app2
    return (lapp[:, f:] < 0).astype(int)


# low-weight codewords of the rate-matched code

def generator_rows(k, p0, q, rv_start, e):
    """Rate-matched words of the unit inputs, from the model's encoder."""
    cb = turbo_circular_buffer(np.eye(k, dtype=np.int64), k, p0, list(q))
    return rate_match(cb, rv_start, e).astype(np.uint8)


def unprotected_bits(k, p0, q, rv_start, e):
    """Bits whose parity 1 and parity 2 are both outside the E positions."""
    kn = native(k)
    f = kn - k
    ncb = 3 * kn - f
    positions = {(rv_start + i) % ncb for i in range(e)}
    pi = arp(kn, p0, q)
    step_of = {pi[j]: j for j in range(kn)}
    return [b for b in range(k)
            if kn - f + 2 * (b + f) not in positions
            and kn - f + 2 * step_of[b + f] + 1 not in positions]


def light_words(rows, limit):
    """Inputs of weight 1 and 2 whose rate-matched words weigh at most limit."""
    found = [(int(w), (a,)) for a, w in enumerate(rows.sum(axis=1))
             if w <= limit]
    for a in range(len(rows) - 1):
        weights = (rows[a] ^ rows[a + 1:]).sum(axis=1)
        found += [(int(weights[i]), (a, a + 1 + i))
                  for i in np.flatnonzero(weights <= limit)]
    return sorted(found)


# genie-aided exact decisions on a small set of bits, the others known

def genie_decisions(rows, sent_word, llr, support, only=None):
    """Bitwise MAP and ML flips on support, every other information bit given.

    llr are true channel LLRs of the E transmitted bits (positive for 0).
    Positions that only one row of support touches add to a metric, and the
    positions that several rows share form the trellis state.
    """
    z = llr * (1 - 2 * sent_word.astype(float))
    sub = rows[list(support)].astype(bool)
    shared = sub.sum(axis=0) > 1
    private = [-float(z[row & ~shared].sum()) for row in sub]
    keys = [np.packbits(row & shared).tobytes() for row in sub]
    cost = -z * shared

    def xor(a, b):
        return bytes(x ^ y for x, y in zip(a, b))

    def shared_metric(key):
        flips = np.unpackbits(np.frombuffer(key, dtype=np.uint8))[:len(z)]
        return float(cost[flips == 1].sum())

    def sweep(forced, combine):
        states = {bytes(len(keys[0])): (0.0, ())}
        for i, key in enumerate(keys):
            nxt = {}
            for state, (value, flips) in states.items():
                for w in (0, 1):
                    if forced.get(i, w) != w:
                        continue
                    to = xor(state, key) if w else state
                    cand = (value + private[i], flips + (i,)) if w else (
                        value, flips)
                    if to not in nxt:
                        nxt[to] = cand
                    elif combine is max:
                        nxt[to] = max(nxt[to], cand)
                    else:
                        nxt[to] = (np.logaddexp(nxt[to][0], cand[0]), ())
            states = nxt
        ends = [(value + shared_metric(state), flips)
                for state, (value, flips) in states.items()]
        if combine is max:
            return max(ends)
        return np.logaddexp.reduce([v for v, _ in ends])

    llrs = {}
    for i, bit in enumerate(support):
        if only is not None and bit not in only:
            continue
        llrs[bit] = sweep({i: 0}, np.logaddexp) - sweep({i: 1}, np.logaddexp)
    _, flips = sweep({}, max)
    return ([b for b, v in llrs.items() if v < 0],
            [support[i] for i in flips], llrs)


def frame(seed, index, crc_len, ebn0_db, p0=P0, q=Q, e=E):
    """Bits, sent word and LLRs as gen_scenario.py draws them for one job."""
    rng = np.random.default_rng([seed, index])
    length = CRC_BITS[crc_len]
    bits = rng.integers(0, 2, K - length)
    if length:
        bits = crc_append(bits, length, CRC_POLYS[crc_len])
    word = rate_match(turbo_circular_buffer(bits, K, p0, list(q)), 0, e)[0]
    llr = awgn_llr(word, ebn0_db, K / e, rng)
    return bits, word, llr, quantize(llr)


def model_decode(quantized, iterations, crc_len, p0=P0, q=Q):
    kn, f, _, ncb = turbo_sizes(K)
    quantized = np.atleast_2d(quantized)
    buffer = np.array([dematch(llr_from_bytes(
        (row & 0xFF).astype(np.uint8).tobytes()), 0, ncb)
        for row in quantized])
    ys, y1, y2 = turbo_split(buffer, kn, f)
    return turbo_decode(ys, y1, y2, K, p0, list(q), iterations, 0, crc_len,
                        CRC_POLYS[crc_len]).decisions


def split_float(llr):
    kn, f, _, ncb = turbo_sizes(K)
    llr = np.atleast_2d(llr)
    buffer = np.zeros((llr.shape[0], ncb))
    buffer[:, :llr.shape[1]] = llr
    ys, y1, y2 = turbo_split(buffer, kn, f)
    ys[:, :f] = FILLER_LLR
    return ys, y1, y2


def sweep(points, seeds, index, crc_len, genie_limit, p0=P0, q=Q, e=E):
    rows = generator_rows(K, p0, q, 0, e)
    weak = unprotected_bits(K, p0, q, 0, e)
    print(f'K {K}, E {e}, rv_start 0, P0 {p0}, Q {list(q)}: '
          f'{len(weak)} bits without parity in either constituent')
    for ebn0 in points:
        frames = [frame(s, index, crc_len, ebn0, p0, q, e)
                  for s in range(seeds)]
        bits = np.array([fr[0] for fr in frames])
        words = np.array([fr[1] for fr in frames])
        llr = np.array([fr[2] for fr in frames])
        quantized = np.array([fr[3] for fr in frames])
        line = [f'{ebn0:4.1f} dB, {seeds} frames (job {index}, crc_len '
                f'{crc_len}):']
        wrong = {}
        for iterations in (4, 8, 15):
            wrong[iterations] = model_decode(quantized, iterations, crc_len,
                                             p0, q) != bits
        for iterations, errors in wrong.items():
            positions = np.flatnonzero(errors.any(axis=0))
            outside = [p for p in positions if p not in weak]
            line.append(f'  fixed point, {iterations:2d} iterations: '
                        f'{int(errors.any(axis=1).sum())} frame errors, '
                        f'{int(errors.sum())} bit errors, positions outside '
                        f'the unprotected bits {[int(p) for p in outside]}')
        ys, y1, y2 = split_float(llr)
        reference = float_turbo_decode(ys, y1, y2, K, p0, list(q), 8) != bits
        circular = circular_turbo_decode(ys, y1, y2, K, p0, q, 8) != bits
        ys, y1, y2 = split_float(quantized / LLR_SCALE)
        circular_q = circular_turbo_decode(ys, y1, y2, K, p0, q, 8) != bits
        for name, errors in (
                ('float windowed log-MAP (accuracy_turbo), float LLRs',
                 reference),
                ('circular log-MAP, float LLRs', circular),
                ('circular log-MAP, quantized LLRs', circular_q)):
            both = errors.any(axis=1) & wrong[8].any(axis=1)
            line.append(f'  {name}, 8 iterations: '
                        f'{int(errors.any(axis=1).sum())} frame errors '
                        f'({int(both.sum())} of them also fixed-point frame '
                        f'errors at 8 iterations), {int(errors.sum())} bit '
                        'errors')

        # exact decisions on the unprotected bits with the rest given
        genie = [0, 0, 0, 0]
        checked = 0
        for s in np.flatnonzero(wrong[8].any(axis=1))[:genie_limit]:
            support = sorted(set(weak) | set(np.flatnonzero(wrong[8][s])))
            for column, values in enumerate((llr[s],
                                             quantized[s] / LLR_SCALE)):
                map_flips, ml_flips, _ = genie_decisions(
                    rows, words[s], values, support)
                genie[2 * column] += bool(map_flips)
                genie[2 * column + 1] += bool(ml_flips)
            checked += 1
        line.append(f'  of {checked} fixed-point frame errors at 8 '
                    'iterations, genie-aided exact decoding of the '
                    'unprotected bits also fails in: bitwise MAP '
                    f'{genie[0]} (float LLRs) {genie[2]} (quantized), '
                    f'ML {genie[1]} (float) {genie[3]} (quantized)')
        print('\n'.join(line), flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--ebn0', type=float, nargs='+',
                        default=[6.0, 8.0, 10.0])
    parser.add_argument('--seeds', type=int, default=300)
    parser.add_argument('--job', type=int, default=1)
    parser.add_argument('--crc-len', type=int, default=1)
    parser.add_argument('--genie', type=int, default=20)
    parser.add_argument('--p0', type=int, default=P0)
    parser.add_argument('--q', type=int, nargs=4, default=list(Q))
    parser.add_argument('--e', type=int, default=E)
    args = parser.parse_args()
    sweep(args.ebn0, args.seeds, args.job, args.crc_len, args.genie,
          args.p0, tuple(args.q), args.e)


if __name__ == '__main__':
    main()
