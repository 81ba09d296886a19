#!/bin/sh
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$root/${BUILD:-build}/ratedm_unit
flags=""
plusargs=""

# WFEC_COVERAGE names a data file, and the build is instrumented in its own folder
if [ -n "${WFEC_COVERAGE:-}" ]; then
  out=$root/${BUILD:-build}/ratedm_unit_cov
  flags="--coverage-line --coverage-user"
  plusargs="+verilator+coverage+file+$WFEC_COVERAGE"
fi
mkdir -p "$out"
cd "$root"
verilator --binary --timing --assert -j 2 -Wno-fatal $flags --top-module tb_wfec_ratedm \
  -Mdir "$out/obj" -f rtl/wfec.f dv/unit/ratedm/tb_wfec_ratedm.sv >"$out/build.log" 2>&1 ||
  { cat "$out/build.log"; exit 1; }
"$out/obj/Vtb_wfec_ratedm" +verilator+rand+reset+2 +verilator+seed+"${1:-1}" $plusargs |
  tee "$out/run.log"
grep -q "ratedm unit test PASSED" "$out/run.log"
