#!/usr/bin/env python3
import argparse
import collections
import fnmatch
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT / 'dv'))
import run_tests as suite  # noqa: E402

TARGET = 90.0
WAIVERS = ROOT / 'rtl' / 'lint' / 'coverage_waivers.txt'
POINT = re.compile(r"^C '(.*)' (\d+)$")
BLOCK_END = [(re.compile(r'\s*`ifn?def\b'), re.compile(r'\s*`endif\b')),
             (re.compile(r'\s*function\b'), re.compile(r'\s*endfunction\b'))]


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


def filter_points(merged, rtl_dat, waivers):
    cache = {}
    kept = []
    branches = collections.defaultdict(lambda: collections.defaultdict(int))
    for line in merged.read_text(errors='replace').splitlines():
        match = POINT.match(line)
        if not match:
            kept.append(line)
            continue
        point = dict(item.split('\x02', 1)
                     for item in match.group(1).split('\x01')[1:])
        count = int(match.group(2))
        name = point.get('f', '')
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
        kept.append(line)

        # instances of one module share a point
        if point.get('t') == 'branch':
            branches[name][(point['l'], point['n'], point['o'])] += count
    rtl_dat.write_text('\n'.join(kept) + '\n')
    return branches


def read_info(info):
    files = {}
    name = None
    for line in info.read_text().splitlines():
        if line.startswith('SF:'):
            name = str(Path(line[3:]).resolve().relative_to(ROOT))
            files.setdefault(name, {})
        elif line.startswith('DA:') and name:
            number, count = (int(value) for value in line[3:].split(',')[:2])
            files[name][number] = max(files[name].get(number, 0), count)
    return files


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

    # testbench code carries no points
    control = build / 'coverage.vlt'
    control.write_text('`verilator_config\ncoverage_off -file "*dv/tb/*"\n')

    # compile at -O1 because the testbench's main coroutine is one function
    # of several megabytes, which gcc -Os takes over half an hour to compile
    suite.VERILATOR = flags + ['--coverage-line', '-MAKEFLAGS', 'OPT_FAST=-O1',
                               str(control)]
    simulate = suite.simulate

    # every run writes its own data file next to its log
    def simulate_with_coverage(binary, args, log, timeout):
        data = Path(log).with_suffix('.dat')
        return simulate(binary, args + [f'+verilator+coverage+file+{data}'],
                        log, timeout)

    suite.simulate = simulate_with_coverage


def main():
    parser = argparse.ArgumentParser(
        description='Line coverage of the RTL under the top-level testbench.')
    parser.add_argument('-j', '--jobs', type=int, default=3,
                        help='build jobs and parallel simulations (default 3)')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--timeout', type=int, default=suite.DEFAULT_TIMEOUT,
                        help='seconds per test')
    parser.add_argument('--build', type=Path, default=ROOT / 'build' / 'cov')
    args = parser.parse_args()
    build = args.build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    started = time.monotonic()
    instrument(build, args.jobs)
    waivers = read_waivers()

    # build
    binaries = suite.build()
    if binaries[0] is None:
        return 1
    built = time.monotonic()
    print(f'build: {built - started:.0f} s', flush=True)

    # run every test
    tests = suite.all_tests()
    known = suite.read_known()
    for name in tests:
        (build / f'{name}.dat').unlink(missing_ok=True)
    results = {}
    with suite.concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {pool.submit(suite.run_test, name, binaries, args.seed,
                               args.timeout): name for name in tests}
        for future in suite.concurrent.futures.as_completed(futures):
            name = futures[future]
            results[name] = future.result()
            suite.report(name, results[name], known)
    print(f'runs: {time.monotonic() - built:.0f} s', flush=True)

    # data of passing runs only
    problems = []
    data = []
    for name in tests:
        path = build / f'{name}.dat'
        if results[name][0] != 'PASS':
            problems.append(f'{name}: {results[name][0]}, left out')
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
    branches = filter_points(merged, rtl_dat, waivers)
    subprocess.run(['verilator_coverage', '--write-info', str(info),
                    str(rtl_dat)], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(['verilator_coverage', '--annotate', str(annotated),
                    '--annotate-min', '1', str(rtl_dat)], cwd=ROOT, check=True,
                   stdout=subprocess.DEVNULL)

    # figures per file
    files = read_info(info)
    totals = [0, 0, 0, 0]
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
    for waiver in waivers:
        print(f'waiver {WAIVERS.name}:{waiver["line"]}: {waiver["points"]} '
              f'points, {waiver["ran"]} of them ran')
        if not waiver['points']:
            problems.append(f'{WAIVERS.name}:{waiver["line"]} matches no point')

    # what drives a miss
    line_coverage = 100.0 * totals[1] / max(1, totals[0])
    if line_coverage < TARGET:
        problems.append(f'line coverage {line_coverage:.1f}% is below '
                        f'{TARGET:.0f}%')
    print(f'lines never run, annotated in {annotated}:')
    for name in sorted(files):
        missed = [number for number, count in files[name].items() if not count]
        if missed:
            print(f'  {name} ({len(missed)}): {regions(missed)}')
    print('branch arms never taken:')
    for name in sorted(branches):
        missed = sorted({(int(line), arm) for (line, _, arm), count
                         in branches[name].items() if not count})
        if missed:
            print(f'  {name}: ' + ', '.join(f'{line} {arm}' for line, arm in missed))

    print(f'coverage: {time.monotonic() - started:.0f} s in all')
    for problem in problems:
        print(f'coverage: {problem}')
    return 1 if problems else 0


if __name__ == '__main__':
    sys.exit(main())
