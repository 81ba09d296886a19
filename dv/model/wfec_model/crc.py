import numpy as np

CRC_BITS = {0: 0, 1: 16, 2: 24}


def crc_register(bits, length, poly):
    bits = np.asarray(bits, dtype=np.int64)
    mask = (1 << length) - 1
    poly &= mask
    reg = np.full(bits.shape[:-1], mask, dtype=np.int64)
    for i in range(bits.shape[-1]):
        f = ((reg >> (length - 1)) & 1) ^ bits[..., i]
        reg = ((reg << 1) & mask) ^ (f * poly)
    return reg


def crc_pass(bits, length, poly):
    return crc_register(bits, length, poly) == 0


def crc_append(bits, length, poly):
    bits = np.asarray(bits, dtype=np.int64)
    reg = crc_register(bits, length, poly)
    shifts = np.arange(length - 1, -1, -1)
    tail = (np.asarray(reg)[..., None] >> shifts) & 1
    return np.concatenate([bits, tail], axis=-1)
