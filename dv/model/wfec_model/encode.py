import numpy as np

from .params import interleaver, turbo_sizes
from .turbo import NEXT, PARITY


def _zero_input_end(kn):
    end = np.arange(8)
    for _ in range(kn):
        end = NEXT[end, 0]
    return end


def constituent_encode(u):
    u = np.atleast_2d(np.asarray(u, dtype=np.int64))
    frames, kn = u.shape

    # end state from zero, then the start that closes the circle
    state = np.zeros(frames, dtype=np.int64)
    for i in range(kn):
        state = NEXT[state, u[:, i]]
    free = _zero_input_end(kn)
    table = free[:, None] ^ state[None, :]
    start = np.argmax(table == np.arange(8)[:, None], axis=0)

    parity = np.empty_like(u)
    state = start.copy()
    for i in range(kn):
        parity[:, i] = PARITY[state, u[:, i]]
        state = NEXT[state, u[:, i]]
    return parity, start, state


def turbo_circular_buffer(bits, k, p0, q):
    bits = np.atleast_2d(np.asarray(bits, dtype=np.int64))
    kn, f, _, ncb = turbo_sizes(k)
    u = np.concatenate([np.zeros((bits.shape[0], f), dtype=np.int64), bits],
                       axis=1)
    p1, _, _ = constituent_encode(u)
    p2, _, _ = constituent_encode(u[:, interleaver(kn, p0, q)])
    cb = np.empty((bits.shape[0], ncb), dtype=np.int64)
    cb[:, :kn - f] = u[:, f:]
    cb[:, kn - f::2] = p1
    cb[:, kn - f + 1::2] = p2
    return cb


def conv_outputs(bits, polys):
    bits = np.atleast_2d(np.asarray(bits, dtype=np.int64))
    frames, k = bits.shape
    rate = len(polys)
    state = np.zeros(frames, dtype=np.int64)
    for i in range(1, 9):
        state |= bits[:, k - i] << (8 - i)
    cb = np.empty((frames, rate * k), dtype=np.int64)
    for t in range(k):
        reg = (bits[:, t] << 8) | state
        for j, g in enumerate(polys):
            cb[:, rate * t + j] = _parity9(reg & g)
        state = (bits[:, t] << 7) | (state >> 1)
    return cb


def _parity9(x):
    x = x ^ (x >> 8)
    x = x ^ (x >> 4)
    x = x ^ (x >> 2)
    x = x ^ (x >> 1)
    return x & 1


def rate_match(cb, rv_start, e):
    cb = np.asarray(cb)
    ncb = cb.shape[-1]
    return cb[..., (rv_start + np.arange(e)) % ncb]
