CHANNELS = 8
SMP_W = 12
IQ_W = 16
NCO_W = 32
R_MIN, R_MAX = 4, 256
GAIN_W = 16
LOAD_FRAC = 24
TB_W = 48
TIME_W = 32

MF_TAPS = 32
MF_COEFS = MF_TAPS // 2
COEF_W = 16
COEF_SETS = 4

SBUF_DEPTH = 512
SBUF_GROUP = 4
SIDX_W = 32
SSTORE_DEPTH = 512
SYM_W = 16

UW_SLOTS = 4
UW_MAX = 64
UW_LENGTHS = (32, 48, 64)
W_MAX = 8
CAND_MAX = 4 * W_MAX + 1
NDATA_MIN, NDATA_MAX = 64, 9216
PL_MAX = 16
PP_MIN, PP_MAX = 16, 1024
LLR_W = 6
LLR_MAX = 31

AXI_DW = 64
BEAT_BYTES = AXI_DW // 8
AXI_MAX_BEATS = 16
RING_MAX_LOG2 = 8
DESC_BYTES = 32
RPT_BYTES = 32
PREFETCH = 4
ID_VALUE = 0x5744_0100

# report status
ST_OK, ST_BUS, ST_PARITY, ST_ILLEGAL, ST_WATCHDOG, ST_ABORT, ST_NO_UW, \
    ST_LATE, ST_OVERRUN = range(9)

FATAL_NONE, FATAL_RPT_WRITE = 0, 1

GRP_NONE, GRP_MF, GRP_SBUF, GRP_SSTORE, GRP_OUT, GRP_DMA_RD, GRP_RPT = range(7)

IRQ_RPT, IRQ_FATAL, IRQ_ABORT_MISS, IRQ_LOAD = range(4)


def wrap_signed(value, bits):
    """Two's complement wrap of integers (arrays too) to the given width."""
    half = 1 << (bits - 1)
    return ((value + half) % (1 << bits)) - half


def saturate(value, bits):
    """Clip integers (arrays too) to the signed range of the given width."""
    import numpy as np
    high = (1 << (bits - 1)) - 1
    return np.clip(value, -high - 1, high)
