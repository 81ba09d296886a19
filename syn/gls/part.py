#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
PDK = Path(os.environ['PDK_ROOT']) / 'ihp-sg13g2' / 'libs.ref'
STDCELL = PDK / 'sg13g2_stdcell'
SRAM = PDK / 'sg13g2_sram'
SRAM_CORES = ['RM_IHPSG13_1P_core_behavioral_bm_bist.v',
              'RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v',
              'RM_IHPSG13_2P_core_behavioral_ideal.v']

# the turbo tests reach wfec_siso, the convolutional tests wfec_vit
TESTS = {
    'siso': ['tc_k40', 'tc_m64_m68_m416'],
    'vit': ['cc_k40', 'cc_k512'],
    'vit_metric': ['cc_k40', 'cc_k512'],
    'vit_rest': ['cc_k40', 'cc_k512'],
}
DEFAULT_TESTS = ['tc_k40', 'cc_k40']

# One-bit payload outputs are left out of the reset check, because they are registers without
# reset that only their qualifier (the value here) makes valid.
PAYLOAD = {
    'o_wlast': 'o_wvalid',
    'o_best_bites': 'o_best_done',
    'o_bite_any': 'o_best_done',
}

RESET_CYCLES = 16
CHECK_CYCLES = 64


def config(name):
    done = subprocess.run(
        ['make', '-s', '--no-print-directory', '-f', 'syn/config.mk',
         '--eval', 'wfec-print-%:\n\t@echo $($*)',
         f'DESIGN_CONFIG={ROOT / "syn" / "config.mk"}', f'wfec-print-{name}'],
        cwd=ROOT, capture_output=True, text=True, check=True)
    return done.stdout.split()


def strip_comments(text):
    return re.sub(r'//[^\n]*', '', re.sub(r'/\*.*?\*/', '', text, flags=re.S))


def rtl_header(module):
    text = (ROOT / 'rtl' / f'{module}.sv').read_text()
    match = re.search(rf'^module {module}\b.*?\n\);', text, re.S | re.M)
    if not match:
        sys.exit(f'part.py: no port list of {module} in rtl/{module}.sv')
    return match.group(0)


def split_top(text, separator):
    parts, depth, start = [], 0, 0
    for i, c in enumerate(text):
        if c in '([{':
            depth += 1
        elif c in ')]}':
            depth -= 1
        elif c == separator and depth == 0:
            parts.append(text[start:i])
            start = i + 1
    parts.append(text[start:])
    return parts


# ports of an RTL module as (direction, type, name), in order
def rtl_ports(module):
    header = strip_comments(rtl_header(module))
    body = header[header.index(module) + len(module):]
    body = re.sub(r'^\s*import\s+[\w:*, ]+;', '', body)
    body = body.strip()
    if body.startswith('#'):
        depth = 0
        for i, c in enumerate(body):
            if c == '(':
                depth += 1
            elif c == ')':
                depth -= 1
                if depth == 0:
                    body = body[i + 1:].strip()
                    break
    body = body.strip()
    if not (body.startswith('(') and body.endswith(');')):
        sys.exit(f'part.py: cannot read the port list of {module}')
    ports = []
    direction, kind = None, None
    for chunk in split_top(body[1:-2], ','):
        words = chunk.split()
        if not words:
            continue
        name = words[-1]
        if words[0] in ('input', 'output', 'inout'):
            direction = words[0]
            kind = ' '.join(words[1:-1])
        if not re.fullmatch(r'\w+', name) or direction is None:
            sys.exit(f'part.py: cannot read the port "{chunk.strip()}" of {module}')
        ports.append((direction, kind, name))
    return ports


# ports of the flattened netlist as (direction, width, name)
def netlist_ports(path, module):
    text = path.read_text()
    start = text.index(f'\nmodule {module}(')
    end = text.index('\nendmodule', start)
    ports = []
    for m in re.finditer(r'^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?(\S+);',
                         text[start:end], re.M):
        direction, high, low, name = m.groups()
        if not re.fullmatch(r'\w+', name) or (high and int(low) != 0):
            sys.exit(f'part.py: unexpected netlist port {m.group(0).strip()}')
        ports.append((direction, int(high) + 1 if high else 1, name))
    return ports


# joins that the cut dropped: output port (or bit) of the part, and the input port (or bit) or
# block port it was a wire from
def read_joins(path):
    found = []
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if len(words) != 2:
            sys.exit(f'part.py: cannot read the join "{line}" in {path}')
        found.append(tuple(words))
    return found


def split_bit(name):
    match = re.fullmatch(r'(\w+)(?:\[(\d+)\])?', name)
    if not match:
        sys.exit(f'part.py: cannot read the port name {name}')
    return match.group(1), None if match.group(2) is None else int(match.group(2))


def instance_lines(module, instance, connections):
    width = max(len(port) for port, _ in connections)
    lines = [f'  {module} {instance} (']
    for i, (port, net) in enumerate(connections):
        comma = ',' if i < len(connections) - 1 else ''
        lines.append(f'      .{port:<{width}}({net}){comma}')
    lines.append('  );')
    return lines


def width_check(expression, width):
    return (f'    if ($bits({expression}) != {width}) $fatal(1, "ERROR gate-level wrapper: '
            f'{expression} is %0d bits, the netlist port {width}", $bits({expression}));')


def split_pin(name, cut):
    owner = [instance for _, instance in cut if name.startswith(instance + '_')]
    if not owner:
        sys.exit(f'part.py: netlist port {name} is neither a port of the top '
                 'nor a pin of a cut unit')
    instance = max(owner, key=len)
    return instance, name[len(instance) + 1:]


def wrapper(top, ports, cut, source, joins):
    header = rtl_header(top)
    own = {name: direction for direction, _, name in rtl_ports(top)}
    lines = [f'// made by syn/gls/part.py from {source}', header, '']
    connections = []
    checks = []
    declarations = []
    units = []
    pins = {}
    widths = {name: width for _, width, name in ports}

    # An output that the cut dropped whole is wired here, one that lost some bits takes the
    # netlist's other bits through its own net.
    joined = {}
    for output, source in joins:
        name, index = split_bit(output)
        joined.setdefault(name, []).append((index, source))
    assigns = []
    for name, bits in joined.items():
        if name in widths:
            if any(index is None for index, _ in bits):
                sys.exit(f'part.py: {name} is dropped whole but still a port of the netlist')
            width = widths[name]
            sources = {index: source for index, source in bits}
            assigns += [f'  assign {name}[{i}] = {sources.get(i, f"{name}_gates[{i}]")};'
                        for i in range(width)]
        else:
            if any(index is None for index, _ in bits):
                if len(bits) != 1:
                    sys.exit(f'part.py: {name} is joined whole and by bits')
                source_name, source_index = split_bit(bits[0][1])
                width = 1 if source_index is not None else widths.get(source_name)
                if width is None:
                    sys.exit(f'part.py: the join source {bits[0][1]} is not a netlist port')
                assigns.append(f'  assign {name} = {bits[0][1]};')
            else:
                width = max(index for index, _ in bits) + 1
                if sorted(index for index, _ in bits) != list(range(width)):
                    sys.exit(f'part.py: {name} is dropped but its bits are not all joined')
                assigns += [f'  assign {name}[{i}] = {source};' for i, source in sorted(bits)]
        joined[name] = width
        if name in widths:
            continue
        if name not in own:
            pins[split_pin(name, cut)] = ('output', width, name)
            declarations.append(f'  logic [{width - 1}:0] {name};')
        elif own[name] != 'output':
            sys.exit(f'part.py: the cut dropped {name}, an {own[name]} of {top}')
        else:
            checks.append(width_check(name, width))

    for direction, width, name in ports:
        gates = f'{name}_gates' if name in joined else name
        if name in own:
            if own[name] != direction:
                sys.exit(f'part.py: {name} is an {direction} of the netlist and an {own[name]} '
                         f'of {top}')
            if gates != name:
                declarations.append(f'  logic [{width - 1}:0] {gates};')
            connections.append((name, gates))
            checks.append(width_check(name, width))
            continue
        pins[split_pin(name, cut)] = (direction, width, name)
        declarations.append(f'  logic [{width - 1}:0] {name};')
        if gates != name:
            declarations.append(f'  logic [{width - 1}:0] {gates};')
        connections.append((name, gates))
    missing = set(own) - {name for _, _, name in ports} - set(joined)
    if missing:
        sys.exit(f'part.py: the netlist lacks the ports {", ".join(sorted(missing))} of {top}')

    for module, instance in cut:
        unit = []
        for direction, kind, pin in rtl_ports(module):
            if pin in ('i_clk', 'i_rst_n'):
                unit.append((pin, pin))
                continue
            if (instance, pin) not in pins:
                sys.exit(f'part.py: the netlist has no port for {instance}.{pin}')
            netlist_direction, width, name = pins.pop((instance, pin))
            # the cut turns the unit's inputs into outputs of the part
            if (direction, netlist_direction) not in (('input', 'output'), ('output', 'input')):
                sys.exit(f'part.py: {name} is an {netlist_direction} of the netlist '
                         f'and {instance}.{pin} an {direction}')
            # a named type (an enum in particular) takes its input through a cast
            named = len(kind.split()) == 1 and kind not in ('logic', 'wire')
            if direction == 'input' and named:
                unit.append((pin, f"{kind.split()[0]}'({name})"))
            else:
                unit.append((pin, name))
            checks.append(width_check(f'{instance}.{pin}', width))
        units += [''] + instance_lines(module, instance, unit)
    if pins:
        sys.exit('part.py: netlist ports without a unit pin: ' +
                 ', '.join(name for _, _, name in pins.values()))

    lines += declarations
    if declarations:
        lines.append('')
    lines += instance_lines(f'{top}_gates', 'u_gates', connections)
    if assigns:
        lines += ['', '  // joins that the cut dropped'] + assigns
    lines += units
    lines += ['', '  initial begin'] + checks + ['  end', '', 'endmodule', '']
    return '\n'.join(lines)


def reset_tb(top, ports, checked, source):
    lines = [f'// made by syn/gls/part.py from {source}', 'module wfec_gls_part_reset_tb;', '',
             f'  localparam int unsigned RESET_CYCLES = {RESET_CYCLES};',
             f'  localparam int unsigned CHECK_CYCLES = {CHECK_CYCLES};', '']
    for direction, width, name in ports:
        kind = 'logic' if direction == 'input' else 'wire'
        lines.append(f'  {kind} [{width - 1}:0] {name};')
    lines += ['  int unsigned unknown;', '']
    lines += instance_lines(top, 'u_dut', [(name, name) for _, _, name in ports])
    lines += ['', '  initial begin', '    i_clk = 1\'b0;', '    forever #5 i_clk = !i_clk;',
              '  end', '', '  // idle inputs, every one known', '  initial begin']
    lines += [f"    {name} = '0;" for direction, _, name in ports
              if direction == 'input' and name not in ('i_clk', 'i_rst_n')]
    lines += ['  end', '', '  task automatic check_known(input int unsigned cycle);']
    for name in checked:
        lines += [f'    if ($isunknown({name})) begin',
                  f'      $display("ERROR cycle %0d after reset: {name} = %b", cycle, {name});',
                  '      unknown++;', '    end']
    lines += ['  endtask', '', '  // every flop starts at x, which the synchronous reset must clear',
              '  initial begin', '    unknown = 0;', "    i_rst_n = 1'b0;",
              '    repeat (RESET_CYCLES) @(posedge i_clk);', "    #1 i_rst_n = 1'b1;",
              '    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin',
              '      @(negedge i_clk);', '      check_known(cycle);', '    end',
              '    if (unknown == 0) begin',
              f'      $display("RESULT PASS {len(checked)} outputs known for %0d cycles after '
              'reset", CHECK_CYCLES);',
              '    end else begin',
              '      $display("RESULT FAIL outputs unknown %0d times", unknown);', '    end',
              '    $finish;', '  end', '', 'endmodule', '']
    return '\n'.join(lines)


def run(command, log, env=None):
    print('part.py: ' + ' '.join(str(c) for c in command), flush=True)
    with open(log, 'w') as handle:
        done = subprocess.run([str(c) for c in command], cwd=ROOT, stdout=handle,
                              stderr=subprocess.STDOUT, env=env)
    return done.returncode


def main():
    parser = argparse.ArgumentParser(
        description="Top-level tests with one layout part's gate netlist in place of its RTL, "
        'then the reset from x of that netlist alone in Icarus.')
    parser.add_argument('--part', required=True)
    parser.add_argument('--netlist', type=Path, required=True)
    parser.add_argument('--work', type=Path, required=True)
    parser.add_argument('--joins', type=Path,
                        help="the cut's list of dropped joins (by default 1_2_cut_joins.txt "
                        "of the part's synthesis beside the netlist's results)")
    parser.add_argument('--kmax', help='WFEC_KMAX of the build (a reduced part sets its own)')
    parser.add_argument('--jobs', type=int, default=2)
    parser.add_argument('--timeout', type=int, default=7200, help='seconds per test')
    parser.add_argument('tests', nargs='*')
    args = parser.parse_args()

    cut_parts = config('WFEC_CUT_PARTS')
    rest_parts = config('WFEC_REST_PARTS')
    top = (config(f'WFEC_TOP_{args.part}') or ['wfec_top' if args.part in cut_parts
                                                else f'wfec_{args.part}'])[0]
    cut = [tuple(pair.split(':')) for pair in config(f'WFEC_CUT_{args.part}')] \
        if args.part in cut_parts else []
    kmax = args.kmax or (config('WFEC_REST_KMAX')[0] if args.part in rest_parts else None)
    tests = args.tests or TESTS.get(args.part, DEFAULT_TESTS)
    if not (ROOT / 'rtl' / f'{top}.sv').exists():
        sys.exit(f'part.py: no RTL rtl/{top}.sv for the part {args.part}')
    if not args.netlist.is_file():
        sys.exit(f'part.py: {args.netlist} is missing')
    netlist = args.netlist.resolve()
    joins = []
    if cut:
        joins_path = args.joins or (netlist.parents[2] / f'wfec_{args.part}_synth' / 'base' /
                                    '1_2_cut_joins.txt')
        if not joins_path.is_file():
            sys.exit(f'part.py: {joins_path} is missing, the joins that the cut of {args.part} '
                     'dropped')
        joins = read_joins(joins_path)
        print(f'part.py: {len(joins)} joins from {joins_path}')
    work = args.work.resolve()
    work.mkdir(parents=True, exist_ok=True)
    defines = ['FUNCTIONAL'] + ([f'WFEC_KMAX={kmax}'] if kmax else [])
    print(f'part.py: {args.part}, top {top}, cut units '
          f'{" ".join(i for _, i in cut) or "none"}, KMAX {kmax or "of the package"}')

    # flattened into Liberty functions, physical cells removed
    flat = work / f'{top}_gates.v'
    env = dict(os.environ, WFEC_GLS_NETLIST=str(netlist), WFEC_GLS_TOP=top,
               WFEC_GLS_OUT=str(flat),
               WFEC_GLS_STDCELL_LIB=str(STDCELL / 'lib' / 'sg13g2_stdcell_typ_1p20V_25C.lib'),
               WFEC_GLS_SRAM_LIBS=' '.join(str(p) for p in
                                          sorted((SRAM / 'lib').glob('*_typ_1p20V_25C.lib'))),
               WFEC_GLS_RTL_UNITS='', TMPDIR='/tmp')
    if run(['yosys', '-q', '-l', work / 'netlist.log', '-c', ROOT / 'syn/gls/netlist.tcl'],
           work / 'netlist.out', env) != 0:
        sys.exit(f'part.py: yosys failed, see {work / "netlist.log"}')
    ports = netlist_ports(flat, f'{top}_gates')
    if cut and not any(name.startswith('u_') for _, _, name in ports):
        sys.exit(f'part.py: {netlist} has no cut ports, expected the cut netlist of {args.part}')

    # top-level tests in Verilator, every other unit in RTL
    wrapper_path = work / f'{top}_part.sv'
    wrapper_path.write_text(wrapper(top, ports, cut, netlist, joins))
    status = run([sys.executable, ROOT / 'syn/gls/run.py', '--netlist', flat,
                  '--wrapper', wrapper_path, '--replace', f'rtl/{top}.sv',
                  '--build', work / 'tb', '--jobs', args.jobs, '--timeout', args.timeout] +
                 [arg for d in defines[1:] for arg in ('--define', d)] + tests,
                 work / 'tests.log')
    print((work / 'tests.log').read_text(), end='', flush=True)

    # reset from x on the part's netlist alone, every input idle
    checked = [name for direction, width, name in ports
               if direction == 'output' and width == 1 and name not in PAYLOAD]
    payload = [f'{name} (qualified by {PAYLOAD[name]})' for _, _, name in ports if name in PAYLOAD]
    print(f'part.py: reset check of {len(checked)} one-bit outputs' +
          (f', payload left out: {", ".join(payload)}' if payload else ''))
    tb = work / 'wfec_gls_part_reset_tb.sv'
    tb.write_text(reset_tb(top, ports, checked, netlist))
    vvp = work / 'reset.vvp'
    compiled = run(['iverilog', '-g2012', '-gno-specify'] + [f'-D{d}' for d in defines] +
                   ['-s', 'wfec_gls_part_reset_tb', '-o', vvp, '-y', SRAM / 'verilog', '-Y', '.v',
                    STDCELL / 'verilog' / 'sg13g2_udp.v', STDCELL / 'verilog' / 'sg13g2_stdcell.v'] +
                   [SRAM / 'verilog' / core for core in SRAM_CORES] + [netlist, tb],
                   work / 'reset_build.log')
    reset_log = work / 'reset.log'
    if compiled != 0:
        reset_log.write_text(f'ERROR iverilog failed, see {work / "reset_build.log"}\n')
    else:
        run(['vvp', '-n', vvp], reset_log)
    lines = [l for l in reset_log.read_text(errors='replace').splitlines()
             if l.startswith(('RESULT', 'ERROR'))]
    print('\n'.join(lines[:20]) or f'reset: no result line in {reset_log}')
    reset_pass = any(l.startswith('RESULT PASS') for l in lines)
    return 0 if status == 0 and reset_pass else 1


if __name__ == '__main__':
    sys.exit(main())
