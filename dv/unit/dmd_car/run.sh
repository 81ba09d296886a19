#!/bin/sh
# carrier recovery and demapper unit test
set -e
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD:-$root/build}/dmd_car
mkdir -p "$build"
PYTHONPATH=${PYTHONPATH:-$root/dv/model} python3 "$here/gen_vectors.py" --out "$build/vectors"
verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style \
    -f "$root/rtl/wfec_dmd.f" "$here/tb_wfec_dmd_car.sv" \
    --top-module tb_wfec_dmd_car --Mdir "$build/obj" -o sim > "$build/build.log" 2>&1 \
    || { tail -30 "$build/build.log"; echo "dmd_car: FAIL (build)"; exit 1; }
cd "$root"
"$build/obj/sim" +vectors="$build/vectors" | tee "$build/sim.log"
grep -q "^dmd_car: PASS" "$build/sim.log"
