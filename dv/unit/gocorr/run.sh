#!/usr/bin/env bash
# Build and run the tic_gocorr unit testbench. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/coef/gocorr"
seed="${1:-1}"

cd "${root}"
source dv/unit/verilator.sh

unit_build "${build}" tb_gocorr \
  -Wno-fatal \
  -Irtl \
  dv/unit/gocorr/lint.vlt \
  rtl/tic_pkg.sv rtl/tic_gocorr.sv dv/unit/gocorr/tb_gocorr.sv

if unit_step run; then
  unit_sim "${build}" tb_gocorr "${seed}" +seed="${seed}"
  grep -q '^PASS$' "$(unit_log "${build}")"
fi
