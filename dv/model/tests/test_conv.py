import numpy as np
import pytest

from wfec_model.channel import awgn_llr, quantize
from wfec_model.conv import ml_decode, path_metric, viterbi_decode
from wfec_model.encode import conv_outputs

RATE3 = [0o557, 0o663, 0o711]
RATE2 = [0o561, 0o753]


def parity(x):
    return bin(x).count('1') & 1


def test_encoder_by_definition():
    rng = np.random.default_rng(1)
    bits = rng.integers(0, 2, 60)
    state = sum(int(bits[60 - i]) << (8 - i) for i in range(1, 9))
    start = state
    expected = []
    for t in range(60):
        reg = int(bits[t]) << 8 | state
        expected += [parity(reg & g) for g in RATE3]
        state = int(bits[t]) << 7 | state >> 1
    assert state == start
    assert conv_outputs(bits, RATE3)[0].tolist() == expected


@pytest.mark.parametrize('polys,k', [(RATE3, 40), (RATE3, 200), (RATE2, 512)])
def test_viterbi_round_trip(polys, k):
    rng = np.random.default_rng(k)
    for _ in range(3):
        bits = rng.integers(0, 2, k)
        cb = conv_outputs(bits, polys)[0]
        x = quantize(awgn_llr(cb, 5.0, 1 / len(polys), rng))
        r = viterbi_decode(x, k, polys, 4)
        assert r.tb_ok == 1
        assert (r.bits == bits).all()


def test_viterbi_against_ml():
    rng = np.random.default_rng(3)
    k = 48
    agree = 0
    for _ in range(12):
        bits = rng.integers(0, 2, k)
        cb = conv_outputs(bits, RATE2)[0]
        x = quantize(awgn_llr(cb, 1.0, 0.5, rng))
        ml_bits, ml_metric = ml_decode(x, k, RATE2)
        assert path_metric(ml_bits, x, RATE2) == ml_metric
        r = viterbi_decode(x, k, RATE2, 4)
        if r.tb_ok:
            assert path_metric(r.bits, x, RATE2) <= ml_metric
            agree += path_metric(r.bits, x, RATE2) == ml_metric
    assert agree >= 8


def test_all_zero_input_ties():
    x = np.zeros(2 * 40, dtype=np.int64)
    r = viterbi_decode(x, 40, RATE2, 1)
    assert r.passes == 1 and r.tb_ok == 1 and r.end_state == 0
    assert not r.bits.any()


def scalar_viterbi(x, k, polys, max_passes):
    rate = len(polys)
    metric = [0] * 256
    for p in range(1, max_passes + 1):
        start = list(range(256))
        survivors = []
        for t in range(k):
            new_metric, new_start, pick = [0] * 256, [0] * 256, [0] * 256
            for nxt in range(256):
                u = nxt >> 7
                cands = []
                for bit in range(2):
                    prev = (nxt & 0x7F) << 1 | bit
                    reg = u << 8 | prev
                    bm = sum(int(x[rate * t + j]) for j, g in enumerate(polys)
                             if parity(reg & g) == 0)
                    cands.append(metric[prev] + bm)
                bit = 0 if cands[0] >= cands[1] else 1
                new_metric[nxt] = cands[bit]
                new_start[nxt] = start[(nxt & 0x7F) << 1 | bit]
                pick[nxt] = bit
            metric, start = new_metric, new_start
            survivors.append(pick)
        best = max(range(256), key=lambda s: (metric[s], -s))
        if start[best] == best:
            end, ok = best, 1
            break
        if p == max_passes:
            biting = [s for s in range(256) if start[s] == s]
            if biting:
                end, ok = max(biting, key=lambda s: (metric[s], -s)), 1
            else:
                end, ok = best, 0
    bits, state = [0] * k, end
    for t in range(k - 1, -1, -1):
        bits[t] = state >> 7
        state = (state & 0x7F) << 1 | survivors[t][state]
    return bits, ok, p, end


def test_viterbi_matches_scalar():
    rng = np.random.default_rng(8)
    outcomes = set()
    for trial in range(16):
        polys = RATE2 if trial % 2 else RATE3
        k = 40
        bits = rng.integers(0, 2, k)
        cb = conv_outputs(bits, polys)[0]
        x = quantize(awgn_llr(cb, -3.0, 1 / len(polys), rng))
        passes = 1 + trial % 4
        r = viterbi_decode(x, k, polys, passes)
        ref = scalar_viterbi(x, k, polys, passes)
        assert r.bits.tolist() == ref[0]
        assert (r.tb_ok, r.passes, r.end_state) == ref[1:]
        outcomes.add((r.passes == passes, r.tb_ok))
    assert len(outcomes) >= 2
