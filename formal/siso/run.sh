#!/usr/bin/env bash
# Metric-spread proof of the SISO ACS, forward and backward.
set -euo pipefail

here="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
build="${here}/../../build/siso/formal"
mkdir -p "${build}"
cd "${here}"
sby -f -j 2 --prefix "${build}/spread" wfec_siso_spread.sby
