#!/usr/bin/env python3
import argparse
import math
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from wfec_dmd_model import float_rx
from wfec_dmd_model.channel import Burst, Carrier, generate, uw_symbols

R = 4
NCO = 0x1C000000
UW_LEN = 64
N_DATA = 64
WINDOW = 8
ESN0_DB = -1.0
FREQ_SPAN = 0.01
PPM_SPAN = 100.0
TARGET = 1e-3
SEED = 6160
CHUNK = 250
TRIALS = 2000
FULL_TRIALS = 10000
LEAD = 40
THRESHOLDS = np.round(np.arange(0.2, 0.3001, 0.005), 3)


def beta_tail(x, a, b):
    """P(X >= x) for X ~ Beta(a, b) with integer a and b."""
    n = a + b - 1
    return sum(math.comb(n, j) * x ** j * (1 - x) ** (n - j) for j in range(a))


def make_batch(seed, count, signal, droop=False):
    rng = np.random.default_rng(seed)
    sps = 4 * R
    t_nom = LEAD * sps + 0.3
    n_samples = int(t_nom + (UW_LEN + N_DATA + WINDOW + 30) * sps)
    origin = float_rx.stream_origin(R)
    nominal = int(np.floor((t_nom - origin) / (2 * R) + 0.5))
    rows, starts = [], []
    taps = float_rx.mf_taps(r=R if droop else None)
    for _ in range(count):
        carriers = []
        if signal:
            burst = Burst(start=t_nom + rng.uniform(-WINDOW, WINDOW) * sps, n_data=N_DATA,
                          esn0_db=ESN0_DB, phase=rng.uniform(0, 2 * np.pi),
                          freq=rng.uniform(-FREQ_SPAN, FREQ_SPAN),
                          ppm=rng.uniform(-PPM_SPAN, PPM_SPAN))
            carriers.append(Carrier(NCO, R, [burst]))
            starts.append((burst.start - origin) / (2 * R))
        x, _ = generate(carriers, n_samples, rng)
        rows.append(float_rx.channelize(x, NCO, R, taps))
    return np.stack(rows), np.full(count, nominal), np.array(starts)


def run_chunk(args):
    seed, count, signal, droop = args
    y, nominal, starts = make_batch(seed, count, signal, droop)
    uw = uw_symbols(0, UW_LEN)
    out = []
    for thr in THRESHOLDS:
        acq = float_rx.acquire(y, nominal, uw, WINDOW, thr)
        if signal:
            err = np.abs(acq.start - starts) / 2
            out.append((int(np.sum(~acq.detected | (err > 0.5))),
                        float(np.max(np.where(acq.detected, err, 0.0)))))
        else:
            out.append((int(np.sum(acq.detected)), 0.0))
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--trials', type=int, default=TRIALS)
    parser.add_argument('--full', action='store_true', help=f'{FULL_TRIALS} bursts and windows')
    parser.add_argument('--jobs', type=int, default=os.cpu_count())
    parser.add_argument('--seed', type=int, default=SEED)
    parser.add_argument('--droop', action='store_true', help='CIC droop folded into the taps')
    args = parser.parse_args()
    trials = FULL_TRIALS if args.full else args.trials
    began = time.time()
    tasks = []
    for signal in (True, False):
        for i in range((trials + CHUNK - 1) // CHUNK):
            tasks.append((args.seed * 100003 + 2 * i + (0 if signal else 1),
                          min(CHUNK, trials - i * CHUNK), signal, args.droop))
    with multiprocessing.Pool(args.jobs) as pool:
        results = pool.map(run_chunk, tasks)
    half = len(tasks) // 2
    miss = np.array([[r[i][0] for r in results[:half]] for i in range(len(THRESHOLDS))]).sum(1)
    worst = np.array([[r[i][1] for r in results[:half]] for i in range(len(THRESHOLDS))]).max(1)
    false = np.array([[r[i][0] for r in results[half:]] for i in range(len(THRESHOLDS))]).sum(1)
    groups = UW_LEN // float_rx.SEGMENT
    print(f'{trials} bursts and {trials} noise windows, Es/N0 {ESN0_DB} dB, UW {UW_LEN}, '
          f'W {WINDOW}, seed {args.seed}, droop taps {args.droop}, '
          f'{time.time() - began:.0f} s')
    print(f'{"rho":>6s} {"register":>8s} {"missed":>7s} {"rate":>9s} {"false":>6s} '
          f'{"rate":>9s} {"worst start err":>15s} {"Beta tail":>10s}')
    for i, thr in enumerate(THRESHOLDS):
        print(f'{thr:6.3f} {float_rx.threshold_register(thr):8.3f} {miss[i]:7d} '
              f'{miss[i] / trials:9.2e} {false[i]:6d} {false[i] / trials:9.2e} '
              f'{worst[i]:15.3f} {beta_tail(thr, groups, UW_LEN - groups):10.2e}')
    good = [i for i in range(len(THRESHOLDS))
            if miss[i] <= TARGET * trials and false[i] <= TARGET * trials]
    if not good:
        print('no threshold meets both rates')
        return 1
    pick = min(good, key=lambda i: (max(miss[i], false[i]), abs(miss[i] - false[i])))
    print(f'thresholds meeting both: rho {THRESHOLDS[good[0]]:.3f} to '
          f'{THRESHOLDS[good[-1]]:.3f}; chosen rho {THRESHOLDS[pick]:.3f} '
          f'(register {float_rx.threshold_register(THRESHOLDS[pick]):.3f})')
    return 0


if __name__ == '__main__':
    sys.exit(main())
