import json
from pathlib import Path

import pytest

# an import failure fails every test here instead of stopping the whole collection
try:
    import dmd_case
    from wfec_dmd_model import report
    MISSING = None
except ImportError as error:
    MISSING = error

CASES = Path(__file__).resolve().parents[2] / 'tests' / 'cases' / 'dmd'
NAMES = sorted(path.stem for path in CASES.glob('*.json'))


def hex_lines(data):
    return ''.join(data[i:i + 32].hex() + '\n' for i in range(0, len(data), 32))


def written_requests(plan):
    """Requests that the planted outcome writes: the lowest prefix the case allows."""
    last = plan['lowest'] if plan['lowest'] >= 0 else plan['highest']
    return [i for i in range(last + 1) if i != plan['fail']]


def report_order(expected):
    """A completion order that every rule allows: bursts that never ran first."""
    def key(e):
        return e['ring_at'] if e['kind'] not in dmd_case.RAN else e['data_end']
    return sorted((e for e in expected['bursts'] if not e['halted']), key=key)


def fake_outputs(expected, out_dir, order=None):
    """Dumps and write log that a design matching the model would leave."""
    out_dir = Path(out_dir)
    size = 1 << expected['ring_log2']
    order = order or report_order(expected)
    log = []
    llr_bytes = {}
    for e in expected['bursts']:
        plan = e['llr']
        if plan is None:
            continue
        model = bytes.fromhex(plan['data'])
        memory = bytearray([dmd_case.FILL] * (8 * plan['words'] + dmd_case.GUARD))
        total = 0
        for index in written_requests(plan):
            first, beats, count = plan['requests'][index]
            memory[8 * first:8 * first + count] = model[8 * first:8 * first + count]
            total += count
            log.append(f'b 1 {plan["out"] + 8 * first:08x} 0')
        if plan['fail'] is not None:
            first, beats, _ = plan['requests'][plan['fail']]
            if plan['fail_kind'] == 'parity':
                memory[8 * first:8 * plan['bad_word']] = model[8 * first:8 * plan['bad_word']]
            resp = 2 if plan['fail_kind'] == 'bus' else 0
            log.append(f'b 1 {plan["out"] + 8 * first:08x} {resp}')
        (out_dir / plan['file']).write_text(hex_lines(bytes(memory)))
        llr_bytes[e['name']] = total

    ring = bytearray(32 * size)
    pointer = 0
    for snap in expected['snapshots']:
        for e in order[snap['from']:snap['to']]:
            fields = dict(e['report'])
            fields['phase'] = report.ring_slot(pointer, expected['ring_log2'])[1]
            if e['name'] in llr_bytes:
                fields['llr_bytes'] = llr_bytes[e['name']]
            words = report.pack(report.Report(**fields))
            slot = pointer % size
            ring[32 * slot:32 * slot + 32] = b''.join(w.to_bytes(4, 'little') for w in words)
            log.append(f'b 1 {expected["rpt_base"] + 32 * slot:08x} 0')
            pointer += 1
        (out_dir / snap['file']).write_text(hex_lines(bytes(ring)))
    (out_dir / 'b.log').write_text('\n'.join(log) + '\n')


@pytest.fixture(scope='module')
def built(tmp_path_factory):
    if MISSING is not None:
        pytest.fail(f'the demodulator model cannot be imported: {MISSING}')
    results = {}
    for name in NAMES:
        out = tmp_path_factory.mktemp(name)
        results[name] = (dmd_case.build(json.loads((CASES / f'{name}.json').read_text()), out), out)
    return results


def test_every_case_is_listed():
    assert MISSING is None, MISSING
    assert len(NAMES) >= 24


@pytest.mark.parametrize('name', NAMES)
def test_case_builds_and_matches_itself(built, name):
    expected, out = built[name]
    assert expected['max_cycles'] > 0
    assert (out / 'script.txt').read_text().count('wait_reports') >= 1
    assert expected['bursts']
    fake_outputs(expected, out)
    assert dmd_case.compare(expected, out) == []


def first_llr(expected):
    return next(e for e in expected['bursts'] if e['llr'] is not None and e['kind'] == 'ok')


def test_flipped_llr_byte_is_found(built):
    expected, out = built['dmd_one_burst']
    fake_outputs(expected, out)
    path = out / first_llr(expected)['llr']['file']
    text = path.read_text()
    flipped = ('0' if text[10] != '0' else '1')
    path.write_text(text[:10] + flipped + text[11:])
    problems = dmd_case.compare(expected, out)
    assert any('LLR byte 5 ' in p for p in problems), problems


def test_changed_report_field_is_found(built):
    expected, out = built['dmd_eight_channels']
    fake_outputs(expected, out)
    path = out / expected['snapshots'][-1]['file']
    data = bytearray(bytes.fromhex(''.join(path.read_text().split())))
    data[32 * 3 + 4] ^= 1
    path.write_text(hex_lines(bytes(data)))
    problems = dmd_case.compare(expected, out)
    assert any('report metric' in p for p in problems), problems


def test_missing_report_is_found(built):
    expected, out = built['dmd_back_to_back']
    fake_outputs(expected, out)
    path = out / expected['snapshots'][-1]['file']
    data = bytearray(bytes.fromhex(''.join(path.read_text().split())))
    data[32 * 2:32 * 3] = bytes(32)
    path.write_text(hex_lines(bytes(data)))
    problems = dmd_case.compare(expected, out)
    assert any('no report' in p for p in problems), problems


def test_immediate_report_behind_a_running_burst_is_found(built):
    expected, out = built['dmd_abort_illegal']
    order = sorted(expected['bursts'], key=lambda e: e['pointer'])
    fake_outputs(expected, out, order)
    problems = dmd_case.compare(expected, out)
    assert any('reported after the older running burst' in p for p in problems), problems


def test_written_padding_is_found(built):
    expected, out = built['dmd_eight_channels']
    fake_outputs(expected, out)
    burst = next(e for e in expected['bursts'] if e['llr'] and len(e['llr']['data']) % 16)
    path = out / burst['llr']['file']
    data = bytearray(bytes.fromhex(''.join(path.read_text().split())))
    data[len(burst['llr']['data']) // 2] = 0
    path.write_text(hex_lines(bytes(data)))
    problems = dmd_case.compare(expected, out)
    assert any('padding bytes' in p for p in problems), problems


def test_write_outside_the_ranges_is_found(built):
    expected, out = built['dmd_one_burst']
    fake_outputs(expected, out)
    with open(out / 'b.log', 'a') as log:
        log.write('b 9 00000000 0\n')
    problems = dmd_case.compare(expected, out)
    assert any('outside the permitted ranges' in p for p in problems), problems


def test_prefix_beyond_a_stop_is_found(built):
    expected, out = built['dmd_disable']
    cut = next(e for e in expected['bursts'] if e['kind'] == 'abort_running')
    plan = cut['llr']
    plan_copy = dict(plan)
    plan['lowest'] = plan['highest'] = len(plan['requests']) - 1
    fake_outputs(expected, out)
    plan.update(plan_copy)
    problems = dmd_case.compare(expected, out)
    assert any('requests 0 to' in p for p in problems), problems
