#!/usr/bin/env python3
import argparse
import importlib.util
import os
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SRAM = Path(os.environ['PDK_ROOT']) / 'ihp-sg13g2' / 'libs.ref' / 'sg13g2_sram' / 'verilog'

parser = argparse.ArgumentParser(
    description='Top-level tests on the flattened gate-level netlist, through dv/run_tests.py.')
parser.add_argument('--netlist', type=Path, required=True, help='flattened netlist')
parser.add_argument('--wrapper', type=Path, help='wrapper of a part netlist in place of syn/gls/wfec_top.sv')
parser.add_argument('--replace', help='RTL file that the wrapper replaces, the rest of the RTL is kept')
parser.add_argument('--define', action='append', default=[], help='extra +define+ for the build')
parser.add_argument('--build', type=Path, default=ROOT / 'build' / 'gls' / 'tb')
parser.add_argument('--jobs', type=int, default=2)
parser.add_argument('--timeout', type=int, default=3600)
parser.add_argument('tests', nargs='+')
args = parser.parse_args()

spec = importlib.util.spec_from_file_location('run_tests', ROOT / 'dv' / 'run_tests.py')
runner = importlib.util.module_from_spec(spec)
spec.loader.exec_module(runner)

# the netlist and its wrapper take the place of the RTL, the PDK models the place of the macros
netlist = str(args.netlist.resolve())
if args.wrapper:
    rtl = runner.rtl_files()
    if args.replace not in rtl:
        sys.exit(f'run.py: {args.replace} is not in the RTL file list')
    files = [f for f in rtl if f != args.replace] + [netlist, str(args.wrapper.resolve())]
else:
    files = ['rtl/wfec_pkg.sv', netlist, 'syn/gls/wfec_top.sv']
runner.rtl_files = lambda: files
verilator = []
skip = False
for item in runner.VERILATOR:
    if skip:
        skip = False
        continue
    if item == '--build-jobs':
        skip = True
        continue
    verilator.append(item)
runner.VERILATOR = verilator + [
    '--build-jobs', str(args.jobs), '-Wno-lint', '-Wno-style', '+define+FUNCTIONAL',
    '+define+WFEC_GLS',
    *[f'+define+{define}' for define in args.define],
    '-y', str(SRAM), '+libext+.v',
    str(SRAM / 'RM_IHPSG13_1P_core_behavioral_bm_bist.v'),
    str(SRAM / 'RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v'),
    str(SRAM / 'RM_IHPSG13_2P_core_behavioral_ideal.v')]

sys.argv = [sys.argv[0], '-j', str(args.jobs), '--timeout', str(args.timeout),
            '--build', str(args.build)] + args.tests
sys.exit(runner.main())
