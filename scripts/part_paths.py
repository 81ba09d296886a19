#!/usr/bin/env python3
import argparse
import json
import os
import subprocess
import sys
import time
import traceback
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# The arrays of these modules stand for SRAM macros, whose address is registered inside the macro.
RAM_WRAPPERS = {'wfec_ram_sp', 'wfec_ram_2p', 'wfec_ram_tile'}

# a latch has no rule below, so it stops the check
SEQUENTIAL = {'$dff', '$dffe', '$adff', '$adffe', '$sdff', '$sdffe', '$sdffce', '$dffsr',
              '$dffsre', '$aldff', '$aldffe', '$ff'}
SINKS = {'$memwr', '$memwr_v2'}
IGNORED = {'$meminit', '$meminit_v2', '$scopeinfo', '$print', '$check', '$assert', '$assume',
           '$cover', '$live', '$fair'}
BITWISE = {'$and', '$or', '$xor', '$xnor', '$bweqx'}
UNARY = {'$not', '$pos', '$buf'}
PREFIX = {'$add', '$sub', '$mul', '$neg'}
WHOLE = {'$div', '$mod', '$divfloor', '$modfloor', '$pow', '$shl', '$shr', '$sshl', '$sshr',
         '$shift', '$shiftx', '$lut', '$sop', '$tribuf'}
ONE_BIT = {'$reduce_and', '$reduce_or', '$reduce_xor', '$reduce_xnor', '$reduce_bool',
           '$logic_not', '$logic_and', '$logic_or', '$eq', '$ne', '$eqx', '$nex', '$lt', '$le',
           '$gt', '$ge'}

TOP = -1


class CheckError(Exception):
    pass


def config_values(config, run, names):
    separator = '@@'
    recipe = separator.join(f'$({name})' for name in names)
    env = {key: value for key, value in os.environ.items()
           if key not in ('MAKEFLAGS', 'MAKELEVEL', 'MFLAGS', 'MAKEOVERRIDES')}
    result = subprocess.run(
        ['make', '-s', '--no-print-directory', '-f', str(config),
         '--eval', f"wfec-part-paths-print: ; @echo '{recipe}'",
         f'DESIGN_CONFIG={config}', f'WFEC_PNR={run}', 'wfec-part-paths-print'],
        capture_output=True, text=True, env=env, check=False)
    if result.returncode != 0:
        raise CheckError(f'make could not read {config} for WFEC_PNR={run}:\n{result.stderr}')
    values = result.stdout.strip().split(separator)
    if len(values) != len(names):
        raise CheckError(f'unexpected output of make for WFEC_PNR={run}: {result.stdout!r}')
    return dict(zip(names, (value.split() for value in values)))


def read_parts(config, names):
    parts = []
    for name in names:
        cut_parts = config_values(config, name, ['WFEC_CUT_PARTS'])['WFEC_CUT_PARTS']
        run = f'{name}_synth' if name in cut_parts else name
        values = config_values(config, run, ['DESIGN_NAME', 'WFEC_CUT_UNITS'])
        if len(values['DESIGN_NAME']) != 1:
            raise CheckError(f'part {name}: no single DESIGN_NAME in {config}')
        cuts = []
        for pair in values['WFEC_CUT_UNITS']:
            module, _, instance = pair.partition(':')
            if not instance:
                raise CheckError(f'part {name}: cut unit {pair} is not module:instance')
            cuts.append((module, instance))
        parts.append({'name': name, 'top': values['DESIGN_NAME'][0], 'cuts': cuts})
    return parts


def base_name(module):
    return module.split('$', 1)[0]


def parameter(cell, name, default=0):
    value = cell['parameters'].get(name)
    if value is None:
        return default
    if isinstance(value, int):
        return value
    return int(value.replace('x', '0').replace('z', '0') or '0', 2)


class Netlist:
    def __init__(self, design, top):
        self.modules = design['modules']
        if top not in self.modules:
            raise CheckError(f'top module {top} is missing from the netlist')
        self.parent = []
        self.constant = []
        self.cells = []
        self.names = []
        self.instances = {'': top}
        self.walk(top, '', {})
        self.resolve()

    def new_bit(self):
        self.parent.append(len(self.parent))
        self.constant.append(False)
        return len(self.parent) - 1

    def find(self, bit):
        root = bit
        while self.parent[root] != root:
            root = self.parent[root]
        while self.parent[bit] != root:
            self.parent[bit], bit = root, self.parent[bit]
        return root

    def union(self, first, second):
        first, second = self.find(first), self.find(second)
        if first != second:
            self.parent[second] = first

    def walk(self, module_name, path, local):
        module = self.modules[module_name]

        def bit(local_bit):
            if isinstance(local_bit, str):
                return None
            if local_bit not in local:
                local[local_bit] = self.new_bit()
            return local[local_bit]

        for cell_name, cell in module['cells'].items():
            cell_type = cell['type']
            if cell_type in self.modules:
                self.enter(cell_type, path, cell_name, cell, bit)
                continue
            if cell_type.startswith('$') and cell_type not in IGNORED:
                connections = {port: [bit(value) for value in values]
                               for port, values in cell['connections'].items()}
                self.cells.append({'path': path, 'module': base_name(module_name),
                                   'name': cell_name, 'type': cell_type,
                                   'cell': cell, 'connections': connections,
                                   'directions': cell.get('port_directions', {})})
            elif cell_type not in IGNORED:
                raise CheckError(f'{path or "top"}: cell {cell_name} of unknown module {cell_type}')

        for net_name, net in module['netnames'].items():
            if net.get('hide_name'):
                continue
            self.names.append((f'{path}.{net_name}' if path else net_name,
                               [bit(value) for value in net['bits']]))

    def enter(self, child_name, path, instance, cell, parent_bit):
        child = self.modules[child_name]
        child_path = f'{path}.{instance}' if path else instance
        self.instances[child_path] = child_name
        child_local = {}
        for port, info in child['ports'].items():
            outer = cell['connections'].get(port, [])
            for index, inner in enumerate(info['bits']):
                outer_bit = parent_bit(outer[index]) if index < len(outer) else None
                if isinstance(inner, str):
                    if outer_bit is not None:
                        self.constant[outer_bit] = True
                    continue
                if inner not in child_local:
                    child_local[inner] = self.new_bit()
                if outer_bit is None:
                    self.constant[child_local[inner]] = True
                else:
                    self.union(child_local[inner], outer_bit)
        self.walk(child_name, child_path, child_local)

    def resolve(self):
        roots = [self.find(bit) for bit in range(len(self.parent))]
        constant = [False] * len(roots)
        for bit, flag in enumerate(self.constant):
            if flag:
                constant[roots[bit]] = True
        self.constant = constant
        for cell in self.cells:
            cell['connections'] = {
                port: [None if value is None or constant[roots[value]] else roots[value]
                       for value in values]
                for port, values in cell['connections'].items()}
        self.names = [(name, [None if value is None else roots[value] for value in bits])
                      for name, bits in self.names]


def extend(bits, signed, width):
    if len(bits) >= width:
        return bits[:width]
    fill = bits[-1] if signed and bits else None
    return bits + [fill] * (width - len(bits))


# (output bit, input bits) of a combinational cell
def dependencies(cell):
    cell_type = cell['type']
    ports = cell['connections']
    raw = cell['cell']

    def signal(name, signed_name=None):
        bits = ports.get(name, [])
        if signed_name is None:
            return bits
        return extend(bits, parameter(raw, signed_name), len(ports['Y']))

    if cell_type in BITWISE:
        a, b = signal('A', 'A_SIGNED'), signal('B', 'B_SIGNED')
        return [(y, [a[i], b[i]]) for i, y in enumerate(ports['Y'])]
    if cell_type in UNARY:
        a = signal('A', 'A_SIGNED')
        return [(y, [a[i]]) for i, y in enumerate(ports['Y'])]
    if cell_type in PREFIX:
        a = signal('A', 'A_SIGNED')
        b = signal('B', 'B_SIGNED') if 'B' in ports else []
        return [(y, a[:i + 1] + b[:i + 1]) for i, y in enumerate(ports['Y'])]
    if cell_type in ONE_BIT:
        inputs = ports.get('A', []) + ports.get('B', [])
        return [(ports['Y'][0], inputs)] if ports['Y'] else []
    if cell_type in WHOLE:
        inputs = [value for port, values in ports.items()
                  if cell['directions'].get(port) == 'input' for value in values]
        return [(y, inputs) for y in ports['Y']]
    if cell_type == '$mux':
        a, b, s = ports['A'], ports['B'], ports['S']
        return [(y, [a[i], b[i]] + s) for i, y in enumerate(ports['Y'])]
    if cell_type == '$bwmux':
        a, b, s = ports['A'], ports['B'], ports['S']
        return [(y, [a[i], b[i], s[i]]) for i, y in enumerate(ports['Y'])]
    if cell_type == '$pmux':
        a, b, s = ports['A'], ports['B'], ports['S']
        width = len(a)
        return [(y, [a[i]] + b[i::width] + s) for i, y in enumerate(ports['Y'])]
    if cell_type == '$bmux':
        a, s = ports['A'], ports['S']
        width = len(ports['Y'])
        return [(y, a[i::width] + s) for i, y in enumerate(ports['Y'])]
    if cell_type == '$demux':
        a, s = ports['A'], ports['S']
        width = len(a)
        return [(y, [a[i % width]] + s) for i, y in enumerate(ports['Y'])]
    if cell_type in ('$memrd', '$memrd_v2'):
        inputs = ports.get('ADDR', []) + ports.get('EN', [])
        return [(y, inputs) for y in ports['DATA']]
    raise CheckError(f'{cell["path"] or "top"}: cell {cell["name"]} of type {cell_type} '
                     'has no dependency rule')


def is_registered(cell):
    cell_type = cell['type']
    if cell_type in SEQUENTIAL:
        return True
    if cell_type in ('$memrd', '$memrd_v2'):
        return bool(parameter(cell['cell'], 'CLK_ENABLE')) or cell['module'] in RAM_WRAPPERS
    return False


def within(path, region):
    return region == '' or path == region or path.startswith(region + '.')


def locate_parts(parts, instances):
    paths_of = defaultdict(list)
    for path, module in instances.items():
        paths_of[base_name(module)].append(path)
    for part in parts:
        tops = paths_of.get(part['top'], [])
        if len(tops) != 1:
            raise CheckError(f'part {part["name"]}: module {part["top"]} has {len(tops)} '
                             'instances in the engine, not one')
        part['path'] = tops[0]
        part['cut_paths'] = []
        for module, instance in part['cuts']:
            path = f'{part["path"]}.{instance}' if part['path'] else instance
            if base_name(instances.get(path, '')) != module:
                raise CheckError(f'part {part["name"]}: cut unit {module}:{instance} not found')
            part['cut_paths'].append(path)


def owners(path, parts):
    return [index for index, part in enumerate(parts)
            if within(path, part['path'])
            and not any(within(path, cut) for cut in part['cut_paths'])]


class Check:
    def __init__(self, netlist, parts):
        self.netlist = netlist
        self.parts = parts
        self.count = len(parts)
        self.raw_mask = (1 << self.count) - 1
        self.driver = {}
        self.rules = {}
        self.part_of = []
        owner_cache = {}
        for index, cell in enumerate(netlist.cells):
            path = cell['path']
            if path not in owner_cache:
                owner_cache[path] = owners(path, parts)
            found = owner_cache[path]
            self.part_of.append(found[0] if len(found) == 1 else TOP)
            cell['owners'] = found
            registered = is_registered(cell)
            cell['registered'] = registered
            outputs = []
            if registered:
                outputs = [value for port, values in cell['connections'].items()
                           if cell['directions'].get(port) == 'output' for value in values]
            elif cell['type'] not in SINKS:
                rules = dependencies(cell)
                for output, inputs in rules:
                    if output is not None:
                        self.rules[output] = [value for value in inputs if value is not None]
                outputs = [output for output, _ in rules]
            for output in outputs:
                if output is None:
                    continue
                if output in self.driver:
                    other = netlist.cells[self.driver[output]]
                    raise CheckError(f'net driven by {cell["path"]}:{cell["name"]} and '
                                     f'{other["path"]}:{other["name"]}')
                self.driver[output] = index
        self.state = {}

    def token(self, origin, part):
        return 1 << (self.count + origin * self.count + part)

    # a bit's origin parts, and one flag for each (origin, part) of a path that crossed a part
    def value(self, bit):
        if bit in self.state:
            return self.state[bit]
        stack = [bit]
        active = set()
        while stack:
            current = stack[-1]
            if current in self.state:
                stack.pop()
                continue
            index = self.driver.get(current)
            if index is None:
                self.state[current] = 0
                stack.pop()
                continue
            part = self.part_of[index]
            cell = self.netlist.cells[index]
            if cell['registered']:
                self.state[current] = 0 if part == TOP else 1 << part
                stack.pop()
                continue
            pending = [value for value in self.rules[current] if value not in self.state]
            if pending:
                if current in active:
                    raise CheckError(f'combinational loop through {cell["path"]}:{cell["name"]}')
                active.add(current)
                stack.extend(pending)
                continue
            active.discard(current)
            combined = 0
            for value in self.rules[current]:
                combined |= self.state[value]
            if part == TOP:
                self.state[current] = combined
            else:
                crossed = 0
                raw = combined & self.raw_mask
                for origin in range(self.count):
                    if origin != part and raw >> origin & 1:
                        crossed |= self.token(origin, part)
                for origin in range(self.count):
                    crossed |= combined & self.token(origin, part)
                self.state[current] = (1 << part) | crossed
            stack.pop()
        return self.state[bit]

    # (part, origin, end part, end bit) of every load reached across a part
    def crossings(self):
        for index, cell in enumerate(self.netlist.cells):
            end = self.part_of[index]
            if end == TOP:
                continue
            for port, values in cell['connections'].items():
                if cell['directions'].get(port) != 'input':
                    continue
                for bit in values:
                    if bit is None:
                        continue
                    crossed = self.value(bit) >> self.count
                    if not crossed:
                        continue
                    for origin in range(self.count):
                        for part in range(self.count):
                            if part != end and crossed >> (origin * self.count + part) & 1:
                                yield part, origin, end, bit

    # bits of the origin part that reach the end bit through the part's cells
    def starts(self, end_bit, part, origin):
        found = set()
        seen = set()
        stack = [(end_bit, False)]
        while stack:
            bit, crossed = stack.pop()
            if (bit, crossed) in seen:
                continue
            seen.add((bit, crossed))
            index = self.driver.get(bit)
            if index is None:
                continue
            owner = self.part_of[index]
            if owner == origin:
                if crossed:
                    found.add(bit)
                continue
            if self.netlist.cells[index]['registered'] or owner not in (part, TOP):
                continue
            for value in self.rules[bit]:
                stack.append((value, crossed or owner == part))
        return found


def bit_names(netlist, wanted):
    names = defaultdict(list)
    for name, bits in netlist.names:
        for index, bit in enumerate(bits):
            if bit in wanted:
                names[bit].append((name, index, len(bits)))
    return names


def pick_name(candidates, region, cuts):
    def rank(entry):
        name = entry[0]
        inside = within(name.rsplit('.', 1)[0] if '.' in name else '', region) and not any(
            within(name.rsplit('.', 1)[0] if '.' in name else '', cut) for cut in cuts)
        depth = name.count('.')
        return (not inside, depth == 0, depth, name)
    if not candidates:
        return '(unnamed)'
    name, _, _ = min(candidates, key=rank)
    return name


def build_netlist(args, root, filelist):
    args.build.mkdir(parents=True, exist_ok=True)
    build = args.build.resolve()
    netlist_path = build / 'netlist.json'
    netlist_path.unlink(missing_ok=True)
    env = dict(os.environ, WFEC_PATHS_KMAX=args.kmax, WFEC_PATHS_FILELIST=str(filelist),
               WFEC_PATHS_TOP=args.top, WFEC_PATHS_JSON=str(netlist_path))
    log = build / 'yosys.log'
    result = subprocess.run(['yosys', '-q', '-l', str(log), '-c',
                             str(ROOT / 'scripts' / 'part_paths.tcl')],
                            cwd=root, env=env, capture_output=True, text=True, check=False)
    if result.returncode != 0 or not netlist_path.is_file():
        raise CheckError(f'yosys failed, see {log}\n{result.stderr[-2000:]}')
    try:
        with open(netlist_path) as handle:
            design = json.load(handle)
        return Netlist(design, args.top)
    except (ValueError, KeyError, IndexError, TypeError, AttributeError) as error:
        raise CheckError(f'cannot read the netlist {netlist_path}: {error!r}') from error


def path_findings(check, parts, groups, names):
    findings = []
    for (part, origin, end), bit_pairs in sorted(groups.items()):
        lines = defaultdict(int)
        for start_bit, end_bit in bit_pairs:
            start = pick_name(names[start_bit], parts[origin]['path'], parts[origin]['cut_paths'])
            finish = pick_name(names[end_bit], parts[end]['path'], parts[end]['cut_paths'])
            lines[(start, finish)] += 1
        for (start, finish), count in sorted(lines.items()):
            findings.append(f'path through {parts[part]["name"]}: from {start} '
                            f'({parts[origin]["name"]}) to {finish} ({parts[end]["name"]}), '
                            f'{count} bit pair{"s" if count > 1 else ""}')
    return findings


def outside_findings(check, parts, top, names, loads):
    netlist = check.netlist

    def reached(bits):
        found = set()
        seen = set()
        stack = list(bits)
        while stack:
            bit = stack.pop()
            if bit in seen:
                continue
            seen.add(bit)
            for index in loads.get(bit, ()):
                if check.part_of[index] != TOP:
                    found.add(parts[check.part_of[index]]['name'])
                elif not netlist.cells[index]['registered']:
                    stack.extend(netlist.cells[index]['outputs'])
        return found

    groups = {}
    for index, cell in enumerate(netlist.cells):
        if check.part_of[index] != TOP:
            continue
        shared = ', '.join(parts[owner]['name'] for owner in cell['owners'])
        origins = 0
        for port, values in cell['connections'].items():
            if cell['directions'].get(port) == 'input':
                for bit in values:
                    if bit is not None:
                        origins |= check.value(bit) & check.raw_mask
        sources = ' '.join(part['name'] for number, part in enumerate(parts)
                           if origins >> number & 1) or 'no part'
        targets = ' '.join(sorted(reached(cell['outputs']))) or 'no part'
        key = (cell['path'] or top, f'in {shared}' if shared else 'in no part', sources, targets)
        types, driven = groups.setdefault(key, (defaultdict(int), set()))
        types[cell['type']] += 1
        driven.update(name.split('[')[0] for name in
                      (pick_name(names[bit], '', []) for bit in cell['outputs'])
                      if name != '(unnamed)')

    findings = []
    for (where, membership, sources, targets), (types, driven) in sorted(groups.items()):
        listed = ', '.join(f'{count} {cell_type}' for cell_type, count in sorted(types.items()))
        findings.append(f'cells outside one part: {where} ({membership}), {listed}, from {sources} '
                        f'to {targets}, driving {", ".join(sorted(driven)) or "unnamed nets"}')
    return findings


def run(args):
    root = args.root.resolve()
    config = (args.config or root / 'syn' / 'config.mk').resolve()
    filelist = (args.filelist or root / 'rtl' / 'wfec.f').resolve()
    parts = read_parts(config, args.parts.split())
    if not parts:
        raise CheckError('no layout part given')
    netlist = build_netlist(args, root, filelist)
    locate_parts(parts, netlist.instances)
    check = Check(netlist, parts)

    cells = defaultdict(int)
    for index in range(len(netlist.cells)):
        cells[check.part_of[index]] += 1
    for index, part in enumerate(parts):
        if not cells[index]:
            raise CheckError(f'part {part["name"]} holds no cell')

    # ends first, then the starts of each end
    ends = defaultdict(set)
    for part, origin, end, bit in check.crossings():
        ends[(part, origin, end)].add(bit)
    groups = defaultdict(set)
    wanted = set()
    for (part, origin, end), end_bits in ends.items():
        for end_bit in end_bits:
            for start_bit in check.starts(end_bit, part, origin):
                groups[(part, origin, end)].add((start_bit, end_bit))
                wanted.update((start_bit, end_bit))

    for index, cell in enumerate(netlist.cells):
        cell['outputs'] = []
        if check.part_of[index] == TOP:
            cell['outputs'] = [value for port, values in cell['connections'].items()
                               if cell['directions'].get(port) == 'output' for value in values
                               if value is not None]
            wanted.update(cell['outputs'])
    loads = defaultdict(set)
    for index, cell in enumerate(netlist.cells):
        for port, values in cell['connections'].items():
            if cell['directions'].get(port) == 'input':
                for bit in values:
                    if bit in wanted:
                        loads[bit].add(index)

    names = bit_names(netlist, wanted)
    findings = path_findings(check, parts, groups, names)
    findings += outside_findings(check, parts, args.top, names, loads)
    summary = ', '.join(f'{part["name"]} {cells[index]}' for index, part in enumerate(parts))
    print(f'part-paths: WFEC_KMAX={args.kmax or "default"}, word-level cells per part: {summary}, '
          f'outside one part {cells[TOP]}')
    return findings


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--parts', required=True, help='layout parts of the config, in one string')
    parser.add_argument('--root', type=Path, default=ROOT,
                        help='tree of the design, which the file list is relative to')
    parser.add_argument('--config', type=Path, help='default ROOT/syn/config.mk')
    parser.add_argument('--filelist', type=Path, help='default ROOT/rtl/wfec.f')
    parser.add_argument('--top', default='wfec_top')
    parser.add_argument('--kmax', default='', help='WFEC_KMAX, the package default if empty')
    parser.add_argument('--build', type=Path, default=ROOT / 'build' / 'part_paths')
    args = parser.parse_args()

    started = time.monotonic()
    try:
        findings = run(args)
    except CheckError as error:
        print(f'part-paths: error: {error}')
        return 2
    # exit 1 stands for findings, so a fault of the script itself must not end with it
    except Exception:
        traceback.print_exc()
        print('part-paths: error: the check stopped, see the traceback above')
        return 2
    for finding in findings:
        print(finding)
    elapsed = time.monotonic() - started
    if findings:
        print(f'part-paths: {len(findings)} findings ({elapsed:.0f} s)')
        return 1
    print(f'part-paths: no combinational path crosses a part ({elapsed:.0f} s)')
    return 0


if __name__ == '__main__':
    sys.exit(main())
