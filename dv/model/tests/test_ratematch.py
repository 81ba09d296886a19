import numpy as np

from wfec_model.params import conv_ncb, turbo_sizes
from wfec_model.ratematch import (dematch, llr_from_bytes, llr_to_bytes,
                                  pack_bits, turbo_split, unpack_bits)


def test_sizes():
    assert turbo_sizes(40) == (48, 8, 12, 136)
    assert turbo_sizes(100)[:2] == (128, 28)
    assert turbo_sizes(1658) == (1664, 6, 416, 4986)
    assert turbo_sizes(6144) == (6144, 0, 1536, 18432)
    assert conv_ncb(100, 0) == 200 and conv_ncb(100, 1) == 300


def test_llr_bytes():
    raw = bytes([0x00, 0x1F, 0x20, 0xE0, 0xE1, 0xDF, 0x3F, 0xC1, 0x40, 0x9E])
    assert llr_from_bytes(raw).tolist() == [0, 31, -31, -31, -31, 31, -1, 1,
                                            0, 30]
    assert llr_to_bytes([-31, -1, 0, 31]) == bytes([0xE1, 0xFF, 0x00, 0x1F])


def test_sequential_saturation():
    assert dematch([31, 0, 31, 0, -20, 0], 0, 2).tolist() == [11, 0]
    assert dematch([-31, -31, 25], 0, 1).tolist() == [-6]
    buffer = dematch([20, 5, -7, 3, 20, -30, 9], 2, 4)
    assert buffer.tolist() == [2, 3, 31, -25]


def test_punctured_positions_are_zero():
    assert dematch([7, -8, 9], 4, 6).tolist() == [9, 0, 0, 0, 7, -8]


def test_harq_start_values():
    assert dematch([3, 4], 1, 4, harq=[5, -31, 30, 0]).tolist() == [5, -28,
                                                                    31, 0]


def test_turbo_positions_and_filler():
    kn, f, _, ncb = turbo_sizes(40)
    buffer = dematch([-5, 6, 7, 11, 12], ncb - 1, ncb)
    ys, y1, y2 = turbo_split(buffer, kn, f)
    assert (ys[:f] == 31).all()
    assert ys[8] == 6 and ys[9] == 7 and ys[10] == 11 and ys[11] == 12
    assert y2[47] == -5
    assert np.count_nonzero(ys[f:]) == 4 and np.count_nonzero(y1) == 0
    buffer = np.zeros(ncb, dtype=np.int64)
    buffer[kn - f + 6] = 9
    buffer[kn - f + 7] = -9
    ys, y1, y2 = turbo_split(buffer, kn, f)
    assert y1[3] == 9 and y2[3] == -9


def test_bit_packing():
    bits = [1, 0, 1, 1, 0, 0, 0, 0, 1, 1, 1]
    assert pack_bits(bits) == bytes([0x0D, 0x07])
    unpacked = unpack_bits(bytes([0x0D, 0xFF]), 11)
    assert unpacked.tolist() == bits[:8] + [1, 1, 1]
