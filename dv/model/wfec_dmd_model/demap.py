from typing import NamedTuple

import numpy as np

from .sizes import AXI_MAX_BEATS, BEAT_BYTES, LLR_MAX


class WriteRequest(NamedTuple):
    addr: int
    beats: int
    ch: int
    pad_bytes: int
    last: int
    first_word: int


def llrs(zi, zq, gain):
    """Signed LLRs, shape (N, 2) with b0 then b1, of derotated symbols at a 16-bit gain."""
    zi = np.asarray(zi, dtype=np.int64)
    zq = np.asarray(zq, dtype=np.int64)
    b0 = np.clip((gain * zi + 2**15) >> 16, -LLR_MAX, LLR_MAX)
    b1 = np.clip((gain * zq + 2**15) >> 16, -LLR_MAX, LLR_MAX)
    return np.stack([b0, b1], axis=-1)


def llr_bytes(values):
    """Output bytes of LLRs, each sign-extended from 6 bits, data symbol order."""
    return (np.asarray(values, dtype=np.int64).reshape(-1) & 0xFF).astype(np.uint8)


def words(data):
    """64-bit output words of a burst's LLR bytes, the last padded with zeros."""
    data = np.asarray(data, dtype=np.uint8)
    count = -(-len(data) // BEAT_BYTES)
    padded = np.zeros(count * BEAT_BYTES, dtype=np.uint8)
    padded[:len(data)] = data
    return [int.from_bytes(padded[8 * w:8 * w + 8].tobytes(), 'little')
            for w in range(count)]


def requests(out_addr, ndata, ch):
    """LLR write requests of a burst in order."""
    total = -(-ndata // 4)
    pad = 8 * total - 2 * ndata
    out = []
    word = 0
    while word < total:
        addr = out_addr + 8 * word
        beats = min(AXI_MAX_BEATS, (4096 - addr % 4096) // 8, total - word)
        last = int(word + beats == total)
        out.append(WriteRequest(addr, beats, ch, pad if last else 0, last, word))
        word += beats
    return out


def request_bytes(request):
    """LLR bytes that a request carries."""
    return 8 * request.beats - request.pad_bytes


def demap(zi, zq, gain, out_addr, ch, err=None):
    """LLR bytes, output words, write requests and beat err flags of a burst."""
    data = llr_bytes(llrs(zi, zq, gain))
    ndata = len(zi)
    beats = words(data)
    flags = np.zeros(len(beats), dtype=np.int64)
    if err is not None:
        bad = np.flatnonzero(np.asarray(err))
        flags[bad // 4] = 1
    return data, beats, requests(out_addr, ndata, ch), flags
