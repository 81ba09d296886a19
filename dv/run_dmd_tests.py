#!/usr/bin/env python3
import argparse
import concurrent.futures
import hashlib
import json
import subprocess
import sys
import threading
from pathlib import Path

import run_tests as suite
from run_tests import read_known

ROOT = Path(__file__).resolve().parents[1]
BUILD = ROOT / 'build' / 'dmd_tb'
CASES = ROOT / 'dv' / 'tests' / 'cases' / 'dmd'
FILELIST = ROOT / 'rtl' / 'wfec_dmd.f'
TB_FILES = ['dv/tb/wfec_tb_pkg.sv', 'dv/tb/wfec_tb_apb_if.sv', 'dv/tb/wfec_tb_apb_pkg.sv',
            'dv/tb/wfec_tb_axi_mem.sv', 'dv/dmd_tb/wfec_dmd_tb_top.sv',
            'dv/dmd_tb/wfec_dmd_tb_cover.sv']
# the engine suite's Verilator options and known-failure list serve both suites
VERILATOR = list(suite.VERILATOR)
TIMEOUT = 900
# Verilator seed of the random initial state, as in the engine suite
SEED = 1
# exit status when every failure is a wall-clock time-out, which the mutant runner never counts as a kill
TIMED_OUT = 124

sys.path.insert(0, str(ROOT / 'dv' / 'model'))
sys.path.insert(0, str(ROOT / 'dv'))


def sources():
    files = [line.strip() for line in FILELIST.read_text().splitlines()
             if line.strip() and not line.strip().startswith(('//', '#'))]
    return files + TB_FILES


def build():
    files = sources()
    missing = [f for f in files if not (ROOT / f).exists()]
    if missing:
        print('build: missing ' + ', '.join(missing))
        return None
    BUILD.mkdir(parents=True, exist_ok=True)
    command = VERILATOR + ['--top-module', 'wfec_dmd_tb_top', '-Mdir', str(BUILD / 'obj'),
                           '-o', 'sim'] + files
    digest = hashlib.sha256(' '.join(command).encode())
    for name in files:
        digest.update((ROOT / name).read_bytes())
    binary = BUILD / 'obj' / 'sim'
    stamp = BUILD / 'stamp'
    if binary.exists() and stamp.exists() and stamp.read_text() == digest.hexdigest():
        return binary
    with open(BUILD / 'build.log', 'w') as handle:
        done = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    if done.returncode != 0 or not binary.exists():
        print(f'build: wfec_dmd_tb_top failed, see {BUILD / "build.log"}')
        return None
    stamp.write_text(digest.hexdigest())
    return binary


def run_case(binary, path, plusargs=()):
    import dmd_case
    name = path.stem
    out = BUILD / name
    out.mkdir(parents=True, exist_ok=True)
    spec = json.loads(path.read_text())

    # a race case is checked from its log against the rules of dv/dmd_race_campaign.py
    race = None
    if 'race' in spec:
        import dmd_race_campaign as race
    try:
        expected = dmd_case.build(race.case_spec(spec) if race else spec, out)
    except Exception as error:  # a case that cannot be built fails
        return name, False, f'case build: {type(error).__name__}: {error}'
    command = [str(binary), '+verilator+rand+reset+2', f'+verilator+seed+{SEED}',
               f'+test={name}', f'+script={out / "script.txt"}',
               f'+max_cycles={expected["max_cycles"]}', *plusargs]
    try:
        done = subprocess.run(command, cwd=out, capture_output=True, text=True,
                              timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return name, False, f'time-out after {TIMEOUT} s'
    (out / 'sim.log').write_text(done.stdout + done.stderr)
    lines = [line for line in done.stdout.splitlines() if line.startswith('RESULT ')]
    if race:
        problems = race.check(spec, expected, out, done.stdout)
        if problems:
            (out / 'compare.log').write_text('\n'.join(problems) + '\n')
            return name, False, f'{len(problems)} race rules broken, first: {problems[0][:200]}'
        return name, True, (lines or ['RESULT PASS'])[0] + ' (race rules)'
    if len(lines) != 1 or not lines[0].startswith('RESULT PASS'):
        errors = [line for line in done.stdout.splitlines() if 'ERROR' in line]
        return name, False, (errors[:1] or lines or ['no RESULT line'])[0][:200]
    problems = dmd_case.compare(expected, out)
    figures = out / 'figures.txt'
    notes = ''.join(f'\n  {line}' for line in figures.read_text().splitlines()) \
        if figures.exists() else ''
    if problems:
        (out / 'compare.log').write_text('\n'.join(problems) + '\n')
        return name, False, f'{len(problems)} mismatches, first: {problems[0][:160]}{notes}'
    return name, True, lines[0] + notes


def main():
    global SEED
    parser = argparse.ArgumentParser()
    parser.add_argument('-j', '--jobs', type=int, default=2)
    parser.add_argument('--seed', type=int, default=SEED,
                        help='Verilator seed for random initial state')
    parser.add_argument('--list', action='store_true')
    parser.add_argument('--fail-fast', action='store_true',
                        help='start no case after the first unlisted failure')
    parser.add_argument('tests', nargs='*')
    args = parser.parse_args()
    SEED = args.seed

    cases = sorted(CASES.glob('*.json'))
    if args.tests:
        cases = [c for c in cases if c.stem in args.tests]
        if len(cases) != len(args.tests):
            print('unknown test among ' + ' '.join(args.tests))
            print('0 passed, 1 failed')
            return 1
    if args.list:
        print('\n'.join(c.stem for c in cases))
        return 0
    if not cases:
        print(f'no cases in {CASES}')
        print('0 passed, 1 failed')
        return 1

    binary = build()
    if binary is None:
        print(f'0 passed, {len(cases)} failed')
        return 1

    known = read_known()
    stop = threading.Event()

    def start(case):
        if stop.is_set():
            return case.stem, None, 'stopped after a failure'
        name, ok, text = run_case(binary, case)
        if args.fail_fast and not ok and name not in known:
            stop.set()
        return name, ok, text

    passes = fails = expected_fails = not_run = timeouts = 0
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for name, ok, text in pool.map(start, cases):
            if ok is None:
                not_run += 1
                print(f'NOT RUN {name}: {text}')
            elif ok:
                passes += 1
                print(f'PASS {name}: {text}')
                if name in known:
                    print(f'  {name} is listed as a known failure and now passes')
            elif name in known:
                expected_fails += 1
                print(f'KNOWN FAIL {name}: {text} ({known[name]})')
            else:
                fails += 1
                timeouts += text.startswith('time-out')
                print(f'FAIL {name}: {text}')
    if expected_fails:
        print(f'{expected_fails} known failures, listed in {suite.KNOWN.relative_to(ROOT)}')
    if not_run:
        print(f'{passes} passed, {fails} failed, {not_run} not run')
    else:
        print(f'{passes} passed, {fails} failed')
    if fails and fails == timeouts:
        return TIMED_OUT
    return 0 if fails == 0 and not not_run else 1


if __name__ == '__main__':
    sys.exit(main())
