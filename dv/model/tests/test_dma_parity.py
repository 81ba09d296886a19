import pytest

from gen_scenario import generate, pattern_bytes
from wfec_model.job import (ERR_PARITY, GRP_DMA_WR, JobResult,
                            write_parity_error)


def records(text):
    return [line.split() for line in text.splitlines()
            if line and not line.startswith('#')]


CASE = {
    'seed': 12,
    'jobs': [
        {'op': 'TC_ENC', 'k': 200, 'e': 600},
        {'op': 'TC_ENC', 'k': 512, 'e': 1600, 'inject': 9},
        {'op': 'CC_ENC', 'k': 100, 'cc_rate': 0, 'e': 200},
    ]}


def test_write_parity_error_keeps_earlier_beats():
    data = bytes(range(40))
    clean = JobResult(writes=((0x3000_0000, data),))
    first = write_parity_error(clean)
    assert (first.err_code, first.err_detail) == (ERR_PARITY, GRP_DMA_WR)
    assert first.writes == ()
    third = write_parity_error(clean, beat=2)
    assert third.writes == ((0x3000_0000, data[:16]),)
    assert (third.harq_written, third.iters_used, third.crc_ok) == (0, 0, 0)
    with pytest.raises(ValueError, match='one write request'):
        write_parity_error(JobResult(writes=((0, data), (64, data))))


def test_injection_order_and_records():
    recs = records(generate(CASE))
    kinds = [r[0] for r in recs if r[0] in ('post', 'wait', 'inject')]
    assert kinds == ['post', 'wait', 'inject', 'post', 'wait']
    at = next(i for i, r in enumerate(recs) if r[0] == 'inject')
    assert recs[at][1] == '9'
    assert [r[1] for r in recs[:at] if r[0] == 'wait'] == ['1']
    assert [r[1] for r in recs[at:] if r[0] == 'post'] == ['3']

    cpl = {int(r[1], 16): (int(r[2], 16), int(r[3], 16))
           for r in recs if r[0] == 'cpl'}
    assert [(cpl[s][0] >> 12) & 15 for s in range(3)] == [0, 2, 0]
    assert [cpl[s][1] for s in range(3)] == [0, 9, 0]
    assert (cpl[1][0] >> 16) & 0x3FF == 0


def test_injected_output_is_left_untouched():
    recs = records(generate(CASE))
    outs = [r for r in recs if r[0] == 'out']
    preloads = {int(r[1], 16): r[2] for r in recs if r[0] == 'mem'}
    assert len(outs) == 3
    hit = outs[1]
    assert hit[2] == preloads[int(hit[1], 16)]
    assert bytes.fromhex(hit[2]) == pattern_bytes(len(hit[2]) // 2)
    for clean in (outs[0], outs[2]):
        assert clean[2] != preloads[int(clean[1], 16)]


def test_injection_rules():
    base = {'op': 'TC_DEC', 'k': 256, 'e': 800}
    with pytest.raises(ValueError, match='only group 9'):
        generate({'jobs': [{**base, 'inject': 8}]})
    with pytest.raises(ValueError, match='one write request'):
        generate({'jobs': [{**base, 'harq_en': 1, 'inject': 9}]})
    with pytest.raises(ValueError, match='one write request'):
        generate({'jobs': [{**base, 'inject': 9,
                            'bus_error': {'client': 'output'}}]})
    with pytest.raises(ValueError, match='rejected job'):
        generate({'jobs': [{**base, 'max_iter': 0, 'inject': 9}]})
