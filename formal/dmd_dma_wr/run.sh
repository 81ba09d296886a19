#!/usr/bin/env bash
# Proof that mutant m77 of wfec_dmd_dma_wr cannot change its behaviour.
# Usage: bash formal/dmd_dma_wr/run.sh BUILD_DIR, exit status 0 only when every step passes.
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
row=m77
unit=wfec_dmd_dma_wr
sources=(wfec_pkg.sv wfec_dmd_pkg.sv wfec_fifo.sv wfec_dma_split.sv wfec_dma_addr.sv "${unit}.sv")
start=${SECONDS}

step() {
  echo "dmd_dma_wr: $* ($((SECONDS - start)) s)"
}

# the original unit under the wrapper's rule and claims, by k-induction or a bounded search
solve() {
  local name="$1" mode="$2" depth="$3" defines="${4:-}"
  local dir="${build}/${name}"
  rm -rf "${dir}"
  mkdir -p "${dir}"
  for file in "${sources[@]}"; do cp "${rtl}/${file}" "${dir}/"; done
  cp "${here}/${unit}_hold.sv" "${dir}/"
  cat > "${dir}/hold.sby" <<SBY
[options]
mode ${mode}
depth ${depth}

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS ${defines} ${sources[*]} ${unit}_hold.sv --top ${unit}_hold
prep -top ${unit}_hold

[files]
$(printf '%s\n' "${sources[@]}")
${unit}_hold.sv
SBY
  (cd "${dir}" && timeout 600 sby -f -j 1 --prefix "${dir}/hold" hold.sby) \
    > "${dir}.log" 2>&1 || true
  grep 'summary\|DONE' "${dir}.log" || true
}

# The mutant must differ from the original in the count term of hold alone, because the proof
# below is about that term.
step "mutant ${row} from dv/mutants/table.tsv"
rm -rf "${build}/src"
python3 "${here}/../make_mutant.py" "${row}" "${build}/src"
sed "s/^module ${unit}_${row}\b/module ${unit}/" "${build}/src/${unit}_${row}.sv" \
  > "${build}/src/${unit}.sv"
changed=$(diff "${rtl}/${unit}.sv" "${build}/src/${unit}.sv" | grep -c '^[<>]' || true)
if [ "${changed}" != 2 ] ||
  ! grep -q "^ *assign hold = 32'(out_r) >= AXI_MAX_WR + 1 || w_full || b_full;" \
    "${build}/src/${unit}.sv"; then
  echo "dmd_dma_wr: ${row} is not the expected change of hold"
  exit 1
fi

step "claim proof"
solve proof prove 6
if ! grep -q 'DONE (PASS' "${build}/proof.log"; then
  echo "dmd_dma_wr: proof did not pass, see ${build}/proof.log"
  exit 1
fi

# the same claim one burst earlier is false, so the rule and the claims are not vacuous
step "control claim one burst earlier"
solve control bmc 12 -DWFEC_HOLD_CONTROL
claim_line=$(grep -n 'assert (32.(u_dut.out_r) < LIMIT' "${here}/${unit}_hold.sv" | cut -d: -f1)
if ! grep -q 'DONE (FAIL' "${build}/control.log" ||
  ! grep -q "failed assertion .*_hold.sv:${claim_line}\." "${build}/control.log"; then
  echo "dmd_dma_wr: the control claim did not fail where expected, see ${build}/control.log"
  exit 1
fi

step "${row} proved: hold equals the original's in every state reached"
