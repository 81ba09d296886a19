#!/usr/bin/env python3
import re
import sys
from pathlib import Path

stat_path, sta_path = (Path(arg) for arg in sys.argv[1:3])
failed = False


def section(text, title):
    match = re.search(r'^== ' + re.escape(title) + r'\n(.*?)(?=^== |\Z)', text, re.M | re.S)
    return match.group(1) if match else None


def value(text, label):
    match = re.search(r'^' + label + r'(?: max| min)?\s+(-?[\d.]+)', text or '', re.M)
    return float(match.group(1)) if match else None


# timing
sta = sta_path.read_text() if sta_path.exists() else ''
print('Slow corner, before placement')
for title in ('setup, all paths', 'setup, data paths', 'hold, data paths'):
    body = section(sta, title)
    wns = value(body, 'worst slack')
    tns = value(body, 'tns')
    if wns is None:
        print(f'  {title}: section missing in {sta_path}')
        failed = True
        continue
    line = f'  {title}: worst slack {wns:.3f} ns'
    if tns is not None:
        line += f', total negative slack {tns:.3f} ns'
    print(line)
path = section(sta, 'critical path')
if path is None or 'data arrival time' not in path:
    print(f'  critical path: section missing in {sta_path}')
    failed = True
else:
    ends = re.findall(r'^(Startpoint|Endpoint): (\S+)', path, re.M)
    fanout = max((int(n) for n in re.findall(r'^\s+(\d+)\s+-?[\d.]+\s+-?[\d.]+\s', path, re.M)),
                 default=0)
    for kind, pin in ends:
        print(f'  critical path {kind.lower()}: {pin}')
    print(f'  largest fanout on it: {fanout} (nets are unbuffered before placement)')

# worst setup slack per top-level instance, reset paths left out
worst = {}
for pin, slack in re.findall(r'^(\S+) \(.*?\)\s+-?[\d.]+\s+-?[\d.]+\s+(-?[\d.]+) \((?:MET|VIOLATED)\)',
                             section(sta, 'endpoints') or '', re.M):
    match = re.match(r'(u_[a-z0-9_]+)[./]', pin)
    instance = match.group(1) if match else 'ports'
    count, failing, low = worst.get(instance, (0, 0, float('inf')))
    worst[instance] = (count + 1, failing + (float(slack) < 0), min(low, float(slack)))
if not worst:
    print(f'  endpoints: section missing in {sta_path}')
    failed = True

# cells and area per module, as yosys reports them after hierarchical synthesis
stat = stat_path.read_text() if stat_path.exists() else ''
modules = {}
for match in re.finditer(r"^=== (\S+) ===\n(.*?)(?=^=== |\Z)", stat, re.M | re.S):
    name, body = match.groups()
    cells = re.search(r'^\s*(\d+)\s+[\d.E+-]*\s*cells$', body, re.M)
    area = re.search(r'^\s*Chip area for (?:top )?module .*?:\s*([\d.]+)', body, re.M)
    counts = re.findall(r'^\s*(\d+)\s+[\d.E+-]+\s+(sg13g2_\S+|RM_IHPSG13\S+)$', body, re.M)
    macros = sum(int(n) for n, cell in counts if cell.startswith('RM_'))
    flops = sum(int(n) for n, cell in counts if re.match(r'sg13g2_(s?df|dl)', cell))
    if cells and area:
        modules[name] = (int(cells.group(1)), flops, macros, float(area.group(1)))
if not modules:
    print(f'cell and area section missing in {stat_path}')
    sys.exit(1)

print()
print(f'{"instance":12} {"cells":>9} {"flops":>8} {"macros":>7} {"area um2":>13} '
      f'{"endpoints":>10} {"failing":>8} {"wns ns":>9}')
for name, (cells, flops, macros, area) in sorted(modules.items(), key=lambda item: -item[1][3]):
    instance = name.split('.')[-1] if '.' in name else name
    count, failing, low = worst.pop(instance, (0, 0, None))
    timing = f'{count:10d} {failing:8d} {low:9.3f}' if count else f'{"":10} {"":8} {"":9}'
    print(f'{instance:12} {cells:9d} {flops:8d} {macros:7d} {area:13.1f} {timing}')
for instance, (count, failing, low) in sorted(worst.items()):
    print(f'{instance:12} {"":9} {"":8} {"":7} {"":13} {count:10d} {failing:8d} {low:9.3f}')
total = re.search(r'^\s*Chip area for top module .*?:\s*([\d.]+)', stat, re.M)
cells = re.search(r'=== design hierarchy ===.*?^\s*(\d+)\s+[\d.E+-]+\s+cells$', stat, re.M | re.S)
if total and cells:
    print(f'{"total":12} {int(cells.group(1)):9d} {"":8} {"":7} {float(total.group(1)):13.1f}')
else:
    print('total area missing')
    failed = True
sys.exit(1 if failed else 0)
