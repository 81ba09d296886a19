import numpy as np

from floor_turbo import (E, K, P0, Q, frame, generator_rows, genie_decisions,
                         light_words, model_decode, transmitted,
                         unprotected_bits)
from wfec_model.channel import LLR_SCALE
from wfec_model.encode import rate_match, turbo_circular_buffer
from wfec_model.params import arp_check, interleaver, pick_arp, turbo_sizes

PAIRS = [(172, 249), (177, 184), (189, 196), (201, 208), (213, 220),
         (225, 232), (237, 244)]


def sent_word(bits, e=E):
    return rate_match(turbo_circular_buffer(bits, K, P0, list(Q)), 0, e)[0]


def test_arp_set_is_legal():
    kn, _, m, _ = turbo_sizes(K)
    assert (kn, m) == (256, 64)
    assert arp_check(kn, P0, list(Q)) == 0
    pi = interleaver(kn, P0, list(Q))
    assert sorted(pi) == list(range(kn))
    for t in range(m):
        assert len({int(pi[s * m + t]) // m for s in range(4)}) == 4


def test_encoder_matches_specification():
    rng = np.random.default_rng(11)
    for rv_start, e in ((0, E), (0, 768), (500, 900)):
        bits = rng.integers(0, 2, K)
        expected = transmitted(bits, K, P0, Q, rv_start, e)
        cb = turbo_circular_buffer(bits, K, P0, list(Q))
        assert list(rate_match(cb, rv_start, e)[0]) == expected


def test_tail_steps_carry_no_parity():
    weak = unprotected_bits(K, P0, Q, 0, E)
    assert len(weak) == 28
    assert min(weak) == 172

    # input weights 1 and 2: seven words of weight 2, nothing else below 3
    rows = generator_rows(K, P0, Q, 0, E)
    light = light_words(rows, 6)
    assert [pair for weight, pair in light if weight == 2] == PAIRS
    assert all(set(pair) <= set(weak) for pair in PAIRS)
    assert min(rows.sum(axis=1)) >= 195

    # without puncturing the same interleaver has no such words
    assert light_words(generator_rows(K, P0, Q, 0, 768), 29) == []


def test_other_arp_sets_share_the_floor():
    kn = turbo_sizes(K)[0]
    for seed in (0, 1):
        p0, q = pick_arp(kn, np.random.default_rng(seed))
        assert len(unprotected_bits(K, p0, q, 0, E)) >= 27
        rows = generator_rows(K, p0, q, 0, E)
        assert light_words(rows, 2)


def test_decoded_word_is_a_closer_codeword():
    bits, word, llr, quantized = frame(23, 0, 2, 8.0)
    for iterations in (4, 8, 15):
        decoded = model_decode(quantized, iterations, 2)[0]
        assert list(np.flatnonzero(decoded != bits)) == [225, 232]

    # the decoded block is a codeword two bits from the sent one, and the
    # channel values favour it
    other = sent_word(decoded)
    differ = np.flatnonzero(other != word)
    assert list(differ) == [225, 232]
    sign = 1 - 2 * word[differ]
    assert (llr[differ] * sign).sum() < 0
    assert (quantized[differ] * sign).sum() < 0


def test_single_wrong_bit_is_a_near_tie():
    bits, word, llr, quantized = frame(952, 1, 1, 8.0)
    for iterations in (4, 8, 15):
        decoded = model_decode(quantized, iterations, 1)[0]
        assert list(np.flatnonzero(decoded != bits)) == [220]
    assert (sent_word(decoded) != word).sum() == 198

    # exact decoding of the unprotected bits, every other bit given
    rows = generator_rows(K, P0, Q, 0, E)
    weak = unprotected_bits(K, P0, Q, 0, E)
    _, ml_flips, llrs = genie_decisions(rows, word, quantized / LLR_SCALE,
                                        weak, only=[220])
    assert ml_flips == [213, 220]
    assert -0.1 < llrs[220] < 0
    _, ml_flips, llrs = genie_decisions(rows, word, llr, weak, only=[220])
    assert ml_flips == []
    assert 0 < llrs[220] < 0.1
