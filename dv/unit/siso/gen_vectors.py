#!/usr/bin/env python3
"""Write SISO half-iteration vectors with expected results from wfec_model."""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from wfec_model.turbo import siso_half_iteration  # noqa: E402

LANES = 4
LLR_MAX = 31
EXT_MAX = 63

# per half-iteration options
NO_FLUSH = -1
INJECT_NONE = 0
INJECT_STORE = 1
INJECT_BOUND = 2
INJECT_STORE_LATE = 3


def draw_inputs(rng, m, kind):
    n = LANES * m
    if kind == "random":
        sys_ = rng.integers(-LLR_MAX, LLR_MAX + 1, n)
        par = rng.integers(-LLR_MAX, LLR_MAX + 1, n)
        apri = rng.integers(-EXT_MAX, EXT_MAX + 1, n)
    elif kind == "high":
        sys_ = np.full(n, LLR_MAX)
        par = np.full(n, LLR_MAX)
        apri = np.full(n, EXT_MAX)
    elif kind == "low":
        sys_ = np.full(n, -LLR_MAX)
        par = np.full(n, -LLR_MAX)
        apri = np.full(n, -EXT_MAX)
    elif kind == "zero":
        sys_ = np.zeros(n, dtype=np.int64)
        par = np.zeros(n, dtype=np.int64)
        apri = np.zeros(n, dtype=np.int64)
    elif kind == "edges":
        sys_ = rng.choice([-LLR_MAX, LLR_MAX], n)
        par = rng.choice([-LLR_MAX, LLR_MAX], n)
        apri = rng.choice([-EXT_MAX, EXT_MAX], n)
    else:
        raise ValueError(kind)
    return (np.asarray(sys_, dtype=np.int64), np.asarray(par, dtype=np.int64),
            np.asarray(apri, dtype=np.int64))


class Writer:

    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.count = 0

    def job(self, m, plan):
        """plan: list of (kind, gaps, flush_at, inject); decoders alternate."""
        states = [None, None]
        perr_next = [False, False]
        for h, (kind, gaps, flush_at, inject) in enumerate(plan):
            dec = h % 2
            first = h < 2
            sys_, par, apri = draw_inputs(self.rng, m, kind)
            if h == 0:
                apri[:] = 0
            expect_perr = (inject in (INJECT_STORE, INJECT_STORE_LATE)
                           or (perr_next[dec] and not first))
            perr_next[dec] = False
            extr, hard, new_state = siso_half_iteration(
                sys_, par, apri, m, states[dec], first)
            banks = (np.arange(m)[:, None] + np.arange(LANES)[None, :]) % LANES
            if dec:
                banks = np.array([self.rng.permutation(LANES) for _ in range(m)])
            self.lines.append(
                f"H {dec} {int(first)} {m} {gaps} {flush_at} {inject} {int(expect_perr)}")
            for t in range(m):
                i = np.arange(LANES) * m + t
                fields = list(sys_[i]) + list(par[i]) + list(apri[i]) + [t] + list(banks[t])
                self.lines.append(" ".join(str(int(v)) for v in fields))
            for t in range(m):
                i = np.arange(LANES) * m + t
                fields = list(extr[i]) + list(hard[i])
                self.lines.append(" ".join(str(int(v)) for v in fields))
            self.count += 1
            if flush_at != NO_FLUSH:
                return
            states[dec] = new_state
            if inject == INJECT_BOUND:
                perr_next[dec] = True

    def save(self, path):
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text("\n".join(self.lines + ["E"]) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path,
                        default=ROOT / "build" / "siso" / "vectors.txt")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    out = Writer(rng)
    full = ("random", 0, NO_FLUSH, INJECT_NONE)
    gappy = ("random", 1, NO_FLUSH, INJECT_NONE)

    for m in (12, 64, 68, 416):
        out.job(m, [full, full, full, gappy, gappy, full, full, full])
    for m in (64, 68, 416):
        for kind in ("high", "low", "zero", "edges"):
            out.job(m, [(kind, 0, NO_FLUSH, INJECT_NONE)] * 6)
    out.job(12, [(kind, 0, NO_FLUSH, INJECT_NONE) for kind in
                 ("edges", "high", "low", "zero", "edges", "random")])

    # flush mid-way, then a fresh job
    out.job(68, [full, full, ("random", 0, 40, INJECT_NONE)])
    out.job(64, [full, ("random", 1, 3, INJECT_NONE)])
    out.job(416, [full, full, full])

    # parity injection in the window store and in the boundary RAM
    out.job(64, [full, ("random", 0, NO_FLUSH, INJECT_STORE), full])
    out.job(416, [("random", 0, NO_FLUSH, INJECT_BOUND), full, full, full])

    # the upper half of the window store, with bubbles, in the last half-iteration of a job,
    # then a fresh job
    out.job(68, [full, full, ("random", 1, NO_FLUSH, INJECT_STORE_LATE)])
    out.job(68, [full, full, full])

    out.save(args.out)
    print(f"{out.count} half-iterations written to {args.out}")


if __name__ == "__main__":
    main()
