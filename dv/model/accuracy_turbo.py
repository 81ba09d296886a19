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
from wfec_model.encode import turbo_circular_buffer
from wfec_model.params import (interleaver, num_windows, pick_arp,
                               turbo_sizes)
from wfec_model.ratematch import turbo_split
from wfec_model.turbo import (from_lanes, map_extrinsic, map_kernel,
                              to_lanes, turbo_decode)

K = 1658
MAX_ITER = 8
FRAMES = 2000
CHUNK = 250
TARGET_FER = 1e-2
MAX_GAP_DB = 0.3
SEED = 20240
FILLER_LLR = 100.0


def float_half_iteration(ls, lp, la, m, state, first):
    ls, lead = to_lanes(ls, m)
    lp, _ = to_lanes(lp, m)
    la, _ = to_lanes(la, m)
    lanes = ls.shape[1]
    nw = num_windows(m)
    lsa = ls + la
    if first:
        a0 = np.zeros((8, lanes))
        b_end = np.zeros((nw, 8, lanes))
    else:
        a_end, b_start, b_bound = state
        a0 = np.roll(a_end.reshape(8, -1, 4), 1, axis=2).reshape(8, lanes)
        b_last = np.roll(b_start.reshape(8, -1, 4), -1, axis=2)
        b_end = np.concatenate(
            [b_bound, b_last.reshape(1, 8, lanes)], axis=0)
    alpha, beta_next, b_win = map_kernel(lsa, lp, a0, b_end, np.logaddexp)
    le = map_extrinsic(lp, alpha, beta_next, np.logaddexp)

    # renormalize what is carried, log-MAP is shift invariant
    a_end = alpha[m] - alpha[m].max(axis=0)
    b_win = b_win - b_win.max(axis=1, keepdims=True)
    new_state = (a_end, b_win[0], b_win[1:])
    return from_lanes(le, m, lead), from_lanes(lsa + le, m, lead), new_state


def float_turbo_decode(ys, y1, y2, k, p0, q, max_iter):
    kn, f, m, _ = turbo_sizes(k)
    pi = interleaver(kn, p0, q)
    frames = ys.shape[0]
    ext = np.zeros((frames, kn))
    hd = np.zeros((frames, kn), dtype=np.int64)
    states = [None, None]
    natural = np.arange(kn)
    for h in range(1, 2 * max_iter + 1):
        dec = (h - 1) % 2
        index = natural if dec == 0 else pi
        par = y1 if dec == 0 else y2
        le, lapp, states[dec] = float_half_iteration(
            ys[:, index], par, ext[:, index], m, states[dec], h <= 2)
        filler = index < f
        le[:, filler] = FILLER_LLR
        lapp[:, filler] = FILLER_LLR
        ext[:, index] = le
        hd[:, index] = lapp < 0
    return hd[:, f:]


def run_chunk(task):
    point, chunk, ebn0_db, frames, p0, q, wanted = task
    kn, f, _, ncb = turbo_sizes(K)
    rng = np.random.default_rng([SEED, point, chunk])
    bits = rng.integers(0, 2, (frames, K))
    cb = turbo_circular_buffer(bits, K, p0, q)
    llr = awgn_llr(cb, ebn0_db, K / ncb, rng)

    errors = [0, 0]
    if wanted[0]:
        ys, y1, y2 = turbo_split(llr, kn, f)
        ys[:, :f] = FILLER_LLR
        hd = float_turbo_decode(ys, y1, y2, K, p0, q, MAX_ITER)
        errors[0] = int((hd != bits).any(axis=1).sum())
    if wanted[1]:
        ys, y1, y2 = turbo_split(quantize(llr), kn, f)
        fixed = turbo_decode(ys, y1, y2, K, p0, q, MAX_ITER, 0, 0, 0)
        errors[1] = int((fixed.decisions != bits).any(axis=1).sum())
    return errors


def crossing(points):
    """Eb/N0 where log10(FER) falls through the target, or None."""
    floor = 0.5 / FRAMES
    for (x0, e0), (x1, e1) in zip(points, points[1:]):
        f0, f1 = e0 / FRAMES, e1 / FRAMES
        if f0 > TARGET_FER >= f1:
            y0, y1 = math.log10(f0), math.log10(max(f1, floor))
            y = math.log10(TARGET_FER)
            return x0 + (x1 - x0) * (y0 - y) / (y0 - y1)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--start', type=float, default=0.4)
    parser.add_argument('--step', type=float, default=0.1)
    parser.add_argument('--stop', type=float, default=2.5)
    parser.add_argument('--jobs', type=int, default=2)
    args = parser.parse_args()

    kn, f, m, ncb = turbo_sizes(K)
    p0, q = pick_arp(kn, np.random.default_rng(SEED))
    print(f'K {K}, Kn {kn}, F {f}, M {m}, E = Ncb = {ncb}, '
          f'rate {K / ncb:.4f}, P0 {p0}, Q {q}')
    print(f'{MAX_ITER} iterations, no early stop, {FRAMES} frames per point, '
          f'seed {SEED}, BPSK over AWGN')
    print(f'fixed point: LLR = round(clip({LLR_SCALE:g} * 2y/sigma^2, '
          '-31, 31)), float log-MAP: LLR = 2y/sigma^2')
    sys.stdout.flush()

    started = time.time()
    curves = ([], [])
    chunks = -(-FRAMES // CHUNK)
    with multiprocessing.Pool(args.jobs) as pool:
        points = int(round((args.stop - args.start) / args.step)) + 1
        for point in range(points):
            ebn0 = round(args.start + point * args.step, 6)
            wanted = [not c or c[-1][1] / FRAMES > TARGET_FER for c in curves]
            if not any(wanted):
                break
            tasks = [(point, c, ebn0, min(CHUNK, FRAMES - c * CHUNK), p0, q,
                      wanted) for c in range(chunks)]
            counts = np.sum(pool.map(run_chunk, tasks), axis=0)
            text = []
            for column, name in enumerate(('float', 'fixed')):
                if wanted[column]:
                    curves[column].append((ebn0, int(counts[column])))
                    text.append(f'{name} {counts[column] / FRAMES:.4f}')
            print(f'Eb/N0 {ebn0:5.2f} dB  FER ' + '  '.join(text)
                  + f'  ({time.time() - started:.0f} s)')
            sys.stdout.flush()
            if any(c[0][1] / FRAMES <= TARGET_FER for c in curves):
                print('FER is already below 1e-2 at the first point')
                return 1

    float_db, fixed_db = crossing(curves[0]), crossing(curves[1])
    if float_db is None or fixed_db is None:
        print('FER 1e-2 not bracketed')
        return 1
    gap = fixed_db - float_db
    print(f'FER 1e-2 at {float_db:.3f} dB (float log-MAP), '
          f'{fixed_db:.3f} dB (fixed point)')
    print(f'gap {gap:.3f} dB, limit {MAX_GAP_DB} dB: '
          f'{"PASS" if gap <= MAX_GAP_DB else "FAIL"}')
    return 0 if gap <= MAX_GAP_DB else 1


if __name__ == '__main__':
    sys.exit(main())
