from fractions import Fraction

from .descriptor import sample0_time
from .sizes import SBUF_DEPTH, SBUF_GROUP

MASK = 0xFFFF_FFFF


def signed32(value):
    """A 32-bit value read as signed."""
    value &= MASK
    return value - (1 << 32) if value >> 31 else value


def sample_centre(enable_time, r, n):
    """Exact centre time (a Fraction) of buffer sample n of a channel enabled at E."""
    return enable_time + 2 * r * n - Fraction(31 * r + 4, 2)


def sample_time(enable_time, r, n):
    """Integer time T0 + 2 R n of buffer sample n, as used for start times."""
    return sample0_time(enable_time, r) + 2 * r * n


def nominal_index(start, enable_time, r):
    """Buffer index nearest to a 48-bit start time, halves rounded up."""
    return (start - sample0_time(enable_time, r) + r) // (2 * r)


def formed_after(n, r):
    """Channel input sample m after which buffer sample n is formed."""
    return (2 * n + 1) * r + r - 1


def in_history(wr_idx, idx, written):
    """True when the word of sample idx is served from memory at this wr_idx."""
    d = (wr_idx - (idx & ~(SBUF_GROUP - 1))) & MASK
    return SBUF_GROUP <= d <= min(written, SBUF_DEPTH)


def overrun(word_start, hold_idx):
    """True when writing the word starting at sample w loses a sample held from hold_idx."""
    return signed32(hold_idx - (word_start - SBUF_DEPTH + SBUF_GROUP)) < 0


def late_at_arm(wr_idx, span_start):
    """True when the word of the span start is one write from leaving, or gone, at take-up."""
    return signed32(wr_idx - (span_start & ~(SBUF_GROUP - 1))) > SBUF_DEPTH - SBUF_GROUP
