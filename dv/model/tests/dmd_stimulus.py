import numpy as np

from wfec_dmd_model import regs
from wfec_dmd_model.block import ChannelSettings, Memory, Settings
from wfec_dmd_model import descriptor as dsc
from wfec_dmd_model.trk import symbol_kinds

ROLL_OFF = 0.25
SPAN = 8
UW_SEED = 77
DESC_BASE = 0x1000_0000
RPT_BASE = 0x1010_0000
OUT_BASE = 0x3000_0000


def rrc(t, beta=ROLL_OFF):
    """Root-raised-cosine pulse with peak 1 at t = 0, t in symbols."""
    t = np.asarray(t, dtype=np.float64)
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(t) - 1 / (4 * beta)) < 1e-9
    rest = ~(zero | edge)
    tr = t[rest]
    num = np.sin(np.pi * tr * (1 - beta)) + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta))
    out[rest] = num / (np.pi * tr * (1 - (4 * beta * tr) ** 2))
    out[zero] = 1 - beta + 4 * beta / np.pi
    out[edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                     + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    return out / (1 - beta + 4 * beta / np.pi)


def uw_table():
    return np.random.default_rng(UW_SEED).integers(0, 2, (4, 64, 2))


def coefficient_set():
    """Matched filter h[0..15] at 4 samples per symbol, unit gain at the symbol centre."""
    t = (np.arange(32) - 15.5) / 4
    taps = rrc(t)
    scale = 1 / np.sum(taps * taps)
    return np.rint(taps[:16] * scale * 2**15).astype(np.int64)


def burst_symbols(uw_bits, data_bits, pl, pp):
    """Complex unit-rail symbols of a burst: UW, data and pilot blocks."""
    length = len(uw_bits)
    kinds = symbol_kinds(length, len(data_bits), pl, pp)
    bits = np.zeros((len(kinds), 2), dtype=np.int64)
    bits[kinds == 1] = data_bits
    bits[:length] = uw_bits
    pilots = np.flatnonzero(kinds == 2)
    if len(pilots):
        bits[pilots] = np.tile(uw_bits[:pl], (len(pilots) // pl, 1))
    return (1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])


def add_burst(wave, r, start, symbols, amplitude, phase=0.0, freq=0.0, carrier=0.0):
    """Add one burst to input samples, first symbol peak at start, freq in Rs, carrier in Fs."""
    sps = 4 * r
    n = np.arange(len(wave))
    burst = np.zeros(len(wave), dtype=np.complex128)
    for k, s in enumerate(symbols):
        centre = start + k * sps
        low = max(0, int(centre - SPAN // 2 * sps))
        high = min(len(wave), int(centre + SPAN // 2 * sps) + 1)
        t = (n[low:high] - centre) / sps
        burst[low:high] += amplitude * s / np.sqrt(2) * rrc(t)
    burst *= np.exp(1j * (phase + 2 * np.pi * freq * (n - start) / sps
                          + 2 * np.pi * carrier * n))
    wave += burst


def quantize(wave):
    i = np.clip(np.rint(wave.real), -2048, 2047).astype(np.int64)
    q = np.clip(np.rint(wave.imag), -2048, 2047).astype(np.int64)
    return i, q
