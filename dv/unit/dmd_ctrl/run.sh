#!/usr/bin/env bash
# Unit test of wfec_dmd_ctrl with stand-ins for the DMA clients and the units: build, run.
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
build="${root}/build/dmd_ctrl"
seed="${SEED:-1}"
flags=()
plusargs=()
random=(+verilator+rand+reset+2 "+verilator+seed+${seed}")

# WFEC_COVERAGE names a data file, and the build is instrumented in its own folder
if [ -n "${WFEC_COVERAGE:-}" ]; then
  build="${root}/build/dmd_ctrl_cov"
  flags=(--coverage-line --coverage-user)
  plusargs=("+verilator+coverage+file+${WFEC_COVERAGE}")
fi

mkdir -p "${build}"
cd "${root}"

verilator --binary --timing --assert -j 2 -Wno-fatal "${flags[@]}" --top-module tb_wfec_dmd_ctrl \
  -Mdir "${build}/obj" -f rtl/wfec_dmd.f dv/unit/dmd_ctrl/tb_wfec_dmd_ctrl.sv \
  >"${build}/build.log" 2>&1 || { cat "${build}/build.log"; exit 1; }

"${build}/obj/Vtb_wfec_dmd_ctrl" "${random[@]}" "${plusargs[@]}" | tee "${build}/run.log"
grep -q "dmd_ctrl unit test PASSED" "${build}/run.log"

# the fetch alone with 3-bit descriptor numbers, so that the numbers wrap within a few reads.
# Under coverage it is left out, because its run would replace the main run's data file.
if [ -n "${WFEC_COVERAGE:-}" ]; then
  echo "SKIP fetch wrap: not run under coverage"
else
  verilator --binary --timing --assert -j 2 -Wno-fatal \
    -DWFEC_DMD_SEQ_W=3 -DWFEC_DMD_RING_LOG2=2 -DWFEC_DMD_CHANNELS=2 \
    --top-module tb_wfec_dmd_ctrl_fetch -Mdir "${build}/fetch_obj" rtl/wfec_dmd_pkg.sv \
    rtl/wfec_dmd_ctrl_conv.sv rtl/wfec_dmd_ctrl_fetch.sv dv/unit/dmd_ctrl/tb_wfec_dmd_ctrl_fetch.sv \
    >"${build}/fetch_build.log" 2>&1 || { cat "${build}/fetch_build.log"; exit 1; }
  "${build}/fetch_obj/Vtb_wfec_dmd_ctrl_fetch" | tee "${build}/fetch_run.log"
  grep -q "dmd_ctrl fetch wrap test PASSED" "${build}/fetch_run.log"
fi

# the variants with the abort one cycle before armed and the disable in the cycle of armed run
# alone, because their bursts take the ring indices of the main run's. Under coverage they are
# left out, because their runs would replace the main run's data file.
for name in armed_before disable_armed; do
  if [ -n "${WFEC_COVERAGE:-}" ]; then
    echo "SKIP ${name}: not run under coverage"
  elif "${build}/obj/Vtb_wfec_dmd_ctrl" "${random[@]}" "+${name}" >"${build}/${name}.log" 2>&1 &&
    grep -q "dmd_ctrl unit test PASSED" "${build}/${name}.log"; then
    echo "PASS ${name}: $(grep -m 1 "PASSED" "${build}/${name}.log")"
  else
    cat "${build}/${name}.log"
    echo "FAIL ${name}"
    exit 1
  fi
done

# each listed case runs alone and may fail without failing the test. Under coverage they are
# left out, because their runs would replace the main run's data file.
known="${root}/dv/unit/dmd_ctrl/known_failures.txt"
while read -r name reason; do
  [ -n "${name}" ] && [ "${name:0:1}" != "#" ] || continue
  if [ -n "${WFEC_COVERAGE:-}" ]; then
    echo "KNOWN FAIL ${name}: not run under coverage (${reason})"
  elif "${build}/obj/Vtb_wfec_dmd_ctrl" "${random[@]}" "+${name}" >"${build}/${name}.log" 2>&1 &&
    grep -q "dmd_ctrl unit test PASSED" "${build}/${name}.log"; then
    echo "PASS ${name}: listed as a known failure and now passes"
  else
    echo "KNOWN FAIL ${name}: $(grep -m 1 -E "ERROR|%Error|FAILED" "${build}/${name}.log") (${reason})"
  fi
done <"${known}"
