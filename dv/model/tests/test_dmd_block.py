import numpy as np
import pytest

from dmd_stimulus import (DESC_BASE, OUT_BASE, RPT_BASE, add_burst, burst_symbols,
                          coefficient_set, quantize, uw_table)
from wfec_dmd_model import block, regs
from wfec_dmd_model import descriptor as dsc
from wfec_dmd_model import report as rpt
from wfec_dmd_model.sizes import (ST_ABORT, ST_BUS, ST_ILLEGAL, ST_LATE, ST_NO_UW,
                                  ST_OK, ST_OVERRUN, ST_PARITY, ST_WATCHDOG)

RING_LOG2 = 3
HEAD = 6
TABLE = uw_table()
UW_LENGTHS = {0: 32, 1: 48, 2: 64}

# name: channel, start, data symbols, uw slot, uw length code, Pl, Pp, W, gain
BURSTS = {
    'a': (0, 2003, 200, 0, 2, 8, 64, 2, None),
    'c': (1, 3001, 150, 2, 1, 4, 32, 8, None),
    'b': (0, 7005, 100, 1, 0, 0, 0, 1, 3000),
}


def build(extra=()):
    rng = np.random.default_rng(21)
    wave = np.zeros(14000, dtype=np.complex128)
    settings = block.Settings(ch_enable=0b011, threshold=0x0800,
                              loop_gain=regs.loop_gain_value(7, 16),
                              desc_base=DESC_BASE, rpt_base=RPT_BASE,
                              ring_log2=RING_LOG2)
    settings.channels[0] = block.ChannelSettings(r=4, gain=regs.gain_value(8, 1024),
                                                 enable_time=100)
    settings.channels[1] = block.ChannelSettings(r=8, gain=regs.gain_value(12, 1024),
                                                 cset=1, nco=regs.nco_word(0.2))
    settings.coef_words = regs.coef_words([coefficient_set()] * 2)
    settings.uw_words = sum((regs.uw_words(TABLE[s]) for s in range(4)), [])
    settings.uw_written = [True, True, True, False]
    memory = block.Memory()
    sent = {}
    order = ['a', 'd', 'c', 'e', 'b', 'f'] + list(extra)
    for slot, name in enumerate(order):
        index = (HEAD + slot) % (1 << RING_LOG2)
        address = OUT_BASE + 0x1000 * slot
        if name in BURSTS:
            ch, start, n, uw, code, pl, pp, w, gain = BURSTS[name]
            length = UW_LENGTHS[code]
            bits = rng.integers(0, 2, (n, 2))
            symbols = burst_symbols(TABLE[uw, :length], bits, pl, pp)
            r = settings.channels[ch].r
            add_burst(wave, r, start, symbols, 500, phase=0.3 + slot,
                      freq=0.002 * (slot - 2), carrier=0.2 if ch == 1 else 0.0)
            words = dsc.pack(channel=ch, w=w, uw_index=uw, uw_length=code, pl=pl,
                             pp=pp if pl else 0, start=start, n=n, output=address,
                             gain_fixed=int(gain is not None), gain=gain or 0)
            sent[index] = bits
        elif name == 'd':
            words = dsc.pack(channel=2, w=1, uw_length=2, n=100, start=5000,
                             output=address)
        elif name == 'e':
            words = dsc.pack(channel=0, w=1, uw_length=0, n=100, start=20,
                             output=address)
        elif name == 'f':
            words = dsc.pack(channel=1, w=0, uw_length=2, n=64, start=11000,
                             output=address)
        elif name == 'early':
            words = dsc.pack(channel=0, w=0, uw_length=0, n=64, start=2003 + 16 * 40,
                             output=address)
        memory.write(DESC_BASE + 32 * index, dsc.to_bytes(words))
    wave += rng.normal(0, 30, (len(wave), 2)) @ np.array([1, 1j])
    xi, xq = quantize(wave)
    return settings, memory, xi, xq, sent, len(order)


@pytest.fixture(scope='module')
def scenario():
    settings, memory, xi, xq, sent, count = build()
    results = block.run(settings, memory, xi, xq, HEAD, HEAD + count)
    return settings, results, sent


def by_index(results):
    return {e.index: e for e in results}


def test_noiseless_bursts_give_the_sent_bits(scenario):
    _, results, sent = scenario
    found = by_index(results)
    for index, bits in sent.items():
        e = found[index]
        assert e.report.status == ST_OK and e.report.detail == 0
        assert e.report.llr_bytes == 2 * len(bits)
        data = np.frombuffer(b''.join(bytes(d) for _, d in e.writes), dtype=np.int8)
        assert len(data) == 2 * len(bits)
        assert np.array_equal((data < 0).astype(np.int64), bits.reshape(-1))
        assert np.all(np.abs(data) >= 8)
        assert e.writes[0][0] == OUT_BASE + 0x1000 * ((index - HEAD) % 8)
        assert e.report.amplitude > 0 and e.report.metric >= e.report.threshold
    assert found[(HEAD + 4) % 8].report.gain == 3000
    assert found[HEAD].report.gain == found[HEAD].acq.gain

    # burst a starts one input sample (4/64 symbol) before its nominal sample
    assert abs(found[HEAD].report.offset + 4) <= 4


def test_illegal_late_and_missed(scenario):
    _, results, _ = scenario
    found = by_index(results)
    assert found[(HEAD + 1) % 8].report == rpt.Report(index=(HEAD + 1) % 8, channel=2,
                                                      status=ST_ILLEGAL, detail=2,
                                                      seq=HEAD + 1)
    assert found[(HEAD + 3) % 8].report == rpt.Report(index=(HEAD + 3) % 8, status=ST_LATE,
                                                      seq=HEAD + 3)
    missed = found[(HEAD + 5) % 8].report
    assert missed.status == ST_NO_UW and missed.channel == 1
    assert 0 < missed.metric < missed.threshold
    assert (missed.offset, missed.amplitude, missed.gain, missed.llr_bytes) == (0, 0, 0, 0)
    assert not found[(HEAD + 5) % 8].writes
    assert block.counters(results) == (1, 1, 0)
    assert [e.ran for e in results] == [True, False, True, False, True, True]


def ring_words(results, order, first_pointer):
    found = by_index(results)
    out = []
    for offset, index in enumerate(order):
        _, phase = rpt.ring_slot(first_pointer + offset, RING_LOG2)
        out.append(rpt.pack(found[index].report._replace(phase=phase)))
    return out


def test_report_order_rules(scenario):
    _, results, _ = scenario
    a, d, c, e, b, f = [(HEAD + k) % 8 for k in range(6)]
    for order in ([d, e, a, c, b, f], [e, d, c, f, a, b], [a, b, c, d, e, f]):
        assert block.check_reports(results, ring_words(results, order, 5), 5, RING_LOG2) == []
    problems = block.check_reports(results, ring_words(results, [b, a, c, d, e, f], 5), 5,
                                   RING_LOG2)
    assert any('ring order' in p for p in problems)
    words = ring_words(results, [a, c, d, e, b, f], 5)
    words[3][0] ^= 1 << 31
    assert any('phase' in p for p in block.check_reports(results, words, 5, RING_LOG2))
    words = ring_words(results, [a, c, d, e, b], 5)
    assert any('no report' in p for p in block.check_reports(results, words, 5, RING_LOG2))
    words = ring_words(results, [a, c, d, e, b, f], 5)
    words[0][6] += 1
    assert any('llr_bytes' in p for p in block.check_reports(results, words, 5, RING_LOG2))


def test_overlapping_burst_is_late():
    settings, memory, xi, xq, _, count = build(extra=['early'])
    results = block.run(settings, memory, xi, xq, HEAD, HEAD + count)
    assert results[-1].report.status == ST_LATE
    assert results[0].report.status == ST_OK


def test_forced_outcomes():
    settings, memory, xi, xq, _, count = build()
    a, d, c, e, b, f = [(HEAD + k) % 8 for k in range(6)]
    outcomes = {a: block.Outcome(block.LLR_BUS, request=1),
                c: block.Outcome(block.STOPPED, status=ST_OVERRUN),
                b: block.Outcome(block.ABORT_PENDING),
                f: block.Outcome(block.DESC_BUS, resp=3),
                d: block.Outcome(block.LLR_PARITY, request=0)}
    results = by_index(block.run(settings, memory, xi, xq, HEAD, HEAD + count, outcomes))
    assert results[a].report.status == ST_BUS and results[a].report.detail == 1
    sizes = [128, 128, 128, 16]
    assert results[a].llr_bytes_allowed == (128, 256, 272)
    assert len(results[a].writes) == 1 and len(results[a].optional_writes) == 3
    assert results[c].report.status == ST_OVERRUN and results[c].report.rate == 0
    assert results[c].llr_bytes_allowed == (0, 128, 256, 300)
    assert results[b].report == rpt.Report(index=b, status=ST_ABORT, detail=1,
                                   seq=results[b].pointer)
    assert results[f].report == rpt.Report(index=f, channel=1, status=ST_BUS, detail=0x30,
                                   seq=results[f].pointer)
    assert results[d].report.status == ST_ILLEGAL
    assert sum(sizes) == 400

    words = ring_words(list(results.values()), [a, b, c, d, e, f], 0)
    assert block.check_reports(list(results.values()), words, 0, RING_LOG2) == []
    words[0][6] = words[0][6] & ~0x7FFF | 272
    assert block.check_reports(list(results.values()), words, 0, RING_LOG2) == []
    words[0][6] = 400
    assert block.check_reports(list(results.values()), words, 0, RING_LOG2) != []

    parity = block.run(settings, memory, xi, xq, HEAD, HEAD + 1,
                       {a: block.Outcome(block.LLR_PARITY, request=3)})[0]
    assert parity.report.status == ST_PARITY and parity.report.detail == 2
    assert parity.llr_bytes_allowed == (384,)


def test_stop_states():
    settings, memory, xi, xq, _, count = build()
    a, c = HEAD % 8, (HEAD + 2) % 8
    clean = by_index(block.run(settings, memory, xi, xq, HEAD, HEAD + count))
    sizes = (0, 128, 256, 384, 400)

    def stopped(state, status=ST_ABORT):
        outcomes = {a: block.Outcome(block.STOPPED, status=status, state=state)}
        return by_index(block.run(settings, memory, xi, xq, HEAD, HEAD + count, outcomes))

    # before the acquisition result every word but word 0 is zero and nothing is written
    results = stopped(block.STOP_ACQUIRING)
    assert results[a].report == rpt.Report(index=a, status=ST_ABORT, detail=2,
                                   seq=results[a].pointer)
    assert not results[a].free_fields and not results[a].writes
    assert not results[a].optional_writes
    assert results[c].report == clean[c].report

    # after it the acquisition words are fixed and any prefix of the requests is written
    results = stopped(block.STOP_TRACKING)
    want = clean[a].report._replace(status=ST_ABORT, detail=2, rate=0, llr_bytes=0)
    assert results[a].report == want and results[a].free_fields == ('llr_bytes',)
    assert results[a].llr_bytes_allowed == sizes
    assert not results[a].writes and len(results[a].optional_writes) == 4

    # in write-out every request has been accepted, so every byte is written and counted
    results = stopped(block.STOP_WRITING)
    want = clean[a].report._replace(status=ST_ABORT, detail=2, rate=0)
    assert results[a].report == want and want.llr_bytes == 400
    assert not results[a].free_fields and not results[a].optional_writes
    assert [(addr, bytes(data)) for addr, data in results[a].writes] == \
        [(addr, bytes(data)) for addr, data in clean[a].writes]

    results = stopped(block.STOP_ACQUIRING, ST_WATCHDOG)
    assert results[a].report == rpt.Report(index=a, status=ST_WATCHDOG, detail=2,
                                   seq=results[a].pointer)

    words = ring_words(list(results.values()), [(HEAD + k) % 8 for k in range(count)], 0)
    assert block.check_reports(list(results.values()), words, 0, RING_LOG2) == []
    words[0][1] = 1
    assert any('metric' in p for p in
               block.check_reports(list(results.values()), words, 0, RING_LOG2))


def test_sample_parity_errors():
    settings, memory, xi, xq, _, count = build()
    flags = np.zeros(2000, dtype=np.int64)
    flags[300] = 1
    result = block.run(settings, memory, xi, xq, HEAD, HEAD + 1, sample_err={0: flags})[0]
    assert result.report.status == ST_PARITY and result.report.detail == 1
    assert result.report.metric > 0 and result.report.llr_bytes == 0 and not result.writes

    # a data sample far from the pilot blocks marks one beat of request 1
    flags[:] = 0
    flags[566] = 1
    clean = block.run(settings, memory, xi, xq, HEAD, HEAD + 1)[0]
    result = block.run(settings, memory, xi, xq, HEAD, HEAD + 1, sample_err={0: flags})[0]
    assert result.report.status == ST_PARITY and result.report.detail == 2
    assert result.llr_bytes_allowed == (128, 256, 272)
    assert result.writes[0][0] == clean.writes[0][0]
    assert np.array_equal(result.writes[0][1], clean.writes[0][1])
    addr, data = result.writes[1]
    assert addr == clean.writes[1][0] and 0 < len(data) < 128 and len(data) % 8 == 0
    assert np.array_equal(data, clean.writes[1][1][:len(data)])
    assert len(result.optional_writes) == 2
