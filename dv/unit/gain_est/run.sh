#!/usr/bin/env bash
# Build and run the tic_gain_est unit testbench. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/gain_est"
seed="${1:-1}"

mkdir -p "${build}"
cd "${root}"

verilator --binary --timing --assert -Wno-fatal -j 0 \
  -Irtl --top-module tb_gain_est -Mdir "${build}/obj" -o tb_gain_est \
  dv/unit/gain_est/lint.vlt \
  rtl/tic_pkg.sv rtl/tic_batch_window.sv rtl/tic_gain_est.sv dv/unit/gain_est/tb_gain_est.sv > "${build}/build.log" 2>&1

"${build}/obj/tb_gain_est" +seed="${seed}" | tee "${build}/run.log"
grep -q '^PASS$' "${build}/run.log"
