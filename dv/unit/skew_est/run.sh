#!/usr/bin/env bash
# Build and run the tic_skew_est unit testbench. Usage: run.sh [seed]
set -euo pipefail

root="$(cd "$(dirname "$0")/../../.." && pwd)"
build="${root}/build/skew_est"
seed="${1:-1}"

cd "${root}"
source dv/unit/verilator.sh

# Loops left rolled shrink the testbench's initial blocks, whose C++ dominates the build.
unit_build "${build}" tb_skew_est \
  --unroll-count 4 \
  -Irtl \
  dv/unit/skew_est/lint.vlt \
  rtl/tic_pkg.sv rtl/tic_skew_est_seq.sv rtl/tic_skew_est.sv \
  dv/unit/skew_est/tb_skew_est.sv

if unit_step run; then
  unit_sim "${build}" tb_skew_est "${seed}" +seed="${seed}"
  grep -q '^PASS$' "$(unit_log "${build}")"
fi
