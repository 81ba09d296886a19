#!/usr/bin/env python3
import argparse
import concurrent.futures
import json
import os
import subprocess
import sys
import time
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))

from wfec_model import descriptor as dsc  # noqa: E402
from wfec_model.params import (conv_ncb, native_size, pick_arp,  # noqa: E402
                               turbo_sizes)

GENERATOR = HERE / 'gen_scenario.py'
CRC_POLYS = {1: 0x1021, 2: 0x864CFB}

K_WEIGHTS = {'uniform': 6, 'small': 3, 'edge': 2, 'mult7': 1, 'largest': 1,
             'filler': 1}
E_WEIGHTS = {'around': 6, 'tiny': 1, 'below': 2, 'equal': 2, 'repeat': 2,
             'huge': 0.3}
JOB_WEIGHTS = {'tc_dec': 8, 'cc_dec': 3, 'tc_enc': 2, 'cc_enc': 2, 'harq': 2,
               'round': 1, 'illegal': 2}

# each profile leans the draw towards one area
PROFILES = {
    'mix': {},
    'harq': {'jobs': {'tc_dec': 2, 'cc_dec': 1, 'tc_enc': 1, 'cc_enc': 1,
                      'harq': 6, 'round': 0, 'illegal': 1},
             'bus_error': 0.6},
    'illegal': {'jobs': {'tc_dec': 2, 'cc_dec': 1, 'tc_enc': 1, 'cc_enc': 1,
                         'harq': 0, 'round': 0, 'illegal': 8}},
    'edges': {'e': {'around': 1, 'tiny': 3, 'below': 1, 'equal': 1,
                    'repeat': 2, 'huge': 2},
              'k': {'uniform': 1, 'small': 2, 'edge': 2, 'mult7': 1,
                    'largest': 2, 'filler': 3}},
    'bus': {'axi': 'extreme', 'bus_error': 0.8},
    'slow': {'poll': 1.0},
}
PROFILE = PROFILES['mix']

# rough cycles per unit, only to keep one case inside its time budget
COST_TURBO_HALF = 0.45
COST_VIT_PASS = 300
COST_BYTE = 0.15


def pick(rng, weights):
    names = list(weights)
    p = np.array([weights[n] for n in names], dtype=float)
    return names[int(rng.choice(len(names), p=p / p.sum()))]


def draw_turbo_k(rng, k_max):
    kind = pick(rng, PROFILE.get('k', K_WEIGHTS))
    if kind == 'largest':
        return min(k_max, 6144)
    if kind == 'filler':
        # 16 * ceil(K / 16) is a multiple of 112, so F is 16 to 31
        top = max(1, min(k_max, 6144) // 112)
        k = 112 * int(rng.integers(1, top + 1)) - int(rng.integers(0, 16))
        return max(40, min(k, k_max))
    if kind == 'small':
        return int(rng.integers(40, min(k_max, 400) + 1))
    if kind == 'mult7':
        k = int(rng.integers(6, k_max // 7 + 1)) * 7
        return max(40, min(k, k_max))
    if kind == 'edge':
        # a size that lands just above or on a native size step
        kn = native_size(int(rng.integers(40, k_max + 1)))
        k = kn - int(rng.integers(0, 32))
        return max(40, min(k, k_max))
    return int(rng.integers(40, k_max + 1))


def draw_e(rng, ncb):
    kind = pick(rng, PROFILE.get('e', E_WEIGHTS))
    if kind == 'tiny':
        return int(rng.integers(1, 17))
    if kind == 'below':
        return int(rng.integers(1, ncb + 1))
    if kind == 'equal':
        return ncb
    if kind == 'repeat':
        return int(min(65535, rng.integers(ncb, 3 * ncb + 1)))
    if kind == 'huge':
        return int(min(65535, rng.integers(3 * ncb, 65536)))
    return int(min(65535, rng.integers(max(1, ncb // 2), 2 * ncb + 1)))


def draw_rv(rng, ncb):
    kind = pick(rng, {'zero': 2, 'any': 6, 'last': 1})
    if kind == 'zero':
        return 0
    if kind == 'last':
        return ncb - 1
    return int(rng.integers(0, ncb))


def draw_llr(rng, job):
    kind = pick(rng, {'awgn': 12, 'random': 1, 'zero': 0.5, 'saturated': 1})
    if kind == 'awgn':
        # enough SNR to decode most blocks, with some that fail
        job['ebn0_db'] = round(float(rng.uniform(-1.0, 4.0)), 1)
    else:
        job['llr'] = kind


def draw_crc(rng, job):
    crc_len = int(rng.integers(0, 3))
    job['crc_len'] = crc_len
    if crc_len and rng.random() < 0.25:
        # any polynomial is legal, so draw one with its constant term
        bits = 16 if crc_len == 1 else 24
        job['crc_poly'] = int(rng.integers(0, 1 << bits)) | 1
    job['stop_on_crc'] = int(crc_len > 0 and rng.random() < 0.5)


def turbo_dec(rng, k_max, harq=False):
    k = draw_turbo_k(rng, k_max)
    ncb = turbo_sizes(k)[3]
    job = {'op': 'TC_DEC', 'k': k, 'e': draw_e(rng, ncb),
           'rv_start': draw_rv(rng, ncb),
           'max_iter': int(rng.choice([1, 2, 3, 4, 5, 6, 8, 15],
                                      p=[.15, .2, .15, .15, .1, .1, .1, .05]))}
    draw_crc(rng, job)
    draw_llr(rng, job)
    return job


def conv_g(rng, rate3):
    if rng.random() < 0.6:
        return None
    g = [int(rng.integers(1, 512)), int(rng.integers(1, 512))]
    g.append(int(rng.integers(1, 512)) if rate3 else 0)
    return g


def conv_dec(rng):
    rate3 = int(rng.integers(0, 2))
    k = int(rng.choice([40, 512, int(rng.integers(40, 513))], p=[.1, .15, .75]))
    ncb = conv_ncb(k, rate3)
    job = {'op': 'CC_DEC', 'k': k, 'cc_rate': rate3, 'e': draw_e(rng, ncb),
           'rv_start': draw_rv(rng, ncb), 'max_iter': int(rng.integers(1, 5))}
    g = conv_g(rng, rate3)
    if g:
        job['g'] = g
    draw_llr(rng, job)
    return job


def turbo_enc(rng, k_max):
    k = draw_turbo_k(rng, k_max)
    ncb = turbo_sizes(k)[3]
    return {'op': 'TC_ENC', 'k': k, 'e': draw_e(rng, ncb),
            'rv_start': draw_rv(rng, ncb)}


def conv_enc(rng):
    rate3 = int(rng.integers(0, 2))
    k = int(rng.integers(40, 513))
    ncb = conv_ncb(k, rate3)
    job = {'op': 'CC_ENC', 'k': k, 'cc_rate': rate3, 'e': draw_e(rng, ncb),
           'rv_start': draw_rv(rng, ncb)}
    g = conv_g(rng, rate3)
    if g:
        job['g'] = g
    return job


# each entry turns a legal job into one that admission must reject
def make_illegal(rng, job):
    op = job['op']
    turbo = op in ('TC_DEC', 'TC_ENC')
    choices = ['opcode', 'reserved', 'k_low', 'k_high', 'e_zero', 'rv',
               'align']
    if op in ('TC_DEC', 'CC_DEC'):
        choices.append('max_iter')
    if op == 'TC_DEC':
        choices += ['crc3', 'stop_no_crc', 'crc16_high', 'first_no_harq']
    if turbo:
        choices += ['p0_even', 'p0_factor', 'q_big', 'q_residue']
    else:
        choices += ['g_zero', 'g2_rate']
    choices += ['flip'] * 4
    kind = str(rng.choice(choices))
    if kind == 'flip':
        return flip_bits(rng, job)
    raw = {}
    ncb = turbo_sizes(job['k'])[3] if turbo else \
        conv_ncb(job['k'], job.get('cc_rate', 1))
    if kind == 'opcode':
        raw['word0_and'] = '0xFFFFFFF8'
        raw['word0_or'] = int(rng.integers(4, 8))
    elif kind == 'reserved':
        # a bit that no field of this opcode owns
        spare = {'TC_DEC': [(2, 15), (2, 30), (2, 31), (3, 13), (3, 29), (4, 14),
                            (4, 31)],
                 'TC_ENC': [(0, 3), (0, 4), (0, 9), (1, 29), (1, 31), (2, 15),
                            (2, 29), (3, 14), (4, 30)],
                 'CC_DEC': [(0, 3), (0, 12), (1, 30), (2, 16), (2, 29),
                            (3, 27), (3, 31)],
                 'CC_ENC': [(0, 5), (0, 31), (1, 29), (2, 28), (3, 30)]}[op]
        word, bit = spare[int(rng.integers(0, len(spare)))]
        raw[f'word{word}_or'] = hex(1 << bit)
    elif kind == 'k_low':
        job['k'] = int(rng.integers(0, 40))
    elif kind == 'k_high':
        job['k'] = int(rng.integers(6145, 8192)) if turbo else \
            int(rng.integers(513, 8192))
    elif kind == 'e_zero':
        job['e'] = 0
    elif kind == 'rv':
        job['rv_start'] = int(rng.integers(ncb, 32768))
    elif kind == 'align':
        word = int(rng.choice([5, 6, 7] if job.get('harq_en') else [5, 6]))
        raw[f'word{word}_or'] = int(rng.integers(1, 8))
    elif kind == 'max_iter':
        job['max_iter'] = 0 if op == 'TC_DEC' or rng.random() < 0.3 else \
            int(rng.integers(5, 16))
    elif kind == 'crc3':
        job['crc_len'] = 3
        job['crc_poly'] = 0x864CFB
        job['stop_on_crc'] = 0
    elif kind == 'stop_no_crc':
        job['crc_len'] = 0
        job.pop('crc_poly', None)
        job['stop_on_crc'] = 1
    elif kind == 'crc16_high':
        job['crc_len'] = 1
        job['crc_poly'] = 0x1021 | (int(rng.integers(1, 256)) << 16)
    elif kind == 'first_no_harq':
        job.pop('harq_en', None)
        raw['word2_or'] = '0x20000000'
    elif kind == 'p0_even':
        kn = native_size(job['k'])
        job['p0'] = int(rng.integers(0, kn // 2)) * 2
        job['q'] = [0, 1, 2, 3]
    elif kind == 'p0_factor':
        kn = native_size(job['k'])
        factors = [p for p in (3, 5, 11, 13, 17, 19, 23) if kn % p == 0]
        p0 = (factors[0] if factors else kn + 1) * int(rng.choice([1, 3]))
        job['p0'] = p0 if p0 < kn else kn + 1
        job['q'] = [0, 1, 2, 3]
    elif kind == 'q_big':
        kn = native_size(job['k'])
        job['p0'] = 1
        job['q'] = [0, 1, 2, int(rng.integers(kn, 8192))]
    elif kind == 'q_residue':
        job['p0'] = 1
        job['q'] = [0, 0, 0, 1]
    elif kind == 'g_zero':
        rate3 = job.get('cc_rate', 1)
        g = [0o557, 0o663, 0o711] if rate3 else [0o561, 0o753, 0]
        g[int(rng.integers(0, 3 if rate3 else 2))] = 0
        job['g'] = g
    elif kind == 'g2_rate':
        rate3 = job.get('cc_rate', 1)
        job['g'] = [0o557, 0o663, 0] if rate3 else [0o561, 0o753, 0o001]
    if raw:
        job['raw'] = {**job.get('raw', {}), **raw}
    job['illegal'] = kind
    return job


def flip_bits(rng, job):
    # several checks can fail at once, and the lowest number is reported
    op = dsc.OPCODES[job['op']]
    turbo = op in (dsc.TC_DEC, dsc.TC_ENC)
    fields = dict(opcode=op, k=job['k'], e=job['e'], rv_start=job['rv_start'])
    if turbo:
        p0, q = pick_arp(native_size(job['k']), rng)
        job.update(p0=p0, q=q)
        fields.update(p0=p0, q=q)
    else:
        rate3 = job.get('cc_rate', 1)
        g = job.get('g') or ([0o557, 0o663, 0o711] if rate3 else
                             [0o561, 0o753, 0])
        fields.update(cc_rate=rate3, g=g)
    if op == dsc.TC_DEC:
        crc_len = job.get('crc_len', 0)
        fields.update(max_iter=job['max_iter'],
                      stop_on_crc=job.get('stop_on_crc', 0), crc_len=crc_len,
                      crc_poly=job.get('crc_poly', CRC_POLYS.get(crc_len, 0)),
                      harq_en=job.get('harq_en', 0))
    elif op == dsc.CC_DEC:
        fields['max_iter'] = job['max_iter']
    words = dsc.pack(**fields)
    for _ in range(100):
        flipped = list(words)
        for _ in range(int(rng.integers(1, 5))):
            word = int(rng.integers(0, 5))
            flipped[word] ^= 1 << int(rng.integers(0, 32))
        if dsc.admission(flipped):
            break
    else:
        flipped[0] |= 7
    job['raw'] = {f'word{w}': hex(flipped[w]) for w in range(5)
                  if flipped[w] != words[w]}
    job['illegal'] = 'flip'
    return job


def job_cost(job):
    op = job['op']
    k = job['k']
    e = job.get('e', 0)
    if job.get('illegal'):
        return 100
    if op == 'TC_DEC':
        kn = native_size(k)
        return 2 * job['max_iter'] * (kn * COST_TURBO_HALF + 400) + e * COST_BYTE
    if op == 'CC_DEC':
        return job['max_iter'] * (k * 3 + COST_VIT_PASS) + e * COST_BYTE
    if op == 'TC_ENC':
        return native_size(k) * 1.2 + e / 8
    return k * 2 + e / 8


def draw_case(rng, budget, k_max, max_jobs=20):
    case = {}
    ring_log2 = int(rng.choice(range(1, 9), p=[.2, .15, .15, .1, .1, .1, .1,
                                               .1]))
    case['ring_log2'] = ring_log2
    if rng.random() < 0.4:
        case['batch'] = int(rng.integers(1, (1 << ring_log2) + 1))
    case['desc_base'] = hex(0x1000_0000 + 32 * int(rng.integers(0, 0x4000)))
    case['cpl_base'] = hex(0x1010_0000 + 16 * int(rng.integers(0, 0x10000)))
    if PROFILE.get('axi') == 'extreme':
        axi = {'rd_latency': int(rng.choice([1, int(rng.integers(150, 300))])),
               'wr_latency': int(rng.choice([1, int(rng.integers(100, 300))]))}
        for key in ('ar_stall', 'aw_stall', 'w_stall', 'r_gap', 'b_gap'):
            axi[key] = int(rng.integers(60, 95))
        case['axi'] = axi
    elif rng.random() < 0.7:
        axi = {'rd_latency': int(rng.choice([1, 2, 3, int(rng.integers(4, 40)),
                                             int(rng.integers(40, 300))],
                                            p=[.15, .1, .1, .45, .2])),
               'wr_latency': int(rng.choice([1, int(rng.integers(2, 40)),
                                             int(rng.integers(40, 120))],
                                            p=[.2, .6, .2]))}
        for key in ('ar_stall', 'aw_stall', 'w_stall', 'r_gap', 'b_gap'):
            if rng.random() < 0.5:
                axi[key] = int(rng.choice([int(rng.integers(0, 70)),
                                           int(rng.integers(70, 95))],
                                          p=[.8, .2]))
        case['axi'] = axi
    if rng.random() < 0.3:
        # large enough that no job reaches it, so a firing is a fault
        case['wdog'] = 4_000_000
    if rng.random() < PROFILE.get('poll', 0.3):
        case['irq_enable'] = 0

    jobs = []
    cost = 0.0
    count = int(rng.integers(1, max_jobs + 1))
    weights = PROFILE.get('jobs', JOB_WEIGHTS)
    waiting = []
    while len(jobs) < count and cost < budget:
        kind = pick(rng, weights)
        new = []
        deferred = []
        if waiting and rng.random() < 0.5:
            # a later attempt of a block, with other jobs in between
            kind = 'again'
            new.append(waiting.pop(0))
        elif kind == 'tc_dec':
            new.append(turbo_dec(rng, k_max))
        elif kind == 'cc_dec':
            new.append(conv_dec(rng))
        elif kind == 'tc_enc':
            new.append(turbo_enc(rng, k_max))
        elif kind == 'cc_enc':
            new.append(conv_enc(rng))
        elif kind == 'illegal':
            base = pick(rng, {'TC_DEC': 3, 'CC_DEC': 1, 'TC_ENC': 1,
                              'CC_ENC': 1})
            job = {'TC_DEC': lambda: turbo_dec(rng, k_max),
                   'CC_DEC': lambda: conv_dec(rng),
                   'TC_ENC': lambda: turbo_enc(rng, k_max),
                   'CC_ENC': lambda: conv_enc(rng)}[base]()
            if base == 'TC_DEC' and rng.random() < 0.3:
                job['harq_en'] = 1
            new.append(make_illegal(rng, job))
        elif kind == 'harq':
            first = turbo_dec(rng, min(k_max, 3000))
            first['harq_en'] = 1
            first['harq_first'] = int(rng.random() < 0.8)
            first.pop('llr', None)
            first.setdefault('ebn0_db', round(float(rng.uniform(-1.5, 1.5)), 1))
            new.append(first)
            ncb = turbo_sizes(first['k'])[3]
            attempts = []
            for _ in range(int(rng.integers(1, 4))):
                again = {key: first[key] for key in
                         ('op', 'k', 'max_iter', 'crc_len', 'stop_on_crc')}
                if 'crc_poly' in first:
                    again['crc_poly'] = first['crc_poly']
                again.update(harq_en=1, e=draw_e(rng, ncb),
                             rv_start=draw_rv(rng, ncb),
                             ebn0_db=first['ebn0_db'])
                attempts.append(again)
            if rng.random() < 0.5:
                new += attempts
            else:
                deferred = [{**job, 'harq_from': len(jobs)} for job in attempts]
        elif kind == 'round':
            if rng.random() < 0.6:
                enc = turbo_enc(rng, min(k_max, 2000))
                ncb = turbo_sizes(enc['k'])[3]
                enc['e'] = int(rng.integers(ncb, 2 * ncb + 1))
                dec = {'op': 'TC_DEC', 'max_iter': int(rng.integers(2, 9)),
                       'crc_len': int(rng.integers(1, 3)), 'stop_on_crc': 1}
            else:
                enc = conv_enc(rng)
                enc.pop('g', None)
                enc['e'] = int(rng.integers(conv_ncb(enc['k'], enc['cc_rate']),
                                            2 * conv_ncb(enc['k'], enc['cc_rate'])
                                            + 1))
                dec = {'op': 'CC_DEC', 'max_iter': int(rng.integers(1, 5))}
            dec['k'] = enc['k']
            new += [enc, dec]
        extra = sum(job_cost(j) for j in new)
        if jobs and cost + extra > budget and kind != 'again':
            break
        base_index = len(jobs)
        for offset, job in enumerate(new):
            if kind == 'harq' and offset:
                job['harq_from'] = base_index
            if kind == 'round' and offset:
                job['llr_from'] = base_index
            jobs.append(job)
        cost += extra
        waiting += deferred
    for job in waiting:
        jobs.append(job)
        cost += job_cost(job)

    # some output buffers start part way into a 128-byte line
    for job in jobs:
        if rng.random() < 0.3:
            job['output_at'] = 8 * int(rng.integers(0, 16))
    add_bus_error(rng, jobs, 1 << ring_log2)
    case['jobs'] = jobs
    return case, cost


def add_bus_error(rng, jobs, ring):
    if rng.random() > PROFILE.get('bus_error', 0.25):
        return
    index = int(rng.integers(0, len(jobs)))
    job = jobs[index]
    if job.get('illegal') or job.get('llr_from') is not None or \
            job.get('harq_from') is not None:
        return
    if any(j.get('llr_from') == index for j in jobs):
        return
    shared = any(j.get('harq_from') == index for j in jobs)
    clients = ['load']
    if not job.get('harq_en'):
        clients.append('output')
    if job.get('harq_en') and not job.get('harq_first') and not shared:
        clients.append('harq_read')
    if job.get('harq_en') and not shared:
        clients.append('harq_write')
    if len(jobs) <= ring:
        clients.append('desc')
    client = str(rng.choice(clients))
    error = {'client': client, 'resp': int(rng.integers(2, 4))}
    job['bus_error'] = error


# aborts land at a step that depends on timing, so gen_scenario.py refuses
# them. These cases abort only jobs that are still waiting behind a long
# decode, and ring indices that no job uses, where the outcome is fixed.
def draw_abort_case(rng):
    ring_log2 = int(rng.integers(3, 9))
    case = {'ring_log2': ring_log2,
            'desc_base': hex(0x1000_0000 + 32 * int(rng.integers(0, 0x4000))),
            'cpl_base': hex(0x1010_0000 + 16 * int(rng.integers(0, 0x10000))),
            'axi': {'rd_latency': int(rng.integers(1, 40)),
                    'wr_latency': int(rng.integers(1, 40)),
                    'r_gap': int(rng.integers(0, 30)),
                    'w_stall': int(rng.integers(0, 30))}}
    if rng.random() < 0.3:
        case['irq_enable'] = 0
    k = int(rng.integers(4096, 6145))
    ncb = turbo_sizes(k)[3]
    jobs = [{'op': 'TC_DEC', 'k': k, 'e': int(rng.integers(ncb // 2, ncb + 1)),
             'rv_start': 0, 'max_iter': int(rng.integers(8, 16)),
             'crc_len': 0, 'ebn0_db': 1.0}]
    for _ in range(int(rng.integers(3, 7))):
        kind = pick(rng, {'tc_dec': 3, 'cc_dec': 1, 'tc_enc': 1, 'cc_enc': 1})
        jobs.append({'tc_dec': lambda: turbo_dec(rng, 2000),
                     'cc_dec': lambda: conv_dec(rng),
                     'tc_enc': lambda: turbo_enc(rng, 2000),
                     'cc_enc': lambda: conv_enc(rng)}[kind]())
    ring = 1 << ring_log2
    targets = sorted({int(v) for v in
                      rng.integers(2, 4, int(rng.integers(1, 3)))})
    aborts = [[index, int(rng.integers(2500, 8000))] for index in targets]
    if len(jobs) < ring and rng.random() < 0.5:
        aborts.append([int(rng.integers(len(jobs), ring)),
                       int(rng.integers(100, 8000))])
    aborts.sort(key=lambda item: item[1])
    case['jobs'] = jobs
    case['aborts'] = aborts
    return case


def abort_scenario(case, name):
    import gen_scenario
    from wfec_model import descriptor as dsc
    from wfec_model.job import JobResult, completion_words, ring_slot
    aborts = case.pop('aborts')
    text = gen_scenario.generate(case, name)
    ring_log2 = case['ring_log2']
    jobs = len(case['jobs'])
    stopped = {index for index, _ in aborts if index < jobs}
    lines = text.splitlines()
    out = []
    job = -1
    region = None
    for line in lines + ['']:
        words = line.split()
        if region and (not words or words[0] != 'out'):
            addr, size = region
            out += gen_scenario.hex_records(
                'out', addr, gen_scenario.pattern_bytes(size))
            region = None
        if words and words[0] == 'cpl':
            job += 1
            if job in stopped:
                slot, phase = ring_slot(job, ring_log2)
                opcode = dsc.OPCODES[case['jobs'][job]['op']]
                w0, w1, w3 = completion_words(
                    slot, opcode, JobResult(err_code=5, err_detail=0), phase)
                line = f'cpl {slot:x} {w0:x} {w1:x} {w3:x}'
        elif words and words[0] == 'out' and job in stopped:
            # a job stopped while waiting leaves its output buffer alone
            addr = int(words[1], 16)
            size = len(words[2]) // 2
            region = (region[0], region[1] + size) if region else (addr, size)
            continue
        out.append(line)
        if words and words[0] == 'post':
            out += [f'abort {index % (1 << ring_log2):x} {delay:x}'
                    for index, delay in aborts]
    return '\n'.join(out).rstrip('\n') + '\n'


def clean(case):
    for job in case['jobs']:
        job.pop('illegal', None)
    return case


def write_cases(args):
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    names = []
    for number in range(args.first, args.first + args.count):
        rng = np.random.default_rng([args.seed, number])
        if args.aborts:
            case = draw_abort_case(rng)
        else:
            case, _ = draw_case(rng, args.budget, args.k_max, args.max_jobs)
        case = {'generator': 'dv/model/gen_random_cases.py',
                'profile': args.profile, 'draw_seed': args.seed,
                'draw_case': number, 'budget': int(args.budget),
                'seed': args.seed * 10000 + number, **clean(case)}
        name = f'rnd_{args.profile}_{args.seed}_{number:04d}'
        (out / f'{name}.json').write_text(dump(case))
        names.append(name)
    return names


def dump(case):
    head = {key: value for key, value in case.items() if key != 'jobs'}
    lines = [json.dumps(head)[:-1] + ',', '  "jobs": [']
    jobs = [json.dumps(job) for job in case['jobs']]
    lines += ['    ' + text + (',' if i + 1 < len(jobs) else '')
              for i, text in enumerate(jobs)]
    lines.append('  ]')
    lines.append('}')
    return '{\n  ' + '\n'.join(lines)[1:] + '\n'


def reset_cycle(number):
    rng = np.random.default_rng([number, 0x7E5E7])
    return int(rng.choice([int(rng.integers(20, 400)),
                           int(rng.integers(400, 4000))]))


def run_cases(names, folder, jobs, seed, timeout, build_jobs, reset=False,
              slow_poll=False):
    sys.path.insert(0, str(ROOT / 'dv'))
    import run_tests
    build = ROOT / 'build' / 'tb'
    run_tests.BUILD = build
    if build_jobs:
        run_tests.VERILATOR[run_tests.VERILATOR.index('--build-jobs') + 1] = \
            str(build_jobs)
    tb, _ = run_tests.build(False)
    if tb is None:
        print('testbench did not build')
        return 1
    logs = Path(folder).resolve()

    def one(name):
        started = time.monotonic()
        scn = logs / f'{name}.scn'
        source = logs / f'{name}.json'
        if 'aborts' in json.loads(source.read_text()):
            command = [sys.executable, __file__, '--scenario', str(source)]
        else:
            command = [sys.executable, str(GENERATOR), str(source)]
        done = subprocess.run(command + ['-o', str(scn)], capture_output=True,
                              text=True)
        if done.returncode:
            lines = (done.stderr or done.stdout).strip().splitlines()
            return name, 'GENFAIL', lines[-1] if lines else '', 0.0
        # the random initial state differs from case to case
        number = int(name.rsplit('_', 1)[1])
        extra = []
        if slow_poll and json.loads(source.read_text()).get('irq_enable') == 0:
            # a slow consumer lets the completion ring fill
            extra.append(f'+poll={(40, 700, 4000)[number % 3]}')
        if reset:
            extra.append(f'+reset_at={reset_cycle(number)}')
        status, detail, _ = run_tests.simulate(
            tb, ['+verilator+rand+reset+2', f'+verilator+seed+{seed + number}',
                 '+test=scenario', f'+scn={scn}'] + extra,
            logs / f'{name}.log', timeout)
        return name, status, detail, time.monotonic() - started

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        for name, status, detail, seconds in pool.map(one, names):
            failed += status != 'PASS'
            print(f'{status:<7} {name} ({seconds:.1f} s) {detail}', flush=True)
    print(f'{len(names) - failed} passed, {failed} failed')
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(
        description='Draw random legal mixes of jobs as case files.')
    parser.add_argument('--seed', type=int)
    parser.add_argument('--aborts', action='store_true',
                        help='draw cases that abort waiting jobs')
    parser.add_argument('--scenario', help='write the scenario of this '
                        'abort case to the -o file')
    parser.add_argument('-o', '--output')
    parser.add_argument('--first', type=int, default=0)
    parser.add_argument('--count', type=int, default=20)
    parser.add_argument('--out', help='folder for the cases')
    parser.add_argument('--budget', type=float, default=150_000,
                        help='rough engine cycles per case')
    parser.add_argument('--k-max', type=int, default=6144)
    parser.add_argument('--max-jobs', type=int, default=20)
    parser.add_argument('--profile', choices=sorted(PROFILES), default='mix')
    parser.add_argument('--run', action='store_true',
                        help='simulate the cases with the top-level testbench')
    parser.add_argument('-j', '--jobs', type=int, default=2)
    parser.add_argument('--sim-seed', type=int, default=1)
    parser.add_argument('--reset', action='store_true',
                        help='reset the engine in mid-traffic and run again')
    parser.add_argument('--timeout', type=int, default=900)
    parser.add_argument('--build-jobs', type=int, default=2)
    args = parser.parse_args()
    if args.scenario:
        case = json.loads(Path(args.scenario).read_text())
        Path(args.output).write_text(
            abort_scenario(case, Path(args.scenario).stem))
        return 0
    if args.seed is None or args.out is None:
        parser.error('--seed and --out are needed to draw cases')
    global PROFILE
    PROFILE = PROFILES[args.profile]
    names = write_cases(args)
    if not args.run:
        print('\n'.join(names))
        return 0
    return run_cases(names, args.out, args.jobs, args.sim_seed, args.timeout,
                     args.build_jobs, args.reset, args.profile == 'slow')


if __name__ == '__main__':
    sys.exit(main())
