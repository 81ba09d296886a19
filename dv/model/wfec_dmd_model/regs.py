import numpy as np

from .sizes import COEF_SETS, MF_COEFS, R_MAX, R_MIN, UW_MAX, UW_SLOTS

ID = 0x000
STATUS = 0x004
CTRL = 0x008
DESC_BASE = 0x010
RPT_BASE = 0x014
RING_SIZE = 0x018
DESC_TAIL = 0x020
DESC_HEAD = 0x024
RPT_HEAD = 0x028
RPT_TAIL = 0x02C
IRQ_STATUS = 0x030
IRQ_ENABLE = 0x034
WDOG_LIMIT = 0x038
ABORT = 0x03C
ERR_INJECT = 0x040
FATAL_INFO = 0x044
FATAL_ADDR = 0x048
TIME_LO = 0x050
TIME_HI = 0x054
CH_ENABLE = 0x058
THRESHOLD = 0x05C
LOOP_GAIN = 0x060
LATE_COUNT = 0x064
MISSED_COUNT = 0x068
OVERRUN_COUNT = 0x06C

CH_BASE = 0x100
CH_STRIDE = 0x010
CH_R, CH_GAIN, CH_CSET, CH_NCO = 0x0, 0x4, 0x8, 0xC
COEF_BASE = 0x200
UW_BASE = 0x300

LOAD_FRAC = 24


def channel_register(channel, offset):
    """APB address of a per-channel register."""
    return CH_BASE + CH_STRIDE * channel + offset


def coef_words(sets):
    """32 COEF words from coefficient sets, shape (sets, 16), 16-bit signed."""
    sets = np.asarray(sets, dtype=np.int64).reshape(-1, MF_COEFS)
    table = np.zeros((COEF_SETS, MF_COEFS), dtype=np.int64)
    table[:len(sets)] = sets
    low = table[:, 0::2] & 0xFFFF
    high = table[:, 1::2] & 0xFFFF
    return [int(w) for w in (low | high << 16).reshape(-1)]


def coef_sets(words):
    """Coefficient sets, shape (4, 16), from the 32 COEF words."""
    words = np.asarray(words, dtype=np.int64).reshape(COEF_SETS, MF_COEFS // 2)
    pairs = np.stack([words & 0xFFFF, words >> 16 & 0xFFFF], axis=-1)
    pairs = pairs.reshape(COEF_SETS, MF_COEFS)
    return np.where(pairs >= 1 << 15, pairs - (1 << 16), pairs)


def uw_words(bits):
    """Four UW words of one slot from bit pairs, shape (symbols, 2) as (b0, b1)."""
    bits = np.asarray(bits, dtype=np.int64).reshape(-1, 2)
    padded = np.zeros((UW_MAX, 2), dtype=np.int64)
    padded[:len(bits)] = bits
    words = []
    for k in range(UW_MAX // 16):
        value = 0
        for i in range(16):
            b0, b1 = padded[16 * k + i]
            value |= int(b0) << (2 * i) | int(b1) << (2 * i + 1)
        words.append(value)
    return words


def uw_bits(words, slot, length):
    """Bit pairs (b0, b1) of the first length symbols of a slot from the 16 UW words."""
    flat = []
    for k in range(UW_SLOTS * UW_MAX // 16):
        flat.extend((int(words[k]) >> (2 * i)) & 3 for i in range(16))
    pairs = np.array(flat[slot * UW_MAX:slot * UW_MAX + length], dtype=np.int64)
    return np.stack([pairs & 1, pairs >> 1], axis=-1)


def uw_symbols(bits):
    """UW rails (ur, uq) = (1 - 2 b0, 1 - 2 b1) from bit pairs."""
    bits = np.asarray(bits, dtype=np.int64)
    return 1 - 2 * bits[..., 0], 1 - 2 * bits[..., 1]


def gain_fields(value):
    """Shift and mantissa of a CH_GAIN value."""
    return (value >> 11) & 31, value & 0x7FF


def gain_value(shift, mantissa):
    """CH_GAIN value from its shift and mantissa."""
    return (shift & 31) << 11 | (mantissa & 0x7FF)


def loop_gain_fields(value):
    """KP and KI shifts of a LOOP_GAIN value."""
    return value & 63, (value >> 8) & 63


def loop_gain_value(kp, ki):
    """LOOP_GAIN value from the KP and KI shifts."""
    return (kp & 63) | (ki & 63) << 8


def load_figure(r):
    """ch_load of a channel: ceil(2**24 / R), 2**24 for R outside 4 to 256."""
    if not R_MIN <= r <= R_MAX:
        return 1 << LOAD_FRAC
    return -(-(1 << LOAD_FRAC) // r)


def enable_refused(enable, r_values):
    """True when a CH_ENABLE write is refused by the load rule."""
    total = sum(load_figure(r_values[c]) for c in range(len(r_values))
                if (enable >> c) & 1)
    return total > 1 << LOAD_FRAC


def nco_word(frequency):
    """CH_NCO value moving a carrier at frequency (cycles per input sample) to zero."""
    return int(round(frequency * 2**32)) % 2**32
