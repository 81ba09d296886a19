#!/usr/bin/env python3
import argparse
import collections
import fnmatch
import json
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / 'dv'))
import run_tests as suite  # noqa: E402
import run_dmd_tests as dmd  # noqa: E402

TARGET = 90.0
WAIVERS = ROOT / 'rtl' / 'lint' / 'coverage_waivers.txt'
DOC = ROOT / 'doc' / 'coverage.rst'
UNITS = ROOT / 'dv' / 'unit'

# cases whose jobs or noise come from the case seed, run again with the next seed
RANDOM_CASES = ['tc_random_k', 'tc_random_draw']
SECOND_SEED = 2

POINT = re.compile(r"^C '(.*)' (\d+)$")
DAT_OTHER = re.compile(r'^(#.*|)$')
INFO_RECORD = re.compile(r'^(TN|SF|FN|FNDA|FNF|FNH|DA|BRDA|BRF|BRH|LF|LH):.*$'
                         r'|^end_of_record$')
BLOCK_END = [(re.compile(r'\s*`ifn?def\b'), re.compile(r'\s*`endif\b')),
             (re.compile(r'\s*function\b'), re.compile(r'\s*endfunction\b'))]
SECTIONS = ['files', 'waivers', 'lines never run', 'branch arms never taken',
            'functional points']


def read_waivers():
    waivers = []
    for number, line in enumerate(WAIVERS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith('#'):
            continue
        fields = [field.strip() for field in line.split('|')]
        if len(fields) != 3 or not all(fields):
            raise SystemExit(f'{WAIVERS.name}:{number}: want file | pattern | reason')
        waivers.append({'glob': fields[0], 'text': re.compile(fields[1]),
                        'line': number, 'points': 0, 'ran': 0})
    return waivers


def block_end(source, index):
    # a matched `ifdef, `ifndef or function line takes its whole block
    for start, end in BLOCK_END:
        if not start.match(source[index]):
            continue
        depth = 0
        for last in range(index, len(source)):
            depth += bool(start.match(source[last]))
            depth -= bool(end.match(source[last]))
            if depth == 0:
                return last
    return index


def waived_lines(waivers, name):
    source = (ROOT / name).read_text().splitlines()
    lines = {}
    for waiver in waivers:
        if not fnmatch.fnmatch(name, waiver['glob']):
            continue
        for index, text in enumerate(source):
            if waiver['text'].search(text):
                for number in range(index + 1, block_end(source, index) + 2):
                    lines[number] = waiver
    return lines


def relative(name):
    # unit scripts name sources by absolute path, the suite by path from the root
    path = Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(ROOT))
        except ValueError:
            return name
    return name


def split_point(text):
    return dict(item.split('\x02', 1) for item in text.split('\x01')[1:])


def join_point(point):
    return ''.join(f'\x01{key}\x02{value}' for key, value in point.items())


def point_name(point):
    if point.get('t') == 'covergroup':
        return point.get('h', '')
    return f'{Path(point.get("f", "")).stem}.{point.get("o", "")}'


def filter_points(merged, rtl_dat, waivers, problems):
    cache = {}
    kept = []
    branches = collections.defaultdict(lambda: collections.defaultdict(int))
    functional = {}
    for number, line in enumerate(merged.read_text(errors='replace').splitlines(), 1):
        match = POINT.match(line)
        if not match:
            if DAT_OTHER.match(line):
                kept.append(line)
            else:
                problems.append(f'{merged.name}:{number} does not parse: {line[:60]!r}')
            continue
        try:
            point = split_point(match.group(1))
        except ValueError:
            problems.append(f'{merged.name}:{number} has a malformed point')
            continue
        count = int(match.group(2))
        name = relative(point.get('f', ''))
        point['f'] = name

        # cover properties and covergroup bins from rtl/ and dv/, all instances merged
        if point.get('t') in ('user', 'covergroup'):
            if name.startswith(('rtl/', 'dv/')):
                line_number = int(re.match(r'\d+', point.get('l', '0')).group())
                key = (name, point_name(point), line_number)
                entry = functional.setdefault(key, [line_number, 0])
                entry[1] += count
            continue

        if not name.startswith('rtl/'):
            continue
        if name not in cache:
            cache[name] = waived_lines(waivers, name)

        # both arms of an if carry the line of the if, so a point is placed
        # at the first line of its span (S) where it has one
        place = int(re.match(r'\d+', point.get('S') or point.get('l', '0')).group())
        waiver = cache[name].get(place)
        if waiver is not None:
            waiver['points'] += 1
            waiver['ran'] += count > 0
            continue
        kept.append(f"C '{join_point(point)}' {count}")

        # instances of one module share a point
        if point.get('t') == 'branch':
            branches[name][(point['l'], point['n'], point['o'])] += count
    rtl_dat.write_text('\n'.join(kept) + '\n')
    return branches, functional


def read_info(info, problems):
    files = {}
    name = None
    for number, line in enumerate(info.read_text().splitlines(), 1):
        if not INFO_RECORD.match(line):
            problems.append(f'{info.name}:{number} does not parse: {line[:60]!r}')
            continue
        if line.startswith('SF:'):
            name = str(Path(line[3:]).resolve().relative_to(ROOT))
            files.setdefault(name, {})
        elif line.startswith('DA:') and name:
            number, count = (int(value) for value in line[3:].split(',')[:2])
            files[name][number] = max(files[name].get(number, 0), count)
    return files


def read_explained():
    # point names in double back quotes in the section on unhit points
    text = DOC.read_text() if DOC.exists() else ''
    match = re.search(r'^Unhit cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n|\Z)',
                      text, re.S | re.M)
    if not match:
        return None
    return set(re.findall(r'``([\w.\[\]]+)``', match.group(1)))


def regions(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and number <= spans[-1][1] + 3:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ', '.join(f'{a}' if a == b else f'{a}-{b}' for a, b in spans)


def percent(hit, total):
    return f'{100.0 * hit / total:.1f}' if total else '-'


def instrument(build, jobs):
    suite.BUILD = build
    flags = list(suite.VERILATOR)
    flags[flags.index('--build-jobs') + 1] = str(jobs)

    # testbench code carries no line points, but its covergroups still count
    control = build / 'coverage.vlt'
    control.write_text('`verilator_config\ncoverage_off -file "*dv/tb/*"\n'
                       'coverage_off -file "*dv/dmd_tb/*"\n')

    # compile at -O1 because the testbench's main coroutine is one function
    # of several megabytes, which gcc -Os takes over half an hour to compile
    suite.VERILATOR = flags + ['--coverage-line', '--coverage-user',
                               '-MAKEFLAGS', 'OPT_FAST=-O1', str(control)]
    simulate = suite.simulate

    # every run writes its own data file next to its log
    def simulate_with_coverage(binary, args, log, timeout):
        data = Path(log).with_suffix('.dat')
        return simulate(binary, args + [f'+verilator+coverage+file+{data}'],
                        log, timeout)

    suite.simulate = simulate_with_coverage

    # the demodulator's testbench, built the same way in a folder of its own
    dmd.BUILD = build / 'dmd_tb'
    dmd.VERILATOR = list(dmd.VERILATOR) + ['--coverage-line', '--coverage-user',
                                           str(control)]
    dmd.VERILATOR[dmd.VERILATOR.index('--build-jobs') + 1] = str(jobs)


def run_dmd_case(binary, path, build):
    started = time.monotonic()
    data = build / f'{path.stem}.dat'
    _, passed, detail = dmd.run_case(binary, path,
                                     [f'+verilator+coverage+file+{data}'])
    seconds = time.monotonic() - started
    return ('PASS', '', seconds) if passed else ('FAIL', detail, seconds)


def run_second_seed(name, binaries, timeout):
    # the case again with the next scenario seed and Verilator seed
    started = time.monotonic()
    case = json.loads((suite.CASES / f'{name}.json').read_text())
    case['seed'] = int(str(case.get('seed', 1)), 0) + 1
    run = f'{name}_seed{SECOND_SEED}'
    path = suite.BUILD / f'{run}.json'
    path.write_text(json.dumps(case))
    scn = suite.BUILD / f'{run}.scn'
    done = subprocess.run([sys.executable, str(suite.GENERATOR), str(path), '-o',
                           str(scn)], cwd=ROOT, capture_output=True, text=True)
    if done.returncode != 0:
        lines = (done.stderr or done.stdout).strip().splitlines()
        return 'GENFAIL', lines[-1] if lines else 'generator failed', 0.0
    status, detail, _ = suite.simulate(
        binaries[0], ['+verilator+rand+reset+2', f'+verilator+seed+{SECOND_SEED}',
                      '+test=scenario', f'+scn={scn}'],
        suite.BUILD / f'{run}.log', timeout)
    return status, detail, time.monotonic() - started


def run_unit(script, build, timeout):
    # a unit script takes WFEC_COVERAGE as the data file of an instrumented run
    started = time.monotonic()
    data = build / f'unit_{script.parent.name}.dat'
    log = build / f'unit_{script.parent.name}.log'
    data.unlink(missing_ok=True)
    env = {**os.environ, 'WFEC_COVERAGE': str(data)}
    try:
        with open(log, 'w') as handle:
            done = subprocess.run(['bash', str(script)], cwd=ROOT, env=env,
                                  stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout)
    except subprocess.TimeoutExpired:
        return 'TIMEOUT', f'no result after {timeout} s', time.monotonic() - started
    seconds = time.monotonic() - started
    if done.returncode != 0:
        return 'FAIL', f'exit {done.returncode}, see {log}', seconds
    if not data.exists():
        return 'NODATA', f'left no {data.name}, so the script lacks the WFEC_COVERAGE option', seconds
    return 'PASS', '', seconds


def main():
    parser = argparse.ArgumentParser(
        description='Line, branch and functional coverage of the RTL.')
    parser.add_argument('-j', '--jobs', type=int, default=3,
                        help='build jobs and parallel simulations (default 3)')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--timeout', type=int, default=suite.DEFAULT_TIMEOUT,
                        help='seconds per test')
    parser.add_argument('--build', type=Path, default=ROOT / 'build' / 'cov')
    parser.add_argument('--report', action='store_true',
                        help='report on the data files of the last run only')
    args = parser.parse_args()
    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    started = time.monotonic()
    instrument(build, args.jobs)
    waivers = read_waivers()
    problems = []

    # both testbenches build side by side
    dmd.TIMEOUT = args.timeout
    if not args.report:
        with suite.concurrent.futures.ThreadPoolExecutor(2) as pool:
            engine, demodulator = pool.submit(suite.build), pool.submit(dmd.build)
            binaries, dmd_binary = engine.result(), demodulator.result()
        if binaries[0] is None or dmd_binary is None:
            return 1
    built = time.monotonic()
    print(f'build: {built - started:.0f} s', flush=True)

    # every suite test, the random cases again with a second seed, the
    # demodulator's cases, the unit testbenches
    tests = suite.all_tests()
    dmd_cases = sorted(dmd.CASES.glob('*.json'))
    known = suite.read_known()
    second = [name for name in RANDOM_CASES if name in tests]
    problems += [f'random case {name} is missing' for name in RANDOM_CASES
                 if name not in tests]
    units = sorted(UNITS.glob('*/run.sh'))
    runs = tests + [f'{name}_seed{SECOND_SEED}' for name in second] + \
        [path.stem for path in dmd_cases] + \
        [f'unit_{script.parent.name}' for script in units]
    results = {}
    verdicts = build / 'results.json'
    if args.report:
        saved = json.loads(verdicts.read_text()) if verdicts.exists() else {}
        for name in runs:
            results[name] = tuple(saved.get(name, ('MISSING', 'no result saved', 0.0)))
    else:
        for name in runs:
            (build / f'{name}.dat').unlink(missing_ok=True)
    with suite.concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        if args.report:
            tests, second, dmd_cases, units = [], [], [], []
        futures = {pool.submit(suite.run_test, name, binaries, args.seed,
                               args.timeout): name for name in tests}
        futures.update({pool.submit(run_second_seed, name, binaries, args.timeout):
                        f'{name}_seed{SECOND_SEED}' for name in second})
        futures.update({pool.submit(run_dmd_case, dmd_binary, path, build):
                        path.stem for path in dmd_cases})
        futures.update({pool.submit(run_unit, script, build, args.timeout):
                        f'unit_{script.parent.name}' for script in units})
        for future in suite.concurrent.futures.as_completed(futures):
            name = futures[future]
            results[name] = future.result()
            suite.report(name, results[name], known)
    print(f'runs: {time.monotonic() - built:.0f} s', flush=True)
    if not args.report:
        verdicts.write_text(json.dumps(results, indent=1))

    # data of passing runs only
    data = []
    for name in runs:
        path = build / f'{name}.dat'
        if results[name][0] != 'PASS':
            problems.append(f'{name}: {results[name][0]} {results[name][1]}, left out')
        elif not path.exists():
            problems.append(f'{path.name} is missing')
        else:
            data.append(str(path))
    if not data:
        print('coverage: no data file')
        return 1

    # merge, then keep the rtl points that no waiver takes
    merged = build / 'merged.dat'
    rtl_dat = build / 'rtl.dat'
    info = build / 'rtl.info'
    annotated = build / 'annotated'
    subprocess.run(['verilator_coverage', '--write', str(merged)] + data,
                   cwd=ROOT, check=True)
    branches, functional = filter_points(merged, rtl_dat, waivers, problems)
    subprocess.run(['verilator_coverage', '--write-info', str(info),
                    str(rtl_dat)], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(['verilator_coverage', '--annotate', str(annotated),
                    '--annotate-min', '1', str(rtl_dat)], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    printed = []

    # figures per file
    files = read_info(info, problems)
    totals = [0, 0, 0, 0]
    printed.append('files')
    print(f'{"file":<26} {"lines":>6} {"hit":>6} {"line %":>7} '
          f'{"branches":>9} {"hit":>6} {"branch %":>9}')
    for name in sorted(files):
        counts = [len(files[name]),
                  sum(1 for count in files[name].values() if count),
                  len(branches[name]),
                  sum(1 for count in branches[name].values() if count)]
        totals = [a + b for a, b in zip(totals, counts)]
        print(f'{name:<26} {counts[0]:>6} {counts[1]:>6} '
              f'{percent(counts[1], counts[0]):>7} {counts[2]:>9} '
              f'{counts[3]:>6} {percent(counts[3], counts[2]):>9}')
    print(f'{"total":<26} {totals[0]:>6} {totals[1]:>6} '
          f'{percent(totals[1], totals[0]):>7} {totals[2]:>9} '
          f'{totals[3]:>6} {percent(totals[3], totals[2]):>9}')

    # waivers
    printed.append('waivers')
    for waiver in waivers:
        print(f'waiver {WAIVERS.name}:{waiver["line"]}: {waiver["points"]} '
              f'points, {waiver["ran"]} of them ran')
        if not waiver['points']:
            problems.append(f'{WAIVERS.name}:{waiver["line"]} matches no point')

    # both figures are held to the target
    for what, hit, total in (('line', totals[1], totals[0]),
                             ('branch', totals[3], totals[2])):
        if not total:
            problems.append(f'no {what} points in rtl/')
        elif 100.0 * hit / total < TARGET:
            problems.append(f'{what} coverage {100.0 * hit / total:.1f}% is below '
                            f'{TARGET:.0f}%')

    # what drives a miss
    printed.append('lines never run')
    print(f'lines never run, annotated in {annotated}:')
    for name in sorted(files):
        missed = [number for number, count in files[name].items() if not count]
        if missed:
            print(f'  {name} ({len(missed)}): {regions(missed)}')
    printed.append('branch arms never taken')
    print('branch arms never taken:')
    for name in sorted(branches):
        missed = sorted({(int(line), arm) for (line, _, arm), count
                         in branches[name].items() if not count})
        if missed:
            print(f'  {name}: ' + ', '.join(f'{line} {arm}' for line, arm in missed))

    # every cover property and covergroup bin, hit or unhit
    printed.append('functional points')
    explained = read_explained()
    if explained is None:
        problems.append(f'{DOC.name} has no section "Unhit cover points"')
        explained = set()
    hit = sum(1 for _, count in functional.values() if count)
    print(f'functional points: {hit} of {len(functional)} hit')
    for (name, point, _), (line, count) in sorted(functional.items()):
        state = 'hit  ' if count else 'UNHIT'
        print(f'  {state} {count:>9}  {point}  ({name}:{line})')
        if not count and point not in explained:
            problems.append(f'unhit point {point} has no reason in {DOC.name}')
    if not functional:
        problems.append('no cover property or covergroup bin in the data')
    for point in sorted(explained):
        if any(name == point and count for (_, name, _), (_, count) in functional.items()):
            print(f'  note: {point} is listed as unhit in {DOC.name} but was hit')

    missing = [section for section in SECTIONS if section not in printed]
    problems += [f'report section "{section}" is missing' for section in missing]
    print(f'coverage: {time.monotonic() - started:.0f} s in all')
    for problem in problems:
        print(f'coverage: {problem}')
    return 1 if problems else 0


if __name__ == '__main__':
    sys.exit(main())
