#!/usr/bin/env python3
import argparse
import math
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from wfec_dmd_model import block, regs
from wfec_dmd_model import descriptor as dsc
from wfec_dmd_model import float_rx, frontend, mfilter
from wfec_dmd_model.car import carrier, layout
from wfec_dmd_model.channel import (KIND_DATA, Burst, Carrier, burst_layout, generate,
                                    quantize12, uw_symbols, uw_table)
from wfec_dmd_model.sizes import ST_OK
from wfec_dmd_model.trk import symbol_kinds
from wfec_model.params import pick_arp, turbo_sizes
from wfec_model.ratematch import dematch, llr_from_bytes, turbo_split
from wfec_model.stimulus import turbo_codeword
from wfec_model.turbo import turbo_decode

R = 4
SPS = 4 * R
NCO = 0x1C000000
WINDOW = 8
UW_LEN = 64
THRESHOLD = 0x0800
KP, KI = 7, 16
BUFFER_RMS = 4096.0
FREQ_SPAN = 0.01
PPM_SPAN = 100.0
LEAD = 40
TAIL = 40

DETECT_ESN0 = -1.0
DETECT_DATA = 64
SLIP_ESN0 = -0.43
SLIP_ANGLE = np.pi / 4
SLIP_SHARE = 0.02
RATE_LIMIT = 1e-3

K = 1658
E = 4974
N_DATA = E // 2
PILOT_LEN = 8
PILOT_PERIOD = 120
MAX_ITER = 8
TARGET_FER = 1e-2
MAX_LOSS_DB = 0.5
MAX_EXTRA_DB = 0.2
NEIGHBOUR_DB = 10.0
NEIGHBOUR_SPACING = 1.4

SPACINGS = [128, 170, 240, 512, 1024]
SPACING_BURSTS = 2000

SEED = 6180
BURSTS = 10000
FRAMES = 1000
CHUNK = 20

# the float receiver takes the normalized rho of the same threshold
RHO = THRESHOLD / 256 / (2 * float_rx.SEGMENT)
TAPS = float_rx.mf_taps()
COEFFICIENTS = np.rint(TAPS[:16] / TAPS.sum() * 2**15).astype(np.int64)
TABLE = uw_table()
UW_BITS = TABLE[0, :UW_LEN]
UW = uw_symbols(0, UW_LEN, TABLE)

NOMINAL = 2 * LEAD
START = dsc.sample0_time(0, R) + 2 * R * NOMINAL
FLOAT_NOMINAL = int(math.floor((START - float_rx.stream_origin(R)) / (2 * R) + 0.5))


def buffer_position(time):
    """Buffer sample index (fractional) whose centre is at the given input sample time."""
    return (time - dsc.sample0_time(0, R)) / (2 * R)


def stream_position(time):
    return (time - float_rx.stream_origin(R)) / (2 * R)


def symbols_of(n_data, pilots, period=PILOT_PERIOD):
    pl, pp = (PILOT_LEN, period) if pilots else (0, 0)
    return len(burst_layout(n_data, UW_LEN, pl, pp)[0])


def record_length(n_data, pilots, period=PILOT_PERIOD):
    return int(START + SPS * (WINDOW + symbols_of(n_data, pilots, period) + TAIL))


def neighbours(rng, esn0_db, n_data, pilots):
    """Two carriers 1.4 Rs either side, 10 dB stronger, covering the whole burst."""
    spread = NEIGHBOUR_SPACING / SPS
    count = symbols_of(n_data, pilots) + 2 * WINDOW + 2 * LEAD
    out = []
    for side, slot in ((-1, 1), (1, 2)):
        burst = Burst(start=START - SPS * (WINDOW + LEAD // 2) + rng.uniform(0, SPS),
                      n_data=count, esn0_db=esn0_db + NEIGHBOUR_DB, uw_index=slot,
                      phase=rng.uniform(0, 2 * np.pi),
                      freq=rng.uniform(-FREQ_SPAN, FREQ_SPAN),
                      ppm=rng.uniform(-PPM_SPAN, PPM_SPAN))
        nco = regs.nco_word(float_rx.nco_freq(NCO) + side * spread)
        out.append(Carrier(nco, R, [burst]))
    return out


def make_input(rng, esn0_db, n_data, pilots, bits=None, adjacent=False, present=True,
               period=PILOT_PERIOD):
    """12-bit input samples of one burst at a random start in the window, and its truth."""
    pl, pp = (PILOT_LEN, period) if pilots else (0, 0)
    burst = Burst(start=START + rng.uniform(-WINDOW, WINDOW) * SPS, n_data=n_data,
                  esn0_db=esn0_db, pilot_len=pl, pilot_period=pp,
                  phase=rng.uniform(0, 2 * np.pi), freq=rng.uniform(-FREQ_SPAN, FREQ_SPAN),
                  ppm=rng.uniform(-PPM_SPAN, PPM_SPAN), bits=bits)
    carriers = [Carrier(NCO, R, [burst] if present else [])]
    if adjacent:
        carriers += neighbours(rng, esn0_db, n_data, pilots)
    x, truths = generate(carriers, record_length(n_data, pilots, period), rng, table=TABLE)
    xi, xq = quantize12(x)
    return xi, xq, (truths[0][0] if present else None)


def channel_gain(esn0_db, n_data, pilots, adjacent, period=PILOT_PERIOD):
    """CH_GAIN that puts the buffer samples near 4096 rms over the burst."""
    rng = np.random.default_rng([SEED, 99])
    xi, xq, _ = make_input(rng, esn0_db, n_data, pilots, adjacent=adjacent, period=period)
    mi, mq = frontend.mix(xi, xq, frontend.nco_phases(NCO, len(xi)))
    taps = mfilter.taps(COEFFICIENTS) / 2**15
    yi = np.convolve(frontend.cic(mi, R).astype(np.float64), taps)[::2]
    yq = np.convolve(frontend.cic(mq, R).astype(np.float64), taps)[::2]
    first = NOMINAL + 2 * WINDOW
    last = first + 2 * symbols_of(n_data, pilots, period)
    level = math.sqrt(np.mean(yi[first:last] ** 2 + yq[first:last] ** 2))
    factor = BUFFER_RMS / level
    shift = max(0, math.ceil(-math.log2(factor)))
    mantissa = int(min(2047, max(1, round(factor * 2**(shift + 10)))))
    return regs.gain_value(shift, mantissa)


def settings_for(gain):
    settings = block.Settings(ch_enable=1, threshold=THRESHOLD,
                              loop_gain=regs.loop_gain_value(KP, KI), ring_log2=3)
    settings.channels[0] = block.ChannelSettings(r=R, gain=gain, nco=NCO)
    settings.coef_words = regs.coef_words([COEFFICIENTS])
    settings.uw_words = sum((regs.uw_words(TABLE[slot]) for slot in range(4)), [])
    settings.uw_written = [True] * 4
    return settings


def run_fixed(settings, xi, xq, n_data, pilots, period=PILOT_PERIOD):
    """Whole fixed-point chain on one burst through its descriptor."""
    fields = dict(channel=0, w=WINDOW, uw_index=0, uw_length=2, start=START, n=n_data,
                  output=0)
    if pilots:
        fields.update(pl=PILOT_LEN, pp=period)
    memory = block.Memory()
    memory.write(0, dsc.to_bytes(dsc.pack(**fields)))
    return block.run(settings, memory, xi, xq, 0, 1)[0]


def llr_of(expected):
    return llr_from_bytes(b''.join(bytes(data) for _, data in expected.writes))


def applied_phase(expected, n_data, period=PILOT_PERIOD):
    """Carrier phase that the carrier unit removes from every data symbol, radians."""
    kinds = symbol_kinds(UW_LEN, n_data, PILOT_LEN, period)
    zi = expected.symbols.i.copy()
    zq = expected.symbols.q.copy()

    # a unit data symbol comes out as (cos, -sin) of the removed phase, and
    # data symbols never enter the fit
    zi[kinds == KIND_DATA] = 1 << 14
    zq[kinds == KIND_DATA] = 0
    out = carrier(zi, zq, UW_BITS, n_data, PILOT_LEN, period)
    return -np.angle(out.i + 1j * out.q)


def wrap(angle):
    return (angle + np.pi) % (2 * np.pi) - np.pi


def detect_chunk(task):
    _, index, count, gain = task
    rng = np.random.default_rng([SEED, 1, index])
    settings = settings_for(gain)
    out = dict(bursts=count, missed=0, wrong=0, worst=0.0, float_missed=0, float_wrong=0,
               float_worst=0.0, false=0, float_false=0, fixed_s=0.0)
    rows, truth_stream = [], []
    for _ in range(count):
        xi, xq, truth = make_input(rng, DETECT_ESN0, DETECT_DATA, False)
        began = time.time()
        expected = run_fixed(settings, xi, xq, DETECT_DATA, False)
        out['fixed_s'] += time.time() - began
        if expected.report.status != ST_OK:
            out['missed'] += 1
        else:
            error = abs(NOMINAL + expected.acq.offset / 32 - buffer_position(truth['start']))
            out['wrong'] += int(error > 1.0)
            out['worst'] = max(out['worst'], error / 2)
        rows.append(float_rx.channelize(xi + 1j * xq, NCO, R, TAPS))
        truth_stream.append(stream_position(truth['start']))
    acq = float_rx.acquire(np.stack(rows), np.full(count, FLOAT_NOMINAL), UW, WINDOW, RHO)
    error = np.abs(acq.start - np.array(truth_stream))
    out['float_missed'] = int(np.sum(~acq.detected))
    out['float_wrong'] = int(np.sum(acq.detected & (error > 1.0)))
    out['float_worst'] = float(np.max(error[acq.detected], initial=0.0)) / 2

    rows = []
    for _ in range(count):
        xi, xq, _ = make_input(rng, DETECT_ESN0, DETECT_DATA, False, present=False)
        expected = run_fixed(settings, xi, xq, DETECT_DATA, False)
        out['false'] += int(expected.acq.found)
        rows.append(float_rx.channelize(xi + 1j * xq, NCO, R, TAPS))
    acq = float_rx.acquire(np.stack(rows), np.full(count, FLOAT_NOMINAL), UW, WINDOW, RHO)
    out['float_false'] = int(np.sum(acq.detected))
    return out


def slip_chunk(task):
    _, index, count, gain = task[:4]
    period = task[4] if len(task) > 4 else PILOT_PERIOD

    # the default figure keeps its own draws, and every spacing has its own
    seed = [SEED, 2, index] if len(task) == 4 else [SEED, 6, period, index]
    rng = np.random.default_rng(seed)
    settings = settings_for(gain)
    kinds, known = burst_layout(N_DATA, UW_LEN, PILOT_LEN, period)
    data = kinds == KIND_DATA
    out = dict(bursts=count, slips=0, no_uw=0, touched=0, sq=0.0, float_slips=0,
               float_no_uw=0, float_touched=0, float_sq=0.0, fixed_s=0.0)
    rows, truth_phase = [], []
    for _ in range(count):
        xi, xq, truth = make_input(rng, SLIP_ESN0, N_DATA, True, period=period)
        began = time.time()
        expected = run_fixed(settings, xi, xq, N_DATA, True, period)
        out['fixed_s'] += time.time() - began
        phase = truth['carrier_phase'][data]
        truth_phase.append(phase)
        rows.append(float_rx.channelize(xi + 1j * xq, NCO, R, TAPS))
        if expected.report.status != ST_OK:
            out['no_uw'] += 1
            out['slips'] += 1
            continue
        error = wrap(applied_phase(expected, N_DATA, period) - phase)
        share = np.mean(np.abs(error) > SLIP_ANGLE)
        out['slips'] += int(share > SLIP_SHARE)
        out['touched'] += int(share > 0)
        out['sq'] += float(np.mean(error ** 2))

    fits = [('float_', float_rx.CarrierFit())]
    if len(task) > 4:
        lookahead = layout(UW_LEN, N_DATA, PILOT_LEN, period).lookahead
        fits.append(('spec_', float_rx.CarrierFit(lookahead=lookahead)))
    for prefix, fit in fits:
        result = float_rx.receive(np.stack(rows), np.full(count, FLOAT_NOMINAL), UW, WINDOW,
                                  RHO, kinds, known, fit)
        error = wrap(result.phase[:, data] - np.stack(truth_phase))
        share = np.mean(np.abs(error) > SLIP_ANGLE, axis=1)
        found = result.acq.detected
        out[prefix + 'no_uw'] = int(np.sum(~found))
        out[prefix + 'slips'] = int(np.sum(~found | (share > SLIP_SHARE)))
        out[prefix + 'touched'] = int(np.sum(found & (share > 0)))
        out[prefix + 'sq'] = float(np.sum(np.mean(error[found] ** 2, axis=1)))
    return out


def decode(llr, p0, q):
    """Fixed-point turbo decisions of LLR rows (frames, E)."""
    kn, f, _, ncb = turbo_sizes(K)
    buffer = np.stack([dematch(row, 0, ncb) for row in llr])
    ys, y1, y2 = turbo_split(buffer, kn, f)
    return turbo_decode(ys, y1, y2, K, p0, q, MAX_ITER, 0, 0, 0).decisions


def coded_chunk(task):
    _, index, count, gain, esn0_db, adjacent, p0, q = task
    rng = np.random.default_rng([SEED, 3 + int(adjacent), int(round(esn0_db * 100)) + 1000,
                                 index])
    settings = settings_for(gain)
    kinds, known = burst_layout(N_DATA, UW_LEN, PILOT_LEN, PILOT_PERIOD)
    bits = rng.integers(0, 2, (count, K))
    codeword = turbo_codeword(bits, K, p0, q, 0, E)
    fixed = np.zeros((count, E), dtype=np.int64)
    rows = []
    out = dict(frames=count, errors=0, no_uw=0, float_errors=0, float_no_uw=0, fixed_s=0.0)
    for frame in range(count):
        xi, xq, _ = make_input(rng, esn0_db, N_DATA, True, codeword[frame].reshape(-1, 2),
                               adjacent)
        began = time.time()
        expected = run_fixed(settings, xi, xq, N_DATA, True)
        out['fixed_s'] += time.time() - began
        if expected.report.status == ST_OK:
            fixed[frame] = llr_of(expected)
        else:
            out['no_uw'] += 1
        rows.append(float_rx.channelize(xi + 1j * xq, NCO, R, TAPS))
    wrong = (decode(fixed, p0, q) != bits).any(axis=1)
    out['errors'] = int(np.sum(wrong))

    result = float_rx.receive(np.stack(rows), np.full(count, FLOAT_NOMINAL), UW, WINDOW,
                              RHO, kinds, known)
    llr = np.where(result.acq.detected[:, None], result.llr.reshape(count, E), 0)
    out['float_no_uw'] = int(np.sum(~result.acq.detected))
    out['float_errors'] = int(np.sum((decode(llr, p0, q) != bits).any(axis=1)))
    return out


def ideal_chunk(task):
    _, index, count, esn0_db, p0, q = task
    rng = np.random.default_rng([SEED, 5, int(round(esn0_db * 100)) + 1000, index])
    bits = rng.integers(0, 2, (count, K))
    codeword = turbo_codeword(bits, K, p0, q, 0, E).reshape(count, N_DATA, 2)
    amp = math.sqrt(10 ** (esn0_db / 10))
    z = amp * ((1 - 2 * codeword[..., 0]) + 1j * (1 - 2 * codeword[..., 1])) / math.sqrt(2)
    z = z + math.sqrt(0.5) * (rng.standard_normal(z.shape) + 1j * rng.standard_normal(z.shape))
    llr = float_rx.llrs(z, float_rx.LLR_SCALE * 2 * math.sqrt(2) * amp).reshape(count, E)
    return dict(frames=count, errors=int(np.sum((decode(llr, p0, q) != bits).any(axis=1))))


def run_tasks(function, tasks, jobs):
    if jobs <= 1:
        return [function(t) for t in tasks]
    with multiprocessing.Pool(jobs) as pool:
        return pool.map(function, tasks, chunksize=1)


def total(results, key):
    return sum(r[key] for r in results)


def upper_bound(errors, trials, confidence=0.95):
    """One-sided Clopper-Pearson upper bound of a binomial rate."""
    def tail(p):
        return sum(math.exp(math.lgamma(trials + 1) - math.lgamma(k + 1)
                            - math.lgamma(trials - k + 1) + k * math.log(p)
                            + (trials - k) * math.log1p(-p)) for k in range(errors + 1))
    if errors >= trials:
        return 1.0
    low, high = errors / trials, 1.0
    for _ in range(60):
        middle = (low + high) / 2
        low, high = (middle, high) if tail(middle) > 1 - confidence else (low, middle)
    return high


def rate_line(name, errors, trials):
    return (f'{name:34s} {errors:6d} / {trials:<6d} {errors / trials:9.2e} '
            f'(95 % upper {upper_bound(errors, trials):.2e})')


def chunks(count, size=CHUNK, skip=0):
    first = skip // size
    return [(first + i, min(size, count - i * size)) for i in range(-(-count // size))]


def figure_detect(args):
    gain = channel_gain(DETECT_ESN0, DETECT_DATA, False, False)
    tasks = [('detect', i, n, gain) for i, n in chunks(args.bursts, skip=args.skip)]
    began = time.time()
    results = run_tasks(detect_chunk, tasks, args.jobs)
    bursts = total(results, 'bursts')
    print(f'UW detection: {bursts} bursts and {bursts} noise windows, Es/N0 {DETECT_ESN0} dB, '
          f'UW {UW_LEN}, W {WINDOW}, THRESHOLD 0x{THRESHOLD:04X} (rho {RHO:.2f}), '
          f'CH_GAIN 0x{gain:04X}, seed {SEED}, {time.time() - began:.0f} s, '
          f'fixed chain {total(results, "fixed_s") / bursts:.3f} s per burst')
    print(rate_line('missed, fixed point', total(results, 'missed'), bursts))
    print(rate_line('missed, float', total(results, 'float_missed'), bursts))
    print(rate_line('start beyond 1/2 symbol, fixed', total(results, 'wrong'), bursts))
    print(rate_line('start beyond 1/2 symbol, float', total(results, 'float_wrong'), bursts))
    print(f'{"largest start error, symbols":34s} fixed {max(r["worst"] for r in results):.3f}, '
          f'float {max(r["float_worst"] for r in results):.3f}')
    print(rate_line('false detections, fixed point', total(results, 'false'), bursts))
    print(rate_line('false detections, float', total(results, 'float_false'), bursts))
    ok = (total(results, 'missed') <= RATE_LIMIT * bursts and total(results, 'wrong') == 0
          and total(results, 'false') <= RATE_LIMIT * bursts)
    print('PASS' if ok else 'FAIL')
    return ok


def figure_slips(args):
    gain = channel_gain(SLIP_ESN0, N_DATA, True, False)
    tasks = [('slips', i, n, gain) for i, n in chunks(args.bursts, skip=args.skip)]
    began = time.time()
    results = run_tasks(slip_chunk, tasks, args.jobs)
    bursts = total(results, 'bursts')
    print(f'Carrier slips: {bursts} bursts, Es/N0 {SLIP_ESN0} dB, {N_DATA} data symbols, '
          f'UW {UW_LEN}, pilots {PILOT_LEN} per {PILOT_PERIOD}, CH_GAIN 0x{gain:04X}, '
          f'seed {SEED}, {time.time() - began:.0f} s, '
          f'fixed chain {total(results, "fixed_s") / bursts:.3f} s per burst')
    for name, prefix in (('fixed point', ''), ('float', 'float_')):
        found = bursts - total(results, prefix + 'no_uw')
        rms = math.degrees(math.sqrt(total(results, prefix + 'sq') / max(found, 1)))
        print(rate_line(f'slipped, {name}', total(results, prefix + 'slips'), bursts)
              + f', no UW {total(results, prefix + "no_uw")}, any symbol beyond 45 deg '
              f'{total(results, prefix + "touched")}, rms error {rms:.2f} deg')
    ok = total(results, 'slips') <= RATE_LIMIT * bursts
    print('PASS' if ok else 'FAIL')
    return ok


def figure_spacing(args):
    """Carrier slips at pilot spacings above the targets' 120 symbols."""
    ok = True
    for period in args.spacings:
        lay = layout(UW_LEN, N_DATA, PILOT_LEN, period)
        gain = channel_gain(SLIP_ESN0, N_DATA, True, False, period)
        tasks = [('spacing', i, n, gain, period) for i, n in chunks(args.bursts, skip=args.skip)]
        began = time.time()
        results = run_tasks(slip_chunk, tasks, args.jobs)
        bursts = total(results, 'bursts')
        print(f'Carrier slips: {bursts} bursts, Es/N0 {SLIP_ESN0} dB, {N_DATA} data symbols, '
              f'UW {UW_LEN}, pilots {PILOT_LEN} per {period} ({lay.blocks} blocks, '
              f'look-ahead {lay.lookahead}), CH_GAIN 0x{gain:04X}, seed {SEED}, '
              f'{time.time() - began:.0f} s')
        labels = (('fixed point', ''), ('float', 'float_'),
                  (f'float, look-ahead {lay.lookahead}', 'spec_'))
        for name, prefix in labels:
            found = bursts - total(results, prefix + 'no_uw')
            rms = math.degrees(math.sqrt(total(results, prefix + 'sq') / max(found, 1)))
            print(rate_line(f'slipped, {name}', total(results, prefix + 'slips'), bursts)
                  + f', no UW {total(results, prefix + "no_uw")}, any symbol beyond 45 deg '
                  f'{total(results, prefix + "touched")}, rms error {rms:.2f} deg')
        met = total(results, 'slips') <= RATE_LIMIT * bursts
        print(f'pilots every {period}: {"PASS" if met else "FAIL"}')
        ok &= met
        sys.stdout.flush()
    print('PASS' if ok else 'FAIL')
    return ok


def crossing(points):
    """Es/N0 where log10(FER) falls through 1e-2 and its standard error, or None."""
    for (x0, e0, n0), (x1, e1, n1) in zip(points, points[1:]):
        f0, f1 = e0 / n0, max(e1, 0.5) / n1
        if f0 > TARGET_FER >= e1 / n1:
            y0, y1, y = math.log10(f0), math.log10(f1), math.log10(TARGET_FER)
            at = x0 + (x1 - x0) * (y0 - y) / (y0 - y1)
            slope = (y0 - y1) / (x1 - x0)
            spread = 0.4343 / math.sqrt(max(1.0, min(e0, e1) + 0.5)) / slope
            return at, spread
    return None


def figure_coded(args):
    kn, _, _, _ = turbo_sizes(K)
    p0, q = pick_arp(kn, np.random.default_rng(SEED))
    points = [round(v, 3) for v in args.points]
    began = time.time()
    curves = {}
    curves['ideal'] = []
    for esn0 in args.ideal_points:
        tasks = [('ideal', i, n, esn0, p0, q) for i, n in chunks(args.ideal_frames, 100)]
        results = run_tasks(ideal_chunk, tasks, args.jobs)
        curves['ideal'].append((esn0, total(results, 'errors'), total(results, 'frames')))
        if total(results, 'errors') <= TARGET_FER * total(results, 'frames'):
            break
    print(f'Coded: K {K}, E {E}, rate 1/3, P0 {p0}, Q {q}, {MAX_ITER} iterations, '
          f'{N_DATA} data symbols, UW {UW_LEN}, pilots {PILOT_LEN} per {PILOT_PERIOD}, '
          f'seed {SEED}')
    print('ideal LLRs: ' + ', '.join(f'{x:+.2f} dB {e}/{n}' for x, e, n in curves['ideal']))
    sys.stdout.flush()

    scenarios = [('alone', False)] + ([('neighbours', True)] if args.neighbours else [])
    for name, adjacent in scenarios:
        gain = channel_gain(points[len(points) // 2], N_DATA, True, adjacent)
        curves[f'fixed {name}'], curves[f'float {name}'] = [], []
        for esn0 in points:
            tasks = [('coded', i, n, gain, esn0, adjacent, p0, q)
                     for i, n in chunks(args.frames)]
            results = run_tasks(coded_chunk, tasks, args.jobs)
            frames = total(results, 'frames')
            text = []
            for prefix, label in (('', 'fixed'), ('float_', 'float')):
                errors = total(results, prefix + 'errors')
                curves[f'{label} {name}'].append((esn0, errors, frames))
                text.append(f'{label} {errors}/{frames} (no UW {total(results, prefix + "no_uw")})')
            seconds = total(results, 'fixed_s') / frames
            print(f'{name} CH_GAIN 0x{gain:04X} Es/N0 {esn0:+.2f} dB: ' + ', '.join(text)
                  + f', fixed chain {seconds:.3f} s per burst, {time.time() - began:.0f} s')
            sys.stdout.flush()

            # a point at or below the target on both curves ends the sweep
            if all(c[-1][1] <= TARGET_FER * c[-1][2] for c in
                   (curves[f'fixed {name}'], curves[f'float {name}'])):
                break

    at = {name: crossing(curve) for name, curve in curves.items()}
    for name, value in at.items():
        text = 'not bracketed' if value is None else f'{value[0]:+.3f} dB (+-{value[1]:.3f})'
        print(f'FER 1e-2 {name:18s} {text}')
    ok = True
    for label in ('fixed', 'float'):
        if at['ideal'] is None or at.get(f'{label} alone') is None:
            ok &= label != 'fixed'
            continue
        loss = at[f'{label} alone'][0] - at['ideal'][0]
        line = f'loss {label:5s} {loss:+.3f} dB (limit {MAX_LOSS_DB})'
        if label == 'fixed':
            ok &= loss <= MAX_LOSS_DB
        if args.neighbours and at.get(f'{label} neighbours') is not None:
            extra = at[f'{label} neighbours'][0] - at[f'{label} alone'][0]
            line += f', neighbours add {extra:+.3f} dB (limit {MAX_EXTRA_DB})'
            if label == 'fixed':
                ok &= extra <= MAX_EXTRA_DB
        elif args.neighbours and label == 'fixed':
            ok = False
        print(line)
    print('PASS' if ok else 'FAIL')
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('figure', choices=('detect', 'slips', 'coded', 'all', 'spacing'),
                        help='all runs detect, slips and coded, and spacing runs alone')
    parser.add_argument('--bursts', type=int, default=None,
                        help=f'bursts of each figure ({BURSTS}) or each spacing '
                        f'({SPACING_BURSTS})')
    parser.add_argument('--spacings', type=int, nargs='+', default=SPACINGS,
                        help='data symbols between pilot blocks for spacing')
    parser.add_argument('--skip', type=int, default=0,
                        help=f'bursts to leave out at the front, a multiple of {CHUNK}, so that '
                        'a long count can be run in parts')
    parser.add_argument('--frames', type=int, default=FRAMES)
    parser.add_argument('--points', type=float, nargs='+',
                        default=[-0.9, -0.8, -0.7, -0.6, -0.5, -0.4, -0.3, -0.2])
    parser.add_argument('--ideal-points', type=float, nargs='+',
                        default=[-1.3, -1.2, -1.1, -1.0, -0.9, -0.8, -0.7, -0.6])
    parser.add_argument('--ideal-frames', type=int, default=FRAMES)
    parser.add_argument('--no-neighbours', dest='neighbours', action='store_false')
    parser.add_argument('--jobs', type=int, default=4)
    args = parser.parse_args()
    if args.skip % CHUNK:
        parser.error(f'--skip must be a multiple of {CHUNK}')
    if args.bursts is None:
        args.bursts = SPACING_BURSTS if args.figure == 'spacing' else BURSTS
    if any(not 16 <= p <= 1024 for p in args.spacings):
        parser.error('--spacings must lie in 16 to 1,024')

    ok = True
    for name, function in (('detect', figure_detect), ('slips', figure_slips),
                           ('coded', figure_coded), ('spacing', figure_spacing)):
        if args.figure == name or args.figure == 'all' and name != 'spacing':
            ok &= function(args)
            sys.stdout.flush()
    return 0 if ok else 1


if __name__ == '__main__':
    sys.exit(main())
