#!/usr/bin/env bash
# Build and run the tic_off_est unit testbench. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/off_est"
seed="${1:-1}"

cd "${root}"
source dv/unit/verilator.sh

unit_build "${build}" tb_off_est \
  -Wno-fatal \
  -Irtl \
  -Idv/unit/common \
  dv/unit/off_est/lint.vlt \
  rtl/tic_pkg.sv rtl/tic_batch_window.sv rtl/tic_lane_fold.sv rtl/tic_off_est.sv \
  dv/unit/off_est/tb_off_est.sv

if unit_step run; then
  unit_sim "${build}" tb_off_est "${seed}" +seed="${seed}"
  grep -q '^PASS$' "$(unit_log "${build}")"
fi
