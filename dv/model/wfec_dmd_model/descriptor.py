from typing import NamedTuple

from .sizes import NDATA_MAX, NDATA_MIN, PL_MAX, PP_MAX, PP_MIN, UW_LENGTHS, W_MAX

SPAN_LEAD = 2
SPAN_LAG = 2

# name: (word, lsb, width)
FIELDS = {
    'channel': (0, 0, 3), 'w': (0, 4, 4), 'uw_index': (0, 8, 2),
    'uw_length': (0, 10, 2), 'pl': (0, 12, 5), 'pp': (0, 17, 11),
    'gain_fixed': (0, 28, 1),
    'start': (1, 0, 32),
    'n': (2, 0, 14), 'gain': (2, 16, 16),
    'output': (3, 0, 32),
}

CHECK_RESERVED, CHECK_DISABLED, CHECK_W, CHECK_UW_LENGTH, CHECK_UW_SLOT, \
    CHECK_N, CHECK_PILOTS, CHECK_ALIGN = range(1, 9)


class Descriptor(NamedTuple):
    channel: int
    w: int
    uw_index: int
    uw_length: int
    pl: int
    pp: int
    gain_fixed: int
    start: int
    n: int
    gain: int
    output: int

    @property
    def uw_symbols(self):
        return UW_LENGTHS[self.uw_length] if self.uw_length < 3 else 0


class Burst(NamedTuple):
    nominal: int
    window: int
    span_start: int
    span_end: int
    span: int
    deadline: int


def pack(**values):
    """Descriptor words (eight ints) from field values, unnamed fields zero."""
    words = [0] * 8
    for name, value in values.items():
        word, lsb, width = FIELDS[name]
        if value < 0 or value >> width:
            raise ValueError(f'{name}={value} does not fit {width} bits')
        words[word] |= int(value) << lsb
    return words


def field(words, name):
    """One field of descriptor words."""
    word, lsb, width = FIELDS[name]
    return (int(words[word]) >> lsb) & ((1 << width) - 1)


def unpack(words):
    """Descriptor tuple from eight descriptor words."""
    return Descriptor(**{name: field(words, name) for name in FIELDS})


def to_bytes(words):
    """Little-endian memory image of descriptor or report words."""
    return b''.join(int(w).to_bytes(4, 'little') for w in words)


def from_bytes(data):
    """Words of a little-endian memory image."""
    return [int.from_bytes(data[4 * i:4 * i + 4], 'little')
            for i in range(len(data) // 4)]


def reserved_set(words):
    """True when a reserved descriptor bit is set."""
    d = unpack(words)
    assigned = [0] * 8
    for name, (word, lsb, width) in FIELDS.items():
        if name == 'pp' and d.pl == 0:
            continue
        if name == 'gain' and not d.gain_fixed:
            continue
        assigned[word] |= ((1 << width) - 1) << lsb
    return any(int(w) & ~m & 0xFFFF_FFFF for w, m in zip(words, assigned))


def check(words, ch_enable, uw_written):
    """Lowest failing check number (1 to 8) of a descriptor, 0 when it passes."""
    d = unpack(words)
    failed = [
        reserved_set(words),
        not (ch_enable >> d.channel) & 1,
        d.w > W_MAX,
        d.uw_length == 3,
        not uw_written[d.uw_index],
        not NDATA_MIN <= d.n <= NDATA_MAX,
        d.pl > PL_MAX or (d.pl != 0 and not PP_MIN <= d.pp <= PP_MAX),
        bool(d.output & 7),
    ]
    for number, bad in enumerate(failed, start=1):
        if bad:
            return number
    return 0


def signed32(value):
    """A 32-bit value read as signed."""
    value &= 0xFFFF_FFFF
    return value - (1 << 32) if value >> 31 else value


def sample0_time(enable_time, r):
    """Integer time T0 of buffer sample 0 of a channel enabled at E."""
    return enable_time - (31 * r) // 2 - 2


def start_time(start, now):
    """Start time extended from 32 bits around the time base value now."""
    return now + signed32(start - now)


def convert(d, now, enable_time, r):
    """Burst indices of a checked descriptor, or None when it is late."""
    t0 = sample0_time(enable_time, r)
    x = start_time(d.start, now) - t0
    if x + r < 0:
        return None
    nominal = (x + r) // (2 * r)
    window = nominal - 2 * d.w
    span_start = window - 1 - SPAN_LEAD
    if span_start < 0:
        return None
    length = d.uw_symbols
    span_end = nominal + 2 * d.w + 2 * length - 1 + SPAN_LAG
    span = span_end - span_start + 1
    deadline = (t0 + 2 * r * (window + 512 - span)) & 0xFFFF_FFFF
    mask = 0xFFFF_FFFF
    return Burst(nominal & mask, window & mask, span_start & mask,
                 span_end & mask, span, deadline)

