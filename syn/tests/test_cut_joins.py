import copy
import json
import subprocess
import sys
from pathlib import Path

SCRIPT = Path(__file__).resolve().parents[1] / 'cut_joins.py'

# a cut part in yosys JSON: x is a wire from input a, bit 1 of y one from input b, bit 0 of y
# comes from a cell, z is a constant and w a cell output
PART = {
    'modules': {
        'top': {
            'ports': {
                'a': {'direction': 'input', 'bits': [2, 3]},
                'b': {'direction': 'input', 'bits': [4]},
                'x': {'direction': 'output', 'bits': [2, 3]},
                'y': {'direction': 'output', 'bits': [5, 4]},
                'z': {'direction': 'output', 'bits': ['0']},
                'w': {'direction': 'output', 'bits': [6]},
            },
            'cells': {
                'u0': {'type': 'buf', 'port_directions': {'A': 'input', 'Y': 'output'},
                       'connections': {'A': [3], 'Y': [5]}},
                'u1': {'type': 'buf', 'port_directions': {'A': 'input', 'Y': 'output'},
                       'connections': {'A': [2], 'Y': [6]}},
            },
        },
    },
}


def run(tmp_path, mode, design, undriven='0'):
    source = tmp_path / f'{mode}.json'
    source.write_text(json.dumps(design))
    count = tmp_path / 'undriven.txt'
    if mode == 'check':
        count.write_text(undriven + '\n')
    command = [sys.executable, str(SCRIPT), mode, '--json', str(source), '--top', 'top',
               '--undriven', str(count)]
    if mode == 'plan':
        command += ['--joins', str(tmp_path / 'joins.txt'), '--script', str(tmp_path / 'joins.ys')]
    return subprocess.run(command, capture_output=True, text=True)


def test_plan_lists_wires_from_inputs_only(tmp_path):
    done = run(tmp_path, 'plan', PART)
    assert done.returncode == 0, done.stderr
    assert (tmp_path / 'joins.txt').read_text().splitlines() == ['x a', 'y[1] b']
    script = (tmp_path / 'joins.ys').read_text().splitlines()
    assert script == ['cd top', 'delete -port w:x', 'connect -nomap -unset y[1]', 'cd ..']
    assert (tmp_path / 'undriven.txt').read_text().strip() == '0'


def test_check_fails_on_a_wire_from_an_input(tmp_path):
    done = run(tmp_path, 'check', PART)
    assert done.returncode != 0
    errors = [line for line in done.stdout.splitlines() if line.startswith('ERROR')]
    assert len(errors) == 3


def test_check_passes_once_the_joins_are_dropped(tmp_path):
    design = copy.deepcopy(PART)
    ports = design['modules']['top']['ports']
    del ports['x']
    ports['y']['bits'] = [5, 7]
    done = run(tmp_path, 'check', design)
    assert done.returncode == 0, done.stdout


def test_check_fails_when_a_cell_input_loses_its_driver(tmp_path):
    design = copy.deepcopy(PART)
    ports = design['modules']['top']['ports']
    del ports['x']
    ports['y']['bits'] = [5, 7]
    ports['a']['bits'] = [8, 9]
    done = run(tmp_path, 'check', design)
    assert done.returncode != 0
    assert 'without a driver' in done.stdout
