#!/usr/bin/env python3
"""Stimulus and expected values of the carrier and demapper unit test, from the model."""
import argparse
import os

import numpy as np

from wfec_dmd_model import car, demap
from wfec_dmd_model.trk import symbol_kinds

CHANNELS = 8
UW_SLOTS = 4
UW_MAX = 64


def uw_table(rng):
    return rng.integers(0, 2, (UW_SLOTS, UW_MAX, 2))


def burst_symbols(rng, uw_bits, ndata, pl, pp, esn0_db, amplitude, freq, err_at):
    kinds = symbol_kinds(len(uw_bits), ndata, pl, pp)
    n = len(kinds)
    bits = rng.integers(0, 2, (n, 2))
    uw_pos = np.flatnonzero(kinds == 0)
    bits[uw_pos] = uw_bits[:len(uw_pos)]
    pil = np.flatnonzero(kinds == 2)
    if len(pil):
        bits[pil] = uw_bits[np.arange(len(pil)) % pl]
    sym = ((1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])) / np.sqrt(2)
    t = np.arange(n)
    phase = rng.uniform(0, 2 * np.pi) + 2 * np.pi * freq * t
    sigma = np.sqrt(10 ** (-esn0_db / 10) / 2)
    z = amplitude * (sym * np.exp(1j * phase) +
                     sigma * (rng.standard_normal(n) + 1j * rng.standard_normal(n)))
    zi = np.clip(np.rint(z.real), -32768, 32767).astype(np.int64)
    zq = np.clip(np.rint(z.imag), -32768, 32767).astype(np.int64)
    err = np.zeros(n, dtype=np.int64)
    for kind, index in err_at:
        where = np.flatnonzero(kinds == kind)
        if len(where) == 0:
            continue
        err[where[index % len(where)]] = 1
    return zi, zq, err, kinds


def plan(rng, count):
    """Burst parameters: every look-ahead depth, no pilots (short and long), the 4 KB split and stops."""
    fixed = [
        dict(uw=64, pl=8, pp=120, ndata=2487 // 4),
        dict(uw=64, pl=8, pp=120, ndata=700),
        dict(uw=32, pl=0, pp=16, ndata=301),
        dict(uw=48, pl=16, pp=16, ndata=200),
        dict(uw=64, pl=1, pp=160, ndata=650),
        dict(uw=32, pl=4, pp=200, ndata=650),
        dict(uw=64, pl=2, pp=300, ndata=1000),
        dict(uw=48, pl=5, pp=600, ndata=1300),
        dict(uw=64, pl=8, pp=1024, ndata=700),
        dict(uw=32, pl=3, pp=100, ndata=150),
        dict(uw=64, pl=16, pp=64, ndata=64),
        dict(uw=64, pl=8, pp=20, ndata=130),
        dict(uw=32, pl=0, pp=0, ndata=2600),
    ]
    bursts = []
    for k in range(count):
        if k < len(fixed):
            p = dict(fixed[k])
        else:
            pp = int(rng.choice([16, 24, 50, 120, 128, 129, 171, 256, 257, 512, 1024]))
            p = dict(uw=int(rng.choice([32, 48, 64])), pl=int(rng.choice([0, 1, 4, 8, 16])),
                     pp=pp, ndata=int(rng.integers(64, 900)))
        p['ch'] = k % CHANNELS
        p['slot'] = int(rng.integers(0, UW_SLOTS))
        p['gain'] = int(rng.integers(200, 4000))
        page = int(rng.integers(0, 64)) * 4096
        p['addr'] = 0x4000_0000 + page + int(rng.choice([0, 8, 4096 - 8 * int(rng.integers(1, 40))]))
        if k < len(fixed):
            # first requests that end exactly at, one short of and one past a 4 KB boundary
            edge = [15, 16, 17, 1, 2, 0, 31, 8, 15, 16, 1, 3, 0][k]
            p['addr'] = 0x4000_0000 + page + (4096 - 8 * edge) % 4096
        p['esn0'] = float(rng.choice([-0.5, 3.0, 10.0]))
        p['freq'] = float(rng.uniform(-0.01, 0.01))
        p['amp'] = float(rng.choice([600.0, 4096.0, 12000.0]))
        p['stop'] = -1
        p['err'] = []
        bursts.append(p)
    # stops and err flags on chosen bursts
    for k in range(len(fixed), count, 4):
        bursts[k]['stop'] = int(rng.integers(1, 700))
    for k in range(len(fixed) + 3, count, 9):
        bursts[k]['err'] = [(1, int(rng.integers(0, 60)))]
    for k in range(len(fixed) + 5, count, 11):
        bursts[k]['err'] = [(2 if bursts[k]['pl'] else 0, int(rng.integers(0, 40)))]
    return bursts


def stress(rng, count):
    """Bursts with a phase point every 16 or 17 symbols, the fit's heaviest load."""
    bursts = []
    for k in range(count):
        bursts.append(dict(uw=32, pl=1, pp=16, ndata=int(rng.integers(400, 800)), ch=k % CHANNELS,
                           slot=int(rng.integers(0, UW_SLOTS)), gain=2000,
                           addr=0x4100_0000 + 0x10000 * k, esn0=3.0,
                           freq=float(rng.uniform(-0.01, 0.01)), amp=4096.0, stop=-1, err=[]))
    return bursts


def turns(rng, count):
    """Low Es/N0 and pilot spacings with two or three look-ahead blocks, where the product of
    consecutive pilot blocks decides how many whole turns the frequency makes per spacing."""
    bursts = []
    for k in range(count):
        bursts.append(dict(uw=int(rng.choice([32, 48, 64])), pl=int(rng.choice([1, 4, 8])),
                           pp=int(rng.integers(100, 171)), ndata=int(rng.integers(400, 900)),
                           ch=k % CHANNELS, slot=int(rng.integers(0, UW_SLOTS)), gain=2000,
                           addr=0x4200_0000 + 0x10000 * k, esn0=-0.5,
                           freq=float(rng.uniform(-0.01, 0.01)), amp=4096.0, stop=-1, err=[]))
    return bursts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--seed', type=int, default=2718)
    parser.add_argument('--bursts', type=int, default=48)
    parser.add_argument('--stress', action='store_true',
                        help='short pilot spacing on every channel, for the throughput figure')
    parser.add_argument('--turns', action='store_true',
                        help='low Es/N0 with look-ahead blocks that set the frequency')
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    os.makedirs(args.out, exist_ok=True)
    table = uw_table(rng)
    flat = 0
    for slot in range(UW_SLOTS):
        for k in range(UW_MAX):
            for b in range(2):
                flat |= int(table[slot, k, b]) << (2 * (slot * UW_MAX + k) + b)
    with open(os.path.join(args.out, 'uw.txt'), 'w') as f:
        f.write(f'{flat:0128x}\n')

    if args.stress:
        bursts = stress(rng, args.bursts)
    elif args.turns:
        bursts = turns(rng, args.bursts)
    else:
        bursts = plan(rng, args.bursts)
    fb = open(os.path.join(args.out, 'bursts.txt'), 'w')
    fs = open(os.path.join(args.out, 'syms.txt'), 'w')
    fc = open(os.path.join(args.out, 'exp_car.txt'), 'w')
    fr = open(os.path.join(args.out, 'exp_req.txt'), 'w')
    fw = open(os.path.join(args.out, 'exp_words.txt'), 'w')
    for p in bursts:
        uw_bits = table[p['slot'], :p['uw']]
        zi, zq, err, kinds = burst_symbols(rng, uw_bits, p['ndata'], p['pl'], p['pp'],
                                           p['esn0'], p['amp'], p['freq'], p['err'])
        res = car.carrier(zi, zq, uw_bits, p['ndata'], p['pl'], p['pp'], err)
        data, words, reqs, flags = demap.demap(res.i, res.q, p['gain'], p['addr'], p['ch'],
                                               res.err)
        fb.write(f"{p['ch']} {p['slot']} {p['uw']} {p['pl']} {p['pp']} {p['ndata']} "
                 f"{p['gain']} {p['addr']} {len(zi)} {p['stop']} {len(reqs)} {len(words)}\n")
        for a, b, e in zip(zi, zq, err):
            fs.write(f'{a} {b} {e}\n')
        for n, (a, b, e) in enumerate(zip(res.i, res.q, res.err)):
            fc.write(f'{a} {b} {e} {int(n == p["ndata"] - 1)}\n')
        for r in reqs:
            fr.write(f'{r.addr} {r.beats} {r.pad_bytes} {r.last} {r.first_word}\n')
        for w, e in zip(words, flags):
            fw.write(f'{w:016x} {e}\n')
    for f in (fb, fs, fc, fr, fw):
        f.close()
    print(f'{len(bursts)} bursts written to {args.out}')


if __name__ == '__main__':
    main()
