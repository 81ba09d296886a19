#!/usr/bin/env python3
"""Writes the mutated copy of one mutant table row into a build folder."""
import argparse
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / 'dv' / 'mutants' / 'table.tsv'


def table_row(row_id):
    header = None
    for line in TABLE.read_text().splitlines():
        if not line or line.startswith('#'):
            continue
        fields = line.split('\t')
        if header is None:
            header = fields
            continue
        row = dict(zip(header, fields))
        if row['id'] == row_id:
            return row
    sys.exit(f'{row_id}: no such row in {TABLE.relative_to(ROOT)}')


def apply_row(lines, row):
    # the row's line first, then the only line with the old text
    index = int(row['line']) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row['old']):
        hits = [i for i, text in enumerate(lines) if text.strip() == row['old']]
        if len(hits) != 1:
            sys.exit(f"{row['id']}: old text not found once in {row['file']}")
        index = hits[0]
    if row['new'] == row['old']:
        sys.exit(f"{row['id']}: new text equals the old text")
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row['new'] + '\n'
    return index


def renamed(lines, module, name):
    text = ''.join(lines)
    text, count = re.subn(rf'^module {module}\b', f'module {name}', text, flags=re.M)
    if count != 1:
        sys.exit(f'module {module} not found once')
    return text


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument('row')
    parser.add_argument('out', type=Path)
    parser.add_argument('--resolve', nargs=2, metavar=('SELECT', 'SPELLED'),
                        help='also write a copy with SELECT of the mutated line replaced')
    args = parser.parse_args()

    row = table_row(args.row)
    source = ROOT / row['file']
    module = source.stem
    lines = source.read_text().splitlines(keepends=True)
    index = apply_row(lines, row)
    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / f'{module}_{args.row}.sv').write_text(renamed(lines, module, f'{module}_{args.row}'))

    # an out-of-range select, spelled out as the simulator reads it, in a second copy
    if args.resolve:
        select, spelled = args.resolve
        if select not in lines[index]:
            sys.exit(f"{args.row}: the mutated line has no {select} to resolve")
        lines[index] = lines[index].replace(select, spelled)
        (args.out / f'{module}_{args.row}_read.sv').write_text(
            renamed(lines, module, f'{module}_{args.row}_read'))
    print(f"{args.row}: {row['file']} line {index + 1}")


if __name__ == '__main__':
    main()
