#!/usr/bin/env bash
# Build and run the tic_div unit testbench. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/div"
seed="${1:-1}"

cd "${root}"
source dv/unit/verilator.sh

# The run takes a fraction of a second, so the C++ is built at -O0, which compiles faster.
unit_build "${build}" tb_div \
  -MAKEFLAGS OPT_FAST=-O0 \
  -Wno-fatal \
  -Irtl \
  dv/unit/div/lint.vlt \
  rtl/tic_pkg.sv rtl/tic_div.sv dv/unit/div/tb_div.sv

if unit_step run; then
  unit_sim "${build}" tb_div "${seed}" +seed="${seed}"
  grep -q '^PASS$' "$(unit_log "${build}")"
fi
