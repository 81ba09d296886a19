#!/usr/bin/env bash
# Proof that mutant m31 of wfec_out_client matches the original at every port.
# Usage: bash formal/out_client/run.sh BUILD_DIR, exit status 0 only when the proof passes.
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
row=m31
unit=wfec_out_client
start=${SECONDS}

step() {
  echo "out_client: $* ($((SECONDS - start)) s)"
}

# miter of the original and one mutated copy, a proof by k-induction or a bounded search
solve() {
  local name="$1" mutant="$2" mode="$3" depth="$4" defines="${5:-}"
  local dir="${build}/${name}"
  rm -rf "${dir}"
  mkdir -p "${dir}"
  cp "${rtl}/wfec_pkg.sv" "${rtl}/${unit}.sv" "${here}/${unit}_miter.sv" "${dir}/"
  cp "${mutant}" "${dir}/${unit}_${row}.sv"
  cat > "${dir}/miter.sby" <<SBY
[options]
mode ${mode}
depth ${depth}

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS ${defines} wfec_pkg.sv ${unit}.sv ${unit}_${row}.sv ${unit}_miter.sv --top ${unit}_miter
prep -top ${unit}_miter

[files]
wfec_pkg.sv
${unit}.sv
${unit}_${row}.sv
${unit}_miter.sv
SBY
  (cd "${dir}" && timeout 600 sby -f -j 2 --prefix "${dir}/miter" miter.sby) \
    > "${dir}.log" 2>&1 || true
  grep 'summary\|DONE' "${dir}.log" || true
}

step "mutant ${row} from dv/mutants/table.tsv"
rm -rf "${build}/src"
python3 "${here}/../make_mutant.py" "${row}" "${build}/src"

step "miter proof"
solve proof "${build}/src/${unit}_${row}.sv" prove 4
if ! grep -q 'DONE (PASS' "${build}/proof.log"; then
  echo "out_client: proof did not pass, see ${build}/proof.log"
  exit 1
fi

# The same miter must catch a fault that reaches err_detail, here the response dropped where it
# is loaded. The state checks are left out of this run, so the first failure is at the outputs.
step "miter check on a visible fault"
sed 's/^\( *resp_nxt *\)= i_out_resp;/\1= '"'"'0;/' "${build}/src/${unit}_${row}.sv" \
  > "${build}/src/${unit}_${row}_control.sv"
if cmp -s "${build}/src/${unit}_${row}.sv" "${build}/src/${unit}_${row}_control.sv"; then
  echo "out_client: the visible fault was not applied"
  exit 1
fi
solve control "${build}/src/${unit}_${row}_control.sv" bmc 8 -DWFEC_MITER_OUTPUTS_ONLY
output_line=$(grep -n 'assert (gold == mutant)' "${here}/${unit}_miter.sv" | cut -d: -f1)
if ! grep -q 'DONE (FAIL' "${build}/control.log" ||
  ! grep -q "failed assertion .*_miter.sv:${output_line}\." "${build}/control.log"; then
  echo "out_client: the miter missed the visible fault, see ${build}/control.log"
  exit 1
fi

step "${row} proved equivalent"
