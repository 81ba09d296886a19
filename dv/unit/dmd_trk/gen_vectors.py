#!/usr/bin/env python3
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))

from wfec_dmd_model import trk as model_trk  # noqa: E402

CHANNELS = 8
SIDX_MOD = 1 << 32
RS = (4, 4, 4, 4, 8, 8, 16, 16)
BURSTS = 3
SPAN_LEAD = 2
SPAN_LAG = 2
PULSE_SPAN = 8
ROLL_OFF = 0.25
LEVEL = 4096.0
GAIN_DEFAULT = (7, 16)

STOP_NONE = 0
STOP_SYMBOLS = 1
STOP_ACQ = 2

KIND_OK = 0
KIND_NO_UW = 1
KIND_ACQ_ERR = 2
KIND_LATE = 3


def rrc(t, beta=ROLL_OFF):
    t = np.asarray(t, dtype=np.float64)
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(t) - 1 / (4 * beta)) < 1e-9
    rest = ~(zero | edge)
    tr = t[rest]
    num = np.sin(np.pi * tr * (1 - beta)) + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta))
    den = np.pi * tr * (1 - (4 * beta * tr) ** 2)
    out[rest] = num / den
    out[zero] = 1 - beta + 4 * beta / np.pi
    out[edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                     + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    return out


def layout_count(uw_len, ndata, pl, pp):
    return uw_len + ndata + (pl * ((ndata - 1) // pp) if pl else 0)


def add_burst(wave, first_symbol, count, ppm, amp, rng):
    """Raised-cosine QPSK at 2 samples per symbol from stream sample first_symbol."""
    period = 2.0 / (1 + ppm * 1e-6)
    sym = ((1 - 2 * rng.integers(0, 2, count)) + 1j * (1 - 2 * rng.integers(0, 2, count)))
    sym = sym / np.sqrt(2)
    freq = rng.uniform(-0.01, 0.01)
    phase = rng.uniform(0, 2 * np.pi)
    times = first_symbol + period * np.arange(count)
    half = PULSE_SPAN
    for k, t in enumerate(times):
        lo = int(np.ceil(t - half))
        n = np.arange(lo, lo + 2 * half + 1)
        n = n[(n >= 0) & (n < len(wave))]
        shape = rrc((n - t) / 2.0) * 1.05
        wave[n] += amp * shape * sym[k] * np.exp(1j * (phase + freq * k))
    return times[0]


def build(seed):
    rng = np.random.default_rng(seed)
    channels = []
    for c in range(CHANNELS):
        r = RS[c]
        # channel 1 wraps its sample index through 2^32 during the test
        origin = (SIDX_MOD - 1500) if c == 1 else int(rng.integers(0, 1 << 20)) * 4
        hot = c == 3
        bursts = []
        cursor = 200
        for b in range(BURSTS):
            uw_len = int(rng.choice((32, 48, 64)))
            ndata = int(rng.integers(64, 260))
            pl = int(rng.choice((0, int(rng.integers(1, 17)))))
            pp = int(rng.integers(16, 121))
            w = int(rng.integers(0, 9))
            count = layout_count(uw_len, ndata, pl, pp)
            kind = KIND_OK
            stop = STOP_NONE
            stop_after = 0
            gain = GAIN_DEFAULT
            if c == 2 and b == 1:
                kind = KIND_NO_UW
            if c == 5 and b == 0:
                kind = KIND_ACQ_ERR
            if c == 6 and b == 1:
                kind = KIND_LATE
            if c == 4 and b == 1:
                stop = STOP_SYMBOLS
                stop_after = int(rng.integers(5, count - 5))
            if c == 7 and b == 0:
                stop = STOP_ACQ
            if hot:
                gain = ((0, 0), (40, 40), (3, 9))[b]
            bursts.append(dict(uw_len=uw_len, ndata=ndata, pl=pl, pp=pp, w=w, count=count,
                               kind=kind, stop=stop, stop_after=stop_after,
                               ppm=float(rng.choice((-100.0, 100.0))) * rng.uniform(0.5, 1),
                               gain=gain, cursor=cursor))
            cursor += 2 * count + int(rng.integers(40, 120))
        length = cursor + 200
        wave = np.zeros(length, dtype=np.complex128)
        for bd in bursts:
            amp = LEVEL * (7.5 if hot else 1.0)
            t0 = add_burst(wave, bd['cursor'] + 20 + rng.uniform(0, 1), bd['count'], bd['ppm'],
                           amp, rng)
            start = int(np.floor(t0 + 0.5))
            frac = int(np.clip(np.rint((t0 - start) * 32), -16, 16))
            nominal = start + 2 * int(rng.integers(-bd['w'], bd['w'] + 1))
            bd['start'] = start
            bd['frac'] = frac
            bd['span_start'] = nominal - 2 * bd['w'] - 1 - SPAN_LEAD
            bd['span_end'] = nominal + 2 * bd['w'] + 2 * bd['uw_len'] - 1 + SPAN_LAG
            if bd['kind'] == KIND_LATE:
                # the span lies 600 samples before the end of the burst ahead of it
                prev = bursts[bursts.index(bd) - 1]
                bd['span_start'] = prev['start'] + 2 * prev['count'] - 600
                bd['span_end'] = bd['span_start'] + 100
        sigma = LEVEL * 0.5
        wave += sigma * (rng.standard_normal(length) + 1j * rng.standard_normal(length))
        si = np.clip(np.rint(wave.real), -32768, 32767).astype(np.int64)
        sq = np.clip(np.rint(wave.imag), -32768, 32767).astype(np.int64)
        err = np.zeros(length, dtype=np.int64)
        if c == 0:
            mark = bursts[1]['start'] + 2 * 40
            err[mark] = 1
            err[mark + 57] = 1
        channels.append(dict(r=r, origin=origin, i=si, q=sq, err=err, bursts=bursts))
    return channels


def expect(ch):
    """Expected symbols and rate of each burst from the bit-exact model."""
    for bd in ch['bursts']:
        bd['symbols'] = []
        bd['rate'] = 0
        if bd['kind'] != KIND_OK or bd['stop'] == STOP_ACQ:
            continue
        count = model_trk.symbol_count(bd['uw_len'], bd['ndata'], bd['pl'], bd['pp'])
        if count != bd['count']:
            raise SystemExit(f'model counts {count} symbols, layout {bd["count"]}')
        result = model_trk.track(ch['i'], ch['q'], bd['start'], bd['frac'], bd['gain'][0],
                                 bd['gain'][1], count, ch['err'])
        bd['symbols'] = list(zip(result.i.tolist(), result.q.tolist(), result.err.tolist()))
        bd['rate'] = int(result.rate)


def write(channels, out):
    os.makedirs(out, exist_ok=True)
    with open(os.path.join(out, 'bursts.txt'), 'w') as f:
        for c, ch in enumerate(channels):
            for b, bd in enumerate(ch['bursts']):
                gain = bd['gain'][0] | (bd['gain'][1] << 8)
                fields = [c, b, (bd['span_start'] + ch['origin']) % SIDX_MOD,
                          (bd['span_end'] + ch['origin']) % SIDX_MOD, bd['uw_len'], bd['ndata'],
                          bd['pl'], bd['pp'], (bd['start'] + ch['origin']) % SIDX_MOD,
                          bd['frac'] & 63, bd['kind'], bd['stop'], bd['stop_after'], gain,
                          len(bd['symbols']), bd['rate'] & 0xFFFF]
                f.write(' '.join(f'{v:x}' for v in fields) + '\n')
    with open(os.path.join(out, 'channels.txt'), 'w') as f:
        for ch in channels:
            f.write(f'{ch["r"]:x} {ch["origin"]:x} {len(ch["i"]):x}\n')
    with open(os.path.join(out, 'samples.txt'), 'w') as f:
        for ch in channels:
            for i, q, e in zip(ch['i'], ch['q'], ch['err']):
                f.write(f'{i & 0xFFFF:04x}{q & 0xFFFF:04x}{e:x}\n')
    with open(os.path.join(out, 'symbols.txt'), 'w') as f:
        for ch in channels:
            for bd in ch['bursts']:
                for i, q, e in bd['symbols']:
                    f.write(f'{i & 0xFFFF:04x}{q & 0xFFFF:04x}{e:x}\n')


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--out', required=True)
    args = parser.parse_args()
    channels = build(args.seed)
    for ch in channels:
        expect(ch)
    write(channels, args.out)
    total = sum(len(bd['symbols']) for ch in channels for bd in ch['bursts'])
    print(f'dmd_trk vectors: {CHANNELS} channels, {total} symbols, seed {args.seed}')
    return 0


if __name__ == '__main__':
    sys.exit(main())
