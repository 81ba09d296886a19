#!/usr/bin/env python3
"""Cases for the front-end unit test, expected values from wfec_dmd_model."""
import argparse
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from wfec_dmd_model import frontend, mfilter, sbuf  # noqa: E402
from wfec_dmd_model.sizes import CHANNELS, COEF_SETS, LOAD_FRAC, MF_COEFS  # noqa: E402

GRP_MF = 1
GRP_SBUF = 2


def load_ok(rates):
    return sum(-(-(1 << LOAD_FRAC) // r) for r in rates) <= 1 << LOAD_FRAC


def random_mix(rng, count, r_max):
    while True:
        rates = [int(rng.integers(4, r_max + 1)) for _ in range(count)]
        if load_ok(rates):
            return rates


def gain_for(rng, r):
    # about unity from input to output, sometimes hot enough to saturate
    mantissa = int(rng.integers(512, 2048))
    shift = round(4 * math.log2(r) + 3 + math.log2(mantissa) - 10) - int(rng.integers(0, 3))
    return (min(max(shift, 0), 31) << 11) | mantissa


def coefficient_sets(rng):
    sets = []
    k = np.arange(32) - 15.5
    for s in range(COEF_SETS):
        if s < COEF_SETS - 1:
            width = 2.0 + s
            taps = np.sinc(k / width) * np.hamming(32)
            taps = taps / taps.sum() * 32768 * (1.5 if s == 1 else 1.0)
            h = np.round(taps[:MF_COEFS]).astype(np.int64)
        else:
            h = rng.integers(-32768, 32768, MF_COEFS)
        sets.append([int(v) for v in np.clip(h, -32768, 32767)])
    return sets


def input_samples(rng, cycles, amplitude):
    t = np.arange(cycles)
    signal = np.zeros(cycles, dtype=complex)
    for _ in range(4):
        f = rng.uniform(-0.5, 0.5)
        signal += rng.uniform(0.1, 0.3) * amplitude * np.exp(2j * np.pi * (f * t + rng.uniform()))
    signal += rng.normal(0, 0.2 * amplitude, cycles) + 1j * rng.normal(0, 0.2 * amplitude, cycles)
    xi = np.clip(np.round(signal.real), -2048, 2047).astype(np.int64)
    xq = np.clip(np.round(signal.imag), -2048, 2047).astype(np.int64)
    return xi, xq


def make_case(rng, name, cycles, rates, valid_prob, amplitude, windows, nco_changes, injects, holds,
              resets=()):
    channels = len(rates)
    config = {
        "r": [4] * CHANNELS,
        "gain": [0] * CHANNELS,
        "cset": [0] * CHANNELS,
        "nco": [0] * CHANNELS,
    }
    for c in range(channels):
        config["r"][c] = rates[c]
        config["gain"][c] = gain_for(rng, rates[c])
        config["cset"][c] = int(rng.integers(0, COEF_SETS))
        config["nco"][c] = int(rng.integers(0, 1 << 32))
    coefs = coefficient_sets(rng)

    valid = rng.random(cycles) < valid_prob
    valid[-200:] = False
    xi, xq = input_samples(rng, cycles, amplitude)
    return finish_case(name, cycles, rates, config, coefs, valid, xi, xq, windows, nco_changes,
                       injects, holds, resets)


def finish_case(name, cycles, rates, config, coefs, valid, xi, xq, windows, nco_changes, injects,
                holds, resets=()):
    enable = np.zeros((cycles, CHANNELS), dtype=bool)
    for c, spans in windows.items():
        for rise, fall in spans:
            enable[rise:fall, c] = True

    # a reset ends every run and the enables held high restart after it
    for start, length in resets:
        for c, spans in windows.items():
            split = []
            for rise, fall in spans:
                if rise < start < fall:
                    split += [(rise, start), (start + length, fall)]
                else:
                    split.append((rise, fall))
            windows[c] = split

    # frequency word seen in each cycle
    nco = np.tile(np.array(config["nco"], dtype=np.int64), (cycles, 1))
    for cycle, c, word in sorted(nco_changes):
        nco[cycle:, c] = word

    expect = []
    counts = []
    overruns = []
    for c, spans in windows.items():
        for epoch, (rise, fall) in enumerate(spans):
            taken = np.nonzero(valid[rise:fall])[0] + rise
            yi, yq = frontend.front_end(xi[taken], xq[taken], nco[taken, c], rates[c], config["gain"][c])
            bi, bq = mfilter.filter_channel(yi, yq, coefs[config["cset"][c]])
            complete = fall >= cycles - 1
            counts.append((c, epoch, len(bi), int(complete)))
            for n in range(len(bi)):
                expect.append((c, epoch, n, int(bi[n]), int(bq[n])))
            if c in holds:
                for word in range(len(bi) // 4):
                    if sbuf.overrun(4 * word, holds[c]):
                        overruns.append((c, epoch, 4 * word))

    return {
        "name": name,
        "cycles": cycles,
        "config": config,
        "coefs": coefs,
        "valid": valid,
        "xi": xi,
        "xq": xq,
        "enable": enable,
        "nco_changes": nco_changes,
        "injects": injects,
        "resets": list(resets),
        "holds": holds,
        "expect": expect,
        "counts": counts,
        "overruns": overruns,
    }


def saturation_case():
    """Full-scale DC on channel 0 with the filter gain just above one.

    The two newest taps sum to 32769, so while the older taps still see the start-up zeros each
    output rounds to exactly 32768 and must saturate to 32767.
    """
    cycles = 3000
    config = {"r": [4] * CHANNELS, "gain": [0] * CHANNELS, "cset": [0] * CHANNELS,
              "nco": [0] * CHANNELS}
    config["gain"][0] = (4 << 11) | 2047
    coefs = [[16385, 16384] + [0] * (MF_COEFS - 2)] + [[0] * MF_COEFS] * (COEF_SETS - 1)
    valid = np.ones(cycles, dtype=bool)
    valid[-200:] = False
    xi = np.full(cycles, 2047, dtype=np.int64)
    xq = np.zeros(cycles, dtype=np.int64)
    return finish_case("mf_saturate", cycles, [4], config, coefs, valid, xi, xq,
                       all_on(1, cycles), [], [], {})


def write_case(case, folder):
    folder.mkdir(parents=True, exist_ok=True)
    config = case["config"]
    with open(folder / "config.txt", "w") as f:
        f.write(f"{case['cycles']}\n")
        for c in range(CHANNELS):
            hold = case["holds"].get(c)
            f.write(f"{config['r'][c]} {config['gain'][c]} {config['cset'][c]} {config['nco'][c]} "
                    f"{0 if hold is None else 1} {0 if hold is None else hold}\n")
        for s in range(COEF_SETS):
            f.write(" ".join(str(v & 0xFFFF) for v in case["coefs"][s]) + "\n")
    with open(folder / "stim.txt", "w") as f:
        for t in range(case["cycles"]):
            mask = int(sum(1 << c for c in range(CHANNELS) if case["enable"][t, c]))
            f.write(f"{int(case['valid'][t])} {int(case['xi'][t]) & 0xFFF} {int(case['xq'][t]) & 0xFFF} {mask}\n")
    events = [(cycle, 0, c, word) for cycle, c, word in case["nco_changes"]]
    events += [(cycle, 1, group, 0) for cycle, group in case["injects"]]
    events += [(cycle, 2, length, 0) for cycle, length in case["resets"]]
    with open(folder / "events.txt", "w") as f:
        for cycle, kind, a, b in sorted(events):
            f.write(f"{kind} {cycle} {a} {b}\n")
        f.write("9 0 0 0\n")
    with open(folder / "expect.txt", "w") as f:
        f.write(f"{len(case['expect'])}\n")
        for c, epoch, n, i, q in case["expect"]:
            f.write(f"{c} {epoch} {n} {i & 0xFFFF} {q & 0xFFFF}\n")
    with open(folder / "counts.txt", "w") as f:
        f.write(f"{len(case['counts'])}\n")
        for row in case["counts"]:
            f.write(" ".join(str(v) for v in row) + "\n")
    with open(folder / "overruns.txt", "w") as f:
        f.write(f"{len(case['overruns'])}\n")
        for row in case["overruns"]:
            f.write(" ".join(str(v) for v in row) + "\n")


def all_on(channels, cycles, start=5, stagger=0):
    return {c: [(start + c * stagger, cycles)] for c in range(channels)}


def build_cases(seed):
    rng = np.random.default_rng(seed)
    cases = []

    # full load, every cycle valid
    cases.append(make_case(rng, "r4_x4_full", 24000, [4, 4, 4, 4], 1.0, 1500,
                           all_on(4, 24000), [], [(6000, GRP_MF), (9000, GRP_SBUF)], {}))
    cases.append(make_case(rng, "r8_x8_full", 24000, [8] * 8, 1.0, 1500,
                           all_on(8, 24000, stagger=3), [(8000, 3, 0x0100_0000)], [], {2: 700}))

    # the review's uneven mix, with gaps
    cases.append(make_case(rng, "r4_r28_gaps", 30000, [4] + [28] * 7, 0.8, 1800,
                           all_on(8, 30000, stagger=11), [], [(12000, GRP_MF)], {0: 300}))

    # random mixes with slow channels, restarts and frequency changes
    for k in range(4):
        rates = random_mix(rng, 8, 256 if k % 2 else 40)
        cycles = 40000
        windows = all_on(8, cycles, stagger=int(rng.integers(0, 50)))
        victim = int(rng.integers(0, 8))
        fall = int(rng.integers(8000, 15000))
        windows[victim] = [(windows[victim][0][0], fall), (fall + int(rng.integers(1, 4)), cycles)]
        changes = [(int(rng.integers(100, cycles - 300)), int(rng.integers(0, 8)), int(rng.integers(0, 1 << 32)))
                   for _ in range(6)]
        injects = [(int(rng.integers(2000, 30000)), GRP_MF), (int(rng.integers(2000, 30000)), GRP_SBUF)]
        holds = {int(rng.integers(0, 8)): int(rng.integers(0, 200))}
        valid_prob = 1.0 if k == 0 else float(rng.uniform(0.5, 1.0))
        cases.append(make_case(rng, f"mix{k}", cycles, rates, valid_prob, 2047 if k == 3 else 1200,
                               windows, changes, injects, holds))
    # reset in mid-traffic, with the enables left high
    cases.append(make_case(rng, "reset_mid", 30000, [4, 8, 16, 32, 64, 5], 0.9, 1500,
                           all_on(6, 30000, stagger=7), [], [], {1: 40}, resets=[(14000, 3)]))
    cases.append(saturation_case())
    return cases


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()
    cases = build_cases(args.seed)
    with open(args.out / "cases.txt", "w") as f:
        for case in cases:
            write_case(case, args.out / case["name"])
            f.write(f"{case['name']}\n")


if __name__ == "__main__":
    main()
