#!/usr/bin/env bash
# Build and run the tic_skew_est unit testbench. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/skew_est"
seed="${1:-1}"

mkdir -p "${build}"
cd "${root}"

verilator --binary --timing --assert -j 0 \
  -Irtl --top-module tb_skew_est -Mdir "${build}/obj" -o tb_skew_est \
  dv/unit/skew_est/lint.vlt \
  rtl/tic_pkg.sv rtl/tic_skew_est_seq.sv rtl/tic_skew_est.sv \
  dv/unit/skew_est/tb_skew_est.sv > "${build}/build.log"

"${build}/obj/tb_skew_est" +seed="${seed}" | tee "${build}/run.log"
grep -q '^PASS$' "${build}/run.log"
