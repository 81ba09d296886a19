#!/usr/bin/env bash
# Unit test of wfec_dmd_demap: directed stops around queued and held requests, then random rounds.
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
build="${BUILD:-${root}/build}/dmd_demap"
seed="${SEED:-1}"
flags=()
plusargs=()

# WFEC_COVERAGE names a data file, and the build is instrumented in its own folder
if [ -n "${WFEC_COVERAGE:-}" ]; then
  build="${BUILD:-${root}/build}/dmd_demap_cov"
  flags=(--coverage-line --coverage-user)
  plusargs=("+verilator+coverage+file+${WFEC_COVERAGE}")
fi

# DMD_FILELIST swaps in another file list, for a run on a modified copy of the RTL
filelist="${DMD_FILELIST:-${root}/rtl/wfec_dmd.f}"

mkdir -p "${build}"
cd "${root}"

verilator --binary --timing --assert -j 2 -Wno-fatal "${flags[@]}" --top-module tb_wfec_dmd_demap \
  -Mdir "${build}/obj" -f "${filelist}" dv/unit/dmd_demap/tb_wfec_dmd_demap.sv \
  >"${build}/build.log" 2>&1 || { cat "${build}/build.log"; echo "dmd_demap: FAIL (build)"; exit 1; }

"${build}/obj/Vtb_wfec_dmd_demap" +verilator+rand+reset+2 +verilator+seed+"${seed}" "${plusargs[@]}" | tee "${build}/run.log"
grep -q "^dmd_demap: PASS" "${build}/run.log"
