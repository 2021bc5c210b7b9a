#!/usr/bin/env bash
# Build and run the tic_gocorr unit testbench. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/coef/gocorr"
seed="${1:-1}"

cd "${root}"
source dv/unit/verilator.sh

# The run takes a fraction of a second, so the C++ is built at -O0, which compiles faster.
unit_build "${build}" tb_gocorr \
  -MAKEFLAGS OPT_FAST=-O0 \
  -Wno-fatal \
  -Irtl \
  dv/unit/gocorr/lint.vlt \
  rtl/tic_pkg.sv rtl/tic_gocorr.sv dv/unit/gocorr/tb_gocorr.sv

if unit_step run; then
  unit_sim "${build}" tb_gocorr "${seed}" +seed="${seed}"
  grep -q '^PASS$' "$(unit_log "${build}")"
fi
