import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

from .sizes import MF_COEFS, MF_TAPS


def taps(coefficients):
    """32 taps h[0..15], h[15..0] of a coefficient set."""
    h = np.asarray(coefficients, dtype=np.int64).reshape(MF_COEFS)
    return np.concatenate([h, h[::-1]])


def matched_filter(values, coefficients):
    """Filter outputs of one rail; output n uses inputs 2n - 30 to 2n + 1."""
    values = np.asarray(values, dtype=np.int64)
    count = len(values) // 2
    padded = np.concatenate([np.zeros(MF_TAPS - 2, dtype=np.int64), values])
    windows = sliding_window_view(padded, MF_TAPS)[0:2 * count:2]

    # windows run oldest to newest, so tap k of the newest-first order is
    # the last column minus k
    acc = windows[:, ::-1] @ taps(coefficients)
    return np.clip((acc + 2**14) >> 15, -32768, 32767)


def filter_channel(i, q, coefficients):
    """Buffer samples (i, q) at 2 samples per symbol from lane outputs (i, q)."""
    return matched_filter(i, coefficients), matched_filter(q, coefficients)


def marked_outputs(pair_output):
    """Outputs marked err by a bad pair written with output n: n + 1 to n + 15."""
    return np.arange(pair_output + 1, pair_output + 16)
