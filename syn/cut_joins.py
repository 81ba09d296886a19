#!/usr/bin/env python3
import argparse
import json
import sys


def load(path, top):
    with open(path) as handle:
        design = json.load(handle)
    module = design['modules'][top]
    ports = module['ports']
    inputs = {}
    for name, port in ports.items():
        if port['direction'] == 'input':
            for index, bit in enumerate(port['bits']):
                if isinstance(bit, int):
                    inputs[bit] = (name, index, len(port['bits']))
    return design, module, ports, inputs


def bit_name(name, index, width):
    return name if width == 1 else f'{name}[{index}]'


# cell input bits that no port, cell or constant drives
def undriven(design, module, ports):
    driven = set()
    for port in ports.values():
        if port['direction'] == 'input':
            driven.update(b for b in port['bits'] if isinstance(b, int))
    read = []
    for cell in module['cells'].values():
        directions = cell.get('port_directions')
        if directions is None:
            definition = design['modules'].get(cell['type'], {}).get('ports', {})
            directions = {pin: port['direction'] for pin, port in definition.items()}
        for pin, bits in cell['connections'].items():
            direction = directions.get(pin)
            if direction is None:
                sys.exit(f'cut_joins.py: no direction for {cell["type"]}.{pin}')
            if direction == 'output':
                driven.update(b for b in bits if isinstance(b, int))
            else:
                read.extend(b for b in bits if isinstance(b, int))
    return {b for b in read if b not in driven}


# output port bits that are an input port bit under another name
def joins(ports, inputs):
    found = {}
    for name, port in ports.items():
        if port['direction'] != 'output':
            continue
        bits = port['bits']
        pairs = [(index, inputs[bit]) for index, bit in enumerate(bits)
                 if isinstance(bit, int) and bit in inputs]
        if pairs:
            found[name] = (len(bits), pairs)
    return found


def plan(args):
    design, module, ports, inputs = load(args.json, args.top)
    found = joins(ports, inputs)
    lines = []
    commands = [f'cd {args.top}']
    for name, (width, pairs) in sorted(found.items()):
        sources = {source for _, (source, _, _) in pairs}
        whole = (len(pairs) == width and len(sources) == 1 and
                 pairs[0][1][2] == width and all(index == j for index, (_, j, _) in pairs))
        if whole:
            lines.append(f'{name} {pairs[0][1][0]}')
        else:
            for index, (source, j, source_width) in pairs:
                lines.append(f'{bit_name(name, index, width)} {bit_name(source, j, source_width)}')
        if len(pairs) == width:
            commands.append(f'delete -port w:{name}')
        else:
            commands += [f'connect -nomap -unset {name}[{index}]' for index, _ in pairs]
    commands.append('cd ..')
    with open(args.joins, 'w') as handle:
        handle.write(''.join(line + '\n' for line in lines))
    with open(args.script, 'w') as handle:
        handle.write(''.join(command + '\n' for command in commands))
    with open(args.undriven, 'w') as handle:
        handle.write(f'{len(undriven(design, module, ports))}\n')
    print(f'cut_joins.py: {len(lines)} joins in {len(found)} output ports of {args.top} dropped')


def check(args):
    design, module, ports, inputs = load(args.json, args.top)
    failed = False
    for name, (width, pairs) in sorted(joins(ports, inputs).items()):
        for index, (source, j, source_width) in pairs:
            print(f'ERROR cut_joins.py: output {bit_name(name, index, width)} is still driven by '
                  f'input {bit_name(source, j, source_width)}')
            failed = True
    with open(args.undriven) as handle:
        before = int(handle.read())
    after = len(undriven(design, module, ports))
    if after > before:
        print(f'ERROR cut_joins.py: {after - before} more cell input bits without a driver '
              'after the joins were dropped')
        failed = True
    if failed:
        sys.exit(1)
    print(f'cut_joins.py: no output port of {args.top} is driven by an input port')


def main():
    parser = argparse.ArgumentParser(
        description='Find the output ports of a cut part that a wire joins to an input port, '
        'or check that none is left.')
    parser.add_argument('mode', choices=['plan', 'check'])
    parser.add_argument('--json', required=True)
    parser.add_argument('--top', required=True)
    parser.add_argument('--joins', help='plan: output, one join a line')
    parser.add_argument('--script', help='plan: yosys commands that drop the joined outputs')
    parser.add_argument('--undriven', required=True,
                        help='count of undriven cell input bits before the joins were dropped')
    args = parser.parse_args()
    if args.mode == 'plan':
        if not (args.joins and args.script):
            parser.error('plan needs --joins and --script')
        plan(args)
    else:
        check(args)


if __name__ == '__main__':
    main()
