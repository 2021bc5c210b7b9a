#!/usr/bin/env bash
# Build and run the tic_gocorr unit testbench. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/coef/gocorr"
seed="${1:-1}"

mkdir -p "${build}"
cd "${root}"

verilator --binary --timing --assert -Wno-fatal \
  -Irtl --top-module tb_gocorr -Mdir "${build}/obj" -o tb_gocorr \
  dv/unit/gocorr/lint.vlt \
  rtl/tic_pkg.sv rtl/tic_gocorr.sv dv/unit/gocorr/tb_gocorr.sv > "${build}/build.log" 2>&1

"${build}/obj/tb_gocorr" +seed="${seed}" | tee "${build}/run.log"
grep -q '^PASS$' "${build}/run.log"
