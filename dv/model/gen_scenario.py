#!/usr/bin/env python3
import argparse
import json
import os
import re
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from wfec_model import descriptor as dsc
from wfec_model.channel import LLR_SCALE
from wfec_model.job import (CLIENT_CPL, CLIENT_DESC, CLIENT_HARQ_RD,
                            CLIENT_LOAD, CLIENT_OUT, GRP_DMA_WR, JobResult,
                            Memory, bus_error, completion_words,
                            completion_write_halt, harq_write_error,
                            ring_slot, run_job, write_parity_error)
from wfec_model.params import conv_ncb, pick_arp, turbo_sizes
from wfec_model.ratematch import llr_to_bytes, pack_bits, unpack_bits
from wfec_model.stimulus import (conv_codeword, info_bits,
                                 llr_pattern, turbo_codeword)

INPUT_BASE = 0x2000_0000
OUTPUT_BASE = 0x3000_0000
RECORD_BYTES = 256
CRC_POLYS = {1: 0x1021, 2: 0x864CFB}
CONV_POLYS = {0: (0o561, 0o753, 0), 1: (0o557, 0o663, 0o711)}
ENCODER_OF = {'TC_DEC': 'TC_ENC', 'CC_DEC': 'CC_ENC'}
SATURATED = 31
# an error range holds for the whole case, for its job alone, or from its job on
SCOPES = ('case', 'job', 'onward')
CLIENTS = {'desc': CLIENT_DESC, 'load': CLIENT_LOAD, 'cpl': CLIENT_CPL,
           'output': CLIENT_OUT}


def number(value):
    return int(value, 0) if isinstance(value, str) else int(value)


def round8(n):
    return -(-n // 8) * 8


def pattern_bytes(count):
    data = (0x5A + 37 * np.arange(count)) & 0xFF
    return np.where(data == 0, 0xFF, data).astype(np.uint8).tobytes()


class Allocator:
    def __init__(self, base):
        self.next = base

    def take(self, count):
        addr = self.next
        self.next += round8(max(count, 1)) + 64
        return addr


class Job:
    def __init__(self, index, spec):
        self.index = index
        self.spec = spec
        self.words = None
        self.result = None
        self.expected = []
        self.harq = None
        self.harq_preload = b''
        self.arp = None
        self.bits = None
        self.error = spec.get('bus_error')
        self.inject = spec.get('inject')
        self.scope = 'case'
        self.error_range = None
        self.later = []
        self.fields = None
        self.info_crc = None
        self.llr_from = None
        self.convert = None


def apply_raw(words, raw):
    words = list(words)
    edits = []
    for key, value in raw.items():
        match = re.fullmatch(r'word([0-7])(_and|_or)?', key)
        if not match:
            raise ValueError(f'unknown raw override {key!r}')
        order = {None: 0, '_and': 1, '_or': 2}[match.group(2)]
        edits.append((order, int(match.group(1)), match.group(2),
                      number(value)))
    for _, w, kind, value in sorted(edits):
        if kind is None:
            words[w] = value
        elif kind == '_and':
            words[w] &= value
        else:
            words[w] |= value
        words[w] &= 0xFFFFFFFF
    return words


def bits_to_llr(data, count):
    bits = unpack_bits(data, count)
    return llr_to_bytes(np.where(bits == 0, SATURATED, -SATURATED))


def link_round_trips(jobs):
    for job in jobs:
        spec = job.spec
        if spec.get('llr_from') is None:
            continue
        index = number(spec['llr_from'])
        if not 0 <= index < job.index:
            raise ValueError(f'job {job.index}: llr_from must name an '
                             'earlier job')
        encoder = jobs[index]
        if ENCODER_OF.get(spec['op']) != encoder.spec['op']:
            raise ValueError(f'job {job.index}: llr_from needs a '
                             f'{ENCODER_OF.get(spec["op"], "matching")} job')
        for key in ('harq_from', 'bus_error', 'raw', 'llr'):
            if key in spec:
                raise ValueError(f'job {job.index}: llr_from does not '
                                 f'combine with {key}')
        if encoder.info_crc is not None:
            raise ValueError(f'job {index}: encoder output is already '
                             'decoded by another job')
        crc_len = number(spec.get('crc_len', 0))
        crc_poly = number(spec.get('crc_poly', CRC_POLYS.get(crc_len, 0)))
        encoder.info_crc = (crc_len, crc_poly)

        # the decoder inherits the block parameters it leaves out
        shared = ('k', 'e', 'rv_start', 'cc_rate', 'g')
        job.spec = {**{key: encoder.spec[key] for key in shared
                       if key in encoder.spec}, **spec}
        job.llr_from = encoder


def check_round_trip(job, encoder):
    mismatched = [name for name in ('k', 'e', 'rv_start', 'p0', 'q',
                                    'cc_rate', 'g')
                  if name in job.fields
                  and job.fields[name] != encoder.fields.get(name)]
    if mismatched:
        raise ValueError(f'job {job.index}: {", ".join(mismatched)} differ '
                         f'from encoder job {encoder.index}')


def build_job(job, rng, memory, inputs, outputs, jobs):
    spec = job.spec
    shared = spec.get('harq_from')
    earlier = None
    if shared is not None:
        if not 0 <= number(shared) < job.index:
            raise ValueError(f'job {job.index}: harq_from must name an '
                             'earlier job')
        earlier = jobs[number(shared)]
    elif job.llr_from is not None:
        earlier = job.llr_from
    op = dsc.OPCODES[spec['op']]
    turbo = op in (dsc.TC_DEC, dsc.TC_ENC)
    k = number(spec['k'])
    cc_rate = number(spec.get('cc_rate', 1))
    if turbo:
        kn, _, _, ncb = turbo_sizes(k)
    else:
        ncb = conv_ncb(k, cc_rate)
    e = number(spec.get('e', ncb))
    rv_start = number(spec.get('rv_start', 0))
    fields = dict(opcode=op, k=k, e=e, rv_start=rv_start)

    if turbo:
        p0, q = spec.get('p0'), spec.get('q')
        if earlier is not None:
            p0, q = earlier.arp
        elif p0 is None or q is None:
            picked_p0, picked_q = pick_arp(kn, rng)
            p0 = picked_p0 if p0 is None else p0
            q = picked_q if q is None else q
        fields.update(p0=number(p0), q=[number(v) for v in q])
        job.arp = (fields['p0'], fields['q'])
    else:
        g = spec.get('g', CONV_POLYS[cc_rate])
        fields.update(cc_rate=cc_rate, g=[number(v) for v in g])

    crc_len = number(spec.get('crc_len', 0))
    crc_poly = number(spec.get('crc_poly', CRC_POLYS.get(crc_len, 0)))
    if op == dsc.TC_DEC:
        fields.update(max_iter=number(spec.get('max_iter', 8)),
                      stop_on_crc=number(spec.get('stop_on_crc', 0)),
                      crc_len=crc_len, crc_poly=crc_poly)
        harq_en = number(spec.get('harq_en', 0))
        fields.update(harq_en=harq_en,
                      harq_first=number(spec.get('harq_first', 0)))
    elif op == dsc.CC_DEC:
        fields.update(max_iter=number(spec.get('max_iter', 2)))
        harq_en = 0
    else:
        harq_en = 0

    # input data, meaningful only for a job that a full build would accept
    decoder = op in (dsc.TC_DEC, dsc.CC_DEC)
    source_bytes = e if decoder else -(-k // 8)
    out_bytes = -(-k // 8) if decoder else -(-e // 8)
    fields.update(source=0, output=0)
    if harq_en:
        fields.update(harq=0)
    usable = dsc.admission(dsc.pack(**fields)) == 0
    job.fields = fields
    if job.llr_from is not None:
        check_round_trip(job, job.llr_from)
        if not usable:
            raise ValueError(f'job {job.index}: a round-trip decode must '
                             'be accepted')

    # the testbench overwrites this with the encoder's output as LLRs
    if job.llr_from is not None:
        job.bits = job.llr_from.bits
        data = pattern_bytes(e)
    elif usable and decoder:
        if earlier is not None:
            bits = earlier.bits
        else:
            bits = info_bits(k, crc_len if turbo else 0, crc_poly, rng)
        job.bits = bits
        if turbo:
            cw = turbo_codeword(bits, k, fields['p0'], fields['q'],
                                rv_start, e)
        else:
            cw = conv_codeword(bits, fields['g'][:2 + cc_rate], rv_start, e)
        data = llr_pattern(spec.get('llr', 'awgn'), cw, k,
                           float(spec.get('ebn0_db', 2.0)), rng)
    elif usable and job.info_crc is not None and job.info_crc[0]:
        job.bits = info_bits(k, job.info_crc[0], job.info_crc[1], rng)
        data = pack_bits(job.bits)
    elif usable:
        data = rng.integers(0, 256, source_bytes, dtype=np.uint8).tobytes()
        job.bits = unpack_bits(data, k)
    else:
        data = rng.integers(0, 256, max(source_bytes, 1),
                            dtype=np.uint8).tobytes()
    source = inputs.take(len(data))
    memory.write(source, data)
    job.source = (source, data)

    # output_at places the buffer at that offset in a 128-byte line
    if spec.get('output_at') is not None:
        outputs.next += (number(spec['output_at']) - outputs.next) % 128
    output = outputs.take(round8(out_bytes) + 8)
    memory.write(output, pattern_bytes(round8(out_bytes) + 8))
    job.output = (output, round8(out_bytes) + 8)
    fields.update(source=source, output=output)

    if harq_en:
        if earlier is not None:
            harq = earlier.harq[0]
        else:
            harq = outputs.take(ncb)
            if fields['harq_first']:
                job.harq_preload = pattern_bytes(ncb)
            else:
                job.harq_preload = rng.integers(0, 256, ncb,
                                                dtype=np.uint8).tobytes()
            memory.write(harq, job.harq_preload)
        job.harq = (harq, ncb)
        fields.update(harq=harq)

    job.words = apply_raw(dsc.pack(**fields), spec.get('raw', {}))


def hex_records(kind, addr, data):
    lines = []
    for offset in range(0, len(data), RECORD_BYTES):
        chunk = data[offset:offset + RECORD_BYTES]
        lines.append(f'{kind} {addr + offset:x} {chunk.hex()}')
    return lines


def descriptor_bytes(words):
    return b''.join(w.to_bytes(4, 'little') for w in words)


def draw_jobs(spec, seed, index=0):
    # K, E, rv_start and the decoder settings come from the case's seed
    rng = np.random.default_rng([seed, 0x5EED, index])
    op = spec.get('op', 'TC_DEC')
    turbo = op in ('TC_DEC', 'TC_ENC')
    low, high = spec.get('k', [40, 6144 if turbo else 512])
    jobs = []
    for _ in range(number(spec['count'])):
        k = int(rng.integers(number(low), number(high) + 1))
        job = {'op': op, 'k': k}
        if turbo:
            ncb = turbo_sizes(k)[3]
        else:
            job['cc_rate'] = int(rng.integers(0, 2))
            ncb = conv_ncb(k, job['cc_rate'])
        job['e'] = int(rng.integers(max(1, ncb // 2), 3 * ncb + 1))
        job['rv_start'] = int(rng.integers(0, ncb))
        if op == 'TC_DEC':
            job['max_iter'] = int(rng.integers(1, 7))
            job['crc_len'] = int(rng.integers(0, 3))
            job['stop_on_crc'] = int(job['crc_len'] > 0 and rng.integers(0, 2))
        elif op == 'CC_DEC':
            job['max_iter'] = int(rng.integers(1, 5))
        if op in ('TC_DEC', 'CC_DEC'):
            job['ebn0_db'] = round(float(rng.uniform(0.0, 3.0)), 1)
        jobs.append(job)
    return jobs


def generate(case, name='case'):
    seed = number(case.get('seed', 1))
    if 'draw' in case:
        case = {**case, 'jobs': list(case.get('jobs', [])) + [
            job for index, spec in enumerate(case['draw'])
            for job in draw_jobs(spec, seed, index)]}
    ring_log2 = number(case.get('ring_log2', 8))
    ring = 1 << ring_log2
    desc_base = number(case.get('desc_base', '0x10000000'))
    cpl_base = number(case.get('cpl_base', '0x10100000'))
    axi = {'rd_latency': 20, 'wr_latency': 4, 'ar_stall': 0, 'aw_stall': 0,
           'w_stall': 0, 'r_gap': 0, 'b_gap': 0, **case.get('axi', {})}
    jobs = [Job(i, spec) for i, spec in enumerate(case['jobs'])]
    if not jobs:
        raise ValueError('case has no jobs')
    for index, job in enumerate(jobs):
        job.later = jobs[index + 1:]

    link_round_trips(jobs)
    memory = Memory()
    inputs, outputs = Allocator(INPUT_BASE), Allocator(OUTPUT_BASE)
    for job in jobs:
        if job.spec.get('abort_after') is not None:
            raise ValueError(f'job {job.index}: abort_after has no '
                             'predictable completion and is not supported')
        rng = np.random.default_rng([seed, job.index])
        build_job(job, rng, memory, inputs, outputs, jobs)

    check_injections(jobs)

    # bus error ranges
    errors = []
    halt_at = None
    for job in jobs:
        if job.error is None:
            continue
        client = job.error['client']
        resp = number(job.error.get('resp', 2))
        job.scope = job.error.get('scope', 'case')
        if job.scope not in SCOPES:
            raise ValueError(f'job {job.index}: bus_error scope '
                             f'{job.scope!r} is not one of {", ".join(SCOPES)}')
        # jobs that run while the range is armed, besides this one
        exposed = {'case': [j for j in jobs if j is not job], 'job': [],
                   'onward': job.later}[job.scope]
        slot = job.index % ring
        if client == 'load':
            job.error_range = ('read', *partial_range(job, job.source[0],
                                                      len(job.source[1])),
                               resp)
        elif client == 'output':
            if job.harq:
                raise ValueError(f'job {job.index}: an output error on a job '
                                 'with harq_en leaves harq_written to the '
                                 'order of its write bursts')
            job.error_range = ('write', *partial_range(job, *job.output), resp)
        elif client == 'harq_write':
            if not job.harq:
                raise ValueError(f'job {job.index}: a HARQ write error needs '
                                 'harq_en')
            if any(other.harq and other.harq[0] == job.harq[0]
                   for other in exposed):
                raise ValueError(f'job {job.index}: another job uses the same '
                                 'HARQ buffer, so the error range would hit it')
            job.error_range = ('write', *partial_range(job, *job.harq), resp)
        elif client == 'harq_read':
            if not job.harq or job.fields['harq_first']:
                raise ValueError(f'job {job.index}: a HARQ read error needs '
                                 'harq_en without harq_first')
            if any(other.harq and other.harq[0] == job.harq[0]
                   and not other.fields['harq_first'] for other in exposed):
                raise ValueError(f'job {job.index}: another job reads the same '
                                 'HARQ buffer, so the error range would hit it')
            lo, size = job.harq
            job.error_range = ('read', lo, lo + round8(size), resp)
        elif client == 'desc':
            if any(j.index % ring == slot for j in exposed):
                raise ValueError(f'job {job.index}: descriptor slot {slot} '
                                 'is reused, so its error range would hit '
                                 'another job')
            lo = desc_base + 32 * slot
            job.error_range = ('read', lo, lo + 32, resp)
        elif client == 'cpl':
            if job.index != len(jobs) - 1 or job.scope == 'job':
                raise ValueError('a completion bus error halts the engine, '
                                 'so it must be on the last job and hold for '
                                 'the case or onward')
            if job.index >= ring and job.scope == 'case':
                raise ValueError(f'job {job.index}: completion slot {slot} '
                                 'is reused, so its error range would halt '
                                 'an earlier job')
            lo = cpl_base + 16 * (job.index % ring)
            job.error_range = ('write', lo, lo + 16, resp)
            halt_at = job.index
        else:
            raise ValueError(f'job {job.index}: bus_error client {client!r} '
                             'is not supported')
        if job.scope == 'case':
            errors.append(job.error_range)
        job.error = (client, resp)

    # expected results in ring order
    unsettled = []
    for job in jobs:
        check = dsc.admission(job.words)
        client = job.error[0] if job.error else None
        if client == 'desc':
            job.result = bus_error(CLIENT_DESC, job.error[1])
        elif check:
            job.result = JobResult(err_code=3, err_detail=check)
        elif client == 'load':
            job.result = bus_error(CLIENT_LOAD, job.error[1])
        elif client == 'harq_read':
            job.result = bus_error(CLIENT_HARQ_RD, job.error[1])
        else:
            if job.llr_from is not None:
                convert_llrs(job, memory)
            job.result = run_settled(job, memory, unsettled)
            if job.llr_from is not None:
                check_decoded(job)
            if job.inject is not None:
                job.result = write_parity_error(job.result)
            if client == 'output':
                job.result = bus_error(CLIENT_OUT, job.error[1])
            elif client == 'harq_write':
                job.result = harq_write_error(job.result, job.error[1])
                if any(overlaps(region, *job.harq) for region in unsettled):
                    raise ValueError(f'job {job.index}: a second failed '
                                     'write-back of an unsettled HARQ buffer '
                                     'is not modelled')
                unsettled.append(failed_write_back(job))
            else:
                for addr, data in job.result.writes:
                    memory.write(addr, data)
                settle(unsettled, job.result.writes)
        if job.result.err_code in (0, 3) or job.inject is not None:
            regions = [job.output] + ([job.harq] if job.harq else [])
            job.expected = [(addr, memory.read(addr, size))
                            for addr, size in regions]
            if any(overlaps(region, addr, size) for region in unsettled
                   for addr, size in regions):
                raise ValueError(f'job {job.index}: its buffers hold bytes '
                                 'that a failed HARQ write-back may have '
                                 'written')
        elif client == 'harq_write':
            # the slave discards the data of a burst that it answers with an
            # error, so the bytes of the error range keep their old values
            _, lo, hi, _ = job.error_range
            job.expected = [(lo, memory.read(lo, hi - lo))]

    lines = [f'# {name}: {len(jobs)} jobs, seed {seed}, '
             f'llr = round(clip({LLR_SCALE:g} * 2y/sigma^2, -31, 31))']
    lines.append(f'cfg {ring_log2:x} {desc_base:x} {cpl_base:x} '
                 f'{number(case.get("wdog", 0)):x} '
                 f'{number(case.get("irq_enable", 1)):x}')
    lines.append('axi ' + ' '.join(f'{number(axi[key]):x}' for key in (
        'rd_latency', 'wr_latency', 'ar_stall', 'aw_stall', 'w_stall',
        'r_gap', 'b_gap')) + f' {seed:x}')
    for kind, lo, hi, resp in errors:
        lines.append(f'err {kind} {lo:x} {hi:x} {resp:x}')
    for job in jobs:
        lines += hex_records('mem', *job.source)
        lines += hex_records('mem', job.output[0],
                             pattern_bytes(job.output[1]))
        if job.harq_preload:
            lines += hex_records('mem', job.harq[0], job.harq_preload)

    # posts, waits and checks, reusing ring slots only after completion
    last = len(jobs) if halt_at is None else halt_at
    batch = number(case.get('batch', 0))
    chunk = min(batch, ring) if batch > 0 else ring
    groups = []
    for job in jobs:
        if not groups or len(groups[-1]) == chunk or job.convert or \
                fenced(job, jobs):
            groups.append([])
        groups[-1].append(job)
    waited = 0
    for group in groups:
        start = group[0].index
        need = min(start + len(group) - ring, last)
        if group[0].convert:
            need = max(need, min(group[0].llr_from.index + 1, last))
        if fenced(group[0], jobs):
            need = max(need, min(start, last))
        if need > waited:
            lines.append(f'wait {need:x}')
            lines += check_records(jobs[waited:need], ring_log2, start)
            waited = need

        # a scoped range is armed while its job runs alone, and an OKAY range
        # over it ends it before the next job is posted
        if start > 0 and jobs[start - 1].scope == 'job':
            kind, lo, hi, _ = jobs[start - 1].error_range
            lines.append(f'err {kind} {lo:x} {hi:x} 0')
        if group[0].scope != 'case':
            lines.append('err {} {:x} {:x} {:x}'.format(*group[0].error_range))
        if group[0].convert:
            lines.append('bits2llr {:x} {:x} {:x}'.format(*group[0].convert))
        if group[0].inject is not None:
            lines.append(f'inject {group[0].inject:x}')
        for job in group:
            slot = job.index % ring
            lines += hex_records('mem', desc_base + 32 * slot,
                                 descriptor_bytes(job.words))
        tail = (start + len(group)) % (2 * ring)
        lines.append(f'post {tail:x}')
    lines += miss_records(case, jobs, ring)
    lines.append(f'wait {last:x}')
    lines += check_records(jobs[waited:last], ring_log2, len(jobs))

    # The record goes out only after every data write of its job has been
    # answered, so the halted job's output is complete once the halt is seen.
    if halt_at is not None:
        info, addr = completion_write_halt(halt_at, ring_log2, cpl_base)
        lines.append(f'halt {info & 0xF:x} {info >> 8:x} {addr:x}')
        lines += out_records(jobs[halt_at], len(jobs))
    limit = number(case.get('throughput_limit', 0))
    if limit > 0:
        lines.append(f'throughput {limit:x}')
    return '\n'.join(lines) + '\n'


def miss_records(case, jobs, ring):
    # an ABORT naming a ring index that no job of the case uses is a miss
    lines = []
    for entry in case.get('abort_misses', []):
        index, delay = (number(value) for value in entry)
        if not 0 <= index < ring:
            raise ValueError(f'abort miss index {index} is outside the ring')
        if any(job.index % ring == index for job in jobs):
            raise ValueError(f'abort miss index {index} names a job of the '
                             'case, so the outcome depends on timing')
        lines.append(f'abort {index:x} {delay:x}')
    return lines


def check_injections(jobs):
    # armed once every earlier job has completed, so the job's first write
    # beat takes the injection
    for job in jobs:
        if job.inject is None:
            continue
        job.inject = number(job.inject)
        if job.inject != GRP_DMA_WR:
            raise ValueError(f'job {job.index}: only group {GRP_DMA_WR} '
                             'injections are predicted')
        if job.fields.get('harq_en') or job.error or job.llr_from:
            raise ValueError(f'job {job.index}: an injected job has exactly '
                             'one write request and no bus error')
        if dsc.admission(job.words):
            raise ValueError(f'job {job.index}: a rejected job writes '
                             'nothing, so it cannot take an injection')


def partial_range(job, lo, size):
    # offset and bytes narrow the error to the bursts that hold those bytes
    end = lo + round8(size)
    start = lo + number(job.error.get('offset', 0))
    stop = start + round8(number(job.error.get('bytes', end - start)))
    if start % 8 or not lo <= start < stop <= end:
        raise ValueError(f'job {job.index}: bus error bytes fall outside '
                         'the buffer')
    return start, stop


def convert_llrs(job, memory):
    encoder = job.llr_from
    if encoder.result is None or encoder.result.err_code != 0:
        raise ValueError(f'job {job.index}: encoder job {encoder.index} '
                         'does not complete without error')
    source = encoder.output[0]
    destination = job.source[0]
    count = job.fields['e']
    memory.write(destination,
                 bits_to_llr(memory.read(source, -(-count // 8)), count))
    job.convert = (source, destination, count)


def check_decoded(job):
    result = job.result
    problems = []
    if result.err_code != 0:
        problems.append(f'error code {result.err_code}')
    elif result.writes[0][1] != pack_bits(job.bits):
        problems.append('decoded bytes differ from the information bits')
    if job.fields.get('crc_len') and not result.crc_ok:
        problems.append('CRC fails')
    if job.fields['opcode'] == dsc.CC_DEC and not result.tb_ok:
        problems.append('no biting survivor')
    if problems:
        raise ValueError(f'job {job.index}: round trip from job '
                         f'{job.llr_from.index} fails: '
                         + ', '.join(problems))


def out_records(job, posted):
    lines = []
    for addr, data in job.expected:
        if not overwritten(job, addr, len(data), posted):
            lines += hex_records('out', addr, data)
    return lines


def overwritten(job, addr, size, posted):
    # a later job that writes the same bytes (a shared HARQ buffer) hides this
    # job's values once it has been posted
    for later in job.later[:max(posted - job.index - 1, 0)]:
        for other, data in later.expected:
            if other < addr + size and addr < other + len(data):
                return True
    return False


def check_records(jobs, ring_log2, posted):
    lines = []
    for job in jobs:
        slot, phase = ring_slot(job.index, ring_log2)
        opcode = dsc.field(job.words, 'opcode')
        w0, w1, w3 = completion_words(slot, opcode, job.result, phase)
        lines.append(f'cpl {slot:x} {w0:x} {w1:x} {w3:x}')
        lines += out_records(job, posted)
    return lines


def fenced(job, jobs):
    # a job with a scoped error range or an injection, and the job after one
    # whose range holds for its job alone, wait for every earlier job to
    # complete
    return job.scope != 'case' or job.inject is not None or \
        (job.index > 0 and jobs[job.index - 1].scope == 'job')


def overlaps(region, addr, size):
    lo, hi = region[0], region[0] + len(region[1])
    return addr < hi and lo < addr + size


def failed_write_back(job):
    # bytes outside the error range may hold the old or the new values,
    # because the bursts issued before the stop are not known
    _, lo, hi, _ = job.error_range
    addr, size = job.harq
    data = bytearray(job.result.writes[1][1])
    return addr, data, (lo - addr, hi - addr)


def settle(unsettled, writes):
    for region in list(unsettled):
        addr, data, _ = region
        for lo, written in writes:
            if lo <= addr and addr + len(data) <= lo + len(written):
                unsettled.remove(region)
                break


def run_settled(job, memory, unsettled):
    # A job that reads a buffer left by a failed write-back must come out the
    # same whichever bytes were written. Combining is per position, so the
    # result with every such byte old and with every one new covers any mix.
    result = run_job(job.words, memory)
    reads = job.harq and not job.fields['harq_first'] and \
        any(overlaps(region, *job.harq) for region in unsettled)
    if not reads:
        return result
    other = Memory()
    other.bytes = dict(memory.bytes)
    for addr, data, (lo, hi) in unsettled:
        other.write(addr, data[:lo])
        other.write(addr + hi, data[hi:])
    if run_job(job.words, other) != result:
        raise ValueError(f'job {job.index}: its result depends on which '
                         'bytes a failed HARQ write-back wrote')
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('case')
    parser.add_argument('-o', '--output', required=True)
    args = parser.parse_args()
    with open(args.case) as handle:
        case = json.load(handle)
    name = os.path.splitext(os.path.basename(args.case))[0]
    text = generate(case, name)
    os.makedirs(os.path.dirname(os.path.abspath(args.output)), exist_ok=True)
    with open(args.output, 'w') as handle:
        handle.write(text)


if __name__ == '__main__':
    main()
