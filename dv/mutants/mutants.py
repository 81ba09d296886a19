#!/usr/bin/env python3
import argparse
import concurrent.futures
import hashlib
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / 'dv' / 'mutants'
TABLE = HERE / 'table.tsv'
UNITS = HERE / 'units.tsv'
WAIVED = HERE / 'waived.tsv'
SEED = 'wfec-mutants'
COLUMNS = ['id', 'file', 'line', 'old', 'new', 'unit', 'kind', 'operator', 'test']
HEADER = (
    '# Deliberate test bugs. Each row is one fault, applied only to a copy of the tree in\n'
    '# build/mutants/<id>/ and run against the test named in its row, which must fail.\n'
    '# A row leaves only if it does not build or its line is gone. Later draws only add rows.\n'
)

# lines without logic
SKIP_LINE = re.compile(
    r'^\s*(//|`|logic\b|input\b|output\b|parameter\b|localparam\b|typedef\b|module\b|'
    r'import\b|function\b|task\b|genvar\b|for\s*\(|case\s*\(|unique\b|always|assert\b|'
    r'cover\b|assume\b|end(case|module|function|task|generate)?\b|begin\b|else\s*$|\.|\)|'
    r'[A-Za-z_]\w*\s+u_|wfec_)')
# names that mark control logic
CONTROL = re.compile(
    r'\b(if|state\w*|\w*_valid\w*|\w*ready\w*|\w*start\w*|\w*done\w*|\w*flush\w*|\w*busy\w*|'
    r'\w*last\w*|\w*count\w*|\w*cnt\w*|\w*ptr\w*|\w*pend\w*|\w*issue\w*|\w*grant\w*|'
    r'\w*abort\w*|\w*stop\w*|\w*full\w*|\w*empty\w*|\w*err\w*|\w*active\w*|'
    r'\w*run\w*|\w*enable\w*|\w*_en|\w*sel\w*|\w*half\w*|\w*mode\w*|\w*phase\w*|'
    r'\w*wait\w*|\w*fire\w*|\w*take\w*|\w*match\w*)\b')
# assignments of a bare constant, mostly reset and default values
CONSTANT_ONLY = re.compile(r"^[^=]*<?=\s*('[01]|\d*'[bdh]?[0-9a-fA-F_]+|\d+)\s*;$")


def read_tsv(path):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            if line and not line.startswith('#'):
                rows.append(line.split('\t'))
    return rows


def table_rows():
    rows = read_tsv(TABLE)
    if rows and rows[0] == COLUMNS:
        rows = rows[1:]
    return [dict(zip(COLUMNS, row)) for row in rows]


def write_table(rows):
    lines = [HEADER.rstrip('\n'), '\t'.join(COLUMNS)]
    lines += ['\t'.join(row[c] for c in COLUMNS) for row in rows]
    TABLE.write_text('\n'.join(lines) + '\n')


# spans of a line that an operator may touch: the if condition and the right-hand side
def expression_spans(text):
    spans = []
    start = 0
    match = re.match(r'\s*(else\s+)?if\s*\(', text)
    if match:
        depth = 0
        for i in range(match.end() - 1, len(text)):
            depth += {'(': 1, ')': -1}.get(text[i], 0)
            if depth == 0:
                spans.append((match.end(), i))
                start = i + 1
                break
    depth = 0
    i = start
    while i < len(text):
        c = text[i]
        depth += {'(': 1, ')': -1, '[': 1, ']': -1, '{': 1, '}': -1}.get(c, 0)
        blocking = text[i - 1] not in '=!<>'
        nonblocking = text[i - 1] == '<' and text[i - 2] != '<'
        if depth == 0 and c == '=' and text[i + 1:i + 2] != '=' and (blocking or nonblocking):
            spans.append((i + 1, len(text)))
            return spans, i + 1
        i += 1
    return spans, None


def swap(pattern, replacement):
    def apply(text, spans, _):
        for lo, hi in spans:
            match = re.compile(pattern).search(text, lo, hi)
            if match:
                return text[:match.start()] + match.expand(replacement) + text[match.end():]
        return None
    return apply


def invert_if(text, spans, _):
    match = re.match(r'(\s*(else\s+)?if\s*\()', text)
    if not match or not spans:
        return None
    lo, hi = spans[0]
    return text[:lo] + '!(' + text[lo:hi] + ')' + text[hi:]


def const_off(text, spans, _):
    number = re.compile(r"(?<![\w'.$])(\d+'[dh])?([0-9a-fA-F]+)\b(?!')")
    for lo, hi in spans:
        for match in number.finditer(text, lo, hi):
            base = 16 if match.group(1) and match.group(1)[-1] == 'h' else 10
            try:
                value = int(match.group(2), base)
            except ValueError:
                continue
            value = value - 1 if value > 0 else value + 1
            digits = format(value, 'x' if base == 16 else 'd')
            return text[:match.start(2)] + digits + text[match.end(2):]
    return None


def drop_term(text, spans, _):
    term = re.compile(r"\s*(&&|\|\|)\s*!?[\w.']+(\[[^\]]*\])?(?=\s*[);?])")
    for lo, hi in spans:
        match = term.search(text, lo, hi)
        if match:
            return text[:match.start()] + text[match.end():]
    return None


def stuck(text, spans, rhs):
    if rhs is None:
        return None
    body = text[rhs:].rstrip()
    if not body.endswith(';'):
        return None
    value = "'1" if body.strip(' ;') in ("'0", '0', "1'b0") else "'0"
    return text[:rhs] + ' ' + value + ';'


# fixed operator list
OPERATORS = [
    ('eq_to_ne', swap(r'==', '!=')),
    ('ne_to_eq', swap(r'!=', '==')),
    ('lt_to_le', swap(r'(?<![<])<(?![<=])', '<=')),
    ('le_to_lt', swap(r'<=', '<')),
    ('gt_to_ge', swap(r'(?<![>-])>(?![>=])', '>=')),
    ('ge_to_gt', swap(r'>=', '>')),
    ('and_to_or', swap(r'&&', '||')),
    ('or_to_and', swap(r'\|\|', '&&')),
    ('band_to_bor', swap(r'(?<=\s)&(?=\s)', '|')),
    ('bor_to_band', swap(r'(?<=\s)\|(?=\s)', '&')),
    ('add_to_sub', swap(r'(?<=\s)\+(?=\s)', '-')),
    ('sub_to_add', swap(r'(?<=\s)-(?=\s)', '+')),
    ('invert_if', invert_if),
    ('const_off_by_one', const_off),
    ('drop_term', drop_term),
    ('stuck_at', stuck),
]


def mutate(text, pick):
    spans, rhs = expression_spans(text)
    choices = []
    for name, apply in OPERATORS:
        new = apply(text, spans, rhs)
        if new is not None and new != text:
            choices.append((name, new))
    # stuck-at only where no other operator applies, as on a plain copy
    if len(choices) > 1:
        choices = [choice for choice in choices if choice[0] != 'stuck_at']
    return choices[pick % len(choices)] if choices else (None, None)


def unit_files(unit):
    return sorted(p for p in (ROOT / 'rtl').glob(unit + '*.sv')
                  if p.stem == unit or p.stem.startswith(unit + '_'))


def candidates(unit):
    lines = []
    for path in unit_files(unit):
        skipping = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            stripped = text.strip()
            if stripped.startswith('`ifndef SYNTHESIS'):
                skipping = True
            if skipping:
                skipping = not stripped.startswith('`endif')
                continue
            if SKIP_LINE.match(text) or not stripped:
                continue
            if '=' not in stripped and not stripped.startswith(('if', 'else if')):
                continue
            if CONSTANT_ONLY.match(stripped):
                continue
            kind = 'control' if CONTROL.search(stripped) else 'data'
            lines.append(f'{unit}\t{kind}\t{path.relative_to(ROOT)}\t{number}\t{stripped}')
    return lines


def shuffled(lines):
    with tempfile.NamedTemporaryFile() as source:
        block = b''
        for i in range(4096):
            block += hashlib.sha256(f'{SEED}:{i}'.encode()).digest()
        source.write(block)
        source.flush()
        result = subprocess.run(['shuf', f'--random-source={source.name}'],
                                input='\n'.join(lines) + '\n', capture_output=True, text=True,
                                check=True)
    return result.stdout.splitlines()


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(ROOT, target, ignore=shutil.ignore_patterns('build', '.git', '__pycache__'))


def apply_row(tree, row):
    path = tree / row['file']
    lines = path.read_text().splitlines(keepends=True)
    index = int(row['line']) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row['old']):
        hits = [i for i, text in enumerate(lines) if text.strip() == row['old']]
        if len(hits) != 1:
            return False
        index = hits[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row['new'] + '\n'
    path.write_text(''.join(lines))
    return True


def builds(tree):
    vlt = [str(p) for p in sorted((tree / 'rtl' / 'lint').glob('*.vlt'))]
    command = ['verilator', '--lint-only', '-Wall', *vlt, '-f', 'rtl/wfec.f',
               '--top-module', 'wfec_top']
    return subprocess.run(command, cwd=tree, capture_output=True).returncode == 0


def draw(_):
    rows = table_rows()
    drawn = {row['unit'] for row in rows}
    quotas = {}
    for unit, control, data, test in read_tsv(UNITS):
        if unit in drawn:
            continue
        if not unit_files(unit) or len(candidates(unit)) < 4 * (int(control) + int(data)):
            sys.exit(f'{unit}: too few logic lines to draw from, is the RTL written yet?')
        quotas[unit] = {'control': int(control), 'data': int(data), 'test': test}
    if not quotas:
        print('every unit in units.tsv is drawn already')
        return
    pool = [line for unit in quotas for line in candidates(unit)]
    next_id = max((int(row['id'][1:]) for row in rows), default=0) + 1
    scratch = ROOT / 'build' / 'mutants' / 'draw'
    copy_tree(scratch)
    for entry in shuffled(pool):
        unit, kind, file, line, old = entry.split('\t')
        if quotas[unit][kind] == 0:
            continue
        operator, new = mutate(old, next_id)
        if operator is None:
            continue
        row = {'id': f'm{next_id:02d}', 'file': file, 'line': line, 'old': old, 'new': new,
               'unit': unit, 'kind': kind, 'operator': operator, 'test': quotas[unit]['test']}
        # a mutant that does not build is never entered
        shutil.copy(ROOT / file, scratch / file)
        apply_row(scratch, row)
        ok = builds(scratch)
        shutil.copy(ROOT / file, scratch / file)
        if not ok:
            continue
        rows.append(row)
        quotas[unit][kind] -= 1
        next_id += 1
    write_table(rows)
    for unit, left in quotas.items():
        if left['control'] or left['data']:
            print(f'{unit}: short by {left["control"]} control and {left["data"]} data mutants')
    print(f'{len(rows)} rows in {TABLE.relative_to(ROOT)}')


def run_test(tree, test, timeout):
    try:
        result = subprocess.run(['bash', '-c', test], cwd=tree, capture_output=True,
                                timeout=timeout)
    except subprocess.TimeoutExpired:
        return None
    (tree / 'test.log').write_bytes(result.stdout + result.stderr)
    return result.returncode


def run_one(row, build, timeout):
    tree = build / row['id']
    copy_tree(tree)
    if not apply_row(tree, row):
        return 'line gone'
    if not builds(tree):
        return 'no build'
    code = run_test(tree, row['test'], timeout)
    if code is None:
        return 'timeout'
    return 'killed' if code != 0 else 'survived'


def run(args):
    if not args.units:
        sys.exit('no units given, so no mutants run')
    rows = [row for row in table_rows() if row['unit'] in args.units]
    missing = set(args.units) - {row['unit'] for row in rows}
    if missing:
        sys.exit(f'no mutants drawn for {" ".join(sorted(missing))}')
    waived = {row[0]: row[1] for row in read_tsv(WAIVED)}
    if len(waived) > 2:
        sys.exit('at most two mutants may be waived')
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    # a kill only counts against a test that passes on the sources; the suite's
    # named tests share one baseline run, so the testbench is built once for them
    suite = 'python3 dv/run_tests.py -j 2'
    named = set()
    whole = False
    others = set()
    for row in rows:
        if row['test'].startswith(suite):
            names = row['test'][len(suite):].split()
            whole = whole or not names
            named.update(names)
        else:
            others.add(row['test'])
    tests = sorted(others)
    if whole or named:
        tests.append(suite + ('' if whole else ' ' + ' '.join(sorted(named))))

    def baseline(index):
        tree = build / f'baseline{index}'
        copy_tree(tree)
        return run_test(tree, tests[index], args.timeout)

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        status = list(pool.map(baseline, range(len(tests))))
    broken = [test for test, code in zip(tests, status) if code != 0]
    if broken:
        sys.exit('tests fail without a mutant: ' + '; '.join(broken))

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        results = list(pool.map(lambda row: run_one(row, build, args.timeout), rows))
    lines = []
    failed = 0
    for row, result in zip(rows, results):
        if result == 'survived' and row['id'] in waived:
            result = 'waived: ' + waived[row['id']]
        elif result != 'killed':
            failed += 1
        lines.append(f"{row['id']}\t{row['unit']}\t{row['kind']}\t{row['operator']}\t{result}")
    (build / 'results.tsv').write_text('\n'.join(lines) + '\n')
    print('\n'.join(lines))
    killed = sum(result == 'killed' for result in results)
    print(f'{killed} killed, {failed} not killed, {len(rows)} mutants')
    sys.exit(1 if failed else 0)


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest='command', required=True)
    commands.add_parser('draw').set_defaults(handler=draw)
    runner = commands.add_parser('run')
    runner.add_argument('units', nargs='*')
    runner.add_argument('--build', default=str(ROOT / 'build' / 'mutants'))
    runner.add_argument('--jobs', type=int, default=2)
    runner.add_argument('--timeout', type=int, default=900)
    runner.set_defaults(handler=run)
    args = parser.parse_args()
    args.handler(args)


if __name__ == '__main__':
    main()
