import numpy as np
import pytest

from wfec_model import descriptor as dsc
from wfec_model.job import JobResult, completion_words, ring_slot
from wfec_model.params import pick_arp

P0, Q = pick_arp(1664, np.random.default_rng(2))
P0_128, Q_128 = pick_arp(128, np.random.default_rng(3))


def tc_dec(**over):
    fields = dict(opcode=dsc.TC_DEC, k=1658, e=4986, max_iter=8, crc_len=2,
                  crc_poly=0x864CFB, stop_on_crc=1, rv_start=0, p0=P0, q=Q,
                  source=0x2000_0000, output=0x3000_0000)
    fields.update(over)
    return dsc.pack(**fields)


def cc_dec(**over):
    fields = dict(opcode=dsc.CC_DEC, k=100, e=300, max_iter=2, cc_rate=1,
                  g=[0o557, 0o663, 0o711], source=0x2000_0000,
                  output=0x3000_0000)
    fields.update(over)
    return dsc.pack(**fields)


def test_pack_unpack():
    words = tc_dec(harq_en=1, harq_first=1, harq=0x4000_0008)
    d = dsc.unpack(words)
    assert (d.k, d.e, d.max_iter, d.crc_len, d.crc_poly) == (1658, 4986, 8,
                                                             2, 0x864CFB)
    assert d.p0 == P0 and list(d.q) == list(Q)
    assert d.harq_en == 1 and d.harq_first == 1 and d.harq == 0x4000_0008
    assert words[1] == 1658 | 4986 << 13 | 2 << 29 | 1 << 31
    with pytest.raises(ValueError):
        dsc.pack(k=1 << 13)


def test_accepted():
    assert dsc.admission(tc_dec()) == 0
    assert dsc.admission(cc_dec()) == 0
    assert dsc.admission(cc_dec(cc_rate=0, g=[0o561, 0o753, 0], e=200)) == 0
    assert dsc.admission(tc_dec(rv_start=4985)) == 0
    assert dsc.admission(tc_dec(crc_len=1, crc_poly=0x1021)) == 0
    assert dsc.admission(dsc.pack(opcode=dsc.TC_ENC, k=100, e=10, p0=P0_128,
                                  q=Q_128)) == 0
    assert dsc.admission(dsc.pack(opcode=dsc.CC_ENC, k=100, e=10, cc_rate=0,
                                  g=[1, 3])) == 0
    assert dsc.admission(tc_dec(harq_en=1, harq=0x4000_0000)) == 0


@pytest.mark.parametrize('words,check', [
    (tc_dec(opcode=5), 1),
    (dsc.pack(opcode=7), 1),
    (tc_dec(cc_rate=1), 2),
    (cc_dec(crc_len=1), 2),
    (cc_dec(p0=1), 2),
    (cc_dec(harq_en=1), 2),
    (dsc.pack(opcode=dsc.TC_ENC, k=100, e=10, max_iter=1, p0=P0_128,
              q=Q_128), 2),
    (tc_dec(k=39), 3),
    (tc_dec(k=6145), 3),
    (cc_dec(k=513), 3),
    (tc_dec(e=0), 4),
    (tc_dec(rv_start=4986), 5),
    (cc_dec(rv_start=300), 5),
    (tc_dec(max_iter=0), 6),
    (cc_dec(max_iter=5), 6),
    (tc_dec(crc_len=3), 7),
    (tc_dec(crc_len=0, crc_poly=0), 7),
    (tc_dec(crc_len=1, crc_poly=0x11021), 7),
    (tc_dec(source=0x2000_0004), 8),
    (tc_dec(output=0x3000_0001), 8),
    (tc_dec(harq_en=1, harq=0x4000_0002), 8),
    (tc_dec(harq_first=1), 9),
    (tc_dec(p0=P0 + 1), 10),
    (tc_dec(p0=1665), 10),
    (tc_dec(p0=13), 11),
    (tc_dec(q=[Q[0], Q[1], 1664, Q[3]]), 12),
    (tc_dec(p0=1, q=[0, 3, 2, 1]), 13),
    (cc_dec(g=[0, 0o663, 0o711]), 14),
    (cc_dec(g=[0o557, 0o663, 0]), 14),
    (cc_dec(cc_rate=0, e=200), 14),
    (tc_dec(k=39, e=0, max_iter=0), 3),
    (tc_dec(harq_first=1, p0=2, crc_len=3), 7),
])
def test_rejections(words, check):
    assert dsc.admission(words) == check


def test_unchecked_words():
    words = cc_dec()
    words[4] = 0xFFFFFFFF
    words[7] = 0x12345677
    assert dsc.admission(words) == 0
    words = tc_dec()
    words[7] = 0xFFFFFFFF
    assert dsc.admission(words) == 0


def test_completion_words():
    result = JobResult(crc_checked=1, crc_ok=1, harq_written=2, iters_used=5)
    assert completion_words(3, 0, result, 1) == (
        3 | 1 << 16 | 1 << 17 | 2 << 19 | 5 << 21 | 1 << 31, 0, 0)
    result = JobResult(err_code=3, err_detail=12)
    assert completion_words(0xFF, 6, result, 0) == (0xFF | 6 << 8 | 3 << 12,
                                                    12, 0)


def test_ring_phase():
    assert ring_slot(0, 2) == (0, 1)
    assert ring_slot(3, 2) == (3, 1)
    assert ring_slot(4, 2) == (0, 0)
    assert ring_slot(8, 2) == (0, 1)
    assert ring_slot(511, 8) == (255, 0)
