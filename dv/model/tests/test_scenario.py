import pytest

from gen_scenario import generate
from wfec_model.crc import crc_pass
from wfec_model.ratematch import unpack_bits


def records(text):
    return [line.split() for line in text.splitlines()
            if line and not line.startswith('#')]


def memory_of(recs, kind):
    image = {}
    for rec in recs:
        if rec[0] == kind:
            base = int(rec[1], 16)
            for i, b in enumerate(bytes.fromhex(rec[2])):
                image.setdefault(base + i, b)
    return image


CASE = {
    'seed': 5, 'ring_log2': 1,
    'jobs': [
        {'op': 'TC_DEC', 'k': 200, 'crc_len': 2, 'stop_on_crc': 1,
         'max_iter': 6, 'ebn0_db': 4.0},
        {'op': 'TC_DEC', 'k': 200, 'raw': {'word3_or': '0x2000'}},
        {'op': 'TC_DEC', 'k': 300, 'bus_error': {'client': 'load', 'resp': 3}},
        {'op': 'CC_DEC', 'k': 100},
        {'op': 'TC_DEC', 'k': 64, 'llr': 'zero', 'max_iter': 1},
    ]}


def test_records_and_ring_wrap():
    recs = records(generate(CASE))
    assert recs[0] == ['cfg', '1', '10000000', '10100000', '0', '1']
    assert recs[1][0] == 'axi' and recs[1][-1] == '5'
    errors = [r for r in recs if r[0] == 'err']
    assert len(errors) == 1 and errors[0][1] == 'read' and errors[0][4] == '3'
    lo, hi = int(errors[0][2], 16), int(errors[0][3], 16)
    assert lo >= 0x2000_0000 and hi - lo == 912
    posts = [r[1] for r in recs if r[0] == 'post']
    waits = [r[1] for r in recs if r[0] == 'wait']
    assert posts == ['2', '0', '1'] and waits == ['2', '3', '5']
    cpl = [r[1:] for r in recs if r[0] == 'cpl']
    words = [(int(a, 16), int(b, 16)) for _, a, b, _ in cpl]
    assert [c[0] for c in cpl] == ['0', '1', '0', '1', '0']
    assert [w >> 31 for w, _ in words] == [1, 1, 0, 0, 1]
    assert [(w >> 12) & 15 for w, _ in words] == [0, 3, 1, 0, 0]
    assert [d for _, d in words] == [0, 2, 0x31, 0, 0]
    assert (words[0][0] >> 16) & 3 == 3
    assert (words[4][0] >> 21) & 31 == 2


def test_order_of_slot_reuse():
    recs = records(generate(CASE))
    kinds = [r[0] for r in recs]
    second_post = [i for i, k in enumerate(kinds) if k == 'post'][1]
    first_wait = kinds.index('wait')
    desc = [i for i, r in enumerate(recs)
            if r[0] == 'mem' and int(r[1], 16) < 0x1100_0000]
    assert all(i < first_wait for i in desc[:2])
    assert all(first_wait < i < second_post for i in desc[2:4])


def test_expected_outputs():
    text = generate(CASE)
    recs = records(text)
    out = memory_of(recs, 'out')
    mem = memory_of(recs, 'mem')
    desc = [bytes(mem[0x1000_0000 + i] for i in range(32))]
    output = int.from_bytes(desc[0][24:28], 'little')
    data = bytes(out[output + i] for i in range(25))
    bits = unpack_bits(data, 200)
    assert crc_pass(bits, 24, 0x864CFB)
    padding = bytes(out[output + i] for i in range(25, 40))
    assert padding == bytes(mem[output + i] for i in range(25, 40))
    assert all(b != 0 for b in padding)
    source = int.from_bytes(desc[0][20:24], 'little')
    assert source >= 0x2000_0000 and output >= 0x3000_0000

    # a rejected job keeps its preload, an erroring job is not compared
    regions = [int(r[1], 16) for r in recs if r[0] == 'out']
    assert len(regions) == 4
    rejected = regions[1]
    assert all(out[rejected + i] == mem[rejected + i] for i in range(40))


def test_unsupported_cases():
    with pytest.raises(ValueError):
        generate({'jobs': [{'op': 'TC_DEC', 'k': 100, 'abort_after': 10}]})
    with pytest.raises(ValueError):
        generate({'jobs': [
            {'op': 'TC_DEC', 'k': 100, 'bus_error': {'client': 'cpl'}},
            {'op': 'TC_DEC', 'k': 100}]})


def test_descriptor_error_record():
    case = {'ring_log2': 3, 'jobs': [
        {'op': 'TC_DEC', 'k': 100},
        {'op': 'TC_DEC', 'k': 100, 'bus_error': {'client': 'desc', 'resp': 2}}]}
    recs = records(generate(case))
    assert ['err', 'read', '10000020', '10000040', '2'] in recs
    cpl = [r for r in recs if r[0] == 'cpl']
    assert cpl[1] == ['cpl', '1', f'{1 | 1 << 12 | 1 << 31:x}', '20', '0']


def test_generation_is_deterministic():
    assert generate(CASE) == generate(CASE)
    other = dict(CASE, seed=6)
    assert generate(other) != generate(CASE)


def test_drawn_jobs_follow_the_seed():
    case = {'seed': 3, 'draw': [{'op': 'TC_DEC', 'count': 3, 'k': [40, 400]},
                                {'op': 'CC_DEC', 'count': 2}]}
    first = records(generate(case))
    again = records(generate(case))
    other = records(generate({**case, 'seed': 4}))
    cpl = [r for r in first if r[0] == 'cpl']
    assert first == again and len(cpl) == 5
    assert [r for r in other if r[0] == 'mem'] != [r for r in first if r[0] == 'mem']
    assert [int(r[2], 16) >> 8 & 7 for r in cpl] == [0, 0, 0, 1, 1]


HARQ_WRITE = {'seed': 9, 'jobs': [
    {'op': 'TC_DEC', 'k': 256, 'e': 700, 'max_iter': 2, 'crc_len': 2,
     'harq_en': 1, 'bus_error': {'client': 'harq_write', 'resp': 2}},
    {'op': 'TC_DEC', 'k': 256, 'e': 800, 'max_iter': 4, 'crc_len': 2,
     'harq_en': 1, 'harq_first': 1, 'ebn0_db': 3.0},
    {'op': 'TC_DEC', 'k': 1024, 'e': 2500, 'max_iter': 2, 'harq_en': 1,
     'harq_first': 1, 'bus_error': {'client': 'harq_write', 'resp': 3,
                                    'offset': 1536, 'bytes': 8}}]}


def descriptors(recs, count):
    mem = memory_of(recs, 'mem')
    return [bytes(mem[0x1000_0000 + 32 * slot + i] for i in range(32))
            for slot in range(count)]


def test_harq_write_error_ranges():
    recs = records(generate(HARQ_WRITE))
    desc = descriptors(recs, 3)
    harq = [int.from_bytes(d[28:32], 'little') for d in desc]
    errors = [r[1:] for r in recs if r[0] == 'err']
    assert errors == [
        ['write', f'{harq[0]:x}', f'{harq[0] + 768:x}', '2'],
        ['write', f'{harq[2] + 1536:x}', f'{harq[2] + 1544:x}', '3']]
    assert len({harq[0], harq[1], harq[2]}) == 3


def test_harq_write_error_records():
    recs = records(generate(HARQ_WRITE))
    cpl = [r for r in recs if r[0] == 'cpl']
    words = [(int(r[2], 16), int(r[3], 16)) for r in cpl]
    assert [(w >> 12) & 15 for w, _ in words] == [1, 0, 1]
    assert [d for _, d in words] == [0x25, 0, 0x35]
    assert [(w >> 19) & 3 for w, _ in words] == [1, 2, 1]
    assert [(w >> 16) & 7 for w, _ in words] == [0, 3, 0]
    assert [(w >> 21) & 31 for w, _ in words] == [0, 8, 0]

    # the clean job has out records for its output and HARQ buffer, and the
    # failing jobs for the bytes of their error ranges, which keep the preload
    desc = descriptors(recs, 3)
    regions = {int(r[1], 16) for r in recs if r[0] == 'out'}
    output, harq = (int.from_bytes(desc[1][o:o + 4], 'little')
                    for o in (24, 28))
    failed = [int.from_bytes(desc[j][28:32], 'little') for j in (0, 2)]
    assert {a for a in regions if a < harq} == \
        {output} | {failed[0] + 256 * i for i in range(3)}
    assert min(a for a in regions if a >= harq) == harq
    assert failed[1] + 1536 in regions
    mem, out = memory_of(recs, 'mem'), memory_of(recs, 'out')
    assert all(out[failed[1] + 1536 + i] == mem[failed[1] + 1536 + i]
               for i in range(8))


def test_harq_write_error_rules():
    base = {'op': 'TC_DEC', 'k': 256, 'harq_en': 1}
    error = {'client': 'harq_write', 'resp': 2}
    with pytest.raises(ValueError, match='needs harq_en'):
        generate({'jobs': [{'op': 'TC_DEC', 'k': 256, 'bus_error': error}]})
    with pytest.raises(ValueError, match='same HARQ buffer'):
        generate({'jobs': [{**base, 'bus_error': error},
                           {**base, 'harq_first': 1, 'harq_from': 0}]})
    with pytest.raises(ValueError, match='same HARQ buffer'):
        generate({'jobs': [{**base, 'harq_first': 1},
                           {**base, 'harq_from': 0, 'bus_error': error}]})
    with pytest.raises(ValueError, match='outside the buffer'):
        generate({'jobs': [{**base, 'bus_error': {**error, 'offset': 768}}]})
    with pytest.raises(ValueError, match='order of its write bursts'):
        generate({'jobs': [{**base, 'bus_error': {'client': 'output'}}]})


SECOND = {'seed': 11, 'jobs': [
    {'op': 'TC_DEC', 'k': 40, 'e': 120, 'max_iter': 2, 'harq_en': 1,
     'harq_first': 1},
    {'op': 'TC_DEC', 'k': 40, 'e': 100, 'rv_start': 60, 'max_iter': 2,
     'harq_en': 1, 'harq_from': 0,
     'bus_error': {'client': 'harq_write', 'resp': 2, 'scope': 'job'}},
    {'op': 'TC_DEC', 'k': 40, 'e': 90, 'rv_start': 30, 'max_iter': 2,
     'harq_en': 1, 'harq_from': 0},
    {'op': 'TC_DEC', 'k': 40, 'e': 90, 'max_iter': 2}]}


def test_scoped_error_range_order():
    recs = records(generate(SECOND))
    harq = int.from_bytes(descriptors(recs, 1)[0][28:32], 'little')
    steps = [r[:2] if r[0] != 'err' else r for r in recs
             if r[0] in ('post', 'wait', 'err')]
    armed = ['err', 'write', f'{harq:x}', f'{harq + 136:x}', '2']
    ended = armed[:4] + ['0']
    assert steps == [['post', '1'], ['wait', '1'], armed, ['post', '2'],
                     ['wait', '2'], ended, ['post', '4'], ['wait', '4']]


def test_second_attempt_write_error():
    recs = records(generate(SECOND))
    words = [int(r[2], 16) for r in recs if r[0] == 'cpl']
    details = [int(r[3], 16) for r in recs if r[0] == 'cpl']
    assert (words[1] >> 12) & 15 == 1 and details[1] == 0x25
    assert (words[1] >> 19) & 3 == 1
    assert (words[1] >> 16) & 7 == 0 and (words[1] >> 21) & 31 == 0
    assert [(w >> 19) & 3 for w in words] == [2, 1, 2, 0]

    # the buffer is compared after each HARQ job, and after the failed
    # write-back it still holds the first attempt's values
    harq = int.from_bytes(descriptors(recs, 1)[0][28:32], 'little')
    kinds = [r[0] for r in recs]
    checks = [i for i, r in enumerate(recs)
              if r[0] == 'out' and int(r[1], 16) == harq]
    assert len(checks) == 3
    assert recs[checks[0]][2] == recs[checks[1]][2] != recs[checks[2]][2]
    assert kinds.index('post', checks[1]) > checks[1]


def test_scoped_error_range_rules():
    base = {'op': 'TC_DEC', 'k': 40, 'e': 120, 'harq_en': 1}
    error = {'client': 'harq_write', 'resp': 2}
    with pytest.raises(ValueError, match='scope'):
        generate({'jobs': [{**base, 'bus_error': {**error, 'scope': 'all'}}]})
    with pytest.raises(ValueError, match='same HARQ buffer'):
        generate({'jobs': [
            {**base, 'harq_first': 1},
            {**base, 'harq_from': 0,
             'bus_error': {**error, 'scope': 'onward'}},
            {**base, 'harq_from': 0}]})
    with pytest.raises(ValueError, match='hold for the case'):
        generate({'jobs': [{**base, 'bus_error': {'client': 'cpl',
                                                  'scope': 'job'}}]})

    # a descriptor slot may be reused when its range holds for one job
    case = {'ring_log2': 1, 'jobs': [
        {'op': 'TC_DEC', 'k': 40},
        {'op': 'TC_DEC', 'k': 40},
        {'op': 'TC_DEC', 'k': 40, 'bus_error': {'client': 'desc',
                                                'scope': 'job'}},
        {'op': 'TC_DEC', 'k': 40}]}
    recs = records(generate(case))
    assert [r[4] for r in recs if r[0] == 'err'] == ['2', '0']


def test_attempt_after_partial_write_error():
    # bytes outside a partial error range may hold either attempt's values
    jobs = [
        {'op': 'TC_DEC', 'k': 40, 'e': 136, 'harq_en': 1, 'harq_first': 1},
        {'op': 'TC_DEC', 'k': 40, 'e': 136, 'harq_en': 1, 'harq_from': 0,
         'bus_error': {'client': 'harq_write', 'resp': 3, 'offset': 64,
                       'bytes': 8, 'scope': 'job'}},
        {'op': 'TC_DEC', 'k': 40, 'e': 100, 'harq_en': 1, 'harq_from': 0}]
    with pytest.raises(ValueError, match='depends on which bytes'):
        generate({'jobs': jobs})

    # saturated LLRs twice on every position give the same sums either way
    jobs[2] = {'op': 'TC_DEC', 'k': 40, 'e': 272, 'harq_en': 1,
               'harq_from': 0, 'llr': 'saturated'}
    recs = records(generate({'jobs': jobs}))
    words = [int(r[2], 16) for r in recs if r[0] == 'cpl']
    assert [(w >> 12) & 15 for w in words] == [0, 1, 0]


CPL_ERROR = {
    'seed': 7, 'ring_log2': 1,
    'jobs': [
        {'op': 'TC_DEC', 'k': 40, 'e': 132, 'max_iter': 2},
        {'op': 'TC_DEC', 'k': 40, 'e': 132, 'max_iter': 2},
        {'op': 'CC_DEC', 'k': 40, 'e': 120, 'max_iter': 1,
         'bus_error': {'client': 'cpl', 'resp': 2, 'scope': 'onward'}}]}


def test_completion_write_halt():
    recs = records(generate(CPL_ERROR))
    halts = [r for r in recs if r[0] == 'halt']
    assert len(halts) == 1
    cause, pointer, addr = (int(v, 16) for v in halts[0][1:])
    assert cause == 1 and pointer == 2
    # cfg: ring size, descriptor base, completion base
    cpl_base = int(next(r for r in recs if r[0] == 'cfg')[3], 16)
    assert addr == cpl_base + 16 * (pointer % 2)
    # the halted job's output is checked only after the halt is seen
    order = [r[0] for r in recs]
    assert order[order.index('halt') + 1:] == ['out']


def test_abort_miss_rules():
    base = {'seed': 3, 'ring_log2': 2,
            'jobs': [{'op': 'CC_DEC', 'k': 40, 'e': 120, 'max_iter': 1}]}
    recs = records(generate({**base, 'abort_misses': [[3, 10]]}))
    assert ['abort', '3', 'a'] in recs
    with pytest.raises(ValueError):
        generate({**base, 'abort_misses': [[0, 10]]})
    with pytest.raises(ValueError):
        generate({**base, 'abort_misses': [[4, 10]]})
