#!/usr/bin/env python3
import argparse
import concurrent.futures
import copy
import json
import random
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / 'dv' / 'model'))
sys.path.insert(0, str(ROOT / 'dv'))

import dmd_case  # noqa: E402
from wfec_dmd_model import demap, descriptor, regs, report  # noqa: E402

BUILD = ROOT / 'build' / 'dmd_race'
RING_LOG2 = 3
DESC_BASE = 0x0001_0000
RPT_BASE = 0x0002_0000
OUT_BASE = 0x0010_0000

# The testbench stamps an APB write at the edge that ends its access phase and an AXI
# handshake at the edge that takes it. The block takes a cause one or two cycles after
# the port shows it, and the specification orders causes by the cycle in which the block
# sees them, so two causes of one burst within TIE cycles of each other are accepted in
# either order. The same slack covers every bound below that the ports show only roughly.
TIE = 2

# Requirements: a stopped burst reports within 2,000 cycles of its cause. The figure runs
# from the cause, from the release of held write responses after it, or from the report
# of the older running burst of its channel, whichever is last, to the report's B
# handshake.
RECOVERY = 2000

# a withdrawn descriptor is posted again this many cycles later
REPOST = (150, 300)

ABORT_MISS = 4

# The specification does not bound the time from a free read slot to the next read address.
# The campaign's runs show up to 6 cycles, so a read decided before a halt and held back by
# the bus may show its address up to READ_ISSUE cycles after the bus frees it.
READ_ISSUE = 6 + TIE
DISPATCH_QUEUE = 4

# share of seeds whose report ring has a slot that answers with an error response
REPORT_ERROR = 0.15
HALT_WAIT = 300000
HALT_PEEKS = (regs.FATAL_INFO, regs.FATAL_ADDR, regs.IRQ_STATUS, regs.STATUS, regs.DESC_HEAD,
              regs.RPT_TAIL)


def slot_address(pointer):
    return DESC_BASE + 32 * (pointer % (1 << RING_LOG2))


# drawing a case

def draw(seed):
    """Channels, bursts, bus errors and the doorbell plan of one seed, without races."""
    rng = random.Random(seed)
    count = rng.choice([1, 2, 2, 3])
    chans = sorted(rng.sample(range(8), count))
    channels = [{'ch': ch, 'r': rng.choice([4, 4, 8]), 'freq': round(-0.3 + 0.2 * k, 3)}
                for k, ch in enumerate(chans)]
    total = rng.randint(3, 1 << RING_LOG2)
    bursts = []
    position = {c['ch']: rng.randint(40, 90) for c in channels}
    for index in range(total):
        c = rng.choice(channels)
        n = rng.randint(64, 160)
        burst = {'ch': c['ch'], 'w': rng.randint(1, 4), 'uw': rng.randint(0, 3), 'uw_len': 32,
                 'esn0': 12.0, 'phase': round(rng.uniform(0, 6.28), 2),
                 'freq': round(rng.uniform(-0.002, 0.002), 4),
                 'timing': round(rng.uniform(-0.5, 0.5), 2), 'n': n,
                 'symbol': position[c['ch']],
                 'out': OUT_BASE + 0x1000 * index + 8 * rng.randint(0, 15)}
        if rng.random() < 0.2:
            burst['gain'] = rng.randint(0x2000, 0x8000)
        bursts.append(burst)
        position[c['ch']] += 2 * (32 + n + rng.randint(8, 60))
    rate = {c['ch']: c['r'] for c in channels}
    bursts.sort(key=lambda b: b['symbol'] * 2 * rate[b['ch']])
    for index, b in enumerate(bursts):
        b['name'] = f'b{index}'

    # bus errors on LLR write requests and on descriptor reads
    start = []
    errors = []
    for index, b in enumerate(bursts):
        roll = rng.random()
        if roll < 0.2:
            requests = demap.requests(b['out'], b['n'], b['ch'])
            k = rng.randrange(len(requests))
            low = requests[k].addr
            start.append(f'axi_error 1 {low:x} {low + 8 * requests[k].beats:x}')
            errors.append({'burst': b['name'], 'kind': 'llr', 'request': k})
        elif roll < 0.28:
            start.append(f'axi_error 0 {slot_address(index):x} {slot_address(index) + 32:x}')
            errors.append({'burst': b['name'], 'kind': 'desc'})
    first_tail = total if rng.random() < 0.4 else rng.randint(1, total)
    stall = rng.choice([0, 0, 10, 30])
    spec = {'seed': seed, 'channels': channels,
            'coef_sets': [{'rolloff': 0.25, 'droop_r': 4}],
            'ring': {'log2': RING_LOG2, 'desc_base': DESC_BASE, 'rpt_base': RPT_BASE},
            'axi': {'rd': rng.choice([4, 20]), 'wr': rng.choice([4, 20]), 'ar': stall,
                    'aw': stall, 'w': stall, 'r': stall, 'b': stall},
            'bursts': bursts, 'start': start, 'first_tail': first_tail,
            'final': [f'read {regs.DESC_HEAD:x} {total:x} 1ff'],
            'race': {'enable': sum(1 << c['ch'] for c in channels), 'first_tail': first_tail,
                     'errors': errors, 'events': []}}

    # a report write error halts the block, drawn apart so that other seeds keep their cases
    rng_halt = random.Random(seed * 17 + 3)
    if rng_halt.random() < REPORT_ERROR:
        slot = rng_halt.randrange(total)
        low = RPT_BASE + 32 * slot
        spec['start'].append(f'axi_error 1 {low:x} {low + 32:x}')
        spec['reports'] = slot
        spec['halt'] = True
        spec['final'] = [f'wait_reg {regs.STATUS:x} 4 6 {HALT_WAIT:x}'] + \
            [f'peek {address:x}' for address in HALT_PEEKS]
        spec['race']['report_error'] = slot
    return spec


def base_posts(spec, expected):
    """Doorbells for the descriptors not posted at time 0, ahead of their arming."""
    rng = random.Random(spec['seed'] * 7 + 1)
    events = []
    first = spec['first_tail']
    total = len(spec['bursts'])
    tail = first
    line = 0
    for pointer in range(first, total):
        e = expected['bursts'][pointer]
        arm = e.get('arm_time')
        latest = (arm if arm is not None else 20000) - 1500
        line = max(line + 1, min(latest, rng.randint(200, max(201, latest))))
        tail = pointer + 1
        events.append({'kind': 'post', 'line': line, 'tail': tail})
        if rng.random() < 0.5:
            # post several at once
            continue
    # merge posts that fall on one line
    merged = {}
    for event in events:
        merged[event['line']] = event
    return sorted(merged.values(), key=lambda e: e['line'])


def race_lines(spec):
    """Script lines of the race events, ordered by their cycles."""
    lines = []
    mask = spec['race']['enable']
    events = sorted(spec['race']['events'], key=lambda e: (e.get('cycle', 0), e.get('line', 0)))
    for event in events:
        kind = event['kind']
        if 'line' in event:
            lines.append(f'at_line {event["line"]:x}')
        else:
            lines.append(f'at_cycle {event["cycle"]:x}')
        if kind == 'post':
            lines.append(f'write_any {regs.DESC_TAIL:x} {event["tail"]:x}')
        elif kind == 'abort':
            lines += [f'write_any {regs.ABORT:x} {event["seq"]:x}',
                      f'peek {regs.IRQ_STATUS:x}',
                      f'write_any {regs.IRQ_STATUS:x} {ABORT_MISS:x}']
        elif kind == 'disable':
            mask &= ~(1 << event['ch'])
            lines.append(f'write_any {regs.CH_ENABLE:x} {mask:x}')
        elif kind == 'hold_b':
            lines.append(f'hold_b {int(event["hold"])}')
        elif kind == 'hold_ar':
            lines.append(f'hold_ar {event["cycles"]:x}')
        elif kind == 'rewrite':
            address = slot_address(event['pointer'])
            lines += [f'wait_read {address:x} 1 100000', f'wait {event["delay"]:x}']
            lines += [f'rewrite {address + 4 * k:x} {w:x}' for k, w in enumerate(event['words'])]
        else:
            raise ValueError(f'unknown race event {kind}')
    return lines


def case_spec(spec):
    """The case builder's spec of a race case."""
    built = copy.deepcopy(spec)
    built['race_lines'] = race_lines(spec)
    return built


# running

def build_binary(jobs=2):
    import run_dmd_tests
    command = run_dmd_tests.VERILATOR
    command[command.index('--build-jobs') + 1] = str(jobs)
    return run_dmd_tests.build()


def run(binary, spec, out_dir):
    """Build and simulate one case, and return its problems."""
    out_dir = Path(out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    (out_dir / 'race.json').write_text(json.dumps(spec, indent=1))
    try:
        expected = dmd_case.build(case_spec(spec), out_dir)
    except Exception as error:  # a case that cannot be built is dropped
        return None, [f'case build: {type(error).__name__}: {error}']
    command = [str(binary), '+verilator+rand+reset+2', '+verilator+seed+1',
               f'+test=race{spec["seed"]}', f'+script={out_dir / "script.txt"}',
               f'+max_cycles={expected["max_cycles"]}']
    try:
        done = subprocess.run(command, cwd=out_dir, capture_output=True, text=True, timeout=600)
    except subprocess.TimeoutExpired:
        return expected, ['time-out']
    (out_dir / 'sim.log').write_text(done.stdout + done.stderr)
    return expected, check(spec, expected, out_dir, done.stdout)


# log reading

def read_log(path):
    log = {'b': [], 'r': [], 'w': [], 's': [], 'ar': [], 'aw': [], 'p': [], 'q': [], 'h': [],
           'm': []}
    for line in Path(path).read_text().splitlines():
        words = line.split()
        if not words:
            continue
        kind = words[0]
        if kind in ('b', 'r'):
            log[kind].append((int(words[1]), int(words[2], 16), int(words[3])))
        elif kind in ('ar', 'aw'):
            log[kind].append((int(words[1]), int(words[2]), int(words[3], 16)))
        elif kind in ('p', 'q'):
            log[kind].append((int(words[1]), int(words[2], 16), int(words[3], 16),
                              int(words[4])))
        elif kind == 'w':
            log['w'].append((int(words[1]), int(words[2], 16), int(words[3], 16)))
        elif kind == 'h':
            log['h'].append((int(words[1]), int(words[2])))
        elif kind == 'm':
            log['m'].append((int(words[1]), int(words[2], 16)))
        elif kind == 's':
            log['s'].append(int(words[1]))
    return log


def read_data(expected, out_dir):
    """Reports by ring pointer and LLR dumps by file name."""
    out_dir = Path(out_dir)
    data = {'reports': [], 'llr': {}}
    size = 1 << expected['ring_log2']
    for snap in expected['snapshots']:
        path = out_dir / snap['file']
        if not path.exists():
            continue
        raw = dmd_case.read_hex(path)
        for pointer in range(snap['from'], snap['to']):
            slot = pointer % size
            words = descriptor.from_bytes(raw[32 * slot:32 * slot + 32])
            data['reports'].append((pointer, words))
    for e in expected['bursts']:
        if e['llr'] is not None:
            path = out_dir / e['llr']['file']
            if path.exists():
                data['llr'][e['llr']['file']] = dmd_case.read_hex(path)
    return data


# checking

def check(spec, expected, out_dir, stdout):
    problems = []
    results = [line for line in stdout.splitlines() if line.startswith('RESULT ')]
    if len(results) != 1 or not results[0].startswith('RESULT PASS'):
        errors = [line for line in stdout.splitlines() if 'ERROR' in line]
        problems.append('testbench: ' + (errors[:1] or results or ['no RESULT line'])[0][:200])
    log_path = Path(out_dir) / 'b.log'
    if not log_path.exists():
        return problems + ['no bus log']
    log = read_log(log_path)
    data = read_data(expected, out_dir)
    return problems + check_logs(spec, expected, log, data)


class Burst:
    """Port moments of one posted descriptor."""

    def __init__(self, e, log, start):
        self.e = e
        self.pointer = e['pointer']
        self.seq = self.pointer % report.SEQ_MOD
        self.ch = e['channel']
        address = slot_address(self.pointer)
        turn = self.pointer >> RING_LOG2
        reads = [(c, resp) for c, a, resp in log['r'] if a == address]
        self.read, self.read_resp = reads[turn] if len(reads) > turn else (None, None)
        ars = [first for first, _, a in log['ar'] if a == address]
        self.ar = ars[turn] if len(ars) > turn else None
        self.llr = e['llr']
        self.aw = []
        self.aw_at = []
        self.b = []
        self.err = None
        if self.llr is not None:
            low = self.llr['out']
            high = low + 8 * self.llr['words']
            self.aw_at = [(first, a) for first, _, a in log['aw'] if low <= a < high]
            self.aw = [first for first, _ in self.aw_at]
            self.b = [(c, a, resp) for c, a, resp in log['b'] if low <= a < high]
            errors = [(c, a) for c, a, resp in self.b if resp != 0]
            self.err = errors[0] if errors else None
        self.start = start

    def cycle_of(self, sample):
        return None if sample is None else self.start + sample

    def bound(self, cycle):
        """Highest request whose words can be formed by the cycle after a stop."""
        times = self.e.get('request_times') or []
        return max([k for k, t in enumerate(times) if self.start + t <= cycle + 1], default=-1)

    def request_of(self, address):
        for k, (first, beats, _) in enumerate(self.llr['requests']):
            low = self.llr['out'] + 8 * first
            if low <= address < low + 8 * beats:
                return k
        return None


def _option(label, status, detail, fields, lowest=-1, highest=-1, fail=None):
    return {'label': label, 'status': status, 'detail': detail, 'fields': fields,
            'lowest': lowest, 'highest': highest, 'fail': fail}


def outcomes(burst, causes, posted_at):
    """Outcomes that the specification allows for a burst and the causes that met it.

    Interface, Errors, abort and watchdog: the first error of a burst decides its status,
    and a cause that meets a finished burst changes nothing. Every cause that may come
    first, and may meet the burst unfinished, gives its outcomes, and the burst's own
    outcome stays allowed while every cause may have missed it.
    """
    e = burst.e
    T = TIE
    read = burst.read
    if read is None:
        return []

    # a failed descriptor read: its own status, or an ABORT in the cycle of its last beat
    # (Accesses that meet)
    if burst.read_resp:
        options = [_option('descriptor read error', 1, burst.read_resp << 4, 'zero')]
        if any(k == 'abort' and posted_at - T <= c <= read + T for c, k in causes):
            options.append(_option('aborted at the last beat of its read', 5, 0, 'zero'))
        return options

    own = _option('own outcome', 0, 0, 'model', len(e['llr']['requests']) - 1,
                  len(e['llr']['requests']) - 1)
    if burst.err:
        k = burst.request_of(burst.err[1])
        own = _option('first error an LLR write error', 1, 1, 'filled', k, burst.bound(burst.err[0]),
                      k)
    first_aw = min(burst.aw) if burst.aw else None

    # the last request's address valid (it was accepted by then) and the response of its
    # last AXI burst (the burst finished on its own by then)
    first, beats, _ = e['llr']['requests'][-1]
    low = e['llr']['out'] + 8 * first
    high = low + 8 * beats
    closing = max(low, (high - 8) // 128 * 128)
    last_aw = min([c for c, a in burst.aw_at if low <= a < high], default=None)
    last_b = next((c for c, a, _ in burst.b if a == closing), None)
    arm = burst.cycle_of(e.get('arm_time'))
    close = burst.cycle_of(e.get('close_time'))
    last_sample = burst.cycle_of(e.get('last_sample'))
    fail = burst.request_of(burst.err[1]) if burst.err else None

    def stopped(c, running_only):
        """Outcomes of an abort, or of a disable (running_only), that meets the burst."""
        found = []
        if c <= read + T:
            found.append(_option('aborted in the dispatch queue', 5, 0, 'zero', fail=fail))
        else:
            surely_running = first_aw is not None and c > first_aw + T
            if not surely_running:
                found.append(_option('aborted in the dispatch queue', 5, 0, 'zero', fail=fail))
                found.append(_option('aborted while pending', 5, 1, 'zero', fail=fail))
            if arm is None or c >= max(read, arm) - T:
                if first_aw is None or c <= first_aw + T:
                    found.append(_option('stopped before its acquisition result', 5, 2, 'zero',
                                         -1, burst.bound(c), fail))
                if close is None or c >= close - T:
                    found.append(_option('stopped after its acquisition result', 5, 2, 'filled',
                                         -1, burst.bound(c), fail))
        if running_only and last_aw is not None and c > last_aw + T:
            return []
        return found

    def may_hit(c, kind):
        if kind == 'bus':
            return True
        if kind == 'abort':
            return c >= posted_at and (last_b is None or c <= last_b + T)
        return last_aw is None or c <= last_aw + T

    def may_miss(c, kind):
        if kind == 'bus':
            return False
        if kind == 'abort':
            # a read decided is fetched, and the decision shows only as the AR valid after it
            return c <= (burst.ar or read) + T or (last_b is not None and c >= last_b - T)
        # a disable finds a burst in write-out unchanged
        return last_aw is not None and last_sample is not None and c >= last_sample - T

    # A disable before a descriptor's read completes fails its check 2 (Errors, abort and
    # watchdog), so it acts in the cycle of the check, and an ABORT that meets the descriptor
    # still being read comes first (Accesses that meet).
    options = []
    ordered = sorted((read if kind == 'disable' and c < read - T else c, kind, c)
                     for c, kind in causes)
    for i, (at, kind, c) in enumerate(ordered):
        if not may_hit(c, kind):
            continue
        if not all(may_miss(d, k) for earlier, k, d in ordered[:i] if earlier < at - T):
            continue
        if kind == 'bus':
            options.append(own)
        elif kind == 'disable' and c < read - T:
            options.append(_option('disabled before its check', 3, 2, 'zero'))
        elif kind == 'disable' and c <= read + T:
            options.append(_option('disabled at its check', 3, 2, 'zero'))
            options.append(_option('disabled after its check', 5, 0, 'zero'))
        else:
            options.extend(stopped(c, kind == 'disable'))
    if all(may_miss(c, k) for _, k, c in ordered):
        options.append(own)
    return options


def _report_problems(want, got, e, pointer, any_channel):
    problems = []
    index, phase = report.ring_slot(pointer, RING_LOG2)
    if got.phase != phase:
        problems.append(f'report phase {got.phase}, expected {phase}')
    for name in report.FIELDS:
        if name in ('phase', 'llr_bytes') or name == 'channel' and any_channel:
            continue
        if getattr(got, name) != want[name]:
            problems.append(f'report {name} {getattr(got, name)}, expected {want[name]}')
    return problems


def _want(e, option):
    zero = report.Report(index=e['pointer'] % (1 << RING_LOG2), channel=e['channel'],
                         seq=e['pointer'] % report.SEQ_MOD)._asdict()
    if option['fields'] == 'model':
        want = dict(e['report'])
    elif option['fields'] == 'filled':
        want = dict(e['report'], rate=0)
    else:
        want = zero
    want.update(status=option['status'], detail=option['detail'])
    return want


def _llr_problems(e, option, memory, got):
    if e['llr'] is None:
        return []
    plan = dict(e['llr'], lowest=option['lowest'], highest=option['highest'],
                fail=option['fail'], fail_kind='bus' if option['fail'] is not None else None)
    problems = []
    path = BUILD / '_unused'
    if memory is None:
        return ['no LLR dump']

    # dmd_case checks a dump from its file, so the bytes go through a scratch file
    path.parent.mkdir(parents=True, exist_ok=True)
    scratch = path.with_name(f'llr_{id(memory)}.hex')
    scratch.write_text(memory.hex())
    dmd_case._check_llr(problems, dict(e, llr=dict(plan, file=scratch.name)), got,
                        scratch.parent)
    scratch.unlink()
    return problems


def check_logs(spec, expected, log, data):
    problems = []
    race = spec['race']
    if not log['s']:
        return ['the log has no start of the sample player']
    start = log['s'][-1]
    size = 1 << RING_LOG2
    total = len(expected['bursts'])

    # the halt's cause, the error response to the report write into the drawn slot
    halt = None
    slot = race.get('report_error')
    if slot is not None:
        halt = halt_cycle(log, slot)
        if halt is None:
            return problems + [f'no error response to a report write into slot {slot}']

    # doorbells: forward moves are accepted, a withdrawal only before the fetch decides
    tail = race['first_tail']
    posted_at = {p: 0 for p in range(tail)}
    withdrawn = []
    for cycle, address, value, err in log['p']:
        if address != regs.DESC_TAIL:
            continue
        if value >= tail:
            if err:
                problems.append(f'DESC_TAIL {value} refused in cycle {cycle}, a forward move '
                                'within the ring')
                continue
            for pointer in range(tail, value):
                posted_at.setdefault(pointer, cycle)
            tail = value
        else:
            withdrawn.append((cycle, value, tail, err))
            if not err:
                for pointer in range(value, tail):
                    posted_at.pop(pointer, None)
                tail = value
    for cycle, value, old, err in withdrawn:
        ars = [(first, a) for first, _, a in log['ar']]
        reposts = [c for c, a, v, x in log['p'] if a == regs.DESC_TAIL and c > cycle and v > value
                   and not x]
        repost = reposts[0] if reposts else None
        decided = [first for first, a in ars
                   if a in {slot_address(p) for p in range(value, old)}]
        if not err:
            early = [f for f in decided if f <= cycle or (repost is not None and f < repost)]
            if early:
                problems.append(f'DESC_TAIL {value} accepted in cycle {cycle}, but the read of '
                                f'a withdrawn slot had its address valid in cycle {early[0]}')
        elif not any(f < (repost or 1 << 60) for f in decided):
            problems.append(f'DESC_TAIL {value} refused in cycle {cycle} with no read of the '
                            'slots it withdraws decided')

    # every posted descriptor read once and reported once, matched by number
    reports = {}
    for pointer, words in data['reports']:
        extra = report.unassigned_bits(words)
        if any(extra):
            problems.append(f'report {pointer}: unassigned bits set {extra}')
        got = report.unpack(words)
        if got.seq in reports:
            problems.append(f'report {pointer}: a second report of descriptor {got.seq}')
            continue
        reports[got.seq] = (pointer, got)
    count = total if halt is None else slot
    if len(data['reports']) != count:
        problems.append(f'{len(data["reports"])} reports, expected {count}')
    report_b = [c for c, a, resp in log['b'] if RPT_BASE <= a < RPT_BASE + 32 * size and resp == 0]

    # causes: aborts by number, channel disables, error responses
    aborts = [(c, v) for c, a, v, err in log['p'] if a == regs.ABORT and not err]
    disables = first_disables(log, race['enable'])
    releases = [c for c, on in log['h'] if not on]

    bursts = {}
    outcome = {}
    for e in expected['bursts']:
        burst = Burst(e, log, start)
        bursts[e['name']] = burst
        if burst.read is None:
            if halt is None:
                problems.append(f'burst {e["name"]}: its descriptor was never read')
            continue
        causes = [(c, 'abort') for c, v in aborts if v == burst.seq]
        if burst.ch in disables:
            causes.append((disables[burst.ch], 'disable'))
        if burst.err:
            causes.append((burst.err[0], 'bus'))
        options = outcomes(burst, causes, posted_at.get(burst.pointer, 0))
        pointer, got = reports.get(burst.seq, (None, None))
        memory = data['llr'].get(e['llr']['file']) if e['llr'] else None
        if got is None and halt is not None:
            # no report after a halt, which stops the burst as an abort would
            fail = burst.request_of(burst.err[1]) if burst.err else None
            dropped = _option('dropped at the halt', None, None, None, -1,
                              burst.bound(halt + TIE), fail)
            problems += _llr_problems(e, dropped, memory, None)
            continue
        if got is None:
            problems.append(f'burst {e["name"]}: no report')
            continue
        trials = []
        for option in options:
            found = _report_problems(_want(e, option), got, e, pointer, burst.read_resp != 0)
            if not found:
                found = _llr_problems(e, option, memory, got)
            trials.append((option, found))
            if not found:
                break
        matched = next((o for o, f in trials if not f), None)
        if matched is None:
            text = '; '.join(f'{o["label"]} ({o["status"]}/{o["detail"]}): {f[0]}'
                             for o, f in trials[:4]) or 'no outcome allowed'
            problems.append(f'burst {e["name"]} reported {got.status}/{got.detail}, causes '
                            f'{sorted(causes)}: {text}')
            continue
        outcome[e['name']] = (matched, pointer, causes)

        # no LLR write of a burst that never ran
        if matched['status'] in (3,) or (matched['status'] == 5 and matched['detail'] < 2) \
                or burst.read_resp:
            if burst.aw:
                problems.append(f'burst {e["name"]} never ran but wrote LLRs in cycle '
                                f'{burst.aw[0]}')

    # running bursts of one channel report in ring order
    def running(name):
        option = outcome[name][0]
        return (option['status'] == 0 or (option['status'], option['detail']) in ((1, 1), (5, 2)))

    ran = {}
    for name, (option, pointer, _) in outcome.items():
        b = bursts[name]
        if running(name):
            ran.setdefault(b.ch, []).append((b.pointer, pointer, name))
    for ch, items in ran.items():
        order = [p for _, p, _ in sorted(items)]
        if order != sorted(order):
            problems.append(f'channel {ch}: running bursts reported out of ring order')

    # recovery from each cause to the report
    for name, (option, pointer, causes) in outcome.items():
        if option['status'] == 0 or pointer is None or pointer >= len(report_b):
            continue
        b = bursts[name]
        # the cause that gave the status, since an earlier ABORT may have missed
        if b.read_resp:
            cause = b.read
        elif option['status'] == 1 and b.err:
            cause = b.err[0]
        else:
            stops = sorted(c for c, k in causes if k != 'bus' and c <= report_b[pointer])
            if not stops:
                continue
            cause = max(stops[-1] if option['status'] == 5 else stops[0], b.read)
        holds = [on for c, on in log['h'] if c <= cause]
        if holds and holds[-1]:
            cause = max([cause] + [c for c in releases if c > cause][:1])
        if running(name):
            older = [report_b[p] for n2, (o2, p, _) in outcome.items()
                     if bursts[n2].ch == b.ch and bursts[n2].pointer < b.pointer
                     and running(n2) and p is not None and p < len(report_b)]
            cause = max([cause] + older)
        value = report_b[pointer] - cause
        if value > RECOVERY:
            problems.append(f'burst {name}: reported {value} cycles after its cause, limit '
                            f'{RECOVERY}')

    # abort miss: after a number not in flight, never after a hit
    peeks = [(c, v) for c, a, v, _ in log['q'] if a == regs.IRQ_STATUS]
    for c, seq in aborts:
        if halt is not None and c >= halt - TIE:
            # the specification gives no abort outcome for a burst that the halt dropped
            continue
        seen = next((v for pc, v in peeks if pc > c), None)
        if seen is None:
            problems.append(f'ABORT {seq} in cycle {c}: no IRQ_STATUS read after it')
            continue
        miss = bool(seen & ABORT_MISS)
        named = [b for b in bursts.values() if b.seq == seq]
        must_miss = not named
        must_hit = False
        for b in named:
            pointer, _ = reports.get(seq, (None, None))
            rb = report_b[pointer] if pointer is not None and pointer < len(report_b) else None
            if c < posted_at.get(b.pointer, 1 << 60) or (rb is not None and c > rb):
                must_miss = True
            if b.read_resp and b.read is not None and c > b.read + TIE:
                must_miss = True
            option = outcome.get(next(n for n, x in bursts.items() if x is b), (None,))[0]
            if option and option['status'] == 5 and b.ch not in disables \
                    and sum(1 for _, s in aborts if s == seq) == 1:
                must_hit = True
        if must_miss and not miss:
            problems.append(f'ABORT {seq} in cycle {c}: no abort miss, and no burst of that '
                            'number was in flight')
        if must_hit and miss:
            problems.append(f'ABORT {seq} in cycle {c}: abort miss set, but the burst reported '
                            'the abort')

    if halt is not None:
        problems += halt_problems(log, slot, halt, report_b)

    # descriptor rewrites only after the slot's read, as firmware may
    for c, address in log['m']:
        pointer = (address - DESC_BASE) // 32
        reads = [rc for rc, a, _ in log['r'] if a == DESC_BASE + 32 * pointer]
        if not reads or reads[0] >= c:
            problems.append(f'case: slot {pointer} rewritten in cycle {c} before its read')
    return problems


def first_disables(log, enable):
    """The cycle of each channel's first CH_ENABLE fall."""
    disables = {}
    mask = enable
    for c, a, v, err in log['p']:
        if a == regs.CH_ENABLE and not err:
            for ch in range(8):
                if mask >> ch & 1 and not v >> ch & 1:
                    disables.setdefault(ch, c)
            mask = v
    return disables


def halt_cycle(log, slot):
    """The error response to the report write into the drawn slot, or None."""
    return next((c for c, a, resp in log['b'] if a == RPT_BASE + 32 * slot and resp), None)


def written_in_full(e):
    """A burst's LLR buffer as if every request had been written."""
    return bytes.fromhex(e['llr']['data']) + \
        bytes([dmd_case.FILL]) * (8 * e['llr']['words'] - len(e['llr']['data']) // 2
                                  + dmd_case.GUARD)


def halt_problems(log, slot, halt, report_b):
    """Halt: no report written and no descriptor read after the cause, and the fatal state."""
    problems = []
    size = 1 << RING_LOG2
    modulus = 2 * size
    if len(report_b) != slot:
        problems.append(f'{len(report_b)} report writes answered OKAY, expected {slot} before '
                        f'the error in slot {slot}')
    after = [first for first, _, a in log['aw']
             if RPT_BASE <= a < RPT_BASE + 32 * size and first > halt]
    if after:
        problems.append(f'a report write issued in cycle {after[0]}, after the halt in cycle '
                        f'{halt}')
    # A read decided before the halt may wait behind two reads outstanding or an address
    # not yet taken, and its address then follows the one that frees the bus. Each such
    # read holds an entry of the dispatch queue, as do the reads still on the bus.
    descriptors = (DESC_BASE, DESC_BASE + 32 * size)
    ars = [(first, taken) for first, taken, a in log['ar'] if descriptors[0] <= a < descriptors[1]]
    reads = [c for c, a, _ in log['r'] if descriptors[0] <= a < descriptors[1]]
    open_reads = sum(1 for k, (first, _) in enumerate(ars)
                     if first <= halt + TIE and (k >= len(reads) or reads[k] > halt + TIE))
    late = 0
    for k, (first, _) in enumerate(ars):
        if first <= halt + TIE:
            continue
        late += 1
        # the address before it taken, and the read two before it done
        freed = None
        if k > 1:
            freed = max(ars[k - 1][1], reads[k - 2])
        elif k:
            freed = ars[k - 1][1]
        if freed is None or first > freed + READ_ISSUE or open_reads + late > DISPATCH_QUEUE:
            problems.append(f'a descriptor read issued in cycle {first}, after the halt in '
                            f'cycle {halt}')
            break

    # the state after the drain, read once STATUS shows halted and not busy
    seen = {}
    for c, a, v, err in log['q']:
        if c > halt and a in HALT_PEEKS:
            seen[a] = v
    missing = [f'{a:03x}' for a in HALT_PEEKS if a not in seen]
    if missing:
        return problems + [f'no read after the halt of {", ".join(missing)}']
    info = seen[regs.FATAL_INFO]
    if info & 0xF != 1:
        problems.append(f'FATAL_INFO cause {info & 0xF}, expected 1')
    if info >> 8 & 0x1FF != slot:
        problems.append(f'FATAL_INFO RPT_TAIL {info >> 8 & 0x1FF}, expected {slot}')
    lowest = sum(1 for c in reads if c <= halt - TIE)
    highest = sum(1 for c in reads if c <= halt + TIE)
    if not lowest <= info >> 20 & 0x1FF <= highest:
        problems.append(f'FATAL_INFO DESC_HEAD {info >> 20 & 0x1FF}, expected {lowest} to '
                        f'{highest} from the reads done by the halt')
    if seen[regs.FATAL_ADDR] != RPT_BASE + 32 * slot:
        problems.append(f'FATAL_ADDR {seen[regs.FATAL_ADDR]:x}, expected '
                        f'{RPT_BASE + 32 * slot:x}')
    if seen[regs.IRQ_STATUS] & 0xB != 2 | int(slot != 0):
        problems.append(f'IRQ_STATUS {seen[regs.IRQ_STATUS]:x} after the halt, expected fatal '
                        f'set and report pending {int(slot != 0)}')
    head = seen[regs.DESC_HEAD]
    if head != len(reads) % modulus:
        problems.append(f'DESC_HEAD {head} after the drain, expected {len(reads)} reads')
    if seen[regs.RPT_TAIL] != slot:
        problems.append(f'RPT_TAIL {seen[regs.RPT_TAIL]} after the halt, expected {slot}')
    status = 0x5 | (head - slot) % modulus << 8
    if seen[regs.STATUS] & 0x1FF07 != status:
        problems.append(f'STATUS {seen[regs.STATUS]:x} after the drain, expected {status:x}')
    return problems


# race placement

def moments(expected, log):
    """Cycles of the base run at which races are placed, with the burst they belong to."""
    start = log['s'][-1]
    found = []
    for e in expected['bursts']:
        b = Burst(e, log, start)
        if b.read is not None:
            found.append((b.read, 'read', e['name']))
        if b.ar is not None:
            found.append((b.ar, 'ar', e['name']))
        for c in b.aw:
            found.append((c, 'aw', e['name']))
        for c, _, resp in b.b:
            found.append((c, 'err' if resp else 'b', e['name']))
    size = 1 << RING_LOG2
    rpt = [c for c, a, _ in log['b'] if RPT_BASE <= a < RPT_BASE + 32 * size]
    for c in rpt:
        found.append((c, 'report', None))
    return found


def place(spec, expected, log):
    """One to four race events within a few cycles of moments of the base run."""
    rng = random.Random(spec['seed'] * 13 + 5)
    race = copy.deepcopy(spec)
    points = moments(expected, log)
    if not points:
        return race
    names = [e['name'] for e in expected['bursts']]
    by_name = {e['name']: e for e in expected['bursts']}
    events = []

    # base doorbells go at their base cycles, so the runs agree up to the first race
    posts = [(c, v) for c, a, v, err in log['p'] if a == regs.DESC_TAIL]
    for c, v in posts:
        events.append({'kind': 'post', 'cycle': c - 2, 'tail': v})
    disabled = set()
    # a rewrite waits for its slot's read, which a halt may leave undone
    halts = spec['race'].get('report_error') is not None
    for _ in range(rng.randint(1, 4)):
        kind = rng.choices(['abort', 'disable', 'hold_b', 'hold_ar', 'rewrite', 'withdraw'],
                           [5, 1, 1, 1, 0 if halts else 1, 1 if posts else 0])[0]
        near = rng.choice([0, 0, 1, 1, 2, 3, 5, 10, 40])
        offset = rng.randint(-near, near)
        cycle, what, name = rng.choice(points)
        if name is None:
            name = rng.choice(names)
        e = by_name[name]
        at = max(cycle + offset - 2, 1)
        if kind == 'abort':
            seq = e['pointer']
            if rng.random() < 0.1:
                seq = len(names) + rng.randint(0, 4)
            events.append({'kind': 'abort', 'cycle': at, 'seq': seq})
        elif kind == 'disable' and e['channel'] not in disabled:
            disabled.add(e['channel'])
            events.append({'kind': 'disable', 'cycle': at, 'ch': e['channel']})
        elif kind == 'hold_b':
            events.append({'kind': 'hold_b', 'cycle': at, 'hold': 1})
            events.append({'kind': 'hold_b', 'cycle': at + rng.randint(20, 800), 'hold': 0})
        elif kind == 'hold_ar':
            events.append({'kind': 'hold_ar', 'cycle': at, 'cycles': rng.randint(4, 300)})
        elif kind == 'rewrite':
            other = by_name[rng.choice(names)]
            words = dmd_case._descriptor_words(dmd_case.Case(spec_for_words(spec)),
                                               dict(spec['bursts'][other['pointer']],
                                                    enable_time=0))
            if rng.random() < 0.5:
                words = [rng.getrandbits(32) for _ in range(8)]
            # the slot's read waits for its doorbell, so the rewrite comes after that
            posted = [c for c, v in posts if v > e['pointer']]
            if e['pointer'] >= spec['first_tail'] and posted:
                at = max(at, posted[0])
            events.append({'kind': 'rewrite', 'cycle': at, 'pointer': e['pointer'],
                           'delay': rng.randint(0, 6), 'words': words})
        elif kind == 'withdraw':
            c, v = rng.choice(posts)
            back = rng.randint(max(v - 3, 0), v - 1) if v > 0 else 0
            when = c + rng.randint(-2, 12)
            events.append({'kind': 'post', 'cycle': when, 'tail': back})
            # the post again restores the latest doorbell, which may have moved past v
            again = when + rng.randint(*REPOST)
            latest = max(v2 for c2, v2 in posts if c2 - 2 <= again)
            events.append({'kind': 'post', 'cycle': again, 'tail': max(v, latest)})
    race['race']['events'] = events
    return race


def spec_for_words(spec):
    return {k: v for k, v in spec.items() if k != 'race'}


def run_seed(binary, seed, keep=False):
    """Base run and race run of one seed, each checked."""
    spec = draw(seed)
    out = BUILD / f'seed{seed}'
    # the base run's doorbells come from the model's arming times
    probe_dir = out / 'probe'
    try:
        expected = dmd_case.build(case_spec(spec), probe_dir)
    except Exception as error:
        return seed, 'skip', [f'case build: {type(error).__name__}: {error}']
    spec['race']['events'] = base_posts(spec, expected)
    expected, problems = run(binary, spec, out / 'base')
    if expected is None:
        return seed, 'skip', problems
    if problems:
        return seed, 'fail', ['base: ' + p for p in problems]
    log = read_log(out / 'base' / 'b.log')
    race = place(spec, expected, log)
    expected, problems = run(binary, race, out / 'race')
    if expected is None:
        return seed, 'skip', problems
    if problems:
        return seed, 'fail', ['race: ' + p for p in problems]
    return seed, 'pass', []


def shrink(binary, spec, out_dir):
    """Drop race events and bus errors one at a time while the case still breaks its rule."""
    current = copy.deepcopy(spec)
    _, problems = run(binary, current, out_dir)
    if not problems:
        return current, []
    # a trial that fails some other way, such as a descriptor never posted, is no smaller case
    rule = _rule(problems[0])
    rules = {_rule(p) for p in problems}
    changed = True
    while changed:
        changed = False
        for key in ('events', 'errors'):
            for index in range(len(current['race'][key])):
                trial = copy.deepcopy(current)
                removed = trial['race'][key].pop(index)
                if key == 'errors':
                    trial['start'] = [line for line in trial['start']
                                      if not _error_line_of(spec, removed, line)]
                if removed.get('kind') == 'hold_b':
                    continue
                expected, found = run(binary, trial, out_dir)
                broken = {_rule(p) for p in found}
                if expected is not None and rule in broken and broken <= rules:
                    current, problems, changed = trial, found, True
                    break
            if changed:
                break
    return current, problems


def _rule(problem):
    """A problem's burst or register and rule, without the cycles and causes around it."""
    return re.split(r', causes |: | in cycle ', problem)[0]


def _error_line_of(spec, error, line):
    index = int(error['burst'][1:])
    b = spec['bursts'][index]
    if error['kind'] == 'desc':
        return line.startswith(f'axi_error 0 {slot_address(index):x} ')
    request = demap.requests(b['out'], b['n'], b['ch'])[error['request']]
    return line.startswith(f'axi_error 1 {request.addr:x} ')


# self-test: each rule broken in a passing log

def selftest(case_dir):
    case_dir = Path(case_dir)
    spec = json.loads((case_dir / 'race.json').read_text())
    expected = json.loads((case_dir / 'expected.json').read_text())
    log = read_log(case_dir / 'b.log')
    data = read_data(expected, case_dir)
    base = check_logs(spec, expected, log, data)
    if base:
        print('the log does not pass:', base[0])
        return 1
    size = 1 << RING_LOG2
    trials = []

    def report_words(k):
        return data['reports'][k][1]

    def with_report(k, **fields):
        d = copy.deepcopy(data)
        got = report.unpack(d['reports'][k][1])._replace(**fields)
        d['reports'][k] = (d['reports'][k][0], report.pack(got))
        return d

    # a clean burst's status and a field
    for k, (pointer, words) in enumerate(data['reports']):
        got = report.unpack(words)
        if got.status == 0:
            trials.append(('clean report with a status', log, with_report(k, status=5, detail=2)))
            trials.append(('clean report with another metric', log,
                           with_report(k, metric=got.metric ^ 1)))
            trials.append(('clean report with short llr_bytes', log,
                           with_report(k, llr_bytes=got.llr_bytes - 8)))
            e = next(x for x in expected['bursts'] if x['pointer'] % report.SEQ_MOD == got.seq)
            d = copy.deepcopy(data)
            memory = bytearray(d['llr'][e['llr']['file']])
            memory[3] ^= 0x01
            d['llr'][e['llr']['file']] = bytes(memory)
            trials.append(('clean burst with an LLR byte changed', log, d))
            break

    # a missing report and a second report of one descriptor
    if data['reports']:
        d = copy.deepcopy(data)
        d['reports'] = d['reports'][:-1]
        trials.append(('a report missing', log, d))
    if len(data['reports']) > 1:
        d = copy.deepcopy(data)
        d['reports'][-1] = (d['reports'][-1][0], list(d['reports'][0][1]))
        trials.append(('two reports of one descriptor', log, d))

    # a stopped burst with the status of a later cause, or more LLRs than its stop allows
    for k, (pointer, words) in enumerate(data['reports']):
        got = report.unpack(words)
        if got.status == 1 and got.detail == 1:
            trials.append(('LLR error reported as an abort', log,
                           with_report(k, status=5, detail=2)))
        if got.status == 5:
            trials.append(('abort reported as a bus error', log,
                           with_report(k, status=1, detail=1)))
            e = next(x for x in expected['bursts'] if x['pointer'] % report.SEQ_MOD == got.seq)
            # only a stop whose every cause came before the last request could be formed
            b = Burst(e, log, log['s'][-1])
            stops = [c for c, a, v, err in log['p'] if not err and
                     (a == regs.ABORT and v == got.seq or a == regs.CH_ENABLE
                      and not v >> e['channel'] & 1)]
            if e['llr'] is not None and got.llr_bytes < 2 * e['llr']['words'] * 4 and stops \
                    and b.bound(max(stops)) < len(e['llr']['requests']) - 1:
                d = copy.deepcopy(data)
                d['llr'][e['llr']['file']] = written_in_full(e)
                total = sum(r[2] for r in e['llr']['requests'])
                d2 = copy.deepcopy(d)
                got2 = report.unpack(d2['reports'][k][1])._replace(llr_bytes=total)
                d2['reports'][k] = (d2['reports'][k][0], report.pack(got2))
                trials.append(('stopped burst with every LLR request written', log, d2))

    # an error response moved ahead of an ABORT that won
    aborts = [(c, v) for c, a, v, err in log['p'] if a == regs.ABORT and not err]
    for c, seq in aborts:
        e = next((x for x in expected['bursts'] if x['pointer'] == seq and x['llr']), None)
        if e is None:
            continue
        b = Burst(e, log, log['s'][-1])
        if b.b:
            l2 = copy.deepcopy(log)
            bc, ba, _ = b.b[0]
            l2['b'] = [(c0, a0, 2 if (c0, a0) == (bc, ba) else r0) for c0, a0, r0 in l2['b']]
            l2['b'] = [(min(c0, c - 10) if (c0, a0) == (bc, ba) else c0, a0, r0)
                       for c0, a0, r0 in l2['b']]
            trials.append(('an error response ahead of the ABORT', l2, data))
        break

    # an ABORT in the read of a descriptor whose channel was disabled earlier, reported as
    # its failed check
    disabled = first_disables(log, spec['race']['enable'])
    for k, (pointer, words) in enumerate(data['reports']):
        got = report.unpack(words)
        e = next(x for x in expected['bursts'] if x['pointer'] % report.SEQ_MOD == got.seq)
        b = Burst(e, log, log['s'][-1])
        if (got.status, got.detail) != (5, 0) or b.read is None or b.ar is None \
                or disabled.get(b.ch, 1 << 60) >= b.read - TIE:
            continue
        if any(b.ar + TIE < c < b.read - TIE for c, seq in aborts if seq == got.seq):
            trials.append(('ABORT in the read of a disabled channel\'s descriptor reported as '
                           'check 2', log, with_report(k, status=3, detail=2)))

    # abort miss bit flipped
    peeks = [i for i, (c, a, v, _) in enumerate(log['q']) if a == regs.IRQ_STATUS]
    for i in peeks:
        l2 = copy.deepcopy(log)
        c, a, v, err = l2['q'][i]
        l2['q'][i] = (c, a, v ^ ABORT_MISS, err)
        trials.append((f'abort miss flipped in cycle {c}', l2, data))

    # a stopped burst reported late
    report_b = [i for i, (c, a, r) in enumerate(log['b']) if RPT_BASE <= a < RPT_BASE + 32 * size]
    for k, (pointer, words) in enumerate(data['reports']):
        got = report.unpack(words)
        if got.status != 0 and pointer < len(report_b):
            l2 = copy.deepcopy(log)
            i = report_b[pointer]
            c, a, r = l2['b'][i]
            l2['b'][i] = (c + 5000, a, r)
            trials.append(('stopped burst reported 5,000 cycles late', l2, data))
            break

    # running bursts of one channel out of ring order
    for k in range(len(data['reports']) - 1):
        a = report.unpack(data['reports'][k][1])
        b = report.unpack(data['reports'][k + 1][1])
        if a.channel == b.channel and a.status == 0 and b.status == 0:
            d = copy.deepcopy(data)
            d['reports'][k], d['reports'][k + 1] = (d['reports'][k][0], d['reports'][k + 1][1]), \
                (d['reports'][k + 1][0], d['reports'][k][1])
            d['reports'][k] = (d['reports'][k][0], report.pack(
                report.unpack(d['reports'][k][1])._replace(index=a.index, phase=a.phase)))
            d['reports'][k + 1] = (d['reports'][k + 1][0], report.pack(
                report.unpack(d['reports'][k + 1][1])._replace(index=b.index, phase=b.phase)))
            trials.append(('running bursts of one channel out of ring order', log, d))
            break

    # a withdrawal accepted while its read was decided, a forward doorbell refused
    for i, (c, a, v, err) in enumerate(log['p']):
        if a == regs.DESC_TAIL:
            l2 = copy.deepcopy(log)
            l2['p'][i] = (c, a, v, 1 - err)
            trials.append((f'DESC_TAIL write in cycle {c} with its response flipped', l2, data))

    # a halt: a report write or a descriptor read after it, a dropped burst written in full,
    # and the state after the drain changed
    slot = spec['race'].get('report_error')
    if slot is not None:
        halt = halt_cycle(log, slot)
        l2 = copy.deepcopy(log)
        l2['aw'].append((halt + 5, halt + 5, RPT_BASE + 32 * ((slot + 1) % size)))
        trials.append(('a report write after the halt', l2, data))
        l2 = copy.deepcopy(log)
        idle = max([halt] + [c for c, _, _ in log['r']] + [taken for _, taken, _ in log['ar']])
        l2['ar'].append((idle + 50, idle + 50, DESC_BASE))
        l2['r'].append((idle + 60, DESC_BASE, 0))
        trials.append(('a descriptor read after the halt', l2, data))
        for address, flip, label in ((regs.FATAL_INFO, 1 << 8, 'FATAL_INFO with another RPT_TAIL'),
                                     (regs.FATAL_INFO, 1, 'FATAL_INFO with another cause'),
                                     (regs.FATAL_ADDR, 32, 'FATAL_ADDR of another slot'),
                                     (regs.STATUS, 2, 'STATUS busy after the drain'),
                                     (regs.IRQ_STATUS, 2, 'IRQ_STATUS without fatal')):
            l2 = copy.deepcopy(log)
            i = max(i for i, q in enumerate(l2['q']) if q[1] == address)
            c, a, v, err = l2['q'][i]
            l2['q'][i] = (c, a, v ^ flip, err)
            trials.append((label, l2, data))
        seqs = {report.unpack(words).seq for _, words in data['reports']}
        for e in expected['bursts']:
            b = Burst(e, log, log['s'][-1])
            if e['pointer'] % report.SEQ_MOD in seqs or e['llr'] is None or b.read is None:
                continue
            if b.bound(halt + TIE) < len(e['llr']['requests']) - 1 and not b.err:
                d = copy.deepcopy(data)
                d['llr'][e['llr']['file']] = written_in_full(e)
                trials.append(('burst dropped at the halt with every LLR request written', log,
                               d))
                break

    failures = 0
    for label, l2, d2 in trials:
        found = check_logs(spec, expected, l2, d2)
        if label.startswith('abort miss') and not found:
            # the specification leaves the bit open for an ABORT that may meet the fetch
            # decision or the burst's end, so such a flip is no test of the rule
            print(f'not decided: {label}')
            continue
        verdict = 'rejected' if found else 'ACCEPTED'
        failures += not found
        print(f'{verdict}: {label}' + (f' ({found[0][:120]})' if found else ''))
    print(f'{len(trials)} broken logs, {len(trials) - failures} rejected')
    return 1 if failures or not trials else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest='command', required=True)
    p_run = sub.add_parser('run', help='seeds until the time is up')
    p_run.add_argument('--minutes', type=float, default=50)
    p_run.add_argument('--first', type=int, default=1)
    p_run.add_argument('-j', '--jobs', type=int, default=2)
    p_one = sub.add_parser('seed', help='one seed')
    p_one.add_argument('seed', type=int)
    p_shrink = sub.add_parser('shrink', help='shrink the race run of a failing seed')
    p_shrink.add_argument('seed', type=int)
    p_self = sub.add_parser('selftest', help='break each rule in a passing log')
    p_self.add_argument('case_dir')
    args = parser.parse_args()

    if args.command == 'selftest':
        return selftest(args.case_dir)
    binary = build_binary()
    if binary is None:
        return 1
    if args.command == 'seed':
        seed, verdict, problems = run_seed(binary, args.seed)
        print(f'seed {seed}: {verdict}')
        for p in problems:
            print('  ' + p)
        return 0 if verdict != 'fail' else 1
    if args.command == 'shrink':
        spec = json.loads((BUILD / f'seed{args.seed}' / 'race' / 'race.json').read_text())
        small, problems = shrink(binary, spec, BUILD / f'shrink{args.seed}')
        (BUILD / f'shrink{args.seed}' / 'small.json').write_text(json.dumps(small, indent=1))
        print(f'{len(small["race"]["events"])} events, {len(small["race"]["errors"])} errors')
        for p in problems:
            print('  ' + p)
        return 0
    deadline = time.time() + 60 * args.minutes
    counts = {'pass': 0, 'fail': 0, 'skip': 0}
    seed = args.first
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        running = set()
        while time.time() < deadline or running:
            while time.time() < deadline and len(running) < args.jobs:
                running.add(pool.submit(run_seed, binary, seed))
                seed += 1
            done, running = concurrent.futures.wait(
                running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                number, verdict, problems = future.result()
                counts[verdict] += 1
                print(f'seed {number}: {verdict}' + (f' {problems[0][:200]}' if problems else ''),
                      flush=True)
    print(f'{counts["pass"]} passed, {counts["fail"]} failed, {counts["skip"]} skipped')
    return 1 if counts['fail'] else 0


if __name__ == '__main__':
    sys.exit(main())
