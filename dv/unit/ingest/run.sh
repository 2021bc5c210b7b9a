#!/usr/bin/env bash
# Build and run the tic_ingest unit testbench. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/ingest"
seed="${1:-1}"

mkdir -p "${build}"
cd "${root}"

verilator --binary --timing --assert -j 0 \
  -Irtl --top-module tb_ingest -Mdir "${build}/obj" -o tb_ingest \
  dv/unit/ingest/lint.vlt \
  rtl/tic_pkg.sv rtl/lib/tic_sync2.sv rtl/tic_framer.sv rtl/tic_ingest.sv \
  dv/unit/ingest/tb_ingest.sv > "${build}/build.log"

"${build}/obj/tb_ingest" +seed="${seed}" | tee "${build}/run.log"
grep -q '^PASS$' "${build}/run.log"
