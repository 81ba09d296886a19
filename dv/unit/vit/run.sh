#!/usr/bin/env bash
# Unit test of wfec_vit against wfec_model: generate jobs, build, run.
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
build="${root}/build/vit"
seed="${SEED:-1}"
mkdir -p "${build}"
cd "${root}"

python3 dv/unit/vit/gen_vectors.py --seed "${seed}" --out "${build}/vectors.txt"

verilator --binary --timing --assert -j 2 \
  -Wno-fatal -Wno-UNUSEDPARAM \
  --Mdir "${build}/obj" --top-module tb_wfec_vit -o tb_wfec_vit \
  rtl/wfec_pkg.sv rtl/wfec_ram_sp.sv \
  rtl/wfec_vit_acs.sv rtl/wfec_vit_best.sv rtl/wfec_out_client.sv rtl/wfec_vit_wb.sv rtl/wfec_vit.sv \
  dv/unit/vit/tb_wfec_vit.sv

"${build}/obj/tb_wfec_vit" +vectors="${build}/vectors.txt"
