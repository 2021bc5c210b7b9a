#!/usr/bin/env bash
# Build and run the tic_gain_est unit testbench. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/gain_est"
seed="${1:-1}"

cd "${root}"
source dv/unit/verilator.sh

unit_build "${build}" tb_gain_est \
  -Wno-fatal \
  -Irtl \
  -Idv/unit/common \
  dv/unit/gain_est/lint.vlt \
  rtl/tic_pkg.sv rtl/tic_reg_pkg.sv rtl/tic_qual_pkg.sv rtl/tic_batch_window.sv \
  rtl/tic_lane_fold.sv rtl/tic_qual_flags.sv rtl/tic_qual_power.sv rtl/tic_qual_spread.sv \
  rtl/tic_qual_reject.sv \
  rtl/tic_qual.sv rtl/tic_gain_est.sv dv/unit/gain_est/tb_gain_est.sv

if unit_step run; then
  unit_sim "${build}" tb_gain_est "${seed}" +seed="${seed}"
  grep -q '^PASS$' "$(unit_log "${build}")"
fi
