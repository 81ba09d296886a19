from typing import NamedTuple

# name: (word, lsb, width, signed)
FIELDS = {
    'index': (0, 0, 8, False), 'channel': (0, 8, 3, False),
    'status': (0, 12, 4, False), 'detail': (0, 16, 8, False),
    'phase': (0, 31, 1, False),
    'metric': (1, 0, 32, False), 'threshold': (2, 0, 32, False),
    'offset': (3, 0, 16, True), 'frequency': (3, 16, 16, True),
    'phase_est': (4, 0, 16, True), 'amplitude': (4, 16, 16, False),
    'esn0': (5, 0, 16, False), 'rate': (5, 16, 16, True),
    'llr_bytes': (6, 0, 15, False), 'seq': (6, 16, 16, False), 'gain': (7, 0, 16, False),
}

# descriptor numbers count the descriptors read since the ring restart, modulo SEQ_MOD
SEQ_MOD = 1 << 16


class Report(NamedTuple):
    index: int = 0
    channel: int = 0
    status: int = 0
    detail: int = 0
    phase: int = 0
    metric: int = 0
    threshold: int = 0
    offset: int = 0
    frequency: int = 0
    phase_est: int = 0
    amplitude: int = 0
    esn0: int = 0
    rate: int = 0
    llr_bytes: int = 0
    seq: int = 0
    gain: int = 0


def pack(report):
    """Eight report words of a Report, signed fields in two's complement."""
    words = [0] * 8
    for name, (word, lsb, width, signed) in FIELDS.items():
        value = int(getattr(report, name))
        low = -(1 << (width - 1)) if signed else 0
        if not low <= value < low + (1 << width):
            raise ValueError(f'{name}={value} does not fit {width} bits')
        words[word] |= (value & ((1 << width) - 1)) << lsb
    return words


def unpack(words):
    """Report from eight report words."""
    values = {}
    for name, (word, lsb, width, signed) in FIELDS.items():
        value = (int(words[word]) >> lsb) & ((1 << width) - 1)
        if signed and value >> (width - 1):
            value -= 1 << width
        values[name] = value
    return Report(**values)


def unassigned_bits(words):
    """Bits set outside every report field (must be zero)."""
    masks = [0] * 8
    for word, lsb, width, _ in FIELDS.values():
        masks[word] |= ((1 << width) - 1) << lsb
    return [int(w) & ~m & 0xFFFF_FFFF for w, m in zip(words, masks)]


def ring_slot(pointer, ring_log2):
    """Ring index and phase bit of the report written at RPT_TAIL = pointer."""
    pointer %= 1 << (ring_log2 + 1)
    return pointer & ((1 << ring_log2) - 1), 1 - (pointer >> ring_log2)
