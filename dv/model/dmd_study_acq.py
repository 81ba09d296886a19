"""UW acquisition: the fixed-point detector and estimators against the float study.

Run with the demodulator model package on the path, for example
python3 dv/model/dmd_study_acq.py --bursts 2000
"""
import argparse

import numpy as np

from wfec_dmd_model.channel import Burst, Carrier, generate, uw_table
from wfec_dmd_model.float_rx import acquire, channelize, stream_origin

SEGMENT = 16
CORDIC_STEPS = 16
ANGLE_W = 20
ATAN = np.array([int(np.floor(np.arctan(2.0 ** -i) * 2 ** ANGLE_W / (2 * np.pi) + 0.5))
                 for i in range(CORDIC_STEPS)], dtype=np.int64)
CORDIC_ONE = 9949
AMPC = {32: 56281, 48: 37521, 64: 28141}
RL = {32: 131072, 48: 87381, 64: 65536}
RCP = np.array([(2 ** 25 // (2 * i + 513) + 1) // 2 for i in range(256)], dtype=np.int64)
GAIN_K = 46341
U32 = (1 << 32) - 1


def rnd(x, k):
    return (x + (1 << (k - 1))) >> k


def nbits(v):
    v = np.asarray(v, dtype=np.int64)
    out = np.zeros(v.shape, dtype=np.int64)
    for b in range(63):
        out = np.where(v >> b != 0, b + 1, out)
    return out


def wrap(v, bits):
    v = np.asarray(v, dtype=np.int64) & ((1 << bits) - 1)
    return np.where(v >= 1 << (bits - 1), v - (1 << bits), v)


def cordic_vector(vx, vy):
    """Angle (2^-16 turn), gain-scaled magnitude and block shift of (vx, vy)."""
    vx = np.asarray(vx, dtype=np.int64)
    vy = np.asarray(vy, dtype=np.int64)
    h = np.maximum(0, nbits(np.maximum(np.abs(vx), np.abs(vy))) - 16)
    x = vx >> h
    y = vy >> h
    neg = x < 0
    x = np.where(neg, -x, x)
    y = np.where(neg, -y, y)
    z = np.where(neg, 1 << (ANGLE_W - 1), 0).astype(np.int64)
    for i in range(CORDIC_STEPS):
        dx = y >> i
        dy = x >> i
        up = y >= 0
        x, y, z = (np.where(up, x + dx, x - dx), np.where(up, y - dy, y + dy),
                   wrap(np.where(up, z + ATAN[i], z - ATAN[i]), ANGLE_W))
    return wrap(rnd(z, 4), 16), x, h


def cordic_rotate(vx, za):
    za = wrap(za, ANGLE_W)
    flip = (za >= 1 << (ANGLE_W - 2)) | (za < -(1 << (ANGLE_W - 2)))
    x = np.where(flip, -vx, vx).astype(np.int64)
    y = np.zeros_like(x)
    z = wrap(np.where(flip, za - (1 << (ANGLE_W - 1)), za), ANGLE_W)
    for i in range(CORDIC_STEPS):
        dx = y >> i
        dy = x >> i
        up = z >= 0
        x, y, z = (np.where(up, x - dx, x + dx), np.where(up, y + dy, y - dy),
                   wrap(np.where(up, z - ATAN[i], z + ATAN[i]), ANGLE_W))
    return x, y


def acquire_fixed(yi, yq, nominal, window, bits, threshold):
    """Fixed-point acquisition of the rows of yi, yq (B, N) at buffer index nominal."""
    yi = np.atleast_2d(yi).astype(np.int64)
    yq = np.atleast_2d(yq).astype(np.int64)
    rows = np.arange(yi.shape[0])
    length = len(bits)
    groups = length // SEGMENT
    ur = 1 - 2 * np.asarray(bits[:, 0], dtype=np.int64)
    uq = 1 - 2 * np.asarray(bits[:, 1], dtype=np.int64)
    s0 = np.asarray(nominal, dtype=np.int64) - 2 * window - 1
    count = 4 * window + 3
    idx = s0[:, None, None] + np.arange(count)[None, :, None] + 2 * np.arange(length)[None, None, :]
    si = yi[rows[:, None, None], idx]
    sq = yq[rows[:, None, None], idx]
    sr = (si * ur + sq * uq).reshape(len(rows), count, groups, SEGMENT).sum(-1)
    sm = (sq * ur - si * uq).reshape(len(rows), count, groups, SEGMENT).sum(-1)
    tr = rnd(sr, 6)
    ti = rnd(sm, 6)
    metric = np.sum(tr * tr + ti * ti, axis=-1)
    power = np.sum((si * si + sq * sq) >> 8, axis=-1)
    thr = np.minimum((threshold * power) >> 12, U32)
    inner = np.zeros(count, dtype=bool)
    inner[1:-1] = True
    hit = (metric >= thr) & inner[None, :]
    found = hit.any(axis=1)
    kw = np.argmax(np.where(hit, metric, -1), axis=1)
    kbest = np.argmax(np.where(inner[None, :], metric, -1), axis=1)
    kw = np.where(found, kw, kbest)
    kw_in = np.clip(kw, 1, count - 2)
    m0 = metric[rows, kw_in]
    mm = metric[rows, kw_in - 1]
    mp = metric[rows, kw_in + 1]
    d = 2 * m0 - mm - mp
    a = np.abs(mp - mm)
    q = np.where(d > 0, np.minimum(16, (32 * a + d) // np.maximum(2 * d, 1)), 0)
    frac = np.where(mp >= mm, q, -q)
    wr = tr[rows, kw_in]
    wi = ti[rows, kw_in]
    fr = np.sum(wr[:, 1:] * wr[:, :-1] + wi[:, 1:] * wi[:, :-1], axis=1)
    fi = np.sum(wi[:, 1:] * wr[:, :-1] - wr[:, 1:] * wi[:, :-1], axis=1)
    theta, _, _ = cordic_vector(fr, fi)
    cr, ci = cordic_rotate(np.full(len(rows), CORDIC_ONE), -(theta << 4))
    xr = wr[:, groups - 1].copy()
    xi = wi[:, groups - 1].copy()
    for g in range(groups - 2, -1, -1):
        xr, xi = wr[:, g] + rnd(xr * cr - xi * ci, 14), wi[:, g] + rnd(xr * ci + xi * cr, 14)
    psi, xm, h = cordic_vector(xr, xi)
    phase = wrap(psi + (((groups - 1) * theta + 1) >> 1), 16)
    amp = np.minimum(65535, rnd((xm * AMPC[length]) << h, 16))
    pw = (power[rows, kw_in] * RL[length]) >> 22
    a2 = (amp * amp) >> 8
    noise = np.maximum(np.maximum(pw - a2, pw >> 10), 1)
    e = nbits(noise) - 1
    r = RCP[((noise << 8) >> e) - 256]
    esn0 = np.minimum(65535, rnd(a2 * r, 7 + e))
    gain = np.minimum(65535, rnd(amp * r * GAIN_K, 19 + e))
    z = np.where(found, 1, 0)
    return {
        'found': found, 'start': z * (s0 + kw), 'frac': z * frac,
        'offset': z * (32 * (kw - 2 * window - 1) + frac), 'freq': z * theta,
        'phase': z * phase, 'amp': z * amp, 'esn0': z * esn0, 'gain': z * gain,
        'metric': metric[rows, kw], 'thr_prod': thr[rows, kw],
    }


def make_streams(rng, count, esn0_db, window, length, rms, noise_only=False):
    """Channel streams at 2 samples per symbol with one burst each, quantized to 16 bits."""
    r = 4
    sps = 4 * r
    origin = stream_origin(r)
    table = uw_table()
    pad = 40
    nominal = pad + 2 * window + 4
    ys, truth = [], []
    for _ in range(count):
        offset = rng.uniform(-window, window)
        start = origin + sps * (nominal / 2 + offset) + 0.0
        burst = Burst(start=start, n_data=32, esn0_db=esn0_db, uw_len=length,
                      phase=rng.uniform(0, 2 * np.pi), freq=rng.uniform(-0.01, 0.01),
                      ppm=rng.uniform(-100, 100))
        n_samples = int(start + sps * (length + 32 + 2 * window + 16))
        carriers = [] if noise_only else [Carrier(nco=0, r=r, bursts=[burst])]
        x, _ = generate(carriers, n_samples, rng, table=table)
        y = channelize(x, 0, r)
        ys.append(y)
        truth.append((offset, burst.freq, burst.phase))
    n = min(len(y) for y in ys)
    y = np.stack([v[:n] for v in ys])
    scale = rms / np.sqrt(np.mean(np.abs(y[:, nominal - 2 * window:nominal + 2 * length]) ** 2 / 2))
    yi = np.clip(np.rint(y.real * scale), -32768, 32767).astype(np.int64)
    yq = np.clip(np.rint(y.imag * scale), -32768, 32767).astype(np.int64)
    return yi, yq, np.full(count, nominal), table[0, :length], truth, y, scale


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--bursts', type=int, default=1000)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--rms', type=float, default=2048.0)
    parser.add_argument('--threshold', type=int, default=0x0800)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    window = 8
    for length in (64, 48, 32):
        for esn0_db in (-1.0, 3.0, 10.0):
            yi, yq, nominal, bits, truth, yf, scale = make_streams(rng, args.bursts, esn0_db, window,
                                                           length, args.rms)
            fx = acquire_fixed(yi, yq, nominal, window, bits, args.threshold)
            uw = ((1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])) / np.sqrt(2)
            fl = acquire(yf, nominal, uw, window, args.threshold / 256 / (2 * SEGMENT))
            off = np.array([t[0] for t in truth])
            freq = np.array([t[1] for t in truth])
            tim = fx['offset'] / 64 - off
            fl_tim = (fl.start - nominal) / 2 - off
            ferr = fx['freq'] / 2 ** 20 - freq
            fl_ferr = fl.freq / (2 * np.pi) - freq
            ok = fx['found']
            amp = fx['amp'][ok] / scale / fl.amp[ok]
            gain = fx['gain'][ok] * scale / 65536 / fl.gain[ok]
            print(f'L={length} Es/N0={esn0_db:5.1f} dB: miss {1 - ok.mean():.4f} '
                  f'(float {1 - fl.detected.mean():.4f}), '
                  f'timing rms {np.sqrt(np.mean(tim[ok] ** 2)):.4f} '
                  f'(float {np.sqrt(np.mean(fl_tim ** 2)):.4f}) symbol, '
                  f'beyond 1/2 {np.mean(np.abs(tim[ok]) > 0.5):.4f}, '
                  f'freq rms {np.sqrt(np.mean(ferr[ok] ** 2)):.2e} '
                  f'(float {np.sqrt(np.mean(fl_ferr ** 2)):.2e}) cycle/symbol, '
                  f'amp/float {np.mean(amp):.4f}, gain/float {np.mean(gain):.4f} '
                  f'(rms {np.std(gain):.4f})')
        yi, yq, nominal, bits, _, _, _ = make_streams(rng, args.bursts, 0.0, window, length,
                                                   args.rms, noise_only=True)
        fx = acquire_fixed(yi, yq, nominal, window, bits, args.threshold)
        print(f'L={length} noise only: false detections {fx["found"].mean():.4f}')


if __name__ == '__main__':
    main()
