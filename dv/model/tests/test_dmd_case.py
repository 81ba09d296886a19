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

# the withdraw sweep has no bursts, only register checks in the simulation
SWEEPS = [name for name in NAMES if 'withdraw' in json.loads((CASES / f'{name}.json').read_text())]
# which bursts a halted race case reports depends on its timing, so only the race rules judge it
HALTS = [name for name in NAMES if json.loads((CASES / f'{name}.json').read_text()).get('halt')]
BURST_CASES = [name for name in NAMES if name not in SWEEPS + HALTS]


def hex_lines(data):
    return ''.join(data[i:i + 32].hex() + '\n' for i in range(0, len(data), 32))


def written_requests(e):
    """Requests that the planted outcome writes: the lowest prefix the case allows."""
    plan = e['llr']
    highest = next((o['highest'] for o in e.get('options', []) if o['report'] == e['report']),
                   plan['highest'])
    last = plan['lowest'] if plan['lowest'] >= 0 else highest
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

    # every cause and report in cycle 1 after a player start at 0, so every figure is met
    log = ['s 0']
    for e in sorted(expected['bursts'], key=lambda e: e['pointer']):
        log.append(f'r 1 {expected["desc_base"] + 32 * (e["pointer"] % size):08x} 0')
        if e['kind'] in ('abort_early', 'abort_acquiring', 'abort_running'):
            log.append(f'w 1 03c {e["pointer"] % size:08x}')
    llr_bytes = {}
    for e in expected['bursts']:
        plan = e['llr']
        if plan is None:
            continue
        model = bytes.fromhex(plan['data'])
        memory = bytearray([dmd_case.FILL] * (8 * plan['words'] + dmd_case.GUARD))
        total = 0
        for index in written_requests(e):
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


@pytest.mark.parametrize('name', BURST_CASES)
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


def burst_named(expected, name):
    return next(e for e in expected['bursts'] if e['name'] == name)


def test_abort_in_acquisition_accepts_either_outcome(built):
    expected, out = built['dmd_cov_abort_states']
    e = burst_named(expected, 'acquiring')
    assert [o['report']['metric'] != 0 for o in e['options']] == [False, True]
    primary = e['report']
    try:
        for option in e['options']:
            e['report'] = option['report']
            fake_outputs(expected, out)
            assert dmd_case.compare(expected, out) == []
            notes = (out / 'figures.txt').read_text()
            assert f'burst acquiring: {option["label"]}' in notes, notes
    finally:
        e['report'] = primary


@pytest.mark.parametrize('field', ['metric', 'gain', 'rate'])
def test_abort_in_acquisition_with_a_wrong_field_is_found(built, field):
    expected, out = built['dmd_cov_abort_states']
    e = burst_named(expected, 'acquiring')
    primary = e['report']
    e['report'] = dict(e['options'][1]['report'])
    e['report'][field] += 1
    try:
        fake_outputs(expected, out)
    finally:
        e['report'] = primary
    problems = dmd_case.compare(expected, out)
    assert any('matches none of the 2 outcomes' in p for p in problems), problems
    assert any(f'report {field} ' in p for p in problems), problems


def test_abort_before_the_span_ends_with_acquisition_fields_is_found(built):
    expected, out = built['dmd_cov_abort_states']
    e = burst_named(expected, 'armed')
    assert 'options' not in e and e['report']['metric'] == 0
    primary = e['report']
    e['report'] = dict(primary, metric=1234)
    try:
        fake_outputs(expected, out)
    finally:
        e['report'] = primary
    problems = dmd_case.compare(expected, out)
    assert any('burst armed' in p and 'report metric 1234' in p for p in problems), problems


def test_abort_in_write_out_without_its_llrs_is_found(built):
    expected, out = built['dmd_cov_abort_states']
    e = burst_named(expected, 'writing')
    assert e['report']['status'] == 5 and e['report']['detail'] == 2
    assert e['report']['metric'] != 0 and e['report']['rate'] == 0
    plan = e['llr']
    saved = dict(plan)
    plan['lowest'] = -1
    plan['highest'] = -1
    fake_outputs(expected, out)
    plan.update(saved)
    problems = dmd_case.compare(expected, out)
    assert any('burst writing: requests 0 to -1 written' in p for p in problems), problems


def test_stop_states_from_the_sample_times(tmp_path):
    spec = json.loads((CASES / 'dmd_cov_abort_states.json').read_text())
    for event in spec['events']:
        if event.get('burst') == 'armed':
            event['state'] = 'tracking'
    with pytest.raises(ValueError, match='meets it acquiring, not tracking'):
        dmd_case.build(spec, tmp_path)


def report_lines(expected, out):
    """Indices of the report write lines of the fake log, in report order."""
    size = 1 << expected['ring_log2']
    lines = (out / 'b.log').read_text().splitlines()
    low = expected['rpt_base']
    return lines, [i for i, line in enumerate(lines) if line.startswith('b ')
                   and low <= int(line.split()[2], 16) < low + 32 * size]


def test_late_report_is_found(built):
    expected, out = built['dmd_throughput_r4']
    order = report_order(expected)
    fake_outputs(expected, out, order)
    lines, reports = report_lines(expected, out)
    e = order[5]
    late = e['last_sample'] + 16 * 4 * e['r'] + 8000 + 1
    lines[reports[5]] = lines[reports[5]].replace('b 1 ', f'b {late} ', 1)
    (out / 'b.log').write_text('\n'.join(lines) + '\n')
    problems = dmd_case.compare(expected, out)
    assert any(p.startswith('latency: burst ') for p in problems), problems


def test_slow_recovery_is_found(built):
    expected, out = built['dmd_err_desc_bus']
    order = report_order(expected)
    fake_outputs(expected, out, order)
    lines, reports = report_lines(expected, out)
    first = next(i for i, e in enumerate(order) if e['kind'] == 'desc_bus')
    lines[reports[first]] = lines[reports[first]].replace('b 1 ', 'b 2002 ', 1)
    (out / 'b.log').write_text('\n'.join(lines) + '\n')
    problems = dmd_case.compare(expected, out)
    assert any(p.startswith('recovery: burst ') for p in problems), problems


def test_figures_without_the_player_start_fail(built):
    expected, out = built['dmd_err_llr_bus']
    fake_outputs(expected, out)
    lines = (out / 'b.log').read_text().splitlines()
    (out / 'b.log').write_text('\n'.join(line for line in lines if line[0] != 's') + '\n')
    problems = dmd_case.compare(expected, out)
    assert any('start of the sample player' in p for p in problems), problems


@pytest.mark.parametrize('name', SWEEPS)
def test_withdraw_sweep_has_a_trial_per_delay(built, name):
    expected, out = built[name]
    spec = json.loads((CASES / f'{name}.json').read_text())
    delays = range(*spec['withdraw']['delays'])
    lines = (out / 'script.txt').read_text().splitlines()
    assert sum(line.startswith('withdraw ') for line in lines) == len(delays)
    assert sum(line.startswith('reset ') for line in lines) == len(delays)
    assert lines[-1] == 'withdraw_both'
    assert expected['bursts'] == []


def test_llr_error_range_covers_one_axi_burst(built):
    expected, _ = built['dmd_err_first_abort']
    assert expected['error_ranges'] == [[0x1000C0, 0x100100]]


def test_report_on_another_channel_is_found(built):
    expected, out = built['dmd_fetch_long_ring4']
    assert expected['match'] == 'channel'
    fake_outputs(expected, out)
    path = out / expected['snapshots'][0]['file']
    data = bytearray(bytes.fromhex(''.join(path.read_text().split())))
    data[1] ^= 1
    path.write_text(hex_lines(bytes(data)))
    problems = dmd_case.compare(expected, out)
    assert any('no report' in p for p in problems), problems


def plain(spec):
    """A one-phase case without events, faults or forced outcomes, rung at time 0."""
    if 'report_queue' in spec:
        spec = dmd_case.report_queue_spec(spec['report_queue'])
    if 'phases' in spec or spec.get('events') or spec.get('throughput', {}).get('refill'):
        return False
    if 'withdraw' in spec:
        return False
    return all(not ({'desc_fault', 'llr_error', 'expect', 'ring_at', 'pointer', 'raw'} & set(b))
               for b in spec.get('bursts', []))


PLAIN = [name for name in NAMES
         if plain(json.loads((CASES / f'{name}.json').read_text()))]


def test_some_cases_are_plain():
    assert len(PLAIN) >= 5, PLAIN


@pytest.mark.parametrize('name', PLAIN)
def test_case_agrees_with_the_burst_level_run(name):
    """The builder's reports and LLR bytes against block.run on the same input stream."""
    from wfec_dmd_model import block, descriptor, regs

    spec = json.loads((CASES / f'{name}.json').read_text())
    if 'random' in spec:
        spec = dmd_case.random_spec(spec['random'])
    if 'throughput' in spec:
        spec = dmd_case.throughput_spec(spec['throughput'])
    case = dmd_case.Case(spec)
    dmd_case._place(case)
    dmd_case._generate(case)
    sets = case.coefficient_sets()
    dmd_case._buffers(case, sets)
    expected = [dmd_case._predict(case, b) for b in case.bursts]

    settings = block.Settings(
        ch_enable=sum(1 << ch for ch in case.channels),
        coef_words=regs.coef_words(sets), uw_words=dmd_case.regs_uw_words(case),
        uw_written=[slot in case.uw_slots for slot in range(4)],
        threshold=case.threshold, loop_gain=regs.loop_gain_value(case.kp, case.ki),
        desc_base=case.desc_base, rpt_base=case.rpt_base, ring_log2=case.ring_log2)
    for ch, c in case.channels.items():
        settings.channels[ch] = block.ChannelSettings(
            r=c['r'], gain=dmd_case.number(c['gain']), cset=c.get('cset', 0),
            nco=regs.nco_word(c.get('freq', 0.0)), enable_time=0)
    memory = block.Memory()
    for b in case.bursts:
        words = dmd_case._descriptor_words(case, b)
        memory.write(case.desc_base + 32 * (b['pointer'] % case.ring_size),
                     descriptor.to_bytes(words))
    results = block.run(settings, memory, case.xi, case.xq, 0, len(case.bursts))

    assert len(results) == len(expected)
    for got, want in zip(results, expected):
        fields = got.report._asdict()
        for key, value in want['report'].items():
            if key in got.free_fields:
                continue
            assert fields[key] == value, (want['name'], key, fields[key], value)
        if want['llr'] is not None:
            data = bytes.fromhex(want['llr']['data'])
            written = b''.join(bytes(chunk) for _, chunk in got.writes)
            assert written == data[:len(written)] and len(written) == len(data), want['name']
