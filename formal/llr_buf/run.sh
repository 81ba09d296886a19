#!/usr/bin/env bash
# Proof that mutant m28 of wfec_llr_buf cannot change a response any user reads.
# Usage: bash formal/llr_buf/run.sh BUILD_DIR, exit status 0 only when every step passes.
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
start=${SECONDS}

step() {
  echo "llr_buf: $* ($((SECONDS - start)) s)"
}

# mutated copies from the table row; Verilator cuts a constant bit index to the index width of
# the vector, so [2] of a two-bit vector reads bit 0, and the second copy spells that out
step "mutant m28 from dv/mutants/table.tsv"
rm -rf "${build}/src"
python3 "${here}/../make_mutant.py" m28 "${build}/src" \
  --resolve 'exec_half_r[RAM_RD_LAT-0]' 'exec_half_r[(RAM_RD_LAT-0)%RAM_RD_LAT]'

# Verilator reads the out-of-range select of the row as the second copy spells it
# the inputs here are free, so the buffer's own assertions stay off
step "Verilator reading of the mutated select"
rm -rf "${build}/read"
verilator --binary --no-assert -Wno-fatal -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC --timescale 1ns/1ps \
  -MAKEFLAGS 'OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0' --build-jobs 2 \
  -Mdir "${build}/read" -o sim --top-module wfec_llr_buf_read_tb \
  "${rtl}/wfec_pkg.sv" "${rtl}/wfec_ram_tile.sv" "${rtl}/wfec_ram_sp.sv" \
  "${rtl}/wfec_llr_buf.sv" "${build}/src/wfec_llr_buf_m28.sv" \
  "${build}/src/wfec_llr_buf_m28_read.sv" \
  "${here}/wfec_llr_buf_read_tb.sv" > "${build}/read.log" 2>&1
"${build}/read/sim" | tee "${build}/read.run"
grep -q '^RESULT PASS' "${build}/read.run"

# miter of the original and the resolved copy under the execute-half rule
step "miter proof"
rm -rf "${build}/proof"
mkdir -p "${build}/proof"
cp "${rtl}/wfec_pkg.sv" "${rtl}/wfec_ram_tile.sv" "${rtl}/wfec_ram_sp.sv" "${rtl}/wfec_llr_buf.sv" \
  "${build}/src/wfec_llr_buf_m28_read.sv" "${here}/wfec_llr_buf_miter.sv" "${build}/proof/"
cat > "${build}/proof/miter.sby" <<'SBY'
[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DWFEC_KMAX=64 -DSYNTHESIS wfec_pkg.sv wfec_ram_tile.sv wfec_ram_sp.sv wfec_llr_buf.sv wfec_llr_buf_m28_read.sv wfec_llr_buf_miter.sv --top wfec_llr_buf_miter
prep -top wfec_llr_buf_miter
memory_map
opt -fast

[files]
wfec_pkg.sv
wfec_ram_tile.sv
wfec_ram_sp.sv
wfec_llr_buf.sv
wfec_llr_buf_m28_read.sv
wfec_llr_buf_miter.sv
SBY
(cd "${build}/proof" && sby -f -j 2 --prefix "${build}/proof/miter" miter.sby) \
  > "${build}/proof.log" 2>&1 || true
grep 'summary\|DONE' "${build}/proof.log"
grep -q 'DONE (PASS' "${build}/proof.log"

# the users keep the rule: it is an assertion of wfec_llr_buf, checked by every top-level test
step "execute-half rule asserted in the RTL"
if ! grep -q 'exec_read |=> \$stable(i_exec_half)' "${rtl}/wfec_llr_buf.sv"; then
  echo "llr_buf: wfec_llr_buf no longer asserts the execute-half rule the proof assumes"
  exit 1
fi

step "m28 proved equivalent"
