#!/bin/sh
set -e
root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$root/build/dma_wr_unit
flags=""
plusargs=""

# WFEC_COVERAGE names a data file, and the build is instrumented in its own folder
if [ -n "${WFEC_COVERAGE:-}" ]; then
  out=$root/build/dma_wr_unit_cov
  flags="--coverage-line --coverage-user"
  plusargs="+verilator+coverage+file+$WFEC_COVERAGE"
fi
mkdir -p "$out"
verilator --binary --timing --assert -j 2 -Wno-fatal $flags --top-module tb_wfec_dma_wr -Mdir "$out/obj" \
  "$root/rtl/wfec_pkg.sv" "$root/rtl/wfec_ram_tile.sv" "$root/rtl/wfec_fifo.sv" \
  "$root/rtl/wfec_dma_split.sv" "$root/rtl/wfec_dma_fifo.sv" "$root/rtl/wfec_dma_wrc.sv" \
  "$root/rtl/wfec_dma_addr.sv" "$root/rtl/wfec_dma_wr.sv" "$root/dv/unit/dma_wr/tb_wfec_dma_wr.sv" \
  >"$out/build.log" 2>&1 || { cat "$out/build.log"; exit 1; }
"$out/obj/Vtb_wfec_dma_wr" +verilator+rand+reset+2 +verilator+seed+"${1:-1}" $plusargs | tee "$out/run.log"
grep -q "dma_wr unit test PASSED" "$out/run.log"
