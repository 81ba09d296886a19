import numpy as np

from wfec_model import descriptor as dsc
from wfec_model.encode import turbo_circular_buffer
from wfec_model.job import Memory, run_job
from wfec_model.params import pick_arp, turbo_sizes
from wfec_model.ratematch import llr_from_bytes, pack_bits, unpack_bits


def test_encode_then_decode_jobs():
    rng = np.random.default_rng(4)
    k = 500
    kn, f, _, ncb = turbo_sizes(k)
    p0, q = pick_arp(kn, rng)
    bits = rng.integers(0, 2, k)
    memory = Memory()
    memory.write(0x2000_0000, pack_bits(bits))
    e, rv = ncb + 40, 17
    enc = dsc.pack(opcode=dsc.TC_ENC, k=k, e=e, rv_start=rv, p0=p0, q=q,
                   source=0x2000_0000, output=0x3000_0000)
    result = run_job(enc, memory)
    assert result.err_code == 0 and len(result.writes[0][1]) == -(-e // 8)
    coded = unpack_bits(result.writes[0][1], e)
    cb = turbo_circular_buffer(bits, k, p0, q)[0]
    assert (coded == cb[(rv + np.arange(e)) % ncb]).all()

    llr = np.where(coded == 0, 9, -9).astype(np.int64)
    memory.write(0x2100_0000, (llr & 0xFF).astype(np.uint8).tobytes())
    dec = dsc.pack(opcode=dsc.TC_DEC, k=k, e=e, rv_start=rv, p0=p0, q=q,
                   max_iter=2, source=0x2100_0000, output=0x3100_0000)
    result = run_job(dec, memory)
    assert result.err_code == 0 and result.iters_used == 4
    assert result.writes[0][1] == pack_bits(bits)


def test_rejected_job_has_no_writes():
    words = dsc.pack(opcode=dsc.CC_DEC, k=100, e=10, max_iter=1, cc_rate=0,
                     g=[0, 0o753])
    result = run_job(words, Memory())
    assert result.err_code == 3 and result.err_detail == 14
    assert result.writes == ()


def test_harq_combining():
    rng = np.random.default_rng(6)
    k = 40
    kn, f, _, ncb = turbo_sizes(k)
    p0, q = pick_arp(kn, rng)
    memory = Memory()
    first = rng.integers(-31, 32, ncb)
    memory.write(0x2000_0000, (first & 0xFF).astype(np.uint8).tobytes())
    memory.write(0x4000_0000, bytes([0x55]) * ncb)
    words = dsc.pack(opcode=dsc.TC_DEC, k=k, e=ncb, p0=p0, q=q, max_iter=1,
                     harq_en=1, harq_first=1, harq=0x4000_0000,
                     source=0x2000_0000, output=0x3000_0000)
    result = run_job(words, memory)
    assert result.harq_written == 2
    assert llr_from_bytes(result.writes[1][1]).tolist() == first.tolist()
    memory.write(*result.writes[1])

    words[2] &= ~(1 << 29)
    result = run_job(words, memory)
    stored = np.frombuffer(result.writes[1][1], dtype=np.int8)
    assert stored.tolist() == np.clip(2 * first, -31, 31).tolist()
