from dataclasses import dataclass, field

import numpy as np

from . import descriptor as dsc
from . import regs
from .acq import acquire
from .car import carrier
from .demap import demap, request_bytes
from .frontend import front_end, lane_times
from .mfilter import filter_channel
from .report import SEQ_MOD, Report, ring_slot
from .sbuf import late_at_arm
from .sizes import (CHANNELS, DESC_BYTES, ST_ABORT, ST_BUS, ST_ILLEGAL, ST_LATE,
                    ST_NO_UW, ST_OK, ST_OVERRUN, ST_PARITY, ST_WATCHDOG)
from .trk import symbol_count, track

# forced outcomes that only bus or firmware timing can decide
DESC_BUS = 'desc_bus'
DESC_PARITY = 'desc_parity'
ABORT_QUEUED = 'abort_queued'
ABORT_PENDING = 'abort_pending'
LATE_ARM = 'late'
STOPPED = 'stopped'
LLR_BUS = 'llr_bus'
LLR_PARITY = 'llr_parity'

# burst states that a STOPPED outcome can name
STOP_ACQUIRING = 'acquiring'
STOP_TRACKING = 'tracking'
STOP_WRITING = 'writing'


@dataclass
class ChannelSettings:
    r: int = 4
    gain: int = 0
    cset: int = 0
    nco: object = 0
    enable_time: int = 0


@dataclass
class Settings:
    ch_enable: int = 0
    channels: list = field(default_factory=lambda: [ChannelSettings()
                                                    for _ in range(CHANNELS)])
    coef_words: list = field(default_factory=lambda: [0] * 32)
    uw_words: list = field(default_factory=lambda: [0] * 16)
    uw_written: list = field(default_factory=lambda: [False] * 4)
    threshold: int = 0
    loop_gain: int = 0
    desc_base: int = 0
    rpt_base: int = 0
    ring_log2: int = 8


@dataclass
class Outcome:
    """Timing-dependent outcome forced on one descriptor, by ring index.

    kind is one of DESC_BUS (with resp), DESC_PARITY, ABORT_QUEUED (before
    dispatch), ABORT_PENDING, LATE_ARM, STOPPED (status ST_OVERRUN, ST_ABORT or
    ST_WATCHDOG while running), LLR_BUS (request number and resp) or
    LLR_PARITY (request number).

    A STOPPED outcome may name the state in which the stop met the burst:
    STOP_ACQUIRING before its acquisition result, STOP_TRACKING after it, or
    STOP_WRITING once every LLR request has been accepted. Without a state
    the acquisition words are free.
    """
    kind: str
    status: int = 0
    request: int = 0
    resp: int = 2
    state: str = None


@dataclass
class Expected:
    pointer: int
    index: int
    report: Report
    ran: bool
    free_fields: tuple = ()
    llr_bytes_allowed: tuple = ()
    writes: list = field(default_factory=list)
    optional_writes: list = field(default_factory=list)
    symbols: object = None
    acq: object = None
    stopped: str = None


class Memory:
    """Sparse byte memory image."""

    def __init__(self):
        self.data = {}

    def write(self, addr, values):
        for offset, value in enumerate(bytes(values)):
            self.data[addr + offset] = value

    def read(self, addr, count):
        return bytes(self.data.get(addr + i, 0) for i in range(count))


def lane_streams(settings, xi, xq):
    """Lane outputs (i, q, times) at 4 samples per symbol of every enabled channel."""
    lanes = {}
    for c in range(CHANNELS):
        if not (settings.ch_enable >> c) & 1:
            continue
        ch = settings.channels[c]
        first = ch.enable_time
        nco = np.asarray(ch.nco)[first:] if np.ndim(ch.nco) else ch.nco
        lane_i, lane_q = front_end(xi[first:], xq[first:], nco, ch.r, ch.gain)
        lanes[c] = (lane_i, lane_q, lane_times(first, ch.r, len(lane_i)))
    return lanes


def channel_streams(settings, xi, xq):
    """Buffer samples (i, q) of every enabled channel from the input stream."""
    sets = regs.coef_sets(settings.coef_words)
    return {c: filter_channel(i, q, sets[settings.channels[c].cset])
            for c, (i, q, _) in lane_streams(settings, xi, xq).items()}


def _need(stream, last, index):
    if last >= len(stream[0]):
        raise ValueError(f'descriptor {index}: input stream ends before '
                         f'buffer sample {last}')


def run_burst(settings, stream, d, placed, err=None):
    """Acquisition, tracking, carrier and LLRs of one converted burst."""
    uw_bits = regs.uw_bits(settings.uw_words, d.uw_index, d.uw_symbols)
    yi, yq = stream
    acq = acquire(yi, yq, placed.nominal, d.w, uw_bits, settings.threshold & 0xFFFF, err)
    if not acq.found or acq.err:
        return acq, None, None
    kp, ki = regs.loop_gain_fields(settings.loop_gain)
    count = symbol_count(d.uw_symbols, d.n, d.pl, d.pp)
    try:
        symbols = track(yi, yq, acq.start, acq.frac, kp, ki, count, err)
    except IndexError as error:
        raise ValueError('input stream ends before the burst does') from error
    data = carrier(symbols.i, symbols.q, uw_bits, d.n, d.pl, d.pp, symbols.err)
    return acq, symbols, data


def acq_fields(acq, d):
    """Report fields taken from an acquisition result."""
    gain = d.gain if d.gain_fixed else acq.gain
    return dict(metric=acq.metric, threshold=acq.thr_prod, offset=acq.offset,
                frequency=acq.freq, phase_est=acq.phase, amplitude=acq.amp,
                esn0=acq.esn0, gain=gain)


def release_index(expected, placed, d):
    """Earliest wr_idx at which a burst that ran leaves the tracker, None when timing decides."""
    if expected.free_fields or expected.stopped in (STOP_ACQUIRING, STOP_TRACKING):
        return None
    if expected.report.status in (ST_NO_UW, ST_PARITY) or expected.symbols is None:
        last = placed.span_end + 1
    else:
        last = int(expected.symbols.positions[-1]) + 3
    return -(-last // 4) * 4


def run(settings, memory, xi, xq, desc_head, desc_tail, outcomes=None, now=None,
        sample_err=None):
    """Expected report and LLR writes of every descriptor from DESC_HEAD to DESC_TAIL."""
    outcomes = outcomes or {}
    now = now or {}
    sample_err = sample_err or {}
    streams = channel_streams(settings, np.asarray(xi), np.asarray(xq))
    size = 1 << settings.ring_log2
    released = {}
    results = []

    for pointer in range(desc_head, desc_head + ((desc_tail - desc_head) % (2 * size))):
        index = pointer % size
        words = dsc.from_bytes(memory.read(settings.desc_base + DESC_BYTES * index,
                                           DESC_BYTES))
        d = dsc.unpack(words)
        forced = outcomes.get(index)
        base = dict(index=index, channel=words[0] & 7, seq=pointer % SEQ_MOD)

        def done(ran=False, **fields):
            results.append(Expected(pointer, index, Report(**base, **fields), ran))
            return results[-1]

        # descriptor read
        if forced and forced.kind == DESC_BUS:
            done(status=ST_BUS, detail=(forced.resp & 3) << 4)
            continue
        if forced and forced.kind == DESC_PARITY:
            done(status=ST_PARITY, detail=3)
            continue

        # check and convert
        number = dsc.check(words, settings.ch_enable, settings.uw_written)
        if number:
            done(status=ST_ILLEGAL, detail=number)
            continue
        ch = settings.channels[d.channel]
        placed = dsc.convert(d, now.get(index, ch.enable_time), ch.enable_time, ch.r)
        if placed is None:
            done(status=ST_LATE)
            continue
        if forced and forced.kind == ABORT_QUEUED:
            done(status=ST_ABORT, detail=0)
            continue
        if forced and forced.kind == ABORT_PENDING:
            done(status=ST_ABORT, detail=1)
            continue

        # arm
        previous = released.get(d.channel)
        earliest = max(previous or 0, -(-placed.span_start // 4) * 4)
        certain_late = previous is not None and late_at_arm(earliest, placed.span_start)
        if certain_late or (forced and forced.kind == LATE_ARM):
            done(status=ST_LATE)
            continue

        stream = streams[d.channel]
        _need(stream, placed.span_end, index)
        acq, symbols, data = run_burst(settings, stream, d, placed,
                                       sample_err.get(d.channel))
        fields = acq_fields(acq, d)
        if symbols is not None:
            _need(stream, int(symbols.positions[-1]) + 2, index)

        state = forced.state if forced and forced.kind == STOPPED else None
        if state == STOP_ACQUIRING:
            detail = 2 if forced.status in (ST_ABORT, ST_WATCHDOG) else 0
            expected = done(True, status=forced.status, detail=detail)
            expected.stopped = state
        elif state and (acq.err or not acq.found):
            raise ValueError(f'descriptor {index}: a stop while {state} needs a UW')
        elif acq.err:
            expected = done(True, status=ST_PARITY, detail=1, **fields)
        elif not acq.found:
            expected = done(True, status=ST_NO_UW, **fields)
        else:
            gain = fields['gain']
            llr, _, reqs, flags = demap(data.i, data.q, gain, d.output, d.channel, data.err)
            writes = [(r.addr, llr[8 * r.first_word:8 * r.first_word + request_bytes(r)])
                      for r in reqs]
            expected = done(True, status=ST_OK, rate=symbols.rate,
                            llr_bytes=2 * d.n, **fields)
            expected.writes = writes
            expected.symbols = symbols
            bad = np.flatnonzero(flags)
            if len(bad) and not (forced and forced.kind in (STOPPED, LLR_BUS)):
                failed = max(k for k, r in enumerate(reqs) if r.first_word <= bad[0])
                forced = Outcome(LLR_PARITY, request=failed)
                _force_stop(expected, forced, reqs, writes)
                word = int(bad[0]) - reqs[failed].first_word
                expected.writes.append((reqs[failed].addr, writes[failed][1][:8 * word]))
                expected.optional_writes = writes[failed + 1:]
            elif forced and forced.kind in (STOPPED, LLR_BUS, LLR_PARITY):
                _force_stop(expected, forced, reqs, writes)
        expected.acq = acq
        released[d.channel] = release_index(expected, placed, d)

    return results


def _force_stop(expected, forced, reqs, writes):
    sizes = [request_bytes(r) for r in reqs]
    if forced.kind == STOPPED:
        failed = None
        status = forced.status
        detail = 2 if forced.status in (ST_ABORT, ST_WATCHDOG) else 0
        expected.stopped = forced.state

        # any prefix of the requests may have been accepted before the stop
        allowed = {sum(sizes[:count]) for count in range(len(reqs) + 1)}
        free = ('metric', 'threshold', 'offset', 'frequency', 'phase_est',
                'amplitude', 'esn0', 'gain')
        if forced.state == STOP_TRACKING:
            free = ()
        if forced.state == STOP_WRITING:
            expected.report = expected.report._replace(status=status, detail=detail, rate=0)
            return
    else:
        failed = forced.request
        status = ST_BUS if forced.kind == LLR_BUS else ST_PARITY
        detail = 1 if forced.kind == LLR_BUS else 2
        allowed = {sum(sizes[:failed]) + sum(sizes[failed + 1:count])
                   for count in range(failed + 1, len(reqs) + 1)}
        free = ()

    expected.report = expected.report._replace(status=status, detail=detail, rate=0,
                                               llr_bytes=min(allowed))
    expected.free_fields = ('llr_bytes',) + free
    expected.llr_bytes_allowed = tuple(sorted(allowed))
    first = 0 if failed is None else failed
    expected.writes = writes[:first]
    expected.optional_writes = writes[first:]


def apply_writes(memory, results):
    """Write the certain LLR bytes of every expected burst into a memory image."""
    for expected in results:
        for addr, data in expected.writes:
            memory.write(addr, data)


def check_reports(results, ring_words, first_pointer, ring_log2):
    """Mismatches between reports read from the ring (in ring order) and the expected set."""
    from .report import unpack

    problems = []
    by_index = {e.index: e for e in results}
    seen = set()
    ran_order = {}
    for offset, words in enumerate(ring_words):
        _, phase = ring_slot(first_pointer + offset, ring_log2)
        got = unpack(words)
        if got.phase != phase:
            problems.append(f'report {offset}: phase {got.phase}, expected {phase}')
        expected = by_index.get(got.index)
        if expected is None or got.index in seen:
            problems.append(f'report {offset}: unexpected index {got.index}')
            continue
        seen.add(got.index)
        want = expected.report._replace(phase=phase)
        for name in want._fields:
            if name in expected.free_fields:
                continue
            if getattr(got, name) != getattr(want, name):
                problems.append(f'index {got.index}: {name} {getattr(got, name)}, '
                                f'expected {getattr(want, name)}')
        if expected.llr_bytes_allowed and got.llr_bytes not in expected.llr_bytes_allowed:
            problems.append(f'index {got.index}: llr_bytes {got.llr_bytes} not allowed')
        if expected.ran:
            ran_order.setdefault(expected.report.channel, []).append(expected.pointer)
    for channel, pointers in ran_order.items():
        if pointers != sorted(pointers):
            problems.append(f'channel {channel}: bursts that ran reported out of ring order')
    missing = set(by_index) - seen
    if missing:
        problems.append(f'no report for indices {sorted(missing)}')
    return problems


def counters(results):
    """LATE_COUNT, MISSED_COUNT and OVERRUN_COUNT after every report is queued."""
    statuses = [e.report.status for e in results]
    return statuses.count(ST_LATE), statuses.count(ST_NO_UW), statuses.count(ST_OVERRUN)


def report_address(settings, pointer):
    """Address of the report written at RPT_TAIL = pointer."""
    index, _ = ring_slot(pointer, settings.ring_log2)
    return settings.rpt_base + 32 * index

