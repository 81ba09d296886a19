#!/usr/bin/env python3
import argparse
import math
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from wfec_model.channel import LLR_SCALE, awgn_llr, quantize
from wfec_model.conv import STATES, branch_outputs, ml_decode, viterbi_decode
from wfec_model.params import conv_ncb
from wfec_model.stimulus import conv_codeword

K = 40
PASSES = 4
CODES = (('1/2', (0o561, 0o753)), ('1/3', (0o557, 0o663, 0o711)))
FRAMES = 8000
MIN_FRAMES = 2000
CHUNK = 500
TARGET_FER = 1e-2
MAX_GAP_DB = 0.2
SEED = 4040
ROUND = 4
EXHAUSTIVE_CHECK = 4
INTEGER_CHECK = 1
INTEGER_SCALE = 2.0 ** 20

# the backward bound sums the same branch metrics in the other order
BOUND_SLACK = 1e-9


def branch_table(llr, polys):
    """Metric of (step, u, predecessor, frame), even and odd predecessors."""
    frames = llr.shape[0]
    zero = (branch_outputs(polys) == 0).astype(np.float64)
    bm = llr.reshape(-1, len(polys)) @ zero.reshape(-1, len(polys)).T
    bm = bm.reshape(frames, -1, 2, STATES).transpose(1, 2, 3, 0)
    return np.ascontiguousarray(bm[:, :, 0::2]), \
        np.ascontiguousarray(bm[:, :, 1::2])


def biting_paths(table, frame, start):
    """Best path from each start back to itself, start of shape (frames, n)."""
    even_bm = table[0][..., frame, None]
    odd_bm = table[1][..., frame, None]
    k = even_bm.shape[0]
    row, column = np.indices(start.shape)
    metric = np.full((STATES,) + start.shape, -np.inf)
    metric[start, row, column] = 0.0
    survivors = np.empty((k,) + metric.shape, dtype=bool)
    for t in range(k):
        c0 = metric[0::2] + even_bm[t]
        c1 = metric[1::2] + odd_bm[t]
        pick = c1 > c0
        metric = np.where(pick, c1, c0).reshape(metric.shape)
        survivors[t] = pick.reshape(metric.shape)
    closing = metric[start, row, column]

    # traceback
    bits = np.empty(start.shape + (k,), dtype=np.int64)
    state = start.copy()
    for t in range(k - 1, -1, -1):
        bits[..., t] = state >> 7
        state = ((state & 0x7F) << 1) | survivors[t, state, row, column]
    assert (state == start).all()
    return closing, bits


def forward_bound(table):
    even_bm, odd_bm = table
    metric = np.zeros((STATES, even_bm.shape[-1]))
    for t in range(even_bm.shape[0]):
        metric = np.maximum(metric[0::2] + even_bm[t],
                            metric[1::2] + odd_bm[t]).reshape(metric.shape)
    return metric


def backward_bound(table):
    bm = np.empty((table[0].shape[0], 2, STATES, table[0].shape[-1]))
    bm[:, :, 0::2], bm[:, :, 1::2] = table
    metric = np.zeros(bm.shape[2:])
    for t in range(bm.shape[0] - 1, -1, -1):
        half = metric.reshape(2, STATES // 2, -1)
        metric = np.maximum(bm[t, 0] + np.repeat(half[0], 2, axis=0),
                            bm[t, 1] + np.repeat(half[1], 2, axis=0))
    return metric


def ml_exhaustive(llr, polys):
    table = branch_table(llr, polys)
    frames = llr.shape[0]
    diagonal = np.arange(STATES)

    # metric of (state, frame, start)
    metric = np.full((STATES, frames, STATES), -np.inf)
    metric[diagonal, :, diagonal] = 0.0
    for t in range(table[0].shape[0]):
        metric = np.maximum(
            metric[0::2] + table[0][t][..., None],
            metric[1::2] + table[1][t][..., None]).reshape(metric.shape)
    closing = metric[diagonal, :, diagonal].T
    best = np.argmax(closing, axis=1)
    return biting_paths(table, np.arange(frames), best[:, None])[1][:, 0]


def ml_search(llr, polys):
    """Same result as ml_exhaustive, skipping starts that cannot win.

    A path from s back to s is no better than the best path that ends in s
    or the best path that leaves s. Starts are tried in falling order of the
    smaller of the two until the next one is below the best biting metric.
    """
    table = branch_table(llr, polys)
    frames = llr.shape[0]
    bound = np.minimum(forward_bound(table), backward_bound(table)).T
    order = np.argsort(-bound, axis=1, kind='stable')
    ranked = np.take_along_axis(bound, order, axis=1)

    best = np.full(frames, -np.inf)
    best_start = np.full(frames, STATES)
    bits = np.zeros((frames, table[0].shape[0]), dtype=np.int64)
    tried = np.zeros(frames, dtype=np.int64)
    active = np.arange(frames)
    rank = 0
    while len(active):
        start = order[active, rank:rank + ROUND]
        closing, paths = biting_paths(table, active, start)

        # equal metrics go to the lowest start, as in ml_exhaustive
        top = closing.max(axis=1)
        pick = np.argmin(np.where(closing == top[:, None], start, STATES),
                         axis=1)
        row = np.arange(len(active))
        better = (top > best[active]) | ((top == best[active])
                                         & (start[row, pick]
                                            < best_start[active]))
        winner = active[better]
        best[winner] = top[better]
        best_start[winner] = start[better, pick[better]]
        bits[winner] = paths[better, pick[better]]
        tried[active] += ROUND
        rank += ROUND
        if rank == STATES:
            break
        keep = ranked[active, rank] + BOUND_SLACK >= best[active]
        active = active[keep]
    return bits, tried


def run_chunk(task):
    code, point, chunk, ebn0_db, frames, wanted = task
    polys = CODES[code][1]
    ncb = conv_ncb(K, len(polys) == 3)
    rng = np.random.default_rng([SEED, code, point, chunk])
    bits = rng.integers(0, 2, (frames, K))
    llr = awgn_llr(conv_codeword(bits, polys, 0, ncb), ebn0_db, K / ncb, rng)

    errors = [0, 0]
    tried = 0
    tb_fail = 0
    if wanted[0]:
        ml_bits, tried_starts = ml_search(llr, polys)
        tried = int(tried_starts.sum())
        errors[0] = int((ml_bits != bits).any(axis=1).sum())

        # check the pruned search
        check = ml_exhaustive(llr[:EXHAUSTIVE_CHECK], polys)
        if (check != ml_bits[:EXHAUSTIVE_CHECK]).any():
            raise RuntimeError(f'pruned ML search differs from the '
                               f'exhaustive one at {ebn0_db} dB')
        for f in range(INTEGER_CHECK):
            scaled = np.rint(llr[f] * INTEGER_SCALE).astype(np.int64)
            if (ml_decode(scaled, K, list(polys))[0] != ml_bits[f]).any():
                raise RuntimeError(f'float ML search differs from '
                                   f'conv.ml_decode at {ebn0_db} dB')
    if wanted[1]:
        x = quantize(llr)
        for f in range(frames):
            r = viterbi_decode(x[f], K, list(polys), PASSES)
            errors[1] += int((r.bits != bits[f]).any())
            tb_fail += 1 - r.tb_ok
    return errors[0], errors[1], tried, tb_fail


def crossing(points, frames):
    """Eb/N0 where log10(FER) falls through the target, or None."""
    floor = 0.5 / frames
    for (x0, e0), (x1, e1) in zip(points, points[1:]):
        f0, f1 = e0 / frames, e1 / frames
        if f0 > TARGET_FER >= f1:
            y0, y1 = math.log10(f0), math.log10(max(f1, floor))
            y = math.log10(TARGET_FER)
            return x0 + (x1 - x0) * (y0 - y) / (y0 - y1)
    return None


def sweep(pool, code, args, started):
    name, polys = CODES[code]
    generators = ', '.join(f'{g:o}' for g in polys)
    print(f'rate {name}, g = ({generators}) octal, K {K}, '
          f'E = Ncb = {conv_ncb(K, len(polys) == 3)}, rv_start 0, '
          f'{PASSES} passes, {args.frames} frames per point')
    sys.stdout.flush()

    curves = ([], [])
    chunks = -(-args.frames // CHUNK)
    points = int(round((args.stop - args.start) / args.step)) + 1
    for point in range(points):
        ebn0 = round(args.start + point * args.step, 6)
        wanted = [not c or c[-1][1] / args.frames > TARGET_FER
                  for c in curves]
        if not any(wanted):
            break
        tasks = [(code, point, c, ebn0, min(CHUNK, args.frames - c * CHUNK),
                  wanted) for c in range(chunks)]
        ml_errors, fixed_errors, tried, tb_fail = np.sum(
            pool.map(run_chunk, tasks), axis=0)
        text = []
        if wanted[0]:
            curves[0].append((ebn0, int(ml_errors)))
            text.append(f'ML {ml_errors / args.frames:.4f} '
                        f'({tried / args.frames:.1f} starts tried)')
        if wanted[1]:
            curves[1].append((ebn0, int(fixed_errors)))
            text.append(f'fixed {fixed_errors / args.frames:.4f} '
                        f'(tb_ok 0 in {tb_fail})')
        print(f'  Eb/N0 {ebn0:5.2f} dB  FER ' + '  '.join(text)
              + f'  ({time.time() - started:.0f} s)')
        sys.stdout.flush()
        if any(c[0][1] / args.frames <= TARGET_FER for c in curves):
            print(f'  FER is already at or below {TARGET_FER:g} at the '
                  'first point')
            return None

    ml_db = crossing(curves[0], args.frames)
    fixed_db = crossing(curves[1], args.frames)
    if ml_db is None or fixed_db is None:
        print(f'  FER {TARGET_FER:g} not bracketed')
        return None
    gap = fixed_db - ml_db
    verdict = 'PASS' if gap <= MAX_GAP_DB else 'FAIL'
    print(f'  FER {TARGET_FER:g} at {ml_db:.3f} dB (float ML), '
          f'{fixed_db:.3f} dB (fixed point)')
    print(f'  rate {name} gap {gap:.3f} dB at FER {TARGET_FER:g}, '
          f'limit {MAX_GAP_DB} dB: {verdict}')
    sys.stdout.flush()
    return gap


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--start', type=float, default=1.25)
    parser.add_argument('--step', type=float, default=0.25)
    parser.add_argument('--stop', type=float, default=5.0)
    parser.add_argument('--frames', type=int, default=FRAMES)
    parser.add_argument('--jobs', type=int, default=2)
    args = parser.parse_args()
    if args.frames < MIN_FRAMES:
        parser.error(f'--frames below {MIN_FRAMES} gives no usable estimate '
                     f'at FER {TARGET_FER:g}')

    print(f'BPSK over AWGN, seed {SEED}, FER read at {TARGET_FER:g}')
    print(f'fixed point: conv.viterbi_decode on LLR = round(clip('
          f'{LLR_SCALE:g} * 2y/sigma^2, -31, 31))')
    print('float ML: best biting path over all 256 start states on '
          'LLR = 2y/sigma^2, starts that cannot win skipped')
    print(f'float ML checked in every {CHUNK} frames: {EXHAUSTIVE_CHECK} '
          f'against the full search, {INTEGER_CHECK} against '
          f'conv.ml_decode on LLR * 2^{int(math.log2(INTEGER_SCALE))}')
    sys.stdout.flush()

    started = time.time()
    gaps = []
    with multiprocessing.Pool(args.jobs) as pool:
        for code in range(len(CODES)):
            gaps.append(sweep(pool, code, args, started))
    if any(g is None for g in gaps):
        return 1
    worst = max(gaps)
    print(f'largest gap {worst:.3f} dB, limit {MAX_GAP_DB} dB: '
          f'{"PASS" if worst <= MAX_GAP_DB else "FAIL"}')
    return 0 if worst <= MAX_GAP_DB else 1


if __name__ == '__main__':
    sys.exit(main())
