import numpy as np
import pytest

from accuracy_viterbi import (BOUND_SLACK, K, TARGET_FER, backward_bound,
                              biting_paths, branch_table, crossing,
                              forward_bound, ml_exhaustive, ml_search)
from wfec_model.channel import awgn_llr, quantize
from wfec_model.conv import ml_decode, path_metric
from wfec_model.stimulus import conv_codeword

RATE2 = (0o561, 0o753)
RATE3 = (0o557, 0o663, 0o711)


def channel(polys, ebn0_db, frames, seed):
    rng = np.random.default_rng(seed)
    bits = rng.integers(0, 2, (frames, K))
    ncb = len(polys) * K
    return bits, awgn_llr(conv_codeword(bits, polys, 0, ncb), ebn0_db,
                          K / ncb, rng)


@pytest.mark.parametrize('polys', [RATE2, RATE3])
def test_exhaustive_matches_conv_ml_decode(polys):
    # coarse integer LLRs, so equal metrics and the tie rules are exercised
    _, llr = channel(polys, 0.0, 8, 11)
    x = quantize(llr, 0.5)
    x[0] = 0
    bits = ml_exhaustive(x.astype(np.float64), polys)
    assert (ml_search(x.astype(np.float64), polys)[0] == bits).all()
    for f in range(len(x)):
        ref_bits, ref_metric = ml_decode(x[f], K, list(polys))
        assert (bits[f] == ref_bits).all()
        assert path_metric(bits[f], x[f], list(polys)) == ref_metric


@pytest.mark.parametrize('polys,ebn0_db', [(RATE2, -2.0), (RATE2, 1.0),
                                           (RATE3, -2.0), (RATE3, 1.0)])
def test_search_matches_exhaustive(polys, ebn0_db):
    _, llr = channel(polys, ebn0_db, 24, 12)
    bits, tried = ml_search(llr, polys)
    assert (bits == ml_exhaustive(llr, polys)).all()
    assert tried.min() >= 4 and tried.max() <= 256


def test_bounds_hold_for_every_start():
    _, llr = channel(RATE2, 0.0, 4, 13)
    table = branch_table(llr, RATE2)
    frames = np.arange(len(llr))
    start = np.tile(np.arange(256), (len(llr), 1))
    closing, _ = biting_paths(table, frames, start)
    for bound in (forward_bound(table), backward_bound(table)):
        assert (closing <= bound.T + BOUND_SLACK).all()


def test_search_decodes_clean_frames():
    bits, llr = channel(RATE3, 8.0, 16, 14)
    assert (ml_search(llr, RATE3)[0] == bits).all()


def test_crossing():
    frames = 1000
    points = [(1.0, 100), (1.5, 20), (2.0, 1)]
    x = crossing(points, frames)
    expected = 1.5 + 0.5 * (np.log10(0.02) - np.log10(TARGET_FER)) / (
        np.log10(0.02) - np.log10(0.001))
    assert x == pytest.approx(expected)
    assert crossing([(1.0, 100), (1.5, 50)], frames) is None
    assert crossing([(1.0, 100), (1.5, 0)], frames) == pytest.approx(
        1.0 + 0.5 / (-1 - np.log10(0.0005)))
