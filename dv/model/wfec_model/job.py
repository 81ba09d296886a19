from typing import NamedTuple

from . import descriptor as dsc
from .conv import viterbi_decode
from .encode import conv_outputs, rate_match, turbo_circular_buffer
from .params import conv_ncb, turbo_sizes
from .ratematch import (dematch, llr_from_bytes, llr_to_bytes, pack_bits,
                        turbo_split, unpack_bits)
from .turbo import turbo_decode

ERR_NONE, ERR_BUS, ERR_PARITY, ERR_ILLEGAL, ERR_WDOG, ERR_ABORT = range(6)
CLIENT_DESC, CLIENT_LOAD, CLIENT_HARQ_RD, CLIENT_CPL, CLIENT_OUT, \
    CLIENT_HARQ_WR = range(6)
GRP_DMA, GRP_DMA_WR = 8, 9
FATAL_CPL_WRITE, FATAL_BUS_HANG = 1, 2
RECORD_BYTES = 16
BEAT_BYTES = 8


class Memory:
    """Sparse byte-addressed memory image."""

    def __init__(self):
        self.bytes = {}

    def write(self, addr, data):
        for i, b in enumerate(bytes(data)):
            self.bytes[addr + i] = b

    def read(self, addr, count):
        missing = [a for a in range(addr, addr + count) if a not in self.bytes]
        if missing:
            raise KeyError(f'read of unwritten memory at 0x{missing[0]:08x}')
        return bytes(self.bytes[a] for a in range(addr, addr + count))


class JobResult(NamedTuple):
    err_code: int = 0
    err_detail: int = 0
    crc_checked: int = 0
    crc_ok: int = 0
    tb_ok: int = 0
    harq_written: int = 0
    iters_used: int = 0
    writes: tuple = ()


def completion_words(index, opcode, result, phase):
    w0 = (index & 0xFF) | (opcode & 7) << 8 | (result.err_code & 0xF) << 12
    w0 |= result.crc_checked << 16 | result.crc_ok << 17 | result.tb_ok << 18
    w0 |= (result.harq_written & 3) << 19 | (result.iters_used & 0x1F) << 21
    w0 |= (phase & 1) << 31
    return w0, result.err_detail & 0xFF, 0


def ring_slot(count, ring_log2):
    """Ring index and phase bit of the record written at pointer count."""
    pointer = count % (1 << (ring_log2 + 1))
    return pointer & ((1 << ring_log2) - 1), 1 - (pointer >> ring_log2)


def completion_write_halt(count, ring_log2, cpl_base):
    """FATAL_INFO and FATAL_ADDR after the record at pointer count fails.

    Records are written in ring order, so CPL_TAIL stays at the failed
    record, which is the first job without a completion.
    """
    pointer = count % (1 << (ring_log2 + 1))
    slot = pointer & ((1 << ring_log2) - 1)
    return FATAL_CPL_WRITE | pointer << 8, cpl_base + RECORD_BYTES * slot


def run_job(words, memory):
    check = dsc.admission(words)
    if check:
        return JobResult(err_code=ERR_ILLEGAL, err_detail=check)
    d = dsc.unpack(words)
    if d.opcode == dsc.TC_DEC:
        return _tc_dec(d, memory)
    if d.opcode == dsc.CC_DEC:
        return _cc_dec(d, memory)
    return _encode(d, memory)


def _tc_dec(d, memory):
    kn, f, m, ncb = turbo_sizes(d.k)
    llr = llr_from_bytes(memory.read(d.source, d.e))
    harq = None
    if d.harq_en and not d.harq_first:
        harq = llr_from_bytes(memory.read(d.harq, ncb))
    buffer = dematch(llr, d.rv_start, ncb, harq)
    ys, y1, y2 = turbo_split(buffer, kn, f)
    r = turbo_decode(ys, y1, y2, d.k, d.p0, d.q, d.max_iter, d.stop_on_crc,
                     d.crc_len, d.crc_poly)
    writes = [(d.output, pack_bits(r.decisions))]
    if d.harq_en:
        writes.append((d.harq, llr_to_bytes(buffer)))
    return JobResult(crc_checked=int(r.crc_checked), crc_ok=int(r.crc_ok),
                     harq_written=2 if d.harq_en else 0,
                     iters_used=int(r.iters_used), writes=tuple(writes))


def _cc_dec(d, memory):
    polys = list(d.g[:3 if d.cc_rate else 2])
    ncb = conv_ncb(d.k, d.cc_rate)
    llr = llr_from_bytes(memory.read(d.source, d.e))
    buffer = dematch(llr, d.rv_start, ncb)
    r = viterbi_decode(buffer, d.k, polys, d.max_iter)
    return JobResult(tb_ok=r.tb_ok, iters_used=r.passes,
                     writes=((d.output, pack_bits(r.bits)),))


def _encode(d, memory):
    bits = unpack_bits(memory.read(d.source, -(-d.k // 8)), d.k)
    if d.opcode == dsc.TC_ENC:
        cb = turbo_circular_buffer(bits, d.k, d.p0, d.q)[0]
    else:
        polys = list(d.g[:3 if d.cc_rate else 2])
        cb = conv_outputs(bits, polys)[0]
    out = rate_match(cb, d.rv_start, d.e)
    return JobResult(writes=((d.output, pack_bits(out)),))


def bus_error(client, resp):
    return JobResult(err_code=ERR_BUS, err_detail=client | (resp & 3) << 4)


def write_parity_error(result, beat=0):
    """Outcome of a job whose write request meets a word with bad parity in
    the DMA output or HARQ write buffer at beat (counted from the request's
    first beat). That beat and every later one go out without byte strobes,
    so only the bytes of the earlier beats reach memory, and the job ends with
    a parity error of group 9. Only jobs with a single write request are
    modelled."""
    if len(result.writes) != 1:
        raise ValueError('write parity is modelled for one write request')
    addr, data = result.writes[0]
    kept = bytes(data[:beat * BEAT_BYTES])
    return JobResult(err_code=ERR_PARITY, err_detail=GRP_DMA_WR,
                     writes=((addr, kept),) if kept else ())


def harq_write_error(result, resp):
    """A TC_DEC job whose HARQ write-back gets an error response.

    The first HARQ burst has been issued, so harq_written is 1 whatever the
    response. The values that the write-back carried stay in writes, because
    the bytes of bursts issued before the stop may have been kept.
    """
    return bus_error(CLIENT_HARQ_WR, resp)._replace(harq_written=1,
                                                    writes=result.writes)
