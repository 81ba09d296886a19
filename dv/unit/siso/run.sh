#!/usr/bin/env bash
# Unit test of wfec_siso against wfec_model: generate vectors, build, run.
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
build="${root}/build/siso"
seed="${SEED:-1}"

# WFEC_COVERAGE names a data file, and the build is instrumented in its own folder
coverage_flags=()
coverage_args=()
if [[ -n "${WFEC_COVERAGE:-}" ]]; then
  build="${root}/build/siso_cov"
  coverage_flags=(--coverage-line --coverage-user)
  coverage_args=("+verilator+coverage+file+${WFEC_COVERAGE}")
fi
mkdir -p "${build}"
cd "${root}"

python3 dv/unit/siso/gen_vectors.py --seed "${seed}" --out "${build}/vectors.txt"

# the package, the RAM wrappers and the SISO files, in file-list order
mapfile -t sources < <(grep -E '^rtl/wfec_(pkg|ram_[a-z0-9_]+|siso[a-z0-9_]*)\.sv$' rtl/wfec.f)

verilator --binary --timing --assert -j 2 "${coverage_flags[@]}" \
  -Wno-fatal -Wno-UNUSEDPARAM \
  --Mdir "${build}/obj" --top-module tb_wfec_siso -o tb_wfec_siso \
  "${sources[@]}" \
  dv/unit/siso/tb_wfec_siso.sv

"${build}/obj/tb_wfec_siso" +vectors="${build}/vectors.txt" +verilator+rand+reset+2 \
  "+verilator+seed+${seed}" "${coverage_args[@]}"
