import numpy as np

from .channel import awgn_llr, quantize
from .crc import CRC_BITS, crc_append
from .encode import conv_outputs, rate_match, turbo_circular_buffer
from .ratematch import llr_to_bytes

PATTERNS = ('awgn', 'zero', 'random', 'saturated')


def info_bits(k, crc_len, crc_poly, rng, frames=None):
    shape = (k,) if frames is None else (frames, k)
    length = CRC_BITS[crc_len]
    bits = rng.integers(0, 2, shape[:-1] + (k - length,))
    return crc_append(bits, length, crc_poly) if length else bits


def turbo_codeword(bits, k, p0, q, rv_start, e):
    cw = rate_match(turbo_circular_buffer(bits, k, p0, q), rv_start, e)
    return cw[0] if np.ndim(bits) == 1 else cw


def conv_codeword(bits, polys, rv_start, e):
    cw = rate_match(conv_outputs(bits, polys), rv_start, e)
    return cw[0] if np.ndim(bits) == 1 else cw


def llr_pattern(pattern, codeword, k, ebn0_db, rng):
    """Source bytes for a decoder job from its transmitted bits."""
    codeword = np.asarray(codeword)
    e = codeword.shape[-1]
    if pattern == 'awgn':
        llr = quantize(awgn_llr(codeword, ebn0_db, k / e, rng))
        return llr_to_bytes(llr)
    if pattern == 'zero':
        return bytes(e)
    if pattern == 'random':
        return rng.integers(0, 256, e, dtype=np.uint8).tobytes()
    if pattern == 'saturated':
        # negative values alternate between the -31 and -32 encodings
        negative = rng.choice(np.array([0xE1, 0xE0], dtype=np.uint8), e)
        data = np.where(codeword == 0, 0x1F, negative)
        return data.astype(np.uint8).tobytes()
    raise ValueError(f'unknown llr pattern {pattern!r}')
