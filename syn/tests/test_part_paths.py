import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[2]
SCRIPT = ROOT / 'scripts' / 'part_paths.py'

# Every unit named in a finding is wrapped in a module with its own ports, so that the finding
# names the unit's port and not a register of the unit that happens to sort first.
WRAPPED = ['wfec_siso', 'wfec_ctrl', 'wfec_iter', 'wfec_arp', 'wfec_llr_buf', 'wfec_inject_merge',
           'wfec_out_merge']

# combinational outputs, each the unit's own output XORed with one of its inputs
FAULTS = {
    # a part laid out whole
    'wfec_siso': {'o_inject_taken': 'i_step_valid', 'o_hi_done': 'i_inject_group[0]'},
    # a part made by a cut
    'wfec_ctrl': {'o_port_half': 'i_chk_done'},
    # with the siso fault on o_hi_done, a path from rest_cd through siso and rest_ie back to rest_cd
    'wfec_iter': {'o_inject_taken': 'i_hi_done'},
}

# a gate of wfec_top between the Viterbi unit and the output merge
INVERTED = 'i_vit_flush'

EXPECTED = sorted([
    'path through siso: from u_iter.o_step_valid (rest_ie) to u_inject_merge.i_siso (rest_cd), '
    '1 bit pair',
    'path through siso: from u_ctrl.o_inject_group (rest_cd) to u_iter.i_hi_done (rest_ie), '
    '1 bit pair',
    'path through rest_ie: from u_siso.o_hi_done (siso) to u_inject_merge.i_iter (rest_cd), '
    '1 bit pair',
    'path through rest_cd: from u_arp.o_chk_done (rest_ie) to u_llr_buf.i_port_half (rest_rl), '
    '1 bit pair',
    'cells outside one part: wfec_top (in rest_cd, rest_rl, rest_ie), 1 $not, from vit_rest to '
    'rest_cd, driving u_out_merge.i_vit_flush',
])


def make_environment():
    return {key: value for key, value in os.environ.items()
            if key not in ('MAKEFLAGS', 'MAKELEVEL', 'MFLAGS', 'MAKEOVERRIDES')}


def layout_parts():
    done = subprocess.run(
        ['make', '-s', '--no-print-directory', '-C', str(ROOT),
         '--eval', 'wfec-print-parts: ; @echo $(PNR_PARTS)', 'wfec-print-parts'],
        capture_output=True, text=True, env=make_environment(), check=False)
    assert done.returncode == 0, done.stderr
    parts = done.stdout.split()
    assert parts, 'PNR_PARTS is empty'
    return parts


def wrap(rtl, module, faults):
    path = rtl / f'{module}.sv'
    text = path.read_text()
    header = re.search(rf'^module\s+{module}\b.*?\)\s*;', text, re.S | re.M)
    assert header, f'no header of {module} in {path}'
    header = header.group(0)
    assert not re.search(r'#\s*\(', header), f'{module} has parameters, which the wrapper drops'
    for output, term in faults.items():
        assert re.search(rf'\boutput\b[^;]*?\b{output}\b', header), f'{module} has no {output}'
        assert re.search(rf'\binput\b[^;]*?\b{term.split("[")[0]}\b', header), \
            f'{module} has no {term}'

    inner = f'{module}_wrapped'
    renamed = header.replace(f'module {module}', f'module {inner}', 1)
    lines = [header, '']
    lines += [f'  logic {output}_unit;' for output in faults]
    connections = [f'      .{output}({output}_unit),' for output in faults]
    lines += ['', f'  {inner} u_unit (', *connections, '      .*', '  );', '']
    lines += [f'  assign {output} = {output}_unit ^ {term};' for output, term in faults.items()]
    lines += ['', 'endmodule', '']
    path.write_text(text.replace(header, renamed, 1) + '\n' + '\n'.join(lines))


def invert_connection(rtl, port):
    path = rtl / 'wfec_top.sv'
    text = path.read_text()
    pattern = re.compile(rf'\.{port}\s*\(\s*(\w+)\s*\)')
    assert len(pattern.findall(text)) == 1, f'no single connection of {port} in wfec_top'
    path.write_text(pattern.sub(lambda match: f'.{port}(~{match.group(1)})', text))


def planted_tree(root):
    shutil.copytree(ROOT / 'rtl', root / 'rtl')
    for module in WRAPPED:
        wrap(root / 'rtl', module, FAULTS.get(module, {}))
    invert_connection(root / 'rtl', INVERTED)
    return root


def start_check(parts, build, root=ROOT, env=None):
    command = [sys.executable, str(SCRIPT), '--parts', ' '.join(parts), '--root', str(root),
               '--config', str(ROOT / 'syn' / 'config.mk'),
               '--filelist', str(root / 'rtl' / 'wfec.f'), '--build', str(build)]
    return subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                            env=env if env is not None else make_environment())


def finish(process):
    output, _ = process.communicate()
    return process.returncode, output


def findings(output):
    return sorted(line for line in output.splitlines()
                  if line and not line.startswith('part-paths:'))


# the two yosys runs go side by side
@pytest.fixture(scope='module')
def runs(tmp_path_factory):
    parts = layout_parts()
    planted_root = planted_tree(tmp_path_factory.mktemp('planted'))
    clean_build = tmp_path_factory.mktemp('clean_build')
    clean = start_check(parts, clean_build)
    planted = start_check(parts, tmp_path_factory.mktemp('planted_build'), root=planted_root)
    return {'parts': parts, 'clean': finish(clean), 'planted': finish(planted),
            'netlist': clean_build / 'netlist.json'}


def test_unchanged_tree_passes(runs):
    status, output = runs['clean']
    assert status == 0, output
    assert findings(output) == [], output


def test_planted_faults_are_each_found(runs):
    status, output = runs['planted']
    assert status == 1, output
    assert findings(output) == EXPECTED, output
    assert f'part-paths: {len(EXPECTED)} findings' in output


# a stand-in for yosys, so that the script reads a given netlist
def fake_yosys(tmp_path, script):
    folder = tmp_path / 'bin'
    folder.mkdir()
    yosys = folder / 'yosys'
    yosys.write_text('#!/bin/sh\n' + script + '\n')
    yosys.chmod(0o755)
    env = make_environment()
    env['PATH'] = f'{folder}{os.pathsep}{env.get("PATH", "")}'
    return env


def check_with_netlist(tmp_path, parts, text):
    netlist = tmp_path / 'given.json'
    netlist.write_text(text)
    env = fake_yosys(tmp_path, f'cp {netlist} "$WFEC_PATHS_JSON"')
    return finish(start_check(parts, tmp_path / 'build', env=env))


@pytest.mark.parametrize('text', ['{"modules": {"wfec_top": {"cells": ', '[]', '{"modules": 1}',
                                  '{"modules": {"wfec_top": {}}}'])
def test_netlist_that_cannot_be_read_is_an_error(tmp_path, runs, text):
    status, output = check_with_netlist(tmp_path, runs['parts'], text)
    assert status == 2, output
    assert 'part-paths: error:' in output


def test_failed_yosys_run_is_an_error(tmp_path, runs):
    env = fake_yosys(tmp_path, 'exit 1')
    status, output = finish(start_check(runs['parts'], tmp_path / 'build', env=env))
    assert status == 2, output
    assert 'part-paths: error: yosys failed' in output


def test_unknown_part_is_an_error(tmp_path, runs):
    assert runs['netlist'].is_file()
    env = fake_yosys(tmp_path, f'cp {runs["netlist"]} "$WFEC_PATHS_JSON"')
    status, output = finish(start_check(runs['parts'] + ['rest_xy'], tmp_path / 'build', env=env))
    assert status == 2, output
    assert 'part-paths: error: part rest_xy' in output
