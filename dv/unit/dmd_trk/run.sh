#!/usr/bin/env bash
# Unit test of wfec_dmd_trk against the demodulator model: generate vectors, build, run.
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
build="${root}/build/dmd_trk"
seed="${SEED:-1}"
flags=()
plusargs=()

# WFEC_COVERAGE names a data file, and the build is instrumented in its own folder
if [ -n "${WFEC_COVERAGE:-}" ]; then
  build="${root}/build/dmd_trk_cov"
  flags=(--coverage-line --coverage-user)
  plusargs=("+verilator+coverage+file+${WFEC_COVERAGE}")
fi

mkdir -p "${build}"
cd "${root}"

python3 dv/unit/dmd_trk/gen_vectors.py --seed "${seed}" --out "${build}/vectors"

verilator --binary --timing --assert -j 2 -Wno-fatal "${flags[@]}" --top-module tb_wfec_dmd_trk \
  -Mdir "${build}/obj" -f rtl/wfec_dmd.f dv/unit/dmd_trk/tb_wfec_dmd_trk.sv \
  >"${build}/build.log" 2>&1 || { cat "${build}/build.log"; exit 1; }

"${build}/obj/Vtb_wfec_dmd_trk" +vectors="${build}/vectors" +verilator+rand+reset+2 \
  "+verilator+seed+${seed}" "${plusargs[@]}" | tee "${build}/run.log"
grep -q "dmd_trk unit test PASSED" "${build}/run.log"
