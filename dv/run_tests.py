#!/usr/bin/env python3
import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
BUILD = ROOT / 'build' / 'tb'
CASES = ROOT / 'dv' / 'tests' / 'cases'
KNOWN = ROOT / 'dv' / 'tests' / 'known_failures.txt'
GENERATOR = ROOT / 'dv' / 'model' / 'gen_scenario.py'
FILELIST = ROOT / 'rtl' / 'wfec.f'
# cases with a race key have timed events and are checked from the log
RACE = ROOT / 'dv' / 'race_campaign.py'

TB_DIR = ROOT / 'dv' / 'tb'
# wfec_tb_cover.sv joins the build once it is there
TB_FILES = ['dv/tb/wfec_tb_pkg.sv', 'dv/tb/wfec_tb_apb_if.sv',
            'dv/tb/wfec_tb_apb_pkg.sv', 'dv/tb/wfec_tb_axi_mem.sv',
            'dv/tb/wfec_tb_runner.sv', 'dv/tb/wfec_tb_directed.sv',
            'dv/tb/wfec_tb_err.sv', 'dv/tb/wfec_tb_top.sv']
OPTIONAL_TB_FILES = ['dv/tb/wfec_tb_cover.sv']
SELFTEST_FILES = ['rtl/wfec_pkg.sv', 'dv/tb/wfec_tb_pkg.sv',
                  'dv/tb/wfec_tb_axi_mem.sv', 'dv/tb/wfec_tb_selftest.sv']
# -O1 compiles in less time than Verilator's default -Os, and its simulations
# run no slower; split functions keep any one compile short
VERILATOR = ['verilator', '--binary', '--timing', '--assert', '-Wno-fatal',
             '-Wno-WIDTHEXPAND', '-Wno-WIDTHTRUNC', '--timescale', '1ns/1ps',
             '+incdir+dv/tb', '--build-jobs', str(min(8, os.cpu_count() or 2)),
             '--output-split-cfuncs', '2000',
             '-MAKEFLAGS', 'OPT_FAST=-O1 OPT_GLOBAL=-O1']
SCENARIO_SOURCE = None

BUILTIN = ['builtin_regs', 'builtin_ring', 'builtin_irq', 'builtin_fatal',
           'builtin_reset', 'builtin_admit']

# error tests take their jobs and expected results from this case
ERROR_TESTS = ['builtin_err_bus', 'builtin_err_illegal', 'builtin_err_parity',
               'builtin_err_wdog', 'builtin_err_wdog_pause', 'builtin_err_abort',
               'builtin_err_abort_full', 'builtin_err_abort_miss',
               'builtin_err_small_ring', 'builtin_err_hang', 'builtin_err_fatal',
               'builtin_err_inject_cpl', 'builtin_err_inject_hwr',
               'builtin_err_held_parity', 'builtin_err_inject_reads',
               'builtin_err_slow_fetch', 'builtin_err_harq_stop',
               'builtin_err_out_stop', 'builtin_err_out_stop_short',
               'builtin_err_out_inject_stop', 'builtin_err_harq_write_stop',
               'builtin_err_abort_wb_wait', 'builtin_err_abort_load_end',
               'builtin_err_first', 'builtin_err_drain_start', 'builtin_err_vit_stop',
               'builtin_err_tail_withdraw', 'builtin_err_vit_parity_stop',
               'builtin_err_enc_parity_stop', 'builtin_err_hard_parity_stop']
ERROR_CATALOG = 'err_jobs'

# stops and write errors, with their jobs from this case
STOP_TESTS = ['builtin_err_stop_wb_stall', 'builtin_err_stop_wb_late_b',
              'builtin_err_load_stop_bus', 'builtin_err_load_stop_other',
              'builtin_err_write_stop_out', 'builtin_err_write_stop_harq',
              'builtin_err_write_stop_par', 'builtin_err_write_stop_cpl',
              'builtin_err_first_load', 'builtin_err_first_write',
              'builtin_err_first_harq_read', 'builtin_err_drain_timer',
              'builtin_err_tail_race', 'builtin_err_drain_stop',
              'builtin_err_search_stop']
STOP_CATALOG = 'err_stops'

# scenario tests run again with a reset in mid-traffic, then from the start
VARIANTS = {
    'reset_mid_traffic': ('tc_b2b_halves', ['+reset_at=2500']),
    'reset_during_load': ('tc_k4096', ['+reset_at=300']),
}


DEFAULT_TIMEOUT = 900
RESULT = re.compile(r'^RESULT (PASS|FAIL) ')
# --fail-fast stops on these, as the mutant runner kills on them
STOPPING = {'FAIL', 'CRASH'}
NOT_RUN = 'NOT RUN'


def read_known():
    known = {}
    if not KNOWN.exists():
        return known
    for line in KNOWN.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith('#'):
            continue
        name, _, reason = line.partition(' ')
        known[name] = reason.strip() or 'no reason given'
    return known


def rtl_files():
    files = []
    for line in FILELIST.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith('//') and not line.startswith('#'):
            files.append(line)
    return files


def build_one(name, top, sources, extra):
    out = BUILD / name
    out.mkdir(parents=True, exist_ok=True)
    binary = out / name
    command = VERILATOR + extra + ['--top-module', top, '-Mdir', str(out),
                                   '-o', name] + sources

    # skip verilating when no source and no option changed
    jobs = command.index('--build-jobs')
    digest = hashlib.sha256(' '.join(command[:jobs] + command[jobs + 2:]).encode())
    for path in sorted((ROOT / 'rtl').glob('*')) + sorted(TB_DIR.glob('*.svh')) + \
            [ROOT / s for s in sources]:
        if path.is_file():
            digest.update(path.name.encode())
            digest.update(path.read_bytes())
    stamp = out / 'stamp'
    if binary.exists() and stamp.exists() and \
            stamp.read_text() == digest.hexdigest():
        return binary, None
    log = out / 'build.log'
    with open(log, 'w') as handle:
        done = subprocess.run(command, cwd=ROOT, stdout=handle,
                              stderr=subprocess.STDOUT)
    if done.returncode != 0 or not binary.exists():
        return None, log
    stamp.write_text(digest.hexdigest())
    return binary, None


def build(selftest_needed=True):
    missing = [f for f in rtl_files() + TB_FILES + SELFTEST_FILES
               if not (ROOT / f).exists()]
    if missing:
        print('build: missing ' + ', '.join(missing))
        return None, None
    # modules that the file list does not name yet are found by file name
    tb_files = TB_FILES[:-1] + [f for f in OPTIONAL_TB_FILES if (ROOT / f).exists()] + \
        TB_FILES[-1:]
    tb, log = build_one('wfec_tb', 'wfec_tb_top', rtl_files() + tb_files,
                        ['-y', 'rtl'])
    if tb is None:
        print(f'build: wfec_tb failed, see {log}')
        return None, None
    if not selftest_needed:
        return tb, None
    selftest, log = build_one('wfec_tb_selftest', 'wfec_tb_selftest',
                              SELFTEST_FILES, [])
    if selftest is None:
        print(f'build: wfec_tb_selftest failed, see {log}')
        return None, None
    return tb, selftest


def first_error(text):
    for line in text.splitlines():
        if 'ERROR' in line or '%Error' in line or 'Assertion failed' in line:
            return line.strip()[:200]
    return ''


def simulate(binary, args, log, timeout):
    start = time.monotonic()
    try:
        with open(log, 'w') as handle:
            done = subprocess.run([str(binary)] + args, cwd=BUILD,
                                  stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout)
    except subprocess.TimeoutExpired:
        return 'TIMEOUT', f'no result after {timeout} s', time.monotonic() - start
    seconds = time.monotonic() - start
    text = Path(log).read_text(errors='replace')
    verdicts = [m.group(1) for m in map(RESULT.match, text.splitlines()) if m]
    if not verdicts:
        if 'Assertion failed' in text:
            return 'FAIL', first_error(text), seconds
        return 'CRASH', f'exit {done.returncode}, no result line. ' + \
            first_error(text), seconds
    if verdicts[-1] == 'PASS' and done.returncode == 0:
        return 'PASS', '', seconds
    result_line = [l for l in text.splitlines() if RESULT.match(l)][-1]
    detail = first_error(text) or result_line
    return 'FAIL', detail, seconds


SCENARIOS = {}
SCENARIO_LOCK = threading.Lock()


# every case is generated once per run; tests that share it read the same file
def scenario(case):
    with SCENARIO_LOCK:
        if case not in SCENARIOS:
            SCENARIOS[case] = (threading.Lock(), [])
        lock, result = SCENARIOS[case]
    with lock:
        if not result:
            result.append(generate(case))
    return result[0]


def generate(case):
    if SCENARIO_SOURCE and (SCENARIO_SOURCE / f'{case}.scn').exists():
        return SCENARIO_SOURCE / f'{case}.scn', None, None
    path = CASES / f'{case}.json'
    if not path.exists():
        return None, 'MISSING', f'no case file {path.relative_to(ROOT)}'
    if not GENERATOR.exists():
        return None, 'MISSING', f'no generator {GENERATOR.relative_to(ROOT)}'
    out = BUILD / f'{case}.scn'
    generator = [str(RACE), 'gen'] if is_race(case) else [str(GENERATOR)]
    done = subprocess.run([sys.executable] + generator + [str(path), '-o',
                                                          str(out)],
                          cwd=ROOT, capture_output=True, text=True)
    if done.returncode != 0 or not out.exists():
        lines = (done.stderr or done.stdout).strip().splitlines()
        return None, 'GENFAIL', lines[-1] if lines else 'generator failed'
    return out, None, None


def is_race(case):
    path = CASES / f'{case}.json'
    return path.exists() and 'race' in json.loads(path.read_text())


def check_race(case, log):
    done = subprocess.run([sys.executable, str(RACE), 'check',
                           str(CASES / f'{case}.json'), str(log)],
                          cwd=ROOT, capture_output=True, text=True)
    if done.returncode == 0:
        return 'PASS', ''
    lines = (done.stdout + done.stderr).strip().splitlines()
    return 'FAIL', lines[0][:200] if lines else 'race check failed'


def run_test(name, binaries, seed, timeout):
    tb, selftest = binaries
    common = ['+verilator+rand+reset+2', f'+verilator+seed+{seed}']
    log = BUILD / f'{name}.log'
    if name == 'tb_selftest':
        return simulate(selftest, common, log, timeout)
    if name in BUILTIN:
        return simulate(tb, common + [f'+test={name}'], log, timeout)
    if name in ERROR_TESTS or name in STOP_TESTS:
        started = time.monotonic()
        scn, status, detail = scenario(
            STOP_CATALOG if name in STOP_TESTS else ERROR_CATALOG)
        if scn is None:
            return status, detail, time.monotonic() - started
        status, detail, _ = simulate(
            tb, common + [f'+test={name}', f'+scn={scn}'], log, timeout)
        return status, detail, time.monotonic() - started
    case, extra = VARIANTS.get(name, (name, []))
    started = time.monotonic()
    scn, status, detail = scenario(case)
    if scn is None:
        return status, detail, time.monotonic() - started
    status, detail, _ = simulate(
        tb, common + ['+test=scenario', f'+scn={scn}'] + extra, log, timeout)
    if status == 'PASS' and is_race(case):
        status, detail = check_race(case, log)
    return status, detail, time.monotonic() - started


def all_tests():
    cases = sorted(p.stem for p in CASES.glob('*.json'))
    return ['tb_selftest'] + BUILTIN + ERROR_TESTS + STOP_TESTS + cases + \
        sorted(VARIANTS)


def main():
    global BUILD, SCENARIO_SOURCE
    parser = argparse.ArgumentParser(
        description='Build the Verilator testbench and run the test suite.')
    parser.add_argument('tests', nargs='*', help='tests to run (default all)')
    parser.add_argument('-j', '--jobs', type=int, default=2,
                        help='parallel simulations (default 2)')
    parser.add_argument('--seed', type=int, default=1,
                        help='Verilator seed for random initial state')
    parser.add_argument('--timeout', type=int, default=DEFAULT_TIMEOUT,
                        help='seconds per test')
    parser.add_argument('--build-jobs', type=int,
                        help='C++ compile jobs (default the cores, at most 8)')
    parser.add_argument('--scenarios', type=Path,
                        help='take generated scenarios from this build folder')
    parser.add_argument('--list', action='store_true', help='list the tests')
    parser.add_argument('--fail-fast', action='store_true',
                        help='start no test after the first unlisted FAIL or CRASH')
    parser.add_argument('--results', type=Path,
                        help='write every test status to this JSON file')
    parser.add_argument('--build', type=Path, default=BUILD,
                        help='build and log folder (default build/tb)')
    args = parser.parse_args()
    BUILD = args.build.resolve()
    if args.build_jobs:
        VERILATOR[VERILATOR.index('--build-jobs') + 1] = str(args.build_jobs)
    if args.scenarios:
        SCENARIO_SOURCE = args.scenarios.resolve()

    known_tests = all_tests()
    if args.list:
        print('\n'.join(known_tests))
        return 0
    tests = args.tests or known_tests
    unknown = [t for t in tests if t not in known_tests]

    BUILD.mkdir(parents=True, exist_ok=True)
    binaries = build('tb_selftest' in tests)
    known = read_known()
    results = {}
    if binaries[0] is None:
        for name in tests:
            results[name] = ('CRASH', 'testbench did not build', 0.0)
    else:
        runnable = [t for t in tests if t not in unknown]
        stop = threading.Event()

        # tests run in the order given, and after a stop the rest are marked, not run
        def start(name):
            if stop.is_set():
                return NOT_RUN, 'stopped after a failure', 0.0
            result = run_test(name, binaries, args.seed, args.timeout)
            if args.fail_fast and result[0] in STOPPING and name not in known:
                stop.set()
            return result

        with concurrent.futures.ThreadPoolExecutor(max(1, args.jobs)) as pool:
            futures = {pool.submit(start, name): name for name in runnable}
            for future in concurrent.futures.as_completed(futures):
                name = futures[future]
                results[name] = future.result()
                report(name, results[name], known)
    for name in unknown:
        results[name] = ('MISSING', 'no such test', 0.0)
        report(name, results[name], known)

    if args.results:
        args.results.write_text(json.dumps({
            'built': binaries[0] is not None,
            'tests': {name: status for name, (status, _, _) in results.items()}},
            indent=1) + '\n')
    passed = sum(1 for status, _, _ in results.values() if status == 'PASS')
    skipped = sum(1 for status, _, _ in results.values() if status == NOT_RUN)
    failed = len(results) - passed - skipped
    unlisted = [n for n, (status, _, _) in results.items()
                if status != 'PASS' and (n not in known or status == NOT_RUN)]
    if skipped:
        print(f'{passed} passed, {failed} failed, {skipped} not run')
    else:
        print(f'{passed} passed, {failed} failed')
    return 1 if unlisted or binaries[0] is None else 0


def report(name, result, known):
    status, detail, seconds = result
    if status == 'PASS' and name in known:
        line = f'PASS   {name} ({seconds:.1f} s), listed as a known failure ' \
            'but passes now'
    elif status == 'PASS':
        line = f'PASS   {name} ({seconds:.1f} s)'
    elif status == NOT_RUN:
        line = f'{status} {name}: {detail}'
    elif name in known:
        line = f'KNOWN  {name} ({status}: {detail}) [{known[name]}]'
    else:
        line = f'{status:<6} {name} ({seconds:.1f} s): {detail}'
    print(line, flush=True)


if __name__ == '__main__':
    sys.exit(main())
