#!/usr/bin/env python3
"""Write Viterbi decoder jobs with expected results from wfec_model."""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from wfec_model.conv import viterbi_decode  # noqa: E402
from wfec_model.encode import conv_outputs  # noqa: E402
from wfec_model.ratematch import pack_bits  # noqa: E402

LLR_MAX = 31
RATE2_SETS = ((0o561, 0o753), (0o515, 0o677), (0o457, 0o755))
RATE3_SETS = ((0o557, 0o663, 0o711), (0o575, 0o623, 0o727))

# per job disturbance, with its argument
MODE_NONE = 0
MODE_LLR_ERR = 1
MODE_LLR_ERR_UNUSED = 2
MODE_EXEC_FLUSH = 3
MODE_SURV_INJECT = 4
MODE_WB_BUS_ERR = 5
MODE_WB_FLUSH = 6

ERR_NONE = 0
ERR_BUS = 1
ERR_PARITY = 2
GRP_SURVIVOR = 7
CLI_OUT = 4


def noisy_llrs(rng, bits, polys, amplitude, sigma):
    code = conv_outputs(bits, polys)[0]
    clean = np.where(code == 0, amplitude, -amplitude)
    noisy = np.rint(clean + rng.normal(0.0, sigma, clean.shape))
    return np.clip(noisy, -LLR_MAX, LLR_MAX).astype(np.int64)


class Writer:

    def __init__(self):
        self.lines = []
        self.count = 0

    def job(self, k, polys, max_iter, llr, mode=MODE_NONE, arg=0, exp=None):
        rate3 = len(polys) == 3
        g = list(polys) + [0] * (3 - len(polys))
        r = viterbi_decode(llr, k, list(polys), max_iter)
        data = pack_bits(r.bits)
        err, detail = exp if exp is not None else (ERR_NONE, 0)
        self.lines.append(
            f"job {k} {int(rate3)} {g[0]} {g[1]} {g[2]} {max_iter} {mode} {arg} "
            f"{err} {detail} {r.passes} {r.tb_ok}")
        self.lines.append(" ".join(str(int(v)) for v in llr[:len(polys) * k]))
        self.lines.append(" ".join(f"{b:02x}" for b in data))
        self.count += 1
        return r

    def write(self, path):
        text = f"{self.count}\n" + "\n".join(self.lines) + "\n"
        pathlib.Path(path).write_text(text)


def polys_for(rng, rate3):
    sets = RATE3_SETS if rate3 else RATE2_SETS
    return sets[rng.integers(len(sets))]


def random_polys(rng, rate3):
    return tuple(int(v) for v in rng.integers(1, 512, 3 if rate3 else 2))


def non_biting_llrs(rng, k, polys, max_iter):
    """Pure noise until the model finds no biting state after the last pass."""
    for _ in range(2000):
        llr = rng.integers(-LLR_MAX, LLR_MAX + 1, len(polys) * k)
        r = viterbi_decode(llr, k, list(polys), max_iter)
        if r.tb_ok == 0:
            return llr
    raise RuntimeError("no non-biting block found")


def fallback_llrs(rng, k, polys, max_iter):
    """A block where the best state never bites but another state does."""
    for _ in range(2000):
        llr = rng.integers(-LLR_MAX, LLR_MAX + 1, len(polys) * k)
        r = viterbi_decode(llr, k, list(polys), max_iter)
        if r.tb_ok == 1 and r.passes == max_iter:
            best_bites = viterbi_decode(llr, k, list(polys), max_iter + 1).passes <= max_iter
            if not best_bites:
                return llr
    raise RuntimeError("no fallback block found")


def late_biting_llrs(rng, k, polys, passes):
    """A noisy block whose best survivor bites first in the given pass."""
    for _ in range(2000):
        bits = rng.integers(0, 2, k)
        amplitude = int(rng.integers(2, 8))
        sigma = float(rng.choice([6.0, 9.0, 12.0]))
        llr = noisy_llrs(rng, bits, polys, amplitude, sigma)
        if viterbi_decode(llr, k, list(polys), passes + 1).passes == passes:
            return llr
    raise RuntimeError(f"no block found that bites first in pass {passes}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--random", type=int, default=24)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    w = Writer()

    # structured blocks
    for k in (40, 512):
        for rate3 in (False, True):
            polys = RATE3_SETS[0] if rate3 else RATE2_SETS[0]
            n = (3 if rate3 else 2) * k
            w.job(k, polys, 4, np.zeros(n, dtype=np.int64))
            w.job(k, polys, 4, np.full(n, LLR_MAX, dtype=np.int64))
            w.job(k, polys, 2, np.full(n, -LLR_MAX, dtype=np.int64))
            bits = rng.integers(0, 2, k)
            w.job(k, polys, 1, noisy_llrs(rng, bits, polys, 12, 1.0))
            w.job(k, polys, 4, noisy_llrs(rng, bits, polys, 6, 9.0))
            # no state at all bites is common only for short blocks
            w.job(40, polys, 3, non_biting_llrs(rng, 40, polys, 3))
            w.job(k, polys, 2, fallback_llrs(rng, k, polys, 2))

    # extreme values in every pattern, the largest acs differences
    for rate3 in (False, True):
        polys = RATE3_SETS[1] if rate3 else RATE2_SETS[1]
        n = (3 if rate3 else 2) * 512
        w.job(512, polys, 4, rng.choice([-LLR_MAX, LLR_MAX], n))

    # random sizes, generators, passes and noise
    for _ in range(args.random):
        rate3 = bool(rng.integers(2))
        k = int(rng.choice([40, 512, int(rng.integers(40, 513))]))
        polys = random_polys(rng, rate3) if rng.random() < 0.3 else polys_for(rng, rate3)
        bits = rng.integers(0, 2, k)
        sigma = float(rng.choice([0.5, 4.0, 8.0, 14.0]))
        amp = int(rng.integers(2, 20))
        w.job(k, polys, int(rng.integers(1, 5)), noisy_llrs(rng, bits, polys, amp, sigma))

    # errors and stops, each followed by a clean job
    polys = RATE2_SETS[0]
    k = 200
    bits = rng.integers(0, 2, k)
    llr = noisy_llrs(rng, bits, polys, 10, 3.0)
    # consumed sys entry at step 77, then p1 entry at step 199
    w.job(k, polys, 2, llr, MODE_LLR_ERR, 0 * 1024 + 77, (ERR_PARITY, 1))
    w.job(k, polys, 2, llr)
    w.job(k, polys, 2, llr, MODE_LLR_ERR, 1 * 1024 + 199, (ERR_PARITY, 2))
    # p2 at rate 1/2 and addresses past K are never consumed
    w.job(k, polys, 2, llr, MODE_LLR_ERR_UNUSED, 2 * 1024 + 5)
    w.job(k, polys, 2, llr, MODE_LLR_ERR_UNUSED, 0 * 1024 + 203)
    polys3 = RATE3_SETS[0]
    llr3 = noisy_llrs(rng, bits, polys3, 10, 3.0)
    w.job(k, polys3, 1, llr3, MODE_LLR_ERR, 2 * 1024 + 0, (ERR_PARITY, 3))
    w.job(k, polys3, 3, llr3, MODE_EXEC_FLUSH, 700)
    w.job(k, polys3, 3, llr3, MODE_EXEC_FLUSH, 5)
    w.job(k, polys3, 3, llr3)

    # the injected survivor word is the first one written, address 0 of step 0; a single
    # pass consumes it only when the traceback passes group 0 there, u(K-1) = u(K-2) = 0
    for want in (True, False):
        for _ in range(200):
            b = rng.integers(0, 2, k)
            l2 = noisy_llrs(rng, b, polys, 12, 0.5)
            r = viterbi_decode(l2, k, list(polys), 1)
            consumed = r.bits[k - 1] == 0 and r.bits[k - 2] == 0
            if r.passes == 1 and consumed == want:
                exp = (ERR_PARITY, GRP_SURVIVOR) if want else None
                w.job(k, polys, 1, l2, MODE_SURV_INJECT, 0, exp)
                break
        else:
            raise RuntimeError("no survivor injection case found")
    # later passes rewrite the injected word
    for _ in range(200):
        l2 = rng.integers(-LLR_MAX, LLR_MAX + 1, 2 * 40)
        r = viterbi_decode(l2, 40, list(polys), 4)
        if r.passes >= 2:
            w.job(40, polys, 4, l2, MODE_SURV_INJECT, 0)
            break

    w.job(k, polys, 2, llr, MODE_WB_BUS_ERR, 2, (ERR_BUS, CLI_OUT | 2 << 4))
    w.job(k, polys, 2, llr, MODE_WB_FLUSH, 3)
    w.job(k, polys, 2, llr)

    # best survivor bites first in pass 3, then in pass 4; a separate stream leaves
    # the jobs above unchanged
    late = np.random.default_rng([args.seed, 3])
    for passes in (3, 4):
        w.job(40, RATE2_SETS[0], 4, late_biting_llrs(late, 40, RATE2_SETS[0], passes))

    w.write(args.out)


if __name__ == "__main__":
    main()
