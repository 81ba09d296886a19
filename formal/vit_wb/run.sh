#!/usr/bin/env bash
# Proof that mutant m34 of wfec_vit_wb matches the original at every port.
# Usage: bash formal/vit_wb/run.sh BUILD_DIR, exit status 0 only when every step passes.
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
root="$(cd "${here}/../.." && pwd)"
mkdir -p "$1"
build="$(cd "$1" && pwd)"
export TMPDIR=/tmp
rtl="${root}/rtl"
row=m34
unit=wfec_vit_wb
start=${SECONDS}

step() {
  echo "vit_wb: $* ($((SECONDS - start)) s)"
}

# miter of the original and the mutated copies, a proof by k-induction or a bounded search
solve() {
  local name="$1" mutant="$2" mode="$3" depth="$4" defines="$5"
  local dir="${build}/${name}"
  rm -rf "${dir}"
  mkdir -p "${dir}"
  cp "${rtl}/wfec_pkg.sv" "${rtl}/wfec_out_client.sv" "${rtl}/${unit}.sv" \
    "${build}/src/${unit}_${row}_read.sv" "${here}/${unit}_miter.sv" "${dir}/"
  cp "${mutant}" "${dir}/${unit}_${row}.sv"
  cat > "${dir}/miter.sby" <<SBY
[options]
mode ${mode}
depth ${depth}

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS ${defines} wfec_pkg.sv wfec_out_client.sv ${unit}.sv ${unit}_${row}.sv ${unit}_${row}_read.sv ${unit}_miter.sv --top ${unit}_miter
prep -top ${unit}_miter

[files]
wfec_pkg.sv
wfec_out_client.sv
${unit}.sv
${unit}_${row}.sv
${unit}_${row}_read.sv
${unit}_miter.sv
SBY
  (cd "${dir}" && timeout 600 sby -f -j 2 --prefix "${dir}/miter" miter.sby) \
    > "${dir}.log" 2>&1 || true
  grep 'summary\|DONE' "${dir}.log" || true
}

# Verilator cuts the start of a part select to the index width of the vector, so a start past
# the top of i_bits wraps round, and the second copy spells that out as a modulo
step "mutant ${row} from dv/mutants/table.tsv"
rm -rf "${build}/src"
python3 "${here}/../make_mutant.py" "${row}" "${build}/src" \
  --resolve "i_bits[AXI_DW*32'(index[BEAT_W-1:0])+:AXI_DW]" \
  "i_bits[(AXI_DW*32'(index[BEAT_W-1:0]))%CC_KMAX+:AXI_DW]"

# Verilator reads the out-of-range select of the row as the second copy spells it
step "Verilator reading of the mutated select"
rm -rf "${build}/read"
verilator --binary -DSYNTHESIS -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC --timescale 1ns/1ps \
  -MAKEFLAGS 'OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0' --build-jobs 2 \
  -Mdir "${build}/read" -o sim --top-module ${unit}_read_tb \
  "${rtl}/wfec_pkg.sv" "${rtl}/wfec_out_client.sv" "${build}/src/${unit}_${row}.sv" \
  "${build}/src/${unit}_${row}_read.sv" "${here}/${unit}_read_tb.sv" > "${build}/read.log" 2>&1
"${build}/read/sim" | tee "${build}/read.run"
grep -q '^RESULT PASS' "${build}/read.run"

# as Verilator reads it, with no rule on the inputs
step "miter proof of the copy as Verilator reads it"
solve proof_read "${build}/src/${unit}_${row}.sv" prove 4 -DWFEC_VERILATOR_READ
if ! grep -q 'DONE (PASS' "${build}/proof_read.log"; then
  echo "vit_wb: proof did not pass, see ${build}/proof_read.log"
  exit 1
fi

# as written, for any reading of the select, with K of a job taken from 1 to CC_KMAX
step "miter proof of the copy as written"
solve proof "${build}/src/${unit}_${row}.sv" prove 4 ""
if ! grep -q 'DONE (PASS' "${build}/proof.log"; then
  echo "vit_wb: proof did not pass, see ${build}/proof.log"
  exit 1
fi

# The same miter must catch a fault that reaches the beats, here a select one bit too narrow.
step "miter check on a visible fault"
sed 's/index\[BEAT_W-1:0\]/index[BEAT_W-3:0]/' "${build}/src/${unit}_${row}.sv" \
  > "${build}/src/${unit}_${row}_control.sv"
if cmp -s "${build}/src/${unit}_${row}.sv" "${build}/src/${unit}_${row}_control.sv"; then
  echo "vit_wb: the visible fault was not applied"
  exit 1
fi
solve control "${build}/src/${unit}_${row}_control.sv" bmc 12 ""
output_line=$(grep -n 'assert (gold == mutant)' "${here}/${unit}_miter.sv" | cut -d: -f1)
if ! grep -q 'DONE (FAIL' "${build}/control.log" ||
  ! grep -q "failed assertion .*_miter.sv:${output_line}\." "${build}/control.log"; then
  echo "vit_wb: the miter missed the visible fault, see ${build}/control.log"
  exit 1
fi

step "${row} proved equivalent"
