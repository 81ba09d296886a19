import numpy as np

LLR_MAX = 31


def llr_from_bytes(data):
    v = np.frombuffer(bytes(data), dtype=np.uint8).astype(np.int64) & 0x3F
    v = np.where(v >= 32, v - 64, v)
    return np.maximum(v, -LLR_MAX)


def llr_to_bytes(values):
    values = np.asarray(values, dtype=np.int64)
    return (values & 0xFF).astype(np.uint8).tobytes()


def dematch(llr, rv_start, ncb, harq=None):
    llr = np.asarray(llr, dtype=np.int64)
    acc = np.zeros(ncb, dtype=np.int64) if harq is None else np.array(
        harq, dtype=np.int64)
    pos = (rv_start + np.arange(len(llr))) % ncb

    # every position is hit at most once per lap, so a lap is one vector step
    for lap in range(0, len(llr), ncb):
        p = pos[lap:lap + ncb]
        acc[p] = np.clip(acc[p] + llr[lap:lap + ncb], -LLR_MAX, LLR_MAX)
    return acc


def turbo_split(buffer, kn, f):
    buffer = np.asarray(buffer)
    ys = np.full(buffer.shape[:-1] + (kn,), LLR_MAX, dtype=buffer.dtype)
    ys[..., f:] = buffer[..., :kn - f]
    return ys, buffer[..., kn - f::2], buffer[..., kn - f + 1::2]


def pack_bits(bits):
    bits = np.asarray(bits, dtype=np.uint8)
    return np.packbits(bits, bitorder='little').tobytes()


def unpack_bits(data, count):
    bits = np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8),
                         bitorder='little')
    return bits[:count].astype(np.int64)
