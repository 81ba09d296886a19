#!/bin/sh
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$root/build/dmd_acq_unit
seed=${1:-1}
flags=""
plusargs=""

# WFEC_COVERAGE names a data file, and the build is instrumented in its own folder
if [ -n "${WFEC_COVERAGE:-}" ]; then
  out=$root/build/dmd_acq_unit_cov
  flags="--coverage-line --coverage-user"
  plusargs="+verilator+coverage+file+$WFEC_COVERAGE"
fi
mkdir -p "$out"

# expected results come from the bit-exact model
PYTHONPATH="$root/dv/model${PYTHONPATH:+:$PYTHONPATH}" \
  python3 "$root/dv/unit/dmd_acq/gen_vectors.py" --seed "$seed" --out "$out/vectors.txt" ||
  { echo "dmd_acq unit test FAILED: no vectors from the model"; exit 1; }

cd "$root"
verilator --binary --timing --assert -j 2 -Wno-fatal $flags --top-module tb_wfec_dmd_acq -Mdir "$out/obj" \
  -f "$root/rtl/wfec_dmd.f" "$root/dv/unit/dmd_acq/tb_wfec_dmd_acq.sv" >"$out/build.log" 2>&1 ||
  { cat "$out/build.log"; exit 1; }
"$out/obj/Vtb_wfec_dmd_acq" +vectors="$out/vectors.txt" +verilator+rand+reset+2 \
  +verilator+seed+"$seed" $plusargs | tee "$out/run.log"
grep -q "dmd_acq unit test PASSED" "$out/run.log"
