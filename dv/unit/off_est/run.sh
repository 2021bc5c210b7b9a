#!/usr/bin/env bash
# Build and run the tic_off_est unit testbench. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/off_est"
seed="${1:-1}"

mkdir -p "${build}"
cd "${root}"

verilator --binary --timing --assert -Wno-fatal -j 0 \
  -Irtl --top-module tb_off_est -Mdir "${build}/obj" -o tb_off_est \
  dv/unit/off_est/lint.vlt \
  rtl/tic_pkg.sv rtl/tic_batch_window.sv rtl/tic_off_est.sv dv/unit/off_est/tb_off_est.sv > "${build}/build.log" 2>&1

"${build}/obj/tb_off_est" +seed="${seed}" | tee "${build}/run.log"
grep -q '^PASS$' "${build}/run.log"
