#!/usr/bin/env python3
import argparse
import concurrent.futures
import json
import random
import subprocess
import sys
import time
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / 'dv' / 'model'))
sys.path.insert(0, str(ROOT / 'dv'))

import gen_scenario as gs  # noqa: E402
from wfec_model import descriptor as dsc  # noqa: E402
from wfec_model.job import Memory, run_job  # noqa: E402
from wfec_model.params import conv_ncb, turbo_sizes  # noqa: E402

DESC_BASE = 0x1000_0000
CPL_BASE = 0x1010_0000
ACTIONS = {'post': 0, 'abort': 1, 'inject': 2, 'wdog': 3}
CLIENT_CODES = {'desc': 0, 'load': 1, 'harq_read': 2, 'cpl': 3, 'output': 4,
                'harq_write': 5}
SETTLE_LIMIT = 400_000

# The testbench stamps an APB write at the edge that completes it and an AXI
# handshake at the edge that takes it. Interface, Errors: an error counts from
# the cycle in which it is seen, a bus error at its response, so of two causes
# stamped at different edges the earlier decides. Causes at one edge are taken
# in either order, because the specification orders them nowhere.
ORDER = 0

# Slack for bounds that the ports show only roughly: whether a cause falls
# inside a job's life, when its record is formed, and which step it was in.
TIE = 2

# A read address valid at the edge after the stop was registered before the
# engine saw the stop, so it is the last one a stopped job may show.
READ_GRACE = 1

# Interface, Errors: a stopped job makes no further requests, and write
# bursts that the DMA has taken for the bus up to two cycles after the stop
# still go out, their addresses following as AWREADY allows. A write taken two
# cycles after the stop shows its valid one cycle later. A taken burst can
# also wait for a stalled address or for one of the two write slots, which
# another job's burst may hold, so a later valid is accepted within QUEUED
# cycles of any address handshake or write response after the stop, for at
# most two bursts. The rest of a TC_DEC or CC_DEC output request still goes
# out when the DMA holds its last beat as the stop reaches the decoder, a
# moment the specification does not fix, so such a burst is also accepted
# within QUEUED cycles of stop + LATE_WRITE.
LATE_WRITE = 3
QUEUED = 2
LATE_WRITES = 2

# Requirements: the record comes within 2,000 cycles of the error. Measured to
# the record's write response from the stop, or from the record ahead if that
# is later, because records are written in ring order.
RECORD_LIMIT = 2000


def round8(n):
    return -(-n // 8) * 8


# case building

def build(case):
    seed = int(case.get('seed', 1))
    ring_log2 = int(case.get('ring_log2', 4))
    ring = 1 << ring_log2
    specs = case['jobs']
    if len(specs) > ring:
        raise ValueError('a race case keeps every job at its own ring index')
    memory = Memory()
    inputs, outputs = gs.Allocator(gs.INPUT_BASE), gs.Allocator(gs.OUTPUT_BASE)
    jobs = [gs.Job(i, dict(spec)) for i, spec in enumerate(specs)]
    plan = []
    for job in jobs:
        job.error = None
        gs.build_job(job, np.random.default_rng([seed, job.index]), memory,
                     inputs, outputs, jobs)
        check = dsc.admission(job.words)
        clean = None if check else run_job(job.words, memory)
        out_addr, out_size = job.output
        expected_out = bytearray(gs.pattern_bytes(out_size))
        if clean is not None:
            data = clean.writes[0][1]
            expected_out[:len(data)] = data
        entry = {
            'index': job.index, 'words': job.words, 'check': check,
            'opcode': job.words[0] & 7, 'clean': clean,
            'src': (job.source[0], job.source[0] + round8(len(job.source[1]))),
            'out': (out_addr, out_size), 'out_expected': bytes(expected_out),
            'desc': (DESC_BASE + 32 * job.index, DESC_BASE + 32 * job.index + 32),
            'cpl': (CPL_BASE + 16 * job.index, CPL_BASE + 16 * job.index + 16),
            'harq': None,
        }
        if job.harq:
            addr, ncb = job.harq
            preload = job.harq_preload
            entry['harq'] = (addr, ncb)
            entry['harq_old'] = preload
            entry['harq_new'] = clean.writes[1][1] if clean else None
            entry['harq_reads'] = not job.fields['harq_first']
        plan.append(entry)

    # error ranges, each on one job's own bytes
    errors = []
    for spec in case.get('errors', []):
        job = plan[spec['job']]
        client = spec['client']
        resp = int(spec.get('resp', 2))
        if client == 'load':
            lo, hi = job['src']
        elif client == 'output':
            lo, hi = job['out'][0], job['out'][0] + round8(job['out'][1])
        elif client in ('harq_read', 'harq_write'):
            if job['harq'] is None:
                raise ValueError(f'job {spec["job"]}: {client} needs harq_en')
            lo, hi = job['harq'][0], job['harq'][0] + round8(job['harq'][1])
        elif client == 'desc':
            lo, hi = job['desc']
        elif client == 'cpl':
            lo, hi = job['cpl']
        else:
            raise ValueError(f'unknown client {client}')
        # an offset past the buffer wraps into it
        start = lo + int(spec.get('offset', 0)) % (hi - lo) // 8 * 8
        stop = min(hi, start + round8(int(spec.get('bytes', hi - start))))
        if not lo <= start < stop:
            raise ValueError(f'job {spec["job"]}: error bytes outside its buffer')
        kind = 'read' if client in ('load', 'harq_read', 'desc') else 'write'
        errors.append((kind, start, stop, resp))

    axi = {'rd_latency': 20, 'wr_latency': 4, 'ar_stall': 0, 'aw_stall': 0,
           'w_stall': 0, 'r_gap': 0, 'b_gap': 0, **case.get('axi', {})}
    lines = [f'cfg {ring_log2:x} {DESC_BASE:x} {CPL_BASE:x} '
             f'{int(case.get("wdog", 0)):x} 1']
    lines.append('axi ' + ' '.join(f'{int(axi[key]):x}' for key in (
        'rd_latency', 'wr_latency', 'ar_stall', 'aw_stall', 'w_stall',
        'r_gap', 'b_gap')) + f' {seed:x}')
    for kind, lo, hi, resp in errors:
        lines.append(f'err {kind} {lo:x} {hi:x} {resp:x}')
    for job, entry in zip(jobs, plan):
        lines += gs.hex_records('mem', *job.source)
        lines += gs.hex_records('mem', job.output[0],
                                gs.pattern_bytes(job.output[1]))
        if job.harq_preload:
            lines += gs.hex_records('mem', job.harq[0], job.harq_preload)
        lines += gs.hex_records('mem', entry['desc'][0],
                                gs.descriptor_bytes(job.words))
    events = sorted(case['events'], key=lambda event: event[0])
    tails = [int(value) for _, kind, value in events if kind == 'post']
    if not tails:
        raise ValueError('case posts no job')
    if tails != sorted(tails) or tails[-1] > len(plan):
        raise ValueError('firmware never moves DESC_TAIL backward or past its jobs')
    for delay, kind, value in events:
        lines.append(f'race {int(delay):x} {ACTIONS[kind]:x} {int(value):x}')
    lines.append(f'settle {SETTLE_LIMIT:x}')
    for entry in plan:
        lines.append(f'dump {entry["out"][0]:x} {entry["out"][1]:x}')
        if entry['harq']:
            lines.append(f'dump {entry["harq"][0]:x} {entry["harq"][1]:x}')
    return '\n'.join(lines) + '\n', plan, errors


# log reading

def parse_log(text):
    log = {'apb': [], 'cpl': [], 'ar': [], 'aw': [], 'b': [], 'r': [],
           'w0': [], 'mem': {}, 'regs': None, 'timeout': None, 'end': None}
    for line in text.splitlines():
        if not line.startswith('RACE '):
            continue
        words = line.split()[1:]
        kind, rest = words[0], words[1:]
        if kind == 'apb':
            log['apb'].append((int(rest[0]), int(rest[1], 16), int(rest[2]),
                               int(rest[3])))
        elif kind == 'cpl':
            log['cpl'].append(tuple(int(v, 16) for v in rest[:5]) +
                              (int(rest[5]),))
        elif kind in ('ar', 'aw'):
            log[kind].append((int(rest[0]), int(rest[1]), int(rest[2], 16)))
        elif kind in ('b', 'r'):
            log[kind].append((int(rest[0]), int(rest[1], 16), int(rest[2])))
        elif kind == 'w0':
            log['w0'].append((int(rest[0]), int(rest[1], 16)))
        elif kind == 'mem':
            log['mem'][int(rest[0], 16)] = bytes.fromhex(rest[1]) \
                if len(rest) > 1 else b''
        elif kind == 'regs':
            log['regs'] = [int(v, 16) for v in rest]
        elif kind == 'timeout':
            log['timeout'] = int(rest[0])
        elif kind == 'end':
            log['end'] = int(rest[0])
    return log


def inside(addr, region):
    return region[0] <= addr < region[1]


def span(region):
    return (region[0], region[0] + round8(region[1]))


# checking

class Checker:
    def __init__(self, case, plan, errors, log):
        self.case = case
        self.plan = plan
        self.errors = errors
        self.log = log
        self.problems = []
        self.stops = {}
        axi = case.get('axi', {})
        latency = max(int(axi.get('rd_latency', 20)), int(axi.get('wr_latency', 4)))
        # a stop can leave four reads and two writes of 16 beats to drain
        self.drain_bound = 6 * (latency + 48)

    def fail(self, text):
        self.problems.append(text)

    def run(self):
        log = self.log
        if log['regs'] is None or log['end'] is None:
            self.fail('the simulation printed no final registers')
            return self.problems
        if log['timeout'] is not None:
            self.fail(f'engine not idle {SETTLE_LIMIT} cycles after the last event')
        status, desc_head, cpl_tail, irq, info, fatal_addr = log['regs']
        halted = bool(status & 4)
        posted = 0
        self.posts = []
        for action, value, err, cycle in log['apb']:
            if action == ACTIONS['post'] and not err:
                self.posts.append((cycle, value))
                posted = max(posted, value)
            elif action != ACTIONS['post'] and err:
                self.fail(f'APB write of action {action} value {value:x} at '
                          f'{cycle} refused')
        self.aborts = [(c, v) for a, v, e, c in log['apb'] if a == ACTIONS['abort']]
        self.injects = [(c, v) for a, v, e, c in log['apb'] if a == ACTIONS['inject']]
        self.limits = [(0, int(self.case.get('wdog', 0)))] + \
            [(c, v) for a, v, e, c in log['apb'] if a == ACTIONS['wdog']]
        if status & 2:
            self.fail(f'STATUS {status:x}: still busy at the end')

        # one record per fetched job, in ring order, unless a halt
        records = log['cpl']
        if halted:
            cause, pointer = info & 0xF, (info >> 8) & 0x1FF
            self.check_halt(cause, pointer, fatal_addr, records)
            expected = pointer
        else:
            expected = posted
            if desc_head != posted:
                self.fail(f'DESC_HEAD {desc_head:x} at the end, {posted:x} posted')
        if len(records) != expected:
            self.fail(f'{len(records)} records, {expected} expected '
                      f'({"halted" if halted else "not halted"}, {posted} posted)')
        if cpl_tail != len(records):
            self.fail(f'CPL_TAIL {cpl_tail:x} after {len(records)} records')
        for position, record in enumerate(records):
            if record[0] != position:
                self.fail(f'record {position} in slot {record[0]}')
        self.check_ring_writes(len(records), halted)

        previous_b = 0
        for position, record in enumerate(records[:len(self.plan)]):
            previous_b = self.check_job(self.plan[position], record, previous_b)
        self.check_misses(irq, records)
        return self.problems

    def check_halt(self, cause, pointer, fatal_addr, records):
        # Interface, Drain limit and halt: cause 1 for a completion write
        # that fails or a completion word with bad parity, cause 2 when a
        # stopped job's responses take longer than WDOG_LIMIT
        if cause == 1:
            slot_addr = CPL_BASE + 16 * pointer
            armed = any(kind == 'write' and lo <= slot_addr < hi
                        for kind, lo, hi, _ in self.errors)
            injected = any(value == 10 for _, value in self.injects)
            if not (armed or injected):
                self.fail(f'halt cause 1 at pointer {pointer:x} with no '
                          'completion error or group 10 injection')
            if fatal_addr != slot_addr:
                self.fail(f'FATAL_ADDR {fatal_addr:x}, record at {slot_addr:x}')
        elif cause == 2:
            if not any(0 < value <= self.drain_bound for _, value in self.limits):
                self.fail(f'halt cause 2 (bus hang) with every WDOG_LIMIT '
                          f'above {self.drain_bound} or zero')
        else:
            self.fail(f'halt with cause {cause}')

    def check_ring_writes(self, count, halted):
        # every record is written once, and no record after a halt
        for position in range(len(self.plan)):
            region = self.plan[position]['cpl']
            writes = [aw for aw in self.log['aw'] if inside(aw[2], region)]
            allowed = 1 if position < count or (halted and position == count) else 0
            if len(writes) > allowed:
                self.fail(f'{len(writes)} record writes to slot {position}')

    def responses(self, entry):
        # error responses on the job's own bursts, in order: (cycle, detail)
        found = []
        for cycle, addr, resp in self.log['r']:
            for client, region in (('desc', entry['desc']), ('load', entry['src']),
                                   ('harq_read', span(entry['harq']) if entry['harq'] else None)):
                if region and inside(addr, region):
                    found.append((cycle, CLIENT_CODES[client] | resp << 4))
        for cycle, addr, resp in self.log['b']:
            if resp == 0:
                continue
            for client, region in (('output', span(entry['out'])),
                                   ('harq_write', span(entry['harq']) if entry['harq'] else None)):
                if region and inside(addr, region):
                    found.append((cycle, CLIENT_CODES[client] | resp << 4))
        return sorted(found)

    def requests(self, entry, channel, regions):
        return [item for item in self.log[channel]
                if any(region and inside(item[2], region) for region in regions)]

    def earliest_watchdog(self, fetch, end):
        # Interface, Watchdog: the count runs only while the job occupies a
        # step, so it cannot reach a limit L before fetch + L, and a write
        # that sets the limit below the count stops the job at the write
        best = None
        for i, (written, value) in enumerate(self.limits):
            until = self.limits[i + 1][0] if i + 1 < len(self.limits) else end
            if value == 0:
                continue
            start = max(written, fetch + value)
            if start < min(until, end) + TIE and (best is None or start < best):
                best = start
        return best

    def check_job(self, entry, record, previous_b):
        index = entry['index']
        slot, w0, w1, w2, w3, _ = record
        code, detail = (w0 >> 12) & 0xF, w1 & 0xFF
        name = f'job {index} (record {w0:08x} {w1:08x})'
        log = self.log
        fetch = min((since for since, _, addr in log['ar']
                     if inside(addr, entry['desc'])), default=None)
        rec_aw = [aw for aw in log['aw'] if inside(aw[2], entry['cpl'])]
        rec_b = [b for b in log['b'] if inside(b[1], entry['cpl'])]
        rec_aw_cycle = rec_aw[0][0] if rec_aw else log['end']
        rec_b_cycle = rec_b[0][0] if rec_b else log['end']
        if fetch is None:
            self.fail(f'{name}: a record without a descriptor read')
            fetch = 0

        # fixed fields
        if w0 & 0xFF != index:
            self.fail(f'{name}: index {w0 & 0xFF}')
        if not w0 >> 31:
            self.fail(f'{name}: phase 0 on the first pass')
        if w3 or w1 >> 8 or w0 & 0x7F00_0800:
            self.fail(f'{name}: reserved bits set')
        if code != 1 or detail & 0xF != 0:
            if (w0 >> 8) & 7 != entry['opcode']:
                self.fail(f'{name}: opcode {(w0 >> 8) & 7}, {entry["opcode"]} expected')

        bus = self.responses(entry)
        bus = [item for item in bus if fetch - TIE <= item[0] <= rec_aw_cycle]
        # DESC_HEAD may advance well before the descriptor's read valid, so an
        # ABORT can stop a job from the cycle after its doorbell
        posted = min((c for c, v in self.posts if v > index), default=0)
        aborts = [c for c, v in self.aborts if v == index and posted < c <= rec_aw_cycle]
        # one at or after the read valid finds the job fetched, so it cannot miss
        fetched = [c for c in aborts if c >= fetch]
        stop = None

        # outcomes the specification allows, given the causes seen
        if code == 0:
            self.check_clean(entry, w0, w1, name)
            if bus:
                self.fail(f'{name}: no error, but an error response at {bus[0][0]} '
                          f'(detail {bus[0][1]:x}) on its own burst')
            for cycle in aborts:
                if not (self.after_formed(entry, cycle) or cycle <= fetch + TIE):
                    self.fail(f'{name}: no error, but ABORT at {cycle} while its '
                              'responses were still due')
                elif not self.log['regs'][3] & 4:
                    self.fail(f'{name}: no error after an ABORT at {cycle}, '
                              'and no abort miss')
            return max(previous_b, rec_b_cycle)

        self.check_error_fields(entry, w0, name)
        if code == 3:
            if not entry['check']:
                self.fail(f'{name}: illegal parameters for an accepted descriptor')
            elif detail != entry['check']:
                self.fail(f'{name}: check {detail}, {entry["check"]} expected')
        elif entry['check'] and code not in (1, 5):
            self.fail(f'{name}: code {code} for a descriptor that admission rejects')

        if code == 1:
            # Interface, Errors: the first error decides code and detail
            if not bus:
                self.fail(f'{name}: bus error with no error response on its bursts')
            else:
                first = bus[0][0]
                tied = [d for c, d in bus if c <= first + ORDER]
                if detail not in tied:
                    self.fail(f'{name}: detail {detail:x}, first error response '
                              f'at {first} has {bus[0][1]:x}')
                stop = min((c for c, d in bus if d == detail), default=first)
                early = [c for c in fetched if c < stop - ORDER]
                if early:
                    self.fail(f'{name}: bus error at {stop}, but ABORT at '
                              f'{early[0]} came first')
        elif code == 5:
            if not aborts:
                self.fail(f'{name}: abort without an ABORT write in flight')
            else:
                # Interface, Job flow and Abort: DESC_HEAD advances at or
                # before the read valid, and an ABORT of a job not yet fetched
                # misses, so one before the read valid may have missed and a
                # later one stopped the job
                options = [c for c in aborts if c < fetch] + fetched[:1]
                outcomes = []
                for stop in options:
                    kept, self.problems = self.problems, []
                    missed = [c for c in options if c < stop]
                    if missed and not log['regs'][3] & 4:
                        self.fail(f'{name}: abort at {stop} after an ABORT at '
                                  f'{missed[0]} that missed, but no abort miss')
                    early = [c for c, d in bus if c < stop - ORDER]
                    if early:
                        self.fail(f'{name}: abort at {stop}, but an error response '
                                  f'at {early[0]} came first')
                    self.check_step(entry, detail, stop, name)
                    self.check_stopped(entry, stop, name, rec_b, previous_b)
                    outcomes.append(self.problems)
                    self.problems = kept
                    if not outcomes[-1]:
                        break
                self.problems += outcomes[-1]
                # checked with its option above
                stop = None
        elif code == 2:
            groups = [(c, v) for c, v in self.injects if v == detail and c < rec_aw_cycle]
            if not groups:
                self.fail(f'{name}: parity error of group {detail} with no '
                          'injection of that group')
            else:
                armed = groups[0][0]
                early = [c for c, _ in bus if c < armed - TIE] + \
                    [c for c in fetched if c < armed - TIE]
                if early:
                    self.fail(f'{name}: parity error armed at {armed}, but the '
                              f'job stopped at {early[0]}')
        elif code == 4:
            soonest = self.earliest_watchdog(fetch, rec_aw_cycle)
            if soonest is None:
                self.fail(f'{name}: watchdog with no limit it could reach')
            else:
                early = [c for c, _ in bus if c < soonest - TIE] + \
                    [c for c in fetched if c < soonest - TIE]
                if early:
                    self.fail(f'{name}: watchdog no sooner than {soonest}, but '
                              f'the job stopped at {early[0]}')
            if detail not in (1, 2, 3):
                self.fail(f'{name}: watchdog step {detail}')
        elif code != 3:
            self.fail(f'{name}: code {code}')

        if stop is not None:
            self.check_stopped(entry, stop, name, rec_b, previous_b)
        return max(previous_b, rec_b_cycle)

    def check_stopped(self, entry, stop, name, rec_b, previous_b):
        self.stops[entry['index']] = stop
        self.check_quiet(entry, stop, name)
        if rec_b and rec_b[0][0] > max(stop, previous_b) + RECORD_LIMIT:
            self.fail(f'{name}: record at {rec_b[0][0]}, stop at {stop}, '
                      f'record ahead at {previous_b}')

    def after_formed(self, entry, cycle):
        # an ABORT misses a job whose record is formed, which is after its
        # last data write response
        data = [b[0] for b in self.log['b']
                if inside(b[1], span(entry['out'])) or
                (entry['harq'] and inside(b[1], span(entry['harq'])))]
        reads = [r[0] for r in self.log['ar'] if inside(r[2], entry['src'])]
        last = max(data + reads, default=0)
        return cycle >= last - TIE

    def check_clean(self, entry, w0, w1, name):
        clean = entry['clean']
        if clean is None:
            self.fail(f'{name}: no error for a descriptor that admission rejects')
            return
        got = ((w0 >> 16) & 1, (w0 >> 17) & 1, (w0 >> 18) & 1, (w0 >> 19) & 3,
               (w0 >> 21) & 0x1F, w1 & 0xFF)
        want = (clean.crc_checked, clean.crc_ok, clean.tb_ok, clean.harq_written,
                clean.iters_used, 0)
        if got != want:
            self.fail(f'{name}: fields {got}, model {want}')
        memory = self.log['mem']
        out = memory.get(entry['out'][0])
        if out != entry['out_expected']:
            self.fail(f'{name}: output differs from the model '
                      f'{first_difference(out, entry["out_expected"])}')
        if entry['harq']:
            harq = memory.get(entry['harq'][0])
            if harq != entry['harq_new']:
                self.fail(f'{name}: HARQ buffer differs from the model '
                          f'{first_difference(harq, entry["harq_new"])}')

    def check_error_fields(self, entry, w0, name):
        if w0 & (0x7 << 16 | 0x1F << 21):
            self.fail(f'{name}: an error record with crc, tb or iteration fields set')
        written = (w0 >> 19) & 3
        if not entry['harq']:
            if written:
                self.fail(f'{name}: harq_written {written} without harq_en')
            return

        # Interface, HARQ: 0 leaves the buffer untouched, 1 once a HARQ burst
        # has been issued with any mix of old and new bytes, 2 all written
        region = span(entry['harq'])
        bursts = self.requests(entry, 'aw', [region])
        old, new = entry['harq_old'], entry['harq_new']
        got = self.log['mem'].get(entry['harq'][0])
        if written == 0:
            if bursts:
                self.fail(f'{name}: harq_written 0 after {len(bursts)} HARQ write bursts')
            if got != old:
                self.fail(f'{name}: harq_written 0, but the HARQ buffer changed '
                          f'{first_difference(got, old)}')
        elif written == 1:
            if not bursts:
                self.fail(f'{name}: harq_written 1 with no HARQ write burst')
            if new is not None and got is not None:
                mixed = [i for i in range(len(old)) if got[i] not in (old[i], new[i])]
                if mixed:
                    self.fail(f'{name}: HARQ byte {mixed[0]} is {got[mixed[0]]:02x}, '
                              f'neither old {old[mixed[0]]:02x} nor new {new[mixed[0]]:02x}')
        elif written == 2:
            errors = [b for b in self.log['b'] if inside(b[1], region) and b[2]]
            if errors:
                self.fail(f'{name}: harq_written 2 with an error response')
            if got != new:
                self.fail(f'{name}: harq_written 2, but the buffer differs from '
                          f'the model {first_difference(got, new)}')
        else:
            self.fail(f'{name}: harq_written 3')

    def check_step(self, entry, step, stop, name):
        # Interface, Abort: the step is the last one the job entered
        if step > 3:
            self.fail(f'{name}: abort step {step}')
        loads = [since for since, _, addr in self.log['ar']
                 if inside(addr, entry['src']) and since < stop - TIE]
        writes = [since for since, _, addr in self.log['aw']
                  if (inside(addr, span(entry['out'])) or
                      (entry['harq'] and inside(addr, span(entry['harq']))))
                  and since < stop - TIE]
        if loads and step == 0:
            self.fail(f'{name}: abort step 0 after its first load burst')
        if writes and step != 3:
            self.fail(f'{name}: abort step {step} after its first write burst')

    def check_quiet(self, entry, stop, name):
        regions = [entry['src'], span(entry['out'])]
        if entry['harq']:
            regions.append(span(entry['harq']))
        late = [item for item in self.requests(entry, 'ar', regions)
                if item[0] > stop + READ_GRACE]
        if late:
            self.fail(f'{name}: stopped at {stop}, read burst {late[0][2]:x} '
                      f'with valid {late[0][0] - stop} cycles after the stop')
        bursts = self.requests(entry, 'aw', regions)
        taken = [item for item in bursts if item[0] > stop]
        freed = [item[1] for item in self.log['aw'] if item[1] >= stop] + \
            [b[0] for b in self.log['b'] if b[0] >= stop]
        decoder = entry['opcode'] in (0, 1)
        for item in taken:
            unflushed = decoder and inside(item[2], span(entry['out']))
            if item[0] > stop + LATE_WRITE and \
                    not any(0 < item[0] - cycle <= QUEUED for cycle in
                            freed + [stop + LATE_WRITE] * unflushed):
                self.fail(f'{name}: stopped at {stop}, write burst {item[2]:x} '
                          f'with valid {item[0] - stop} cycles after the stop')
                break
        if len(taken) > LATE_WRITES:
            self.fail(f'{name}: stopped at {stop}, {len(taken)} write bursts after it')

    def check_misses(self, irq, records):
        # Interface, Abort: an ABORT of a job whose record is written, or of
        # an index not posted yet, sets the abort miss bit
        miss = bool(irq & 4)
        definite = []
        possible = []
        for cycle, index in self.aborts:
            posted = any(c < cycle - TIE and v > index for c, v in self.posts)
            written = None
            if index < len(records) and index < len(self.plan):
                rec_b = [b[0] for b in self.log['b'] if inside(b[1], self.plan[index]['cpl'])]
                written = rec_b[0] if rec_b else None
            if index >= len(self.plan) or not posted or \
                    (written is not None and written < cycle - TIE):
                definite.append((cycle, index))
            if index >= len(self.plan) or not posted or \
                    self.after_formed(self.plan[index], cycle) or \
                    index >= len(records) or (records[index][1] >> 12) & 0xF != 5:
                possible.append((cycle, index))
            elif not any(posted_at <= cycle + TIE for posted_at, _ in self.posts):
                possible.append((cycle, index))
        if definite and not miss:
            self.fail(f'ABORT of index {definite[0][1]} at {definite[0][0]} '
                      'names no job in flight, but no abort miss')
        if miss and not possible and not self.multiple_aborts():
            self.fail('abort miss with every ABORT stopping its job')

    def multiple_aborts(self):
        indices = [index for _, index in self.aborts]
        return len(indices) != len(set(indices))


def first_difference(got, want):
    if got is None or want is None:
        return '(region not dumped)'
    for i, (a, b) in enumerate(zip(got, want)):
        if a != b:
            return f'(byte {i}: {a:02x}, model {b:02x})'
    return f'(length {len(got)}, model {len(want)})'


def check_log(case, text):
    _, plan, errors = build(case)
    problems = []
    if 'Assertion failed' in text or '%Error' in text:
        problems.append('assertion: ' + next(
            line for line in text.splitlines()
            if 'Assertion failed' in line or '%Error' in line)[:200])
    for line in text.splitlines():
        if ' ERROR ' in line:
            problems.append('testbench: ' + line.strip()[:200])
            break
    problems += Checker(case, plan, errors, parse_log(text)).run()
    return problems


def checker_aborts(log):
    return [(c, v) for a, v, e, c in log['apb'] if a == ACTIONS['abort']]


def tamperings(case, text):
    # the same log with one rule broken at a time, for the checker's own test
    _, plan, errors = build(case)
    lines = text.splitlines()
    records = [i for i, line in enumerate(lines) if line.startswith('RACE cpl ')]
    clean = [i for i in records if (int(lines[i].split()[3], 16) >> 12) & 0xF == 0]
    failed = [i for i in records if (int(lines[i].split()[3], 16) >> 12) & 0xF not in (0, 3)]

    def edit(index, position, value):
        changed = list(lines)
        words = changed[index].split()
        words[position] = value
        changed[index] = ' '.join(words)
        return '\n'.join(changed) + '\n'

    if clean:
        words = lines[clean[0]].split()
        job = plan[int(words[2], 16)]
        dump = next(i for i, line in enumerate(lines)
                    if line.startswith(f'RACE mem {job["out"][0]:x} '))
        data = bytearray.fromhex(lines[dump].split()[3])
        data[0] ^= 1
        yield 'output byte of an exact job', edit(dump, 3, data.hex())
        yield 'iterations of an exact job', edit(clean[0], 3, f'{int(words[3], 16) ^ 1 << 21:x}')
        yield 'error code on an exact job', edit(clean[0], 3, f'{int(words[3], 16) | 5 << 12:x}')
    if failed:
        words = lines[failed[0]].split()
        yield 'no error on a stopped job', edit(failed[0], 3, f'{int(words[3], 16) & ~0xF000:x}')
        yield 'detail of a stopped job', edit(failed[0], 4, f'{int(words[4], 16) ^ 0x40:x}')
    log = parse_log(text)
    checker = Checker(case, plan, errors, log)
    for i in failed:
        words = lines[i].split()
        w0 = int(words[3], 16)
        job = plan[int(words[2], 16)]
        responses = checker.responses(job)
        aborts = [c for c, v in checker_aborts(log) if v == job['index']]
        # causes at one edge are taken in either order, so only a clear lead
        # makes the swapped record wrong
        if (w0 >> 12) & 0xF == 5 and responses and aborts and \
                aborts[0] < responses[0][0] - ORDER:
            bus = f'{w0 & ~0xF000 | 1 << 12:x}'
            yield 'the bus error of a job aborted first', edit(
                i, 3, bus).replace(' '.join(words[:3] + [bus, words[4]]),
                                   ' '.join(words[:3] + [bus, f'{responses[0][1]:x}']))
        if (w0 >> 12) & 0xF == 1 and aborts and responses and \
                responses[0][0] < aborts[0] - ORDER:
            abort = f'{w0 & ~0xF000 | 5 << 12:x}'
            yield 'the abort of a job with an earlier bus error', edit(
                i, 3, abort).replace(' '.join(words[:3] + [abort, words[4]]),
                                     ' '.join(words[:3] + [abort, '1']))
    regs = [i for i, line in enumerate(lines) if line.startswith('RACE regs ')]
    if regs and int(lines[regs[0]].split()[5], 16) & 4:
        yield 'the abort miss bit', edit(regs[0], 5, f'{int(lines[regs[0]].split()[5], 16) & ~4:x}')
    if records:
        yield 'a record lost', '\n'.join(line for i, line in enumerate(lines)
                                          if i != records[-1]) + '\n'
        yield 'a record out of order', edit(records[0], 2, 'f')
    for i in [i for i in failed if (int(lines[i].split()[3], 16) >> 12) & 0xF in (1, 5)]:
        job = plan[int(lines[i].split()[2], 16)]
        record = [line.split() for line in lines if line.startswith('RACE aw ')
                  and int(line.split()[4], 16) == job['cpl'][0]]
        if record:
            cycle = int(record[0][2]) - 1
            late = f'RACE ar {cycle} {cycle} {job["src"][0]:x}'
            yield 'a read burst after the stop', '\n'.join(lines + [late]) + '\n'
            break
    checker.run()
    if checker.stops:
        # the first cycle past every allowance for a late write valid
        index, stop = min(checker.stops.items())
        freed = [aw[1] for aw in log['aw'] if aw[1] >= stop] + \
            [b[0] for b in log['b'] if b[0] >= stop]
        cycle = stop + LATE_WRITE + QUEUED + 1
        while any(0 < cycle - other <= QUEUED for other in freed):
            cycle += 1
        late = f'RACE aw {cycle} {cycle} {plan[index]["out"][0]:x}'
        yield 'a write burst after the stop', '\n'.join(lines + [late]) + '\n'


# drawing

def draw_job(rng):
    kind = rng.choice(['TC_DEC', 'TC_DEC', 'HARQ', 'CC_DEC', 'TC_ENC', 'CC_ENC'])
    if kind in ('TC_DEC', 'HARQ'):
        k = rng.randint(40, 1500 if rng.random() < 0.1 else 400)
        ncb = turbo_sizes(k)[3]
        job = {'op': 'TC_DEC', 'k': k, 'e': rng.randint(ncb // 2, ncb + ncb // 2),
               'rv_start': rng.randrange(ncb), 'max_iter': rng.randint(1, 3),
               'crc_len': rng.randint(0, 2), 'ebn0_db': round(rng.uniform(0.5, 3.0), 1)}
        job['stop_on_crc'] = int(job['crc_len'] > 0 and rng.random() < 0.5)
        if kind == 'HARQ':
            job['harq_en'] = 1
            job['harq_first'] = int(rng.random() < 0.4)
    elif kind == 'CC_DEC':
        k = rng.randint(40, 200)
        rate = rng.randint(0, 1)
        ncb = conv_ncb(k, rate)
        job = {'op': 'CC_DEC', 'k': k, 'cc_rate': rate, 'e': rng.randint(ncb // 2, 2 * ncb),
               'rv_start': rng.randrange(ncb), 'max_iter': rng.randint(1, 4),
               'ebn0_db': round(rng.uniform(1.0, 4.0), 1)}
    elif kind == 'TC_ENC':
        k = rng.randint(40, 600)
        ncb = turbo_sizes(k)[3]
        job = {'op': 'TC_ENC', 'k': k, 'e': rng.randint(ncb // 2, 2 * ncb),
               'rv_start': rng.randrange(ncb)}
    else:
        k = rng.randint(40, 400)
        rate = rng.randint(0, 1)
        ncb = conv_ncb(k, rate)
        job = {'op': 'CC_ENC', 'k': k, 'cc_rate': rate, 'e': rng.randint(ncb // 2, 2 * ncb),
               'rv_start': rng.randrange(ncb)}
    if rng.random() < 0.05:
        job['raw'] = {'word0_or': '0x7'}
    return job


def draw_base(seed):
    rng = random.Random(seed)
    count = rng.randint(2, 8)
    ring_log2 = 3 if rng.random() < 0.3 else 4
    jobs = [draw_job(rng) for _ in range(count)]
    slow = rng.random() < 0.2
    axi = {'rd_latency': rng.randint(1, 120 if slow else 40),
           'wr_latency': rng.randint(1, 200 if slow else 40),
           'ar_stall': rng.choice([0, 0, 10, 30]), 'aw_stall': rng.choice([0, 0, 10, 30]),
           'w_stall': rng.choice([0, 0, 10, 30]), 'r_gap': rng.choice([0, 0, 10, 20]),
           'b_gap': rng.choice([0, 0, 10, 20])}
    errors = []
    for _ in range(rng.choice([0, 1, 1, 2])):
        index = rng.randrange(count)
        job = jobs[index]
        if 'raw' in job:
            continue
        clients = ['load', 'output', 'output', 'desc']
        if job.get('harq_en'):
            clients = ['load', 'harq_write', 'harq_write', 'desc'] + \
                ([] if job['harq_first'] else ['harq_read'])
        client = rng.choice(clients)
        errors.append({'job': index, 'client': client, 'resp': rng.choice([2, 3]),
                       'offset': rng.choice([0, 0, 128, 256]), 'bytes': rng.choice([8, 64, 128, 100000])})
    if rng.random() < 0.08:
        errors.append({'job': rng.randrange(count), 'client': 'cpl', 'resp': 2})
    # a job gets at most one error range per buffer
    seen = set()
    errors = [e for e in errors if (e['job'], e['client']) not in seen
              and not seen.add((e['job'], e['client']))]
    # the doorbell in one to three writes
    cuts = sorted(rng.sample(range(1, count), min(count - 1, rng.randint(0, 2))))
    times = [0] + sorted(rng.randint(1, 1500) for _ in cuts)
    events = [[time, 'post', tail] for time, tail in zip(times, cuts + [count])]
    return {'race': 1, 'seed': seed, 'ring_log2': ring_log2, 'wdog': 0, 'axi': axi,
            'jobs': jobs, 'errors': errors, 'events': events}


def anchors(case, text):
    # moments of the first run that a stop can race: error responses, write
    # bursts, loads, the last data response and every record write
    log = parse_log(text)
    plan = build(case)[1]
    found = []
    for entry in plan:
        index = entry['index']
        regions = {'load': entry['src'], 'out': span(entry['out']),
                   'harq': span(entry['harq']) if entry['harq'] else None,
                   'cpl': entry['cpl'], 'desc': entry['desc']}
        for since, taken, addr in log['ar']:
            for label in ('load', 'desc', 'harq'):
                if regions[label] and inside(addr, regions[label]):
                    found.append((since, index, 'ar_' + label))
        for since, taken, addr in log['aw']:
            for label in ('out', 'harq', 'cpl'):
                if regions[label] and inside(addr, regions[label]):
                    found.append((since, index, 'aw_' + label))
        for cycle, addr, resp in log['b'] + log['r']:
            for label in ('out', 'harq', 'load', 'desc'):
                if regions[label] and inside(addr, regions[label]):
                    found.append((cycle, index, 'resp_err' if resp else 'resp_' + label))
    return found, log


def draw_races(case, text, seed):
    rng = random.Random(seed * 7919 + 1)
    found, log = anchors(case, text)
    if not found:
        return None
    errors = [item for item in found if item[2] == 'resp_err']
    writes = [item for item in found if item[2] in ('aw_out', 'aw_harq')]
    records = [item for item in found if item[2] == 'aw_cpl']
    events = list(case['events'])
    count = len(case['jobs'])
    fetches = [item for item in found if item[2] == 'ar_desc']
    posts = [event for event in events if event[1] == 'post']
    if len(posts) > 1 and fetches and rng.random() < 0.5:
        # a later doorbell on the cycle of a descriptor fetch
        posts[-1][0] = max(posts[-2][0] + 1, rng.choice(fetches)[0] + rng.randint(-3, 1))
    for _ in range(rng.randint(1, 4)):
        choice = rng.random()
        pool = errors if errors and rng.random() < 0.5 else \
            (writes if writes and rng.random() < 0.6 else found)
        cycle, index, label = rng.choice(pool)
        if choice < 0.45:
            # abort of the job itself or of another, a few cycles around the moment
            target = index if rng.random() < 0.75 else rng.randrange(count + 1)
            if records and rng.random() < 0.2:
                cycle, target, _ = rng.choice(records)
            events.append([max(1, cycle + rng.randint(-8, 6)), 'abort', target])
        elif choice < 0.7:
            group = rng.choice([9, 9, 9, 8, 8, 1, 2, 3, 4, 5, 6, 7, 10])
            events.append([max(1, cycle - rng.randint(0, 40)), 'inject', group])
            if rng.random() < 0.4:
                events.append([max(1, cycle + rng.randint(-4, 4)), 'abort', index])
        else:
            limit = rng.choice([rng.randint(20, 300), rng.randint(300, 3000)])
            at = max(1, cycle - rng.randint(0, 20))
            events.append([at, 'wdog', limit])
            events.append([at + rng.randint(30, 2000), 'wdog', 0])
    return {**case, 'events': sorted(events, key=lambda e: e[0])}


# running

def simulate(binary, case, name, folder, seed=1):
    scn = folder / f'{name}.scn'
    (folder / f'{name}.json').write_text(json.dumps(case, indent=1))
    text, _, _ = build(case)
    scn.write_text(text)
    log = folder / f'{name}.log'
    with open(log, 'w') as handle:
        try:
            subprocess.run([str(binary), '+verilator+rand+reset+2',
                            f'+verilator+seed+{seed}', '+test=scenario',
                            f'+scn={scn}', '+max_cycles=3000000'],
                           cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                           timeout=600)
        except subprocess.TimeoutExpired:
            pass
    return log.read_text(errors='replace')


def one_seed(binary, seed, folder):
    base = draw_base(seed)
    try:
        build(base)
    except ValueError as problem:
        return seed, 'SKIP', [str(problem)], None
    text = simulate(binary, base, f'probe_{seed}', folder)
    problems = check_log(base, text)
    if problems:
        return seed, 'FAIL', problems, base
    raced = draw_races(base, text, seed)
    if raced is None:
        return seed, 'PASS', [], base
    text = simulate(binary, raced, f'race_{seed}', folder)
    problems = check_log(raced, text)
    codes = [(record[1] >> 12) & 0xF for record in parse_log(text)['cpl']]
    return seed, 'FAIL' if problems else 'PASS', problems + [codes], raced


def main():
    parser = argparse.ArgumentParser(
        description='Random stops, errors and races against the specification.')
    sub = parser.add_subparsers(dest='command', required=True)
    run = sub.add_parser('run', help='draw and run seeds')
    run.add_argument('--first', type=int, default=1)
    run.add_argument('--seeds', type=int,
                     help='seeds to draw (default 100, or no bound with --minutes)')
    run.add_argument('--minutes', type=float, default=0)
    run.add_argument('-j', '--jobs', type=int, default=2)
    run.add_argument('--out', type=Path, default=ROOT / 'build' / 'race')
    one = sub.add_parser('case', help='run one case file and check it')
    one.add_argument('case', type=Path)
    one.add_argument('--out', type=Path, default=ROOT / 'build' / 'race')
    gen = sub.add_parser('gen', help='write the scenario of a case file')
    gen.add_argument('case', type=Path)
    gen.add_argument('-o', '--output', type=Path, required=True)
    own = sub.add_parser('selftest', help='break each rule in a log that passes')
    own.add_argument('case', type=Path)
    own.add_argument('log', type=Path)
    chk = sub.add_parser('check', help='check a simulation log of a case file')
    chk.add_argument('case', type=Path)
    chk.add_argument('log', type=Path)
    args = parser.parse_args()

    if args.command == 'gen':
        args.output.parent.mkdir(parents=True, exist_ok=True)
        args.output.write_text(build(json.loads(args.case.read_text()))[0])
        return 0
    if args.command == 'selftest':
        case = json.loads(args.case.read_text())
        text = args.log.read_text(errors='replace')
        missed = 0
        if check_log(case, text):
            print('the log itself fails')
            return 1
        for label, broken in tamperings(case, text):
            problems = check_log(case, broken)
            print(f'{"caught" if problems else "MISSED"} {label}: '
                  f'{problems[0] if problems else ""}')
            missed += not problems
        return 1 if missed else 0
    if args.command == 'check':
        problems = check_log(json.loads(args.case.read_text()),
                             args.log.read_text(errors='replace'))
        for problem in problems:
            print(problem)
        print('RACE CHECK ' + ('FAIL' if problems else 'PASS'))
        return 1 if problems else 0

    import run_tests
    run_tests.BUILD = ROOT / 'build' / 'tb'
    run_tests.VERILATOR[run_tests.VERILATOR.index('--build-jobs') + 1] = '2'
    binary, _ = run_tests.build(selftest_needed=False)
    if binary is None:
        print('testbench did not build')
        return 1
    args.out = args.out.resolve()
    args.out.mkdir(parents=True, exist_ok=True)
    if args.command == 'case':
        case = json.loads(args.case.read_text())
        problems = check_log(case, simulate(binary, case, args.case.stem, args.out))
        for problem in problems:
            print(problem)
        print('RACE CHECK ' + ('FAIL' if problems else 'PASS'))
        return 1 if problems else 0

    deadline = time.monotonic() + args.minutes * 60 if args.minutes else None
    if args.seeds is None:
        args.seeds = float('inf') if deadline else 100
    failed = 0
    tally = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        pending = {}
        seed = args.first
        while True:
            while len(pending) < args.jobs and seed < args.first + args.seeds and \
                    (deadline is None or time.monotonic() < deadline):
                pending[pool.submit(one_seed, binary, seed, args.out)] = seed
                seed += 1
            if not pending:
                break
            done, _ = concurrent.futures.wait(pending, return_when='FIRST_COMPLETED')
            for future in done:
                del pending[future]
                number, verdict, problems, case = future.result()
                if problems and isinstance(problems[-1], list):
                    for code in problems.pop():
                        tally[code] = tally.get(code, 0) + 1
                print(f'{verdict} seed {number}' +
                      (': ' + problems[0] if problems else ''), flush=True)
                for problem in problems[1:4]:
                    print('       ' + problem, flush=True)
                if verdict == 'FAIL':
                    failed += 1
                    (args.out / f'fail_{number}.json').write_text(json.dumps(case, indent=1))
    print(f'{seed - args.first} seeds, {failed} failed, records by code '
          f'{dict(sorted(tally.items()))}')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
