#!/usr/bin/env bash
# Unit test of the front end (ddc, filter, sample buffer) against wfec_dmd_model.
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
build="${root}/build/dmd_front"
seed="${SEED:-1}"
flags=()

# WFEC_COVERAGE names a data file, and the build is instrumented in its own folder
if [[ -n "${WFEC_COVERAGE:-}" ]]; then
  build="${root}/build/dmd_front_cov"
  flags=(--coverage-line --coverage-user)
fi
mkdir -p "${build}"
rm -f "${build}"/*.dat
cd "${root}"

python3 dv/unit/dmd_front/gen_vectors.py --seed "${seed}" --out "${build}"

# the demodulator file list up to the sample buffer
mapfile -t sources < <(sed -n '1,/wfec_dmd_sbuf.sv/p' rtl/wfec_dmd.f)

verilator --binary --timing --assert -j 2 \
  -Wno-fatal -Wno-UNUSEDPARAM "${flags[@]}" \
  --Mdir "${build}/obj" --top-module tb_wfec_dmd_front -o tb_wfec_dmd_front \
  "${sources[@]}" \
  dv/unit/dmd_front/tb_wfec_dmd_front.sv >"${build}/build.log" 2>&1 || {
  tail -20 "${build}/build.log"
  echo "dmd_front: FAIL (build)"
  exit 1
}

failed=0
total=0
while read -r name; do
  total=$((total + 1))
  log="${build}/${name}.log"
  "${build}/obj/tb_wfec_dmd_front" +case="${build}/${name}" +verilator+rand+reset+2 "+verilator+seed+${seed}" \
    "+verilator+coverage+file+${build}/${name}.dat" >"${log}" 2>&1 || true
  grep -E '^(ERROR|dmd_front|%Error|.*Assertion)' "${log}" | head -8
  if ! grep -qx PASS "${log}"; then
    failed=$((failed + 1))
  fi
done <"${build}/cases.txt"

# the cases' data files make one
if [[ -n "${WFEC_COVERAGE:-}" ]]; then
  verilator_coverage --write "${WFEC_COVERAGE}" "${build}"/*.dat
fi

if [[ "${failed}" -eq 0 && "${total}" -gt 0 ]]; then
  echo "dmd_front: PASS (${total} cases)"
else
  echo "dmd_front: FAIL (${failed} of ${total} cases)"
  exit 1
fi
