#!/bin/sh
# carrier recovery and demapper unit test: random bursts with stalls and stops, then the throughput load
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${BUILD:-$root/build}/dmd_car
seed=${SEED:-1}
random="+verilator+rand+reset+2 +verilator+seed+$seed"
flags=""

# WFEC_COVERAGE names a data file, and the build is instrumented in its own folder
if [ -n "${WFEC_COVERAGE:-}" ]; then
  build=${BUILD:-$root/build}/dmd_car_cov
  flags="--coverage-line --coverage-user"
fi
mkdir -p "$build"
rm -f "$build"/*.dat
export PYTHONPATH=${PYTHONPATH:-$root/dv/model}

python3 "$here/gen_vectors.py" --out "$build/random" || { echo "dmd_car: FAIL (vectors)"; exit 1; }
python3 "$here/gen_vectors.py" --out "$build/stress" --stress --bursts 32 --seed 99 \
    || { echo "dmd_car: FAIL (vectors)"; exit 1; }
python3 "$here/gen_vectors.py" --out "$build/turns" --turns --bursts 16 --seed 7 \
    || { echo "dmd_car: FAIL (vectors)"; exit 1; }
verilator --binary --timing --assert -j 2 -Wno-fatal -Wno-lint -Wno-style $flags \
    -f "$root/rtl/wfec_dmd.f" "$here/tb_wfec_dmd_car.sv" \
    --top-module tb_wfec_dmd_car --Mdir "$build/obj" -o sim > "$build/build.log" 2>&1 \
    || { tail -30 "$build/build.log"; echo "dmd_car: FAIL (build)"; exit 1; }

cd "$root" || exit 1
status=0
"$build/obj/sim" $random +vectors="$build/random" +verilator+coverage+file+"$build/random.dat" \
    > "$build/random.log" 2>&1
grep "^dmd_car\|ERROR" "$build/random.log"
grep -q "^dmd_car: PASS" "$build/random.log" || status=1
"$build/obj/sim" $random +vectors="$build/stress" +send=100 +sink=100 +min_rate=50 \
    +verilator+coverage+file+"$build/stress.dat" > "$build/stress.log" 2>&1
grep "^dmd_car\|ERROR" "$build/stress.log"
grep -q "^dmd_car: PASS" "$build/stress.log" || status=1
"$build/obj/sim" $random +vectors="$build/turns" +verilator+coverage+file+"$build/turns.dat" \
    > "$build/turns.log" 2>&1
grep "^dmd_car\|ERROR" "$build/turns.log"
grep -q "^dmd_car: PASS" "$build/turns.log" || status=1
if [ -n "${WFEC_COVERAGE:-}" ]; then
    verilator_coverage --write "$WFEC_COVERAGE" "$build"/*.dat || status=1
fi
if [ $status -eq 0 ]; then
    echo "dmd_car: all checks passed (random, throughput and turns runs)"
else
    echo "dmd_car: FAILED"
fi
exit $status
