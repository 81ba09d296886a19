#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from wfec_dmd_model import float_rx
from wfec_dmd_model.channel import Burst, Carrier, burst_layout, generate

R = 4
NCO = 0x1C000000
UW_LEN = 64
PILOT_LEN = 8
PILOT_PERIOD = 120
LEAD = 40
SEED = 7321

# fixed point
FRAC_W = 24
PHASES = 64
COEF_FRAC = 14
SYM_MAX = (1 << 15) - 1
RATE_MAX = (1 << 15) - 1
PROP_MAX = (1 << 19) - 1
LEVEL = 1 << 24


def coef_table():
    """Lagrange cubic taps for samples m-1..m+2 at mu = j / PHASES."""
    table = np.zeros((PHASES, 4), dtype=np.int64)
    p = PHASES
    for j in range(PHASES):
        num = [-j * (j - p) * (j - 2 * p), 3 * (j + p) * (j - p) * (j - 2 * p),
               -3 * (j + p) * j * (j - 2 * p), (j + p) * j * (j - p)]
        den = 6 * p ** 3
        for i, n in enumerate(num):
            table[j, i] = (n * (1 << COEF_FRAC) * 2 + den) // (2 * den)
    return table


def rshift_round(x, s):
    if s == 0:
        return x
    return (x + (1 << (s - 1))) >> s


def track_fixed(yi, yq, start_pos, count, kp_shift, ki_shift):
    """Bit-level tracker of one burst. start_pos in 2^-FRAC_W samples."""
    table = coef_table()
    pos = int(start_pos)
    integ = 0
    prev = None
    out = np.zeros(count, dtype=np.complex128)
    where = np.zeros(count)
    for k in range(count):
        m = pos >> FRAC_W
        j = (pos >> (FRAC_W - 6)) & (PHASES - 1)
        h = table[j]

        def interp(x, base):
            acc = int(np.dot(h, x[base - 1:base + 3]))
            return max(-SYM_MAX - 1, min(SYM_MAX, rshift_round(acc, COEF_FRAC)))

        mid = (interp(yi, m - 1), interp(yq, m - 1))
        cur = (interp(yi, m), interp(yq, m))
        out[k] = cur[0] + 1j * cur[1]
        where[k] = pos / 2.0 ** FRAC_W
        if prev is None:
            err = 0
        else:
            err = mid[0] * (prev[0] - cur[0]) + mid[1] * (prev[1] - cur[1])
        prev = cur
        prop = max(-PROP_MAX - 1, min(PROP_MAX, rshift_round(err, kp_shift)))
        step_i = max(-RATE_MAX - 1, min(RATE_MAX, rshift_round(err, ki_shift)))
        integ = max(-RATE_MAX - 1, min(RATE_MAX, integ + step_i))
        pos = pos + (2 << FRAC_W) + prop + integ
    return out, where, integ


def make_burst(rng, esn0_db, n_data, ppm):
    sps = 4 * R
    kinds, known = burst_layout(n_data, UW_LEN, PILOT_LEN, PILOT_PERIOD)
    t_nom = LEAD * sps + 0.3
    n_samples = int(t_nom + (len(kinds) + 40) * sps)
    burst = Burst(start=t_nom + rng.uniform(-1, 1) * sps, n_data=n_data, esn0_db=esn0_db,
                  pilot_len=PILOT_LEN, pilot_period=PILOT_PERIOD,
                  phase=rng.uniform(0, 2 * np.pi), freq=rng.uniform(-0.01, 0.01), ppm=ppm)
    x, truth = generate([Carrier(NCO, R, [burst])], n_samples, rng)
    y = np.atleast_2d(float_rx.channelize(x, NCO, R))
    origin = float_rx.stream_origin(R)
    times = (truth[0][0]['times'] - origin) / (2 * R)
    return y, times, len(kinds), truth[0][0]['amp']


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--trials', type=int, default=40)
    parser.add_argument('--esn0', type=float, default=-1.0)
    parser.add_argument('--data', type=int, default=2487)
    parser.add_argument('--kp', type=int, default=7)
    parser.add_argument('--ki', type=int, default=16)
    parser.add_argument('--seed', type=int, default=SEED)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    rms_f, rms_x, rate_err, tail_f, tail_x = [], [], [], [], []
    for trial in range(args.trials):
        ppm = (-100.0, 100.0)[trial % 2]
        y, times, count, _ = make_burst(rng, args.esn0, args.data, ppm)
        # start from the truth with the acquisition's half-step quantization
        start = np.round(times[0] * 32) / 32
        power = np.mean(np.abs(y[0, int(times[0]):int(times[0]) + 2 * UW_LEN:2]) ** 2)
        flt = float_rx.track(y, np.array([start]), count, np.array([power]))
        scale = np.sqrt(LEVEL / power)
        yi = np.clip(np.rint(y[0].real * scale), -32768, 32767).astype(np.int64)
        yq = np.clip(np.rint(y[0].imag * scale), -32768, 32767).astype(np.int64)
        _, where, integ = track_fixed(yi, yq, int(round(start * 2 ** FRAC_W)), count,
                                      args.kp, args.ki)
        ef = flt.position[0] - times[:count]
        ex = where - times[:count]
        rms_f.append(np.sqrt(np.mean(ef ** 2)) / 2)
        rms_x.append(np.sqrt(np.mean(ex ** 2)) / 2)
        tail_f.append(np.max(np.abs(ef[count // 4:])) / 2)
        tail_x.append(np.max(np.abs(ex[count // 4:])) / 2)
        want = 2.0 * (1.0 / (1 + ppm * 1e-6) - 1)
        rate_err.append(integ / 2.0 ** FRAC_W - want)
    print(f'{args.trials} bursts, {count} symbols, Es/N0 {args.esn0} dB, +-100 ppm, '
          f'kp 2^-{args.kp}, ki 2^-{args.ki}')
    print(f'timing error rms (symbols): float {np.mean(rms_f):.4f}, fixed {np.mean(rms_x):.4f}')
    print(f'worst error after the first quarter: float {np.max(tail_f):.4f}, '
          f'fixed {np.max(tail_x):.4f}')
    print(f'final rate error (samples per symbol): mean {np.mean(rate_err):.2e}, '
          f'rms {np.sqrt(np.mean(np.square(rate_err))):.2e}')
    return 0


if __name__ == '__main__':
    sys.exit(main())
