import math

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

CIC_STAGES = 4
CIC_DELAY = 3
MIX_SHIFT = 12


def sine_table():
    """Quarter-wave table T[0..255] of unsigned 15-bit sine values."""
    return np.array([math.floor(32767 * math.sin(2 * math.pi * (i + 0.5) / 1024)
                                + 0.5) for i in range(256)], dtype=np.int64)


SINE = sine_table()


def nco_phases(frequency, count):
    """Phase p_m of input samples 0 .. count-1 from per-sample CH_NCO values."""
    words = np.broadcast_to(np.asarray(frequency, dtype=np.int64), (count,))
    phases = np.zeros(count, dtype=np.int64)
    phases[1:] = np.cumsum(words[:-1] % 2**32) % 2**32
    return phases


def sine_cosine(phases):
    """Table sine and cosine (s, k) of 32-bit NCO phases."""
    a = np.asarray(phases, dtype=np.int64) >> 22
    quadrant = a >> 8
    i = a & 255
    first = SINE[i]
    second = SINE[255 - i]
    s = np.select([quadrant == 0, quadrant == 1, quadrant == 2],
                  [first, second, -first], -second)
    k = np.select([quadrant == 0, quadrant == 1, quadrant == 2],
                  [second, -first, -second], first)
    return s, k


def mix(xi, xq, phases):
    """Mixer outputs (mi, mq) of 12-bit samples at the given NCO phases."""
    xi = np.asarray(xi, dtype=np.int64)
    xq = np.asarray(xq, dtype=np.int64)
    s, k = sine_cosine(phases)
    ui = xi * k + xq * s
    uq = xq * k - xi * s
    return (ui + 2**11) >> MIX_SHIFT, (uq + 2**11) >> MIX_SHIFT


def cic_kernel(r):
    """Impulse response of the four-stage CIC before decimation, without its delay."""
    kernel = np.ones(1, dtype=np.int64)
    for _ in range(CIC_STAGES):
        kernel = np.convolve(kernel, np.ones(r, dtype=np.int64))
    return kernel


def cic(values, r):
    """CIC outputs c4 of one rail; output j follows input j*R + R - 1."""
    values = np.asarray(values, dtype=np.int64)
    count = len(values) // r
    kernel = cic_kernel(r)

    # integrators and combs start from zero, so the chain is exactly this
    # convolution, and every output fits 48 bits
    history = len(kernel) - 1 + CIC_DELAY
    padded = np.concatenate([np.zeros(history, dtype=np.int64), values])
    ends = np.arange(count) * r + r - 1 + history - CIC_DELAY
    windows = sliding_window_view(padded, len(kernel))
    taken = windows[ends - (len(kernel) - 1)]
    return taken @ kernel[::-1]


def gain(c4, shift, mantissa):
    """Gain stage of one rail: round, shift, saturate to 24 bits, scale, saturate to 16."""
    c4 = np.asarray(c4, dtype=np.int64)
    half = (1 << (shift - 1)) if shift >= 1 else 0
    v = np.clip((c4 + half) >> shift, -2**23, 2**23 - 1)
    return np.clip((v * mantissa + 2**9) >> 10, -32768, 32767)


def front_end(xi, xq, frequency, r, gain_register):
    """Lane outputs (i, q) at 4 samples per symbol of input samples from the enable on."""
    count = len(xi)
    phases = nco_phases(frequency, count)
    mi, mq = mix(xi, xq, phases)
    shift, mantissa = (gain_register >> 11) & 31, gain_register & 0x7FF
    yi = gain(cic(mi, r), shift, mantissa)
    yq = gain(cic(mq, r), shift, mantissa)
    return yi, yq


def cic_output_input(j, r):
    """Index m of the input sample after which CIC output j is formed."""
    return j * r + r - 1


def lane_times(enable_time, r, count):
    """Time-base value of the input sample after which each of count lane outputs is formed."""
    return enable_time + np.arange(count, dtype=np.int64) * r + r - 1

