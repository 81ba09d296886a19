import json
import math
import os
import sys
from pathlib import Path

import numpy as np

import wfec_dmd_model

# every folder named wfec_dmd_model on the path joins the package
for _entry in sys.path:
    _folder = os.path.join(_entry or '.', 'wfec_dmd_model')
    if os.path.isdir(_folder) and _folder not in list(wfec_dmd_model.__path__):
        wfec_dmd_model.__path__.append(_folder)

from wfec_dmd_model import block, car, channel, demap, descriptor, float_rx, frontend  # noqa: E402
from wfec_dmd_model import mfilter, regs, report, sbuf, trk  # noqa: E402

MASK32 = 0xFFFF_FFFF
FILL = 0xA5
GUARD = 16
GAP = 64
LONG_GAP = 4000

# commands of an event start this many lines before the end of its gap
GAP_LEAD = 24
SETTLE = 64

# report status
OK, BUS, PARITY, ILLEGAL, WATCHDOG, ABORT, NO_UW, LATE, OVERRUN = range(9)

# statuses of bursts that became running, which keep ring order on their channel
RAN = {'ok', 'llr_bus', 'llr_parity', 'acq_parity', 'watchdog', 'abort_acquiring',
       'abort_running', 'abort_writing', 'no_uw', 'overrun'}

# Longest time from a complete span to its acq_done, in cycles, for 64-symbol UWs and
# W <= 8 under any mix of channels: the response times of the sample buffer's history
# bound. An R between two rows takes the row above it.
ACQ_RESPONSE = {4: 2160, 5: 2432, 8: 3888, 16: 6396, 32: 11548, 64: 21908, 128: 22896,
                256: 22896}

# cycles that a script command waits for the last LLR beat of a burst in write-out
WRITE_WAIT = 200000

# cycles that a doorbell waits for DESC_HEAD to pass the slot it writes
HEAD_WAIT = 400000

# a burst that never ran reports before an older running burst of its channel when the
# older one still needs this many input samples after the younger one ends
ORDER_MARGIN = 4000


def number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


class Case:
    def __init__(self, spec):
        self.spec = spec
        self.seed = number(spec.get('seed', 1))
        self.rng = np.random.default_rng(self.seed)
        self.uw_table = channel.uw_table(number(spec.get('uw_seed', channel.UW_SEED)))
        self.uw_slots = spec.get('uw_slots', [0, 1, 2, 3])
        self.threshold = number(spec.get('threshold', 0x0800))
        gains = spec.get('loop_gain', {'kp': 7, 'ki': 16})
        self.kp, self.ki = gains['kp'], gains['ki']
        ring = spec.get('ring', {})
        self.ring_log2 = ring.get('log2', 5)
        self.ring_size = 1 << self.ring_log2
        self.desc_base = number(ring.get('desc_base', 0x0001_0000))
        self.wait_head = bool(ring.get('wait_head', False))
        self.rpt_base = number(ring.get('rpt_base', 0x0002_0000))
        self.axi = spec.get('axi', {})
        self.wdog = number(spec.get('watchdog', 0))
        self.channels = {c['ch']: dict(c) for c in spec['channels']}
        self.bursts = [dict(b) for b in spec['bursts']]
        self.events = [dict(e) for e in spec.get('events', [])]
        self.by_name = {}
        for pointer, burst in enumerate(self.bursts):
            burst['pointer'] = burst.get('pointer', pointer)
            burst['order'] = pointer
            burst.setdefault('name', f'b{pointer}')
            self.by_name[burst['name']] = burst

    # coefficient sets and channel set-up
    def coefficient_sets(self):
        sets = []
        for entry in self.spec.get('coef_sets', [{'rolloff': 0.25}]):
            taps = float_rx.mf_taps(entry.get('rolloff', 0.25), entry.get('droop_r'))
            scaled = np.rint(taps[:16] / taps.sum() * 2**15).astype(np.int64)
            sets.append(scaled)
        return np.array(sets, dtype=np.int64)

    def intervals(self, ch):
        """Enable intervals [start, end) of a channel in input sample times."""
        edges = [(0, 'enable')] if self.channels[ch].get('enabled', True) else []
        for event in self.events:
            if event['kind'] in ('enable', 'disable') and event['ch'] == ch:
                edges.append((number(event['at']), event['kind']))
        edges.sort(key=lambda e: e[0])
        spans = []
        for time, kind in edges:
            if kind == 'enable' and (not spans or spans[-1][1] is not None):
                spans.append([time, None])
            elif kind == 'disable' and spans and spans[-1][1] is None:
                spans[-1][1] = time
        return [(s, self.length if e is None else e) for s, e in spans]

    def interval_of(self, ch, time):
        for index, (start, end) in enumerate(self.intervals(ch)):
            if start <= time < end:
                return index
        return None


def _burst_layout(b):
    uw_len = b.get('uw_len', 64)
    return uw_len, number(b['n']), b.get('pl', 0), b.get('pp', 0) if b.get('pl', 0) else 0


def _truth_start(enable, r, nominal, timing):
    return enable + 2 * r * nominal - (31 * r + 4) / 2 + timing * 4 * r


def _nominal_time(enable, r, nominal):
    return descriptor.sample0_time(enable, r) + 2 * r * nominal


def _last_sample(enable, r, b):
    """Input sample that ends the burst's last symbol, from the generator's symbol period."""
    uw_len, n, pl, pp = _burst_layout(b)
    symbols = trk.symbol_count(uw_len, n, pl, pp)
    period = 4 * r / (1 + b.get('ppm', 0.0) * 1e-6)
    start = _truth_start(enable, r, b['symbol'], b.get('timing', 0.0))
    return math.floor(start + period * (symbols - 0.5))


def _end_time(enable, r, b):
    uw_len, n, pl, pp = _burst_layout(b)
    symbols = trk.symbol_count(uw_len, n, pl, pp)
    return int(_truth_start(enable, r, b['symbol'], b.get('timing', 0.0)) + 4 * r * (symbols + 8))


def _place(case):
    """Enable time of each burst's channel at its doorbell, data end times, stream length."""
    case.length = 1 << 40
    ends = []
    for b in case.bursts:
        c = case.channels[b['ch']]
        index = case.interval_of(b['ch'], number(b.get('ring_at', 0)))
        enable = case.intervals(b['ch'])[index][0] if index is not None else 0
        b['enable_time'] = enable
        b['data_end'] = _end_time(enable, c['r'], b) if 'symbol' in b else 0
        b['last_sample'] = _last_sample(enable, c['r'], b) if 'symbol' in b else None
        ends.append(b['data_end'])
    last_event = max([number(e.get('at', 0)) for e in case.events]
                     + [number(case.spec.get('reset_at', 0))])
    case.length = max(ends + [last_event]) + number(case.spec.get('tail', 4000))


def _generate(case):
    """12-bit input samples of every valid time."""
    carriers = []
    for ch, c in case.channels.items():
        carrier = channel.Carrier(nco=regs.nco_word(c.get('freq', 0.0)), r=c['r'])
        for b in case.bursts:
            if b['ch'] != ch or not b.get('present', True) or 'symbol' not in b:
                continue
            uw_len, n, pl, pp = _burst_layout(b)
            bits = case.rng.integers(0, 2, (n, 2))
            carrier.bursts.append(channel.Burst(
                start=_truth_start(b['enable_time'], c['r'], b['symbol'], b.get('timing', 0.0)),
                n_data=n, esn0_db=b.get('esn0', 10.0), uw_index=b.get('uw', 0),
                uw_len=uw_len, pilot_len=pl, pilot_period=pp if pl else 0,
                phase=b.get('phase', 0.0), freq=b.get('freq', 0.0), ppm=b.get('ppm', 0.0),
                bits=bits))
        carriers.append(carrier)
    x, _ = channel.generate(carriers, case.length, case.rng, table=case.uw_table)
    case.xi, case.xq = channel.quantize12(x, case.spec.get('backoff_db', 12.0))


def _nco_words(case, ch, start, end):
    base = regs.nco_word(case.channels[ch].get('freq', 0.0))
    words = np.full(end - start, base, dtype=np.int64)
    for event in sorted(case.events, key=lambda e: number(e['at'])):
        if event['kind'] == 'nco' and event['ch'] == ch:
            at = number(event['at'])
            word = regs.nco_word(event['freq'])
            words[max(0, at - start):] = word
    return words


def _auto_gain(case, ch, mi, mq, coefficients):
    """CH_GAIN that puts the buffer samples near 4096 rms over the channel's bursts."""
    r = case.channels[ch]['r']
    ci = frontend.cic(mi, r).astype(np.float64)
    cq = frontend.cic(mq, r).astype(np.float64)
    taps = mfilter.taps(coefficients) / 2**15
    yi = np.convolve(ci, taps)[::2]
    yq = np.convolve(cq, taps)[::2]
    power = yi**2 + yq**2
    level = math.sqrt(max(power[len(power) // 4:].mean(), 1e-9))
    factor = 4096.0 / level
    shift = max(0, math.ceil(-math.log2(factor)))
    mantissa = int(min(2047, max(1, round(factor * 2**(shift + 10)))))
    return regs.gain_value(min(shift, 31), mantissa)


def _buffers(case, sets):
    """Buffer samples (i, q) and err flags of every enable interval of every channel."""
    case.buffer = {}
    for ch, c in case.channels.items():
        r = c['r']
        for index, (start, end) in enumerate(case.intervals(ch)):
            xi = case.xi[start:end]
            xq = case.xq[start:end]
            words = _nco_words(case, ch, start, end)
            phases = frontend.nco_phases(words, len(xi))
            mi, mq = frontend.mix(xi, xq, phases)
            if 'gain' not in c:
                c['gain'] = _auto_gain(case, ch, mi, mq, sets[c.get('cset', 0)])
            shift, mantissa = regs.gain_fields(number(c['gain']))
            li = frontend.gain(frontend.cic(mi, r), shift, mantissa)
            lq = frontend.gain(frontend.cic(mq, r), shift, mantissa)
            yi, yq = mfilter.filter_channel(li, lq, sets[c.get('cset', 0)])

            # a disabled channel's bursts are cut, and the model may look past the cut
            if end < case.length:
                yi = np.concatenate([yi, np.zeros(4096, dtype=np.int64)])
                yq = np.concatenate([yq, np.zeros(4096, dtype=np.int64)])
            case.buffer[(ch, index)] = {'i': yi, 'q': yq,
                                        'err': np.zeros(len(yi), dtype=np.int64),
                                        'start': start, 'end': end}


def _outputs_before(r, m):
    """Filter outputs of a channel formed from its first m input samples."""
    return max(0, m // (2 * r))


def _single_channel(case, time):
    enabled = [ch for ch in case.channels if case.interval_of(ch, time) is not None]
    if len(enabled) != 1:
        raise ValueError(f'an injection at {time} needs exactly one enabled channel')
    return enabled[0]


def _apply_sample_injections(case):
    """Err flags that matched-filter and buffer injections place on buffer samples."""
    for event in case.events:
        if event['kind'] != 'inject' or event['group'] not in (1, 2):
            continue
        time = number(event['at'])
        ch = _single_channel(case, time)
        r = case.channels[ch]['r']
        index = case.interval_of(ch, time)
        buffer = case.buffer[(ch, index)]
        m = time - buffer['start']
        if event['group'] == 1:
            n = 0
            while (2 * n + 2) * r - 1 < m:
                n += 1
            buffer['err'][n + 1:n + 16] = 1
        else:
            first = 4 * (_outputs_before(r, m) // 4)
            buffer['err'][first:first + 4] = 1


def _symbol_injection(case, b, positions, layout):
    """Data symbol (store) or output word (demapper) marked by a group 3 or 4 injection."""
    for event in case.events:
        if event['kind'] != 'inject' or event['group'] not in (3, 4):
            continue
        if event.get('burst') != b['name']:
            continue
        time = number(event['at'])
        r = case.channels[b['ch']]['r']
        buffer = case.buffer[(b['ch'], b['interval'])]
        written = 4 * (_outputs_before(r, time - buffer['start']) // 4)

        # the tracker has caught up in the long gap, so the next symbol is the first one
        # whose samples are not yet written
        first = next((k for k, m in enumerate(positions) if m + 3 > written), None)
        if first is None:
            raise ValueError(f'burst {b["name"]} has every symbol before the injection')
        kinds = trk.symbol_kinds(layout.uw_length, layout.ndata, layout.pl, layout.pp)
        data_index = np.cumsum(kinds == 1) - 1
        if event['group'] == 3:
            later = [k for k in range(first, len(kinds)) if kinds[k] == 1]
            if not later:
                raise ValueError(f'burst {b["name"]} has no data symbol after the injection')
            return 'symbol', int(data_index[later[0]])
        released = _released_data(layout, kinds, first)
        return 'word', released // 4
    return None


def _released_data(layout, kinds, produced):
    """Data symbols released for derotation once symbols 0 .. produced - 1 have arrived."""
    if layout.blocks == 0:
        return int((kinds[:produced] == 1).sum())
    arrived = 0
    for j in range(1, layout.blocks + 1):
        if car.block_start(layout, j) + layout.pl <= produced:
            arrived = j
    first = min(max(layout.lookahead, 1), layout.blocks)
    ready = arrived if arrived >= first else -1
    released = 0
    group = 0
    for t, kind in enumerate(kinds[:produced]):
        if kind == 2 and kinds[t - 1] != 2:
            group += 1
        state = min(group + layout.lookahead, layout.blocks)
        if kind == 1 and (state == 0 or state <= ready):
            released += 1
    return released


def regs_uw_words(case):
    """The 16 UW words as the script writes them, unwritten slots zero."""
    words = [0] * 16
    for slot in case.uw_slots:
        words[4 * slot:4 * slot + 4] = regs.uw_words(case.uw_table[slot])
    return words


def _descriptor_words(case, b):
    c = case.channels[b['ch']]
    uw_len, n, pl, pp = _burst_layout(b)
    enable = b['enable_time']
    start = number(b['start']) if 'start' in b else _nominal_time(enable, c['r'], b['symbol'])
    fields = dict(channel=b['ch'], w=b.get('w', 4), uw_index=b.get('uw', 0),
                  uw_length=(32, 48, 64).index(uw_len), pl=pl, pp=pp,
                  gain_fixed=1 if 'gain' in b else 0, start=start & MASK32, n=n,
                  gain=number(b.get('gain', 0)), output=number(b['out']))
    fields.update({k: number(v) for k, v in b.get('fields', {}).items()})
    words = descriptor.pack(**fields)
    for word, value in b.get('raw', {}).items():
        words[int(word)] |= number(value)
    return words


def _llr_plan(case, b, data, requests, fail=None, fail_kind=None, bad_word=None,
              lowest=-1, highest=None):
    """Allowed LLR writes: a prefix 0 .. a of the requests, lowest <= a <= highest."""
    if highest is None:
        highest = len(requests) - 1
    return {'out': number(b['out']), 'data': bytes(data).hex(),
            'requests': [[r.first_word, r.beats, demap.request_bytes(r)] for r in requests],
            'fail': fail, 'fail_kind': fail_kind, 'bad_word': bad_word,
            'lowest': lowest, 'highest': highest, 'file': f'llr_{b["order"]}.hex',
            'words': -(-len(data) // 8)}


def _requests_needing(case, b, positions, layout, time):
    """Highest request whose words depend only on samples formed before a time."""
    r = case.channels[b['ch']]['r']
    buffer = case.buffer[(b['ch'], b['interval'])]
    formed = _outputs_before(r, time - buffer['start'])
    kinds = trk.symbol_kinds(layout.uw_length, layout.ndata, layout.pl, layout.pp)
    produced = sum(1 for m in positions if m + 2 < formed)
    released = _released_data(layout, kinds, produced)
    words = released // 4
    highest = -1
    for index, request in enumerate(demap.requests(number(b['out']), layout.ndata, b['ch'])):
        if request.first_word + request.beats <= words:
            highest = index
    return highest


def _acq_response(r):
    return next((v for k, v in sorted(ACQ_RESPONSE.items()) if k >= r), ACQ_RESPONSE[256])


def _stop_state(case, b, expect, stops):
    """Time of a running burst's first stop and the state in which it meets the burst.

    The stop is written before the input sample at its time. Up to the sample that
    completes the span no acquisition result can precede it ('acquiring'). Past the
    history bound's response time the result has surely arrived ('tracking'), and in
    between either can come first ('either'). An abort with state 'writing' waits for the
    burst's last LLR beat while the testbench holds the write responses.
    """
    first = min(stops, key=lambda e: number(e['at']))
    stop = number(first['at'])
    wanted = first.get('state') if first['kind'] == 'abort' else None
    if wanted == 'writing':
        return stop, 'writing'
    if stop <= expect['arm_time']:
        raise ValueError(f'burst {b["name"]}: the stop at {stop} may find it pending')
    for older in case.bursts:
        if (older['ch'] == b['ch'] and older['order'] < b['order'] and 'symbol' in older
                and older['data_end'] > stop
                and not any(e.get('burst') == older['name'] and number(e['at']) < stop
                            for e in case.events if e['kind'] == 'abort')):
            raise ValueError(f'burst {b["name"]}: the stop at {stop} may find it pending '
                             f'behind {older["name"]}')
    if stop <= expect['close_time']:
        state = 'acquiring'
    elif stop <= expect['close_time'] + _acq_response(case.channels[b['ch']]['r']):
        state = 'either'
    else:
        state = 'tracking'
    if wanted not in (None, state) and not (wanted == 'acquiring' and state == 'either'):
        raise ValueError(f'burst {b["name"]}: the stop at {stop} meets it {state}, '
                         f'not {wanted}')
    return stop, state


def _check_hold(case, b, positions, layout, stop):
    """Write responses must be held from before the burst's first LLR word to past the stop."""
    holds = sorted((number(e['at']), bool(e['hold'])) for e in case.events
                   if e['kind'] == 'hold_b')
    before = [(t, on) for t, on in holds if t <= stop]
    if not before or not before[-1][1]:
        raise ValueError(f'burst {b["name"]}: write responses are not held at its abort')
    if _requests_needing(case, b, positions, layout, before[-1][0]) >= 0:
        raise ValueError(f'burst {b["name"]}: write responses are held after its first request')
    if not any(t > stop and not on for t, on in holds):
        raise ValueError(f'burst {b["name"]}: write responses are never released')


def _predict(case, b):
    """Expected report options and LLR writes of one burst."""
    c = case.channels[b['ch']]
    uw_len, n, pl, pp = _burst_layout(b)
    words = _descriptor_words(case, b)
    ring_time = number(b.get('ring_at', 0))
    zero = report.Report(index=b['pointer'] % case.ring_size, channel=b['ch'],
                         seq=b['pointer'] % report.SEQ_MOD)
    expect = {'name': b['name'], 'pointer': b['pointer'], 'channel': b['ch'],
              'ring_at': ring_time, 'data_end': b['data_end'], 'any': [], 'llr': None,
              'halted': bool(b.get('halted')), 'r': c['r'], 'last_sample': b['last_sample']}

    # descriptor read faults, whose channel field may be unreliable and is not compared
    fault = b.get('desc_fault')
    if fault == 'bus':
        expect.update(kind='desc_bus', report=zero._replace(status=BUS, detail=0x20)._asdict(),
                      any=['channel'])
        return expect
    if fault == 'parity':
        expect.update(kind='desc_parity', report=zero._replace(status=PARITY, detail=3)._asdict(),
                      any=['channel'])
        return expect

    # checks
    enable_mask = sum(1 << ch for ch in case.channels
                      if case.interval_of(ch, ring_time) is not None)
    written = [slot in case.uw_slots for slot in range(4)]
    failed = descriptor.check(words, enable_mask, written)
    if failed:
        expect.update(kind='illegal', report=zero._replace(status=ILLEGAL, detail=failed)._asdict())
        return expect

    # conversion
    d = descriptor.unpack(words)
    b['interval'] = case.interval_of(b['ch'], ring_time)
    enable = case.buffer[(b['ch'], b['interval'])]['start']
    converted = descriptor.convert(d, ring_time, enable, c['r'])
    if converted is None or b.get('expect') == 'late':
        if converted is not None:
            # late at arming: the span start has left the history before the doorbell
            buffer = case.buffer[(b['ch'], b['interval'])]
            formed = _outputs_before(c['r'], ring_time - buffer['start'])
            if formed - 4 * (converted.span_start // 4) <= 508 + 64:
                raise ValueError(f'burst {b["name"]} is not surely late')
        expect.update(kind='late', report=zero._replace(status=LATE)._asdict())
        return expect

    aborted = [e for e in case.events if e['kind'] == 'abort' and e['burst'] == b['name']]
    if aborted and aborted[0].get('state') in ('queued', 'pending'):
        detail = 0 if aborted[0]['state'] == 'queued' else 1
        expect.update(kind='abort_early',
                      report=zero._replace(status=ABORT, detail=detail)._asdict())
        return expect

    # acquisition, tracking and carrier
    buffer = case.buffer[(b['ch'], b['interval'])]
    armed_after = 4 * -(-sbuf.signed32(converted.span_start) // 4) - 1
    closed_after = 4 * (sbuf.signed32(converted.span_end) // 4) + 3
    expect['arm_time'] = buffer['start'] + sbuf.formed_after(max(armed_after, 0), c['r'])
    expect['close_time'] = buffer['start'] + sbuf.formed_after(closed_after, c['r'])
    settings = block.Settings(uw_words=regs_uw_words(case), threshold=case.threshold,
                              loop_gain=regs.loop_gain_value(case.kp, case.ki))
    result, track, carrier = block.run_burst(settings, (buffer['i'], buffer['q']), d,
                                             converted, buffer['err'])
    fields = block.acq_fields(result, d)
    gain = fields['gain']
    filled = zero._replace(**fields)
    expect['acq'] = result._asdict()
    if b.get('expect_found', True) != bool(result.found):
        raise ValueError(f'burst {b["name"]}: the model gives found={result.found}')

    # a stop by an abort or a disable at a known sample time, and the state it meets
    stops = aborted + [e for e in case.events if e['kind'] == 'disable' and e['ch'] == b['ch']
                       and buffer['start'] <= number(e['at']) <= buffer['end']
                       and number(e['at']) > ring_time]
    stop, state = _stop_state(case, b, expect, stops) if stops else (None, None)
    stopped = zero._replace(status=ABORT, detail=2)
    if state == 'acquiring':
        expect.update(kind='abort_acquiring', may_end=stop, report=stopped._asdict(),
                      state='acquiring')
        return expect
    if stop is not None and (result.err or not result.found):
        raise ValueError(f'burst {b["name"]}: the stop at {stop} may meet its acquisition '
                         'result, which ends the burst without a UW or with a parity error')

    if result.err:
        expect.update(kind='acq_parity', report=filled._replace(status=PARITY, detail=1)._asdict())
        return expect
    if not result.found:
        expect.update(kind='no_uw', report=filled._replace(status=NO_UW)._asdict())
        return expect

    # LLRs
    layout = car.layout(uw_len, n, pl, pp)
    symbol_err = carrier.err.copy()
    marked = _symbol_injection(case, b, track.positions, layout)
    if marked and marked[0] == 'symbol':
        symbol_err[marked[1]] = 1
    data, beats, requests, flags = demap.demap(carrier.i, carrier.q, gain, number(b['out']),
                                               b['ch'], symbol_err)
    if marked and marked[0] == 'word':
        flags[marked[1]] = 1
    expect['symbols'] = {'i': track.i.tolist(), 'q': track.q.tolist()}
    bad = np.flatnonzero(flags)
    if stop is not None and (len(bad) or 'llr_error' in b):
        raise ValueError(f'burst {b["name"]}: a stop and an LLR write fault in one burst')

    # parity on an LLR beat
    if len(bad):
        word = int(bad[0])
        fail = next(k for k, r in enumerate(requests)
                    if r.first_word <= word < r.first_word + r.beats)
        expect.update(kind='llr_parity', report=filled._replace(status=PARITY, detail=2)._asdict(),
                      llr=_llr_plan(case, b, data, requests, fail, 'parity', word, fail))
        return expect

    # bus error on an LLR write
    if 'llr_error' in b:
        fail = b['llr_error']
        expect.update(kind='llr_bus', report=filled._replace(status=BUS, detail=1)._asdict(),
                      llr=_llr_plan(case, b, data, requests, fail, 'bus', None, fail))
        low, high = requests[fail].addr, requests[fail].addr + 8 * requests[fail].beats
        if 'llr_error_burst' in b:
            # bursts of the request, cut at 128-byte boundaries
            cuts = [low] + list(range(low // 128 * 128 + 128, high, 128)) + [high]
            k = b['llr_error_burst']
            if not 0 <= k < len(cuts) - 1:
                raise ValueError(f'burst {b["name"]}: request {fail} has {len(cuts) - 1} bursts')
            low, high = cuts[k], cuts[k + 1]
        b['error_range'] = (low, high)
        if 'llr_error_range' in b:
            # one AXI burst of the failing request, the request's other bursts answered OKAY
            low, high = (number(v) for v in b['llr_error_range'])
            b['error_range'] = (number(b['out']) + low, number(b['out']) + high)
            if not (requests[fail].addr <= b['error_range'][0] < b['error_range'][1]
                    <= requests[fail].addr + 8 * requests[fail].beats):
                raise ValueError(f'burst {b["name"]}: llr_error_range outside request {fail}')
        return expect

    # write-out, with every request already accepted
    if state == 'writing':
        _check_hold(case, b, track.positions, layout, stop)
        last = requests[-1]
        b['last_write'] = max(last.addr, (last.addr + 8 * (last.beats - 1)) // 128 * 128)
        expect.update(kind='abort_writing', may_end=b['data_end'], state='writing',
                      report=filled._replace(status=ABORT, detail=2)._asdict(),
                      llr=_llr_plan(case, b, data, requests, lowest=len(requests) - 1))
        return expect

    # the acquisition result may come before or after the stop
    highest = _requests_needing(case, b, track.positions, layout, stop) if stops else None
    if state == 'either':
        options = [
            {'label': 'stopped before its acquisition result', 'report': stopped._asdict(),
             'highest': -1},
            {'label': 'stopped after its acquisition result', 'highest': highest,
             'report': filled._replace(status=ABORT, detail=2)._asdict()}]
        expect.update(kind='abort_acquiring', may_end=stop, report=options[0]['report'],
                      options=options, state='acquiring',
                      llr=_llr_plan(case, b, data, requests, highest=highest))
        return expect
    if state == 'tracking':
        if highest >= len(requests) - 1:
            raise ValueError(f'burst {b["name"]} has all its data before its stop')
        expect.update(kind='abort_running', may_end=stop, state='tracking',
                      report=filled._replace(status=ABORT, detail=2)._asdict(),
                      llr=_llr_plan(case, b, data, requests, highest=highest))
        return expect
    if b.get('expect') == 'watchdog':
        expect.update(kind='watchdog', report=filled._replace(status=WATCHDOG, detail=2)._asdict(),
                      llr=_llr_plan(case, b, data, requests, highest=len(requests) - 2))
        return expect
    if b.get('expect') == 'overrun':
        expect.update(kind='overrun', report=filled._replace(status=OVERRUN)._asdict(),
                      llr=_llr_plan(case, b, data, requests, highest=len(requests) - 2))
        return expect

    # earliest input sample time by which each request's words can be formed, for the race
    # checker's bound on the writes of a stopped burst
    times = []
    for index in range(len(requests) if 'race' in case.spec else 0):
        low, high = 0, case.length
        while low < high:
            middle = (low + high) // 2
            if _requests_needing(case, b, track.positions, layout, middle) >= index:
                high = middle
            else:
                low = middle + 1
        times.append(low)

    # the count above never covers the padded last word, which the last symbol's samples
    # complete, so the last request takes the burst's last sample less a margin of 16 samples
    # of the channel for the timing loop's drift
    if times and b['last_sample'] is not None:
        times[-1] = min(times[-1], b['last_sample'] - 32 * c['r'])
    expect['request_times'] = times
    expect.update(kind='ok', may_end=b['data_end'],
                  report=filled._replace(status=OK, rate=track.rate,
                                                    llr_bytes=2 * n)._asdict(),
                  llr=_llr_plan(case, b, data, requests, lowest=len(requests) - 1))
    return expect


def _end_times(case, expected_bursts):
    """Input sample time at which each burst that never ran ends, by a walk of dispatch.

    A descriptor that fails its read or its checks ends when its read arrives. The others
    are converted in ring order and wait while their channel has a pending burst, so a
    late one can end long after its doorbell.
    """
    cursor = 0
    armed = {}
    finished = {}
    for b, e in sorted(zip(case.bursts, expected_bursts), key=lambda pair: pair[0]['pointer']):
        cursor = max(cursor, e['ring_at'])
        if e['kind'] in ('illegal', 'desc_bus', 'desc_parity'):
            e['ends_at'] = e['ring_at']
            continue
        if 'interval' not in b:
            e['ends_at'] = cursor
            continue
        ch = b['ch']
        cursor = max(cursor, armed.get(ch, 0))
        aborted = [number(x['at']) for x in case.events
                   if x['kind'] == 'abort' and x['burst'] == b['name']]
        if e['kind'] == 'abort_early':
            e['ends_at'] = aborted[0]
            armed[ch] = aborted[0]
            continue
        c = case.channels[ch]
        span = b.get('symbol', 0) - 2 * b.get('w', 4) - 3
        start = case.buffer[(ch, b['interval'])]['start'] + 2 * c['r'] * span
        arm = max(cursor, finished.get(ch, 0), start)
        e['ends_at'] = arm
        armed[ch] = arm
        finished[ch] = max(arm, b['data_end'])


class Script:
    def __init__(self):
        self.lines = []

    def add(self, *words):
        self.lines.append(' '.join(w if isinstance(w, str) else f'{w:x}' for w in words))

    def write(self, address, value):
        self.add('write', address, value & MASK32)


def _setup(case, script, sets):
    axi = case.axi
    script.add('axi', axi.get('rd', 20), axi.get('wr', 20), axi.get('ar', 0), axi.get('aw', 0),
               axi.get('w', 0), axi.get('r', 0), axi.get('b', 0), axi.get('seed', case.seed))
    script.write(regs.THRESHOLD, case.threshold)
    script.write(regs.LOOP_GAIN, regs.loop_gain_value(case.kp, case.ki))
    if case.wdog:
        script.write(regs.WDOG_LIMIT, case.wdog)
    for k, word in enumerate(regs.coef_words(sets)):
        script.write(regs.COEF_BASE + 4 * k, word)
    for slot in case.uw_slots:
        for k, word in enumerate(regs.uw_words(case.uw_table[slot])):
            script.write(regs.UW_BASE + 4 * (4 * slot + k), word)
    for ch, c in sorted(case.channels.items()):
        script.write(regs.channel_register(ch, regs.CH_R), c['r'])
        script.write(regs.channel_register(ch, regs.CH_GAIN), number(c['gain']))
        script.write(regs.channel_register(ch, regs.CH_CSET), c.get('cset', 0))
        script.write(regs.channel_register(ch, regs.CH_NCO), regs.nco_word(c.get('freq', 0.0)))
    script.write(regs.DESC_BASE, case.desc_base)
    script.write(regs.RPT_BASE, case.rpt_base)
    script.write(regs.RING_SIZE, case.ring_log2)
    script.write(regs.IRQ_ENABLE, 0xF)


def _stream(case, gaps):
    """Sample file lines with the invalid gaps, and the line at which each gap starts."""
    lines = []
    starts = {}
    position = 0
    for time in sorted(gaps):
        chunk = range(position, time)
        lines.extend(f'1 {case.xi[t] & 0xFFF:03x} {case.xq[t] & 0xFFF:03x}' for t in chunk)
        starts[time] = len(lines)
        lines.extend(['0 000 000'] * gaps[time])
        position = time
    lines.extend(f'1 {case.xi[t] & 0xFFF:03x} {case.xq[t] & 0xFFF:03x}'
                 for t in range(position, case.length))
    return lines, starts


def _build_phase(spec, out_dir, prefix, first, last):
    case = Case(spec)
    _place(case)
    _generate(case)
    sets = case.coefficient_sets()
    _buffers(case, sets)
    _apply_sample_injections(case)

    expected_bursts = [_predict(case, b) for b in case.bursts]
    _end_times(case, expected_bursts)

    # event times and their gaps
    timed = {}
    for b in case.bursts:
        timed.setdefault(number(b.get('ring_at', 0)), []).append(('ring', b))
    for event in case.events:
        timed.setdefault(number(event['at']), []).append(('event', event))
    gaps = {}
    for time, items in timed.items():
        if time == 0:
            continue
        long_gap = any(kind == 'event' and item['kind'] == 'inject'
                       and item['group'] in (1, 2, 3, 4) for kind, item in items)
        gaps[time] = LONG_GAP if long_gap else GAP
    lines, starts = _stream(case, gaps)
    (out_dir / f'{prefix}samples.txt').write_text('\n'.join(lines) + '\n')

    script = Script()
    _setup(case, script, sets)
    allowed = [(case.rpt_base, case.rpt_base + 32 * case.ring_size)]
    for slot in range(case.ring_size):
        for k in range(8):
            script.add('word', case.rpt_base + 32 * slot + 4 * k, 0)
    for b, e in zip(case.bursts, expected_bursts):
        if e['llr'] is not None:
            low = e['llr']['out']
            high = low + 8 * e['llr']['words']
            allowed.append((low, high))
            for address in range(low, high + GUARD, 4):
                script.add('word', address, FILL * 0x0101_0101)
    for low, high in allowed:
        script.add('allow', low, high)
    for b in case.bursts:
        if 'error_range' in b:
            script.add('axi_error', 1, *b['error_range'])
        if b.get('desc_fault') == 'bus':
            address = case.desc_base + 32 * (b['pointer'] % case.ring_size)
            script.add('axi_error', 0, address, address + 32)
    if first:
        script.add('log', 'b.log')

    def ring(bs):
        top = max(b['pointer'] for b in bs)
        if spec.get('post_after_head') and top >= case.ring_size:
            script.add('wait_passed', regs.DESC_HEAD, (top - case.ring_size) % (2 * case.ring_size),
                       case.ring_log2 + 1, number(spec.get('post_wait', 200000)))
        # firmware writes a slot again only once DESC_HEAD has passed its earlier descriptor,
        # which with DESC_TAIL at the slot's pointer is any DESC_HEAD but the earlier pointer
        reused = [b for b in bs if b['pointer'] >= case.ring_size]
        if case.wait_head and reused:
            if len(bs) != 1:
                raise ValueError('a doorbell that waits for DESC_HEAD rings one descriptor')
            earlier = (reused[0]['pointer'] - case.ring_size) % (2 * case.ring_size)
            script.add('wait_reg_not', regs.DESC_HEAD, earlier, 0x1FF, HEAD_WAIT)
        for b in bs:
            for k, word in enumerate(_descriptor_words(case, b)):
                slot = case.desc_base + 32 * (b['pointer'] % case.ring_size)
                script.add('word', slot + 4 * k, word)
        for b in bs:
            if b.get('desc_fault') == 'parity':
                script.write(regs.ERR_INJECT, 5)
        tail = max(b['pointer'] for b in bs) + 1
        if bs is first and 'first_tail' in spec:
            # a race case posts the rest of its descriptors from its own commands
            tail = number(spec['first_tail'])
        script.write(regs.DESC_TAIL, tail % (2 * case.ring_size))

    enable = sum(1 << ch for ch in case.channels if case.interval_of(ch, 0) is not None)
    rates = [case.channels[ch]['r'] if ch in case.channels else 4 for ch in range(8)]
    if regs.enable_refused(enable, rates):
        raise ValueError(f'the load rule refuses CH_ENABLE {enable:02x}')
    script.write(regs.CH_ENABLE, enable)
    script.write(regs.CTRL, 1)
    first = [b for kind, b in timed.get(0, []) if kind == 'ring']
    refill = spec.get('refill')
    if refill:
        if len(timed) > 1 or any(kind == 'event' for kind, _ in timed.get(0, [])):
            raise ValueError('refilled rings take no timed doorbells or events')
        later = [b for b in first if b['pointer'] >= case.ring_size]
        first = [b for b in first if b['pointer'] < case.ring_size]
    for kind, event in timed.get(0, []):
        if kind == 'event' and event['kind'] == 'inject':
            script.write(regs.ERR_INJECT, event['group'])
    if first:
        # DESC_HEAD is still 0, so a doorbell beyond the ring size would be refused
        if max(b['pointer'] for b in first) + 1 > case.ring_size:
            raise ValueError(f'{len(first)} descriptors rung at time 0 exceed the ring')
        ring(first)
    script.lines.extend(spec.get('start', []))
    script.add('samples', f'{prefix}samples.txt')
    script.lines.extend(spec.get('race_lines', []))

    snapshots = []
    reported = 0
    if refill:
        reported = _refill(case, script, later, refill, snapshots, prefix, ring)
    for time in sorted(t for t in timed if t):
        # samples still in the lanes and the filter when the gap starts would meet a disable
        # or an injection at an unknown point, so the commands wait for them to drain
        script.add('at_line', starts[time] + gaps[time] - GAP_LEAD)
        for kind, item in timed[time]:
            if kind == 'event':
                _event_commands(case, script, item, enable)
                if item['kind'] in ('enable', 'disable'):
                    bit = 1 << item['ch']
                    enable = enable | bit if item['kind'] == 'enable' else enable & ~bit
                if item['kind'] == 'drain':
                    count = item['reports']
                    script.add('wait_reports', count % (2 * case.ring_size), 200000)
                    script.add('dump', f'{case.rpt_base:x}', f'{32 * case.ring_size:x}',
                               f'{prefix}rpt_{len(snapshots)}.hex')
                    snapshots.append({'file': f'{prefix}rpt_{len(snapshots)}.hex', 'from': reported,
                                      'to': count})
                    reported = count
                    script.write(regs.RPT_HEAD, count % (2 * case.ring_size))
        bs = [item for kind, item in timed[time] if kind == 'ring']
        if bs:
            ring(bs)

    if not last:
        # traffic is cut by the reset, so nothing of this phase is checked but its writes
        reset_at = number(spec['reset_at'])
        script.add('at_line', reset_at + sum(g for t, g in gaps.items() if t <= reset_at))
        script.lines.extend(spec['reset'])
        for e in expected_bursts:
            e['kind'] = 'cut'
        return script.lines, {'bursts': [], 'allowed': allowed, 'snapshots': [],
                              'error_ranges': [], 'lines': len(lines)}

    script.add('wait_samples')
    if spec.get('check_time'):
        script.add('read', regs.TIME_LO, case.length, MASK32)
        script.add('read', regs.TIME_HI, 0, 0xFFFF)
    for line in case.spec.get('final', []):
        script.lines.append(line)
    total = spec.get('reports', sum(1 for b in case.bursts if not b.get('halted')))
    script.add('wait_reports', total % (2 * case.ring_size),
               number(spec.get('report_wait', 300000)))
    script.add('dump', f'{case.rpt_base:x}', f'{32 * case.ring_size:x}',
               f'{prefix}rpt_{len(snapshots)}.hex')
    snapshots.append({'file': f'{prefix}rpt_{len(snapshots)}.hex', 'from': reported, 'to': total})
    for e in expected_bursts:
        if e['llr'] is not None:
            script.add('dump', f'{e["llr"]["out"]:x}', f'{8 * e["llr"]["words"] + GUARD:x}',
                       prefix + e['llr']['file'])

    # counters and idle state, which a case that stays halted checks from its own commands
    if not spec.get('halt'):
        kinds = [e['kind'] for e in expected_bursts]
        script.add('read', regs.LATE_COUNT, kinds.count('late'), MASK32)
        script.add('read', regs.MISSED_COUNT, kinds.count('no_uw'), MASK32)
        script.add('read', regs.OVERRUN_COUNT, kinds.count('overrun'), MASK32)
        script.add('read', regs.RPT_TAIL, total % (2 * case.ring_size), 0x1FF)
        script.add('read', regs.STATUS, 1, 0x1FF07)
        script.add('read', regs.IRQ_STATUS, int(total != reported), 0xF)
        script.write(regs.RPT_HEAD, total % (2 * case.ring_size))
        script.add('read', regs.IRQ_STATUS, 0, 0xF)
    for e in expected_bursts:
        if e['llr'] is not None:
            e['llr']['file'] = prefix + e['llr']['file']

    if spec.get('match') == 'channel':
        for e in expected_bursts:
            e['any'] = e['any'] + ['index']
    expected = {
        'lines': len(lines),
        'match': spec.get('match', 'index'),
        'ring_log2': case.ring_log2, 'rpt_base': case.rpt_base,
        'snapshots': snapshots, 'bursts': expected_bursts, 'allowed': allowed,
        'error_ranges': [list(b['error_range']) for b in case.bursts if 'error_range' in b],
        'gains': {str(ch): number(c['gain']) for ch, c in case.channels.items()},
        'ring_lines': {str(t): starts.get(t, 0) for t in timed},
        'gaps': {str(t): g for t, g in gaps.items()},
        'desc_base': case.desc_base, 'watchdog': case.wdog,
        'latency': spec.get('latency'), 'recovery': spec.get('recovery'),
        'report_order': spec.get('report_order', []),
    }
    unknown = {name for group in expected['report_order'] for name in group} - set(case.by_name)
    if unknown:
        raise ValueError(f'report_order names unknown bursts {sorted(unknown)}')
    return script.lines, expected


def _refill(case, script, later, chunk, snapshots, prefix, ring):
    """Firmware's ring service for more bursts than the ring holds, with every sample valid.

    Chunk k is written into the slots of chunk k - ring / chunk once the reports of that
    older chunk have arrived, so its slots have been fetched and the doorbell stays within
    the ring. RPT_TAIL keeps moving while the script polls it, so the wait is for the
    pointer to enter the window of chunk-sized steps that holds the count.
    """
    size = case.ring_size
    modulus = 2 * size
    if chunk & (chunk - 1) or size % chunk or chunk < 4:
        raise ValueError(f'refill chunk {chunk} must be a power of two dividing the ring')
    reported = 0
    for low in range(size, len(case.bursts), chunk):
        bs = [b for b in later if low <= b['pointer'] < low + chunk]
        count = low + chunk - size
        script.add('wait_reg', regs.RPT_TAIL, count % modulus, (modulus - chunk) & 0x1FF, 400000)
        script.add('dump', f'{case.rpt_base:x}', f'{32 * size:x}',
                   f'{prefix}rpt_{len(snapshots)}.hex')
        snapshots.append({'file': f'{prefix}rpt_{len(snapshots)}.hex', 'from': reported,
                          'to': count})
        reported = count
        script.write(regs.RPT_HEAD, count % modulus)
        ring(bs)
    return reported


def withdraw_build(spec, out_dir):
    """DESC_TAIL written back to DESC_HEAD at every cycle offset around a fetch decision.

    Each trial starts from a reset with descriptors of channel 0 far in the future, so the
    first waits as the channel's pending burst and no sample is needed. An ABORT then lets
    the fetch go on: 'queue' aborts the oldest queued descriptor, which frees a dispatch
    entry, and 'ring' aborts the pending burst of a full ring, whose report frees the ring.
    The withdraw must either come before the decision and be accepted, or be refused.
    """
    options = spec['withdraw']
    case = Case(dict(spec, bursts=[]))
    sets = case.coefficient_sets()
    for c in case.channels.values():
        c.setdefault('gain', 0x1000)
    trigger = options.get('trigger', 'queue')
    count = {'queue': 6, 'ring': case.ring_size + 1}[trigger]
    aborted = {'queue': 1, 'ring': 0}[trigger]
    modulus = 2 * case.ring_size
    words = []
    for pointer in range(count):
        b = {'ch': 0, 'start': 0x4000_0000 + 0x10_0000 * pointer, 'n': 64, 'uw': 0,
             'uw_len': 32, 'w': 4, 'out': 0x0010_0000 + 0x1000 * pointer, 'enable_time': 0}
        words.append(_descriptor_words(case, b))
    script = Script()
    allowed = [(case.rpt_base, case.rpt_base + 32 * case.ring_size)]
    for delay in range(*options['delays']):
        script.add('reset', 8)
        _setup(case, script, sets)
        script.add('allow', *allowed[0])
        if delay == options['delays'][0]:
            script.add('log', 'b.log')
        for pointer in range(min(count, case.ring_size)):
            for k, word in enumerate(words[pointer]):
                script.add('word', case.desc_base + 32 * pointer + 4 * k, word)
        script.write(regs.CH_ENABLE, 1)
        script.write(regs.CTRL, 1)
        if trigger == 'queue':
            # one pending, four queued, the sixth waits for an entry
            script.write(regs.DESC_TAIL, count)
            script.add('wait_reg', regs.DESC_HEAD, count - 1, 0x1FF, 4000)
        else:
            # the ring is full of bursts in flight, and the next one is posted into slot 0
            script.write(regs.DESC_TAIL, case.ring_size)
            script.add('wait_reg', regs.DESC_HEAD, case.ring_size, 0x1FF, 4000)
            for k, word in enumerate(words[case.ring_size]):
                script.add('word', case.desc_base + 4 * k, word)
            script.write(regs.DESC_TAIL, (case.ring_size + 1) % modulus)
        script.add('wait', 200)
        script.write(regs.ABORT, aborted)
        if delay:
            script.add('wait', delay)
        script.add('withdraw', (count - 1) % modulus, count % modulus)
        script.add('wait', 200)
        script.add('read', regs.RPT_TAIL, 1, 0x1FF)
    script.add('withdraw_both')
    (out_dir / 'script.txt').write_text('\n'.join(script.lines) + '\n')
    expected = {'lines': 0, 'ring_log2': case.ring_log2, 'rpt_base': case.rpt_base,
                'snapshots': [], 'bursts': [], 'allowed': allowed, 'error_ranges': [],
                'max_cycles': 3000 * len(range(*options['delays'])) + 100 * len(script.lines)
                + 100000}
    (out_dir / 'expected.json').write_text(json.dumps(expected))
    return expected


def build(spec, out_dir):
    out_dir = Path(out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    if 'withdraw' in spec:
        return withdraw_build(spec, out_dir)
    if 'random' in spec:
        spec = random_spec(spec['random'])
        (out_dir / 'case.json').write_text(json.dumps(spec, indent=1))
    elif 'throughput' in spec:
        spec = throughput_spec(spec['throughput'])
        (out_dir / 'case.json').write_text(json.dumps(spec, indent=1))
    elif 'report_queue' in spec:
        spec = report_queue_spec(spec['report_queue'])
        (out_dir / 'case.json').write_text(json.dumps(spec, indent=1))
    phases = spec.get('phases', [spec])
    lines = []
    allowed = []
    samples = 0
    for number_, phase in enumerate(phases):
        last = number_ == len(phases) - 1
        prefix = '' if last else f'p{number_}_'
        script, expected = _build_phase(phase, out_dir, prefix, number_ == 0, last)
        lines.extend(script)
        allowed.extend(expected['allowed'])
        samples += expected['lines']
    expected['allowed'] = allowed
    expected['max_cycles'] = int(1.5 * samples) + 100 * len(lines) + 400000
    (out_dir / 'script.txt').write_text('\n'.join(lines) + '\n')
    (out_dir / 'expected.json').write_text(json.dumps(expected))
    return expected




def _event_commands(case, script, event, enable):
    kind = event['kind']
    if kind == 'abort':
        b = case.by_name[event['burst']]
        if event.get('state') == 'writing':
            script.add('wait_write_end', b['last_write'], WRITE_WAIT)
        script.write(regs.ABORT, b['pointer'] % report.SEQ_MOD)

        # a hit leaves the abort-miss bit clear for the next read
        script.add('read', regs.IRQ_STATUS, 0, 4)
    elif kind == 'enable':
        script.write(regs.CH_ENABLE, enable | 1 << event['ch'])
    elif kind == 'disable':
        script.write(regs.CH_ENABLE, enable & ~(1 << event['ch']))
    elif kind == 'nco':
        script.write(regs.channel_register(event['ch'], regs.CH_NCO), regs.nco_word(event['freq']))
    elif kind == 'inject':
        script.write(regs.ERR_INJECT, event['group'])
    elif kind == 'hold_b':
        script.add('hold_b', int(event['hold']))
    elif kind == 'commands':
        script.lines.extend(event['lines'])


def read_hex(path):
    text = Path(path).read_text().split()
    return bytes.fromhex(''.join(text))


def _report_mismatches(e, want, got, pointer, ring_log2):
    want = dict(want)
    want['phase'] = report.ring_slot(pointer, ring_log2)[1]
    found = []
    for name in report.FIELDS:
        if name in e['any'] or name == 'llr_bytes' and e['llr'] is not None:
            continue
        if getattr(got, name) != want[name]:
            found.append(f'burst {e["name"]} (index {want["index"]}): report {name} '
                         f'{getattr(got, name)}, expected {want[name]}')
    return found


def _check_report(problems, e, got, pointer, ring_log2):
    """Report fields against the expected report, or against the first of the options that
    timing allows which it matches. Returns the option matched."""
    options = e.get('options') or [{'report': e['report'], 'highest': None, 'label': None}]
    results = [_report_mismatches(e, o['report'], got, pointer, ring_log2) for o in options]
    for option, found in zip(options, results):
        if not found:
            return option
    closest = min(range(len(options)), key=lambda k: len(results[k]))
    if len(options) > 1:
        problems.append(f'burst {e["name"]}: the report matches none of the {len(options)} '
                        f'outcomes that timing allows, the closest is '
                        f'"{options[closest]["label"]}"')
    problems.extend(results[closest])
    return None


def _check_llr(problems, e, got, out_dir, highest=None):
    plan = dict(e['llr'])
    if highest is not None:
        plan['highest'] = highest
    path = Path(out_dir) / plan['file']
    if not path.exists():
        problems.append(f'burst {e["name"]}: no dump {plan["file"]}')
        return
    memory = read_hex(path)
    model = bytes.fromhex(plan['data'])
    fill = bytes([FILL])

    # the last beat has strobes for the LLR bytes only, so its padding is never written
    if memory[len(model):8 * plan['words']] != fill * (8 * plan['words'] - len(model)):
        problems.append(f'burst {e["name"]}: padding bytes of the last word were written')

    # every request is either written as the model says or untouched
    written = []
    for index, (first, beats, count) in enumerate(plan['requests']):
        low, high = 8 * first, 8 * first + count
        part = memory[low:high]
        if index == plan['fail']:
            if plan['fail_kind'] == 'parity':
                bad = 8 * plan['bad_word']
                if part[:bad - low] != model[low:bad]:
                    problems.append(f'burst {e["name"]}: bytes before the bad beat differ')
                if part[bad - low:] != fill * (high - bad):
                    problems.append(f'burst {e["name"]}: bytes from the bad beat on were written')
            written.append(None)
            continue
        if part == model[low:high]:
            written.append(True)
        elif part == fill * (high - low):
            written.append(False)
        else:
            diff = next(i for i in range(high - low) if part[i] != model[low + i])
            problems.append(f'burst {e["name"]}: LLR byte {low + diff} is {part[diff]:02x}, '
                            f'expected {model[low + diff]:02x}')
            written.append(True)
    if memory[8 * plan['words']:] != fill * GUARD:
        problems.append(f'burst {e["name"]}: bytes written past the last LLR word')

    # The number of requests accepted before a stop is not fixed, so every prefix within the
    # case's bounds is accepted.
    flags = [w for w in written if w is not None]
    done = sum(flags)
    if flags != [True] * done + [False] * (len(flags) - done):
        problems.append(f'burst {e["name"]}: written requests are not a prefix: {written}')
    last = -1
    for index, w in enumerate(written):
        if w or (w is None and index < len(written) - 1 and written[index + 1]):
            last = index
    if plan['fail'] is not None and last < plan['fail']:
        last = plan['fail']
    if not plan['lowest'] <= last <= plan['highest']:
        problems.append(f'burst {e["name"]}: requests 0 to {last} written, allowed '
                        f'{plan["lowest"]} to {plan["highest"]}')
    count = sum(r[2] for i, r in enumerate(plan['requests']) if written[i])
    if got is not None and got.llr_bytes != count:
        problems.append(f'burst {e["name"]}: report llr_bytes {got.llr_bytes}, '
                        f'memory holds {count}')


def compare(expected, out_dir):
    out_dir = Path(out_dir)
    problems = []
    ring_log2 = expected['ring_log2']
    size = 1 << ring_log2

    # reports by ring pointer
    reports = []
    for snap in expected['snapshots']:
        path = out_dir / snap['file']
        if not path.exists():
            problems.append(f'no report dump {snap["file"]}')
            continue
        data = read_hex(path)
        for pointer in range(snap['from'], snap['to']):
            slot = pointer % size
            words = descriptor.from_bytes(data[32 * slot:32 * slot + 32])
            extra = report.unassigned_bits(words)
            if any(extra):
                problems.append(f'report {pointer}: unassigned bits set {extra}')
            reports.append((pointer, report.unpack(words)))

    # every descriptor exactly one report, matched by its descriptor number
    open_bursts = sorted(expected['bursts'], key=lambda e: e['pointer'])
    matched = {}
    for pointer, got in reports:
        # a case may match a report to the oldest open burst of its channel instead of by its
        # descriptor number
        if expected.get('match') == 'channel':
            candidates = [e for e in open_bursts if e['channel'] == got.channel
                          and e['name'] not in matched and not e['halted']]
        else:
            candidates = [e for e in open_bursts if e['pointer'] % report.SEQ_MOD == got.seq
                          and e['name'] not in matched and not e['halted']]
        if not candidates:
            problems.append(f'report {pointer}: descriptor number {got.seq} matches no open '
                            'descriptor')
            continue
        matched[candidates[0]['name']] = (pointer, got)
    for e in expected['bursts']:
        if e['name'] not in matched and not e['halted']:
            problems.append(f'burst {e["name"]} (index {e["pointer"] % size}): no report')

    # fields and LLR bytes
    notes = []
    for e in expected['bursts']:
        pointer, got = matched.get(e['name'], (None, None))
        option = None
        if got is not None:
            option = _check_report(problems, e, got, pointer, ring_log2)
            if option and option['label']:
                notes.append(f'burst {e["name"]}: {option["label"]}')
        if e['llr'] is not None:
            _check_llr(problems, e, got, out_dir, option and option['highest'])

    # Reports of different channels may come in any order, so only these rules are checked.
    # bursts that ran on one channel report in ring order
    for ch in range(8):
        ran = [(e['pointer'], matched[e['name']][0]) for e in expected['bursts']
               if e['channel'] == ch and e['kind'] in RAN and e['name'] in matched]
        order = [p for _, p in sorted(ran)]
        if order != sorted(order):
            problems.append(f'channel {ch}: running bursts reported out of ring order')

    # a burst that never ran reports ahead of an older running burst that is still far from
    # its end, because it is reported as soon as it ends. A burst ended by an error or by a
    # stop that timing decides may end as soon as it is armed.
    for young in expected['bursts']:
        if young['kind'] in RAN or young['name'] not in matched:
            continue
        for old in expected['bursts']:
            if (old['channel'] == young['channel'] and old['pointer'] < young['pointer']
                    and old['kind'] in RAN and old['name'] in matched
                    and _may_end(old) - young['ends_at'] > ORDER_MARGIN
                    and matched[old['name']][0] < matched[young['name']][0]):
                problems.append(f'burst {young["name"]} reported after the older running '
                                f'burst {old["name"]}')

    # groups that the case puts in report order, each written wholly before the next
    placed = [[(matched[n][0], n) for n in group if n in matched]
              for group in expected.get('report_order', [])]
    for earlier, later in zip(placed, placed[1:]):
        if earlier and later and max(earlier) > min(later):
            (late, old), (early, young) = max(earlier), min(later)
            problems.append(f'burst {young} reported at {early}, ahead of burst {old} at '
                            f'{late}, which the case orders before it')

    # writes only inside the permitted ranges, error responses only where configured
    log = read_log(out_dir / 'b.log')
    if log is None:
        problems.append('no write log')
    else:
        for cycle, address, resp in log['b']:
            if not any(low <= address < high for low, high in expected['allowed']):
                problems.append(f'write at {address:08x} in cycle {cycle} '
                                'outside the permitted ranges')
            in_error = any(low <= address < high for low, high in expected['error_ranges'])
            if resp != 0 and not in_error:
                problems.append(f'write at {address:08x} answered {resp} outside an error range')

    figures = out_dir / 'figures.txt'
    if figures.exists():
        figures.unlink()
    lines = []
    if expected.get('latency') or expected.get('recovery'):
        lines = _figures(expected, matched, log or {'b': [], 'r': [], 'w': [], 's': []},
                         problems)
    if lines or notes:
        figures.write_text(''.join(line + '\n' for line in lines + notes))
    return problems


def read_log(path):
    """Bus log lines by kind: b (write response), r (read burst), w (script write), s (samples)."""
    path = Path(path)
    if not path.exists():
        return None
    log = {'b': [], 'r': [], 'w': [], 's': []}
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in ('b', 'r'):
            log[words[0]].append((int(words[1]), int(words[2], 16), int(words[3])))
        elif words[0] == 'w':
            log['w'].append((int(words[1]), int(words[2], 16), int(words[3], 16)))
        elif words[0] == 's':
            log['s'].append(int(words[1]))
    return log


def _line_of(expected, time):
    """Sample file line of an input sample time, counting the invalid gaps before it."""
    return time + sum(g for t, g in expected['gaps'].items() if int(t) <= time)


def _figures(expected, matched, log, problems):
    """Latency and recovery figures in cycles, with a problem for each figure over its limit."""
    lines = []
    if not log['s']:
        problems.append('figures: the log has no start of the sample player')
        return lines

    # The start is the cycle of the samples command, and the design takes sample t at
    # least one cycle after start + t, so every figure counted from a sample is on the
    # long side.
    start = log['s'][-1]
    size = 1 << expected['ring_log2']
    low = expected['rpt_base']
    reports = [c for c, a, r in log['b'] if low <= a < low + 32 * size and r == 0]

    def report_cycle(e):
        pointer = matched.get(e['name'], (None, None))[0]
        if pointer is None or pointer >= len(reports):
            problems.append(f'figures: burst {e["name"]} has no report write in the log')
            return None
        return reports[pointer]

    def sample_cycle(time):
        return start + _line_of(expected, time)

    latency = expected.get('latency')
    if latency:
        worst = None
        measured = 0
        for e in expected['bursts']:
            if e['halted'] or e['last_sample'] is None:
                continue
            got = report_cycle(e)
            if got is None:
                continue
            measured += 1
            limit = latency['symbols'] * 4 * e['r'] + latency['cycles']
            value = got - sample_cycle(e['last_sample'])
            if value > limit:
                problems.append(f'latency: burst {e["name"]} reported {value} cycles after its '
                                f'last symbol, limit {limit}')
            if worst is None or value - limit > worst[0] - worst[1]:
                worst = (value, limit, e['name'])
        if worst is None:
            problems.append('latency: no burst measured')
        else:
            lines.append(f'latency worst {worst[0]} cycles (burst {worst[2]}), limit {worst[1]}, '
                         f'{measured} bursts')

    recovery = expected.get('recovery')
    if recovery:
        worst = None
        for e in expected['bursts']:
            cause = _cause(expected, e, log, sample_cycle, problems)
            if cause is None:
                continue
            if isinstance(cause, str):
                lines.append(f'recovery of burst {e["name"]} ({e["kind"]}) not measured: {cause}')
                continue
            got = report_cycle(e)
            if got is None:
                continue
            cycle, bound = cause
            value = got - cycle
            if value > recovery['limit']:
                problems.append(f'recovery: burst {e["name"]} ({e["kind"]}) reported {value} '
                                f'cycles after its cause, limit {recovery["limit"]}')
            if worst is None or value > worst[0]:
                worst = (value, e['name'], e['kind'], bound)
        if worst is not None:
            text = 'at most ' if worst[3] else ''
            lines.append(f'recovery worst {text}{worst[0]} cycles (burst {worst[1]}, {worst[2]}), '
                         f'limit {recovery["limit"]}')
    return lines


def _cause(expected, e, log, sample_cycle, problems):
    """Cycle of a burst's error and whether it is a lower bound, a reason it cannot be seen,
    or None for a burst without an error."""
    kind = e['kind']
    size = 1 << expected['ring_log2']
    index = e['pointer'] % size
    if e['halted']:
        return 'the block halts and writes no report for it'
    if kind in ('desc_bus', 'desc_parity', 'illegal'):
        address = expected['desc_base'] + 32 * index
        reads = [c for c, a, _ in log['r'] if a == address]
        if len(reads) <= e['pointer'] // size:
            problems.append(f'recovery: no read of the descriptor of burst {e["name"]}')
            return None
        return reads[e['pointer'] // size], False
    if kind == 'abort_writing':
        return 'its report waits for write responses that the testbench holds'
    if kind in ('abort_early', 'abort_acquiring', 'abort_running'):
        writes = [c for c, a, d in log['w'] if a == regs.ABORT and d == index]
        if writes:
            return writes[0], False
        if kind != 'abort_early':
            return 'the stop comes from a channel disable'
        problems.append(f'recovery: no ABORT write for burst {e["name"]}')
        return None
    if kind in ('llr_bus', 'llr_parity'):
        plan = e['llr']
        low = plan['out'] + 8 * plan['requests'][plan['fail']][0]
        high = low + 8 * plan['requests'][plan['fail']][1]
        responses = [c for c, a, r in log['b']
                     if low <= a < high and (r != 0 or kind == 'llr_parity')]
        if not responses:
            problems.append(f'recovery: no response of the failed request of burst {e["name"]}')
            return None
        return responses[0], False

    # Causes inside the block are bounded by the sample that first allows them, so the
    # figure is an upper bound.
    if kind == 'acq_parity':
        return sample_cycle(e['close_time']), True
    if kind == 'watchdog':
        return sample_cycle(e['arm_time']) + expected['watchdog'], True
    if kind == 'overrun':
        return 'the sample buffer overrun is not seen at the ports'
    return None


def throughput_spec(options):
    """Back-to-back bursts on channels of one R with every input sample valid."""
    rng = np.random.default_rng(options['seed'])
    count, r = options['channels'], options['r']
    low, high = options.get('n', [64, 2048])
    guard = options.get('guard', 4)
    tail = options.get('tail', 4000)
    last = options['cycles'] - tail
    channels = [{'ch': ch, 'r': r, 'freq': -0.5 + (ch + 0.5) / count, 'cset': 0}
                for ch in range(count)]
    bursts = []
    out = 0x0010_0000
    for c in channels:
        symbol = int(rng.integers(40, 120))

        # channels 0 and 1 start with the shortest and the longest burst
        first = {0: low, 1: high}.get(c['ch'])
        while True:
            pl = int(rng.choice([0, 8])) if options.get('pilots', True) else 0
            n = first or int(rng.integers(low, high + 1))
            first = None
            burst = {'ch': c['ch'], 'symbol': symbol, 'w': options.get('w', 8),
                     'uw': int(rng.integers(0, 4)), 'uw_len': 64,
                     'n': n, 'pl': pl, 'pp': 120 if pl else 0,
                     'esn0': 10.0, 'phase': float(rng.uniform(0, 6.28)),
                     'freq': float(rng.uniform(-0.01, 0.01)),
                     'timing': float(rng.uniform(-1, 1)), 'ppm': float(rng.uniform(-100, 100))}

            # the last burst of a channel is cut to end inside the run
            while burst['n'] > low and _end_time(0, r, burst) > last:
                burst['n'] -= 1
            if _end_time(0, r, burst) > last:
                break
            burst['out'] = out
            bursts.append(burst)
            symbols = trk.symbol_count(64, burst['n'], pl, burst['pp'])
            symbol += 2 * (symbols + guard)
            out += 128 * -(-(2 * burst['n'] + 16) // 128)
    bursts.sort(key=lambda b: (b['symbol'], b['ch']))
    log2 = options.get('ring_log2', 7)
    if len(bursts) > 1 << log2 and not options.get('refill'):
        raise ValueError(f'{len(bursts)} bursts do not fit a ring of {1 << log2}')

    # the tail fills the stream up to exactly the given number of samples
    tail = options['cycles'] - max(_end_time(0, r, b) for b in bursts)
    spec = {'seed': options['seed'], 'channels': channels, 'bursts': bursts,
            'coef_sets': [{'rolloff': 0.25, 'droop_r': r}], 'ring': {'log2': log2},
            'axi': {'rd': 20, 'wr': 20}, 'tail': tail, 'check_time': True,
            'latency': options.get('latency')}
    if options.get('refill'):
        spec['refill'] = options['refill']
    return spec


def report_queue_spec(options):
    """Eight channels at R = 8 whose reports pile up behind a full report ring of 32 entries.

    The first 32 bursts fill the report ring, and RPT_HEAD stays at 0 until the release.
    Of the next bursts, the first 20 to end fill the report queue, and two more on channel 7
    end and stay in their slots. What waits in the dispatch queue until the release depends
    on the variant:

    'slot': channel 7's next burst, which finds no free slot, and three bursts behind it
    'early': as 'slot', with an illegal descriptor and a descriptor aborted while queued
        among the three, and aborts of a held burst and of the illegal descriptor, which miss
    'failed_head': an illegal descriptor at the head, a descriptor behind it aborted while
        queued, and two more
    """
    rng = np.random.default_rng(options['seed'])
    variant = options.get('variant', 'slot')
    if variant not in ('slot', 'early', 'failed_head'):
        raise ValueError(f'unknown report queue variant {variant}')
    frequencies = [-0.42, -0.3, -0.2, -0.1, 0.02, 0.13, 0.25, 0.37]
    channels = [{'ch': c, 'r': 8, 'freq': f, 'cset': 0} for c, f in enumerate(frequencies)]

    # Times are input samples and positions buffer samples (16 input samples). A burst of
    # 96 symbols takes 192 positions, and a channel's bursts are 224 apart. The twentieth
    # report of the second pass is ready near sample 29700 and the two held bursts end near
    # 31700 and 35300, so the release at 39200 finds 22 reports waiting and the bursts that
    # run after it are not late.
    second_pass = 18000
    late_ring = 31500
    abort_at = 35000
    miss_at = 36000
    start = 1180
    after = start + 1330
    release = 16 * (start + 1270)
    bursts = []

    def add(ch, position, ring_at=None):
        burst = {'ch': ch, 'w': 2, 'uw': len(bursts) % 4, 'uw_len': 32, 'esn0': 10.0,
                 'phase': round(float(rng.uniform(0, 6.28)), 2),
                 'freq': round(float(rng.uniform(-0.003, 0.003)), 4),
                 'timing': round(float(rng.uniform(-0.8, 0.8)), 2),
                 'symbol': position, 'n': 64, 'out': 0x0010_0000 + 0x100 * len(bursts)}
        if ring_at is not None:
            burst['ring_at'] = ring_at
        bursts.append(burst)

    # reserved bit 3 of word 0 fails check 1
    def illegal(ring_at):
        bursts.append({'ch': 1, 'start': 0, 'n': 64, 'out': 0x0010_0000 + 0x100 * len(bursts),
                       'raw': {'0': 8}, 'ring_at': ring_at})

    for wave in range(4):
        for c in range(8):
            add(c, 40 + 224 * wave + 8 * c)
    for wave in range(2):
        for c in range(8):
            add(c, start + 224 * wave + 8 * c, second_pass)
    for c in range(4):
        add(c, start + 448 + 8 * c, second_pass)
    add(7, start + 600, second_pass)
    add(7, start + 824, second_pass)

    # pointers 54 to 63
    if variant == 'slot':
        add(7, after, second_pass)
        for k, c in enumerate([0, 1, 2, 3, 4, 5, 6]):
            add(c, after + 8 + 8 * k, second_pass)
        add(7, after + 224, second_pass)
        add(0, after + 232, second_pass)
    elif variant == 'early':
        add(7, after, second_pass)
        illegal(late_ring)
        for k, c in enumerate([2, 0, 3, 4, 5, 6]):
            add(c, after + 16 + 8 * k, late_ring)
        add(7, after + 224, late_ring)
        add(0, after + 232, late_ring)
    else:
        illegal(late_ring)
        for k, c in enumerate([2, 0, 3, 4, 5, 6, 7]):
            add(c, after + 8 * k, late_ring)
        add(2, after + 224, late_ring)
        add(0, after + 232, late_ring)
    names = [f'b{k}' for k in range(len(bursts))]

    # At the release four descriptors wait in the dispatch queue, so DESC_HEAD is 58 and
    # 26 bursts are in flight.
    events = [
        {'at': second_pass, 'kind': 'commands',
         'lines': [f'wait_reports {32:x} {100000:x}', f'read {regs.IRQ_STATUS:x} 1 1']},
        {'at': release, 'kind': 'commands',
         'lines': [f'read {regs.DESC_HEAD:x} {58:x} 1ff', f'read {regs.RPT_TAIL:x} {32:x} 1ff',
                   f'read {regs.STATUS:x} {26 << 8 | 3:x} 1ff07']},
        {'at': release, 'kind': 'drain', 'reports': 32}]
    # the queue is written in order, so no held report passes a queued one
    order = [names[32:52], names[52:54], names[54:]]
    if variant != 'slot':
        aborted, failed = ('b56', 'b55') if variant == 'early' else ('b55', 'b54')
        lines = []
        for name in ('b52', failed):
            lines += [f'write {regs.ABORT:x} {int(name[1:]) % 32:x}',
                      f'read {regs.IRQ_STATUS:x} 5 5', f'write {regs.IRQ_STATUS:x} 4',
                      f'read {regs.IRQ_STATUS:x} 1 5']
        events[1:1] = [{'at': abort_at, 'kind': 'abort', 'burst': aborted, 'state': 'queued'},
                       {'at': miss_at, 'kind': 'commands', 'lines': lines}]
        order = [names[32:52], names[52:56], names[56:]]
        if variant == 'early':
            order = [names[32:52], ['b52', 'b53', 'b55', 'b56'], ['b54'] + names[57:]]
    return {'seed': options['seed'], 'channels': channels,
            'coef_sets': [{'rolloff': 0.25, 'droop_r': 8}], 'ring': {'log2': 5},
            'bursts': bursts, 'events': events, 'report_order': order}


def _may_end(e):
    end = e.get('may_end')
    return e.get('ends_at', 0) if end is None else end


def random_spec(options):
    """A case drawn from a seed: channels within the load rule and back-to-back bursts."""
    rng = np.random.default_rng(options['seed'])
    rates = [4, 8, 16, 32]
    channels = []
    load = 0.0
    frequencies = np.linspace(-0.4, 0.4, 8)
    count = options.get('channels', 4)
    for left, ch in zip(range(count, 0, -1), rng.permutation(8)[:count]):
        # every later channel keeps room for R = 256, so the load rule never refuses the set
        room = 1 - (left - 1) / 256
        r = int(rng.choice([x for x in rates if load + 1 / x <= room] or [256]))
        load += 1 / r
        channels.append({'ch': int(ch), 'r': r, 'freq': float(frequencies[ch]),
                         'cset': int(rng.integers(0, 2))})
    bursts = []
    out = 0x0010_0000
    for c in channels:
        symbol = int(rng.integers(40, 120))
        for _ in range(int(rng.integers(1, options.get('bursts', 3) + 1))):
            if len(bursts) == 32:
                break
            uw_len = int(rng.choice([32, 48, 64]))
            n = int(rng.integers(64, options.get('max_data', 300)))
            pl = int(rng.choice([0, 4, 8]))
            pp = int(rng.choice([16, 32, 64])) if pl else 0
            w = int(rng.integers(0, 9))
            burst = {'ch': c['ch'], 'symbol': symbol, 'w': w, 'uw': int(rng.integers(0, 4)),
                     'uw_len': uw_len, 'n': n, 'pl': pl, 'pp': pp,
                     'esn0': float(rng.uniform(6, 12)), 'phase': float(rng.uniform(0, 6.28)),
                     'freq': float(rng.uniform(-0.004, 0.004)),
                     'timing': float(rng.uniform(-0.8, 0.8) * w),
                     'ppm': float(rng.uniform(-100, 100)),
                     'out': out}
            if rng.random() < 0.2:
                burst['gain'] = int(rng.integers(0x2000, 0x8000))
            bursts.append(burst)
            symbols = trk.symbol_count(uw_len, n, pl, pp)
            symbol += 2 * (symbols + int(rng.integers(4, 40)))
            out += 128 * -(-(2 * n + 16) // 128)
    rate_of = {c['ch']: c['r'] for c in channels}
    bursts.sort(key=lambda b: b['symbol'] * 2 * rate_of[b['ch']])
    return {'seed': options['seed'], 'channels': channels, 'bursts': bursts,
            'coef_sets': [{'rolloff': 0.25, 'droop_r': 8}, {'rolloff': 0.25}],
            'axi': {'rd': 20, 'wr': 20, 'ar': 20, 'aw': 20, 'w': 20, 'r': 20, 'b': 20}}
