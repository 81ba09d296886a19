#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

parser = argparse.ArgumentParser()
parser.add_argument('--target', default='synth', help='make target that ran the flow')
parser.add_argument('stat', type=Path, help="yosys cell statistics (synth_stat.txt)")
parser.add_argument('synth', type=Path, help='sta.tcl log of the synthesized netlist')
parser.add_argument('place', type=Path, nargs='?',
                    help='sta.tcl log after global placement, left out when it was not run')
args = parser.parse_args()
stat_path, synth_path, place_path = args.stat, args.synth, args.place
failed = False


def section(text, title):
    match = re.search(r'^== ' + re.escape(title) + r'\n(.*?)(?=^== |\Z)', text, re.M | re.S)
    return match.group(1) if match else None


def value(text, label):
    match = re.search(r'^' + label + r'(?: max| min)?\s+(-?[\d.]+)', text or '', re.M)
    return float(match.group(1)) if match else None


def missing(what, path):
    global failed
    print(f'  {what}: section missing in {path}')
    failed = True


def timing(path, titles, stage):
    """Print the worst slacks and the critical path; return the worst slack per instance."""
    text = path.read_text(errors='replace') if path.exists() else ''
    print(f'Slow corner, {stage}')
    for title in titles:
        body = section(text, title)
        wns = value(body, 'worst slack')
        tns = value(body, 'tns')
        if wns is None:
            missing(title, path)
            continue
        line = f'  {title}: worst slack {wns:.3f} ns'
        if tns is not None:
            line += f', total negative slack {tns:.3f} ns'
        print(line)

    body = section(text, 'critical path')
    if body is None or 'data arrival time' not in body:
        missing('critical path', path)
    else:
        for kind, pin in re.findall(r'^(Startpoint|Endpoint): (\S+)', body, re.M):
            print(f'  critical path {kind.lower()}: {pin}')
        arrival = body.split('data arrival time')[0]
        instances = []
        for pin, cell in re.findall(
                r'^\s*(?:\d+\s+)?-?[\d.]+\s+-?[\d.]+ [\^v] (\S+) \((\S+)\)$', arrival, re.M):
            instance = pin.rsplit('/', 1)[0]
            if not re.match(r'sg13g2_buf_', cell) and (not instances or instances[-1] != instance):
                instances.append(instance)
        fanout = max((int(n) for n in re.findall(r'^\s+(\d+)\s+-?[\d.]+\s+-?[\d.]+\s', body,
                                                 re.M)), default=0)
        print(f'  logic levels on it, buffers left out: {max(len(instances) - 1, 0)}, '
              f'largest fanout: {fanout}')

    worst = {}
    for pin, slack in re.findall(
            r'^(\S+) \(.*?\)\s+-?[\d.]+\s+-?[\d.]+\s+(-?[\d.]+) \((?:MET|VIOLATED)\)',
            section(text, 'endpoints') or '', re.M):
        match = re.match(r'(u_[a-z0-9_]+)[./]', pin)
        instance = match.group(1) if match else 'top' if '/' in pin else 'ports'
        count, failing, low = worst.get(instance, (0, 0, float('inf')))
        worst[instance] = (count + 1, failing + (float(slack) < 0), min(low, float(slack)))
    if not worst:
        missing('endpoints', path)

    body = section(text, 'high fanout nets')
    if body is None or section(text, 'end') is None:
        missing('high fanout nets', path)
    else:
        nets = re.findall(r'^(\S+) (\d+) (\S+)$', body, re.M)
        if len(nets) != len(body.strip().splitlines()):
            print(f'  high fanout nets: unparsed line in {path}')
            failed = True
        print(f'  nets with over 500 loads: {len(nets)}')
        for net, loads, driver in sorted(nets, key=lambda item: -int(item[1])):
            print(f'    {net}: {loads} loads, driven by {driver}')
    print()
    return worst


synth = timing(synth_path, ('setup, all paths', 'setup, data paths'),
               f'synthesized netlist (make {args.target})')
place_stage = f'after global placement and repair_design, 3_4_place_resized (make {args.target})'
if place_path is None:
    print(f'Slow corner, {place_stage}: not run')
    print()
    place = {}
else:
    place = timing(place_path, ('setup, all paths',), place_stage)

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


def slack_columns(worst, instance):
    count, failing, low = worst.pop(instance, (0, 0, None))
    if not count:
        return f'{"":9} {"":8} {"":9}'
    return f'{count:9d} {failing:8d} {low:9.3f}'


print('Per top-level instance: worst setup slack at the slow corner on the synthesized netlist')
print('(data paths) and after placement (all paths), with endpoint and failing endpoint counts')
print(f'{"instance":15} {"cells":>9} {"flops":>8} {"macros":>7} {"area um2":>13} '
      f'{"endpoints":>9} {"failing":>8} {"wns synth":>9} '
      f'{"endpoints":>9} {"failing":>8} {"wns place":>9}')
for name, (cells, flops, macros, area) in sorted(modules.items(), key=lambda item: -item[1][3]):
    instance = name.split('.')[-1] if '.' in name else name
    print(f'{instance:15} {cells:9d} {flops:8d} {macros:7d} {area:13.1f} '
          f'{slack_columns(synth, instance)} {slack_columns(place, instance)}')
for instance in sorted(set(synth) | set(place)):
    print(f'{instance:15} {"":9} {"":8} {"":7} {"":13} '
          f'{slack_columns(synth, instance)} {slack_columns(place, instance)}')
total = re.search(r'^\s*Chip area for top module .*?:\s*([\d.]+)', stat, re.M)
cells = re.search(r'=== design hierarchy ===.*?^\s*(\d+)\s+[\d.E+-]+\s+cells$', stat, re.M | re.S)
if total and cells:
    print(f'{"total":12} {int(cells.group(1)):9d} {"":8} {"":7} {float(total.group(1)):13.1f}')
elif len(modules) > 1:
    print('total area missing')
    failed = True
sys.exit(1 if failed else 0)
