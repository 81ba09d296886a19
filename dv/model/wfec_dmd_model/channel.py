from dataclasses import dataclass, field

import numpy as np

UW_PATTERNS = 4
UW_MAX = 64
UW_SEED = 2027
PULSE_SPAN = 8
ROLL_OFF = 0.25
SAMPLE_BITS = 12

KIND_UW = 0
KIND_DATA = 1
KIND_PILOT = 2


def qpsk(bits):
    """Gray-mapped QPSK of bit pairs (..., 2), b0 on the real part."""
    bits = np.asarray(bits)
    return ((1 - 2 * bits[..., 0]) + 1j * (1 - 2 * bits[..., 1])) / np.sqrt(2)


def uw_table(seed=UW_SEED):
    """Bit pairs of the UW patterns, (4, 64, 2). A UW of length L is the first L."""
    rng = np.random.default_rng(seed)
    return rng.integers(0, 2, (UW_PATTERNS, UW_MAX, 2))


def uw_symbols(index=0, length=64, table=None):
    if table is None:
        table = uw_table()
    return qpsk(table[index, :length])


def burst_layout(n_data, uw_len, pilot_len=0, pilot_period=0):
    """Kind of every symbol of a burst and the UW position of each known one.

    A pilot block follows every pilot_period data symbols when more data
    follows it, so a burst never ends with a pilot block.
    """
    kinds = [np.full(uw_len, KIND_UW)]
    known = [np.arange(uw_len)]
    left = n_data
    while left > 0:
        group = left if pilot_len == 0 or pilot_period == 0 else min(left, pilot_period)
        kinds.append(np.full(group, KIND_DATA))
        known.append(np.full(group, -1))
        left -= group
        if left > 0 and pilot_len > 0:
            kinds.append(np.full(pilot_len, KIND_PILOT))
            known.append(np.arange(pilot_len))
    return np.concatenate(kinds), np.concatenate(known)


def rrc(t, beta=ROLL_OFF):
    """Root-raised-cosine pulse of unit energy, t in symbols."""
    t = np.asarray(t, dtype=np.float64)
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(t) - 1 / (4 * beta)) < 1e-9
    rest = ~(zero | edge)
    tr = t[rest]
    num = np.sin(np.pi * tr * (1 - beta)) + 4 * beta * tr * np.cos(np.pi * tr * (1 + beta))
    den = np.pi * tr * (1 - (4 * beta * tr) ** 2)
    out[rest] = num / den
    out[zero] = 1 - beta + 4 * beta / np.pi
    out[edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                     + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    return out


@dataclass
class Burst:
    """One burst. start is the input sample (at Fs) of the first UW symbol's peak."""
    start: float
    n_data: int
    esn0_db: float = 10.0
    uw_index: int = 0
    uw_len: int = 64
    pilot_len: int = 0
    pilot_period: int = 0
    phase: float = 0.0
    freq: float = 0.0
    ppm: float = 0.0
    bits: np.ndarray | None = None


@dataclass
class Carrier:
    """A carrier at NCO word nco (f = nco / 2**32 of Fs, signed) and Rs = Fs / (4 r)."""
    nco: int
    r: int
    bursts: list = field(default_factory=list)


def nco_freq(nco):
    nco = int(nco) & 0xFFFFFFFF
    if nco >= 1 << 31:
        nco -= 1 << 32
    return nco / 2.0 ** 32


def burst_waveform(burst, r, n_samples, rng, table=None, beta=ROLL_OFF, n0=1.0):
    """Baseband samples at Fs of one burst, without the carrier, and its truth."""
    sps = 4 * r
    kinds, known = burst_layout(burst.n_data, burst.uw_len, burst.pilot_len,
                                burst.pilot_period)
    bits = burst.bits
    if bits is None:
        bits = rng.integers(0, 2, (burst.n_data, 2))
    uw = uw_symbols(burst.uw_index, burst.uw_len, table)
    symbols = np.empty(len(kinds), dtype=np.complex128)
    symbols[kinds != KIND_DATA] = uw[known[kinds != KIND_DATA]]
    symbols[kinds == KIND_DATA] = qpsk(bits)

    period = sps / (1 + burst.ppm * 1e-6)
    times = burst.start + period * np.arange(len(symbols))
    half = PULSE_SPAN // 2 * period
    first = np.ceil(times - half).astype(np.int64)
    width = int(np.ceil(2 * half)) + 2
    index = first[:, None] + np.arange(width)[None, :]
    t = (index - times[:, None]) / period
    pulse = np.where(np.abs(t) <= PULSE_SPAN / 2, rrc(t, beta), 0.0) / np.sqrt(sps)
    amp = np.sqrt(10 ** (burst.esn0_db / 10) * n0)
    value = amp * pulse * symbols[:, None]
    ok = (index >= 0) & (index < n_samples)
    wave = (np.bincount(index[ok], value.real[ok], n_samples)
            + 1j * np.bincount(index[ok], value.imag[ok], n_samples))
    n = np.arange(n_samples)
    dfreq = burst.freq / sps
    wave *= np.exp(1j * (burst.phase + 2 * np.pi * dfreq * (n - burst.start)))
    truth = {
        'start': burst.start, 'r': r, 'period': period, 'times': times,
        'kinds': kinds, 'known': known, 'bits': bits, 'symbols': symbols,
        'phase': burst.phase, 'freq': burst.freq, 'ppm': burst.ppm,
        'esn0_db': burst.esn0_db, 'amp': amp,
        'carrier_phase': burst.phase + 2 * np.pi * dfreq * (times - burst.start),
    }
    return wave, truth


def generate(carriers, n_samples, rng, n0=1.0, beta=ROLL_OFF, table=None, noise=True):
    """Input samples at Fs of all carriers plus AWGN of N0 = n0 per sample.

    Returns the samples and, per carrier, the list of burst truths.
    """
    x = np.zeros(n_samples, dtype=np.complex128)
    n = np.arange(n_samples)
    truths = []
    for carrier in carriers:
        base = np.zeros(n_samples, dtype=np.complex128)
        cts = []
        for burst in carrier.bursts:
            wave, truth = burst_waveform(burst, carrier.r, n_samples, rng, table, beta, n0)
            base += wave
            cts.append(truth)
        x += base * np.exp(2j * np.pi * nco_freq(carrier.nco) * n)
        truths.append(cts)
    if noise:
        x += np.sqrt(n0 / 2) * (rng.standard_normal(n_samples)
                                + 1j * rng.standard_normal(n_samples))
    return x, truths


def quantize12(x, backoff_db=12.0, rms=None):
    """12-bit two's complement I and Q, each rail's RMS backoff_db below full scale."""
    if rms is None:
        rms = np.sqrt(np.mean(np.abs(x) ** 2) / 2)
    full = 1 << (SAMPLE_BITS - 1)
    scale = full * 10 ** (-backoff_db / 20) / rms
    i = np.clip(np.rint(x.real * scale), -full, full - 1).astype(np.int64)
    q = np.clip(np.rint(x.imag * scale), -full, full - 1).astype(np.int64)
    return i, q


def truth_in_symbols(truth, origin):
    """Truth of one burst in symbols of its channel stream.

    origin is the input sample of the channel stream's sample 0, which the
    receiver's delay rule gives. Symbol times are counted from that sample.
    """
    sps = 4 * truth['r']
    return {
        'start': (truth['start'] - origin) / sps,
        'times': (truth['times'] - origin) / sps,
        'phase': truth['phase'],
        'freq': truth['freq'],
        'ppm': truth['ppm'],
        'carrier_phase': truth['carrier_phase'],
        'kinds': truth['kinds'],
        'bits': truth['bits'],
        'symbols': truth['symbols'],
        'esn0_db': truth['esn0_db'],
    }
