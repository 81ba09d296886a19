#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from wfec_dmd_model import float_rx
from wfec_dmd_model.channel import (KIND_DATA, Burst, Carrier, burst_layout,
                                    generate, uw_symbols)

R = 4
NCO = 0x1C000000
N_DATA = 2487
UW_LEN = 64
PILOT_LEN = 8
PILOT_PERIOD = 120
WINDOW = 8
ESN0_DB = -0.43
FREQ_SPAN = 0.01
PPM_SPAN = 100.0
SLIP_ANGLE = np.pi / 4
SLIP_SHARE = 0.02
TARGET = 1e-3
THRESHOLD = 0.2
SEED = 5150
CHUNK = 50
TRIALS = 400
FULL_TRIALS = 10000
LEAD = 40

VARIANTS = {
    'plain': float_rx.CarrierFit(joint=False),
    'weighted': float_rx.CarrierFit(weights='count', joint=False),
    'weighted-past4': float_rx.CarrierFit(weights='count', past=4, joint=False),
    'weighted-joint': float_rx.CarrierFit(weights='count', joint=True),
    'plain-joint': float_rx.CarrierFit(joint=True),
}
CHOSEN = 'plain-joint'


def nominal_time():
    return LEAD * 4 * R + 0.3


def make_batch(seed, count, esn0_db=ESN0_DB, n_data=N_DATA, pilot_len=PILOT_LEN,
               pilot_period=PILOT_PERIOD):
    """Channel streams (count, N) of one burst each, their nominal positions and truths."""
    rng = np.random.default_rng(seed)
    sps = 4 * R
    kinds, known = burst_layout(n_data, UW_LEN, pilot_len, pilot_period)
    t_nom = nominal_time()
    n_samples = int(t_nom + (len(kinds) + WINDOW + 30) * sps)
    origin = float_rx.stream_origin(R)
    nominal = int(np.floor((t_nom - origin) / (2 * R) + 0.5))
    rows, truths = [], []
    for _ in range(count):
        burst = Burst(start=t_nom + rng.uniform(-WINDOW, WINDOW) * sps, n_data=n_data,
                      esn0_db=esn0_db, pilot_len=pilot_len, pilot_period=pilot_period,
                      phase=rng.uniform(0, 2 * np.pi),
                      freq=rng.uniform(-FREQ_SPAN, FREQ_SPAN),
                      ppm=rng.uniform(-PPM_SPAN, PPM_SPAN))
        x, truth = generate([Carrier(NCO, R, [burst])], n_samples, rng)
        rows.append(float_rx.channelize(x, NCO, R))
        truths.append(truth[0][0])
    return np.stack(rows), np.full(count, nominal), truths, kinds, known, origin


def run_chunk(args):
    seed, count, names = args
    y, nominal, truths, kinds, known, origin = make_batch(seed, count)
    uw = uw_symbols(0, UW_LEN)
    acq = float_rx.acquire(y, nominal, uw, WINDOW, THRESHOLD)
    trk = float_rx.track(y, acq.start, len(kinds), acq.power / UW_LEN)
    true_start = np.array([(t['start'] - origin) / (2 * R) for t in truths])
    acq_ok = acq.detected & (np.abs(acq.start - true_start) <= 1.0)
    data = kinds == KIND_DATA
    truth_phase = np.stack([t['carrier_phase'][data] for t in truths])
    out = {'acq_fail': int(np.sum(~acq_ok))}
    for name in names:
        phase = float_rx.carrier_phase(trk.symbols, kinds, known, uw, acq.freq,
                                       VARIANTS[name])
        err = float_rx._wrap(phase[:, data] - truth_phase)
        share = np.mean(np.abs(err) > SLIP_ANGLE, axis=1)
        rms = np.sqrt(np.mean(err ** 2, axis=1))
        out[name] = (int(np.sum(share > SLIP_SHARE)), float(np.max(share)),
                     float(np.sum(rms)), int(np.sum(share > 0)))
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--trials', type=int, default=TRIALS)
    parser.add_argument('--full', action='store_true', help=f'{FULL_TRIALS} bursts')
    parser.add_argument('--jobs', type=int, default=os.cpu_count())
    parser.add_argument('--variants', nargs='*', default=list(VARIANTS))
    parser.add_argument('--seed', type=int, default=SEED)
    args = parser.parse_args()
    trials = FULL_TRIALS if args.full else args.trials
    chunks = [(args.seed * 100003 + i, min(CHUNK, trials - i * CHUNK), args.variants)
              for i in range((trials + CHUNK - 1) // CHUNK)]
    began = time.time()
    with multiprocessing.Pool(args.jobs) as pool:
        results = pool.map(run_chunk, chunks)
    print(f'{trials} bursts, Es/N0 {ESN0_DB} dB, {N_DATA} data symbols, UW {UW_LEN}, '
          f'pilots {PILOT_LEN} per {PILOT_PERIOD}, seed {args.seed}, '
          f'{time.time() - began:.0f} s')
    print(f'acquisition failures (no UW, or start off by more than half a symbol), counted in the slips too: '
          f'{sum(r["acq_fail"] for r in results)}')
    print(f'{"variant":16s} {"slipped":>8s} {"rate":>9s} {"any>45":>7s} '
          f'{"worst share":>11s} {"mean rms deg":>12s}')
    ok = True
    for name in args.variants:
        slips = sum(r[name][0] for r in results)
        worst = max(r[name][1] for r in results)
        rms = sum(r[name][2] for r in results) / trials
        touched = sum(r[name][3] for r in results)
        print(f'{name:16s} {slips:8d} {slips / trials:9.2e} {touched:7d} {worst:11.4f} '
              f'{np.degrees(rms):12.2f}')
        if name == CHOSEN and slips > TARGET * trials:
            ok = False
    return 0 if ok else 1


if __name__ == '__main__':
    sys.exit(main())
