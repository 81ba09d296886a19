#!/usr/bin/env python3
import argparse
import concurrent.futures
import hashlib
import json
import re
import shutil
import subprocess
import sys
import tempfile
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / 'dv' / 'mutants'
TABLE = HERE / 'table.tsv'
UNITS = HERE / 'units.tsv'
WAIVED = HERE / 'waived.tsv'
PROVED = HERE / 'proved.tsv'
SEED = 'wfec-mutants'
NEAR_LINES = 25
COLUMNS = ['id', 'file', 'line', 'old', 'new', 'unit', 'kind', 'operator', 'test']
HEADER = (
    '# Deliberate test bugs. Each row is one fault, applied only to a copy of the tree in\n'
    '# build/mutants/<id>/ and run against the test named in its row, which must fail.\n'
    '# A row leaves only if it does not build or its line is gone. Later draws only add rows.\n'
    '# The kind is control or data, or for an edge mutant the kind of its fault.\n'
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


# finer faults of values and order, which the operators above rarely reach
COMPARISON = re.compile(r'(?<![<>=!])(<=|>=|(?<![-=])>(?![>=])|<(?![<=]))(?![<>])')
LIMIT_NAME = re.compile(r'\b(?:[A-Z0-9]+_)*(MAX|MIN|SAT\d*|LO|HI)(?:_[A-Z0-9]+)*\b')
CAST = re.compile(r"\b\w+'(?=\()")


def operand_end(text, start, hi):
    """End of the operand that starts at start: a closing bracket, a logical operator,
    a ternary or a statement end."""
    depth = 0
    for i in range(start, hi):
        c = text[i]
        if c in '([{':
            depth += 1
        elif c in ')]}':
            if depth == 0:
                return i
            depth -= 1
        elif depth == 0 and (text.startswith('&&', i) or text.startswith('||', i) or
                             c in '?:;,'):
            return i
    return hi


def operand(text, match, hi):
    end = operand_end(text, match.end(), hi)
    return match.end() + len(text[match.end():end].rstrip())


def comparisons(text, spans):
    for lo, hi in spans:
        for match in COMPARISON.finditer(text, lo, hi):
            yield match, hi


# a limit widened by one, in a comparison against a named limit or a power of two,
# or a named limit that a ternary selects
def limit_off(text, spans, _):
    for match, hi in comparisons(text, spans):
        stop = operand(text, match, hi)
        right = text[match.end():stop]
        if LIMIT_NAME.search(right) or '**' in right:
            widen = ' + 1' if match.group(1).startswith('>') else ' - 1'
            return text[:stop] + widen + text[stop:]
    arm = re.compile(r'[?:]\s*(' + LIMIT_NAME.pattern + r')\s*[:;)]')
    for lo, hi in spans:
        match = arm.search(text, lo, hi)
        if match:
            step = ' + 1' if match.group(2) in ('MIN', 'LO') else ' - 1'
            return text[:match.start(1)] + '(' + match.group(1) + step + ')' + \
                text[match.end(1):]
    return None


# a strict order between two signals turned round, as in a tie-break
def order_swap(text, spans, _):
    turn = {'<': '>', '>': '<', '<=': '>=', '>=': '<='}
    for match, hi in comparisons(text, spans):
        stop = operand(text, match, hi)
        right = CAST.sub('', text[match.end():stop]).strip(' ($')
        if re.match(r'[a-z]', right) and not LIMIT_NAME.search(right):
            return text[:match.start(1)] + turn[match.group(1)] + text[match.end(1):]
    return None


# the constant added ahead of a right shift, which rounds to nearest
def rounding_term(text, spans):
    for lo, hi in spans:
        for shift in re.finditer(r'\)\s*>>>?', text[lo:hi]):
            close = lo + shift.start()
            depth = 0
            plus = None
            for i in range(close - 1, lo - 1, -1):
                c = text[i]
                if c in ')]}':
                    depth += 1
                elif c in '([{':
                    if depth == 0:
                        break
                    depth -= 1
                elif depth == 0 and c == '+' and plus is None and text[i - 1] == ' ':
                    plus = i
            if plus is None:
                continue
            term = CAST.sub('', text[plus + 1:close])
            if re.search(r'\b[a-z_]\w*\b', term) or not re.search(r'\d', term):
                continue
            return plus, close
    return None


def round_drop(text, spans, _):
    found = rounding_term(text, spans)
    if found is None:
        return None
    plus, close = found
    return text[:plus].rstrip() + text[close:]


# half an LSB less one, so that ties round down
def round_tie(text, spans, _):
    found = rounding_term(text, spans)
    if found is None:
        return None
    _, close = found
    return text[:close] + ' - 1' + text[close:]


# a sign: a unary minus removed, or a product of two signals, an arithmetic shift or a
# signed cast negated
def negate(text, spans, rhs):
    for lo, hi in spans:
        match = re.compile(r'(?<=[=(?:,])\s*(-\s*)(?=[\w(])').search(text, lo, hi)
        if match:
            return text[:match.start(1)] + text[match.end(1):]
    if rhs is None:
        return None
    body = text[rhs:].rstrip()
    bare = re.sub(r'\[[^\[\]]*\]', '', body)
    product = r"[a-z_]\w*\)?\s*\*\s*(\w+'\()?[a-z_]"
    if not body.endswith(';') or not re.search(r'>>>|\$signed|' + product, bare):
        return None
    return text[:rhs] + ' -(' + body[:-1].strip() + ');'


# an element or bit select one off: a number moved by one, a - 1 dropped or a + 1 added
def index_off(text, spans, _):
    for lo, hi in spans:
        for match in re.finditer(r'\[([^\[\]]+)\]', text[lo:hi]):
            inside = match.group(1)
            start = lo + match.start(1)
            if re.search(r'(?<![+-]):', inside):
                continue
            base = re.split(r'[+-]:', inside)[0]
            end = start + len(base)
            if re.fullmatch(r'\s*\d+\s*', base):
                value = int(base)
                new = str(value - 1 if value > 0 else value + 1)
            elif re.search(r'\s*-\s*1\s*$', base):
                new = re.sub(r'\s*-\s*1\s*$', '', base)
            else:
                new = base.rstrip() + ' + 1'
            return text[:start] + new + text[end:]
    return None


# the edge operators by the kind of fault, which is the row's kind
EDGE_OPERATORS = {
    'boundary': [('lt_to_le', swap(r'(?<![<])<(?![<=])', '<=')),
                 ('le_to_lt', swap(r'<=', '<')),
                 ('gt_to_ge', swap(r'(?<![>-])>(?![>=])', '>=')),
                 ('ge_to_gt', swap(r'>=', '>'))],
    'rounding': [('round_drop', round_drop), ('round_tie', round_tie)],
    'limit': [('limit_off', limit_off)],
    'sign': [('negate', negate)],
    'priority': [('order_swap', order_swap)],
    'index': [('index_off', index_off)],
}


def edge_choices(text):
    spans, rhs = expression_spans(text)
    choices = {}
    for kind, operators in EDGE_OPERATORS.items():
        for name, apply in operators:
            new = apply(text, spans, rhs)
            if new is not None and new != text:
                choices.setdefault(kind, []).append((name, new))
    return choices


# the kind with the fewest rows so far and below the cap, so that a draw spreads over the kinds
def edge_mutate(text, pick, drawn, cap):
    choices = {kind: ops for kind, ops in edge_choices(text).items()
               if drawn.get(kind, 0) < cap}
    if not choices:
        return None, None, None
    fewest = min(drawn.get(kind, 0) for kind in choices)
    kinds = [kind for kind in EDGE_OPERATORS if kind in choices and
             drawn.get(kind, 0) == fewest]
    kind = kinds[pick % len(kinds)]
    name, new = choices[kind][pick % len(choices[kind])]
    return kind, name, new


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


def candidates(unit, skip=()):
    lines = []
    for path in unit_files(unit):
        if str(path.relative_to(ROOT)) in skip:
            continue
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


def shuffled(lines, seed=SEED):
    with tempfile.NamedTemporaryFile() as source:
        block = b''
        for i in range(4096):
            block += hashlib.sha256(f'{seed}:{i}'.encode()).digest()
        source.write(block)
        source.flush()
        result = subprocess.run(['shuf', f'--random-source={source.name}'],
                                input='\n'.join(lines) + '\n', capture_output=True, text=True,
                                check=True)
    return result.stdout.splitlines()


def copy_tree(target, parts=None):
    if target.exists():
        shutil.rmtree(target)
    ignore = shutil.ignore_patterns('build', '.git', '__pycache__')
    if parts is None:
        shutil.copytree(ROOT, target, ignore=ignore)
        return
    target.mkdir(parents=True)
    for part in parts:
        shutil.copytree(ROOT / part, target / part, ignore=ignore)


# the line number is a hint, so rows survive edits above them
def locate(tree, row):
    path = tree / row['file']
    if not path.is_file():
        return None, f"{row['file']} is missing"
    lines = path.read_text().splitlines(keepends=True)
    hits = [i for i, text in enumerate(lines) if text.strip() == row['old']]
    hint = int(row['line']) - 1
    if hint in hits:
        return hint, None
    near = [i for i in hits if abs(i - hint) <= NEAR_LINES]
    if len(near) == 1:
        return near[0], None
    if len(hits) == 1:
        return hits[0], None
    if not hits:
        return None, f"old text not found in {row['file']}"
    return None, f"old text found {len(hits)} times in {row['file']}, " \
        f"{len(near)} of them within {NEAR_LINES} lines of {row['line']}"


def apply_row(tree, row):
    index, _ = locate(tree, row)
    if index is None:
        return False
    path = tree / row['file']
    lines = path.read_text().splitlines(keepends=True)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row['new'] + '\n'
    path.write_text(''.join(lines))
    return True


# the demodulator's units build with its own file list and top
def builds(tree, unit):
    vlt = [str(p) for p in sorted((tree / 'rtl' / 'lint').glob('*.vlt'))]
    filelist, top = ('rtl/wfec_dmd.f', 'wfec_dmd_top') if unit.startswith('wfec_dmd_') else \
        ('rtl/wfec.f', 'wfec_top')
    command = ['verilator', '--lint-only', '-Wall', *vlt, '-f', filelist, '--top-module', top]
    return subprocess.run(command, cwd=tree, capture_output=True).returncode == 0


# a mutant that does not build is never entered
def enter(rows, row, scratch):
    shutil.copy(ROOT / row['file'], scratch / row['file'])
    apply_row(scratch, row)
    ok = builds(scratch, row['unit'])
    shutil.copy(ROOT / row['file'], scratch / row['file'])
    if ok:
        rows.append(row)
    return ok


def draw(args):
    rows = table_rows()
    skip = {str(Path(name)) for name in args.skip}
    drawn = {row['unit'] for row in rows}
    quotas = {}
    edge_quotas = {}
    for unit, control, data, edge, test in read_tsv(UNITS):
        lines = candidates(unit, skip)
        if unit not in drawn:
            if len(lines) < 4 * (int(control) + int(data)):
                sys.exit(f'{unit}: too few logic lines to draw from, is the RTL written yet?')
            quotas[unit] = {'control': int(control), 'data': int(data), 'test': test}
        have = sum(row['unit'] == unit and row['kind'] in EDGE_OPERATORS for row in rows)
        # edge operators reach far fewer lines than the plain ones, hence twice and not four times
        if int(edge) > have:
            if sum(bool(edge_choices(line.split('\t')[4])) for line in lines) < \
                    2 * (int(edge) - have):
                sys.exit(f'{unit}: too few lines for its edge mutants')
            edge_quotas[unit] = {'left': int(edge) - have, 'test': test}
    if not quotas and not edge_quotas:
        print('every unit in units.tsv is drawn already')
        return
    next_id = max((int(row['id'][1:]) for row in rows), default=0) + 1
    scratch = ROOT / 'build' / 'mutants' / 'draw'
    copy_tree(scratch)

    pool = [line for unit in quotas for line in candidates(unit, skip)]
    for entry in shuffled(pool) if pool else []:
        unit, kind, file, line, old = entry.split('\t')
        if quotas[unit][kind] == 0:
            continue
        operator, new = mutate(old, next_id)
        if operator is None:
            continue
        row = {'id': f'm{next_id:02d}', 'file': file, 'line': line, 'old': old, 'new': new,
               'unit': unit, 'kind': kind, 'operator': operator, 'test': quotas[unit]['test']}
        if enter(rows, row, scratch):
            quotas[unit][kind] -= 1
            next_id += 1

    # edge mutants take lines that no row holds, with a seed of their own
    taken = {(row['file'], row['old']) for row in rows}
    counts = {}
    for row in rows:
        if row['kind'] in EDGE_OPERATORS:
            counts[row['kind']] = counts.get(row['kind'], 0) + 1
    # most lines offer only an index, so the first pass caps each kind at its share
    pool = [line for unit in edge_quotas for line in candidates(unit, skip)]
    total = sum(counts.values()) + sum(left['left'] for left in edge_quotas.values())
    share = -(-total // len(EDGE_OPERATORS))
    entries = shuffled(pool, SEED + ':edge') if pool else []
    for cap in (share, total):
        for entry in entries:
            unit, _, file, line, old = entry.split('\t')
            if edge_quotas[unit]['left'] == 0 or (file, old) in taken:
                continue
            kind, operator, new = edge_mutate(old, next_id, counts, cap)
            if operator is None:
                continue
            row = {'id': f'm{next_id:02d}', 'file': file, 'line': line, 'old': old,
                   'new': new, 'unit': unit, 'kind': kind, 'operator': operator,
                   'test': edge_quotas[unit]['test']}
            if enter(rows, row, scratch):
                taken.add((file, old))
                counts[kind] = counts.get(kind, 0) + 1
                edge_quotas[unit]['left'] -= 1
                next_id += 1

    write_table(rows)
    for unit, left in quotas.items():
        if left['control'] or left['data']:
            print(f'{unit}: short by {left["control"]} control and {left["data"]} data mutants')
    for unit, left in edge_quotas.items():
        if left['left']:
            print(f'{unit}: short by {left["left"]} edge mutants')
    print(f'{len(rows)} rows in {TABLE.relative_to(ROOT)}')


SUITE = 'python3 dv/run_tests.py -j 2'
# a unit script that fails without leaving its binary did not build
UNIT_BINARIES = {
    'bash dv/unit/arp/run.sh': 'build/arp_unit/obj/Vtb_arp',
    'bash dv/unit/siso/run.sh': 'build/siso/obj/tb_wfec_siso',
    'bash dv/unit/vit/run.sh': 'build/vit/obj/tb_wfec_vit',
    'bash dv/unit/dmd_front/run.sh': 'build/dmd_front/obj/tb_wfec_dmd_front',
    'bash dv/unit/dmd_acq/run.sh': 'build/dmd_acq_unit/obj/Vtb_wfec_dmd_acq',
    'bash dv/unit/dmd_trk/run.sh': 'build/dmd_trk/obj/Vtb_wfec_dmd_trk',
    'bash dv/unit/dmd_car/run.sh': 'build/dmd_car/obj/sim',
    'bash dv/unit/dmd_ctrl/run.sh': 'build/dmd_ctrl/obj/Vtb_wfec_dmd_ctrl',
}
# the demodulator's top-level cases, by name
DMD_SUITE = 'python3 dv/run_dmd_tests.py'
DMD_SUITE_BINARY = 'build/dmd_tb/obj/sim'
# run_dmd_tests.py's exit status when its only failures are its own wall-clock time-outs
DMD_TIMED_OUT = 124
# what a mutant tree needs: the sources and the tests
TREE_PARTS = ['rtl', 'dv']
# a top-level status that kills; TIMEOUT is wall-clock time and never kills
KILLING = {'FAIL', 'CRASH'}
BASELINE = 'baseline_suite'


def suite_tests(test):
    """Test names of a suite command, [] for the whole suite, None for another command."""
    if test != SUITE and not test.startswith(SUITE + ' '):
        return None
    return test[len(SUITE):].split()


def timed(command, cwd, timeout, log):
    try:
        result = subprocess.run(command, cwd=cwd, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired as expired:
        log.write_bytes(expired.stdout or b'')
        return None
    log.write_bytes(result.stdout)
    return result.returncode


class Runner:
    def __init__(self, args):
        self.build = Path(args.build).resolve()
        self.timeout = args.timeout
        self.build_jobs = args.build_jobs
        self.jobs = args.jobs

    def suite(self, tree, names, tag):
        """Statuses of the named suite tests in tree, or a reason they did not run."""
        results = self.build / f'{tag}.json'
        results.unlink(missing_ok=True)
        command = [sys.executable, 'dv/run_tests.py', '--build-jobs', str(self.build_jobs),
                   '--build', str(self.build / tag / 'tb'), '--results', str(results)]
        # the baseline may hold the whole suite, so it runs side by side and gets longer;
        # mutants take the scenarios that it generated and start no test after their first kill
        if tag == BASELINE:
            command += ['-j', str(self.jobs)]
            timeout = 3 * self.timeout
        else:
            command += ['-j', '1', '--fail-fast', '--scenarios',
                        str(self.build / BASELINE / 'tb')]
            timeout = self.timeout
        code = timed(command + names, tree, timeout, self.build / f'{tag}.log')
        if code is None:
            return None, 'timeout'
        if not results.exists():
            return None, f'no results, exit {code}'
        data = json.loads(results.read_text())
        if not data['built']:
            return None, 'no build'
        return data['tests'], None

    def unit(self, tree, test, tag, fail_fast=False):
        binary = DMD_SUITE_BINARY if test.startswith(DMD_SUITE) else UNIT_BINARIES.get(test)
        if binary is None:
            sys.exit(f'{test}: no known binary, so a build error cannot be told from a kill')
        if fail_fast and test.startswith(DMD_SUITE + ' '):
            test = DMD_SUITE + ' --fail-fast' + test[len(DMD_SUITE):]
        code = timed(['bash', '-c', test], tree, self.timeout, self.build / f'{tag}.log')
        if code is None or (test.startswith(DMD_SUITE) and code == DMD_TIMED_OUT):
            return 'timeout'
        if code != 0 and not (tree / binary).exists():
            return 'no build'
        return 'killed' if code != 0 else 'survived'

    # the logs stay, the copy and the compiled model go
    def mutant(self, row):
        start = time.monotonic()
        result = self.try_mutant(row)
        shutil.rmtree(self.build / row['id'] / 'tree', ignore_errors=True)
        shutil.rmtree(self.build / row['id'] / 'tb' / 'wfec_tb', ignore_errors=True)
        return result, round(time.monotonic() - start)

    def try_mutant(self, row):
        tree = self.build / row['id'] / 'tree'
        copy_tree(tree, TREE_PARTS)
        if not apply_row(tree, row):
            return 'line gone'
        names = suite_tests(row['test'])
        if names is None:
            return self.unit(tree, row['test'], row['id'], fail_fast=True)
        statuses, reason = self.suite(tree, names, row['id'])
        if statuses is None:
            return reason
        if any(status in KILLING for status in statuses.values()):
            return 'killed'
        if all(status == 'PASS' for status in statuses.values()):
            return 'survived'
        return 'not run: ' + ', '.join(f'{name} {status}' for name, status in statuses.items()
                                       if status != 'PASS')

    def proof(self, row, command):
        log = self.build / f"{row['id']}.proof.log"
        start = time.monotonic()
        code = timed(['bash', '-c', command.replace('{build}', str(self.build / row['id'] /
                                                                   'proof'))],
                      ROOT, self.timeout, log)
        return code == 0, 'timeout' if code is None else f'exit {code}', \
            round(time.monotonic() - start)


def run(args):
    if not args.units and not args.ids:
        sys.exit('no units or ids given, so no mutants run')
    rows = [row for row in table_rows() if (not args.units or row['unit'] in args.units) and
            (not args.ids or row['id'] in args.ids)]
    missing = set(args.units) - {row['unit'] for row in rows}
    if missing:
        sys.exit(f'no mutants drawn for {" ".join(sorted(missing))}')
    missing = set(args.ids) - {row['id'] for row in rows}
    if missing:
        sys.exit(f'no such rows: {" ".join(sorted(missing))}')
    waived = {row[0]: row[1] for row in read_tsv(WAIVED)}
    if len(waived) > 2 or not all(reason.strip() for reason in waived.values()):
        sys.exit('at most two mutants may be waived, each with its reason')
    proved = {row[0]: row[1:] for row in read_tsv(PROVED)}

    # every row must find its line before anything runs
    lost = []
    for row in rows:
        index, problem = locate(ROOT, row)
        if index is None:
            lost.append(f"{row['id']}: {problem}")
    if lost:
        sys.exit('mutant rows whose line is not found:\n  ' + '\n  '.join(lost))

    runner = Runner(args)
    runner.build.mkdir(parents=True, exist_ok=True)
    pool = concurrent.futures.ThreadPoolExecutor(args.jobs)

    # a proof that runs and passes settles its mutant, anything else leaves it to the tests
    proofs = {row['id']: pool.submit(runner.proof, row, proved[row['id']][0])
              for row in rows if row['id'] in proved}
    evidence = {key: future.result() for key, future in proofs.items()}
    testing = [row for row in rows if not evidence.get(row['id'], (False,))[0]]

    # a kill only counts against tests that pass on the sources, in the same build
    baseline = runner.build / 'baseline'
    copy_tree(baseline, TREE_PARTS)
    named = set()
    whole = False
    units = set()
    for row in testing:
        names = suite_tests(row['test'])
        if names is None:
            units.add(row['test'])
        else:
            whole = whole or not names
            named.update(names)
    # every top-level case set builds the same demodulator testbench folder, so each takes
    # its own copy to avoid two builds writing one folder
    checks = {}
    for test in sorted(units):
        tag = 'baseline_' + re.sub(r'\W+', '_', test.split('/', 1)[1])
        tree = baseline
        if test.startswith(DMD_SUITE):
            tree = runner.build / tag
            copy_tree(tree, TREE_PARTS)
        checks[test] = pool.submit(runner.unit, tree, test, tag)
    if whole or named:
        checks['suite'] = pool.submit(runner.suite, baseline, [] if whole else sorted(named),
                                      BASELINE)
    broken = []
    for test, future in checks.items():
        result = future.result()
        if test == 'suite':
            statuses, reason = result
            if statuses is None:
                broken.append(f'suite: {reason}')
            else:
                broken += [f'{name}: {status}' for name, status in statuses.items()
                           if status != 'PASS']
        elif result != 'survived':
            broken.append(f"{test}: {'fails' if result == 'killed' else result}")
    if broken:
        sys.exit(f'tests fail without a mutant, see {runner.build}:\n  ' +
                 '\n  '.join(broken))

    # longest first: top-level builds before unit testbenches
    order = sorted(testing, key=lambda row: suite_tests(row['test']) is None)
    futures = {row['id']: pool.submit(runner.mutant, row) for row in order}
    lines = []
    failed = 0
    counts = {}
    for row in rows:
        key = row['id']
        if evidence.get(key, (False,))[0]:
            result = f'proved equivalent: {proved[key][1]} ({proved[key][0]})'
            kind = 'proved'
            seconds = evidence[key][2]
        else:
            result, seconds = futures[key].result()
            kind = result
            if result == 'survived' and key in waived:
                result = 'waived: ' + waived[key]
                kind = 'waived'
            elif result == 'survived' and key in evidence:
                result = f'survived, proof failed ({evidence[key][1]})'
            if kind not in ('killed', 'waived'):
                kind = 'survived' if result.startswith('survived') else 'not run'
                failed += 1
        counts[kind] = counts.get(kind, 0) + 1
        lines.append(f"{key}\t{row['unit']}\t{row['kind']}\t{row['operator']}\t{seconds} s\t"
                     f"{result}")
    pool.shutdown()
    (runner.build / 'results.tsv').write_text('\n'.join(lines) + '\n')
    print('\n'.join(lines))
    print(', '.join(f'{counts.get(kind, 0)} {kind}'
                    for kind in ('killed', 'proved', 'waived', 'survived', 'not run')) +
          f', {len(rows)} mutants')
    sys.exit(1 if failed else 0)


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest='command', required=True)
    drawer = commands.add_parser('draw')
    drawer.add_argument('--skip', nargs='*', default=[],
                        help='RTL files to leave out of this draw, as rtl/<name>.sv')
    drawer.set_defaults(handler=draw)
    runner = commands.add_parser('run')
    runner.add_argument('units', nargs='*')
    runner.add_argument('--ids', nargs='*', default=[],
                        help='only these rows, for example m56 m57')
    runner.add_argument('--build', default=str(ROOT / 'build' / 'mutants'))
    runner.add_argument('--jobs', type=int, default=2)
    runner.add_argument('--timeout', type=int, default=900,
                        help='wall-clock seconds for one build and its tests')
    runner.add_argument('--build-jobs', type=int, default=2,
                        help='C++ compile jobs inside each top-level build')
    runner.set_defaults(handler=run)
    args = parser.parse_args()
    args.handler(args)


if __name__ == '__main__':
    main()
