#!/bin/sh
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$root/build/arp_unit
flags=""
plusargs=""

# WFEC_COVERAGE names a data file, and the build is instrumented in its own folder
if [ -n "${WFEC_COVERAGE:-}" ]; then
  out=$root/build/arp_unit_cov
  flags="--coverage-line --coverage-user"
  plusargs="+verilator+coverage+file+$WFEC_COVERAGE"
fi
mkdir -p "$out"
verilator --binary --timing --assert -j 2 -Wno-fatal $flags --top-module tb_arp -Mdir "$out/obj" \
  "$root/rtl/wfec_pkg.sv" "$root/rtl/wfec_arp.sv" "$root/dv/unit/arp/tb_arp.sv" >"$out/build.log" 2>&1 ||
  { cat "$out/build.log"; exit 1; }
"$out/obj/Vtb_arp" +seed="${1:-1}" +verilator+rand+reset+2 +verilator+seed+"${1:-1}" $plusargs | tee "$out/run.log"
grep -q "arp unit test PASSED" "$out/run.log"
