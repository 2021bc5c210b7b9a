#!/usr/bin/env bash
# Build and run the tic_div unit testbench. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/div"
seed="${1:-1}"

mkdir -p "${build}"
cd "${root}"

verilator --binary --timing --assert -Wno-fatal -j 0 \
  -Irtl --top-module tb_div -Mdir "${build}/obj" -o tb_div \
  dv/unit/div/lint.vlt \
  rtl/tic_pkg.sv rtl/tic_div.sv dv/unit/div/tb_div.sv > "${build}/build.log" 2>&1

"${build}/obj/tb_div" +seed="${seed}" | tee "${build}/run.log"
grep -q '^PASS$' "${build}/run.log"
