import numpy as np
import pytest

from wfec_model.crc import crc_append, crc_pass, crc_register
from wfec_model.params import arp_check, interleaver, pick_arp, turbo_sizes


@pytest.mark.parametrize('k', [40, 41, 100, 333, 1658, 4000, 6143, 6144])
def test_interleaver_is_permutation(k):
    kn = turbo_sizes(k)[0]
    rng = np.random.default_rng(k)
    for _ in range(20):
        p0, q = pick_arp(kn, rng)
        assert arp_check(kn, p0, q) == 0
        pi = interleaver(kn, p0, q)
        assert np.array_equal(np.sort(pi), np.arange(kn))


def test_interleaver_banks():
    kn = 1664
    m = kn // 4
    p0, q = pick_arp(kn, np.random.default_rng(9))
    pi = interleaver(kn, p0, q)
    for t in range(m):
        steps = pi[np.arange(4) * m + t]
        assert len(set(steps // m)) == 4
        assert len(set(steps % m)) == 1
        assert steps[0] % m == (p0 * t + q[t % 4]) % m


def test_arp_rejections():
    assert arp_check(1664, 2, [0, 1, 2, 3]) == 10
    assert arp_check(1664, 1665, [0, 1, 2, 3]) == 10
    assert arp_check(1664, 13, [0, 1, 2, 3]) == 11
    assert arp_check(1664, 1, [0, 1, 2, 1664]) == 12
    assert arp_check(1664, 1, [0, 3, 2, 1]) == 13
    assert arp_check(1664, 1, [0, 0, 0, 0]) == 0
    assert arp_check(1664, 3, [0, 1, 2, 3]) == 13
    assert arp_check(1664, 3, [0, 0, 0, 0]) == 0


@pytest.mark.parametrize('length,poly', [(16, 0x1021), (24, 0x864CFB),
                                         (24, 0x800063)])
def test_crc_append_passes(length, poly):
    rng = np.random.default_rng(length)
    bits = rng.integers(0, 2, (50, 300))
    coded = crc_append(bits, length, poly)
    assert crc_pass(coded, length, poly).all()
    flipped = coded.copy()
    flipped[np.arange(50), rng.integers(0, coded.shape[1], 50)] ^= 1
    assert not crc_pass(flipped, length, poly).any()


def test_crc_register_by_hand():
    # ones start: bit 0 gives f = 1, so the register becomes 0b1110 ^ poly
    assert crc_register([0], 4, 0b0011) == 0b1101
    assert crc_register([1], 4, 0b0011) == 0b1110
    assert not crc_pass(np.zeros(200, dtype=np.int64), 24, 0x864CFB)
